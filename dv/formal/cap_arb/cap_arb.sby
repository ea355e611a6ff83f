[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS mtp_pkg.sv mtp_fifo.sv mtp_ram_sp.sv fakeram7_256x256.sv mtp_cap_arb.sv mtp_cap_slots.sv mtp_cap.sv mtp_fv_cap_arb.sv --top mtp_fv_cap_arb
cutpoint -blackbox
prep -top mtp_fv_cap_arb

[files]
../../../rtl/pkg/mtp_pkg.sv
../../../rtl/common/mtp_fifo.sv
../../../rtl/common/mtp_ram_sp.sv
../../../rtl/cap/mtp_cap_arb.sv
../../../rtl/cap/mtp_cap_slots.sv
../../../rtl/cap/mtp_cap.sv
fakeram7_256x256.sv
mtp_fv_cap_arb.sv
