# Metope-DFE

Metope-DFE is a four-chain transmit digital front end for 5G NR radio units, written in
SystemVerilog for one 368.64 MHz clock. Each chain takes two carriers at 122.88 Msps,
upconverts and sums them, cancels their peaks in up to three stages and a clipper,
interpolates to 737.28 Msps, predistorts with a double-buffered LUT actuator and drives its
DAC port with two samples per clock. One observation path captures the reference and feedback
of one chain at a time into a shared capture memory. Time alignment, an adaptation engine with
a single-precision Cholesky solver and a coefficient manager turn each capture into a damped,
checked LUT update for that chain, and software can export captures and import tables over
AXI4.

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

This is release 1.0 of the block (`CHANGELOG.md`) with the changes since: a fine delay
search that minimizes the NMSE, a judge that allows for the scatter of the NMSE from capture to
capture, one shared rounding stage for the floating-point units, a Gram lane module and a
faster CI run. Every unit runs at the top level, and the carrier-to-DAC latency is 688 clocks
in every mode the tests run. `doc/known_issues.rst` lists what is not built, not measured or
not met, with the reason for each. Most units have no finished layout, and the gate-level
checks ran on part of an earlier one-chain netlist only (sections Synthesis, Place and route
and Gate-level checks).

## Features

- APB4 register file with shadow, pending and committed configuration. A commit takes effect
  at a carrier strobe through a marker that travels with the samples. PSLVERR answers
  unmapped, read-only and refused accesses, and there are event counters and interrupts.
- Two carriers per chain: polyphase interpolation by three with four bandwidth classes (20,
  40, 60 and 100 MHz), 32-bit NCO, mixer, gain and sum, with underflow insertion and counting.
- CFR with up to three peak-cancellation stages of eight pulse generators each,
  double-buffered pulse banks of 255 taps imported over AXI, and a hard clipper that counts
  its clips, all at a fixed depth.
- Half-band interpolation by two and an eight-branch LUT predistorter (four memory taps, four
  cross terms, 64 entries with linear interpolation), with double-buffered banks and bypass.
- Output gain with saturation and PA protection: peak and average power detectors, a gain
  ramp, and a ramp to zero within 32 clocks (64 samples) of a PA fault or over-power event,
  with a latched fault and interrupt.
- Observation select with settle time, DC removal, capture writers, screening (saturation,
  drops, flatline, power ratio) and sample marks.
- Capture memory of 8,192 reference and 8,192 feedback samples in SRAM macros, with slots,
  and an arbiter with a deadline stage, a windowed bandwidth regulator (256 to 4,096 clocks)
  and a weighted round robin.
- AXI4 manager: capture export in INCR bursts that never cross 4 KB, and LUT, pulse and
  coefficient table import.
- Adaptation scheduler: per-chain interval timers, round robin over due chains, software job
  requests, and the next job's capture while the engine works on another chain.
- Time alignment: coarse delay from 16 correlator lanes over up to 512 lags at both ends of
  the capture, a confidence figure from the peak's sharpness, fine delay at 1/64 sample with
  a cubic Farrow interpolator, chosen by the correlation power over the interpolated reference
  energy, and the gain and NMSE sums.
- Adaptation engine: basis functions for up to 24 complex coefficients, 16 complex MAC lanes
  with 48-bit accumulators, one shared exponent, and pipelined IEEE single add, multiply and
  reciprocal square root for the NMSE, the unregularized pivot test and the regularized
  Cholesky solve.
- Coefficient manager: NMSE judging with a noise-floor correction, a per-capture scatter term
  and averaging over up to eight captures on each side, damping,
  Horner conversion to LUT entries, bank swap, rollback, a freeze after three rejects, and
  aborts on PA faults and configuration changes.

## Interface

The top level is `mtp_dfe`. Widths are for the shipped build with `NumChains` = 4, and the
reduced build has `NumChains` = 1. `doc/interface.rst` specifies the ports, and
`doc/registers.rst` the registers.

| group | ports | summary |
|---|---|---|
| clock and reset | `clk`, `rst_n` | one 368.64 MHz clock, asynchronous active-low reset with synchronous release |
| carriers | `car_tdata[8][32]`, `car_tvalid[8]`, `car_tready[8]` | AXI4-Stream, 16-bit I and Q, one sample per carrier every third clock |
| DAC | `dac_data[4][64]`, `dac_valid[4]` | two 16-bit I/Q samples per chain and clock |
| feedback | `fb_data[56]`, `fb_valid`, `obs_sel[2]` | two 14-bit I/Q samples per clock, and the chain to observe |
| control | `paddr` ... `pslverr` | APB4, 16-bit byte address, 32-bit data |
| host memory | `m_axi_*` | AXI4 manager, 40-bit address, 128-bit data, capture export and table import |
| PA | `pa_en[4]`, `pa_ramp[4][16]`, `pa_fault[4]` | enable, ramp level (Q2.14) and asynchronous fault per chain |
| interrupt | `irq` | level, the OR of the enabled status bits |

