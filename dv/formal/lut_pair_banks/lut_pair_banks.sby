[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS mtp_pkg.sv mtp_coef_pkg.sv mtp_cfg_reg_pkg.sv mtp_dpd_pkg.sv mtp_delay.sv fakeregfile_128x64.sv mtp_ram_1r1w.sv mtp_mag.sv mtp_dpd_hb.sv mtp_dpd_branch.sv mtp_dpd.sv mtp_fv_lut_pair_banks.sv --top mtp_fv_lut_pair_banks
prep -top mtp_fv_lut_pair_banks
flatten
opt -full
opt_clean -purge
# Memories are mapped here, because the late mapping leaves counterexample inputs unnamed
memory_map
opt_clean

[files]
../../../rtl/pkg/mtp_pkg.sv
../../../rtl/pkg/mtp_coef_pkg.sv
../../../rtl/cfg/mtp_cfg_reg_pkg.sv
../../../rtl/dpd/mtp_dpd_pkg.sv
../../../rtl/common/mtp_delay.sv
../../../rtl/common/macros/fakeregfile_128x64.sv
../../../rtl/common/mtp_ram_1r1w.sv
../../../rtl/common/mtp_mag.sv
../../../rtl/dpd/mtp_dpd_hb.sv
../../../rtl/dpd/mtp_dpd_branch.sv
../../../rtl/dpd/mtp_dpd.sv
mtp_fv_lut_pair_banks.sv
