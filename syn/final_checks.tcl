# figures read back by the layout script, one per line
set block [ord::get_db_block]

# recovery and removal as the final report timed them
puts "hfps_check recovery_removal $::sta_recovery_removal_checks_enabled"

set cells 0
foreach inst [$block getInsts] {
  if {[lsearch -exact {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} [[$inst getMaster] getType]] < 0} {
    incr cells
  }
}
puts "hfps_check cells $cells"

# a slack the timer could not give reads none
proc slack_figure {value} {
  if {[catch {expr {abs($value) < 1e20}} finite] || !$finite} {
    return none
  }
  return [format %.1f $value]
}

# clock of the routed design
set clock_ports {}
set clocks [all_clocks]
puts "hfps_check clocks [llength $clocks]"
foreach clock $clocks {
  set sources [lmap source [get_property $clock sources] {get_full_name $source}]
  lappend clock_ports {*}$sources
  puts "hfps_check clock [get_full_name $clock] [format %.3f [get_property $clock period]] [join $sources ,]"
}
puts "hfps_check time_unit [sta::unit_scale time]"
puts "hfps_check corners [lmap scene [get_scenes] {get_name $scene}]"

# slack per corner, and the clock of the worst path of each group
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts "hfps_check ${check}_$corner [slack_figure [worst_slack -$delay -corner $corner]]"
    set clocks_seen {}
    foreach end [find_timing_paths -path_delay $delay -corner $corner] {
      set end_clock [get_property $end endpoint_clock]
      if {$end_clock eq "" || $end_clock eq "NULL"} {
        lappend clocks_seen unclocked
      } else {
        lappend clocks_seen "[get_full_name $end_clock]:[format %.3f [get_property $end_clock period]]"
      }
    }
    if {$clocks_seen eq ""} {
      set clocks_seen none
    }
    puts "hfps_check ${check}_clock_$corner [join [lsort -unique $clocks_seen] ,]"
  }
}

# constraints that the final timing read
set sdc_path $::env(RESULTS_DIR)/6_1_fill.sdc
set reader [interp create]
$reader eval {
  set clocks {}
  set false_from {}
  set unparsed {}
  array set delays {}

  proc get_ports {args} {
    return [lmap name [lindex $args end] {list port $name}]
  }
  proc get_pins {args} {
    return [lmap name [lindex $args end] {list pin $name}]
  }
  proc get_clocks {args} {
    return [lmap name [lindex $args end] {list clock $name}]
  }
  # get_ports and the others may come wrapped in lists of their own
  proc objects_of {value} {
    if {[llength $value] == 2 && [lindex $value 0] in {port pin clock}} {
      return [list $value]
    }
    if {[llength $value] <= 1 && [lindex $value 0] eq $value} {
      return [list [list unknown $value]]
    }
    set result {}
    foreach item $value {
      lappend result {*}[objects_of $item]
    }
    return $result
  }
  proc ignored {args} {}
  foreach command {current_design set_clock_uncertainty set_propagated_clock set_load set_driving_cell
                   set_case_analysis} {
    interp alias {} $command {} ignored
  }
  proc unknown {args} {
    lappend ::unparsed [lindex $args 0]
  }

  proc create_clock {args} {
    set name ""
    set period ""
    set sources {}
    for {set index 0} {$index < [llength $args]} {incr index} {
      set word [lindex $args $index]
      switch -- $word {
        -name { set name [lindex $args [incr index]] }
        -period { set period [lindex $args [incr index]] }
        -waveform { incr index }
        -add {}
        default {
          foreach object [objects_of $word] {
            lappend sources [lindex $object 1]
          }
        }
      }
    }
    lappend ::clocks [list $name $period [join $sources ,]]
  }

  proc set_false_path {args} {
    if {[llength $args] != 2 || [lindex $args 0] ne "-from"} {
      lappend ::unparsed set_false_path
      return
    }
    foreach object [objects_of [lindex $args 1]] {
      if {[lindex $object 0] ne "port"} {
        lappend ::unparsed set_false_path
        return
      }
      lappend ::false_from [lindex $object 1]
    }
  }

  proc port_delay {kind arguments} {
    set limits {}
    set edges {}
    set clock ""
    set value ""
    set objects {}
    for {set index 0} {$index < [llength $arguments]} {incr index} {
      set word [lindex $arguments $index]
      switch -- $word {
        -clock { set clock [lindex $arguments [incr index]] }
        -reference_pin { incr index }
        -min - -max { lappend limits [string range $word 1 end] }
        -rise - -fall { lappend edges [string range $word 1 end] }
        -add_delay - -clock_fall - -network_latency_included - -source_latency_included {}
        default {
          if {$value eq ""} {
            set value $word
          } else {
            lappend objects {*}[objects_of $word]
          }
        }
      }
    }
    if {$clock eq "" || ![string is double -strict $value]} {
      lappend ::unparsed set_${kind}_delay
      return
    }
    if {$limits eq ""} {
      set limits {min max}
    }
    if {$edges eq ""} {
      set edges {rise fall}
    }
    foreach object $objects {
      if {[lindex $object 0] ne "port"} {
        lappend ::unparsed set_${kind}_delay
        continue
      }
      foreach limit $limits {
        foreach edge $edges {
          set ::delays($kind,[lindex $object 1],$limit,$edge) 1
        }
      }
    }
  }
  proc set_input_delay {args} {
    port_delay input $args
  }
  proc set_output_delay {args} {
    port_delay output $args
  }
}
if {[catch {$reader eval [list source $sdc_path]} message]} {
  puts "constraints not read: $message"
  $reader eval [list lappend unparsed $sdc_path]
}
set unparsed [$reader eval {set unparsed}]
foreach command [lsort -unique $unparsed] {
  puts "command of the constraints not read: $command"
}
puts "hfps_check constraints_unparsed [llength $unparsed]"
set sdc_clocks [$reader eval {set clocks}]
puts "hfps_check constraint_clocks [llength $sdc_clocks]"
foreach clock $sdc_clocks {
  lassign $clock name period sources
  if {[string is double -strict $period]} {
    set period [format %.3f $period]
  }
  puts "hfps_check constraint_clock $name $period $sources"
}
set false_from [$reader eval {set false_from}]
puts "hfps_check false_path_from [expr {$false_from eq "" ? "none" : [join [lsort -unique $false_from] ,]}]"

