# Metope-DFE

Metope-DFE is a four-chain transmit digital front end for 5G NR radio units, written in
SystemVerilog for one 368.64 MHz clock. Each chain takes two carriers at 122.88 Msps,
upconverts and sums them, cancels their peaks in up to three stages and a clipper,
interpolates to 737.28 Msps, predistorts with a double-buffered LUT actuator and drives its
DAC port with two samples per clock. One observation path captures the reference and feedback
of one chain at a time into a shared capture memory. Time alignment, an adaptation engine with
a single-precision Cholesky solver and a coefficient manager turn each capture into a damped,
checked LUT update for that chain, and software can export captures and import tables over
AXI4. Two chains of a pair can also run as one 400 MHz chain at twice the sample rate.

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

This is release 1.1 of the block with the transmit path of the 400 MHz mode added
(`CHANGELOG.md`). Every unit runs at the top level, and the carrier-to-DAC latency is 688
clocks in every mode the tests run. A wide chain of the 400 MHz mode runs with an imported LUT
or with the predistorter bypassed: its capture and adaptation are not built yet, and a commit
that enables adaptation on it is refused. `doc/known_issues.rst` lists
what is not measured or not met, with the reason for each. The release sign-off is not
complete: several modules are in no passing layout, and the gate-level checks ran unit by unit
(`doc/implementation.rst`).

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
  ramp, and a ramp to zero within 64 samples of a PA fault or over-power event (9 clocks from
  the pin, 15 and 16 from a peak and an average over-power, in both modes), with a latched
  fault and interrupt.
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
- 400 MHz mode, transmit path: chains 2k and 2k + 1 run either as two chains or, with the
  pair's `wide` bit, as one chain at 737.28 Msps through the CFR and 1,474.56 Msps at the DAC
  ports, with no multiplier added. The DUC interpolates by six over both halves with its own
  coefficient sets, the CFR qualifies peaks across both lanes and plays each wide pulse on a
  generator pair, the half-band filter and the predistorter share their history across the
  pair, and one ramp and fault latch on the lead's PA pins protect the wide chain. A change of
  mode is refused while the pair is enabled or has adaptation or an import in flight, and it
  clears both chains' tables. Each pulse bank has a length, and a peak takes a generator only
  when its first row is due, in both modes.
- Coefficient manager: NMSE judging with a noise-floor correction, a per-capture scatter term
  and averaging over up to eight captures on each side, damping,
  Horner conversion to LUT entries, bank swap, rollback, a freeze after three rejects, and
  aborts on PA faults and configuration changes.

## Interface

