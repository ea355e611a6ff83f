# Metope-DFE build targets

PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS := mtp_dfe mtp_dfe_1ch mtp_dfe_2ch

.PHONY: all lint test coverage formal mutants elab timing synth pnr pnr-report pnr-synth-report gl gl-netlist gl-sim gl-reset tables regs judge-scatter judge-sweep judge-sweep-bug judge-limit-variance clean

all: lint test elab

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -F rtl/$*.f --top-module mtp_dfe
	slang -F rtl/$*.f --top mtp_dfe -Wextra -Werror --quiet

test:
	MTP_BUILD=$(abspath $(BUILD))/sim $(PYTHON) -m pytest -n $(JOBS) --dist worksteal -q dv

formal:
	TMPDIR=/tmp $(PYTHON) scripts/formal.py --build $(abspath $(BUILD))/formal --jobs $(JOBS) \
	  $(if $(PROOFS),--only $(PROOFS))

# Each mutant of dv/mutants.tsv on its own copy of rtl/, against its test
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

# The instrumented run and then the report, which also runs when a test failed
coverage:
	rm -rf $(BUILD)/sim/coverage $(BUILD)/sim/coverage_report
	MTP_COVERAGE=1 MTP_BUILD=$(abspath $(BUILD))/sim $(PYTHON) -m pytest -n $(JOBS) --dist worksteal -q dv; \
	status=$$?; \
	$(PYTHON) scripts/coverage.py $(BUILD)/sim && exit $$status

elab: $(addprefix elab-,$(BUILDS))

MACRO_LIBS = $(foreach macro,fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64,$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

elab-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the macro views cannot be read"; exit 1; }
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -p "$(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);) read_slang -DSYNTHESIS -F rtl/$*.f --top mtp_dfe; tcl syn/elab.tcl"

timing:
	syn/unit_timing.sh

# Missing modules are synthesized this many at a time. A run of a large unit holds over 1 GB.
SYNTH_JOBS ?= 2

# Both builds are synthesized and timed whole. The one-chain build reuses the modules it
# shares with the four-chain build, and it runs even when the first fails on timing.
synth:
	BUILD=$(abspath $(BUILD))/synth FILELIST=mtp_dfe JOBS=$(SYNTH_JOBS) PYTHON=$(PYTHON) syn/synth.sh; \
	status=$$?; \
	BUILD=$(abspath $(BUILD))/synth FILELIST=mtp_dfe_1ch JOBS=$(SYNTH_JOBS) PYTHON=$(PYTHON) syn/synth.sh && \
	exit $$status

# Unit layouts, one ORFS run per unit under $(BUILD)/pnr/<unit>
PNR_UNITS ?= cfr_generator dma out duc_nco dpd_hb obs top_logic fp_i2f cap duc_fir align_power align_control align_reader
PNR_SYNTH_UNITS ?= cfg coef cfr_parts align_parts solve_fp dpd_branch adapt_solve solve_parts
NUM_CORES ?= 3
PNR_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/pnr/config.mk) UNIT=$* \
  WORK_HOME=$(abspath $(BUILD))/pnr/$* NUM_CORES=$(NUM_CORES)

pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(PYTHON) syn/pnr_report.py $(abspath $(BUILD))/pnr $(PNR_UNITS)

pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the flow cannot be found"; exit 1; }
	mkdir -p $(BUILD)/pnr/$*
	$(PNR_FLOW)
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr/corner_slack.tcl) RUN_LOG_NAME_STEM=6_corner_slack

pnr-report:
	$(PYTHON) syn/pnr_report.py $(abspath $(BUILD))/pnr $(PNR_UNITS)

# Stage 1 only, for the layouts that have not run in full
pnr-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the flow cannot be found"; exit 1; }
	mkdir -p $(BUILD)/pnr/$*
	$(PNR_FLOW) synth

pnr-synth-report:
	$(PYTHON) syn/pnr_report.py --synthesis $(abspath $(BUILD))/pnr $(PNR_SYNTH_UNITS)

# Gate-level checks on a synthesized netlist. GL_SIM names the cocotb check in
# dv/gl/run_gl.py that Verilator runs on the netlist with its cells as logic.
# GL_WITH_RTL=1 lets RTL stand in for the units that the netlist does not define, or
# that GL_UNITS, a list of units with the top among them, leaves out.
# The reset check runs in Icarus on the same logic, or with GL_CELLS=models on the
# ASAP7 cell models, which need about twice the memory. GL_UNKNOWN_PARTS names the
# part types whose outputs it holds unknown.
GL_NETLIST ?=
GL_TOP ?= mtp_dfe
GL_PARAMS ?= NumChains=1
GL_SIM ?= transmit
GL_JOBS ?= 2
GL_WITH_RTL ?=
GL_UNITS ?=
GL_CELLS ?= logic
GL_UNKNOWN_PARTS ?=
GL_LOGIC = $(abspath $(BUILD))/gl/$(GL_TOP)_logic.v

