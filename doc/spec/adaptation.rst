Adaptation
==========

Each chain adapts its predistorter through the shared observation path. A job captures the
chain, aligns the feedback, measures the NMSE, judges the update that is under trial, builds
the Gram matrix, solves and writes a damped update into the inactive LUT bank, which then runs
under trial until the next job of the chain judges it. The scheduler in the configuration unit
picks the chains, the alignment unit and the adaptation engine do the arithmetic (see
:doc:`align` and :doc:`engine`), and the coefficient manager (``mtp_coef``) runs each job step by
step and owns every chain's coefficients, LUT bank select, baseline and reject count.

Adaptation uses direct learning. The reference u is the predistorter input, the feedback y the
PA output, and the step is the regularized least-squares fit of the basis of u to the error
``u - y/G``.

Job steps
---------

1. **Capture.** The scheduler starts a capture of the chain. A capture that fails screening
   or finds no slot ends the job with ``CauseCapture``. A discarded capture (a commit marker
   crossed it) is retried and is not a reject.
2. **Alignment.** A result with a cause ends the job with that cause.
3. **NMSE and judging.** The engine computes the corrected NMSE x and its standard error. The
   coefficient manager then judges as described below, and the job either ends or goes on.
4. **Gram and solve.** A failed pivot test ends the job with ``CausePivot``.
5. **Update.** The manager computes ``c + mu * delta`` from the coefficients that were active
   during the capture, converts them to LUT entries, writes them into the inactive bank and
   swaps the banks. The new bank is under trial.

An adaptation cycle is a job that ends with ``EndUpdate``. The first job of a chain without a
baseline ends with ``EndMeasure`` and is not a cycle, so three cycles from the identity LUT take
four jobs when every trial is accepted at its first capture.

Every job ends exactly once, with one of the ends of ``mtp_job_end_e``, and its slot is then
released. The scheduler never starts a job for a chain whose orders sum to 0 or more than 24. The job controller is in the coefficient manager, and it runs
one job at a time.

Judging
-------

Each chain has a *baseline*, the captures of its last good bank, and may have a *trial*, the
captures of the bank under trial. A set of k captures keeps the sums ``S = sum x_i`` and
``V = sum v_i`` and the count k. Its mean is ``S * inv(k)`` and the variance of its mean is
``V * inv(k)^2``, with ``inv(k)`` the float nearest 1/k and ``inv(k)^2`` the constant
``inv(k) * inv(k)`` rounded to single. The corrected NMSE x of the NMSE task lies in 0 .. 1.

The variance v of one capture has two terms. The first is the feedback noise, the square of the
standard error sigma of the NMSE task, ``(r^2 + 2 r x) / count`` (see :doc:`engine`, section NMSE
task). It is taken at the capture's own x and count, like the scatter term below. The second is the scatter that comes with the waveform content of
each capture window, which the noise does not explain: with the feedback noise off and the
alignment fixed, the corrected NMSE of one bank still moves by 11% to 15% (relative standard
deviation) between 2,048-sample captures, and by half that at 8,192 samples. We model it as a
relative term whose variance falls as 1/N:

``q = x * c``, ``w = q * s``, ``v = q * w + sigma * sigma``

where c is ``ADAPT_JUDGE_SCATTER`` (the relative scatter of one 2,048-sample capture) and s is
1, 0.5 or 0.25 for a capture of 2,048, 4,096 or 8,192 samples, the length of the job's slot.
The term is taken at the capture's own x. Taking it at the baseline mean or above would keep a
low outlier from shrinking its own variance, but an accepted trial then passes that inflated
variance on to the baseline it becomes, and after a large improvement the next trials can no
longer be accepted. The reset value of c, 0.2, is the
largest scatter measured on the model (``make judge-scatter``) with a margin of about 30%. A
larger c makes the judge slower to decide and never makes it decide more often. The robustness
of the judge was shown at the reset value, and smaller values are meant for tests only.
Software must write a finite value of 0 or more. The register takes any word, and with an
infinity or a NaN every comparison of the judge is false, so no trial is accepted or rejected
and a corrupt capture can join the baseline. No worse bank goes on air that way, but adaptation
stops.

