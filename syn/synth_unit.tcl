source [file dirname [info script]]/read_design.tcl

set out $::env(OUT)
set hierarchical [info exists ::env(UNITS)]
regexp {set clock_period\s+(\d+)} [read [open $::env(SDC)]] -> clock_period

set lib_args {}
foreach lib $::env(CELL_LIBS) {
  read_liberty -lib $lib
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}

# UNIT NAMES
# read_slang names every module after its first instance, so each unit gets its plain name back
# for timing.
if {$hierarchical} {
  foreach unit $::env(UNITS) {
    if {![regexp "lmf_${unit}_top\\\$$top\\.u_$unit\\M" [tee -q -s result.string ls] module]} {
      error "no instance u_$unit of lmf_${unit}_top in $top"
    }
    yosys rename $module lmf_${unit}_top
    chtype -map $module lmf_${unit}_top $top
  }
}

# GENERIC SYNTHESIS
synth -top $top {*}[expr {$hierarchical ? {} : {-flatten}}] -booth -noabc

# MAPPING
dfflibmap {*}$lib_args {*}$dont_use_args
# ABC sizes against the load of four BUFx2 inputs, as the stock platform does.
set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.9"
close $constraints
abc -D $clock_period -constr $out/abc.constr {*}$lib_args {*}$dont_use_args
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
check -assert -mapped

# NETLIST
tee -o $out/area.rpt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v

# TOP GLUE
# The glue is timed alone, with every unit pin it touches turned into a port of its own.
if {$hierarchical} {
  copy $top ${top}_glue
  expose -evert ${top}_glue/c:u_*
  select -module ${top}_glue
  write_verilog -selected -noattr -noexpr -nohex -nodec $out/${top}_glue.v
  select -clear
}
