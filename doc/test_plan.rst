Test plan
=========

Tests are cocotb testbenches on Verilator, run by ``make test`` through pytest. Each is
self-checking against the reference model or an independent Python reference, on fixed
seeds, with assertions on, random initial state and a simulated-time watchdog. The tables
name the test files.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - file
     - cases
   * - ``dv/units/common``
     - FIFO order, count and backpressure; both RAM wrappers in behavioural and macro views;
       synchronizers; reset tree assertion and release clock; delay; magnitude on corners and
       220,000 random samples; reciprocal on all 65,536 inputs
   * - ``dv/units/cfg``
     - reset values and access types against the header, unmapped addresses, commit snapshot
       (DR-3), commit timing, import acceptance and bank validity (DR-2, R2-5), commands,
       counters and interrupts, reset in traffic, both builds; the scheduler's abort flag set
       by each cause during a capture and while queued and cleared by the next start (RV-4), a
       CAP_START write beside a scheduled start (RV-5), the manager's write-back one clock
       before, in and after a commit access (RV-6), adaptation started on an invalid bank
       (RV-7); ``tb_cfg_wide`` on the one-, two- and four-chain builds: PAIR_CTRL, the
       partner's slice in ``cfg``, mode changes refused with REASON 4 and each MODE_CAUSE bit
       and accepted when idle, banks invalid and the manager cleared after a change (W-3), a
       queued job holding a change off, REASON 5 (W-6), imports to a wide partner refused and
       a wide pulse bank valid only when both halves are imported (W-4, W-10), the scheduler
       skipping a partner, and events counted by the mode of their sample across a change
       (W-7)
   * - ``dv/units/duc``
     - mixed traffic with commits, full scale, reset in traffic, filter response against
       SciPy, NCO spurs, random configurations; ``tb_duc_pair``: a lead and a partner as one
       wide DUC bit-exact against the model through mode changes, saturation and reset, the
       wide filter sets against SciPy and the limits, wide NCO spurs
   * - ``dv/units/cfr``, ``dv/units/out``
     - exact depth of data and marker, slice loads, saturation, disabled chain, reset in
       traffic; for the output stage also the ramp, the peak and average detectors, a pin
       fault at a random phase, random protection settings against the model and the
       saturation event as the number of saturated samples of each pair (sample 0 alone,
       sample 1 alone, both and none);
       ``test_cfr_reset``: a pulse row offered from the first cycle out of reset is refused
       there and taken in the second, after power-on and after a one-clock reset with a pulse
       playing, and the rows then play through all three stages equal to the CFR model;
       ``tb_out_pair``: a linked lead and partner bit-exact against the reference, a pin fault
       on the lead, peak and average over-power on each half within 16 clocks, the partner's
       pin ignored, mode changes, full-scale blocks of 2^15 clocks with a 2^48 wide block sum
       (W-9), and each half's saturation count of its own DAC port
   * - ``dv/units/cfr_stage``
     - one stage against an independent reference: isolated and dense peaks, windows and
       ties, threshold and enable changes, a bank switch while pulses play, an import into
       the idle bank, random settings, reset mid-stream, misses with bank switches at the
       closest spacing allowed, switches closer than that stopped by the stage's input check
       (``miss_chain_7``), and output saturation; pulse lengths with the generator busy time
       measured at eight lengths, the busy boundary, a full queue and late peaks (W-2);
       ``tb_cfr_stage_wide``: a linked lead and partner stage bit-exact against the reference
       with isolated peaks on both lanes, window edges at every half width with a window of 0
       acting as 1 (W-8), dense peaks with all three kinds of miss, and the pair in normal
       mode; ``test_ref_wide``: the reference's wide pulse placement against a direct
       convolution with the 509-tap pulse (W-1)
   * - ``dv/units/cfr_store``
     - the clipper bit-exact at its depth with marker and clip events, the clipper in reset,
       pulse rows into the idle bank while the stage reads the busy one, and one row write
       landing in all three stage copies
   * - ``dv/units/cfr_tb``
     - ``mtp_cfr`` against the CFR model: random configurations and commits, generators
       running out, two NR carriers with a designed pulse, pulses straddling a bank switch, a
       bank rewritten after a switch, and one stage alone; ``tb_cfr_tb_wide``: two whole CFRs
       linked as a wide pair through three stages and the clipper of each lane
   * - ``dv/units/dpd``, ``dv/units/dpd_tb``
     - a basic test, and the predistorter's own testbench: random LUTs on every
       branch, bank swaps under writes with a check that no pair mixes banks, latency in
       every mode, reset in traffic; ``tb_dpd_wide`` and ``tb_dpd_wide_tb``: a linked lead and
       partner bit-exact against the wide reference, with cross terms whose delays cross the
       lane boundary, owned bank swaps and LUT writes in wide traffic, mode changes, reset in
       traffic, the wide half-band response against SciPy
   * - ``dv/units/obs``
     - captures against the real capture memory, DC removal, marks and counts, flatline,
       ratio window, marker discard and retry, no free slot, reset in a capture
   * - ``dv/units/cap``, ``dv/units/cap_arb``
     - memory through every port, slots and DR-7, and the arbiter's own testbench against an
       independent cycle model, with the export share in every window (the proofs of
       ``make formal`` are listed in the verification notes, section Formal proofs)
   * - ``dv/units/dma``
     - every export region and length, outstanding bursts, refusals, write and read errors,
       LUT and coefficient import, reset in a transfer
   * - ``dv/units/align``
     - results and aligned stream bit-exact with the model over lag ranges 0 to 1023, delays
       0 to 511, all 64 phases and N = 2,048 to 8,192, with marks, noise and grant gaps; delay
       steps at sample 1,200 (R2-1, R3-1), noise-only and flatline feedback, idle after a
       reject (R3-3), aborts in every pass, reset in a job, a job in the first cycle after reset;
       ``test_align_reset``: a job offered from the first cycle out of reset is refused there
       and taken in the second, after power-on and after a one-clock reset in a job, with the
       result and stream equal to the model; ``test_align_corners``: a best phase of zero
       energy in both fine passes, and an abort in every clock of a score comparison
   * - ``dv/units/fp``, ``dv/units/nmse``, ``dv/units/solve``
     - add, multiply, reciprocal square root and conversions against NumPy float32 with
       flush, special values and every corner class; the NMSE task against float64; the
       solver against a float64 Cholesky within the stated bound, pivots just above and below
       the threshold, rank-one and zero matrices, aborts, reset mid-solve
   * - ``dv/units/adapt``
     - normalized Gram bit-exact at the solver's load port, the step within its bound, 1 to 24
       coefficients and all 255 branch patterns with the cross term d = 0 beside tap 0
       (R2-3), tone and silence rejected at the pivot test (DR-6), layouts out of range,
       aborts at 11 points, reset mid-solve, the first access after reset
   * - ``dv/units/coef``
     - judge cases and their one-ulp edges, damping and LUT entries bit-exact with a NumPy
       reference, bank swap and rollback, three rejects to freeze and unfreeze, aborts in
       every step, a commit change at acceptance, import and readback, reset in a job, random
       jobs, a PA fault that clears a hold, a transmit change, PA fault or enable toggle
       before the take, flagged by the scheduler (RV-4), the clear of both chains of a pair at
       an accepted mode change (``mode_change_clear``), and ``judge_sweep_chains``: the 290 chains of the judge sweep's CI subset, every
       end against the unit's reference and the outcome rule applied to what the unit did;
       ``test_coef_judge_constants``: the 1 dB and 2 dB boundaries and the capture-length
       scale against a judge written from the specification, failed by a one-ulp change of
       any constant
   * - ``dv/units/lut_merge``
     - the top-level LUT write merge against a model from the specification: the manager and
       an import writing at once under per-chain backpressure, every write taken once and in
       order, resets in mid-table with a write from both sources in the first cycle after,
       three seeds from random initial state

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - file
     - cases
   * - ``dv/tests/test_top_transmit.py``
     - one NR carrier in bypass and through an identity LUT, four chains with random
       configurations, underflow, latency in every mode (CFR stages included), layout
       change, DR-3, image rejection and NCO spurs, EVT_OUT_SAT with sample 1 alone and both
       samples saturating and with the chain disabled behind saturating samples, register
       reset values and access types, PSLVERR, reset in traffic, APB in the first cycle after
       reset
   * - ``dv/tests/test_top_capture.py``
     - capture export bit-exact with the loopback, full load at windows of 256 and 4,096
       with the export share, AXI backpressure and errors, LUT import through the DPD,
       DR-2, R2-5, DR-7, reset in a capture and an export, screening, marker discard
   * - ``dv/tests/test_top_cfr.py``
     - two NR carriers on every chain bit-exact with the miss and clip counters, the PAR and
       EVM targets, a layout change with a pulse imported mid-stream, latency with zero to
       three stages and the clipper
   * - ``dv/tests/test_top_pa.py``
     - a pin fault mid-traffic, peak and average over-power, ramp steps at enable, a reset
       with latched faults and a PA_STATUS read in the first clock out of reset
   * - ``dv/tests/test_top_wide.py``
     - the two-chain build with pair 0 wide: carriers at -150 and +150 MHz bit-exact on both
       DAC ports with three stages, the clipper and a random LUT, peaks played on both lanes
       (W-1), the lead's counters and the partner's ports idle, framed on 2, 4 and 8 lanes;
       the PAR and EVM targets; latency of 688 clocks in normal, wide and normal mode again,
       and on the four-chain build with pair 0 wide and chains 2 and 3 normal; image
       rejection and NCO spurs; a layout change; mode changes refused with REASON 4 and
       MODE_CAUSE, banks invalid after a change and a clean start of the new mode; pulse and
       LUT bank switches with imports while the old bank drains, with no mixed bank in any
       clock; a pin fault on the lead, over-power on each half and the partner's pin ignored;
       reset in traffic with a write in the first clock after it; the queue-full miss (W-2);
       refusals with a trial, job, capture and import in flight and old banks refused after a
       change (W-3); LUT and coefficient imports to the partner refused (W-4); REASON 5 (W-6);
       a window of 0 (W-8); a 2^48 block sum (W-9); a pulse bank whose halves come from two
       pulses (W-10); the lead's EVT_OUT_SAT with sample 0, sample 1 and both saturating on
       each port; a spectral smoke case
   * - ``dv/tests/test_top_wide_model.py``
     - both DAC ports of a wide pair against the transmit model of the mode in bypass, and
       with two CFR stages of pulse length 40 and a random LUT with cross terms
   * - ``dv/tests/test_wide_env.py``
     - the wide test helpers and the wide JESD204 transport on model data: lane order, frame
       layout on 1 to 8 lanes and its deframer, the comparison rejecting a shift or one wrong
       sample, the odd DAC samples as the CFR output, the pulse halves, the fault ramp and the
       specification's +150 MHz NCO word
   * - ``dv/tests/test_top_env.py``
     - the test environment on its own: the strobe stream, the DAC comparison accepting the
       model and rejecting a shift or one wrong sample, the commit timing example, the
       register header and the pair packing
   * - ``dv/tests/test_top_one_chain.py``
     - the reduced build: registers, absent chains, one carrier, the EVT_OUT_SAT cases, reset,
       capture and export
   * - ``dv/tests/test_top_reset.py``
     - the reduced build with two carriers playing, an export running and APB reads back to
       back: a reset pulse of one clock, and resets reasserted between E1 and E2 and between
       E2 and E3. Every port stays closed until E3 after the last release and ``pa_en``
       follows ``dac_valid`` outside reset. The read caught by the reset completes in the
       second cycle out of reset, an IMP_START set up in the first cycle completes without a
       wait state, every register reads its reset value, and the restart is bit-exact from
       strobe 0, through the imported LUT after the reasserted resets. A pulse import with
       CFR off and a LUT import with the predistorter bypassed, whose read data the AXI
       memory delays by 2,000 clocks: a commit selecting the bank under import is refused
       with REASON 2 or 3, one keeping the other bank is accepted, and the import ends by
       itself within 2,128 clocks (pulse) or 4,576 clocks (LUT) of its start, with the bank
       valid
   * - ``dv/tests/test_top_jesd.py``
     - the JESD204 transport model against hand-written frames on 1, 2 and 4 lanes, and the
       reduced build's DAC port with two carriers framed on 1, 2 and 4 lanes, one frame per
       clock, deframed by separate code and equal to the model
   * - ``dv/tests/test_harness.py``
     - the harness against a stand-in of the top level
   * - ``dv/tests/test_top_adapt.py``
     - closed loop through the PA model on the one-chain build: loop delay and uncorrected
       ACLR, no job before a request, the predistortion target, 30 dB SNR with saturated,
       dropped, delay-stepped and misaligned captures, silence and a single tone frozen after
       three rejects (DR-6), PA fault during a trial (DR-1), flatline and saturation, carrier
       gain commit with a trial on air (DR-4), gain commit during correlation (R2-6),
       adaptation off in the update step (R2-4), over-power and three failed captures during a
       trial (DR-1), reset in a job with an access in the first cycle after reset; adaptation
       from the identity LUT at 30 dB feedback SNR with 2,048-sample captures, the ACLR after
       every job and every committed update held to the robustness target
   * - ``dv/tests/test_top_align.py``
     - an alignment job on the one-chain build beside full-load writers and export: no sample
       lost, export share per window, alignment registers equal to the model
   * - ``dv/tests/test_top_sched.py``
     - adaptation registers after reset, rejects to freeze and unfreeze, the capture-length
       gate of the scheduler
   * - ``dv/tests/test_top_adapt_four.py``
     - four chains adapting while exports of a held slot run back to back, with every export
       intact and the jobs in round robin
   * - ``dv/tests/test_top_adapt_corners.py``
     - one chain: a constant-envelope capture that passes screening and alignment ends with
       cause PIVOT, and three freeze the chain with the last good bank on air (DR-6); a fully
       dropped capture rejected and counted with no update; a job after a layout commit whose
       capture does not straddle the marker (DR-4); the last good bank written back into a
       pending commit when adaptation is switched off (R3-5), also in the clock of a commit
       access (RV-6); a commit that starts adaptation on a never-imported bank refused with
       REASON 3, and the DAC output equal to the model after bypass is cleared (RV-7)
   * - ``dv/tests/test_top_adapt_model.py``
     - four chains: every adaptation capture compared word for word with the streams the
       harness played, with drop and saturation marks, and each job's alignment sums, NMSE
       and aligned stream equal to the model; a 24-coefficient job with all four cross terms
       whose ends, baseline and read-back coefficient store agree with the model
   * - ``dv/tests/test_top_features.py``
     - on the one-chain build: a coefficient set imported over AXI reads back exactly, and
       the next update's trial set equals that set plus the model's step, which a start from
       the identity would miss; a job whose capture fails on the power ratio alone ends as a
       capture reject with the capture outcome of the model, no LUT write and its slot free;
       four import starts during a slow LUT import get PSLVERR with REASON 1 (3 for target
       3), and the running import ends with its table bit-exact through the predistorter;
       DECERR on an import read and on an export write response, each ending with its error
       interrupt, no new request or write strobe after the abort, and the next import and
       export bit-exact; one CFR stage with more peaks than its eight generators, whose miss
       and clip counters and DAC output equal the model. On the four-chain build: four
       chains with intervals of 0, 80, 150 and 300, whose capture starts over two freeze and
       unfreeze rounds agree clock for clock with a scheduler model written from the
       specification, which with round robin replaced by fixed priority, or with other
       intervals, does not
   * - ``dv/tests/test_top_planned.py``
     - one chain, with every job's alignment result, NMSE and aligned stream against the
       model: a delay step of 40 samples at feedback sample 1,200 of a 2,048-sample capture
       while the chain holds only a measurement, rejected with DELAY_STEP and counted, and
       the next clean job judged against the earlier measurement alone (R2-1); at 30 dB
       feedback SNR with 8,192-sample captures and mu = 0, an unchanged bank and a bank 2 dB
       worse under trial, placed by the NMSE the alignment model measures, each end against
       the judge model replayed with the model's standard error and the scatter written, the
       unchanged bank never rejected and the worse one never accepted (R2-2, DR-5); a carrier gain commit written while a job's
       capture runs with a trial on air, which rolls the trial back and clears the baseline,
       discards the capture and retries it right after the marker, with no reject and the
       last good bank on air (DR-4); a capture length change while a job owns slot 1, with a
       software capture in its solve step taken at the old length, the Gram inputs and the
       export against the model, no scheduled capture while the length waits, and the next
       job captured at 8,192 samples (DR-7); a carrier gain commit 300 clocks before the end
       of a capture whose marker does not cross it, and a PA fault at the pin cleared before
       the take, each ending the job as an abort with no reject (RV-4); on the four-chain
       build, a commit of chain 1 while its job waits behind chain 0's (RV-4)
   * - ``dv/tests/test_top_judge.py``
     - one chain at 30 dB feedback SNR with ADAPT_JUDGE_SCATTER at 0.2: trials of an unchanged
       bank, banks 0.5, 1.5, 2 and 4 dB worse (2 dB also with sparse dropped samples) and a
       bank 3 dB better, at 2,048 and 8,192 samples, every job's alignment, NMSE and end
       against the models; unchanged, slightly worse and better banks never rejected and no
       freeze, worse banks never accepted and never the last good bank; a bank at the 1 dB
       limit judged over seven undecided trials, none accepted or rejected, until the baseline
       holds eight captures and the chain holds within 72 jobs (R2-2); with the same bank, a
       holding chain released by a software job and by a carrier-gain commit, and kept by a
       commit of its interval alone
   * - ``dv/model/test_coef_model.py``, ``dv/model/test_pa_model.py``,
       ``dv/model/test_sched_model.py``
     - the coefficient manager model (single-precision rounding, conversion, judging, freeze),
       the PA model (blocks, compression, ACLR, three cycles of the specified adaptation
       through the models alone) and the scheduler model (the start window after a job end
       over all sixteen prescaler phases, an interval of 0, round robin, unready chains)
   * - ``dv/model/test_align_model.py``, ``dv/model/test_capture_model.py``,
       ``dv/model/test_cfr_model.py``, ``dv/model/test_engine_model.py``,
       ``dv/model/test_model_filters.py``, ``dv/model/test_model_transmit.py``,
       ``dv/model/test_protect_model.py``
     - the alignment, capture, CFR, engine, filter, transmit and PA protection models against
       direct computations, SciPy and the examples of the specification
   * - ``dv/model/test_wide_model.py``, ``dv/model/test_cfr_queue_model.py``,
       ``dv/model/test_commit_rules_model.py``
     - the 400 MHz mode model: the wide DUC sets and NCO against SciPy and the limits, the
       wide half-band against ``upfirdn``, wide pulse placement against a direct convolution of
       the 509-tap pulse for single and overlapping peaks (W-1), the peak queue and row lead
       against a clock-by-clock transcription, equal latency in both modes, the commit and
       import rules of a mode change with their reasons and causes

