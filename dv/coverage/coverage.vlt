`verilator_config

// line and branch points on the design only, cover properties stay on
coverage_off -file "*dv/*"
coverage_off -file "*rtl/check/*"

// The branch points of the butterfly's conditional assigns keep the simulator from
// splitting the stage array, which then settles as a combinational loop and adds
// about a quarter to the tests' run time.
split_var -module "fk_xor_permute" -var "stage"
