# design lint by the synthesis tool: top, file list, output folder
ELAB_LINT := tools/gatesyn_lint.sh

# synthesis and timing: top, file list, constraints, output folder
SYNTH_RUN := tools/synth.sh

# place and route with the OpenROAD flow scripts: top, netlist, flow
# configuration, output folder
PNR_RUN := tools/pnr.sh

# equivalence of a netlist and its RTL: top, synthesis list, netlist, stages
# folder of the synthesis that made it, output folder, clocks
EQUIV_RUN := tools/equiv.sh

# event-driven simulation
include tools/poppy.mk

# every tool that a make target or CI step calls, by name on PATH
TOOLS_NEEDED := verilator verilator_coverage slang gatesyn laypnr poppy eqcheck sby yosys

.PHONY: check-tools

check-tools:
	@missing=0; \
	for tool in $(TOOLS_NEEDED); do \
	  if path=$$(command -v $$tool); then echo "$$tool: $$path"; \
	  else echo "$$tool: not on PATH"; missing=1; fi; \
	done; \
	exit $$missing
