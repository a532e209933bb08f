yosys -import

set top $::env(TOP)
set max_memory_bits 4096

# MACRO BLACK BOXES
set platform_libs $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [glob $platform_libs/fakeram*.lib $platform_libs/fakeregfile*.lib] {
  read_liberty -lib $lib
}

# DESIGN
read_slang --top $top +incdir+rtl/include {*}$::env(SOURCES)
hierarchy -check -top $top

# The flow refuses a memory array above this size, and a macro simulation model that slipped
# into a file list shows up here as one.
memory_collect
foreach memory [tee -q -s result.string select -list t:\$mem_v2] {
  set split [string first / $memory]
  set module [string range $memory 0 [expr {$split - 1}]]
  set cell [string range $memory [expr {$split + 1}] end]
  set bits [expr {[rtlil::get_param -uint $module $cell WIDTH] * [rtlil::get_param -uint $module $cell SIZE]}]
  if {$bits > $max_memory_bits} {
    error "memory $memory holds $bits bits, above the $max_memory_bits allowed outside a macro"
  }
}
