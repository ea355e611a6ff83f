[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS mtp_pkg.sv mtp_cfg_reg_pkg.sv mtp_cfg_commit.sv mtp_cfg_banks.sv mtp_fv_pair_banks.sv --top mtp_fv_pair_banks
prep -top mtp_fv_pair_banks
flatten
opt_clean

[files]
../../../rtl/pkg/mtp_pkg.sv
../../../rtl/cfg/mtp_cfg_reg_pkg.sv
../../../rtl/cfg/mtp_cfg_commit.sv
../../../rtl/cfg/mtp_cfg_banks.sv
mtp_fv_pair_banks.sv
