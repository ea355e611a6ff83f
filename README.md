# Metope-DFE

Metope-DFE is a four-chain transmit digital front end for 5G NR radio units, written in
SystemVerilog for one 368.64 MHz clock. Each chain takes two carriers at 122.88 Msps,
upconverts and sums them, cancels their peaks in three stages and a clipper, interpolates to
737.28 Msps, predistorts with a double-buffered LUT actuator and drives its DAC port with two
samples per clock. One observation path captures the reference and feedback of one chain at a
time into a shared capture memory. Time alignment, an adaptation engine with a single-precision
Cholesky solver and a coefficient manager turn each capture into a damped, checked LUT update
for that chain, and software can export captures and import tables over AXI4.

```
 carrier AXIS x2 --> DUC --> CFR (3 stages + clipper) --> HB x2 --> DPD --> OUT --> DAC port
 (per chain)          ^          ^ pulse banks              |        ^ LUT    |  PA enable, ramp
                      |          |                          |ref     |        |  PA fault
 APB --> CFG/SCHED ---+----------+--------------------------+--------+--------+
          | jobs, commands, irq                             v        | LUT writes, bank select
 feedback --> OBS (switch, DC, screen) --> writers --> CAPTURE MEMORY + ARBITER
                                                          |        |
                                  ALIGN (correlate, Farrow) <--+        +--> AXI4 manager
                                       | sums, aligned stream              (export, import)
                                  ADAPT (basis, Gram, Cholesky) --> COEF (judge, damp, LUT)
```

## Status

This release builds every unit of the block and runs them at the top level: the transmit path
with crest reduction and PA protection, the register file, capture with export and table
import, and the adaptation loop with its scheduler. The reset reaches the units through a
registered tree. CI runs lint, the instrumented tests with the coverage report, elaboration,
the SymbiYosys proofs and the mutants. Synthesis of the whole design has not finished, and
the unit layout flow (`make pnr`) has two finished layouts so far. `doc/known_issues.rst`
lists what is missing, every weakness found and every figure that is not met.

Working now:

- APB4 register file with shadow, pending and committed configuration, commit at a carrier
  strobe with a marker that travels with the samples, PSLVERR on unmapped, read-only and
  refused accesses, event counters and interrupts.
- Two carriers per chain: polyphase interpolation by three with four bandwidth classes, 32-bit
  NCO, mixer, gain and sum, with underflow insertion and counting.
- CFR with three peak-cancellation stages of eight pulse generators each, double-buffered
  pulse banks imported over AXI, and a hard clipper, all at a fixed depth.
- Half-band interpolation by two and the eight-branch LUT predistorter with linear
  interpolation, double-buffered banks and bypass.
- Output gain with saturation, DAC valid and a fixed latency of 688 clocks in every mode.
- PA protection: peak and average power detectors, a gain ramp, and a ramp to zero within
  32 clocks of a PA fault or over-power event, with a latched fault and interrupt.
- Observation select with settle time, DC removal, capture writers, screening and
  drop/saturation marks.
- Capture memory of 2,048 words of 256 bits with slots, and an arbiter with a deadline stage,
  a windowed bandwidth regulator and a weighted round robin.
- AXI4 manager: capture export in INCR bursts that never cross 4 KB, and LUT, pulse and
  coefficient table import.
- Adaptation job scheduler: per-chain interval timers, round robin over due chains, software
  job requests, and the next job's capture while the engine works on another chain.
- Time alignment: coarse delay by 16 complex correlator lanes over up to 512 lags at both ends
  of the capture, a confidence figure from the peak's sharpness, fine delay at 1/64 sample
  with a cubic Farrow interpolator, and the gain and NMSE sums.
- Adaptation engine: basis functions for up to 24 coefficients over memory and cross-term
  branches, 16 complex MAC lanes with 48-bit accumulators, one shared exponent, and pipelined
  IEEE single add, multiply and reciprocal square root for the NMSE, the unregularized pivot
  test and the regularized Cholesky solve.
- Coefficient manager: NMSE judging with a noise-floor correction and averaging, damping,
  Horner conversion to LUT entries, bank swap, rollback, three-reject freeze and aborts on PA
  faults and configuration changes.

## Layout

