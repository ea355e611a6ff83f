Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the
plan. Each finding has the case that failed, its severity, the fix in the design, and the
test, proof or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A trial bank that raises peaks or saturates the feedback stays on air, because the
       jobs that should judge it abort or fail before the NMSE step, and a freeze keeps it.
     - high
     - A trial that cannot be judged is rolled back: a job that ends before the NMSE step,
       a PA fault or over-power on the chain, a freeze, or a commit changing the chain's
       transmit settings. A freeze leaves the last good bank active.
     - top-level ``over_power_during_trial``, ``failed_captures_during_trial`` and
       ``pa_fault_mid_adaptation``; coef unit test ``aborts_in_every_step``
   * - DR-2
     - A commit selects a pulse bank while a slow import is still writing it, so the
       generators read a half-written bank.
     - high
     - A bank is invalid from the import's acceptance to its last write. A commit selecting
       an invalid bank gets PSLVERR, and an import into a bank selected by the committed or
       pending configuration is refused. A commit that selects the bank under import is
       refused with any CFR and predistorter settings, because the stage and the
       predistorter hold their selected bank busy and the import would wait for a later
       commit.
     - cfg unit tests ``import_and_banks`` and ``commit_keeps_off_import``; top-level
       ``dr2_commit_during_slow_import``; ``make formal`` proofs ``pulse_banks`` and
       ``lut_banks``
   * - DR-3
     - A commit held behind an in-flight marker picked up a later shadow write, so a layout
       went on air that software never committed.
     - high
     - The shadow is copied into a pending struct in the cycle the commit write completes.
       A commit while the pending struct is occupied gets PSLVERR.
     - cfg unit test ``commit_snapshot``; top-level ``quick_commits_dr3``, sample-exact
   * - DR-4
     - A trial is judged against a baseline measured under another configuration.
     - medium
     - A commit changing a chain's carriers, gains or CFR settings rolls back a pending
       trial and clears the baseline, with no reject. A capture crossed by a commit marker
       is discarded and retried.
     - obs unit test ``obs_marker``, top-level ``commit_marker_discards_capture`` and
       ``layout_change_mid_stream`` (rollback and baseline clear) and
       ``layout_commit_marker_not_straddled`` (no capture of a job straddles the marker); coef
       unit test ``commit_change_rolls_back``
   * - DR-5
     - Dropped and saturated samples and feedback noise hide a 2 to 3 dB worsening from the
       1 dB guard.
     - high
     - Drop and saturation limits reset to zero, marked samples are skipped by every term
       whose span touches them, and NMSE is corrected by the feedback noise floor.
     - obs unit test ``obs_dc_marks``, top-level ``screening_saturated_dropped_flatline``
       and ``robustness_noise_and_impairments`` (30 dB SNR, drops, saturation, delay step);
       align unit tests with marked samples; top-level ``noisy_worse_bank_rolled_back`` and
       the worse-bank cases of ``dv/tests/test_top_judge.py`` at 30 dB feedback SNR;
       ``make judge-sweep`` with mixed captures and its CI subset ``judge_sweep_chains``
   * - DR-6
     - With regularization added first, a single tone passes the small-pivot test.
     - medium
     - The pivot test factorizes the unregularized normalized Gram. The step uses a second,
       regularized factorization.
     - adapt unit test ``single_tone_and_silence_rejected`` and ``solve_nr_captures``;
       top-level ``constant_envelope_pivot_freezes`` (a capture that passes screening and
       alignment ends with cause PIVOT, and three freeze the chain on the last good bank); a
       tone is rejected earlier by the alignment (``single_tone_rejected``), and silence by
       the screening before the Gram (``singular_gram_freezes``)
   * - DR-7
     - A change of capture length frees the single new slot over words the Gram still
       reads.
     - medium
     - A new capture length takes effect only when every slot is free.
     - cap unit test ``test_cap_slots``; top-level ``dr7_length_change_with_owned_slots``
       (slots held by software and an export) and ``capture_length_gate`` (the scheduler
       starts no capture while a new length waits); ``make formal`` proof ``cap_slots``
   * - DR-8
     - The Gram and job cycle budgets were understated (348 complex MACs need 22 cycles a
       sample on 16 lanes).
     - medium
     - Budgets use 22 cycles a sample and two factorizations.
     - ``predistortion_target`` logs ADAPT_CYCLES per job, and the align and adapt unit tests
       log the step counts (see the README). Only the solver's count is checked against its
       budget (``dv/units/solve``)
   * - DR-9
     - The pulse store assumed a 32 x 256 macro, which does not exist, and two banks cannot
       share one single-port macro.
     - medium
     - 24 macros of 64 x 256 with 32 rows used.
     - ``make pnr-synth-cfr_parts`` maps one stage's pulse store to two ``fakeram7_64x256``
       macros (``make pnr-synth-report``)