All arithmetic is single precision on the shared multiply-add chain, each product and sum is
rounded once, in the order written, and ``sigma * sigma`` is rounded before it is added. A
non-finite x or sigma makes the job a reject with ``CauseCapture`` and rolls back a trial on
air, because the trial cannot be judged by this job.

When step 3 of a job has measured x:

* **No baseline and no earlier measurement.** x and v are kept as the chain's measurement, and
  the job ends with ``EndMeasure``.
* **No baseline, an earlier measurement x1.** If ``x <= 1.2589254 * x1`` and
  ``x1 <= 1.2589254 * x``, the two form the baseline (k = 2, ``S = x1 + x``, ``V = v1 + v``)
  and the job goes on to step 4. Otherwise x and v replace x1 and v1, and the job ends with
  ``EndMeasure``. A chain has no solve before it has a baseline (review case R2-1).
* **A baseline and no trial.** The bank on air is the last good one, so x should be one more
  capture of the baseline. It is first checked against the baseline with the variance of one
  capture at the level B, ``qb = B * c``, ``wb = qb * s``, ``vb = qb * wb + sigma * sigma``,
  and ``e = x - B``. The noise term is the capture's own, because the manager gets sigma and
  not the noise ratio and the count that it comes from. If ``e * e > (vb + VB) * 9``, the capture and the baseline disagree,
  whichever of them is wrong: the baseline is cleared, x and v become the chain's measurement,
  and the job ends with ``EndMeasure``. Otherwise x and v are added to the baseline if it has
  fewer than eight captures, and the job goes on to step 4. A baseline therefore grows past two
  captures after every rollback, and its own uncertainty shrinks for the next trial.
* **A baseline and a trial.** x and v are added to the trial's set. With T and B the trial and
  baseline means and VT and VB the variances of those means, ``lim = 1.2589254 * B``,
  ``var = VT + 1.5848932 * VB`` and ``d = T - lim``:

  - if d > 0 and ``d * d > 9 * var``, the trial is rolled back, and the job ends as a reject
    with ``CauseRollback``;
  - if d < 0 and ``d * d > 9 * var``, the trial is accepted: its coefficients and bank become
    the last good ones, its set becomes the baseline, and the job goes on to step 4;
  - otherwise the job ends with ``EndHold``, and the trial stays on air if it has fewer than
    eight captures. At eight, the trial is rolled back without a reject. If the baseline then
    has eight captures too, the chain *holds* (review case R2-2). Otherwise it goes on
    adapting, and its next job adds a capture to the baseline before the next solve.

A chain that holds is skipped by the scheduler. A commit that changes its transmit settings
and a PA fault or over-power event latched on the chain clear the hold together with the
baseline, and software can request a job for it, which clears the hold when the manager
accepts the job. After a PA event the chain is measured afresh, because the PA may have
changed.

The constants are 10^0.1 and 10^0.2 (1 dB on the mean and on its variance), and the test is
evaluated as ``d * d > var * 9``. The baseline only takes captures while no trial is on air,
so an undecided trial adds captures to the trial's set only.

A bank 2 dB worse than the baseline is rolled back with a reject within eight captures when
both sets are precise enough for it, which at 30 dB feedback SNR needs 8,192-sample captures
and a baseline of several captures. Otherwise such a bank is rolled back without a reject at
its eighth capture. Both outcomes keep the worse bank from becoming the last good one, but a
chain whose updates are all rolled back that way holds rather than freezes, because only a
decided rollback counts as a reject. A bank 3 dB better is accepted within two captures of
either length once the baseline has grown. The judge sweep of the verification document gives
the rates and the captures that each decision took.

Rollback, rejects and freeze
----------------------------

A *rollback* makes the last good bank active again, drops the trial coefficients and keeps the
last good ones. It applies to a rejected trial, and also to a trial that cannot be judged
(review case DR-1):

* a job of the chain that ends before its step 3 for any reason;
* a PA fault or over-power event latched on the chain, which also clears the baseline, the
  measurement and the hold, because the PA may have changed;
* a freeze of the chain;
* a commit that changes the chain's carriers (enable, class, NCO word or gain), its output
  gain or its CFR settings, which also clears the baseline and the measurement (DR-4).