Coverage
--------

``make coverage`` runs the suite of ``make test`` once with ``MTP_COVERAGE=1`` and then
``scripts/coverage.py``. With the switch on, ``dv/simrun.py`` builds every testbench with
Verilator's ``--coverage-line --coverage-user`` (no toggle coverage) in a build folder of its own,
compiles the bind files of ``dv/cover`` whose target module is in the build, and gives each
simulation its own data file in ``coverage/`` under the build folder. CI turns the switch on for
its one test run and then runs only the report.

The script merges the data files with ``verilator_coverage`` into ``coverage_report/merged.dat``
and an lcov file beside it. It keeps the points in the files of the four-chain build
(``rtl/mtp_dfe.f``), so the macro models and the testbenches are left out, and folds every
instance and every test onto its place in the source. A unit is a folder of ``rtl/``. The script
fails when the total of lines or of branches is below 90%, when a point of the cover table is
missed, when a cover property has no row in the table, when a unit with procedural code has no
data, or when an exclusion matches no point.

We count as Verilator marks the code:

- A *line* is a source line inside the statements of some coverage point, and it is hit when
  one of those points ran. Verilator puts a point on each procedural block and on each arm of
  a decision. A continuous assignment without ``?:`` has no point, and neither has code in a
  generate branch or an ``ifdef`` that no build elaborates.
