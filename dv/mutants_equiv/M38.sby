# M38 is equivalent. The release and the mutant differ only in the reset value of
# play_high_q, whose one reader is `sounding`, which is clear while play_q is clear. This
# proof shows in both designs that while play_q is set, play_high_q holds the `above` of the
# last start, which no changed line drives, so `sounding` and every output are the same.
# The direct miter of the two generators (as for M39) did not close in 25 minutes of abc pdr.
# Run from the repository root after scripts/mutants.py run has made build/mutants/M38:
# sby -f -d build/equiv/M38 dv/mutants_equiv/M38.sby
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang mtp_pkg.sv gold_generator.sv --top mtp_cfr_generator
proc
expose w:play_q w:play_high_q w:starting w:above
rename mtp_cfr_generator gold
design -stash gold
read_slang mtp_pkg.sv gate_generator.sv --top mtp_cfr_generator
proc
expose w:play_q w:play_high_q w:starting w:above
rename mtp_cfr_generator gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
read_verilog -formal M38_inv.v
hierarchy -top equiv_inv
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync

[files]
mtp_pkg.sv rtl/pkg/mtp_pkg.sv
gold_generator.sv rtl/cfr/mtp_cfr_generator.sv
gate_generator.sv build/mutants/M38/rtl/cfr/mtp_cfr_generator.sv
dv/mutants_equiv/M38_inv.v
