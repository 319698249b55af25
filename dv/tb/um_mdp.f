-f dv/macros/macros.f
-f rtl/um_mdp.f
