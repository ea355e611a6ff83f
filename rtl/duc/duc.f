duc/mtp_duc_fir.sv
duc/mtp_duc_nco.sv
duc/mtp_duc_carrier.sv
duc/mtp_duc.sv
