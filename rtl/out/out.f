out/mtp_out.sv
