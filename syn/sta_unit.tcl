set out $::env(OUT)

# The ASAP7 libraries carry timing groups on some output pins, which OpenSTA reports at every read.
suppress_msg 1212
foreach lib [concat $::env(CELL_LIBS) $::env(MACRO_LIBS)] {
  read_liberty $lib
}
foreach netlist [glob $out/*.v] {
  read_verilog $netlist
}

foreach top $::env(TOPS) {
  link_design $top
  read_sdc $::env(SDC)

  # REPORTS
  report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} > $out/$top.setup.rpt
  report_checks -path_delay min -group_path_count 5 > $out/$top.hold.rpt
  report_check_types -max_slew -max_capacitance -violators > $out/$top.drv.rpt

  # SUMMARY
  set cells 0
  set macros 0
  set area 0.0
  foreach cell [get_cells -hierarchical *] {
    set lib_cell [get_lib_cells -quiet -of_objects $cell]
    if {$lib_cell eq ""} {
      continue
    } elseif {[string match fake* [get_name $lib_cell]]} {
      incr macros
    } else {
      incr cells
      set area [expr {$area + [get_property $lib_cell area]}]
    }
  }
  puts [format "%s slack %.1f ps  %d cells  %.1f um2  %d macros" $top [sta::worst_slack -max] \
    $cells $area $macros]
}
