# slow corner libraries, cell choice and the source list, shared by the
# synthesis scripts; the SRAM macros are read by the scripts that use them
set ref $env(PDK_ROOT)/ihp-sg13g2/libs.ref

# standard cells first, since the first library sets the units
read_liberty $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# cells that the open flow's IHP platform bars
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# wires of the process, not the wire load model of the library
read_lef -tech $ref/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef

# file list, one source a line, paths from the repository root
proc read_source_list {list} {
  set sources {}
  set channel [open $list]
  foreach line [split [read $channel] \n] {
    set line [string trim [regsub {//.*} $line {}]]
    if {$line ne {}} {
      lappend sources $line
    }
  }
  close $channel
  return $sources
}