| folder | content |
|---|---|
| `rtl/` | the RTL, one folder per unit, with `mtp_dfe.f` (four chains) and `mtp_dfe_1ch.f` (one chain) |
| `dv/` | cocotb testbenches, the Python reference model (`dv/model`), the harness (`dv/harness`) and the mutant table |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst` |
| `sw/` | register description and the generated C header `sw/include/mtp_dfe_regs.h` |
| `syn/` | elaboration checks, the per-unit timing script, the whole-design synthesis, the unit layout flow (`syn/pnr`) and the gate-level netlist preparation (`syn/gl`) |
| `scripts/` | table and register generators, mutant runner |

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, and Python 3.11 with the packages
in `dv/requirements.txt`. The ASAP7 platform of the OpenROAD flow must be at `$FLOW_HOME` for
the macro views used by `make elab`.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | every cocotb and model test under `dv/` through pytest |
| `make coverage` | the same tests instrumented for line and user coverage, then the coverage report against 90% of lines and branches and the cover points |
| `make formal` | every SymbiYosys proof under `dv/formal`, and each proof again on a copy with its deliberate test bug, which must fail |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make timing` | per-unit synthesis and setup timing before layout (not part of CI) |
| `make synth` | synthesis of every distinct module of both builds with the RAM macros, and setup timing of each linked build (not part of CI) |
| `make pnr` | one OpenROAD layout per entry of `PNR_UNITS`, then the layout table (not part of CI) |
| `make pnr-report` | the layout table from the reports of finished runs |
| `make gl-reset GL_NETLIST=...` | Icarus reset check of a synthesized netlist with the ASAP7 cell models (not part of CI) |
| `make gl-sim GL_NETLIST=...` | a top-level cocotb test on the flattened netlist in Verilator (not part of CI) |
| `.ci/run` | installs the Python packages into a virtual environment and runs lint, elab, the instrumented tests with the coverage report, the proofs and the mutants, ending with a count line |

The test command of CI is `bash .ci/run`.

## Measured results

Every figure below was measured by `make test` on the current RTL, in the test named.

| figure | target | measured | test |
|---|---|---|---|
| DUC image rejection, worst class | >= 60 dB | 71.4 dB (class 3) | `dv/units/duc`, `filter_response` |
| DUC passband ripple, worst class | <= 0.1 dB | 0.041 dB (class 3) | `dv/units/duc`, `filter_response` |
| NCO spurs | <= -80 dBc | -98.0 dBc | `dv/units/duc`, `nco_spurs` |
| image rejection at the DAC port | >= 60 dB | 71.7 dB | `dv/tests/test_top_transmit.py`, `image_rejection_and_nco_spurs` |
| carrier-to-DAC latency | fixed in every mode | 688 clocks in every mode tested, CFR stages included | `dv/tests/test_top_transmit.py`, `latency_*` |
| CFR PAR at 0.01% CCDF, two NR carriers | <= 7.0 dB | 6.87 dB | `dv/tests/test_top_cfr.py`, `par_and_evm_targets` |
| EVM per carrier after CFR | <= 3% | 1.53 to 2.45% | `dv/tests/test_top_cfr.py`, `par_and_evm_targets` |
| DAC output at zero after a PA fault at the pin | within 32 clocks | 22 clocks | `dv/tests/test_top_pa.py`, `pin_fault_mid_traffic` |
| DAC output at zero after a peak or average over-power | within 32 clocks | 27 and 31 clocks | `dv/tests/test_top_pa.py` |
| capture samples lost at full load | none | none | `dv/tests/test_top_capture.py`, `full_load_window_*` |
| export share per window at full load | within 2% of the window | exactly the budget in 20 windows of 256 and 5 of 4,096 | `dv/tests/test_top_capture.py`, `full_load_window_*` |
| ACLR after three adaptation cycles, two NR carriers through the CFR | >= 45 dBc | 49.35 dBc (33.87 before, then 43.65 and 48.18) | `dv/tests/test_top_adapt.py`, `predistortion_target` |
| worst true NMSE step of a committed update, 30 dB feedback SNR, saturated, dropped and misaligned captures | <= 1 dB worse | 0.34 dB worse, over 12 jobs with 6 updates | `dv/tests/test_top_adapt.py`, `robustness_noise_and_impairments` |
| capture samples lost, alignment job beside full-load export | none | none, export share within 1 word of the budget per window | `dv/tests/test_top_align.py` |
| four chains adapting while export saturates | every chain served in round robin | jobs ended in the order 0, 1, 2, 3, 0 with 220 exports intact | `dv/tests/test_top_adapt_four.py` |

