if {$argc != 4} {
  puts stderr "usage: yosys -p \"tcl tmr_check.tcl NETLIST TOP LIBERTY BITS\""
  exit 2
}
lassign $argv netlist top liberty expected_bits

proc listed {selection} {
  set text [yosys tee -q -s result.string select -list {*}$selection]
  return [lsearch -all -inline -not [split $text "\n"] {}]
}

# NETLIST
yosys read_liberty -lib $liberty
yosys read_verilog $netlist
yosys hierarchy -check -top $top
yosys flatten
yosys splitnets

# COPY FLOPS
# A flop is a library cell with a CLK input and a Q output, which leaves out latches and clock gates.
yosys select -set flops =*/w:CLK %m =*/w:Q %m %i %C
yosys select -set copies @flops n:*u_copy* %i
set flop_count [llength [listed @flops]]
set names [listed @copies]

# Every bit of a register is keyed by its path without the copy level. A routed netlist joins levels with
# a slash, and the suffix from the first dollar sign on names the flop type.
set pattern {^[^/]+/(.*)[./]g_copy\[([0-9]+)\][./]u_copy[./]([^$]+)}
array set holders {}
set unmatched {}
foreach name $names {
  if {![regexp $pattern $name -> register copy bit]} {
    lappend unmatched $name
    continue
  }
  lappend holders([string map {/ .} $register].$bit) $copy
}

# OUTPUTS READ
# Every net driven inside a copy must be read. A bit that resets to one is stored inverted, with an
# inverter in the copy behind the flop, so the cells of the copy are checked and not the flops alone.
yosys select -set copy_cells n:*u_copy* c:* %i
yosys select -set copy_nets @copy_cells %co w:* %i %a
yosys select -set read_nets @copy_nets %co c:* %i %ci w:* %i @copy_nets %i %a
set unread [listed {@copy_nets @read_nets %d %ci c:* %i @copy_cells %i}]

# RESULT
set bits [lsort [array names holders]]
set good 0
set problems {}
foreach bit $bits {
  if {[lsort $holders($bit)] eq {0 1 2}} {
    incr good
  } else {
    lappend problems "$bit held by copies [lsort $holders($bit)]"
  }
}
foreach name $unmatched { lappend problems "copy flop with no register and bit: $name" }
foreach name $unread { lappend problems "copy cell whose output is not read: $name" }

puts "netlist $netlist, top $top"
puts "flops $flop_count, copy flops [llength $names], triplicated bits [llength $bits]"
puts "bits with three distinct flops: $good of $expected_bits"
foreach problem [lrange $problems 0 19] { puts "  $problem" }
if {[llength $problems] > 20} { puts "  and [expr {[llength $problems] - 20}] more" }

if {$flop_count == 0 || [llength $problems] > 0 || [llength $bits] != $expected_bits || $good != $expected_bits} {
  puts "TMR CHECK FAILED"
  exit 1
}
puts "TMR CHECK PASSED"
