# Metope-DFE build targets

PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS := mtp_dfe mtp_dfe_1ch

.PHONY: all lint test elab timing tables regs clean

all: lint test elab

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -F rtl/$*.f --top-module mtp_dfe
	slang -F rtl/$*.f --top mtp_dfe -Wextra -Werror --quiet

test:
	MTP_BUILD=$(abspath $(BUILD))/sim $(PYTHON) -m pytest -n $(JOBS) -q dv

elab: $(addprefix elab-,$(BUILDS))

MACRO_LIBS = $(foreach macro,fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64,$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

elab-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the macro views cannot be read"; exit 1; }
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -p "$(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);) read_slang -DSYNTHESIS -F rtl/$*.f --top mtp_dfe; tcl syn/elab.tcl"

timing:
	syn/unit_timing.sh

tables:
	$(PYTHON) scripts/gen_tables.py

regs:
	$(PYTHON) scripts/gen_regs.py

clean:
	rm -rf $(BUILD)
