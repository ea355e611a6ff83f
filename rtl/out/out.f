out/mtp_out_power.sv
out/mtp_out.sv
