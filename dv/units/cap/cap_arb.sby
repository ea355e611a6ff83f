[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS mtp_pkg.sv mtp_cap_arb.sv fv_cap_arb.sv --top fv_cap_arb
prep -top fv_cap_arb

[files]
../../../rtl/pkg/mtp_pkg.sv
../../../rtl/cap/mtp_cap_arb.sv
fv_cap_arb.sv
