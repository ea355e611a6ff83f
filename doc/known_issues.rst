Known issues
============

This list holds every feature that is not built yet, every target that is not met or not
measured yet, and every test that fails. Each line gives the reason.

Sign-off not complete
---------------------

Every unit runs at the top level. The release sign-off of the requirements is not complete,
because ``make pnr`` does not pass on every unit and the gate-level checks did not run on the
whole netlist.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - Unit layouts (``make pnr``)
     - Thirteen layouts pass, the capture memory with its eight hand-placed macros among
       them. The layouts of the units that the 400 MHz mode changed (``cfr_generator``,
       ``out``, ``duc_nco`` and ``dpd_hb``) ran on the current RTL, ``out`` and ``dpd_hb`` in the
       lead's form only. The other passing layouts ran on the RTL of release 1.0 or 1.1, whose
       modules have not changed since. On the RTL of release 1.1 and after two attempts each,
       the CFR peak engine with clipper and pulse store (``cfr_parts``) and the coefficient
       manager (``coef``) routed with no DRC violation and met setup, but missed hold at BC on
       macro pins that an input port drives through buffers alone: ``cfr_parts`` by 2.5 ps at
       best on pulse-store write data, and ``coef`` by 4.9 ps (2.1 ps before the review fixes)
       on a coefficient-store read address. A 20 ps hold margin did not close either. The
       mode has changed both units since, and neither has had a layout on the current RTL.
       The solver's setup, memory and normalizer (``solve_parts``, unchanged since) miss the
       same way by 3.6 ps on a triangle-store macro. The register file was stopped in clock
       tree synthesis and has had no layout on the current RTL, and an alignment lane with
       the Farrow filter and the solver's floating-point lane did not get a run. One DPD branch, the whole solver, a CFR stage, a DUC carrier,
       the correlator, the Gram and the engine's NMSE unit are too large for one layout here,
       and no reduced-size parameter was added for them. Implementation (section Place and
       route) lists every module that no passing layout contains, with the reason.
   * - Gate-level checks on the one-chain netlist (``make gl-reset``, ``make gl-sim``)
     - The whole one-chain netlist (about two million cells) needs about 13 GB in Icarus and
       20 GB in Verilator, which the layout runs did not leave free. So the Verilator runs
       take one or two units at gate level each and the reset check holds the data-path parts
       unknown. Every run and the top-level reset check, which also watches each unit's
       control outputs, ran on the netlist of release 1.1, and the ``dma`` run took the
       four-chain ``mtp_dma``. None of them has run on the current RTL, whose netlist
       ``make synth`` has written. See Implementation (section Gate-level checks).

400 MHz mode
------------

