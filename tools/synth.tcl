# gatesyn tools/synth.tcl TOP OUT_DIR SDC FILE_LIST LIB_LIST DONT_USE DEFINES THREADS KEEP_MODULES
lassign $argv top out_dir sdc file_list lib_list dont_use defines threads keep_modules

proc read_lines {path} {
  set lines {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line ne "" && ![string match "#*" $line]} {
      lappend lines $line
    }
  }
  close $channel
  return $lines
}

set_thread_count $threads

# libraries, standard cells first so that they set the units
foreach lib [read_lines $lib_list] {
  read_liberty $lib
}
set_dont_use -quiet $dont_use

# sources
set rtl_args [list -top $top]
foreach name $defines {
  lappend rtl_args -define $name
}
read_rtl {*}$rtl_args {*}[read_lines $file_list]
set_design_rules -same_polarity

# Buffer trees on wide nets go into the netlist, so that its own timing
# shows the paths that layout will see.
set_layout_estimate -figures {pin_trees 4}
if {[llength $keep_modules] > 0} {
  set_keep_hierarchy $keep_modules
}

read_sdc $sdc
synthesize -stages $out_dir/stages

# results
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_check_types > $out_dir/design_rules.txt
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/failing_ends.txt
report_checks -path_count 40 -slack_max 0 > $out_dir/failing_paths.txt
report_checks -path_count 5 > $out_dir/worst_paths.txt
report_checks -path_count 20 -format end > $out_dir/worst_ends.txt

# clocks as synthesis timed them
set channel [open $out_dir/clocks.txt w]
foreach clock [all_clocks] {
  set sources [lmap source [get_property $clock sources] {get_full_name $source}]
  puts $channel "[get_full_name $clock] [get_property $clock period] [join $sources ,]"
}
close $channel
