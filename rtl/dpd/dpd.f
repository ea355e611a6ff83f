dpd/mtp_dpd_pkg.sv
dpd/mtp_dpd_hb.sv
dpd/mtp_dpd_branch.sv
dpd/mtp_dpd.sv
