`verilator_config
// The packages hold constants for every unit and build, so a given build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*/pkg/mtp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pkg/mtp_coef_pkg.sv"
// The synchronized reset also feeds the disable conditions of assertions, which lint counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*/common/mtp_rst_sync.sv"
