# Shrinks every RAM of more than LIMIT words to LIMIT words. This is exact for a bounded run
# from reset of fewer than LIMIT cycles: a queue's pointers start at zero and each bank takes
# at most one write per cycle, so no word at LIMIT or above is written or read in the run.
set limit [lindex $argv 0]
yosys tee -q -o rams.txt select -list t:\$mem_v2
set file [open rams.txt]
set cells [split [string trim [read $file]] "\n"]
close $file
set count 0
foreach path $cells {
  if {$path eq ""} { continue }
  yosys tee -q -o ram.txt dump $path
  set file [open ram.txt]
  set text [read $file]
  close $file
  if {![regexp {parameter \\SIZE (\d+)} $text -> size]} { error "no size on $path" }
  if {![regexp {parameter \\WIDTH (\d+)} $text -> width]} { error "no width on $path" }
  if {![regexp {parameter \\OFFSET 0\M} $text]} { error "$path does not start at word 0" }
  if {$size > $limit} {
    yosys setparam -set SIZE $limit $path
    yosys setparam -set INIT [expr {$limit * $width}]'x $path
    incr count
  }
}
puts "bounded $count RAMs to $limit words"
