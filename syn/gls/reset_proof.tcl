yosys -import

set libs [lsort [glob $::env(LIB_DIR)/*.lib]]
set pattern $::env(PROOF_MODULE)
set registers $::env(PROOF_REGISTERS)

# cells with their liberty functions, flip-flops included, so that the
# proof sees the mapped logic and not the RTL
read_liberty -ignore_miss_func {*}$libs
read_verilog $::env(NETLIST)

tee -q -o $::env(OUT)/modules.txt ls
set module ""
set listing [open $::env(OUT)/modules.txt]
foreach line [split [read $listing] "\n"] {
  set name [string trim $line]
  if {[string match $pattern $name]} {
    set module $name
  }
}
close $listing
if {$module eq ""} {
  error "no module of $::env(NETLIST) matches $pattern"
}
hierarchy -top $module
flatten

set bits {}
foreach register $registers {
  tee -q -o $::env(OUT)/wires.txt select -list w:$register
  set listing [open $::env(OUT)/wires.txt]
  foreach line [split [read $listing] "\n"] {
    if {[string match */* $line]} {
      lappend bits "\\[lindex [split $line /] end]"
    }
  }
  close $listing
}
if {![llength $bits]} {
  error "no register of $module matches $registers"
}
puts "reset proof: $module, [llength $bits] register bits"

# Every bit must be 0 one cycle after reset, from any state and with any
# inputs. The initial state is left free, so this covers every start that a
# random start could draw.
set goals {}
foreach bit $bits {
  lappend goals -prove $bit 1'b0
}
sat -seq 2 -prove-skip 1 -set-at 1 i_rst_n 0 {*}$goals -verify
puts "reset proof from any state: passed"

# The same goal from an unknown state with every input known, as an X
# simulation sees it. Its result is reported and not checked.
tee -q -o $::env(OUT)/undef.txt sat -seq 2 -prove-skip 1 -set-at 1 i_rst_n 0 -enable_undef \
  -set-init-undef -set-def-inputs -show-regs {*}$goals
set result [open $::env(OUT)/undef.txt]
set text [read $result]
close $result
if {[string match "*no model found: SUCCESS*" $text]} {
  puts "reset proof from X: every bit known and 0"
} else {
  puts "reset proof from X: not every bit is known and 0, see $::env(OUT)/undef.txt"
}
