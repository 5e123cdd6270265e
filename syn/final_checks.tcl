# figures read back by the layout script, one per line
set block [ord::get_db_block]

set cells 0
foreach inst [$block getInsts] {
  if {[lsearch -exact {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} [[$inst getMaster] getType]] < 0} {
    incr cells
  }
}
puts "hfps_check cells $cells"

foreach corner $::env(CORNERS) {
  puts "hfps_check setup_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts "hfps_check hold_$corner [format %.1f [worst_slack -min -corner $corner]]"
}

# register the port delays count from, and the spread of the tree
set sdc_path $::env(RESULTS_DIR)/6_1_fill.sdc
if {[file exists $sdc_path]} {
  set sdc_file [open $sdc_path r]
  if {[regexp -- {-reference_pin \[get_pins (\{[^\}]+\}|[^ ]+)\]} [read $sdc_file] -> reference]} {
    set reference [string trim $reference {{}}]
    puts "hfps_check reference $reference"
  }
  close $sdc_file
}
foreach corner $::env(CORNERS) {
  report_clock_latency -corner $corner
}

# The slow corner gives the latest arrival and the fast corner the earliest, so
# the two extremes over both corners stand for the corners.
proc median {values} {
  set values [lsort -real $values]
  return [lindex $values [expr {[llength $values] / 2}]]
}
set latest {}
set earliest {}
foreach pin [all_registers -clock_pins] {
  lappend latest [get_property $pin arrival_max_rise]
  lappend earliest [get_property $pin arrival_min_rise]
}
puts "hfps_check register_latency_late_median [format %.1f [median $latest]]"
puts "hfps_check register_latency_early_median [format %.1f [median $earliest]]"
if {[info exists reference]} {
  set pin [get_pins $reference]
  puts "hfps_check reference_latency_late [format %.1f [get_property $pin arrival_max_rise]]"
  puts "hfps_check reference_latency_early [format %.1f [get_property $pin arrival_min_rise]]"
}

# signal nets with two or more pins and no wire
set opens 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr opens
  }
}
puts "hfps_check opens $opens"
