lassign $argv top list sdc out threads

source [file join [file dirname [info script]] synth_setup.tcl]

set macros {RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist}
foreach macro $macros {
  read_liberty $ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
  read_lef $ref/sg13g2_sram/lef/${macro}.lef
}

set_thread_count $threads
set_design_rules -same_polarity

set sources [read_source_list $list]

# modules built in place with their borders kept, where a list is given
if {[info exists ::env(SYNTH_KEEP_MODULES)] && $::env(SYNTH_KEEP_MODULES) ne {}} {
  set_keep_hierarchy -in_place $::env(SYNTH_KEEP_MODULES)
}
read_rtl -top $top $sources
read_sdc $sdc

# inner stages for the equivalence checker, where a folder is given
set options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne {}} {
  lappend options -stages $::env(SYNTH_STAGES)
}
synthesize {*}$options

write_netlist $out/$top.v
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 10 > $out/paths.txt
report_checks -path_count 50 -format end > $out/endpoints.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_self_check > $out/self_check.txt

set channel [open $out/clocks.txt w]
foreach clock [all_clocks] {
  puts $channel "[get_name $clock] [get_property $clock period]"
}
close $channel
