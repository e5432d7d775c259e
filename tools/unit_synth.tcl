lassign $argv top list sdc out threads

# slow corner and cell choice as in synth.tcl, without the SRAM macros
source [file join [file dirname [info script]] synth_setup.tcl]

set_thread_count $threads
set_design_rules -same_polarity

# Every register keeps its source name, because the gate-level tests find
# the table registers and the posted write by name.
set_register_policy keep
set_keep_registers

set sources [read_source_list $list]
read_rtl -top $top $sources
read_sdc $sdc
synthesize

write_netlist $out/$top.v
report_results > $out/results.txt
