Time alignment
==============

The alignment unit (``mtp_align``) finds the delay between the reference and the feedback of
one capture, checks that the delay holds over the whole capture, and measures the complex gain
and the NMSE sums. It then serves the aligned capture to the adaptation engine as a sample
stream. It reads the capture memory as the adaptation reader (requester 2), so it also owns the
only read port of the engine.

We describe the capture as two sequences of N samples, the reference u[n] and the feedback y[n],
n = 0 .. N - 1, as they lie in the job's slot (see :doc:`capture`). The feedback rails are used
with their two spare bits cleared, so y keeps the 16-bit scale of the feedback word, and a
feedback sample is *marked* when either spare bit of its I rail is set. Reference samples are
never marked. The model of the PA path is ``y[n + D] ~ G * u[n]`` for a delay D = L + p/64,
where L is the coarse lag in samples and p the fine phase.

Notation
--------

``round(v, s)`` and ``>>>`` are as in :doc:`common`. Products and sums below are exact integers
unless a rounding is written. ``conj`` negates the Q rail.

For a complex accumulator C, the *lag power* is ``P(C) = (C_I >>> 14)^2 + (C_Q >>> 14)^2``,
an unsigned integer of at most 56 bits.

``lg(x)`` is a base-2 logarithm in Q8.8 with a linear mantissa. For an integer x > 0 with
e = floor(log2 x), ``lg(x) = 256 * e + f``, where f is bits e-1 .. e-8 of x (the eight bits
below the leading one, padded with zeros on the right when e < 8). ``lg(0) = 0``. For example,
lg(1) = 0, lg(3) = 256 + 128 = 384 and lg(1024) = 2560.

Coarse search
-------------

Let R be ``lag_range`` (1 to 512; a value of 0 is taken as 1, and a value above 512 as 512). A *window* W is a set of
1,024 consecutive reference indices. For each lag L = 0 .. R - 1,

``C_W(L) = sum over n in W with y[n + L] not marked of y[n + L] * conj(u[n])``

The peak of the window is the lag with the largest ``P(C_W(L))``, the lowest such lag on a tie.
Its confidence is

``conf_W = clamp(lg(P_max) + lg(R) - lg(P_sum), 0, 65535)``

where ``P_max`` is the peak's lag power and ``P_sum`` the sum of the lag powers over all R lags.
The confidence is 0 when ``P_max`` is 0. A sharp peak over a flat floor gives about lg(R), which
is 2,304 for R = 512, and noise gives a few hundred.

Two windows are searched. The start window is n = 4 .. 1027, and the end window is
n = N - 1028 .. N - 5, the last 1,024 reference samples that the fine interpolator could use. In
the end window a term whose feedback index n + L is N or more lies past the capture and is
skipped like a marked one, so a large lag has fewer terms there. For N = 2,048 the end window is
1020 .. 2043, and with a delay step from 100 to 140 samples at feedback sample 1,200 the lag
of 140 has 848 terms in it against 80 for the lag of 100, so the end peak moves.

1. The start window gives the lag L and ``conf``. If ``conf`` is below ``conf_threshold``, the
   job ends with cause ``CauseConfidence`` and the end window is not searched.
2. The end window gives ``lag_end`` and ``conf_end``. If ``conf_end`` is below the threshold,
   the cause is ``CauseConfidence``. Otherwise, if ``lag_end`` differs from L by more than one,
   the cause is ``CauseDelayStep``. One lag of tolerance keeps a constant delay near half a
   sample, whose two ends may peak on neighbouring lags, from being rejected. A delay step inside the capture therefore never reaches the NMSE or the
   Gram (review case R2-1).

The search runs as passes over its window, 16 lags per pass, so a range of R lags takes
ceil(R / 16) passes. Correlator lane k of pass q handles lag 16q + k and is idle when that lag
is R or more.

Fine search
-----------