Second review
-------------

These cases were found by reading the plan and the requirements after the first review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - With no trial pending, a capture whose feedback delay steps in its second half sets
       a poor NMSE baseline, so a harmful update is later accepted against it.
     - high
     - The delay is estimated at both ends of the capture and a mismatch is a reject. With
       no accepted baseline, a solve needs a second capture that confirms the NMSE within
       1 dB.
     - align unit test ``rejected_captures`` (steps 100 to 140 and 200 to 300 at sample
       1,200); top-level ``robustness_noise_and_impairments``; coef unit test
       ``judge_cases`` (no solve before a baseline)
   * - R2-2
     - At 30 dB feedback SNR, the scatter of the noise power over one capture is larger than
       a 1 dB step of a converged chain, so the rollback test is a coin toss.
     - high
     - A trial is judged on NMSE averaged over enough captures to resolve 1 dB. Where the
       corrected NMSE is within its own error bound, the coefficients are held without a
       reject.
     - top-level ``noisy_unchanged_bank_held`` and ``unchanged_bank_until_hold_seed_92`` at 30
       dB feedback SNR, the other cases of ``dv/tests/test_top_judge.py`` and
       ``robustness_noise_and_impairments``; ``make judge-scatter`` (the scatter, and the fine
       search fixed at its cause) and ``make judge-sweep``; coef unit tests ``judge_cases``,
       ``judge_boundary`` and ``judge_sweep_chains``
   * - R2-3
     - A cross-term branch whose sample delay equals an enabled memory tap duplicates the
       tap's k = 0 basis column, so every solve is singular and the chain freezes.
     - high
     - Cross-term branches start at k = 1, in the basis, the coefficient layout, the import
       format and the LUT conversion.
     - adapt unit test ``every_size_and_branch_pattern``
   * - R2-4
     - A commit that ends adaptation puts the configured LUT bank on air, which may be the
       rejected one or one being rewritten.
     - high
     - A commit ending adaptation aborts the job, keeps the last good bank active and
       copies its number into the committed and shadow fields. A part-written bank is
       marked invalid.
     - top-level ``adaptation_off_during_bank_write`` and ``writeback_reaches_pending_commit``;
       ``make formal`` proofs ``lut_banks`` (no write to the bank on air across the
       write-back) and ``coef_jobs`` (the job abort)
   * - R2-5
     - An import is accepted but has not written yet, and a commit selects its bank in the
       gap, so the bank is read while it is written.
     - high
     - A bank is invalid from the cycle its import is accepted, including while it waits to
       drain. Commit and import are both APB writes, so they never meet in one cycle.
     - cfg unit test ``import_and_banks``; top-level ``r2_5_commit_before_import_writes``
   * - R2-6
     - A commit rolls back a trial, but the running job still applies a step measured on
       the rolled-back coefficients.
     - high
     - A commit that changes a chain's carriers, gains or CFR settings also aborts that
       chain's job without a reject, at any point before its bank swap.
     - top-level ``gain_commit_during_correlation``; ``make formal`` proof ``coef_jobs`` (an
       aborted job ends once, with no swap); coef unit test ``abort_while_alignment_drains``
       (a job aborted before alignment takes it)

Found while building the adaptation
-----------------------------------