`make timing` synthesizes each unit on its own at the ASAP7 slow corner and times it with
OpenSTA against 2.713 ns. Every unit meets it, the CFR with the least slack (835 ps, one
pulse-tap multiply in a generator) and then the DUC (968 ps, one coefficient multiply). The
adaptation units meet it too: time alignment with 1,052.7 ps (a correlator lane), the
adaptation engine with 942.7 ps (a mantissa multiply in the NMSE task) and the coefficient
manager with 1,457.2 ps. These figures are before layout, with no wire load and an ideal
clock, and paths between units are not timed.

`make synth` elaborates each build whole with slang and then synthesizes every distinct
module once: the DUC, CFR, DPD and output stage of one chain, the chain itself, the seven
shared units and the top level, each flattened inside and kept apart from the others. Every
array over 4,096 bits goes into a fakeram macro, and the cells are the ASAP7 RVT cells at the
slow corner. A module's netlist is kept under a key made of its elaborated RTLIL and its
sources, so the one-chain build reuses what it shares with the four-chain build, and a run
after an RTL change synthesizes only the modules it touched. The linked netlist of each build
is timed whole with OpenSTA against 2.713 ns, paths between units included, on data pins only
and with no input or output delays. The reset nets are listed apart with the reset pins they
drive and are not timed, because their recovery and removal checks wait for layout.

No `make synth` run has finished a build yet. On a shared machine the run was stopped after
the modules below, so neither build has been timed whole, and the DUC, CFR, DPD, time
alignment, the adaptation engine and the four-chain coefficient manager have no figures from
it (see `doc/known_issues.rst`).
The synthesis times were taken on that loaded machine and only show the order of magnitude.

| module | build | cells | macros | area (µm²) | synthesis (s) |
|---|---|---:|---:|---:|---:|
| top level | one chain | 189 | 0 | 24.7 | 8 |
| top level | four chains | 237 | 0 | 33.1 | 8 |
| chain (wrapper only) | both | 0 | 0 | 0.0 | 7 |
| OUT (per chain) | both | 23,544 | 0 | 2,853.5 | 140 |
| CFG | one chain | 27,134 | 0 | 4,097.5 | 165 |
| CFG | four chains | 35,237 | 0 | 5,134.6 | 540 |
| OBS | one chain | 30,709 | 0 | 4,067.9 | 344 |
| OBS | four chains | 31,158 | 0 | 4,082.8 | 697 |
| CAP | both | 23,208 | 8 | 25,411.9 | 108 |
| DMA | one chain | 11,778 | 0 | 1,682.4 | 111 |
| DMA | four chains | 11,706 | 0 | 1,679.6 | 98 |
| COEF | one chain | 31,529 | 4 | 5,401.8 | 1,074 |

The last whole run of the earlier `make synth`, on the one-chain build before time
alignment, the engine and the coefficient manager were wired in, gave 1,043,103 cells, 17
macros and 168,652.3 µm². The DUC, CFR and DPD had 177,396, 362,684 and 389,036 cells, and
every data path met 2.713 ns with 913.7 ps of slack at worst (a pulse-tap multiply in a CFR
generator).

The adaptation jobs of `predistortion_target` adapt branches 0, 1 and 2 with orders 4, 2 and
2 (8 coefficients), mu = 1, lambda = 2^-20 and a lag range of 512, on 2,048-sample captures.
Each took 76,043 clocks from its capture start (ADAPT_CYCLES), and the first one, which only
measures the NMSE, took 65,801. The step counts below were measured in the unit tests, with
the configuration named.

| step | clocks | budget | test |
|---|---|---|---|
| alignment, 512 lags at both ends, N = 2,048 | 64,705 | about 70,000 | `dv/units/align`, `first_cycle_job_and_clock_count` |
| Gram accumulation, 24 coefficients, N = 2,048 | about 45,000 (22 a sample) | about 45,000 | `dv/units/adapt`, `solve_nr_captures` |
| both factorizations and the substitutions, 24 coefficients | 9,434 | under 25,000 | `dv/units/solve` |
| whole solve task, 24 coefficients, N = 2,048 | 55,345 | | `dv/units/adapt`, `solve_nr_captures` |
| update (damping, 512 LUT entries, swap) | 1,168 to 5,360 | about 3,000 | `dv/units/coef` |

## Verification

`make formal` proves these properties with SymbiYosys over the RTL as it is, with the other
side of every interface free within the rules of the specification. Each proof also runs on a
copy with one deliberate test bug, and the target fails unless that run finds a
counterexample. The same properties run as assertions in `make test`. The verification notes
(`doc/verification.rst`, section Formal proofs) give the sizes, the run times and what each
proof leaves out.

