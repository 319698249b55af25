-f rtl/um_ld.f
