[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS mtp_pkg.sv mtp_coef_pkg.sv mtp_dpd_pkg.sv mtp_delay.sv mtp_fifo.sv fakeregfile_128x64.sv mtp_ram_1r1w.sv mtp_mag.sv mtp_fp_round.sv mtp_fp_mul.sv mtp_fp_add.sv mtp_fp_f2i16.sv mtp_coef_store.sv mtp_coef_judge.sv mtp_coef_damp.sv mtp_coef_lut.sv mtp_coef_chains.sv mtp_coef_ctrl.sv mtp_coef.sv mtp_lut_wr_merge.sv mtp_dpd_hb.sv mtp_dpd_branch.sv mtp_dpd.sv mtp_fv_coef_units.sv mtp_fv_lut_banks.sv --top mtp_fv_lut_banks
prep -top mtp_fv_lut_banks
flatten
# Data the properties never read is left free, and so is the store's init flag, which only
# gates acceptance
cutpoint w:u_coef.store_ready w:u_coef.res_value w:u_coef.eng_rd_data w:u_coef.judge_worse w:u_coef.judge_better w:u_coef.judge_form_ok w:u_coef.judge_disagree
prep -top mtp_fv_lut_banks
opt -full
opt_clean -purge
# Memories are mapped here, because the late mapping leaves counterexample inputs unnamed
memory_map
opt_clean

[files]
../../../rtl/pkg/mtp_pkg.sv
../../../rtl/pkg/mtp_coef_pkg.sv
../../../rtl/dpd/mtp_dpd_pkg.sv
../../../rtl/common/mtp_delay.sv
../../../rtl/common/mtp_fifo.sv
../../../rtl/common/macros/fakeregfile_128x64.sv
../../../rtl/common/mtp_ram_1r1w.sv
../../../rtl/common/mtp_mag.sv
../../../rtl/common/mtp_fp_round.sv
../../../rtl/common/mtp_fp_mul.sv
../../../rtl/common/mtp_fp_add.sv
../../../rtl/common/mtp_fp_f2i16.sv
../../../rtl/coef/mtp_coef_store.sv
../../../rtl/coef/mtp_coef_judge.sv
../../../rtl/coef/mtp_coef_damp.sv
../../../rtl/coef/mtp_coef_lut.sv
../../../rtl/coef/mtp_coef_chains.sv
../../../rtl/coef/mtp_coef_ctrl.sv
../../../rtl/coef/mtp_coef.sv
../../../rtl/top/mtp_lut_wr_merge.sv
../../../rtl/dpd/mtp_dpd_hb.sv
../../../rtl/dpd/mtp_dpd_branch.sv
../../../rtl/dpd/mtp_dpd.sv
../coef_jobs/mtp_fv_coef_units.sv
mtp_fv_lut_banks.sv
