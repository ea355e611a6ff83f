obs/mtp_obs_dc.sv
obs/mtp_obs_screen.sv
obs/mtp_obs_power.sv
obs/mtp_obs_ratio.sv
obs/mtp_obs.sv