- A *branch* is one arm of a decision: the ``if`` and the ``else`` of a plain ``if`` (an ``if``
  without ``else`` still has two arms), each arm of an ``if``/``else if`` chain, each item of a
  ``case`` with its ``default``, and each side of a ``?:``. Verilator files the arms of a plain
  ``if`` and of a ``?:`` as ``branch`` points, and the arms of a chain and the case items as
  ``line`` points with the comments ``if``, ``elsif``, ``else`` and ``case``. The script counts
  all of them, and only the entry point of a block (``block``) is not a branch.
  The conditions inside an expression (``&&``, ``||``) are not branches, because expression
  coverage is off.

Figures
~~~~~~~

``make coverage`` prints the line and branch figures of each unit and the total, then the count
of every cover point. The figures below come from the instrumented test run of ``.ci/run`` on a
clean clone of the current code with the 400 MHz mode (216 coverage files merged). Every one
of the 73 cover points was hit.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - unit
     - lines
     - lines, %
     - branches
     - branches, %
   * - adapt
     - 1,001 / 1,012
     - 98.9
     - 404 / 409
     - 98.8
   * - align
     - 736 / 758
     - 97.1
     - 260 / 264
     - 98.5
   * - cap
     - 158 / 158
     - 100.0
     - 59 / 59
     - 100.0
   * - cfg
     - 883 / 887
     - 99.5
     - 333 / 340
     - 97.9
   * - cfr
     - 473 / 473
     - 100.0
     - 189 / 189
     - 100.0
   * - coef
     - 775 / 780
     - 99.4
     - 357 / 360
     - 99.2
   * - common
     - 631 / 632
     - 99.8
     - 366 / 367
     - 99.7
   * - dma
     - 251 / 251
     - 100.0
     - 123 / 124
     - 99.2
   * - dpd
     - 263 / 263
     - 100.0
     - 96 / 96
     - 100.0
   * - duc
     - 179 / 179
     - 100.0
     - 58 / 58
     - 100.0
   * - obs
     - 288 / 288
     - 100.0
     - 102 / 104
     - 98.1
   * - out
     - 205 / 205
     - 100.0
     - 67 / 67
     - 100.0
   * - top
     - 71 / 76
     - 93.4
     - 20 / 22
     - 90.9
   * - **total**
     - 5,914 / 5,962
     - 99.2
     - 2,434 / 2,459
     - 99.0

