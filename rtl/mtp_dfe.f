pkg/mtp_pkg.sv
pkg/mtp_coef_pkg.sv
top/mtp_dfe.sv
