# Metope-DFE build targets

PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS := mtp_dfe mtp_dfe_1ch

.PHONY: all lint test elab tables regs clean

all: lint test elab

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -F rtl/$*.f --top-module mtp_dfe
	slang -F rtl/$*.f --top mtp_dfe -Weverything -Wno-unused-but-set-net --quiet

test:
	MTP_BUILD=$(abspath $(BUILD))/sim $(PYTHON) -m pytest -n $(JOBS) -q dv

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -p "read_slang -DSYNTHESIS -F rtl/$*.f --top mtp_dfe; tcl syn/elab.tcl"

tables:
	$(PYTHON) scripts/gen_tables.py

regs:
	$(PYTHON) scripts/gen_regs.py

clean:
	rm -rf $(BUILD)
