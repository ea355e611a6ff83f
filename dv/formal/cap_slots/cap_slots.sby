[options]
mode prove
# Induction closes within four steps, and six lets the base case reach the test bug
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS mtp_pkg.sv mtp_fifo.sv mtp_ram_sp.sv fakeram7_256x256.sv mtp_cap_arb.sv mtp_cap_slots.sv mtp_cap.sv mtp_obs_dc.sv mtp_obs_screen.sv mtp_obs_power.sv mtp_obs_ratio.sv mtp_obs.sv mtp_fv_cap_slots.sv --top mtp_fv_cap_slots
prep -top mtp_fv_cap_slots

[files]
../../../rtl/pkg/mtp_pkg.sv
../../../rtl/common/mtp_fifo.sv
../../../rtl/common/mtp_ram_sp.sv
../../../rtl/common/macros/fakeram7_256x256.sv
../../../rtl/cap/mtp_cap_arb.sv
../../../rtl/cap/mtp_cap_slots.sv
../../../rtl/cap/mtp_cap.sv
../../../rtl/obs/mtp_obs_dc.sv
../../../rtl/obs/mtp_obs_screen.sv
../../../rtl/obs/mtp_obs_power.sv
../../../rtl/obs/mtp_obs_ratio.sv
../../../rtl/obs/mtp_obs.sv
mtp_fv_cap_slots.sv
