`verilator_config

// the two variant packages share the name fk_cfg_pkg and the file list picks one
lint_off -rule DECLFILENAME -file "*rtl/cfg/fk_cfg_*_pkg.sv"

// the shared packages also hold constants that only the testbench reads (OUT_DELAY, STAGE_CN_WRITE)
// and limits kept beside them for reference, so no build reads all of them
lint_off -rule UNUSEDPARAM -file "*rtl/fk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cfg/fk_cfg_*_pkg.sv"

// layer_live takes the whole descriptor and reads only valid, tag and layer
lint_off -rule UNUSEDSIGNAL -file "*rtl/fk_pkg.sv" -match "*'desc'*"

// the last stage of the release synchronizer is the asynchronous reset of the block
// while the stages shift into each other, which is the intended form
lint_off -rule SYNCASYNCNET -file "*rtl/wrap/fk_reset_sync.sv"

// the demodulator's package holds constants that later units and the testbench read
lint_off -rule UNUSEDPARAM -file "*rtl/fk_dm_pkg.sv"
