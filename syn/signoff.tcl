# Figures of the finished layout, one section a heading, read by the report
# checker. The flow has read the extracted parasitics by now.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

proc section {channel name} {
  puts $channel "\n== $name"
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
  dict set registers [get_full_name $cell] 1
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
  } elseif {[dict exists $registers [$inst getName]]} {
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

# asynchronous pins that no recovery check reaches
section $report "asynchronous pins"
set pins [all_registers -async_pins]
set checked [find_timing_paths -to $pins -path_delay max -path_group asynchronous \
  -endpoint_path_count 1 -group_path_count [expr {[llength $pins] + 1}]]
puts $report "pins [llength $pins] checked [llength $checked]"

close $report
