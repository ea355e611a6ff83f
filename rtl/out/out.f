out/mtp_out_pkg.sv
out/mtp_out_power.sv
out/mtp_out.sv
