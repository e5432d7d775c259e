lassign $argv top list sdc out threads

set ref $env(PDK_ROOT)/ihp-sg13g2/libs.ref
set macros {RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist}

# slow corner, standard cells first since the first library sets the units
read_liberty $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro $macros {
  read_liberty $ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}

# cells that the open flow's IHP platform bars
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# wires of the process, not the wire load model of the library
read_lef -tech $ref/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef $ref/sg13g2_sram/lef/${macro}.lef
}

set_thread_count $threads
set_design_rules -same_polarity

# file list, one source a line, paths from the repository root
set sources {}
set channel [open $list]
foreach line [split [read $channel] \n] {
  set line [string trim [regsub {//.*} $line {}]]
  if {$line ne {}} {
    lappend sources $line
  }
}
close $channel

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