These faults were found in the adaptation contract while the units were built against it.
Each was shown by a failing case before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R3-1
     - With the end window placed at N - R - 1024 .. N - R - 1, a 2,048-sample capture with a
       lag range of 512 has its end window in the middle, so a delay step from 100 to 140
       samples at sample 1,200 keeps the old peak and reaches the NMSE and the Gram.
     - high
     - The end window is the last 1,024 usable samples for every lag, and terms past the
       capture are skipped like marked ones.
     - align unit test ``rejected_captures``
   * - R3-2
     - A constant delay near half a sample peaks on neighbouring lags at the two ends, so a
       clean capture is rejected as a delay step and can freeze the chain.
     - medium
     - A delay step is a difference of more than one lag.
     - align unit test ``fractional_phases``
   * - R3-3
     - After a rejected alignment the unit waited for the end of a stream that the manager
       never starts, so the next job hung in alignment.
     - high
     - A rejected alignment goes idle at once. Only a passing one holds the job.
     - align unit test ``rejected_captures`` (checks the unit goes idle); top-level
       ``single_tone_rejected`` and ``robustness_noise_and_impairments``
   * - R3-4
     - A bank swap in the clock after the manager's last LUT write put a pair on the new bank
       inside the write hazard window of the predistorter.
     - high
     - The owned select takes effect two clocks after it changes, and the bank it names is
       busy for the write port from the first of them.
     - top-level ``predistortion_target`` with the predistorter's hazard assertion on;
       ``make formal`` proof ``lut_banks``
   * - R3-5
     - A commit already pending when adaptation is switched off still carries the old bank
       number and selects it at its marker.
     - medium
     - The last good bank number is written into the committed, pending and shadow fields.
     - top-level ``adaptation_off_during_bank_write`` (committed and shadow fields) and
       ``writeback_reaches_pending_commit`` (pending field)

Judging review
--------------

The judge was rewritten after the scatter of the corrected NMSE was measured on the model, so
the new Judging section of the adaptation specification was reviewed the same way, by a
reviewer who had only the requirements and that section. The reviewer worked the listed cases
with single-precision arithmetic and a Monte Carlo of the rule, and found the faults below. A
delay step during a trial, a baseline formed from two high captures, the eighth capture of a
trial, a change of capture length between baseline and trial, and a very large or non-finite c
were worked through and found sound.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - J-1
     - A baseline that takes the capture of every job while no trial is on air also takes a
       capture that is far off (a corrupt or misaligned one that passed screening), so the
       limit rises and a trial 10 dB worse is accepted at its first capture.
     - high
     - Each such capture is checked against the baseline with the variance of one capture at
       the baseline's level. On a disagreement the baseline is cleared, the capture becomes
       the measurement and the job ends with ``EndMeasure``, with no reject.
     - model ``test_capture_that_disagrees_with_the_baseline_starts_over``; coef unit tests
       ``random_jobs`` and ``judge_sweep_chains`` against the unit's reference
   * - J-2
     - A baseline outlives a change of the PA: after a PA fault the last good bank may
       measure differently, and a trial is judged against the old captures.
     - high
     - A PA fault or over-power event clears the baseline and the measurement, as a transmit
       commit already did. Coefficient import is refused while the chain adapts, so it cannot
       meet a baseline.
     - model ``test_pa_fault_clears_the_baseline``; coef unit tests ``aborts_in_every_step``
       and ``random_jobs``
   * - J-3
     - The scatter of a trial capture taken at its own x lets a low outlier shrink its own
       variance, so a trial 1.2 dB worse is accepted in 2.4e-3 of trials at 2,048 samples and
       one 2 dB worse in 2.3e-4.
     - medium
     - None. Taking the scatter at ``max(x, B)`` was tried, and the top-level test
       ``predistortion_target`` then stalled after its second update: the accepted trial
       handed its inflated variance to the new baseline, and no later trial could be
       accepted. The rates stand in the known issues.
     - ``make judge-sweep`` (no bank 1.2, 1.5 or 2 dB worse accepted in any cell, and none
       in 120,000 pooled chains per bank); top-level ``predistortion_target``
   * - J-4
     - A baseline formed from two low captures holds even a trial 3 dB better until its
       eighth capture, and the chain then stops adapting.
     - low
     - The chain holds only when its baseline has eight captures. Otherwise the undecided
       trial is rolled back without a reject, and the baseline grows before the next solve.
     - model ``test_hold_needs_a_full_baseline``; coef unit test ``judge_cases``
   * - J-5
     - The release of a hold was described in two sentences that disagreed about a commit.
     - low
     - One paragraph says that a transmit commit clears the hold and that a software request
       starts a job that clears it.
     - top-level ``hold_released_by_job_and_commit_seed_96``
   * - J-6
     - A huge or negative x is not bounded by the section.
     - low
     - The section states that x lies in 0 .. 1, as the NMSE task gives it.
     - none needed (wording only)
   * - J-7
     - ``ADAPT_JUDGE_SCATTER`` has no lower bound, and with c = 0 a bank 1.2 dB worse is
       accepted in 14% of first looks.
     - low
     - The section states that the robustness of the judge was shown at the reset value and
       that smaller values are meant for tests.
     - model ``test_scatter_reset_value_is_the_register_reset`` and ``make judge-sweep`` at
       the reset value
   * - J-8
     - With 2,048-sample captures a worse bank is held and rolled back without a reject, so
       three worse updates in a row never freeze the chain.
     - low
     - None. Only a decided rollback counts as a reject, and the chain holds instead. This is
       listed in the known issues.
     - ``make judge-sweep`` (rates of decided rollbacks)

