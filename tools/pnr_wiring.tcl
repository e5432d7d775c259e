# opens, dead ends, rings and joints of the routed metal, by laypnr's own check
read_db $::env(PNR_FINAL_DB)
set faults [check_wiring]

set channel [open $::env(PNR_WIRING_REPORT) w]
puts $channel "faults $faults"
close $channel
