cfr/mtp_cfr_pkg.sv
cfr/mtp_cfr_marker.sv
cfr/mtp_cfr_stage.sv
cfr/mtp_cfr_clip.sv
cfr/mtp_cfr.sv
cfr/mtp_cfr_peak.sv
cfr/mtp_cfr_queue.sv
cfr/mtp_cfr_generator.sv
cfr/mtp_cfr_pulse_store.sv