Reset tree review
-----------------

The registered reset tree changed the reset architecture, so it was reviewed the same way,
by a reviewer who had only the requirements, the specification and the tree's RTL. No
functional fault of the tree was found. These are the faults that were shown.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RT-1
     - The first cycle out of reset moved from tb_cycle 2 to tb_cycle 4, and the commit
       timing example of the harness still expected 2, so ``make test`` failed.
     - medium
     - The example follows the harness's cycle of the first clock out of reset.
     - ``test_top_env``, ``test_commit_timing_example``
   * - RT-2
     - A source that releases ``rst_n`` on a clock edge sees four clocks in reset, where the
       specification said three.
     - low
     - Interface (section Reset) counts the edges from E0 and gives four clocks for that
       source.
     - the harness's ``CYCLE0`` of 4 and ``rst_tree_release``
   * - RT-3
     - A runt pulse on ``rst_n`` can clear some of the tree flops beside their units and not
       others, so the observation path goes idle while the capture memory keeps its slot.
     - low
     - Interface (section Reset) requires at least one clock period low and leaves a shorter
       pulse undefined.
     - top-level ``one_clock_reset_mid_traffic`` and ``reset_reasserted_during_release``
       (a one-clock pulse and pulses during the release, every port closed and a bit-exact
       restart); a pulse shorter than a clock is undefined and not tested
   * - RT-4
     - Recovery and removal of the reset pins are checked nowhere, while the specification
       said they were timed after layout.
     - low
     - The specification says they can only be timed in a layout that holds the tree with
       its units, and the known issues list them as untimed.
     - ``make pnr``: each unit layout times recovery and removal from its reset port
       (path group ``asynchronous``); the tree and its leaf wires are in no layout (see the
       known issues), and ``make synth`` lists every reset net with its fanout
   * - RT-5
     - Documents described the old single reset net, and one said no leaf drives data logic,
       while the carrier and LUT write ports take their ready from a leaf.
     - low
     - The documents describe the tree and the two release copies.
     - none needed (wording only)
   * - RT-6
     - The pulse write port and the alignment job port open one clock later than the other
       ports, which only Interface stated, and no test offers them a transfer in the first
       cycle out of reset.
     - low
     - Time alignment (section Reset) and Crest-factor reduction (section Pulse store) state
       it.
     - unit tests ``test_cfr_reset`` and ``test_align_reset`` (refused in the first cycle
       out of reset, taken in the second, output against the model)
   * - RT-7
     - A PA fault pin held high from the release sets the latch one clock later than a
       literal reading of the latch rule gives, because the pin synchronizer leaves reset with
       its chain.
     - low
     - Transmit path (section Fault latch) states that the pin cause is zero in clocks 0
       and 1.
     - top-level ``reset_with_latched_fault`` and model test
       ``test_pin_cause_ignores_protect_enable_and_reset_edge``

RTL review after release 1.0
----------------------------

The RTL that changed after release 1.0 (the fine score search of time alignment, the judge and
its chain state, the Gram lanes and the shared floating-point rounding stage) was reviewed
against the specification by a reviewer who had not written it. Each finding was shown in
simulation. The score search, the judge schedule, the rounding stage and the Gram lanes were
also compared with independent references (3,000 searches, 4,000 judge runs, 5,000,000
floating-point vectors and 2,000,000 Gram clocks against release 1.0) with no difference.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - finding
     - failing case
     - severity
     - fix
     - covered by
   * - RV-1
     - A PA fault on a holding chain cleared its baseline but kept the hold, and the scheduler
       skips a holding chain, so a converged chain kept coefficients fitted to the old PA
       until software requested a job or committed a transmit change.
     - medium
     - A latched PA fault or over-power event clears the hold with the baseline
       (Adaptation, sections Judging and Rollback, rejects and freeze).
     - coef unit test ``pa_fault_clears_hold``
   * - RV-2
     - The judge's run number moved on only at a start, so up to eight results of an aborted
       run were still taken. The manager's step gate hid it.
     - low
     - An abort moves the run number on too.
     - the judge's assertion that no result is taken outside a run, in every coef unit test
   * - RV-3
     - ``ADAPT_JUDGE_SCATTER`` takes an infinity or a NaN, and then no trial is ever decided
       and a corrupt capture can join the baseline.
     - low
     - None in the RTL. The Judging section states the legal values and what others do.
     - none, because no test writes an illegal value (listed in the known issues)

