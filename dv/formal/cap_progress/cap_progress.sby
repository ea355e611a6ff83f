[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS mtp_pkg.sv mtp_fifo.sv mtp_ram_sp.sv fakeram7_256x256.sv mtp_cap_arb.sv mtp_cap_slots.sv mtp_cap.sv mtp_fv_cap_progress.sv --top mtp_fv_cap_progress
cutpoint -blackbox
prep -top mtp_fv_cap_progress
cutpoint w:u_cap.u_arb.used_q w:u_cap.u_arb.win_count_q

[files]
../../../rtl/pkg/mtp_pkg.sv
../../../rtl/common/mtp_fifo.sv
../../../rtl/common/mtp_ram_sp.sv
../../../rtl/cap/mtp_cap_arb.sv
../../../rtl/cap/mtp_cap_slots.sv
../../../rtl/cap/mtp_cap.sv
../cap_arb/fakeram7_256x256.sv
mtp_fv_cap_progress.sv