# a min and a max delay, rise and fall, on every port but the clock
set missing(input) 0
set missing(output) 0
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  set name [$bterm getName]
  switch [$bterm getIoType] {
    INPUT { set kinds [expr {$name in $clock_ports ? {} : {input}}] }
    OUTPUT { set kinds {output} }
    default { set kinds {input output} }
  }
  foreach kind $kinds {
    foreach key [list $kind,$name,min,rise $kind,$name,min,fall $kind,$name,max,rise $kind,$name,max,fall] {
      if {![$reader eval [list info exists delays($key)]]} {
        puts "no $kind delay [string map {, { }} $key]"
        incr missing($kind)
        break
      }
    }
  }
}
interp delete $reader
puts "hfps_check inputs_without_delay $missing(input)"
puts "hfps_check outputs_without_delay $missing(output)"

# unconstrained endpoints and ports as the timer lists them
with_output_to_variable setup_report {
  check_setup -verbose -unconstrained_endpoints -no_clock -no_input_delay -no_output_delay
}
set sections {}
set section ""
set report_unparsed 0
foreach line [split $setup_report "\n"] {
  if {[string trim $line] eq ""} {
    continue
  }
  if {[regexp {^Warning: There (?:is|are) ([0-9]+) (.+)\.$} $line -> count section]} {
    dict set sections $section count $count
    dict set sections $section items {}
  } elseif {$section ne "" && [regexp {^\s+(\S.*)$} $line -> item]} {
    dict with sections $section {
      lappend items $item
    }
  } else {
    puts "line of the constraint check not read: $line"
    incr report_unparsed
  }
}

# An endpoint reached only from ports under a false path, such as the
# synchronizer of qreqn_i, is counted apart.
set unconstrained 0
set behind_false_path 0
set other_warnings 0
dict for {section findings} $sections {
  set items [dict get $findings items]
  if {[llength $items] != [dict get $findings count]} {
    puts "constraint check lists [llength $items] of [dict get $findings count] $section"
    incr report_unparsed
  }
  if {![string match "unconstrained endpoint*" $section]} {
    puts "constraint check: [dict get $findings count] $section"
    incr other_warnings [dict get $findings count]
    continue
  }
  foreach item $items {
    set starts [lmap start [get_fanin -to [get_pins $item] -startpoints_only -flat] {get_full_name $start}]
    set excused [expr {[llength $starts] > 0}]
    foreach start $starts {
      if {$start ni $false_from} {
        set excused 0
      }
    }
    if {$excused} {
      incr behind_false_path
    } else {
      puts "unconstrained endpoint $item"
      incr unconstrained
    }
  }
}
puts "hfps_check constraint_check_unparsed $report_unparsed"
puts "hfps_check constraint_warnings $other_warnings"
puts "hfps_check unconstrained $unconstrained"
puts "hfps_check unconstrained_behind_false_path $behind_false_path"

# register the port delays count from, and the spread of the tree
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

# signal and clock nets with two or more pins and no wire
set opens 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    puts "open net [$net getName]"
    incr opens
  }
}
puts "hfps_check opens $opens"
puts "hfps_check routed [design_is_routed]"
puts "hfps_check end"