Review before release 1.1
-------------------------

Before release 1.1 two reviewers who had not written the RTL read it against the
specification for lost or corrupt data and for hangs only, each in their own areas. The first
read the capture memory and its arbiter, the capture writers, the AXI manager, the scheduler
and the manager's job control in full. The second read the commit and bank modules of the
register file, the CFR pulse store and generators, the predistorter's bank logic, the LUT write
merge, the judge and the coefficient store. Neither found a hang. Each finding below was shown
in simulation before it was fixed, and each new test fails on the RTL before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - finding
     - failing case
     - severity
     - fix
     - covered by
   * - RV-4
     - A carrier-gain commit came 338 clocks before the end of a job's capture. Its marker
       passed the reference tap after the window, so the capture was kept, and the manager,
       which looked at the abort causes only from the clock it took the job, ended it with
       EndMeasure. A reading under the old configuration became the chain's first
       measurement (the failing case of DR-4). A commit while the job waited in the queue, a
       PA fault cleared by software before the take (whose zero capture then counted as a
       reject) and adaptation switched off and on again went unseen the same way.
     - medium
     - The scheduler flags its capture and its queued job for a transmit change, a latched PA
       fault or a cleared adaptation enable of the chain from the capture start or its last
       discard, and the manager aborts a flagged job when it takes it (Configuration unit,
       section Job scheduler, and Adaptation, section Aborts).
     - coef unit tests ``tx_change_before_accept``, ``tx_change_while_queued``,
       ``pa_fault_cleared_before_accept`` and ``enable_toggled_before_accept``, cfg unit tests
       ``abort_flag_causes`` and ``abort_flag_discard_and_software``, top-level
       ``commit_late_in_capture``, ``pin_fault_cleared_before_take`` and
       ``commit_while_job_queued``
   * - RV-5
     - A scheduled start in the access cycle of a CAP_START write made the observation path
       ignore the software start in the next clock, and it broke the rule that the command
       pulses are one clock apart.
     - low
     - The scheduler decides nothing while a CAP_START write is on the bus. A start that the
       scheduler made before the write is still ignored (listed in the known issues).
     - cfg unit test ``cap_start_write_meets_schedule``
   * - RV-6
     - A commit whose access cycle fell in the clock of the manager's LUT bank write-back
       (one clock after the marker of a commit that clears adaptation) copied the shadow
       before the write-back reached it, and the take won over the write-back in the pending
       struct. The bank that the shadow named went on air instead of the last good bank, and
       a re-enable in that commit would have adopted it as the last good bank.
     - medium
     - The commit check and the pending struct see the shadow with that clock's write-back
       applied, and the write-back wins over a take (Configuration unit, section Coefficient
       manager and LUT banks).
     - cfg unit test ``writeback_around_commit_access``, top-level
       ``writeback_same_clock_as_commit``, assertion ``a_pending_takes_writeback``
   * - RV-7
     - With only LUT bank 1 imported, a commit that enabled chain 0 in bypass with LUT_BANK 0
       and adaptation on was accepted, and the manager took the never-imported bank 0 as its
       active and last good bank. A later commit that cleared bypass was accepted too, and
       bank 0's unknown contents went on air.
     - high
     - A commit that starts adaptation of a chain is refused with REASON 3 while its LUT_BANK
       is invalid, whatever its bypass (Configuration unit, section Commit). A chain that
       already adapts only ever owns valid banks, so clearing its bypass needs no check.
     - cfg unit test ``adaptation_start_needs_valid_bank``, top-level
       ``adaptation_start_on_invalid_bank_refused`` and ``owned_bank_after_bypass_cleared``,
       assertion ``a_owned_bank_valid``

400 MHz mode review
-------------------

