adapt/mtp_adapt_solve_mem.sv
adapt/mtp_adapt_solve_mac.sv
adapt/mtp_adapt_solve_setup.sv
adapt/mtp_adapt_solve.sv
adapt/mtp_adapt_nmse.sv