The top level is the lowest unit, with two of its branches missed, and no exclusion was added
for it.

Exclusions
~~~~~~~~~~

``dv/cover/exclusions.tsv`` holds every exclusion with its reason, and the report prints how
many points each row took out. A row names a file, a text found on exactly one line of it (the
first line) and the text of the next line from there that ends the range (or ``-`` for one
line). Every point that starts in the range is left out, so a row that no longer fits its code
fails the report rather than drifting. The rows fall into four groups:

- The checker code in the ``ifndef SYNTHESIS`` blocks of eight files (registers and queues that only
  the assertions read), because it is not part of the synthesized design.
- The saturation arms of four functions and the ``return`` case items of three, because
  Verilator 5.052 never counts an arm whose statement is a ``return`` in a function. We checked
  this on a small module, where such arms read 0 although the inputs took them. Such an arm
  cannot be measured, so a test has to show that it runs. The CFR stage case below does that for
  the stage's clamp. For the other six we have not checked which test reaches them.
- The bodies of ``chain_reset`` and ``cfg_reset``, which only build the ``CfgReset`` constant
  and are folded at elaboration.
- The body of the DUC pad loop, which is empty because ``LatDuc`` = 16 leaves ``PadDepth`` = 1.

Tests for coverage holes
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - test
     - case
   * - ``dv/units/cfr_stage/test_cfr_stage_holes.py``
     - ``output_saturation``: a pulse bank of taps at -1 doubles three peaks instead of
       cancelling them, so the stage output clamps on both sides of the I rail and on the Q
       rail, bit-exact against ``ref_cfr_stage``
   * - ``dv/units/cfr_tb/test_cfr_tb_holes.py``
     - ``one_stage``: ``mtp_cfr`` with one stage, with and without the clipper, then two stages
       and one again, against the CFR model (the random configurations of ``tb_cfr_tb`` never
       drew one stage)

