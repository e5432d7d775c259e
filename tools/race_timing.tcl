# paths from rst_n to the data pins of the code slot tables, and the delays
# of the unit netlist for the gate-level race test
set top $env(RACE_TOP)
set out $env(RACE_OUT)
set ref $env(PDK_ROOT)/ihp-sg13g2/libs.ref

# paths through the asynchronous clear of a register to its output count too
set ::sta_preset_clear_arcs_enabled 1

read_liberty $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_verilog $out/$top.v
link_design $top
read_sdc $env(RACE_SDC)

set tables {}
set others {}
foreach cell [get_cells *] {
  set table [regexp {^u_regs\.(shift|mult)_table\[} [get_full_name $cell]]
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin lib_pin_name] eq "D"} {
      if {$table} {
        lappend tables $pin
      } else {
        lappend others $pin
      }
    }
  }
}

set channel [open $out/fanin.txt w]
puts $channel "table data pins: [llength $tables]"
puts $channel "other data pins: [llength $others]"
close $channel
report_checks -from [get_ports rst_n] -to $tables -unconstrained -format full >> $out/fanin.txt
report_checks -from [get_ports rst_n] -to $tables -unconstrained -format end \
  -group_path_count 100000 -endpoint_path_count 1 > $out/fanin_tables.txt
report_checks -from [get_ports rst_n] -to $others -unconstrained -format end \
  -group_path_count 100000 -endpoint_path_count 1 > $out/fanin_others.txt

# the clear arcs are written with their own delays
write_sdf -digits 4 -compute_unused_arcs $out/$top.sdf
