foreach name {NETLIST DESIGN_NAME REPORTS_DIR SLOW_LIB FAST_LIB TECH_LEF CELL_LEF} {
  if {![info exists ::env($name)]} {
    puts stderr "reset_timing: $name is not set"
    exit 2
  }
}
set max_fanout [expr {[info exists ::env(MAX_FANOUT)] ? $::env(MAX_FANOUT) : 8}]
set sync_flop {u_reset_sync.u_release.q$_DFF_PN0_}
file mkdir $::env(REPORTS_DIR)
set report_file $::env(REPORTS_DIR)/reset_timing.rpt
set path_file $::env(REPORTS_DIR)/reset_paths.rpt

# DESIGN
define_corners slow fast
read_liberty -corner slow $::env(SLOW_LIB)
read_liberty -corner fast $::env(FAST_LIB)
read_lef $::env(TECH_LEF)
read_lef $::env(CELL_LEF)
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc [file join [file dirname [info script]] constraints.sdc]
if {[get_cells -quiet $sync_flop] eq ""} {
  puts stderr "reset_timing: no cell $sync_flop in $::env(DESIGN_NAME)"
  exit 1
}

proc buffer_tree {net depth} {
  global tree
  lappend tree(nets) $net
  foreach pin [get_pins -quiet -of_objects $net -filter "direction==input"] {
    set cell [get_cells -of_objects $pin]
    set type [get_property $cell ref_name]
    if {[string match sg13g2_buf_* $type]} {
      incr tree(level[expr {$depth + 1}],$type)
      buffer_tree [get_nets -of_objects [get_pins -of_objects $cell -filter "direction==output"]] [expr {$depth + 1}]
    } elseif {[get_property $pin lib_pin_name] eq "RESET_B"} {
      incr tree(sinks)
      set tree(least) [expr {min($tree(least), $depth)}]
      set tree(most) [expr {max($tree(most), $depth)}]
    }
  }
}

proc tree_summary {title} {
  global tree sync_flop
  array unset tree
  array set tree {nets {} sinks 0 least 1000 most 0}
  set sync_output [get_pins -of_objects [get_cells $sync_flop] -filter "direction==output"]
  buffer_tree [get_nets -of_objects $sync_output] 0
  if {$tree(sinks) == 0} {
    return [list "$title: no reset pins"]
  }
  set lines [list "$title: $tree(sinks) reset pins behind $tree(least) to $tree(most) buffers, [llength $tree(nets)] nets"]
  for {set level 1} {$level <= $tree(most)} {incr level} {
    set cells {}
    foreach key [lsort -dictionary [array names tree level$level,*]] {
      lappend cells "$tree($key) [lindex [split $key ,] 1]"
    }
    lappend lines "  level $level: [join $cells {, }]"
  }
  return $lines
}

# RESET TREE
set report [tree_summary "synthesized tree"]

# Hold every other net to keep the repair on the reset tree and leave the rest of the chip as synthesized.
set_dont_touch [get_nets *]
unset_dont_touch $tree(nets)
set_max_fanout $max_fanout [current_design]
repair_design -pre_placement
lappend report {*}[tree_summary "tree after repair, max fanout $max_fanout"]
lappend report "the design is not placed, so every wire has zero delay"

# RECOVERY AND REMOVAL
set endpoints [all_registers -async_pins]
set failed 0
close [open $path_file w]
foreach {corner delay check} {slow max recovery fast max recovery slow min removal fast min removal} {
  set path_ends [find_timing_paths -from [get_cells $sync_flop] -to $endpoints \
                   -path_delay $delay -scenes $corner -group_path_count 1]
  if {[llength $path_ends] != 1 || [[lindex $path_ends 0] check_role] ne $check} {
    lappend report [format "%-4s %-8s no %s path found" $corner $check $check]
    set failed 1
    continue
  }
  set path_end [lindex $path_ends 0]
  set slack [get_property $path_end slack]
  lappend report [format "%-4s %-8s slack %7.3f ns  from %s  to %s" $corner $check $slack \
                    [get_full_name [get_property $path_end startpoint]] \
                    [get_full_name [get_property $path_end endpoint]]]
  if {$slack < 0} { set failed 1 }
  report_checks -from [get_cells $sync_flop] -to $endpoints -path_delay $delay -scenes $corner \
    -fields {fanout capacitance slew} -digits 3 >> $path_file
}

# RESULT
set channel [open $report_file w]
puts $channel [join $report "\n"]
close $channel
puts [join $report "\n"]
if {$failed} {
  puts "RESET TIMING FAILED"
  exit 1
}
puts "RESET TIMING PASSED"
