# M10 is equivalent: the rsp struct holds only rdata, so its default value is always overwritten.
# Run from the repository root after scripts/mutants.py run has made build/mutants/M10, with
# ${FLOW_HOME} written out, because eqy does not expand environment variables.
[options]

[gold]
read_liberty -lib ${FLOW_HOME}/platforms/asap7/lib/NLDM/fakeram7_256x256.lib
read_slang rtl/pkg/mtp_pkg.sv rtl/common/mtp_fifo.sv rtl/common/mtp_ram_sp.sv rtl/cap/mtp_cap_arb.sv rtl/cap/mtp_cap_slots.sv rtl/cap/mtp_cap.sv --top mtp_cap
prep -top mtp_cap
memory_map
opt_clean

[gate]
read_liberty -lib ${FLOW_HOME}/platforms/asap7/lib/NLDM/fakeram7_256x256.lib
read_slang build/mutants/M10/rtl/pkg/mtp_pkg.sv build/mutants/M10/rtl/common/mtp_fifo.sv build/mutants/M10/rtl/common/mtp_ram_sp.sv build/mutants/M10/rtl/cap/mtp_cap_arb.sv build/mutants/M10/rtl/cap/mtp_cap_slots.sv build/mutants/M10/rtl/cap/mtp_cap.sv --top mtp_cap
prep -top mtp_cap
memory_map
opt_clean

[strategy simple]
use sat
depth 2
