Adaptation rules
================

The adaptation engine, the time alignment and the coefficient manager are not built in the
current release. This page fixes the rules they must follow where the plan left a case open,
so that the model and the tests can be written ahead of them. Each rule names the review
case it settles (see :doc:`../design_review`).

A job captures a chain, aligns the feedback, measures NMSE, builds the Gram matrix, solves
and writes a damped update into the inactive LUT bank, which then runs under trial until the
next job judges it. The rules below add to that sequence.

Alignment at both ends (R2-1)
-----------------------------

The coarse delay is estimated twice, on the first and on the last 1,024 reference samples of
the capture, each against the feedback over the same lag range. If the two peak lags differ,
or either confidence is below its threshold, the capture is a reject. A delay step inside a
capture therefore never reaches the NMSE or the Gram.

A chain has an accepted baseline once a trial has been accepted, or once two consecutive
captures with no update between them agree in corrected NMSE within 1 dB. Until then a job
measures NMSE and stops without a solve, and this is not a reject.

Judging a trial at low feedback SNR (R2-2)
------------------------------------------

The corrected NMSE of a capture has a standard error that we estimate in the engine as
``sigma = 2 * (P_noise / mean|y|^2) / sqrt(N)``, where N is the number of samples that took
part. A trial is judged on the mean of its corrected NMSE over one or more captures and
compared with the baseline, which is averaged the same way.

* If the trial mean is above the baseline times 10^0.1 by more than three combined standard
  errors, the trial is rolled back and the job is a reject.
* If it is below that limit by more than three combined standard errors, the trial is
  accepted.
* Otherwise the next capture of the chain is added to both means, up to eight captures. If
  the result is still undecided, the trial is rolled back without a reject, and the chain
  holds its last good coefficients with no further solve until a commit changes its
  transmit settings or software requests a job.

A corrected NMSE below zero is treated as zero.

Cross-term basis (R2-3)
-----------------------

Memory branches (0 to 3) use basis functions ``u[n - d_b] |u[n - e_b]|^k`` for
k = 0 .. K_b - 1. Cross-term branches (4 to 7) use k = 1 .. K_b, so their basis never
contains the plain delayed sample ``u[n - d_b]`` that a memory tap with the same delay
already holds. The coefficient layout, the coefficient import format and the conversion to
LUT entries use the same numbering.

Adaptation switched off (R2-4)
------------------------------

A commit that clears a chain's adaptation enable aborts that chain's job, with no reject,
and keeps the last good bank active. The bank number is copied into the committed and the
shadow LUT select fields of the chain, so the configuration field never selects the
rejected or half-written bank. A bank that an aborted job had begun to write is marked
invalid.

Commit during a job (R2-6)
--------------------------

A commit that changes a chain's carriers, gains or CFR settings rolls back the chain's
pending trial and clears its baseline (DR-4). It also aborts the chain's running job at any
point before the bank swap, with no reject. The next job starts from the restored last good
coefficients.