The reference is delayed by a fraction with a cubic Lagrange interpolator in Farrow form. For
phase p (-32 .. 31), let t = -p. From four reference samples around n,

===== =========================================================
c0    ``u[n]``
c1    ``round(-10923 u[n-1] - 16384 u[n] + 32768 u[n+1] - 5461 u[n+2], 15)``
c2    ``round(16384 u[n-1] - 32768 u[n] + 16384 u[n+1], 15)``
c3    ``round(-5461 u[n-1] + 16384 u[n] - 16384 u[n+1] + 5461 u[n+2], 15)``
===== =========================================================

and then, by Horner's rule in t/64,

``a3 = c3``, ``a2 = c2 + round(a3 * t, 6)``, ``a1 = c1 + round(a2 * t, 6)``,
``a0 = c0 + round(a1 * t, 6)``, ``ua_p[n] = sat16(a0)``

for each rail. The constants are 1/3, 1/2 and 1/6 in Q1.15. At p = 0 the interpolator returns
u[n] exactly, and ``ua_p[n]`` approximates u(n - p/64).

The fine search uses the start window and the lag L. For each phase p it sums

``F(p) = sum over n = 4 .. 1027 with y[n + L] not marked of y[n + L] * conj(ua_p[n])``

``E(p) = sum over the same n of |ua_p[n]|^2``

where E(p) is an unsigned integer of at most 42 bits. The best phase is the one with the largest
*fine score* ``P(F(p)) / E(p)``, so the search minimizes the NMSE of the window and not only
maximizes the correlation. Scores are compared exactly by cross multiplication: a candidate a
beats the best b so far when ``P(F(a)) * E(b) > P(F(b)) * E(a)``, a product of at most 98 bits.
A phase with ``E(p) = 0`` has the score 0. It beats nothing, and as the best so far it is
beaten by any candidate with ``P(F(a)) > 0``, although both cross products are then 0.
Candidates are compared in the order of increasing p, so the lowest p wins a tie, and a search
whose scores are all 0 gives its lowest p.

The normalization matters because the cubic interpolator reads ``u[n-1] .. u[n+2]``, so it is
off centre and its gain rises with frequency and with p. Without it, ``P(F(p))`` alone peaks one
to two phase steps past the NMSE minimum on a 200 MHz wide signal, on the steep side, where
one step moves the NMSE of a well adapted chain by more than half. The choice between two such
phases then follows the noise and the window, and the NMSE scatters from capture to capture far
more than the feedback noise explains.

It runs two passes of 16 lanes. The first pass evaluates p = -32 + 4k, k = 0 .. 15, and gives
the best p1. The second evaluates p = p1 - 8 + k, k = 0 .. 15, with a lane idle where p is
outside -32 .. 31. The phase is the best p of the second pass.

Final pass
----------

The aligned reference is ``ua[n] = ua_p[n]`` with the chosen phase. A *term* is an index n in
4 .. N - 4 - L whose feedback sample y[n + L] is not marked. Over the terms the final pass sums

``syu = sum y[n + L] * conj(ua[n])``, ``suu = sum |ua[n]|^2``, ``syy = sum |y[n + L]|^2``

and counts them in ``count``. Each sum has at most 8,192 terms of at most 2^31, so the 48-bit
fields never overflow.

Aligned stream
--------------

