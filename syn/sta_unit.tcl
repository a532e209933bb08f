set top $::env(TOP)
set out $::env(OUT)

# The ASAP7 libraries carry timing groups on some output pins, which OpenSTA reports at every read.
suppress_msg 1212
foreach lib [concat $::env(CELL_LIBS) $::env(MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc $::env(SDC)

# REPORTS
report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} > $out/setup.rpt
report_checks -path_delay min -group_path_count 5 > $out/hold.rpt
report_check_types -max_slew -max_capacitance -violators > $out/drv.rpt

# SUMMARY
set cells 0
set macros 0
set area 0.0
foreach cell [get_cells *] {
  set lib_cell [get_lib_cells -of_objects $cell]
  if {[string match fake* [get_name $lib_cell]]} {
    incr macros
  } else {
    incr cells
    set area [expr {$area + [get_property $lib_cell area]}]
  }
}
puts [format "slack %.1f ps  %d cells  %.1f um2  %d macros" [sta::worst_slack -max] $cells $area $macros]
