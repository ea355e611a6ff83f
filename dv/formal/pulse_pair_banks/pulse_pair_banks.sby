[options]
mode bmc
# Bounded. The first wide allocation comes at step 39, and each step past 56 takes a minute or more
depth 56

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS mtp_pkg.sv mtp_cfg_reg_pkg.sv mtp_delay.sv mtp_ram_sp.sv mtp_ram_1r1w.sv mtp_mag.sv mtp_recip.sv fakeram7_64x256.sv fakeregfile_128x64.sv mtp_cfg_commit.sv mtp_cfg_banks.sv mtp_cfr_pkg.sv mtp_cfr_marker.sv mtp_cfr_peak.sv mtp_cfr_queue.sv mtp_cfr_generator.sv mtp_cfr_stage.sv mtp_cfr_pulse_store.sv mtp_fv_pulse_pair_banks.sv --top mtp_fv_pulse_pair_banks
prep -top mtp_fv_pulse_pair_banks
flatten
# The power comparisons of both peak qualifiers are free, and the harness takes the wide
# ones equal across the halves
cutpoint w:g_half[0].u_stage.u_peak.above_q w:g_half[0].u_stage.u_peak.left_ok_q w:g_half[0].u_stage.u_peak.right_ok_q w:g_half[0].u_stage.u_peak.wide_above_q w:g_half[0].u_stage.u_peak.wide_left_ok_q* w:g_half[0].u_stage.u_peak.wide_right_ok_q* w:g_half[0].u_stage.u_peak.lane1_larger_q
cutpoint w:g_half[1].u_stage.u_peak.above_q w:g_half[1].u_stage.u_peak.left_ok_q w:g_half[1].u_stage.u_peak.right_ok_q w:g_half[1].u_stage.u_peak.wide_above_q w:g_half[1].u_stage.u_peak.wide_left_ok_q* w:g_half[1].u_stage.u_peak.wide_right_ok_q* w:g_half[1].u_stage.u_peak.lane1_larger_q
opt_clean
# Memories are mapped here, because the late mapping leaves counterexample inputs unnamed
memory_map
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
mtp_fv_pulse_pair_banks.sv
