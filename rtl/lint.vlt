`verilator_config
// The packages hold constants for every unit and build, so a given build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*/pkg/mtp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pkg/mtp_coef_pkg.sv"