Only a job that is itself rejected counts as a reject. A job that ends with ``EndUpdate`` clears
the chain's count of consecutive rejects, and the other ends leave it. At three consecutive
rejects the chain is *frozen*: it takes no jobs, its last good bank is active, and its freeze
interrupt bit is set. A write of ADAPT_UNFREEZE unfreezes it and clears its count.

Aborts
------

A PA fault or over-power latched on the job's chain, a commit that changes its transmit
settings (as above) and a commit that clears its adaptation enable all abort the chain's job.
A job is exposed to these causes from its capture start, so one that comes while the capture
runs or while the job waits in the scheduler's queue aborts it as well, even when the fault was
cleared or the enable set again before the manager takes the job. The scheduler hands such a
cause over as ``job_abort`` (see :doc:`cfg`, section Job scheduler, which also gives how a
discarded capture restarts the window), and a cause in the clock the manager takes the job
counts too. Such a job ends with ``EndAbort`` two clocks after it is taken (review case RV-4).
Once a job runs, the running step ends within 1,200 clocks, no bank is written or swapped, and
the job ends with ``EndAbort``, which is not a reject. A job that is still waiting for time
alignment to take it ends at once and never reaches alignment. That wait can be long, because
alignment may still be finishing the previous job, which takes up to W + 1,150 clocks after an abort when its last
read waits a whole arbiter window W for a grant (see :doc:`align`), so the manager does not let
an abort wait for it. A job that reaches the manager for a chain that is frozen ends with
``EndRefused``, and one for a chain whose adaptation is disabled or whose PA fault is latched
ends with ``EndAbort``. Both release the slot, roll back a trial and are not rejects. An abort
after the first LUT write of step 5 leaves the
written bank invalid for import checks until it is written again (review cases R2-4, R2-6).

LUT banks and coefficients
--------------------------

While a chain's adaptation is enabled in the committed configuration, the manager drives its
LUT bank select, and the ``lut_bank`` field of the chain's configuration is ignored. When a
commit enables adaptation, the manager takes the committed ``lut_bank`` as the active and last
good bank, the last good coefficients as the active ones, and starts with no baseline, no
measurement and no trial. The configuration unit refuses such a commit while that bank is
invalid, also with the predistorter bypassed (see :doc:`cfg`, section Commit), so the manager
never drives a bank that was not imported or written. When a commit clears adaptation, the
manager keeps the last good bank active and writes its number into the chain's committed,
pending and shadow ``lut_bank`` fields, so the configuration never selects a rejected or
half-written bank (R2-4). A commit written in the clock of that write-back takes the
written-back bank as well (review case RV-5).

The coefficient store holds, per chain, the last good set and the trial set of 24 complex
singles. After reset each last good set is the identity: index 0 is 1.0 and the rest are 0.
The index follows the chain's orders (see :doc:`engine`), so software changes the orders only
while adaptation is disabled and then imports a matching set and LUT.

The update of step 5 is ``c'[i] = c[i] + mu' * delta[i]`` for i < M, rail by rail with one
multiply and one add, where ``mu' = mu / 128`` (exact) and c the set that was active during the
capture. Indices from M to 23 are 0.

The LUT entry m (0 .. 63) of branch b is the polynomial at r = m/64 by Horner's rule, rail by
rail with one multiply and one add per step. For memory branch b with coefficients
c_0 .. c_(K-1): ``acc = c_(K-1)`` and then ``acc = acc * r + c_k`` for k = K-2 down to 0. For
cross branch b with c_1 .. c_K: the same from ``acc = c_K`` down to k = 1, and then
``acc = acc * r``. A branch with K_b = 0 gets zero entries. The entry is
``f2i16(acc * 16384)`` per rail, in the Q2.14 format of the predistorter. With the identity set
every entry of branch 0 is 16384 and the predistorter is the identity.

The manager writes all 8 x 64 entries of the inactive bank through the LUT write port, one
entry per accepted write, and then swaps the bank select in one clock. The predistorter takes
the new select two clocks after ``lut_bank_sel`` changes, on a pair boundary, so a write
always lands at least two clocks before the first pair that reads its bank. A bank is written only
while no pair in flight uses it, which the predistorter enforces with ``lut_wr_ready``.

Scheduler
---------

