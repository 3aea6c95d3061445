# gatesyn script for make synth
# words: top, output folder, file list, then parameters as name=value
# environment: SYN_CELL_LIBS, SYN_MACRO_LIBS, SYN_DONT_USE, SYN_SDC, SYN_THREADS, and for
# eqcheck SYN_STAGES (a folder for the inner stages) and SYN_BOXES (modules kept as boxes)

lassign $argv top out_dir file_list
set parameters [lrange $argv 3 end]

# file lists hold sources and nested -f lists only
proc list_sources {list_file} {
  set sources {}
  set channel [open $list_file]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {(//|#).*$} $line ""]]
    if {$line eq ""} {
      continue
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[list_sources $nested]
    } elseif {[string match {[-+]*} $line]} {
      error "$list_file: option not handled by the synthesis script: $line"
    } else {
      lappend sources $line
    }
  }
  close $channel
  return $sources
}

set_thread_count $::env(SYN_THREADS)

# cell libraries first, for their units
foreach library $::env(SYN_CELL_LIBS) {
  read_liberty $library
}
foreach library $::env(SYN_MACRO_LIBS) {
  read_liberty $library
}
set_dont_use $::env(SYN_DONT_USE)

set read_options [list -top $top -ignore_assertions]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
if {[info exists ::env(SYN_BOXES)] && $::env(SYN_BOXES) ne ""} {
  foreach box $::env(SYN_BOXES) {
    lappend read_options -blackbox $box
  }
  lappend read_options -boxes_by_parameters
}
# Registers keep their polarity so that equivalence checking can pair them.
set_design_rules -same_polarity

read_rtl {*}$read_options {*}[list_sources $file_list]
read_sdc $::env(SYN_SDC)

# gatesyn keeps no margin of its own and trades all spare time for area, so paths that just
# meet its layout estimate show up late in the timing before repair. We build against an
# estimate 10% slower than the constraints; the reports still time against the SDC alone.
# At 5% the worst slack before repair wandered between -208 ps and -18 ps over near-equal RTL.
set_layout_estimate -figures {derate 0.10}
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  synthesize -stages $::env(SYN_STAGES)
} else {
  synthesize
}

write_verilog $out_dir/$top.v
report_results > $out_dir/summary.rpt
report_checks -path_count 20 > $out_dir/timing.rpt
report_checks -path_count 200 -format end > $out_dir/endpoints.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage >> $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
