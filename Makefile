# Metope-DFE build targets

PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS := mtp_dfe mtp_dfe_1ch

.PHONY: all lint test elab timing synth tables regs clean

all: lint test elab

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -F rtl/$*.f --top-module mtp_dfe
	slang -F rtl/$*.f --top mtp_dfe -Wextra -Werror --quiet

test:
	MTP_BUILD=$(abspath $(BUILD))/sim $(PYTHON) -m pytest -n $(JOBS) --dist worksteal -q dv

elab: $(addprefix elab-,$(BUILDS))

MACRO_LIBS = $(foreach macro,fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64,$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

elab-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the macro views cannot be read"; exit 1; }
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -p "$(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);) read_slang -DSYNTHESIS -F rtl/$*.f --top mtp_dfe; tcl syn/elab.tcl"

timing:
	syn/unit_timing.sh

# Both builds are synthesized and timed whole. The one-chain build reuses the modules it
# shares with the four-chain build, and it runs even when the first fails on timing.
synth:
	BUILD=$(abspath $(BUILD))/synth FILELIST=mtp_dfe PYTHON=$(PYTHON) syn/synth.sh; \
	status=$$?; \
	BUILD=$(abspath $(BUILD))/synth FILELIST=mtp_dfe_1ch PYTHON=$(PYTHON) syn/synth.sh && \
	exit $$status

tables:
	$(PYTHON) scripts/gen_tables.py
	$(PYTHON) scripts/gen_rsqrt_table.py

regs:
	$(PYTHON) scripts/gen_regs.py

clean:
	rm -rf $(BUILD)
