if {[llength $argv] < 8 || [llength $argv] > 9} {
  puts stderr "usage: synth.tcl FILELIST TOP SDC OUTDIR THREADS LIB TECH_LEF CELL_LEF \[STAGES_DIR\]"
  exit 2
}
lassign $argv filelist top sdc outdir threads liberty tech_lef cell_lef stages

# FILE LIST
proc read_filelist {path defines_var includes_var files_var} {
  upvar $defines_var defines $includes_var includes $files_var files
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    for {set index 0} {$index < [llength $words]} {incr index} {
      set word [lindex $words $index]
      if {[string match +define+* $word]} {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} { lappend defines $define }
        }
      } elseif {[string match +incdir+* $word]} {
        foreach folder [lrange [split $word +] 2 end] {
          if {$folder ne ""} { lappend includes $folder }
        }
      } elseif {$word eq "-f"} {
        incr index
        read_filelist [lindex $words $index] defines includes files
      } else {
        lappend files $word
      }
    }
  }
}

set defines {}
set includes {}
set files {}
read_filelist $filelist defines includes files
if {[llength $files] == 0} {
  puts stderr "synth.tcl: no source in $filelist"
  exit 2
}

set read_options {}
foreach define $defines { lappend read_options -define $define }
foreach folder $includes { lappend read_options -include $folder }

# LIBRARIES
set_thread_count $threads
read_liberty $liberty
read_lef -tech $tech_lef
read_lef -library $cell_lef

# DESIGN
set_design_rules -same_polarity
read_rtl -top $top {*}$read_options {*}$files
read_sdc $sdc

# The stages guide the equivalence checker and leave the netlist as it is.
if {$stages ne ""} {
  file mkdir $stages
  synthesize -stages $stages
} else {
  synthesize
}

# REPORTS
report_results > $outdir/results.rpt
report_checks -path_count 10 -digits 3 > $outdir/timing.rpt
report_design_area > $outdir/area.rpt
report_cell_usage -flat > $outdir/cells.rpt
report_estimate -path_count 4 > $outdir/estimate.rpt

# Recovery of the asynchronous resets, which the paths above rarely reach
report_checks -to [all_registers -async_pins] -path_count 1 -digits 3 > $outdir/recovery.rpt

# The worst path into each group of endpoints named in SYNTH_ENDPOINTS, groups split by semicolons
file delete $outdir/endpoints.rpt
if {[info exists ::env(SYNTH_ENDPOINTS)] && [string trim $::env(SYNTH_ENDPOINTS)] ne ""} {
  foreach group [split $::env(SYNTH_ENDPOINTS) ";"] {
    report_checks -to [string trim $group] -path_count 1 -format end -digits 3 >> $outdir/endpoints.rpt
  }
}
write_netlist $outdir/$top.v
