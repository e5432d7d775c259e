# Figures of the finished layout, one section a heading, read by the report
# checker. The flow has read the extracted parasitics by now.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

proc section {channel name} {
  puts $channel "\n== $name"
}

# a cell with an output and no signal input drives a constant
proc drives_constant {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] eq "SIGNAL" && [$mterm getIoType] eq "INPUT"} {
      return 0
    }
  }
  return 1
}

# sizes
section $report size
set die [$block getDieArea]
set core [$block getCoreArea]
puts $report [format "die %.2f x %.2f um" [expr {[$die dx] / double($dbu)}] \
  [expr {[$die dy] / double($dbu)}]]
puts $report [format "core %.2f x %.2f um" [expr {[$core dx] / double($dbu)}] \
  [expr {[$core dy] / double($dbu)}]]

set registers [dict create]
foreach cell [all_registers -cells] {
  dict set registers [sta::sta_to_db_inst $cell] 1
}
set counts [dict create logic 0 register 0 macro 0 physical 0]
set areas [dict create logic 0.0 register 0.0 macro 0.0 physical 0.0]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * double([$master getHeight]) / $dbu / $dbu}]
  if {[$master isBlock]} {
    set kind macro
  } elseif {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    set kind physical
  } elseif {[dict exists $registers $inst]} {
    set kind register
  } else {
    set kind logic
  }
  dict incr counts $kind
  dict set areas $kind [expr {[dict get $areas $kind] + $area}]
}
foreach kind {logic register macro physical} {
  puts $report [format "%s cells %d area %.1f um2" $kind [dict get $counts $kind] \
    [dict get $areas $kind]]
}

# wiring
section $report wiring
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $signal_nets unrouted $unrouted"

# supply nets, macros' pins included
section $report "power grid"
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} message]} {
    puts $report "$net open: [string map {\n { }} $message]"
  } else {
    puts $report "$net connected"
  }
}

# timing by corner
foreach corner $::env(CORNERS) {
  foreach {check delay group} {
    setup max clk
    hold min clk
    recovery max asynchronous
    removal min asynchronous
  } {
    section $report "$check $corner"
    foreach path [find_timing_paths -path_delay $delay -corner $corner -path_group $group \
                    -group_path_count 1] {
      puts $report [format "slack %.3f ns from %s to %s" [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

# Asynchronous pins and their recovery checks. Registers without a reset in
# the source are mapped to cells whose reset pin is tied off, and those pins
# are only counted. A pin without a check whose path starts at an input port is
# listed by name, since the constraints may cut it on purpose.
section $report "asynchronous pins"
set tied 0
set checked 0
set from_ports {}
set unchecked {}
foreach pin [all_registers -async_pins] {
  set net [[sta::sta_to_db_pin $pin] getNet]
  set tie 0
  if {$net ne "NULL"} {
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal] && [drives_constant [[$iterm getInst] getMaster]]} {
        set tie 1
      }
    }
  }
  if {$tie} {
    incr tied
  } elseif {[get_property $pin slack_max] < 1e20} {
    incr checked
  } else {
    set starts [lsort -unique [get_full_name [get_fanin -to $pin -startpoints_only -flat]]]
    if {[llength $starts] > 0 && [llength [get_ports -quiet $starts]] == [llength $starts]} {
      lappend from_ports "[join $starts ,] [get_full_name $pin]"
    } else {
      lappend unchecked [get_full_name $pin]
    }
  }
}
puts $report "tied $tied checked $checked from_port [llength $from_ports] unchecked [llength $unchecked]"
foreach line $from_ports {
  puts $report "from port $line"
}
foreach pin [lrange $unchecked 0 19] {
  puts $report "unchecked $pin"
}

close $report