The transmit path of the 400 MHz mode runs at the top level on the two-chain and four-chain
builds. These parts of the mode are not built or not shown yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - capture and adaptation of a wide chain
     - Not built. The feedback port of four samples per clock, the 512-bit capture word, the
       reference tap of a wide chain and the half-band decimator for a normal chain's feedback
       at the four-sample rate (review finding W-5) are later work, so a commit that enables
       adaptation on a wide lead is refused with REASON 5, and a wide chain runs with an
       imported LUT or in bypass. A software capture of a wide pair records the lead's own
       samples only.
   * - synthesis, layout and gate-level checks of the mode
     - ``make synth`` ran on the RTL of the mode, and both builds meet 2.713 ns at the slow
       corner before layout, paths between units and between the halves of a wide pair
       included (811.5 ps one chain, 677.0 ps four chains, Implementation, section
       Synthesis). ``make pnr`` passes on the current RTL for ``cfr_generator`` (the partner's
       form), ``out``, ``duc_nco`` and ``dpd_hb`` (the lead's form). The partner's forms of
       ``out`` and ``dpd_hb``, the units of ``cfr_parts``, ``coef`` and ``cfg`` and any path
       between units have had no layout on the current RTL, and the gate-level checks did not
       run on it.
   * - ``pulse_pair_banks`` is bounded
     - The proof of the pulse banks of a wide pair holds to depth 56, and no wide pulse is
       played within that depth, because the induction invariants of the pair (the lane bits
       in the queue, each generator's remaining count with the extra clock of a lane-1 pulse,
       and the halves' generator states) are not written. The deeper steps took over 20 s each,
       and abc pdr on the same harness without those invariants did not decide the proof in a
       short run by hand.
   * - concurrent forms of the pair properties
     - The properties of ``pair_banks``, ``lut_pair_banks`` and ``pulse_pair_banks`` that
       compare the two halves run as assertions in ``mtp_dfe``. Eight of the new ones
       (``a_lut_import_unused``, ``a_lut_import_both_halves``, ``a_partner_not_owned``,
       ``a_pair_dpd_mode``, both ``a_pair_dpd_write_unused`` checks, ``a_pair_cfr_mode`` and
       ``a_pair_alloc_bank``) and the earlier ``a_pair_lut_both`` and ``a_pair_lockstep`` were
       not shown to fail in simulation. None of the deliberate test bugs of the proofs made
       them fail, and no other fault was run against them. The new assertions have run in the
       top-level wide, transmit, capture, feature, PA, reset and one-chain tests, not yet in
       the rest of ``make test`` (adaptation, alignment, scheduler, judge, JESD and CFR).
       ``import_chain_mapped`` and ``lut_import_invalid`` have no concurrent form.
   * - assumption of ``lut_pair_banks``
     - The proof assumes that the coefficient manager takes a chain only while it is enabled
       and adapts in the committed configuration, and it models the commit with a small model
       and the register file's view function instead of ``mtp_cfg_commit``. The assumption was
       not checked against the manager. It also copies the top level's pair wiring, so a fault
       in that wiring is left to the top-level tests.
   * - average detector across a change into wide mode
     - A block of ``avg_window_log2`` of 10 or more can hold powers from before a change into
       wide mode and be shifted by the wide rule, so its mean reads low. The specification
       states this, and software keeps the window at 9 or less in the commits that disable a
       pair and change its mode.
   * - CFR of a wide pair
     - The supply of pulse rows to the generators is asserted in simulation
       (``a_row_ready``) and not proven. A fill and a read of row 0 in one clock was fixed
       after reading the code, and no test was shown to fail before the fix. A change of mode
       while a pulse still plays is caught only by the assertion ``a_mode_change_quiet``,
       because the commit rules never let it happen. The whole-CFR wide unit runs start from
       silence.
   * - events of a wide pair
     - The clipper's ``clip_wide`` output is not connected, because the register file moves
       the count of each event to the lead at the clock when the marker reaches the unit that
       raises it. No top-level test covers events across a mode change (W-7), which the
       register file's unit test covers.
   * - top-level tests of the mode
     - Each case runs one seed and one carrier layout. The PAR and EVM thresholds were shown
       to fail only through the bit-exact comparison, and the EVM takes four OFDM symbols per
       carrier because a recording holds 65,536 clocks. The smoke case
       ``wide_pair_bypass_smoke`` checks the spectrum only and passes with the partner's port
       one clock late. The refusal of a mode change for a job was reached only with the chain
       still enabled, because the design had ended the job before the next commit, and a held
       capture slot as a cause is not tested. The deliberate test bugs of the top-level wide
       cases were faults at the ports, and ``mixed_pairs_latency`` was not run against one.
   * - repeated testbench code
     - The Python pair testbenches of the DUC, predistorter, CFR stage and output stage take
       their common steps from the single-chain testbenches. The pair proofs still repeat
       parts of their single-chain counterparts (the duplicates report pairs
       ``mtp_fv_pulse_pair_banks.sv`` with ``mtp_fv_pulse_banks.sv`` over 39 lines). The
       SystemVerilog wrappers of the pair testbenches repeat the port lists and the
       configuration slice of the single-chain wrappers, as well as the CFR stage's behavioural
       pulse memory and the predistorter's LUT write packing (``tb_cfr_stage_pair_top.sv`` with
       ``tb_cfr_stage_top.sv`` over 23 lines, ``tb_dpd_pair_top.sv`` with ``tb_dpd_top.sv`` over
       20 lines), which were not folded. The top-level wide cases in ``tb_top_wide.py``
       repeat the shape of their play, collect and compare steps (12 lines) with settings of
       their own, and ``tb_duc_pair.py`` shares 13 lines of bench start-up with ``tb_duc.py``
       on other ports.
   * - half-band saturation after reset
     - The half-band filter's saturation event stays off for about the first ten samples
       after reset, which the transmit specification does not state. This was already so
       before the mode.

Timing
------

Setup timing before layout has been run per unit (``make timing``), where every data path
meets 2.713 ns. The figures have no wire load and an ideal clock, and neither hold timing nor
the fast corner was checked. ``make synth`` times the linked netlists of the one-chain and the four-chain
builds whole, paths between units included, and every data path meets 2.713 ns. The worst
paths of the four-chain build run from the committed configuration into the CFR peak engines
of the partner chains (677.0 ps), and those of the one-chain build lie inside the adaptation
engine (811.5 ps). Hold
and the fast corner are not checked before layout. The layout flow (``make pnr``) times both corners
after routing, but only of the units it holds (Implementation, section Place and route).

Each layout holds one unit or part of one, so no path between units is timed after routing.
Its ports get a budget instead: a third of the period on each side, and a 20 ps minimum
delay taken from the clock pin of one register of the unit. The budget assumes that the
neighbouring registers see the same insertion delay as that register, which only a layout of
the whole chain can confirm.

The reset reaches each unit from its own leaf of a registered tree. The leaves that drive
reset pins drive nothing else, and two separate leaves per chain give the carrier and LUT
write ports their release copy. ``make synth`` lists every reset net with the number of reset
pins it drives and does not time them. Each unit layout of ``make pnr`` times recovery and
removal of its own reset pins from its reset port, under the same port budget as the data
inputs (path group ``asynchronous``), and every finished layout meets both at both corners.
The tree itself and the wires from its leaves to the units are in no layout, so that part of
the reset path is untimed.

Continuous integration time
---------------------------

``.ci/run`` holds coverage and the proofs and aims at half an hour. On a clean clone of the
current code, an empty HOME and 8 cores with nothing else running, it took 894 seconds and
ended with 532 passed and 0 failed. On 2 cores (``taskset -c 0,1``) it was last measured on
the code before the output saturation fix, which added eleven tests (seven top-level cases and
four model tests) and two cocotb cases of the output stage's unit test. There it took 7,169
seconds and ended with 521 passed and 0 failed, 31 seconds under CI's two-hour limit, so
with the new tests it may no longer fit. The instrumented test run took 7,126 seconds of that, and the two hold cases of the
judge took 1,833 and 2,081 seconds of it (the second after a 252-second build). Two rounds of cuts came before this run, and
neither dropped or weakened a check: each mutant first runs only the cocotb case that caught it
and then its whole test file if that case passes, the cfg unit model packs each snapshot once,
three Python paths of the top-level tests (the NMSE delay search, the LUT gain and the PA loop's
block service) do less work with results checked bit for bit by model tests, and the slot probe
looks up its signal handles once. The probe reads the same signals on the same edges as before,
which no test checks directly.
Before CI runs on 2 cores, more must be cut. The largest remaining costs are Python in the
top-level adaptation tests (the alignment model above all) and the two hold cases.

In an earlier run on a machine shared with two layout runs and the four-chain timing, mutant
M02 ran into the mutant runner's 20-minute wall-clock limit, and the model's speed test failed
on wall time (32 s against 20 s). The speed test now measures CPU time. While M02 was checked,
a run of the mutant runner with a Python that had no pytest counted the mutant as killed,
because pytest's exit code 1 also means that it could not start. A kill now also needs a
failed test in pytest's summary.

Tests that fail
---------------

No test of ``make test`` is marked as an expected failure.

The CFR stage test ``miss_chain_7`` drives bank switches closer together than the stage
accepts, and it passes when the stage's input check (``a_bank_switch_spacing``) stops it.

Weaknesses
----------

These were found while building and testing the units. None of them makes a test fail.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - weakness
   * - judging at 30 dB feedback SNR
     - The judge is safe in every cell of ``make judge-sweep``, and with a grown baseline it
       accepts a bank 3 dB better before its eighth 2,048-sample capture in every chain. The
       other aim at 2,048 samples is missed after two attempts: a bank 2 dB worse is rolled
       back with a reject in only 3% (12 sigma), 12% (40 sigma) and 6% to 9% (identity) of the
       chains with a grown baseline, clean and mixed (``make judge-sweep``), against an aim of
       half. The others are
       rolled back without a reject at their eighth capture, so the bank never becomes the last
       good one. At 8,192 samples the rate is 91% to 100%.

       The budget of the reject test explains the miss. With eight baseline and eight trial
       captures of 2,048 samples at the 12 sigma bank (x about 2.7e-4, r about 1e-3), one
       capture of the 2 dB worse bank has a variance of 8.4e-9, of which the scatter term
       (c = 0.2) is 7.3e-9 and the noise term 1.1e-9, and one baseline capture has 3.8e-9. The
       test then has ``var = 1.05e-9 + 1.585 * 4.75e-10 = 1.8e-9``, 83% of it from the scatter
       term, while the trial's expected distance above the limit is 8.8e-5, or 2.07 standard
       deviations, where the test asks for 3. At 40 sigma and at the identity bank the distance
       is 2.24 and 2.26 standard deviations, with the scatter term at 96% and 98% of the
       variance. Without any noise it would be 2.28 at every level, and it reaches 3 only with c
       at most 0.15 and no noise, or with 15 to 17 captures on each side. A reject therefore
       needs the trial to read about one standard deviation above its mean, which the real
       scatter, smaller than c, seldom gives.

       The first attempt was the NMSE task's standard error ``(r^2 + 2 r x) / count``, which
       matches the measured noise (``make judge-scatter``) and brought the 3 dB better bank to
       its aim, but the noise was not what limited the reject. The second attempt took the
       trial's scatter term at the limit instead of at each capture's own x in the reject test,
       because the test asks whether the trial lies above the limit and a trial at the limit
       would have that variance. On the model it raised the rate to 25% (12 sigma), 38% to 50%
       (40 sigma) and 19% to 56% (identity) on the first 16 seeds of each cell, where the judge of
       the specification gave 0% to 19% (``make judge-limit-variance``). These are the best
       figures so far, with no change for the unchanged bank,
       and still missed the aim in four of six cells, so it was not taken into the
       specification or the RTL. The aim needs a smaller content scatter of a
       2,048-sample capture, which comes from the waveform in the capture window and not from the
       judge, or more captures than eight on each side.
   * - judging an unchanged bank
     - The judge accepts a trial of the unchanged bank against a grown 2,048-sample baseline in
       22% (clean) and 19% (mixed) of chains at the 12 sigma bank, about one chain in five,
       and in 6% to 19% at the other levels (``make judge-sweep``). This is legal, because an
       accept only shows the trial within 1 dB of the baseline, but an accept starts the
       baseline again from the trial's captures, so such a chain takes longer to hold.
   * - holds instead of freezes
     - Only a decided rollback counts as a reject, so a chain whose updates are all worse but
       undecidable holds rather than freezes with its interrupt (review finding J-8). The
       scheduler skips a holding chain until software requests a job or commits a transmit
       change of the chain.
   * - low readings in a trial
     - The scatter term is taken at each capture's own x, so a low outlier shrinks its own
       variance (review finding J-3). The reviewer's Monte Carlo of the rule gave an accept of a
       trial 1.2 dB worse in 2.4e-3 of trials and of one 2 dB worse in 2.3e-4, at 2,048
       samples. On model captures ``make judge-sweep`` found no accept in 120,000 chains for
       each of the 1.2, 1.5 and 2 dB banks with the NMSE task's sigma of release 1.1. That run
       was not repeated with the current sigma, which is smaller near the floor, so there is no
       measured accept rate for the current judge beyond the sweep's 768 chains of each worse
       bank, none of them accepted. The pools hold 128 windows and 8 noise draws per bank, and
       no target in the repository reproduces the reviewer's figure, so the target is shown by
       these runs and not guaranteed by the rule. Taking the term at the
       baseline mean stalled adaptation after a large improvement, so it was not kept. A
       capture with dropped samples can pass screening, and in
       ``robustness_noise_and_impairments`` readings of a corrected NMSE of 0 decided one
       accept (a harmless update, 0.11 dB better). On the model, sparse drops moved x by
       under 5%, and the top-level case with drops (``worse_bank_dropped_samples_seed_95``)
       read no 0, so those readings more likely come from a bank near the noise floor, which
       was not measured.
   * - judge scatter register
     - ``ADAPT_JUDGE_SCATTER`` takes any word. With an infinity or a NaN no trial is ever
       decided and a corrupt capture can join the baseline, so adaptation stops, although no
       worse bank goes on air (review finding RV-3). The specification states the legal values.
       No test writes an illegal value. Software recovers without a reset by writing a legal
       value and committing a transmit change of the chain, which clears the baseline.
   * - judge sweep and its CI subset
     - The scatter was measured on one carrier layout, one PA model and two waveform seeds, so
       c may need a check on other layouts. 32 seeds per cell cannot show a failure rarer than
       about 1 in 32. ``judge_sweep_chains`` runs 290 chains, and the noise-only judge breaks 131
       of them with 29 forbidden decisions, 25 of them accepts of a 1.2 or 1.5 dB worse bank
       (``make judge-sweep-bug``). The model and the unit's reference were written from the
       same text.
   * - judge cases at the top level
     - One seed per case, and ADAPT_JUDGE_SCATTER only at its reset value. The banks are placed
       from model windows, not from the windows the design captures, and a trial's measured
       distance from its baseline differed from the placed one by up to 1.5 dB. A decision
       within 1e-3 of its threshold is not compared with the model. The cases with a bank
       more than 1 dB worse judge against a two-capture baseline, which leaves an accept out
       of reach unless the readings are grossly wrong. The review case ``noisy_unchanged_bank_held`` ends with an undecided rollback, and
       the hold itself is shown by ``unchanged_bank_until_hold_seed_92`` and
       ``hold_released_by_job_and_commit_seed_96``. These two now put a bank at the 1 dB limit
       under trial, not the unchanged bank that their names still give, because the judge may
       accept an unchanged bank. A bank at the limit was not in the judge sweep, so its chance of
       an accept or a reject is taken from the 0.5 and 1.2 dB cells on either side, not measured.
       Both passed with the bank at the limit, each on its one seed.
   * - fine score comparison
     - The alignment unit's ``test_align_corners`` reaches a best phase of zero energy in both
       fine passes, with a zero capture and with a start window of marked samples, and a first
       lane of zero energy that a later phase beats, in either pass. It aborts a job in every
       clock of the score comparison after the second fine pass and in every third clock of the
       one after the first, and checks each following job against the model. The
       specification does not give the length of the comparison, so the sweep covers the gap
       between the reads of one pass and the next, and a probe of the score module shows that
       the gap holds the whole comparison. Only captures of 2,048 samples with lag ranges of 1
       and 16 ran, and no copy with a faulty comparison was run to show that these cases catch
       one. The comparison module was checked against a wide reference on 20,000 random
       searches outside the project's tests.
   * - capture writer budgets
     - A writer that has not pushed for four cycles is outside its budget, so the tail of a
       capture always leaves its FIFO. A writer that pushes below full rate is outside its
       budget in the gaps between its pushes too, and then takes round-robin turns that its
       budget would have refused.
   * - capture length change
     - A new length waits until every slot is free and no allocation is requested in that
       cycle, so software must stop starting captures for it to take effect.
   * - ready after reset
     - The pulse write port of each CFR stage and the job port of time alignment take their
       first transfer in the second cycle out of reset, one clock after the other ports,
       because their ready is registered. No source can offer them anything earlier.
   * - reset copies of the DUC and DPD
     - Their port logic takes a copy of the release (``out_of_reset``) from its own tree
       leaf. A testbench that drives these units on their own must drive it together with
       ``rst_n``, and only the assertions on the ports (``a_tready_on_strobe``,
       ``a_no_write_in_reset``) check that the two agree.
   * - predistorter after reset
     - The actuator pipeline is not reset, so its output is not defined in the first 48
       clocks after reset. The reset configuration is bypass, which counts no saturation,
       and the output stage keeps the chain disabled then, so nothing reaches the DAC port.
   * - register file unit test
     - Its Python model was written together with the RTL, so it is not an
       independent check. The top-level register tests were written from the register map
       alone.
   * - arbiter in Verilator
     - Verilator reports a false combinational loop (UNOPTFLAT) through the budget-blocked
       vector of the arbiter when building the testbenches. Yosys finds no loop in
       ``make elab``. It slows simulation only.
   * - harness AXI memory
     - The AXI4 subordinate model does not check address alignment, write strobes, cache or
       protection bits, or ID ordering, and it returns responses in order.
   * - CFR targets
     - The PAR and EVM targets are met with thin margins (0.13 dB and 0.55%), and with the
       settings of the test the clipper does most of the reduction. Out-of-band emission after
       the CFR is not measured, because the requirements set no limit for it. Both targets
       are measured on one carrier layout (100 MHz and 40 MHz) and one stimulus seed.
   * - CFR stage register widths
     - A few stages are slightly wider than one 16x16 multiply or one 32-bit add: the scale
       multiply is 16x17, the generator's add and rounding are 33 bits, and the 8-to-1 tap
       select sits in front of the multipliers. ``make timing`` still meets 2.713 ns before
       layout.
   * - PA protection margins
     - The average detector reaches a zero output 31 clocks after the over-power block,
       against a bound of 32.
   * - CFR pulse bank switches
     - A stage keeps its generators supplied with pulse rows only while bank switches reach
       it at least 512 clocks apart. The chain always meets this, but a stage used on its
       own must be driven to meet it, and only an assertion checks it.
   * - coefficient manager unit test
     - Its NumPy reference of the judge, the damping and the LUT conversion was written
       together with the RTL. The top-level tests use the independent model
       (``dv/model/mtp_model/coef.py``), which agrees with it on 200 random layouts, and
       compare each job's end and baseline with it. The judge's 1 dB and 2 dB constants are
       checked by a separate unit case written from the specification
       (``test_coef_judge_constants``), which a one-ulp change of either constant fails.
   * - alignment stages
     - A few control stages are wider than one 32-bit add: the ``lg()`` priority encoder and
       shift (65 bits, no carry chain), the delay-step test (a 12-bit subtract and two
       compares) and the power maximum (two compares into a mux). ``make timing`` meets
       2.713 ns with them. The power search runs after each pass, which costs about 30
       clocks a pass, and the Farrow filter has 96 small multipliers (20 x 7 bits).
   * - Gram accumulators and throughput
     - The 348 accumulators of 96 bits are flops, because no macro fits their shape. Every
       stream beat takes ceil(entries / 16) clocks, also a beat that is not a term, and the
       normalization walks the accumulators twice.
   * - solver schedule
     - For M = 24 the pipelines issue in about 5,200 of the 9,434 clocks. Each column still
       waits for its pivot, reciprocal square root and scaling before the next begins.
   * - reciprocal square root
     - The seed table and Newton steps were checked exhaustively over all 2^24 significands
       on a Python model of the RTL by ``make tables`` (worst relative error 2^-23.8). The
       RTL itself is checked on about 9,800 values.
   * - step error bound
     - At lambda = 2^-8 the specification's bound on the step is loose (about 1e-3) and
       would not see one dropped Gram term. The adapt unit test therefore also runs at
       lambda = 1 and checks the normalized Gram bit-exact at the solver's load port, which
       is an internal signal.
   * - closed-loop tests
     - Each test runs one fixed sequence of jobs, and the delay step lands within about 128
       clocks of sample 1,200. The pivot case at top level (``constant_envelope_pivot_freezes``)
       runs with a confidence threshold of 768, because its constant-envelope reference peaks
       less sharply than an NR carrier (about 1,050 to 1,150 in the model). Its three PIVOT
       rejects rely on the first constant-envelope trial being accepted. On a copy of the RTL
       whose solver factorizes the regularized Gram for the pivot test too, applied as a
       deliberate test bug, the case fails at its first constant-envelope job, which ends with
       an update where the model gives a PIVOT reject. It passes on an unchanged copy. The
       commit-marker case relies on the reference tap latency of 648 clocks.
       ``predistortion_target`` counts a cycle as a job that ends with an update, so its three
       cycles take four jobs. It also holds the ACLR after the third job, with two updates,
       to the target (48.67 dBc).
   * - review cases at top level
     - Five cases of ``dv/tests/test_top_planned.py`` (``delay_step_without_baseline``,
       ``noisy_unchanged_bank_held``, ``noisy_worse_bank_rolled_back``,
       ``commit_marker_across_capture_with_trial`` and ``capture_length_change_during_solve``)
       were each run on copies of the RTL with a deliberate test bug that removes the
       behaviour of their review finding, and each fails there while it passes on an
       unchanged copy. The delay step case fails when alignment no longer rejects a delay
       step. It does not check the second capture that must confirm the NMSE within 1 dB, and
       a copy that forms the baseline from any two measurements passes it. The unchanged bank
       case fails when the judge decides without its variance test and when an undecided
       rollback counts as a reject, but in both runs only its comparison with the replayed
       judge saw the fault, and its readings never reached the coin-toss rollback of finding
       R2-2. The worse bank case fails without the noise correction, through its comparison
       of the NMSE with the model, because its outcome checks accept an undecided rollback,
       so a judge that never decides would pass them. The commit-marker case fails both
       without the rollback at the commit and without the discard. The capture length case
       fails on the capture memory's assertion ``a_owned_exist`` when a new length takes
       effect while a slot is owned, and on its own SLOT_FREE check when that assertion and
       ``a_len_change_free`` are removed too. Each case ran once, with its one seed.
       The delay step is placed from the window offset of the job before it and must land
       within two samples of sample 1,200. The capture length case needs its job in slot 1,
       so a software capture holds slot 0, and at the identity LUT five jobs in a row did not
       confirm each other's NMSE within 1 dB (1.1e-3 to 2.0e-3), so it takes up to eight jobs
       to reach a solve. The noisy cases place their banks by the NMSE of model captures
       through the alignment and NMSE models, so the placement holds only as far as each
       job's NMSE agrees with the model, which the cases check within the engine's bound.
   * - four-chain and 24-coefficient model tests
     - The capture comparison finds each capture's window by search, because the allocation
       cycle is internal, so a capture shifted equally in both regions would pass. The
       four-chain test does not check ``ALIGN_GAIN``, which holds the last job of any chain.
       The 24-coefficient job runs at lambda = 2^-4, because at 2^-20 the specification's
       step bound is larger than the step, and the LUT that its update puts on air is not
       checked.
   * - LUT write merge
     - Its unit test (``dv/units/lut_merge``) and the ``lut_banks`` proof cover the manager
       and an import writing at once under backpressure. The unit test's reading of the
       turn rule (the turn flips in every clock in which both sources wait) is not
       independent of the RTL, because part of the merge logic was read while the test was
       written. Which source wins the first contested clock after reset is not specified,
       and the test accepts either.
   * - proofs of the capture memory
     - The RAM read data is free, so read data and read latency are not proven. Reset is
       only in the first cycle. The progress proof takes the budget test from the arbiter's
       own ``blocked``, so the budget count per window is not proven formally. The tracked
       word covers 8 data bits of a narrowed request type. Both deliberate test bugs are
       caught by a lemma, and the headline assertions were shown to fail only in runs by
       hand. That a pushed word is written within 3 x 115 + 1 cycles follows by argument.
   * - proofs of the LUT banks and jobs
     - ``a_write_inactive`` and ``a_abort_no_write`` run in simulation only, because PDR did
       not close them. That every accepted job ends is proven only after an abort, and two
       proof properties carry design invariants in the same assertion. An abort ends a job
       that waits for time alignment at once, so the abort bound no longer depends on
       alignment (a run by hand with alignment going idle 30 clocks after the abort proved 19
       clocks). The runs by hand with a slow engine were not repeated after that change.
       Time alignment itself can stay busy up to W + 1,150 clocks after an abort, which delays
       the next job. A reader budget of 0 blocks alignment's reads in every window, as
       Capture memory and arbiter (section Arbitration) specifies, and jobs go on when software
       raises it. The judge takes only results tagged with its own run, so results of an
       aborted run are dropped.
   * - proofs of the pulse banks and slots
     - The pulse bank proof assumes that a generator's row queue never runs dry, which the
       specification argues from the bank-switch spacing but no proof shows. Two properties
       (``import_not_pending`` and the word-level slot checks) have no concurrent form in
       simulation. A commit that selects the bank under import is refused whatever the
       chain's settings. The proof shows that no configuration selects that bank and that the
       stage applies it only until a marker already on its way arrives. That the generators
       then let go is read from the RTL, and no property bounds the import's length.
   * - LUT side of the import rule
     - The same commit rule closes the LUT import, and a commit that enables adaptation of
       the chain of a LUT or coefficient import is refused too. Both are checked in
       simulation only (the cfg unit case ``commit_keeps_off_import``, the assertions
       ``a_lut_import_stays_unselected`` and ``a_table_import_stays_unadapted``, and
       ``dv/tests/test_top_reset.py``), because the ``lut_banks`` proof does not contain the
       register file. The cfg unit model was changed together with the RTL.
   * - formal wrappers
     - The wrappers are not linted. After the reset tree added a port to the predistorter,
       the LUT bank proof passed vacuously with the port unconnected, until its deliberate
       test bug was not caught. The port is now driven, and the test bug is caught again.
   * - coverage
     - Verilator 5.052 never counts a function's if-arm or case item whose statement is a
       ``return``, so seven such places are excluded. Only the CFR stage clamp has a test
       that shows it runs. Several cover points approximate the test plan's wording: a bank
       swap while an import writes the other bank fires when a write to the bank just left
       arrives within the pipeline depth of the swap, the LUT point also counts the manager's
       writes, abort causes are read in the clock the abort is first seen, a miss into the
       clipper is a miss while the clipper is on, and interrupts are one point per source
       type. Points from unit builds with other parameters count in the totals.
   * - reset tree
     - Seven one-line faults of the tree, each applied to a copy of the RTL as a deliberate
       test bug, all fail the tree's own unit test. Two of them (a branch cleared only at a
       clock edge, and a branch with a synchronous reset) fail it only with a reset pulse
       that holds no rising clock edge, which is shorter than the specified one-clock
       minimum. With any legal pulse such a branch is invisible at every leaf, and no test
       stops the clock during reset to check the specification's assertion without a clock.
       Yosys merges identical tree flops unless they are marked ``keep``, and another
       synthesis tool needs its own dont-touch.
   * - gate-level checks
     - Each check was shown to fail on one deliberate test bug in a copy of a netlist. A
       unit checked alone by ``make gl-reset`` sees zeros on its inputs, which is weaker than
       the top level. ``make gl-sim`` does not report a width or pin mismatch between a
       netlist and an RTL stand-in. The Icarus cell models print a warning on an edge-sensitive path of the SEQ cells, whose timing
       the reset check ignores.
   * - software capture beside the scheduler
     - A CAP_START written while adaptation is enabled is ignored without an error when a
       scheduled capture started after software last read CAP_STATUS.BUSY, and CAP_STATUS
       shows the scheduled capture like the software one. Software must disable adaptation
       before its own captures. Software can also release a slot that the manager holds,
       because the capture memory only tracks that a slot is held, and a later capture may
       then overwrite words that alignment still reads, so software must release only its own
       slots.
   * - aborts before the take
     - The scheduler's abort flag errs towards aborting. A cause after the capture start
       whose marker passes the reference tap before the window (a long settle time) aborts a
       clean capture, which never counts as a reject. The new top-level cases allow an abort
       up to 1,200 clocks after the take, although the design ends it 2 clocks after, and in
       each of them the job after the abort measured again, so no baseline formed there. The
       cases ran on one seed each. The decode of a CAP_START write from the APB bus into the
       scheduler's start is a new path from the input ports, which ``make timing`` does not
       time. After the change ``make timing`` gives 1,659.5 ps for the register file and
       1,473.3 ps for the manager, register to register.
   * - export share beside an alignment job
     - ``align_job_under_full_load`` counts the words moved on the AXI write channel, which
       differ from the arbiter's grants by up to four at a window edge. With a LUT import of
       its plain length before the job, one window read 66 words against a budget of 64, on
       the RTL before and after the changes for release 1.1 alike, so the import is padded to
       a multiple of three windows and the largest deviation is now one word.
