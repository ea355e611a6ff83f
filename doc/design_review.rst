Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the
plan. Each finding below has the case that failed, its severity, the fix now in the design,
and the test or run that covers it. A test marked planned has not run yet.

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
     - planned: top-level rollback cases for over-power, three failed captures and a PA
       fault during a trial
   * - DR-2
     - A commit selects a pulse bank while a slow import is still writing it, so the
       generators read a half-written bank.
     - high
     - A bank is invalid from the import's acceptance to its last write. A commit selecting
       an invalid bank gets PSLVERR, and an import into a bank selected by the committed or
       pending configuration is refused.
     - cfg unit test ``import_and_banks``; top-level ``dr2_commit_during_slow_import``;
       planned: formal bank atomicity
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
     - the capture part: obs unit test ``obs_marker`` and top-level
       ``commit_marker_discards_capture``; planned: rollback on a layout change with
       adaptation on
   * - DR-5
     - Dropped and saturated samples and feedback noise hide a 2 to 3 dB worsening from the
       1 dB guard.
     - high
     - Drop and saturation limits reset to zero, marked samples are skipped by every term
       whose span touches them, and NMSE is corrected by the feedback noise floor.
     - the capture part: obs unit test ``obs_dc_marks`` and top-level
       ``screening_saturated_dropped_flatline`` (zero limits, marks, counts); planned:
       robustness target test at 30 dB SNR with drops and saturation
   * - DR-6
     - With regularization added first, a single tone passes the small-pivot test.
     - medium
     - The pivot test factorizes the unregularized normalized Gram. The step uses a second,
       regularized factorization.
     - planned: single-tone and silent captures rejected, NR captures accepted
   * - DR-7
     - A change of capture length frees the single new slot over words the Gram still
       reads.
     - medium
     - A new capture length takes effect only when every slot is free.
     - cap unit test ``test_cap_slots``; top-level ``dr7_length_change_with_owned_slots``
       (slots held by software and an export; engine ownership planned)
   * - DR-8
     - The Gram and job cycle budgets were understated (348 complex MACs need 22 cycles a
       sample on 16 lanes).
     - medium
     - Budgets use 22 cycles a sample and two factorizations.
     - planned: adaptation test reports the job cycle count
   * - DR-9
     - The pulse store assumed a 32 x 256 macro, which does not exist, and two banks cannot
       share one single-port macro.
     - medium
     - 24 macros of 64 x 256 with 32 rows used.
     - planned: synthesis maps the pulse store to those macros

Second review
-------------

These cases were found by reading the plan and the requirements after the first review. The
adaptation engine and the coefficient manager are not built yet, so for those cases the
rule is settled in :doc:`spec/adaptation` and the test is in the test plan.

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
     - planned: delay step at sample 1,200 of a 2,048-sample capture
   * - R2-2
     - At 30 dB feedback SNR, the scatter of the noise power over one capture is larger than
       a 1 dB step of a converged chain, so the rollback test is a coin toss.
     - high
     - A trial is judged on NMSE averaged over enough captures to resolve 1 dB. Where the
       corrected NMSE is within its own error bound, the coefficients are held without a
       reject.
     - planned: robustness target test at 30 dB SNR
   * - R2-3
     - A cross-term branch whose sample delay equals an enabled memory tap duplicates the
       tap's k = 0 basis column, so every solve is singular and the chain freezes.
     - high
     - Cross-term branches start at k = 1, in the basis, the coefficient layout, the import
       format and the LUT conversion.
     - planned: cross term with d = 0 beside memory tap 0
   * - R2-4
     - A commit that ends adaptation puts the configured LUT bank on air, which may be the
       rejected one or one being rewritten.
     - high
     - A commit ending adaptation aborts the job, keeps the last good bank active and
       copies its number into the committed and shadow fields. A part-written bank is
       marked invalid.
     - planned: adaptation off during a bank write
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
     - planned: gain commit during correlation
