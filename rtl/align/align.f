align/mtp_align_pkg.sv
align/mtp_align_reader.sv
align/mtp_align_farrow.sv
align/mtp_align_lane.sv
align/mtp_align_corr.sv
align/mtp_align_power.sv
align/mtp_align_score.sv
align/mtp_align_ctrl.sv
align/mtp_align.sv
