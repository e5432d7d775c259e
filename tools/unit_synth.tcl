lassign $argv top list sdc out threads

set ref $env(PDK_ROOT)/ihp-sg13g2/libs.ref

# slow corner and cell choice as in synth.tcl, without the SRAM macros
read_liberty $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
read_lef -tech $ref/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef

set_thread_count $threads
set_design_rules -same_polarity

# Every register keeps its source name, because the gate-level tests find
# the table registers and the posted write by name.
set_register_policy keep
set_keep_registers

set sources {}
set channel [open $list]
foreach line [split [read $channel] \n] {
  set line [string trim [regsub {//.*} $line {}]]
  if {$line ne {}} {
    lappend sources $line
  }
}
close $channel

read_rtl -top $top $sources
read_sdc $sdc
synthesize

write_netlist $out/$top.v
report_results > $out/results.txt
