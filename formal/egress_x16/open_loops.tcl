# The banks' read address in the half queues is written by index in both of its halves, and
# the two indices always differ, but the front end keeps the old value for the case where
# neither matches, which makes a loop. We feed that never-taken input from a free wire of its
# own instead. The script fails if it finds no such mux, or one whose kept value is not the
# read address itself. (connect -port with a constant crashes this Yosys, hence the wire.)
yosys tee -q -o loops.txt select -list a:src=*nk_egress_half_q.sv:114.* t:\$_MUX_ t:\$bwmux %u %i
set file [open loops.txt]
set cells [split [string trim [read $file]] "\n"]
close $file
if {[llength $cells] == 0} { error "no bank read address mux found" }
set index 0
foreach path $cells {
  set module [lindex [split $path /] 0]
  set cell [join [lrange [split $path /] 1 end] /]
  yosys tee -q -o cell.txt dump $path
  set file [open cell.txt]
  set text [read $file]
  close $file
  if {![regexp {connect \\A \S*bank_rd_addr} $text]} { error "$path does not keep the read address" }
  set width 1
  regexp {parameter \\WIDTH (\d+)} $text -> width
  yosys add -wire loop_open_$index $width $module
  yosys connect -port $cell \\A loop_open_$index $module
  incr index
}
yosys setundef -undriven -anyseq w:loop_open_*
yosys check -assert
puts "opened [llength $cells] loop inputs"
