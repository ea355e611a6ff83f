`verilator_config
// The packages hold constants for every unit and build, so a given build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*/pkg/mtp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pkg/mtp_coef_pkg.sv"
// The synchronized reset also feeds the disable conditions of assertions, which lint counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*/common/mtp_rst_sync.sv"
// The DUC and CFR keep their own accumulator and phase widths, which the package's adaptation sizes of the same name do not concern.
lint_off -rule VARHIDDEN -file "*/duc/mtp_duc_carrier.sv" -match "*AccW*"
lint_off -rule VARHIDDEN -file "*/duc/mtp_duc_fir.sv" -match "*AccW*"
lint_off -rule VARHIDDEN -file "*/cfr/mtp_cfr_generator.sv" -match "*PhaseW*"