gl: gl-reset gl-sim

gl-netlist:
	@test -n "$(GL_NETLIST)" || { echo "GL_NETLIST is not set"; exit 1; }
	$(PYTHON) syn/gl/gl_netlist.py $(GL_NETLIST) $(GL_LOGIC) --top $(GL_TOP) --jobs $(GL_JOBS) \
	  $(addprefix --parameter ,$(GL_PARAMS)) $(if $(GL_UNITS),--units $(GL_UNITS))

gl-sim: gl-netlist
	MTP_BUILD=$(abspath $(BUILD))/sim $(PYTHON) dv/gl/run_gl.py $(GL_SIM) $(GL_LOGIC) --jobs $(GL_JOBS) \
	  $(if $(GL_WITH_RTL),--with-rtl)

gl-reset: $(if $(filter logic,$(GL_CELLS)),gl-netlist)
	@test -n "$(GL_NETLIST)" || { echo "GL_NETLIST is not set"; exit 1; }
	$(PYTHON) dv/gl/reset_check.py $(if $(filter logic,$(GL_CELLS)),$(GL_LOGIC) --logic,$(GL_NETLIST)) \
	  $(abspath $(BUILD))/gl/reset --top $(GL_TOP) $(if $(GL_UNKNOWN_PARTS),--unknown-parts $(GL_UNKNOWN_PARTS))

tables:
	$(PYTHON) scripts/gen_tables.py
	$(PYTHON) scripts/gen_rsqrt_table.py

regs:
	$(PYTHON) scripts/gen_regs.py

judge-scatter:
	$(PYTHON) dv/model/judge_scatter.py --out $(BUILD)/judge_scatter --jobs 3

# JUDGE_SWEEP_ARGS takes further options, for example --reuse --rate-chains 0 to keep the bank
# placement of an earlier run and leave out the pooled accept rate, or --reuse --rate-only
JUDGE_SWEEP_ARGS ?=

judge-sweep:
	$(PYTHON) dv/model/judge_sweep.py --out $(BUILD)/judge_sweep --jobs 3 --export dv/tests/cases/judge_sweep_chains.json \
	  $(JUDGE_SWEEP_ARGS)

# Needs the bank placement of an earlier make judge-sweep. JUDGE_LIMIT_ARGS takes further
# options, for example --seeds 16
JUDGE_LIMIT_ARGS ?=

judge-limit-variance:
	$(PYTHON) dv/model/judge_limit_variance.py --placement $(BUILD)/judge_sweep/placement.npy \
	  --out $(BUILD)/judge_limit_variance --jobs 3 $(JUDGE_LIMIT_ARGS)

# Deliberate test bug: judge_sweep_chains must fail against a copy of rtl/ with the noise-only
# judge, and fail on the outcome rule, not only on the reference. A build error is no kill.
JUDGE_BUG := $(abspath $(BUILD))/judge_sweep_bug

judge-sweep-bug:
	rm -rf $(JUDGE_BUG) && mkdir -p $(JUDGE_BUG) && cp -r rtl $(JUDGE_BUG)/rtl
	patch -s -F 0 -d $(JUDGE_BUG)/rtl -p1 < dv/units/coef/noise_only_judge.patch
	@if MTP_RTL=$(JUDGE_BUG)/rtl MTP_BUILD=$(JUDGE_BUG)/sim PYTHONPATH=$(CURDIR)/dv:$(CURDIR)/dv/model:$(CURDIR)/dv/harness:$(CURDIR)/dv/units/coef \
	  $(PYTHON) -c 'import simrun, test_coef; simrun.run("mtp_coef", "tb_coef", [simrun.RTL / f for f in test_coef.SOURCES] + simrun.read_filelist("coef/coef.f"), "coef", testcase="judge_sweep_chains")' \
	  > $(JUDGE_BUG)/run.log 2>&1; then echo "judge_sweep_chains passed with the noise-only judge"; exit 1; fi
	@! grep -q MTP_BUILD_FAILED $(JUDGE_BUG)/run.log || { echo "build error, see $(JUDGE_BUG)/run.log"; exit 1; }
	@grep -E "outcome rule: .*(accepted|rolled back)$$" $(JUDGE_BUG)/run.log | sed 's/^.*outcome rule: //' || \
	  { echo "judge_sweep_chains failed, but no chain broke the outcome rule"; exit 1; }
	@grep -o "[0-9]* of [0-9]* chains break the outcome rule.*; first" $(JUDGE_BUG)/run.log

clean:
	rm -rf $(BUILD)
