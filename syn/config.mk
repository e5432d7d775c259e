syn_dir := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# design, from the make call
export DESIGN_NAME ?= fk_nbldpc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

# The synthesized netlist is given, so the flow runs no synthesis of its own.
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(syn_dir)fk_nbldpc.sdc

# corners
export CORNERS = slow fast

# SRAM macros of the RAM wrappers
sram_dir := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
PNR_MACROS ?= RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist
export ADDITIONAL_LEFS = $(PNR_MACROS:%=$(sram_dir)/lef/%.lef)
export ADDITIONAL_SLOW_LIBS = $(PNR_MACROS:%=$(sram_dir)/lib/%_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(PNR_MACROS:%=$(sram_dir)/lib/%_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(PNR_MACROS:%=$(sram_dir)/lib/%_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(PNR_MACROS:%=$(sram_dir)/gds/%.gds)

# floorplan
# The power ring needs 20 um between core and die edge.
export CORE_UTILIZATION ?= 55
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN = 20
export MACRO_PLACE_HALO ?= 20 20
export PDN_TCL = $(syn_dir)pdn.tcl

# The input buffer of gf64 is nine tenths macro area, with pins along the long
# edges of 48 macros. At 55 percent and a 20 um halo the channels between them
# overflowed in global routing. At 30 percent the block routed once, and
# overflowed again, near its ports, after the code slots grew by the recovery
# offset.
ifeq ($(DESIGN_NAME),fk_ingest)
  export CORE_UTILIZATION = 25
  export MACRO_PLACE_HALO = 40 40
endif

# The reset synchronizer holds three registers, far too few to size a core by
# utilization. Its die is the smallest that the power ring takes, a core of
# 100 um with the 20 um margin around it.
ifeq ($(DESIGN_NAME),fk_reset_sync)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 140 140
  export CORE_AREA = 20 20 120 120
endif

# reset timing
export PRE_FLOORPLAN_TCL = $(syn_dir)reset_untimed.tcl
export PRE_CTS_TCL = $(syn_dir)reset_timed.tcl

# placement and repair
export PLACE_DENSITY ?= 0.65
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 0.2

# Repair aims 0.3 ns past the clock, because the estimate it works on came out
# 0.25 ns late against the routed parasitics on the long wires of the gf64
# input buffer's 3 mm die.
export SETUP_SLACK_MARGIN = 0.3

# finish
export POST_FINAL_REPORT_TCL = $(syn_dir)signoff.tcl