Each chain has an interval timer in units of 16 clocks, loaded with the chain's ``interval``
when its job ends and when its adaptation is enabled, and counting down to 0. A chain is *due*
when its timer is 0 and it is eligible: chain and adaptation enabled, not frozen, not holding,
no PA fault latched, and no job of it in flight or queued. A software job request (ADAPT_JOB)
makes an enabled, unfrozen chain due at once and clears its hold.

The scheduler serves due chains in round robin, starting after the chain it served last. It
starts the capture of the next job when the observation path is idle, no software capture is
starting, the queue of one captured job is empty, a slot is free, and the capture length in
force equals the configured one. Because it starts no capture while a new length waits, every
slot is eventually released and the new length takes effect. The capture of the next job may
run while the engine works on another chain's job. The scheduler decides one clock ahead and
starts nothing in the access cycle of a CAP_START write, so a software start and a scheduled one
never meet. A capture that finds no slot is not a reject and is retried later.

Ports of the coefficient manager
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - port
     - dir
     - type
     - function
   * - ``job_valid``, ``job_ready``, ``job``, ``job_abort``
     - in/out
     - ``mtp_job_t``, 1
     - a captured job from the scheduler (``cap_fail`` set for a failed capture), and its abort
       flag
   * - ``job_end_valid``, ``job_end_chain``, ``job_end``, ``job_end_cause``
     - out
     - 1, ``ChainIdxW``, ``mtp_job_end_e``, ``mtp_cause_e``
     - one-clock pulse at the end of each job
   * - ``slot_release_valid``, ``slot_release_slot``
     - out
     - 1, ``CapSlotW``
     - release of the job's slot, at most once per job
   * - align, engine ports
     - in/out
     -
     - the job, result, NMSE and solve handshakes of :doc:`align` and :doc:`engine`, and
       ``abort`` to both
   * - ``lut_wr_valid``, ``lut_wr_ready``, ``lut_wr``
     - out/in
     - ``mtp_lut_wr_t``
     - LUT entry writes
   * - ``lut_bank_own``, ``lut_bank_sel``
     - out
     - per chain
     - the manager drives the chain's bank select
   * - ``lut_bank_writeback``
     - out
     - per chain, pulse
     - write ``lut_bank_sel`` into the committed and shadow fields
   * - ``coef_wr_valid``, ``coef_wr_ready``, ``coef_wr``
     - in/out
     - ``mtp_coef_wr_t``
     - coefficient import into the last good set
   * - ``coef_rd_chain``, ``coef_rd_set``, ``coef_rd_index``, ``coef_rd_data``
     - in/out
     - ``mtp_cfp_t``
     - register read of the store, data one clock after the address
   * - ``adapt_enable``, ``mu``, ``basis``
     - in
     - per chain
     - from the committed configuration
   * - ``tx_change``, ``pa_fault``, ``unfreeze``
     - in
     - per chain
     - commit that changes transmit settings (pulse), latched PA fault (level), unfreeze
       (pulse)
   * - ``status``
     - out
     - per chain
     - state for the registers below

Registers
---------

The adaptation registers are in :doc:`../registers`. Per chain: CH_ADAPT_CTRL (enable, mu),
CH_ADAPT_INTERVAL, CH_ADAPT_ORDER, CH_ADAPT_STATUS (frozen, hold, baseline, trial, active and
last good bank, consecutive rejects, last cause and end), CH_ADAPT_COUNT (jobs and updates),
CH_ADAPT_REJECTS (rejects and aborts), CH_ADAPT_NMSE (last corrected NMSE) and
CH_ADAPT_BASELINE (baseline mean). Global: ADAPT_JOB, ADAPT_UNFREEZE, ADAPT_STATUS (busy, job
chain and step), ADAPT_CYCLES (clocks of the last job from its capture start), ALIGN_LAG,
ALIGN_PHASE, ALIGN_CONF, ALIGN_GAIN_RE and ALIGN_GAIN_IM (of the last alignment result), and
ADAPT_COEF_SEL with ADAPT_COEF_RE and ADAPT_COEF_IM to read the coefficient store. The interrupt
sources JOB_DONE, JOB_REJECT and FREEZE (one bit per chain) are in IRQ_RAW.