After its result, the unit serves the aligned capture as often as the engine asks for it. A
stream carries one beat per index n = 1 .. N - 4 - L, in order, each with ``u`` = ua[n],
``y`` = y[n + L] with its spare bits cleared, ``term`` set when n is a term, and ``last`` on the
final beat. The beats before n = 4 carry the history that the memory taps of the basis need.
The stream follows valid/ready, and the unit may insert bubbles, for example while it waits for
the capture memory.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - port
     - dir
     - type
     - function
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``lag_range``, ``conf_threshold``
     - in
     - ``LagW``, ``ConfW``
     - from the committed ``cfg.adapt``, sampled when a job is accepted
   * - ``job_valid``, ``job_ready``, ``job``
     - in/out
     - ``mtp_job_t``
     - a job to align, with its chain, slot and capture length code
   * - ``abort``
     - in
     - 1
     - one-clock pulse, ends the job in flight
   * - ``result_valid``, ``result``
     - out
     - ``mtp_align_result_t``
     - one-clock pulse, exactly one per accepted job
   * - ``stream_start``
     - in
     - 1
     - one-clock pulse, start one aligned stream of the last job
   * - ``stream_valid``, ``stream_ready``, ``stream``
     - out/in
     - ``mtp_align_stream_t``
     - aligned stream
   * - ``stream_done``
     - in
     - 1
     - one-clock pulse, the engine has finished with the capture
   * - ``req_valid``, ``req_ready``, ``req``, ``rsp_valid``, ``rsp``
     - out/in
     - ``mtp_cap_req_t``, ``mtp_cap_rsp_t``
     - adaptation reader port of the capture memory
   * - ``busy``
     - out
     - 1
     - a job has been accepted and its ``stream_done`` or abort has not come yet

``job_ready`` is high only while the unit is idle. The coefficient manager withdraws a job it
has offered when the job is aborted before the unit takes it, which the unit allows because it
samples nothing of a job before the handshake. The result carries the job's chain and slot,
the cause (``CauseNone`` when the capture passed), both lags and confidences, the phase, the
three sums and the count. A rejected job reports the fields of every search it ran (lag and
``conf`` after the start window, and ``lag_end`` and ``conf_end`` too after the end window), and
the rest are zero. An aborted result has ``aborted`` set, its chain and slot, cause
``CauseNone`` and every other field zero. A stream is only
started after a result with ``CauseNone``. After a result with ``CauseNone`` the unit holds the
job until ``stream_done`` or an abort. After a rejected result it goes idle at once. The job
controller releases the slot in both cases.

An abort in any cycle ends the job at once, and the pass in flight takes no further step. If
no result has been given yet, the unit gives one with ``aborted`` set in the next clock. It then
drops its outstanding reads as they return, stops any stream without a ``last`` beat and goes
idle within 1,100 clocks of the abort, counted from the grant of the last read it had raised,
because a raised request must be held until it is granted. It writes nothing.

The grant wait follows from the rules of :doc:`capture`, with the arbiter settings unchanged
during the wait. While the adaptation reader is within its budget it is granted within 50
cycles (the grant progress proof of the verification document). A reader over its budget is blocked until the arbiter window ends and is then within
budget again, so it waits at most W + 50 cycles, where W is the window length. The unit is
therefore idle at most 1,150 clocks after an abort while the reader is within its budget, and
at most W + 1,150 clocks after it otherwise, which is 5,246 clocks at the largest window of
4,096. A budget of 0 blocks the reader in every window, and the unit then stays busy until
software raises the budget. The coefficient manager ends an aborted job without waiting for
this (see :doc:`adaptation`).

Reads and bandwidth
-------------------

The reader issues word reads of the job's slot only, several in flight, and takes every
response in the third cycle after its grant as :doc:`capture` requires. A correlation pass
consumes one reference and one feedback sample per clock, which is one word in four clocks of
memory bandwidth, or 25%. The streaming rate follows ``stream_ready``. The arbiter budget of the
adaptation reader must allow this rate for the pass to run at one sample per clock, and a pass
simply stalls while the reader waits.

A pass over 1,024 samples takes 1,024 clocks plus its start-up, so a job with R = 512 and
N = 2,048 needs about 32 + 32 + 2 passes of 1,024 clocks and one final pass of 2,041 clocks,
about 70,000 clocks in all.

Reset
-----

Reset ends any job without a result, clears the reader state and drops every read in flight.
``job_ready`` is low during reset and in the first cycle out of reset, because it is
registered, so the first job can be taken in the second cycle out of reset.
