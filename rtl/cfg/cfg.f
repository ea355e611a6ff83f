cfg/mtp_cfg_reg_pkg.sv
cfg/mtp_cfg_commit.sv
cfg/mtp_cfg_events.sv
cfg/mtp_cfg_banks.sv
cfg/mtp_cfg_adapt.sv
cfg/mtp_cfg_sched.sv
cfg/mtp_cfg.sv
