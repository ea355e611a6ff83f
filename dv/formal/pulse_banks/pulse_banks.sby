[options]
mode prove
# Induction closes within four steps, and twelve lets the base case reach the test bug
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS mtp_pkg.sv mtp_cfg_reg_pkg.sv mtp_delay.sv mtp_ram_sp.sv mtp_ram_1r1w.sv mtp_mag.sv mtp_recip.sv fakeram7_64x256.sv fakeregfile_128x64.sv mtp_cfg_commit.sv mtp_cfg_banks.sv mtp_cfr_pkg.sv mtp_cfr_marker.sv mtp_cfr_peak.sv mtp_cfr_queue.sv mtp_cfr_generator.sv mtp_cfr_stage.sv mtp_cfr_pulse_store.sv mtp_fv_pulse_banks.sv --top mtp_fv_pulse_banks
prep -top mtp_fv_pulse_banks
flatten
# The power comparisons of the peak qualifier are free, so any pattern of peaks is allowed
cutpoint w:u_stage.u_peak.above_q w:u_stage.u_peak.left_ok_q w:u_stage.u_peak.right_ok_q
opt_clean

[files]
../../../rtl/pkg/mtp_pkg.sv
../../../rtl/cfg/mtp_cfg_reg_pkg.sv
../../../rtl/common/mtp_delay.sv
../../../rtl/common/mtp_ram_sp.sv
../../../rtl/common/mtp_ram_1r1w.sv
../../../rtl/common/mtp_mag.sv
../../../rtl/common/mtp_recip.sv
../../../rtl/common/macros/fakeram7_64x256.sv
../../../rtl/common/macros/fakeregfile_128x64.sv
../../../rtl/cfg/mtp_cfg_commit.sv
../../../rtl/cfg/mtp_cfg_banks.sv
../../../rtl/cfr/mtp_cfr_pkg.sv
../../../rtl/cfr/mtp_cfr_marker.sv
../../../rtl/cfr/mtp_cfr_peak.sv
../../../rtl/cfr/mtp_cfr_queue.sv
../../../rtl/cfr/mtp_cfr_generator.sv
../../../rtl/cfr/mtp_cfr_stage.sv
../../../rtl/cfr/mtp_cfr_pulse_store.sv
mtp_fv_pulse_banks.sv
