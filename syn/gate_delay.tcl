# delay chains after the integrated clock gates
set stages $::env(HFPS_GATE_DELAY_STAGES)
set added {}
foreach gate [get_cells -filter "ref_name =~ ICG*" *] {
  set output [get_pins -of_objects $gate -filter "direction == output"]
  set loads [get_pins -of_objects [get_nets -of_objects $output] -filter "direction == input"]
  if {[llength $loads] == 0} {
    error "gate_delay.tcl: [get_full_name $gate] drives no cell to put the delay before"
  }
  for {set stage 0} {$stage < $stages} {incr stage} {
    set buffer [insert_buffer -buffer_cell BUFx2_ASAP7_75t_R -load_pins $loads \
      -buffer_name gate_delay -net_name gate_delay -load_pins_on_diff_nets]
    set name [get_name $buffer]
    lappend added $name
    set loads [get_pins -of_objects [get_cells $name] -filter "direction == input"]
  }
}
puts "gate_delay.tcl: [llength $added] buffers after the clock gates"

# Later repairs must neither resize nor remove them, or the window moves.
set_dont_touch [get_cells $added]
detailed_placement
estimate_parasitics -placement