## Repository layout

| folder | content |
|---|---|
| `rtl/` | the RTL, one folder per unit, with `mtp_dfe.f` (four chains) and `mtp_dfe_1ch.f` (one chain) |
| `dv/` | cocotb testbenches, the Python reference model (`dv/model`), the harness (`dv/harness`), the proofs (`dv/formal`) and the mutant table |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst` |
| `sw/` | register description and the C header `sw/include/mtp_dfe_regs.h` generated from it |
| `syn/` | elaboration checks, per-unit timing, whole-design synthesis, the unit layout flow (`syn/pnr`) and the gate-level netlist preparation (`syn/gl`) |
| `scripts/` | table and register generators, proof and mutant runners, coverage report |

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with yices and abc, and
Python 3.11 with the packages in `dv/requirements.txt`. The ASAP7 platform of the OpenROAD
flow must be at `$FLOW_HOME` for the macro views of `make elab` and for the layout flow.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | every cocotb and model test under `dv/` through pytest |
| `make coverage` | the same tests instrumented for line and user coverage, then the report against 90% of lines and branches and the cover points |
| `make formal` | every SymbiYosys proof under `dv/formal`, and each proof again on a copy with its deliberate test bug, which must fail |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make regs` | regenerates `sw/include/mtp_dfe_regs.h` and `doc/registers.rst` from `sw/mtp_dfe_regs.csv` |
| `make tables` | regenerates the constant tables of the RTL and `doc/spec/coefficients.rst` |
| `make timing` | per-unit synthesis and setup timing before layout (not part of CI) |
| `make synth` | synthesis of every distinct module of both builds with the RAM macros, and setup timing of each linked build (not part of CI) |
| `make pnr` | one OpenROAD layout per entry of `PNR_UNITS`, then the layout table (not part of CI) |
| `make pnr-report` | the layout table from the reports of finished runs |
| `make gl-reset GL_NETLIST=...` | Icarus reset check of a synthesized netlist with the ASAP7 cell models (not part of CI) |
| `make gl-sim GL_NETLIST=...` | a top-level cocotb test on the netlist in Verilator, with `GL_WITH_RTL=1` RTL for units it lacks (not part of CI) |
| `make mutants` | each deliberate one-line test bug of `dv/mutants.tsv` on a copy of `rtl/`, against its test |
| `make judge-scatter` | the capture-to-capture scatter of the corrected NMSE of one bank, measured on the model (not part of CI) |
| `make judge-sweep` | the judge on chains of model captures at 30 dB feedback SNR, with its CI subset written to `dv/tests/cases` (not part of CI) |
| `make judge-sweep-bug` | the noise-only judge on a copy of `rtl/`, a deliberate test bug, which the sweep's CI subset must catch (not part of CI) |
| `bash .ci/run` | the CI run: lint, elab, the instrumented tests with the coverage report, the proofs and the mutants, ending with a count line |

## Measured results

Each figure names the make target and the test or run that measured it. The targets are
those of the requirements. Where the requirements set none, the column gives the
specification's limit or says that none is set.

