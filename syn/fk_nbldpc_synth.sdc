# timing of the synthesized netlist, before placement
source [file join [file dirname [info script]] fk_nbldpc.sdc]

# margin for layout

# Synthesis trades spare time for area and would leave the layout estimate
# with almost no slack. One nanosecond of the period is held back as setup
# uncertainty so that a path that meets here has that much left for layout.
set_clock_uncertainty -setup 1.0 [get_clocks clk]

# exceptions

# The internal reset reaches every register unbuffered until placement builds
# its tree, so its recovery and removal checks are left to the layout, which
# reads fk_nbldpc.sdc without this line. Before placement only data pins are
# timed. A unit without reset registers (the CN store) has no such pin, and an
# exception that names nothing would be refused.
if {[llength [all_registers -async_pins]] > 0} {
  set_false_path -to [all_registers -async_pins]
}