The 400 MHz mode changes the architecture, so its plan and then its specification were
reviewed the same way, each by one reviewer who had only the requirements and the text under
review. W-1 to W-5 were found in the plan and W-6 to W-10 in the specification of the mode
(:doc:`spec/wide`). W-5 concerns the feedback of a block with a wide pair, which is not built
yet, so its test does not exist.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - W-1
     - A peak on lane 1 at wide sample 2m + 1 started the partner's generator two clocks
       early, so every odd tap of half the wide pulses landed four samples early.
     - high
     - The partner plays each bank index one clock after the lead for a lane-1 peak. A
       generator pair is free only when both halves are, and both halves latch the bank at
       allocation.
     - unit tests ``tb_cfr_stage_wide`` (cfr_stage) and ``tb_cfr_tb_wide`` (cfr_tb), bit-exact
       with peaks on both lanes, and ``test_ref_wide`` (placement against a direct
       convolution); top-level
       ``wide_cfr_random_lut_bit_exact`` and ``wide_par_and_evm_targets``
   * - W-2
     - A generator was held from detection through the whole 255-tap span, so a short pulse
       freed nothing and the peak rate of a 400 MHz signal sent misses to the clipper.
     - high
     - Each pulse bank has a length, and a qualified peak waits in a queue beside the main
       path and takes a generator only when its first row is due. A full queue or no free
       generator at that clock is a counted miss.
     - cfr_stage unit tests ``generator_busy_time``, ``queue_full`` and ``late_peaks``;
       top-level ``queue_full_miss_w2`` and ``wide_par_and_evm_targets``
   * - W-3
     - A mode change left the old tables and a running job of the partner live, so lanes 2
       and 3 read a table of the other mode and a job later wrote a bank they read.
     - high
     - A change of ``wide`` is refused with REASON 4 and its cause in MODE_CAUSE while
       either chain is enabled or has a job, capture, trial or import in flight. An accepted
       change clears both chains' coefficients, last good banks and baselines, and marks
       every LUT and pulse bank of both halves invalid, in both directions.
     - cfg unit test ``tb_cfg_wide`` (``mode_change_refusals``, ``mode_change_clears``,
       ``mode_change_waits_for_job``); coef unit test ``mode_change_clear``; top-level
       ``mode_change_rules``, ``mode_change_in_flight_w3`` and ``mode_change_starts_clean``
   * - W-4
     - An LUT import to the partner of a wide pair passed every check and wrote the bank
       that lanes 2 and 3 read.
     - high
     - LUT and coefficient imports to the partner are refused with IMP_STATUS REASON 4, and
       every check of a partner's bank uses the lead's live state.
     - cfg unit test ``wide_imports``; top-level ``partner_lut_import_refused_w4``; proof
       ``lut_banks`` on a wide pair
   * - W-5
     - A normal chain in a block with a wide pair got feedback at 0, 0.5, 2 and 2.5 sample
       spacing from the four-sample receiver.
     - high
     - The feedback rate is a block-wide field, and at four samples a clock a normal
       chain's feedback passes a half-band decimator by two.
     - not built yet; a wide chain does not adapt in this release (REASON 5)
   * - W-6
     - A disabled lead with ``adapt.enable`` set could be made wide, and a later commit that
       enabled it started adaptation on a wide chain, which fits updates to half the stream.
     - medium
     - A commit that leaves a wide lead with ``adapt.enable`` set is refused with REASON 5.
     - cfg unit test ``mode_change_refusals``; top-level ``wide_lead_adapt_refused_w6``
   * - W-7
     - Clips of an old-mode pulse tail reached the clipper after the mode-change marker and
       were counted on the chain of the new mode.
     - low
     - Each event switches its counting mode when the marker reaches the unit that raises
       it, so every event counts by the mode of its own sample.
     - cfg unit test ``events_across_a_mode_change``, which a deliberate test bug on a copy
       makes fail
   * - W-8
     - A wide stage with ``win_half`` = 0 and two candidates in one clock dropped the second
       without a miss.
     - low
     - A ``win_half`` of 0 acts as 1 in wide mode, so a clock never has two candidates.
     - cfr_stage unit test ``wide_window_edge``; top-level ``window_zero_w8``
   * - W-9
     - The average block sum of a wide chain reaches exactly 2^48 at full scale and wrapped
       a 48-bit accumulator to zero.
     - low
     - The block sum has 49 bits, and the range of ``avg_window_log2`` is stated.
     - out unit test ``full_scale_blocks``; top-level ``average_block_sum_w9``
   * - W-10
     - Software imported only the partner's odd taps into a bank, both halves read valid,
       and a commit put a mix of two pulses on air.
     - medium
     - A pulse import into a bank of a wide pair marks that bank invalid in both halves
       until both halves have been imported again.
     - cfg unit test ``wide_imports``; top-level ``wide_pulse_halves_w10``