| figure | target | measured | make target | test or run |
|---|---|---|---|---|
| CFR PAR at 0.01% CCDF, two NR carriers (100 MHz and 40 MHz), four chains | <= 7.0 dB | 6.87 dB pooled, 6.86 to 6.89 dB per chain (65,532 samples each, 7 above the 0.01% point), one carrier layout | `make test` | `dv/tests/test_top_cfr.py`, `par_and_evm_targets` |
| EVM per carrier after CFR | <= 3% | 1.53 to 2.45% | `make test` | `dv/tests/test_top_cfr.py`, `par_and_evm_targets` |
| ACLR after three adaptation cycles, two NR carriers through the CFR, 2,048-sample captures | >= 45 dBc | 50.49 dBc (33.87 before, then 43.66 and 48.67), one measuring job and three update jobs | `make test` | `dv/tests/test_top_adapt.py`, `predistortion_target` |
| worst true NMSE step of a committed update at 30 dB feedback SNR with saturated, dropped and misaligned captures | <= 1 dB worse | every update better, the least by 0.11 dB, over 12 jobs with 6 updates | `make test` | `dv/tests/test_top_adapt.py`, `robustness_noise_and_impairments` |
| judge at 30 dB feedback SNR, review cases R2-2 and DR-5 (8,192-sample captures) | no committed update worse by more than 1 dB, no unchanged bank rejected | unchanged bank and bank 2 dB worse both rolled back without a reject at their eighth capture, none accepted | `make test` | `dv/tests/test_top_planned.py`, `noisy_unchanged_bank_held` and `noisy_worse_bank_rolled_back` |
| judge at 30 dB feedback SNR, top-level cases | the same | 16 cases: no unchanged, 0.5 dB worse or better bank rejected, no worse bank accepted (2, 1.5 and 4 dB, and 2 dB with sparse dropped samples), 3 dB better accepted and 4 dB worse rejected at their first 8,192-sample capture, the rest undecided at the eighth; a holding chain released by a software job and by a carrier-gain commit | `make test` | `dv/tests/test_top_judge.py` |
| judge sweep on model captures, 144 cells of 32 seeds | no bank 1.2, 1.5 or 2 dB worse accepted, no unchanged or better bank rejected, no freeze | every cell passes; the noise-only judge fails 63 cells | `make judge-sweep` | `dv/model/judge_sweep.py` |
| accept rate of a worse bank on pooled model captures, 10,000 chains in each of 12 clean cells | no committed update worse by more than 1 dB | no accept in 120,000 chains for each of the 1.2, 1.5 and 2 dB banks (one-sided 95% bound 2.5e-5) | `make judge-sweep` | `dv/model/judge_sweep.py` |
| capture samples lost at full load | none | none | `make test` | `dv/tests/test_top_capture.py`, `full_load_window_256` and `full_load_window_4096` |
| export share per regulator window at full load | within 2% of the configured share | exactly the budget (largest deviation 0 words) in 20 windows of 256 and 5 of 4,096 | `make test` | `dv/tests/test_top_capture.py`, `full_load_window_256` and `full_load_window_4096` |
| capture samples lost and export share, alignment job beside full-load export | none lost, share within 2% | none lost, share within 1 word of the budget per window (1.56% of 64, 0.78% of 128) | `make test` | `dv/tests/test_top_align.py` |
| four chains adapting while export saturates | every chain served | jobs ended in the order 0, 1, 2, 3, 0 with 220 exports intact | `make test` | `dv/tests/test_top_adapt_four.py` |
| carrier-to-DAC latency | fixed in every mode | 688 clocks in every mode tested, CFR stages included | `make test` | `dv/tests/test_top_transmit.py`, `latency_*`; `dv/tests/test_top_cfr.py`, `latency_stage_counts` |
| DAC output at zero after a PA fault at the pin | within 64 samples (32 clocks) | 22 clocks | `make test` | `dv/tests/test_top_pa.py`, `pin_fault_mid_traffic` |
| DAC output at zero after a peak or average over-power | within 64 samples (32 clocks) | 27 and 31 clocks | `make test` | `dv/tests/test_top_pa.py`, `peak_over_power` and `average_over_power` |
| DUC image rejection, worst class | >= 60 dB (specification, not the requirements) | 71.4 dB (class 3) | `make test` | `dv/units/duc`, `filter_response` |
| DUC passband ripple, worst class | <= 0.1 dB (specification) | 0.041 dB (class 3) | `make test` | `dv/units/duc`, `filter_response` |
| NCO spurs | <= -80 dBc (specification) | -98.0 dBc | `make test` | `dv/units/duc`, `nco_spurs` |
| image rejection at the DAC port | none set (test limit: the class 3 table figure) | 71.7 dB | `make test` | `dv/tests/test_top_transmit.py`, `image_rejection_and_nco_spurs` |
| adaptation job, capture start to job end (ADAPT_CYCLES), 8 coefficients | none set | 76,509 clocks per update job, 66,267 for the first (measure only) | `make test` | `dv/tests/test_top_adapt.py`, `predistortion_target` |
| line and branch coverage, four-chain RTL | 90% each | 99.1% of lines, 98.9% of branches | `make coverage` | `.ci/run` on a clean clone |
| cover points of the test plan | every point hit | 73 of 73 | `make coverage` | `.ci/run` on a clean clone |
| proofs and their deliberate test bugs | every proof holds, every test bug fails | 6 proofs hold, 6 test bugs caught | `make formal` | `.ci/run` on a clean clone |
| mutants | each killed, proved equivalent or waived (at most two) | 26 killed, 2 equivalent (M10, M17), 2 waived (M12, M26) | `make mutants` | `.ci/run` on a clean clone |
| CI time, 8 cores | half an hour | 1,289 s, 374 passed and 0 failed (two of the cores ran another CI run at the time) | `bash .ci/run` | a clean clone with an empty HOME |
| CI time, 2 cores | well inside two hours | 4,555 s after the setup, on a copy of the work tree taken before the last judge fixes, which ended 372 passed and 2 failed; the final tree has not been run on 2 cores | `taskset -c 0,1 bash .ci/run` | a copy of the work tree with an empty HOME |
| setup slack before layout at 2.713 ns, worst unit | not negative | 835 ps (CFR) | `make timing` | section Synthesis |
| synthesis, one chain and four chains | none set | 1,899,939 and 4,862,959 cells, 27 and 54 macros | `make synth` | section Synthesis |
| setup slack of each linked build at 2.713 ns, paths between units included | not negative | 726.4 ps in both builds (alignment into the engine) | `make synth` | section Synthesis |
| unit layouts: routed, no DRC, no negative slack at either corner | every unit | 8 layouts pass (`cfr_generator`, `dma`, `out`, `duc_nco`, `dpd_hb`, `obs`, `top_logic`, `fp_i2f`, the last of release 1.0's form of the converter); `cap` with its new floorplan stopped in detailed routing (after global routing setup 89.2 ps, hold 20.1 ps), `cfg`, `duc_fir` and `cfr_parts` globally routed only, 5 more synthesized only | `make pnr`, `make pnr-report` | section Place and route |

The step counts below were measured in the unit tests, in the configuration named. The
estimates are those of the specification where it gives one.

| step | clocks | estimate | make target | test |
|---|---|---|---|---|
| alignment, 512 lags at both ends, N = 2,048 | 65,143 | about 70,000 | `make test` | `dv/units/align`, `first_cycle_job_and_clock_count` |
| Gram accumulation, 24 coefficients, N = 2,048 | about 45,000 (22 a sample) | about 45,000 | `make test` | `dv/units/adapt`, `solve_nr_captures` |
| both factorizations and the substitutions, 24 coefficients | 9,434 | under 25,000 | `make test` | `dv/units/solve` |
| whole solve task, 24 coefficients, N = 2,048 | 55,345 | | `make test` | `dv/units/adapt`, `solve_nr_captures` |
| update (damping, 512 LUT entries, swap) | 1,168 to 5,360 | about 3,000 (design estimate, not in the specification) | `make test` | `dv/units/coef` |

The adaptation jobs of `predistortion_target` adapt branches 0, 1 and 2 with orders 4, 2 and
2 (8 coefficients), a full step (mu = 128), lambda = 2^-20 and a lag range of 512. Of the
step counts, only the solver's is held to its estimate by a check (`dv/units/solve`), and the
others are logged.

## Verification

The tests are cocotb testbenches on Verilator, self-checking against the Python reference
model in `dv/model` or an independent reference, on fixed seeds, with assertions on and random
initial state. `doc/test_plan.rst` lists the tests, the coverage figures per unit and the cover
points, and `doc/verification.rst` describes the model, the harness and each group of tests.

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

`make coverage` merges the line and user coverage of every simulation, unit and top level,
over the RTL of the four-chain build. The lowest unit is the top level, with 90.7% of lines
and 87.5% of branches. The 18 exclusions are listed with their reasons in
`dv/cover/exclusions.tsv`.

The 30 mutants of `dv/mutants.tsv` are deliberate one-line test bugs, each applied to a copy
of `rtl/` and run against its test (`make mutants`). In the CI run of this release, 26 were
killed, M10 and M17 survived and are proved equivalent by eqy (`dv/mutants_equiv`), and M12
and M26 survived and are waived with their reasons.

`.ci/run` on a clean clone with an empty HOME and 8 cores ended with 374 passed and 0 failed
in 1,289 s, while a second CI run held two of the cores. The instrumented test run took
1,266 s, with all 340 tests passed and no expected failure. Coverage reached 99.1% of lines
(5,437 of 5,487) and 98.9% of branches (2,249 of 2,275), every cover point was hit, all 12
proof runs passed, and the mutants ended as above.

The run got faster than release 1.0's 2,647 s without dropping or shortening any check. Tests
that use the same top level, sources and options now share one Verilator build (release 1.0
built the four-chain top three times and the one-chain top three times), large generated
functions are split so that g++ compiles them in parallel and in minutes, only the signals
that tests read are public, so Verilator can optimize the rest, and the tests start longest
first from a committed table of measured durations (`dv/durations.tsv`). Each mutant first
runs against the quickest test case that catches it (`dv/mutants_nodes.tsv`) and falls back
to its whole test file. NumPy's BLAS keeps to one thread per worker. `.ci/run` sizes its test
workers from the cores and the free memory.

## Synthesis

`make timing` synthesizes each unit on its own and times it with OpenSTA against 2.713 ns
at the slow corner, before layout, with no wire load and an ideal clock. Every unit meets it,
the CFR with the least slack (835 ps, one pulse-tap multiply in a generator).

`make synth` elaborates each build whole with slang and synthesizes every distinct module
once at the ASAP7 slow corner (RVT cells, fakeram macros for arrays over 4,096 bits). The
units, one chain and the top level are kept apart, and the eight DPD branches of a chain are
identical, so we synthesize one branch and keep eight instances of it. A module's netlist is
cached under a key of its elaborated RTLIL and its sources, so the one-chain build reuses
everything it shares with the four-chain build. The modules are then linked into one netlist
per build, and OpenSTA times that netlist whole against 2.713 ns with data pins only and no
input or output delays, so paths between units are included. The reset nets are listed
apart with their fanout and are not timed, because their recovery and removal checks wait
for the reset buffers of layout.

The module runs shared the machine with layout runs and tests (load average 10 to 40 on 8
cores), so the synthesis times only give the order of magnitude.

### Cells and area

The rows of the chain units give one chain, and the totals count every instance, so the
four-chain total holds four of each.

| module | build | cells | macros | area (µm²) | synthesis (s) |
|---|---|---:|---:|---:|---:|
| top level | one chain | 189 | 0 | 24.7 | 2 |
| top level | four chains | 237 | 0 | 33.1 | 2 |
| chain (wrapper only) | both | 0 | 0 | 0.0 | 1 |
| DUC, per chain | both | 177,166 | 0 | 21,166.0 | 1,395 |
| CFR, per chain | both | 362,658 | 9 | 58,774.1 | 6,225 |
| DPD, per chain (shell and eight branches) | both | 420,331 | 0 | 53,384.9 | 718 |
| DPD branch, one of eight | both | 49,008 | 0 | 6,103.6 | 495 |
| OUT, per chain | both | 23,544 | 0 | 2,853.5 | 140 |
| CFG | one chain | 27,134 | 0 | 4,097.5 | 124 |
| CFG | four chains | 35,237 | 0 | 5,134.6 | 209 |
| OBS | one chain | 30,709 | 0 | 4,067.9 | 344 |
| OBS | four chains | 31,158 | 0 | 4,082.8 | 697 |
| CAP | both | 23,208 | 8 | 25,411.9 | 57 |
| DMA | one chain | 11,778 | 0 | 1,682.4 | 111 |
| DMA | four chains | 11,706 | 0 | 1,679.6 | 98 |
| COEF | one chain | 31,529 | 4 | 5,401.8 | 127 |
| COEF | four chains | 34,924 | 4 | 5,772.1 | 160 |
| time alignment | both | 246,611 | 0 | 30,991.3 | 5,348 |
| adaptation engine | both | 545,082 | 6 | 72,069.4 | 7,893 |
| **total** | one chain | 1,899,939 | 27 | 279,925.2 | 22,485 |
| **total** | four chains | 4,862,959 | 54 | 689,888.3 | 22,943 |

The DPD row includes its branches, and the branch row is shown for reference only. The
synthesis time of a total is the sum over the distinct modules of that build, each counted
once. The linking and timing step of the one-chain build took 327 s (`run time` of
`make synth`, every module taken from the cache).

### Timing

| build | WNS (ps) | TNS (ps) | worst data-path slack (ps) | worst path |
|---|---:|---:|---:|---|
| one chain | 0.0 | 0.0 | 726.4 (met) | `u_align/u_stream.read_ptr_q[1]` to `u_adapt/u_basis.u_mag.square_i_q[30]` |
| four chains | 0.0 | 0.0 | 726.4 (met) | the same path in the shared units |

In the one-chain build the five worst paths all run from the read pointer of the alignment
stream (`u_stream.read_ptr_q`) through a few gates of that unit into the magnitude squares of the adaptation engine's basis
generator (726.4 to 860.4 ps). These are paths between units, which `make timing` cannot
see. The worst path inside a unit is a pulse-tap multiply of a CFR generator (886.1 ps). No
data path of the one-chain build fails, so no RTL was changed.

The four-chain build (4,862,959 cells) is timed the same way, and its worst path is the same
path between the shared alignment and engine units. The timing of the linked four-chain
netlist took 706 s and 13.7 GB in OpenSTA (`make synth`, every module from the cache), which
is more than the machine had free while layouts ran, so it ran on its own.

### Reset nets

The reset nets of the one-chain build are listed below with the reset pins they drive.
They are unbuffered before layout and are not timed here.

| net | drives | reset pins |
|---|---|---:|
| `rst_n` port | the top level | 25 |
| chain leaf 0 | DUC of chain 0 | 1,603 |
| chain leaf 1 | CFR of chain 0 | 4,277 |
| chain leaf 2 | DPD of chain 0 | 1,155 |
| chain leaf 3 | OUT of chain 0 | 986 |
| unit leaf 0 | CFG | 4,464 |
| unit leaf 1 | OBS | 453 |
| unit leaf 2 | CAP | 125 |
| unit leaf 3 | DMA | 217 |
| unit leaf 4 | time alignment | 976 |
| unit leaf 5 | adaptation engine | 313 |
| unit leaf 6 | COEF | 1,788 |
| unit leaf 7 | top level | 4 |

The two synchronizer flops, the branch flops and chain leaves 4 and 5 drive data pins only
(between 1 and 9 each), and no net drives both reset and data pins. The largest nets are
unit leaf 0 (4,464 pins in the CFG) and chain leaf 1 (4,277 pins in the CFR), which layout
must buffer.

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

Eight layouts have finished, and all eight pass. The table is the output of
`make pnr-report` with the default `PNR_UNITS`. Cells and area leave out the filler cells,
and the run time is the sum of the flow's stages on a shared machine.

| unit | cells | macros | area (µm²) | routed nets | DRC | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | run time (min) | result |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| cfr_generator | 13,742 | 0 | 1,683.2 | 13,796 | 0 | 633.6 | 7.4 | 761.4 | 5.1 | 95 | pass |
| dma | 13,603 | 0 | 1,839.8 | 13,320 | 0 | 627.0 | 18.5 | 751.5 | 8.9 | 98 | pass |
| out | 24,579 | 0 | 2,991.3 | 23,837 | 0 | 811.2 | 4.6 | 1464.3 | 4.4 | 130 | pass |
| duc_nco | 4,867 | 0 | 554.4 | 4,545 | 0 | 925.5 | 11.6 | 1372.8 | 5.1 | 33 | pass |
| dpd_hb | 10,655 | 0 | 1,537.1 | 9,942 | 0 | 683.8 | 2.7 | 776.2 | 5.3 | 39 | pass |
| obs | 33,829 | 0 | 4,399.8 | 32,582 | 0 | 213.3 | 13.4 | 522.1 | 5.3 | 113 | pass |
| top_logic | 505 | 0 | 47.8 | 539 | 0 | 425.5 | 23.3 | 668.1 | 10.2 | 5 | pass |
| fp_i2f | 1,332 | 0 | 169.3 | 1,230 | 0 | 916.2 | 13.4 | 1381.2 | 11.4 | 9 | pass |

The `cfr_generator` layout holds one CFR pulse generator (`mtp_cfr_generator`), the module
with the least setup slack before layout (`make timing`). The `dma` layout holds the AXI
manager (`mtp_dma`) with the parameters of the four-chain build, `out` holds the output stage
of one chain (`mtp_out` with `mtp_out_power`), `duc_nco` the carrier NCO (`mtp_duc_nco`) and
`dpd_hb` the DPD half-band (`mtp_dpd_hb`). The `obs` layout holds the observation path
(`mtp_obs` with its DC, screen, power and ratio modules) with the parameters of the
four-chain build. Its detailed router needed 9.8 GB and about 90 minutes, and it started
from 4,994 violations and ended with none. The `fp_i2f` layout holds the integer to
floating-point converter of the engine's normalizer and NMSE units (`mtp_fp_i2f`).

Every layout of this table ran on the RTL of release 1.0. Since then `mtp_fp_i2f` shares its
last stage with the other floating-point units (`mtp_fp_round`), so its layout is of the
earlier form of that module and needs a new run. The RTL of `obs`, `top_logic` and the five
older layouts has not changed since. `syn/pnr/mtp_pnr_gram_lane.sv` wraps one Gram lane for
a layout that has not run yet.

The `top_logic` layout holds the top level's own logic in a wrapper: the reset synchronizer,
the reset tree with the four-chain parameters (8 unit leaves, 6 leaves per chain) and the
LUT write merge, which is reset from the top level's leaf as in `mtp_dfe`. Synthesis would
merge the alike flops of the tree into one flop per stage, so the layout marks them `keep`
(`syn/pnr/keep_reset_tree.tcl`, as `make synth` does), and all 47 flops remain. Its
`asynchronous` path group times recovery and removal of every tree flop from the reset
port and of the merge flop from its leaf. The least removal slack is that of the merge flop
(10.2 ps at BC). The leaves leave the layout through output ports under the usual port
budget, so the wires from a leaf to the reset pins of its unit are still in no layout.

The hold slack is small everywhere (2.7 ps at least), because the flow repairs hold only up
to zero and the 10 ps of hold uncertainty are already counted in it. The first `fp_i2f` run
missed by 0.47 ps at WC on the path from input `scale[4]` to `scale_q[0][4]`, because the
final extraction came out slightly faster than the estimate the repair had worked on. So
`fp_i2f` repairs hold up to 10 ps (`HOLD_SLACK_MARGIN`), and `cap` up to 20 ps.

The other layouts have not finished. Their cell counts and areas come from the flow's own
synthesis (stage 1), before placement and buffering, and `make pnr-synth-report` prints
them. Where global routing has run, the slacks are the flow's estimate after global
routing (the worst over both corners, from `5_global_route.rpt`), before detailed routing
and the final extraction.

| layout | modules | cells after synthesis | macros | area after synthesis (µm²) | state |
|---|---|---:|---:|---:|---|
| `cap` | capture memory with its eight macros and the arbiter (`mtp_cap`, `mtp_cap_arb`, `mtp_cap_slots`) | 23,615 | 8 | 25,437.2 | stopped in detailed routing (below), after global routing setup 89.2 ps and hold 20.1 ps |
| `cfg` | register file and scheduler (`mtp_cfg` with its commit, events, banks, adapt and sched modules), four-chain parameters | 35,562 | 0 | 5,167.9 | globally routed from release 1.0's register file, which has one more register now, after global routing setup 157.7 ps and hold 10.3 ps |
| `duc_fir` | one rail of the DUC polyphase filter (`mtp_duc_fir`) | 33,962 | 0 | 4,285.7 | globally routed, after global routing setup 67.8 ps and hold 15.5 ps |
| `cfr_parts` | CFR peak engine, clipper and one pulse store with its two macros (`mtp_cfr_peak`, `mtp_cfr_clip`, `mtp_cfr_pulse_store`) | 40,785 | 2 | 9,392.4 | globally routed, after global routing setup 87.3 ps and hold 6.2 ps |
| `coef` | coefficient manager (`mtp_coef` whole), four-chain parameters | 35,144 | 4 | 5,814.0 | synthesized only |
| `align_parts` | one correlator lane (`mtp_align_lane`) and the Farrow interpolator with 4 of its 16 lanes | 36,590 | 0 | 5,007.1 | synthesized only |
| `solve_fp` | the solver's complex multiply-subtract lane (`mtp_adapt_solve_mac`) and reciprocal square root (`mtp_fp_rsqrt`) | 34,772 | 0 | 4,443.7 | synthesized only |
| `dpd_branch` | one DPD actuator branch (`mtp_dpd_branch`) | 50,231 | 0 | 6,346.1 | synthesized only, too large for this machine |
| `adapt_solve` | the whole Cholesky solver (`mtp_adapt_solve`) | 109,383 | 6 | 15,663.2 | synthesized only, too large for this machine |

Each of `cfg`, `duc_fir` and `cfr_parts` stopped at the start of detailed routing, so that
only one large detailed router ran at a time, and `make pnr-<unit>` continues from the
saved global route. The detailed router of a layout of about 30,000 cells needs 7 to 10 GB
(`out` 7 GB, `obs` 9.8 GB), so two of them do not fit beside the tests on this machine.

### Capture memory

The eight `fakeram7_256x256` macros of `cap` have every pin on their west edge. Left to the
macro placer, they formed one block, and the repair after global routing put buffers
inside it that detailed placement could not legalize (DPL-0036). So we place them by hand
(`syn/pnr/cap_macros.tcl`) in two columns of four, the left column mirrored, with all pins
facing one channel of standard cells between the columns. The rows of macros are 88.56 µm
apart, a multiple of 2.16 µm, so the macro pins stay on the M4 tracks and the macros on the
row grid. The die is 115.8 µm by 356.4 µm with a 45 µm channel, and the 1,707 ports are
placed on its top and bottom edges only, because M4 pins on the side edges would sit
behind the macros. The repair after global routing now runs again.

The clock tree drives the macro clock pins through a separate branch, in which one buffer
drives the clock pins of four macros over a long wire (243 ps of wire delay and 575 ps of
slew at the pin at BC). So at BC the macro clock arrives about 130 ps after the clock of the
write-data registers, and the macro adds 50 ps of hold time. The hold repair after clock
tree synthesis found 1,003 endpoints below its 20 ps target, and the endpoints its log names
are nearly all macro write-data pins. It inserted 2,041 buffers, and the repair after global
routing added 24 more. After global routing no setup, hold, slew or capacitance check
failed. The worst setup path runs from port `arb_cfg[67]` through the arbiter to port
`adapt_req_ready` (89.2 ps), and the worst hold path from `access_wdata_q[202]` to a write
pin of macro 6 (20.1 ps at BC). A clock tree with a buffer at each macro would need far
fewer hold buffers, and we have not tried one yet.

Detailed routing has not finished. A first run with a 133 µm channel (die 204.1 µm by
356.4 µm) reached 21.3 GB in the first iteration of the detailed router and was stopped.
The detailed router's memory seems to follow the row area here, perhaps because the M1 and
M2 power rails and their vias cover every row (4.7 million V1 shapes in that run, 1.5 million
with the 45 µm channel and 1.1 million for `obs`). With the 45 µm channel the router's peak
was 9.97 GB when it had reached 30 % of its first iteration with 1,418 violations, and then
the run was stopped to free memory for a CI run.
So `cap` still needs one detailed routing run of its own, with about 10 GB free.

These modules are in no layout that passes:

| module | reason |
|---|---|
| `mtp_cap`, `mtp_cap_arb`, `mtp_cap_slots`, `mtp_ram_sp` | `cap` has not finished detailed routing (above) |
| `mtp_cfg` with `mtp_cfg_adapt`, `mtp_cfg_banks`, `mtp_cfg_commit`, `mtp_cfg_events` and `mtp_cfg_sched` | `cfg` is globally routed, and its detailed routing has not run |
| `mtp_duc_fir` | `duc_fir` is globally routed, and its detailed routing has not run |
| `mtp_cfr_peak`, `mtp_cfr_clip`, `mtp_cfr_marker`, `mtp_cfr_pulse_store`, `mtp_mag`, `mtp_recip` | `cfr_parts` is globally routed, and its detailed routing has not run |
| `mtp_coef` and its chains, ctrl, damp, judge, lut and store modules, `mtp_fp_add`, `mtp_fp_mul`, `mtp_fp_round`, `mtp_fp_f2i16`, `mtp_ram_1r1w` | `coef` is synthesized only |
| `mtp_align_lane`, `mtp_align_farrow` | `align_parts` is synthesized only |
| `mtp_adapt_solve_mac`, `mtp_fp_rsqrt`, `mtp_fp_rsqrt_table` | `solve_fp` is synthesized only |
| `mtp_dpd_branch` | one branch is 50,231 cells after synthesis, and its two lanes are fixed inside the module, so no smaller slice can be made by instantiation |
| `mtp_adapt_solve`, `mtp_adapt_solve_setup`, `mtp_adapt_solve_mem` | they are only in the whole solver (`adapt_solve`, 109,383 cells) |
| `mtp_cfr_stage` and `mtp_cfr` | the stage holds eight generators, far past the size a layout can take here, and no reduced layout of its glue has been made |
| `mtp_duc_carrier` and `mtp_duc` | the carrier's coefficient select, mixer and gain are written inside `mtp_duc_carrier`, which also holds two filter rails of about 34,000 cells each |
| `mtp_dpd` | one branch alone is 50,231 cells, and the unit holds several |
| `mtp_align_corr`, `mtp_align_score`, `mtp_align_reader`, `mtp_align_power`, `mtp_align_ctrl` and `mtp_align` | no layout has been made for them, and the lanes of `mtp_align_corr` repeat the one in `align_parts` |
| `mtp_adapt_gram_lane` and `mtp_adapt_gram` | no layout has been made, and the whole module is far past the size a layout can take here |
| `mtp_adapt_basis`, `mtp_adapt_norm`, `mtp_adapt_nmse` and `mtp_adapt` | no layout has been made for them |
| `mtp_dfe`, `mtp_chain` and the four-chain build | far past the size a layout can take here |

Every layout also times recovery and removal of the unit's reset pins from its reset port,
under the port budget (path group `asynchronous`), and the slacks above include them.

## Gate-level checks

The gate-level checks take the netlist of `make synth` through `GL_NETLIST`, either the linked
netlist of a build or a list of module netlists, because each distinct module is synthesized on
its own. Both first compare the fakeram simulation models (`rtl/common/macros`) with the pins
of their Liberty views and stop on a difference.

`make gl-reset` starts the netlist from unknown flop values in Icarus with the ASAP7 cell
models (the `*RVT*.v` and `empty.v` files of the platform). Every input is held at zero and
`rst_n` low for 16 clocks, and the check fails if a control output is unknown in the last
reset clock or in any of the 200 clocks after the release. For `mtp_dfe` the control outputs
are carrier ready, DAC valid, PA enable, IRQ, APB ready and every AXI valid and ready, and
each unit that can be checked alone has its own list in `dv/gl/reset_check.py`.
`make gl-sim` turns the cells into logic with Yosys and the Liberty functions, one module at a
time, and runs a cocotb test on the result in Verilator with random initial values. For
`mtp_dfe` the test is `one_carrier_bypass`, which compares the DAC port bit-exact with the
model. With `GL_WITH_RTL=1` the RTL stands in for the units that the netlist does not define,
and the run prints which units are gate level.

Neither check has run on the whole one-chain netlist of 1,899,939 cells. Measured on the runs
below, Verilator needs about 16 GB and Icarus about 11 GB per million gate-level cells in one
process, so the whole netlist needs about 30 GB and 21 GB, more than this 23 GB machine has.
Both checks therefore ran on the largest part that fitted, with the
module netlists of an earlier `make synth` run (and `mtp_align` from the current RTL), whose
RTL differs slightly from this release's in the top level, the register file, the capture
memory and the coefficient manager.

| target | netlist | cells | result |
|---|---|---:|---|
| `make gl-sim GL_WITH_RTL=1` | top, chain, `mtp_cfg`, `mtp_obs`, `mtp_cap` (8 macros), `mtp_dma`, `mtp_out`, `mtp_coef` (4 macros) and `mtp_align` at gate level, RTL for the DUC, CFR, DPD and adaptation engine | 394,581 | `one_carrier_bypass` passed, 13,341 pairs bit-exact at the DAC port, latency 688 clocks (build 910 s and 6.3 GB, simulation 121 s) |
| `make gl-sim GL_TOP=mtp_dma GL_PARAMS=NumChains=4 GL_SIM=dma` | `mtp_dma` | 12,119 | 3 passed |
| `make gl-reset GL_TOP=<unit>` | `mtp_align`, `mtp_coef`, `mtp_obs`, `mtp_cfg`, `mtp_out`, `mtp_cap`, `mtp_dma`, each alone | 11,771 to 246,584 | 7 passed |
| `make gl-reset GL_TOP=mtp_dma` | `mtp_dma` after routing (the `dma` layout) | | passed |

Icarus does not read the RTL of the build, so no reset check ran on a mix with RTL, and none
ran at the top level. A unit checked alone sees zeros on its inputs. Carrier ready comes from
the DUC, which has no netlist in these runs. Each check also failed, as it must, on a copy of
a netlist with a deliberate test bug: one inverter on `dac_data[18]` in `mtp_out` replaced by a
buffer (every pair mismatched), and every reset pin of `mtp_cap` tied high (1,407 unknown
samples).
