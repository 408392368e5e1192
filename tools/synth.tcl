# gatesyn tools/synth.tcl TOP FILELIST SDC OUT_DIR THREADS LIBS...
lassign $argv top filelist sdc out_dir threads
set libs [lrange $argv 5 end]

proc read_filelist {path} {
  set words {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*|#.*} $line {} line
    foreach word $line { lappend words $word }
  }
  close $handle

  set files {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      set files [concat $files [read_filelist [lindex $words $index]]]
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { read_rtl -include $dir }
      }
    } elseif {[string match "-*" $word] || [string match "+*" $word]} {
      error "file list option $word is not handled by the synthesis script"
    } else {
      lappend files $word
    }
  }
  return $files
}

set_thread_count $threads

# libraries, macros last
foreach lib $libs { read_liberty $lib }
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

set_design_rules -same_polarity

# fully associative arrays, such as the micro-TLB's 32 entries, are flops by design
set_memory_limit 8192
# parameters of the top as NAME=VALUE words, for a unit at other than its wrapper's sizes
set parameters {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach parameter $::env(SYNTH_PARAMETERS) { lappend parameters -parameter $parameter }
}

# memories map to the platform's macros and clock gates to its integrated gate cell
read_rtl -top $top {*}$parameters -ignore_assertions -define LGN_ASAP7_MACROS -define LGN_ASAP7_CELLS \
  [read_filelist $filelist]
read_sdc $sdc

# another draw of the gate order, for a second timing run of the same RTL
set seed 0
if {[info exists ::env(SYNTH_SEED)]} { set seed $::env(SYNTH_SEED) }
synthesize -stages $out_dir/stages -seed $seed

write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_checks -path_count 20 > $out_dir/timing.txt
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/failing.txt
report_cell_usage > $out_dir/cells.txt
report_estimate > $out_dir/estimate.txt

# worst path that ends in each unit, a unit being the instance path down to its first u_ level
set units {}
foreach cell [get_cells -hierarchical *] {
  if {[regexp {^((?:[^.]*\.)*?u_[^.]*)\.} [get_full_name $cell] -> unit]} {
    dict set units $unit 1
  }
}
file mkdir $out_dir/units
set summary [open $out_dir/units.txt w]
foreach unit [lsort [dict keys $units]] {
  set cells [get_cells -quiet "$unit.*"]
  if {[llength $cells] == 0} continue
  set file_name [string map {[ _ ] _ . _} $unit]
  report_checks -to $cells > $out_dir/units/$file_name.txt
  set handle [open $out_dir/units/$file_name.txt r]
  set text [read $handle]
  close $handle
  set start -
  set end -
  set slack -
  regexp -line {^Startpoint (\S+)} $text -> start
  regexp -line {^Endpoint (\S+), slack (\S+)} $text -> end slack
  puts $summary [format "%-20s %12s  %s -> %s" $unit $slack [string trimright $start ,] $end]
}
close $summary
report_results
report_wns
report_tns