The top level is `mtp_dfe`. Widths are for the shipped build with `NumChains` = 4. The
reduced builds have `NumChains` = 2 (one pair, for the 400 MHz mode tests) and 1. `doc/interface.rst` specifies the ports, and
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
| `rtl/` | the RTL, one folder per unit, with `mtp_dfe.f` (four chains), `mtp_dfe_2ch.f` (two chains) and `mtp_dfe_1ch.f` (one chain) |
| `dv/` | cocotb testbenches, the Python reference model (`dv/model`), the harness (`dv/harness`), the proofs (`dv/formal`) and the mutant table |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst`, and the implementation results (`doc/implementation.rst`) |
| `sw/` | register description and the C header `sw/include/mtp_dfe_regs.h` generated from it |
| `syn/` | elaboration checks, per-unit timing, whole-design synthesis, the unit layout flow (`syn/pnr`) and the gate-level netlist preparation (`syn/gl`) |
| `scripts/` | table and register generators, proof and mutant runners, coverage report |

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with yices and abc, and
Python 3.11 with the packages in `dv/requirements.txt`. The ASAP7 platform of the OpenROAD
flow must be at `$FLOW_HOME` for the macro views of `make elab` and for the layout flow.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the three builds |
| `make test` | every cocotb and model test under `dv/` through pytest |
| `make coverage` | the same tests instrumented for line and user coverage, then the report against 90% of lines and branches and the cover points |
| `make formal` | every SymbiYosys proof under `dv/formal`, and each proof again on a copy with each of its deliberate test bugs, which must fail |
| `make elab` | Yosys reads the three builds and checks for latches, loops, undriven and multiply driven nets |
| `make regs` | regenerates `sw/include/mtp_dfe_regs.h` and `doc/registers.rst` from `sw/mtp_dfe_regs.csv` |
| `make tables` | regenerates the constant tables of the RTL and `doc/spec/coefficients.rst` |
| `make timing` | per-unit synthesis and setup timing before layout (not part of CI) |
| `make synth` | synthesis of every distinct module of both builds with the RAM macros, and setup timing of each linked build (not part of CI) |
| `make pnr` | one OpenROAD layout per entry of `PNR_UNITS`, then the layout table (not part of CI) |
| `make pnr-report` | the layout table from the reports of finished runs |
| `make gl-reset GL_NETLIST=...` | Icarus reset check of a synthesized netlist from unknown values, on its Liberty logic or with `GL_CELLS=models` on the ASAP7 cell models (not part of CI) |
| `make gl-sim GL_NETLIST=...` | top-level cocotb cases on the netlist's logic in Verilator, with `GL_UNITS` and `GL_WITH_RTL=1` for RTL around the units at gate level (not part of CI) |
| `make mutants` | each deliberate one-line test bug of `dv/mutants.tsv` on a copy of `rtl/`, against its test |
| `make judge-scatter` | the capture-to-capture scatter of the corrected NMSE of one bank, measured on the model (not part of CI) |
| `make judge-sweep` | the judge on chains of model captures at 30 dB feedback SNR, with its CI subset written to `dv/tests/cases` (not part of CI) |
| `make judge-limit-variance` | the sweep's 2,048-sample cells of the unchanged and 2 dB worse banks with the judge of the specification and with a reject test whose trial scatter term is taken at the limit, a model-only comparison (needs `make judge-sweep` first, not part of CI) |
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
| ACLR after three adaptation cycles, two NR carriers through the CFR, 2,048-sample captures | >= 45 dBc | 50.49 dBc (33.87 before, then 43.66 and 48.67), one measuring job and three update jobs; the 48.67 dBc after the third job, the measuring one included, is held to the target too | `make test` | `dv/tests/test_top_adapt.py`, `predistortion_target` |
| worst true NMSE step of a committed update at 30 dB feedback SNR with saturated, dropped and misaligned captures | <= 1 dB worse | every update better, the least by 0.46 dB, over 12 jobs with 6 updates | `make test` | `dv/tests/test_top_adapt.py`, `robustness_noise_and_impairments` |
| ACLR from the identity LUT at 30 dB feedback SNR, 2,048-sample captures | >= 45 dBc, within 12 jobs (aim) | 48.77 dBc after job 7 (33.78 at the identity LUT), five jobs to form the baseline, two committed updates, both better | `make test` | `dv/tests/test_top_adapt.py`, `progress_under_noise` |
| judge at 30 dB feedback SNR, review cases R2-2 and DR-5 (8,192-sample captures) | no committed update worse by more than 1 dB, no unchanged bank rejected | unchanged bank and bank 2 dB worse both rolled back without a reject at their eighth capture, none accepted | `make test` | `dv/tests/test_top_planned.py`, `noisy_unchanged_bank_held` and `noisy_worse_bank_rolled_back` |
| judge at 30 dB feedback SNR, top-level cases | the same | 16 cases: no unchanged, 0.5 dB worse or better bank rejected, no worse bank accepted (2, 1.5 and 4 dB, and 2 dB with sparse dropped samples), 3 dB better accepted at capture 1 or 3 of 2,048 samples and at the first of 8,192, 4 dB worse rejected at its first 8,192-sample capture, the rest undecided at the eighth; a bank at the 1 dB limit neither accepted nor rejected in seven trials until the chain held after 64 jobs (`unchanged_bank_until_hold_seed_92`); a holding chain released by a software job and by a carrier-gain commit, and kept by a commit of its interval alone, with the bank at the limit (holds after jobs 64 and 73, no accept or reject) | `make test` | `dv/tests/test_top_judge.py` |
| judge sweep on model captures, 144 cells of 32 seeds | no bank 1.2, 1.5 or 2 dB worse accepted, no unchanged or better bank rejected, no freeze | every cell passes; the noise-only judge fails 74 cells | `make judge-sweep` | `dv/model/judge_sweep.py` |
| judge at 2,048 samples with a grown baseline, 6 cells of 32 seeds (3 baseline levels, clean and mixed) | aims: a bank 3 dB better accepted before its eighth capture in at least 95% of chains, a bank 2 dB worse rolled back with a reject in at least 50% | 3 dB better: 100% in every cell (met); 2 dB worse: 3% to 12% (missed after two attempts, see the known issues) | `make judge-sweep` | `dv/model/judge_sweep.py` |
| accept rate of a worse bank on pooled model captures, 10,000 chains in each of 12 clean cells | no committed update worse by more than 1 dB | not measured with the current NMSE standard error; with release 1.1's, no accept in 120,000 chains for each of the 1.2, 1.5 and 2 dB banks (one-sided 95% bound 2.5e-5) | `make judge-sweep JUDGE_SWEEP_ARGS="--reuse --rate-only"` | `dv/model/judge_sweep.py` |
| capture samples lost at full load | none | none | `make test` | `dv/tests/test_top_capture.py`, `full_load_window_256` and `full_load_window_4096` |
| export share per regulator window at full load | within 2% of the configured share | exactly the budget (largest deviation 0 words) in 20 windows of 256 and 5 of 4,096 | `make test` | `dv/tests/test_top_capture.py`, `full_load_window_256` and `full_load_window_4096` |
| capture samples lost and export share, alignment job beside full-load export | none lost, share within 2% | none lost, share within 1 word of the budget per window (1.56% of 64, 0.78% of 128) | `make test` | `dv/tests/test_top_align.py` |
| four chains adapting while export saturates | every chain served | jobs ended in the order 0, 1, 2, 3, 0 with 220 exports intact | `make test` | `dv/tests/test_top_adapt_four.py` |
| carrier-to-DAC latency | fixed in every mode | 688 clocks in every mode tested, CFR stages included, normal mode | `make test` | `dv/tests/test_top_transmit.py`, `latency_*`; `dv/tests/test_top_cfr.py`, `latency_stage_counts` |
| DAC output at zero after a PA fault at the pin | within 64 samples (32 clocks) | 9 clocks | `make test` | `dv/tests/test_top_pa.py`, `pin_fault_mid_traffic` |
| DAC output at zero after a peak or average over-power | within 64 samples (32 clocks) | 15 and 16 clocks | `make test` | `dv/tests/test_top_pa.py`, `peak_over_power` and `average_over_power` |
| wide chain: CFR PAR at 0.01% CCDF, two 100 MHz NR carriers at -150 and +150 MHz | <= 7.0 dB | 6.88 dB over 131,068 samples (9.68 dB without CFR) | `make test` | `dv/tests/test_top_wide.py`, `wide_par_and_evm_targets` |
| wide chain: EVM per carrier after CFR | <= 3% | 2.41% and 2.42% | `make test` | `dv/tests/test_top_wide.py`, `wide_par_and_evm_targets` |
| wide chain: DAC samples against the model, three CFR stages, clipper and a random LUT | bit-exact | bit-exact on both DAC ports | `make test` | `dv/tests/test_top_wide.py`, `wide_cfr_random_lut_bit_exact` |
| wide chain: carrier-to-DAC latency, and pair 0 wide beside normal chains 2 and 3 | the same in both modes | 688 clocks on every port | `make test` | `dv/tests/test_top_wide.py`, `latency_wide_and_normal` and `mixed_pairs_latency` |
| wide chain: DUC image rejection at the DAC port, class 3 | >= 60 dB (specification) | 73.7 dB | `make test` | `dv/tests/test_top_wide.py`, `wide_image_rejection_and_nco_spurs` |
| wide chain: NCO and other spurs at the DAC port | <= -80 dBc (specification) | -90.7 dBc | `make test` | `dv/tests/test_top_wide.py`, `wide_image_rejection_and_nco_spurs` |
| wide chain: DAC output at zero after a PA fault at the lead's pin | within 64 samples (16 clocks) | 9 clocks | `make test` | `dv/tests/test_top_wide.py`, `pa_fault_lead_pin` |
| wide chain: DAC output at zero after a peak over-power on either half | within 64 samples (16 clocks) | 15 clocks | `make test` | `dv/tests/test_top_wide.py`, `over_power_each_half` |
| DUC image rejection, worst class | >= 60 dB (specification, not the requirements) | 71.4 dB (class 3) | `make test` | `dv/units/duc`, `filter_response` |
| DUC passband ripple, worst class | <= 0.1 dB (specification) | 0.041 dB (class 3) | `make test` | `dv/units/duc`, `filter_response` |
| NCO spurs | <= -80 dBc (specification) | -98.0 dBc | `make test` | `dv/units/duc`, `nco_spurs` |
| image rejection at the DAC port | none set (test limit: the class 3 table figure) | 71.7 dB | `make test` | `dv/tests/test_top_transmit.py`, `image_rejection_and_nco_spurs` |
| adaptation job, capture start to job end (ADAPT_CYCLES), 8 coefficients | none set | 76,509 clocks per update job, 66,267 for the first (measure only) | `make test` | `dv/tests/test_top_adapt.py`, `predistortion_target` |
| line and branch coverage, four-chain RTL | 90% each | 99.2% of lines, 99.0% of branches | `make coverage` | `.ci/run` on a clean clone |
| cover points of the test plan | every point hit | 73 of 73 | `make coverage` | `.ci/run` on a clean clone |
| proofs and their deliberate test bugs | every proof holds, every test bug fails | 9 proofs hold, 12 test bugs caught | `make formal` | `.ci/run` on a clean clone |
| mutants | each killed, proved equivalent or waived (at most two) | 36 killed, 4 equivalent (M10, M17, M38, M39), 1 waived (M12) | `make mutants` | `.ci/run` on a clean clone |
| CI time, 8 cores | half an hour (the requirements' aim) | 894 s, 532 passed and 0 failed, on the current code | `bash .ci/run` | a clean clone with an empty HOME, nothing else running |
| CI time, 2 cores | none set; CI stops a run at two hours | 7,169 s, 521 passed and 0 failed (31 s under the limit), on the code before the output saturation fix, which added eleven tests to the run; not measured again | `taskset -c 0,1 bash .ci/run` | a clean clone with an empty HOME, nothing else running |
| setup slack before layout at 2.713 ns, worst unit | not negative | 813.0 ps (CFR) | `make timing` | `doc/implementation.rst`, Synthesis |
| synthesis, one chain and four chains | none set | 2,059,230 and 5,182,272 cells, 27 and 54 macros | `make synth` | `doc/implementation.rst`, Synthesis |
| setup slack of the linked one-chain and four-chain builds at 2.713 ns, paths between units included | not negative | 811.5 ps (inside the engine) and 677.0 ps (configuration into a partner's CFR) | `make synth` | `doc/implementation.rst`, Synthesis |
| unit layouts: routed, no DRC, no negative slack at either corner | every unit | 13 layouts pass, `cap` with its eight macros among them, those of `cfr_generator`, `out`, `duc_nco` and `dpd_hb` on the current RTL; on the RTL of release 1.1 `cfr_parts`, `coef` and `solve_parts` missed hold at BC by 2.5, 4.9 and 3.6 ps on macro pins driven from input ports and `cfg` stopped before the end, and the modules in no passing layout are listed | `make pnr`, `make pnr-report` | `doc/implementation.rst`, Place and route |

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
`doc/design_review.rst` keeps the findings of the plan's review and of the RTL reviews, among
them four faults found before this release (a job not aborted for a change met before the
manager took it, a software capture start lost beside a scheduled one, a commit that missed
the manager's bank write-back of its own clock, and adaptation started on a never-imported LUT
bank), each fixed and covered by a test that failed before the fix.

`make formal` proves these properties with SymbiYosys over the RTL as it is, with the other
side of every interface free within the rules of the specification. Each proof also runs on a
copy with one or more deliberate test bugs, and the target fails unless each run finds a
counterexample. The same properties, except `import_not_pending`, `write_in_capture` and
`write_not_owned`, run as assertions in `make test`. The pair proofs' properties that compare
the two halves run as assertions in the top level, and those not yet shown to fail in simulation
are listed in the known issues. The verification notes
(`doc/verification.rst`, section Formal proofs) give the sizes, the run times and what each
proof leaves out.

| proof | what is proven | engine | depth |
|---|---|---|---|
| `cap_arb` | no capture word dropped or written twice, no writer FIFO overflow, an urgent writer granted within 2 cycles | smtbmc yices | unbounded (k = 8) |
| `cap_progress` | a reader within its budget granted within 50 cycles, a writer with words within 115 | smtbmc yices | unbounded (k = 10) |
| `cap_slots` | a slot allocated only when free, freed exactly when every owner released it, no write into an owned slot, a length change included | smtbmc yices | unbounded (k = 6) |
| `pulse_banks` | no pulse row written into a bank that a generator, the stage or a configuration with CFR on uses, and a pulse keeps its bank | smtbmc yices | unbounded (k = 12) |
| `lut_banks` | no LUT write into a bank that a pair in flight or the owned select uses, one bank for both lanes and all branches of a pair, the merge of manager and import writes | abc pdr | unbounded |
| `pair_banks` | a wide partner sees the lead's slice and live selects, no import writes a bank that either half uses, no table import to a wide partner, and a LUT import to a wide lead writes both halves | abc pdr | unbounded |
| `lut_pair_banks` | both predistorters of a pair run the same mode and, when wide, the same bank at every stage, and a LUT write lands in both halves and misses every bank that either half reads | abc pdr | unbounded |
| `pulse_pair_banks` | both CFR stages of a pair run the same mode, apply the same bank and allocate the same generators with the same bank, and no pulse row lands in a bank that either half applies, reads, fills or holds | abc bmc3 | bounded, depth 56 (no wide pulse is played within it) |
| `coef_jobs` | every accepted job ends once with one slot release, and an abort ends it within 19 clocks at the harness's unit bounds | abc pdr | unbounded |

`make coverage` merges the line and user coverage of every simulation, unit and top level,
over the RTL of the four-chain build. The lowest unit is the top level, with 94.2% of lines
and 91.7% of branches. The 18 exclusions are listed with their reasons in
`dv/cover/exclusions.tsv`.

The 41 mutants of `dv/mutants.tsv` are deliberate one-line test bugs, each applied to a copy
of `rtl/` and run against its test (`make mutants`): the 30 of the first draw less M26, whose
line the output stage's rewrite removed, and a second draw of eleven from the RTL of the
400 MHz mode with one replacement for M26. 36 are killed, M10 and M17 are proved equivalent
by eqy and M38 and M39 by sby (`dv/mutants_equiv`), and M12 is waived with its reason.

`.ci/run` on a clean clone of the current code with an empty HOME, on 2 cores
(`taskset -c 0,1`) with nothing else running, ended with 521 passed and 0 failed in 7,169 s,
31 s under CI's two-hour limit. The instrumented test run took 7,126 s with all 476 tests
passed and no expected failure. Coverage reached 99.2% of lines (5,960 of 6,008) and 99.0% of
branches (2,441 of 2,466), every one of the 73 cover points was hit, all 21 proof runs passed,
and the mutants ended as above. The 8-core time was last measured before the judge's new
standard error, the narrowed mutant runs and the top-level pair assertions, at 2,020 s, which
misses the half-hour aim by 220 s (known issues, section Continuous integration time).

The run got faster than release 1.0's 2,647 s without dropping or shortening any check. Tests
that use the same top level, sources and options now share one Verilator build (release 1.0
built the four-chain top three times and the one-chain top three times), large generated
functions are split so that g++ compiles them in parallel and in minutes, only the signals
that tests read are public, so Verilator can optimize the rest, and the tests start longest
first from a committed table of measured durations (`dv/durations.tsv`). Each mutant first
runs against the quickest test case that catches it (`dv/mutants_nodes.tsv`) and falls back
to its whole test file. NumPy's BLAS keeps to one thread per worker. `.ci/run` sizes its test
workers from the cores and the free memory.

## Implementation

`doc/implementation.rst` describes synthesis, the unit layouts and the gate-level checks with
their full tables. `make synth` synthesizes both builds module by module, with the large
repeated submodules as shared parts, and times the linked netlist. The one-chain build has
2,059,230 cells and 27 macros, the four-chain build 5,182,272 cells and 54 macros, and they
meet 2.713 ns with 811.5 ps and 677.0 ps of slack. `make pnr` lays the design out unit by unit
with the stock OpenROAD flow. Thirteen layouts pass, among them the capture memory with its
eight macros. Those of the units that the 400 MHz mode changed (`cfr_generator`, `out`,
`duc_nco` and `dpd_hb`) ran on the current RTL, and the others on the RTL of release 1.0 or
1.1, whose modules have not changed since. On the RTL of release 1.1, `cfr_parts`, `coef` and
`solve_parts` routed with no DRC violation but missed hold at BC by 2.5, 4.9 and 3.6 ps on
macro pins that an input port drives, and `cfg` was stopped before the end. The mode has
changed the modules of `cfr_parts`, `coef` and `cfg` since, and they have had no layout on the
current RTL. The modules that no passing layout holds are listed in that document with their
reasons. The gate-level checks ran the synthesized logic of release 1.1 in Verilator against
the model, every module of the one-chain build at gate level once, and started the whole
netlist of release 1.1 from unknown values in Icarus with the data-path parts held unknown,
watching the control outputs of the top level and of each unit. They have not run on the
current RTL.