| proof | what is proven | engine | depth |
|---|---|---|---|
| `cap_arb` | no capture word dropped or written twice, no writer FIFO overflow, an urgent writer granted within 2 cycles | smtbmc yices | unbounded (k = 8) |
| `cap_progress` | a reader within its budget granted within 50 cycles, a writer with words within 115 | smtbmc yices | unbounded (k = 10) |
| `cap_slots` | a slot allocated only when free, freed exactly when every owner released it, no write into an owned slot, a length change included | smtbmc yices | unbounded (k = 6) |
| `pulse_banks` | no pulse row written into a bank that a generator, the stage or a configuration with CFR on uses, and a pulse keeps its bank | smtbmc yices | unbounded (k = 12) |
| `lut_banks` | no LUT write into a bank that a pair in flight or the owned select uses, one bank for both lanes and all branches of a pair, the merge of manager and import writes | abc pdr | unbounded |
| `coef_jobs` | every accepted job ends once with one slot release, and an abort ends it within 19 clocks at the harness's unit bounds | abc pdr | unbounded |

`make coverage` instruments the tests of `make test` for Verilator line and user coverage and
merges every simulation, unit and top level, over the RTL of the four-chain build. In the CI
run of this release it reached 99.4% of lines (5,295 of 5,329) and 98.9% of branches (2,176
of 2,201), against 90% each, with 18 exclusions listed with their reasons in
`dv/cover/exclusions.tsv`. The lowest unit is the top level, with 90.7% of lines and 87.5% of
branches. All 73 cover points of the test plan were hit. The test plan (`doc/test_plan.rst`,
section Coverage) gives each unit's figures and says what Verilator counts as a branch.

The 30 mutants of `dv/mutants.tsv` are deliberate one-line test bugs, each applied to a copy
of `rtl/` and run against its test. In that CI run 25 were killed, M10 and M17 survived and
are proved equivalent by eqy (`dv/mutants_equiv`), and M12 and M26 survived and are waived
with their reasons. M14 was not killed: its DPD unit test ran into the wall-clock limit,
because the write queue waited until the simulated-time limit of each case. The test now
fails a drain that takes no write for 1,024 cycles, and M14 was rerun on its own afterwards
(see `doc/known_issues.rst`).

`.ci/run` on a clean clone with an empty HOME, on 8 cores, took 2,441 s and ended with 321
passed and 1 failed (M14 above), against an aim of half an hour. The instrumented test run
alone took 2,395 s.

## Place and route

One chain is about a million cells and the four-chain build about four million, while the
OpenROAD flow needs about 18 GB for 60,000 cells. So we lay out unit by unit on this 24 GB
machine. `make pnr` runs the stock OpenROAD flow for ASAP7 at `$FLOW_HOME` once per entry of
`PNR_UNITS`, from `syn/pnr/config.mk` (with `UNIT` naming the layout) and
`syn/pnr/constraint.sdc`. Each run keeps its own work folder under `$(BUILD)/pnr/<unit>`. A
unit whose ports are all packed is its own top. The others go through a wrapper in
`syn/pnr/` that only instantiates them and packs their array ports. A large unit is laid out
through the modules it repeats, so one layout holds a single CFR pulse generator, for example,
and not the eight of a stage.

The constraints are the same for every layout. The clock is 2.713 ns with 50 ps of setup and
10 ps of hold uncertainty. Every input and output gets a third of the period as its maximum
delay and 20 ps as its minimum delay, referenced to the clock pin of one register of the unit,
because the neighbouring units hang on the same clock tree. There are no timing exceptions.
Both corners are timed: WC (slow cells, 0.63 V, 100 °C) and BC (fast cells, 0.77 V, 25 °C).
Arrays over 4,096 bits become fakeram macros, which the flow places with a 2 µm halo.

A layout passes when every net is routed, the detailed router reports no DRC violation and
no setup or hold slack is negative at either corner. The flow stops with an error on an
unrouted net. After the flow, OpenROAD runs `syn/pnr/corner_slack.tcl` on the routed database
with its extracted parasitics and writes the worst slack of each path group per corner.
`make pnr-report` (`syn/pnr_report.py`) reads these reports into the table below and fails
on a miss or on a report it cannot read.

