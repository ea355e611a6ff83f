adapt/mtp_adapt_basis.sv
adapt/mtp_adapt_gram_lane.sv
adapt/mtp_adapt_gram.sv
adapt/mtp_adapt_norm.sv
adapt/mtp_adapt_solve_mem.sv
adapt/mtp_adapt_solve_mac.sv
adapt/mtp_adapt_solve_setup.sv
adapt/mtp_adapt_solve.sv
adapt/mtp_adapt_nmse.sv
adapt/mtp_adapt.sv