Cover points
~~~~~~~~~~~~

Each point is a ``cover property`` in a bind module under ``dv/cover`` (``mtp_cfg_cover`` is
bound into ``mtp_cfg``), so the RTL is not touched. A point counts when any test hits it, in a
unit testbench or at the top level. The script reads the first column of this table.

.. list-table::
   :header-rows: 1
   :widths: 32 18 50

   * - point
     - module
     - hit when
   * - ``c_duc_one_carrier``
     - ``mtp_duc``
     - a strobe with exactly one carrier of an enabled chain on
   * - ``c_duc_two_carriers``
     - ``mtp_duc``
     - a strobe with both carriers of an enabled chain on
   * - ``c_duc_class_0``
     - ``mtp_duc``
     - a strobe with a carrier of bandwidth class 0 on
   * - ``c_duc_class_1``
     - ``mtp_duc``
     - the same for class 1
   * - ``c_duc_class_2``
     - ``mtp_duc``
     - the same for class 2
   * - ``c_duc_class_3``
     - ``mtp_duc``
     - the same for class 3
   * - ``c_cfr_stages_0``
     - ``mtp_cfr``
     - a marker that brings in a configuration with no CFR stage
   * - ``c_cfr_stages_1``
     - ``mtp_cfr``
     - the same with one stage
   * - ``c_cfr_stages_2``
     - ``mtp_cfr``
     - the same with two stages
   * - ``c_cfr_stages_3``
     - ``mtp_cfr``
     - the same with three stages
   * - ``c_cfr_miss_to_clipper``
     - ``mtp_cfr``
     - a stage raises its miss event (a peak with no free generator) while the clipper is enabled,
       so the peak goes on to the clipper uncancelled
   * - ``c_cfr_clip``
     - ``mtp_cfr``
     - the clipper clips a sample
   * - ``c_cfr_pulse_swap_under_write``
     - ``mtp_cfr``
     - a pulse row write to the bank that a swap left is offered while that swap is still within
       the CFR depth (616 clocks)
   * - ``c_dpd_bypass``
     - ``mtp_dpd``
     - a pair enters the actuator in bypass
   * - ``c_dpd_branch_0_only``
     - ``mtp_dpd``
     - a pair with branch 0 alone enabled
   * - ``c_dpd_memory_taps``
     - ``mtp_dpd``
     - a pair with some of the memory branches 1 to 3 and no cross term
   * - ``c_dpd_cross_terms``
     - ``mtp_dpd``
     - a pair with a cross-term branch (4 to 7) but not all eight branches
   * - ``c_dpd_all_branches``
     - ``mtp_dpd``
     - a pair with all eight branches
   * - ``c_dpd_lut_swap_under_write``
     - ``mtp_dpd``
     - a LUT write (an import or the coefficient manager) to the bank that a swap left is offered
       while that swap is still within the actuator depth (32 clocks)
   * - ``c_capture_2048``
     - ``mtp_obs``
     - a capture of 2,048 samples completes
   * - ``c_capture_4096``
     - ``mtp_obs``
     - the same for 4,096 samples
   * - ``c_capture_8192``
     - ``mtp_obs``
     - the same for 8,192 samples
   * - ``c_job_measure``
     - ``mtp_coef_ctrl``
     - a job ends with EndMeasure
   * - ``c_job_update``
     - ``mtp_coef_ctrl``
     - a job ends with EndUpdate
   * - ``c_job_hold``
     - ``mtp_coef_ctrl``
     - a job ends with EndHold
   * - ``c_job_refused``
     - ``mtp_coef_ctrl``
     - a job ends with EndRefused
   * - ``c_job_reject_capture``
     - ``mtp_coef_ctrl``
     - a job ends with EndReject and CauseCapture
   * - ``c_job_reject_confidence``
     - ``mtp_coef_ctrl``
     - the same with CauseConfidence
   * - ``c_job_reject_delay_step``
     - ``mtp_coef_ctrl``
     - the same with CauseDelayStep
   * - ``c_job_reject_pivot``
     - ``mtp_coef_ctrl``
     - the same with CausePivot
   * - ``c_job_reject_rollback``
     - ``mtp_coef_ctrl``
     - the same with CauseRollback
   * - ``c_job_abort``
     - ``mtp_coef_ctrl``
     - a job ends with EndAbort
   * - ``c_job_abort_pa_fault``
     - ``mtp_coef_ctrl``
     - a running job first sees an abort, and the chain's PA fault is latched
   * - ``c_job_abort_tx_change``
     - ``mtp_coef_ctrl``
     - the same with a transmit change of the chain
   * - ``c_job_abort_disable``
     - ``mtp_coef_ctrl``
     - the same with the chain's adaptation disabled
   * - ``c_job_freeze``
     - ``mtp_coef_chains``
     - a chain becomes frozen
   * - ``c_job_unfreeze``
     - ``mtp_coef_chains``
     - a frozen chain is unfrozen
   * - ``c_arb_deadline_ref``
     - ``mtp_cap_arb``
     - the deadline stage grants the reference writer
   * - ``c_arb_deadline_fb``
     - ``mtp_cap_arb``
     - the deadline stage grants the feedback writer
   * - ``c_arb_tail_ref``
     - ``mtp_cap_arb``
     - the round robin grants the reference writer at or over its budget, let through by the tail
       rule
   * - ``c_arb_tail_fb``
     - ``mtp_cap_arb``
     - the same for the feedback writer
   * - ``c_arb_round_robin_ref``
     - ``mtp_cap_arb``
     - the round robin grants the reference writer within its budget
   * - ``c_arb_round_robin_fb``
     - ``mtp_cap_arb``
     - the same for the feedback writer
   * - ``c_arb_round_robin_adapt``
     - ``mtp_cap_arb``
     - the round robin grants the adaptation reader
   * - ``c_arb_round_robin_export``
     - ``mtp_cap_arb``
     - the round robin grants the export reader
   * - ``c_arb_window_256``
     - ``mtp_cap_arb``
     - a regulator window of 256 clocks ends
   * - ``c_arb_window_4096``
     - ``mtp_cap_arb``
     - a regulator window of 4,096 clocks ends
   * - ``c_pa_pin``
     - ``mtp_out``
     - a PA fault at the pin reaches the fault latch
   * - ``c_pa_peak``
     - ``mtp_out``
     - the peak detector reports over-power
   * - ``c_pa_average``
     - ``mtp_out``
     - the average detector reports over-power
   * - ``c_irq_underflow``
     - ``mtp_cfg_events``
     - an underflow interrupt of any chain and carrier is set
   * - ``c_irq_cap_done``
     - ``mtp_cfg_events``
     - the capture-done interrupt is set
   * - ``c_irq_cap_fail``
     - ``mtp_cfg_events``
     - the capture-fail interrupt is set
   * - ``c_irq_exp_done``
     - ``mtp_cfg_events``
     - the export-done interrupt is set
   * - ``c_irq_exp_error``
     - ``mtp_cfg_events``
     - the export-error interrupt is set
   * - ``c_irq_imp_done``
     - ``mtp_cfg_events``
     - the import-done interrupt is set
   * - ``c_irq_imp_error``
     - ``mtp_cfg_events``
     - the import-error interrupt is set
   * - ``c_irq_pa_fault``
     - ``mtp_cfg_events``
     - a PA fault interrupt of any chain is set
   * - ``c_irq_job_done``
     - ``mtp_cfg_events``
     - the job-done interrupt is set
   * - ``c_irq_job_reject``
     - ``mtp_cfg_events``
     - the job-reject interrupt is set
   * - ``c_irq_freeze``
     - ``mtp_cfg_events``
     - a freeze interrupt of any chain is set
   * - ``c_pslverr_unmapped``
     - ``mtp_cfg``
     - an access to an unmapped or misaligned address
   * - ``c_pslverr_read_only``
     - ``mtp_cfg``
     - a write to a read-only register
   * - ``c_pslverr_commit_pending``
     - ``mtp_cfg``
     - a commit refused because the pending struct is occupied
   * - ``c_pslverr_commit_pulse_invalid``
     - ``mtp_cfg``
     - a commit refused because it selects an invalid pulse bank
   * - ``c_pslverr_commit_lut_invalid``
     - ``mtp_cfg``
     - a commit refused because it selects an invalid LUT bank
   * - ``c_pslverr_import_in_flight``
     - ``mtp_cfg``
     - an import refused because one is in flight
   * - ``c_pslverr_import_selected``
     - ``mtp_cfg``
     - an import refused because its bank is selected or the chain adapts
   * - ``c_pslverr_import_bad_target``
     - ``mtp_cfg``
     - an import refused with a target code of 3 or a chain at or above NumChains
   * - ``c_axi_write_slverr``
     - ``mtp_dma``
     - a write response with SLVERR
   * - ``c_axi_write_decerr``
     - ``mtp_dma``
     - a write response with DECERR
   * - ``c_axi_read_slverr``
     - ``mtp_dma``
     - a read beat with SLVERR
   * - ``c_axi_read_decerr``
     - ``mtp_dma``
     - a read beat with DECERR
