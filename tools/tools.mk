# design lint by the synthesis tool: top, file list, output folder
ELAB_LINT := tools/gatesyn_lint.sh

# synthesis and timing: top, file list, constraints, output folder
SYNTH_RUN := tools/synth.sh

# event-driven simulation
include tools/poppy.mk