Two layouts have finished so far, and both pass. The table is the output of
`make pnr-report PNR_UNITS="cfr_generator dma"`. Cells and area leave out the filler cells,
and the run time is the sum of the flow's stages on a shared machine.

| unit | cells | macros | area (µm²) | routed nets | DRC | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | run time (min) | result |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| cfr_generator | 13,742 | 0 | 1,683.2 | 13,796 | 0 | 633.6 | 7.4 | 761.4 | 5.1 | 95 | pass |
| dma | 13,603 | 0 | 1,839.8 | 13,320 | 0 | 627.0 | 18.5 | 751.5 | 8.9 | 98 | pass |

The `cfr_generator` layout holds one CFR pulse generator (`mtp_cfr_generator`), the module
with the least setup slack before layout (`make timing`). The `dma` layout holds the AXI
manager (`mtp_dma`) with the parameters of the four-chain build. The other layouts started
from this release have not finished. Their cell counts and areas are those of the flow's own
synthesis (stage 1 of `make pnr`), before placement and buffering.

| layout | modules | cells after synthesis | macros | area after synthesis (µm²) | state |
|---|---|---:|---:|---:|---|
| `duc_fir` | one rail of the DUC polyphase filter (`mtp_duc_fir`) | 33,962 | 0 | 4,285.7 | started |
| `cfr_parts` | CFR peak engine, clipper and one pulse store | 40,822 | 2 | 9,391.5 | synthesized only |

These modules are in no layout yet:

| module | reason |
|---|---|
| register file and scheduler (`mtp_cfg`), output stage (`mtp_out`), observation path (`mtp_obs`), capture memory with its macros and arbiter (`mtp_cap`), coefficient manager (`mtp_coef`) | small enough to lay out whole, not started yet |
| CFR stage glue (`mtp_cfr_stage` around its generators: allocation, row-0 copy, generator sum, delay RAM) and `mtp_cfr` | the stage holds eight generators, far past the size a layout can take here, and no reduced layout of the glue has been made |
| DUC NCO (`mtp_duc_nco`), the carrier's coefficient select, mixer and gain, and `mtp_duc` | not started yet, and a whole carrier holds two filter rails |
| half-band (`mtp_dpd_hb`) and one predistorter branch (`mtp_dpd_branch`) | not started yet |
| correlator lane and Farrow filter (`mtp_align_lane`, `mtp_align_farrow`), the rest of `mtp_align` | not started yet |
| a slice of the Gram lanes and the solver with its floating-point pipelines (`mtp_adapt_*`) | not started yet |
| top levels (`mtp_dfe`, `mtp_chain`, `mtp_lut_wr_merge`) and the four-chain build | far past the size a layout can take here |

## Gate-level checks

The gate-level checks run on a synthesized netlist named by `GL_NETLIST`. `make gl-reset`
starts it from unknown flop values in Icarus with the ASAP7 cell models (the `*RVT*.v` and
`empty.v` files of the platform) and the fakeram simulation models. Every input is held at
zero and `rst_n` low for 16 clocks, and the check fails if a control output is unknown in the
last reset clock or in any of the 200 clocks after the release. For `mtp_dfe` the control
outputs are carrier ready, DAC valid, PA enable, IRQ, APB ready and every AXI valid and ready.
`make gl-sim` reads the netlist into Yosys with the cell functions of the Liberty files,
flattens it and runs a cocotb test on it in Verilator, with random initial values as in
`make test`. For `mtp_dfe` that is `one_carrier_bypass`, which compares the DAC port
bit-exact with the model. The defaults (`GL_TOP=mtp_dfe`, `GL_PARAMS=NumChains=1`,
`GL_SIM=transmit`) fit the one-chain netlist, for example
`make gl-sim GL_NETLIST=build/synth/mtp_dfe_1ch/netlist.v`.

The one-chain netlist of `make synth` was not ready when these targets were written, so
neither check has run on it. Both have run on the netlist of the AXI manager from the flow's
synthesis, with `GL_TOP=mtp_dma GL_PARAMS=NumChains=4 GL_SIM=dma`:

| target | netlist | cases | result |
|---|---|---|---|
| `make gl-reset` | `mtp_dma` after synthesis, 12,119 cells | every control output of the manager after reset | passed |
| `make gl-reset` | `mtp_dma` after routing (`6_final.v` of the `dma` layout) | the same | passed |
| `make gl-sim` | `mtp_dma`, flattened | `dma_export_regions`, `dma_import_lut`, `dma_reset_mid_transfer` | 3 passed, 0 failed |
