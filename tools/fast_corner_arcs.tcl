# Fast-corner arcs of XOR2 and XNOR2 cells
#   RESULTS=FOLDER LINK=WC|BC laypnr -exit tools/fast_corner_arcs.tcl
# RESULTS is a layout's results folder (6_final.odb, .sdc and .spef) and
# LINK the corner whose libraries are read first and linked.
# The flow links WC. Linked to BC, every timing group of the fast library is
# timed at BC, and the slow library's missing groups are timed at WC with
# the fast tables, so the WC figures of that run are not the layout's.

set results $::env(RESULTS)
set link $::env(LINK)
set platform [expr {[info exists ::env(FLOW_HOME)] ? $::env(FLOW_HOME) : "/opt/orfs/flow"}]/platforms/asap7
set lib_dir $platform/lib/NLDM
set macros {fakeregfile_64x64.lib fakeregfile_32x46.lib}
set libs(WC) [concat {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz} $macros]
set libs(BC) [concat {
  asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib} $macros]
if {$link eq "WC"} { set corners {WC BC} } else { set corners {BC WC} }

# Read the libraries, linked corner first
puts "fast-corner-arcs: $results, linked to $link"
source $platform/liberty_suppressions.tcl
define_corners {*}$corners
foreach corner $corners {
  foreach lib $libs($corner) {
    read_liberty -corner $corner $lib_dir/$lib
  }
}

# Name the fast library in the driving cells when it is linked
# The constraints name the slow library's buffer, which the flow maps to the
# fast one at BC. Linked to the fast library, that mapping is lost and the
# ports would see the slow buffer at BC.
set sdc_file $results/6_final.sdc
if {$link eq "BC"} {
  set sdc_in [open $sdc_file]
  set sdc_text [read $sdc_in]
  close $sdc_in
  set sdc_file [file join [pwd] fast_corner_arcs.[pid].sdc]
  set sdc_out [open $sdc_file w]
  puts -nonewline $sdc_out [string map {_RVT_SS_nldm_ _RVT_FF_nldm_} $sdc_text]
  close $sdc_out
}

# Load the routed layout
read_db $results/6_final.odb
read_sdc $sdc_file
if {$link eq "BC"} { file delete $sdc_file }
source $platform/setRC.tcl
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# Show the timed arcs of one cell of each kind
set cells [get_cells -hier -filter "ref_name =~ X*OR2x*_ASAP7_75t_R"]
puts "fast-corner-arcs: [llength $cells] XOR2 and XNOR2 cells"
set shown {}
foreach cell $cells {
  set master [get_property $cell ref_name]
  if {[lsearch $shown $master] >= 0} continue
  lappend shown $master
  set name [get_full_name $cell]
  puts "fast-corner-arcs: arcs of $name ($master), delays per corner in the order $corners"
  foreach pin {A B} {
    report_edges -from $name/$pin -to $name/Y -digits 2
  }
}

# Report the worst slack of the unit
foreach corner {BC WC} {
  puts [format "fast-corner-arcs: link %s %s worst setup slack %.2f ps, hold %.2f ps" $link $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

# Report the worst paths through each input pin
foreach corner {BC WC} {
  foreach pin {A B} {
    set pins [get_pins -of_objects $cells -filter "lib_pin_name == $pin"]
    foreach delay {max min} {
      set paths [find_timing_paths -through $pins -path_delay $delay -corner $corner -group_path_count 1]
      if {[llength $paths] == 0} {
        puts "fast-corner-arcs: link $link $corner $delay through $pin no path"
        continue
      }
      set path [lindex $paths 0]
      set endpoint [get_full_name [get_property $path endpoint]]
      puts [format "fast-corner-arcs: link %s %s %s through %s slack %.2f ps at %s" \
        $link $corner $delay $pin [get_property $path slack] $endpoint]
    }
  }
}
