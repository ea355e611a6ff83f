coef/mtp_coef_store.sv
coef/mtp_coef_judge.sv
coef/mtp_coef_damp.sv
coef/mtp_coef_lut.sv
coef/mtp_coef_chains.sv
coef/mtp_coef_ctrl.sv
coef/mtp_coef.sv
