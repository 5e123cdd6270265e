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
    puts "hfps_check reference [string trim $reference {{}}]"
  }
  close $sdc_file
}
foreach corner $::env(CORNERS) {
  report_clock_latency -corner $corner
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
