# M39 is equivalent: wide_above_q is read only together with enable_cmp_q, which is clear
# in the one clock after reset before wide_above_q is loaded, so its reset value never
# reaches an output. Run from the repository root after scripts/mutants.py run has made
# build/mutants/M39: sby -f -d build/equiv/M39 dv/mutants_equiv/M39.sby
[options]
mode prove

[engines]
abc pdr

[script]
read_slang mtp_pkg.sv mtp_delay.sv mtp_mag.sv mtp_recip.sv gold_peak.sv --top mtp_cfr_peak
rename mtp_cfr_peak gold
design -stash gold
read_slang mtp_pkg.sv mtp_delay.sv mtp_mag.sv mtp_recip.sv gate_peak.sv --top mtp_cfr_peak
rename mtp_cfr_peak gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc
miter -equiv -flatten -make_assert gold gate miter
read_verilog -formal M39_top.v
hierarchy -top equiv_top
proc
flatten
memory -nomap
memory_map
opt_clean
setundef -zero -init
async2sync

[files]
mtp_pkg.sv rtl/pkg/mtp_pkg.sv
mtp_delay.sv rtl/common/mtp_delay.sv
mtp_mag.sv rtl/common/mtp_mag.sv
mtp_recip.sv rtl/common/mtp_recip.sv
gold_peak.sv rtl/cfr/mtp_cfr_peak.sv
gate_peak.sv build/mutants/M39/rtl/cfr/mtp_cfr_peak.sv
dv/mutants_equiv/M39_top.v
