Transmit path
=============

Each chain turns two carrier streams at 122.88 Msps into a pair stream at 737.28 Msps.
The path is a free-running pipeline with no backpressure. Every unit is a function of its
input stream, so a model can compute the DAC samples from the accepted carrier samples and
the configuration alone, with no knowledge of clock cycles beyond the strobe count. This
section gives that function bit-exactly. The constant tables it refers to are in
:doc:`coefficients`.

Number formats
--------------

All samples are complex with 16-bit two's complement rails, written {Q, I} when packed, with
I in the low half. Unless a step says otherwise, the following operators are used:

``a >>> s``
    arithmetic shift right, which rounds toward minus infinity.

``round(v, s)``
    ``(v + 2^(s-1)) >>> s``, round half up.

``sat16(v)``
    ``v`` clamped to [-32768, 32767].

Products are exact. Every intermediate sum below fits the width the RTL gives it, so no
step wraps.

Sample indexing and the strobe
------------------------------

A modulo-3 phase counter starts at 0 in the first clock after reset and the carrier strobe
is the clock with phase 0. Strobes are numbered k = 0, 1, 2 and so on from reset. The
register file shows the count of the latest strobe (``STROBE_COUNT``).

Carrier sample x[k] is the sample taken at strobe k. The DUC produces three composite
samples per strobe, numbered n = 3k + p for p = 0, 1, 2, and composite sample n has x[k] as
its newest input. The half-band filter produces pair P[n] = (z[2n], z[2n+1]) with composite
sample n as its newest input, and sample z[2n] is the earlier one at the DAC port. The CFR
and the stages after the half-band filter keep the index of the sample they process.

Carrier ports
-------------

A carrier is active when its own enable and its chain's enable are both set in the
configuration that applies at strobe k. An active carrier raises ``tready`` on every strobe
and on no other clock. An inactive carrier keeps ``tready`` low.

The value of x[k] is:

* the ``tdata`` of the transfer at strobe k, if the carrier is active and ``tvalid`` is high;
* zero, if the carrier is active and ``tvalid`` is low. This is an underflow. It raises the
  carrier's underflow event and interrupt status;
* zero, if the carrier is inactive.

Configuration commit
--------------------

A commit takes effect at a strobe k0, whose count is recorded in ``COMMIT_STAMP``. The new
configuration applies to x[k0] onward at the carrier ports, and to composite samples, pairs
and DAC pairs with index n >= 3 * k0 everywhere downstream. Every sample is therefore
processed under exactly one configuration from the DUC to the DAC. The strobe k0 is the
first strobe after the commit write at which no earlier commit is still travelling through
the pipeline. In the RTL a one-bit marker travels with composite sample 3 * k0, and each
unit loads its slice of the configuration when the marker reaches it.

Latency
-------

The latency is fixed and the same for every chain, carrier and mode. If x[k] is accepted at
the strobe in clock t, pair P[3k + p] is at the DAC port in clock t + L + p, for p = 0, 1,
2, where L = 688 clocks. The budget per unit is in the table below. A bypassed function or a
disabled stage keeps its depth.

=====================  ===========
unit                   clocks
=====================  ===========
DUC                    16
CFR, per stage         192 (three stages)
CFR clipper            40
half-band filter       16
predistorter           32
output stage           8
total                  688
=====================  ===========

DUC
---

Each carrier is interpolated by three, mixed to its offset frequency and scaled. The two
carriers of a chain are then added. The filter of every class has at least 60 dB of image
rejection and at most 0.1 dB of passband ripple, and the NCO spurs are at most -80 dBc. The
unit tests hold the RTL to these limits, and :doc:`coefficients` gives each table's own
figures.

Interpolation
    The filter of class c (the carrier's ``bw_class``) has the 54 taps h_c[0..53] of
    :doc:`coefficients`, in Q1.15 with a DC gain of three. For composite sample n = 3k + p,

    ``v[n] = sum over j = 0..17 of ((h_c[3j + p] * x[k - j]) >>> 2)``

    ``u[n] = sat16(round(v[n], 13))``

    for each rail separately. The class is the one that applies to sample n. Samples x[k]
    before reset are zero.

NCO
    A 32-bit phase accumulator per carrier gives phase phi[n] for composite sample n, with
    ``phi[n + 1] = phi[n] + fcw`` modulo 2^32, where fcw is the carrier's ``nco_fcw``
    applying to sample n + 1. The phase is zero at n = 0 after reset. It is also set to zero
    at n = 3 * k0 by a commit that changes the carrier's ``nco_fcw`` or makes the carrier
    active. Otherwise it continues across commits. A positive fcw shifts the carrier up in
    frequency by fcw * 368.64 MHz / 2^32.

    The cosine and sine of phi are built from quarter-wave tables S, C, KC and KS, indexed
    by a = 0..255:

    * ``pt = phi >> 14`` (18 bits), ``quadrant = pt[17:16]``, ``a = pt[15:8]``,
      ``f = pt[7:0]``;
    * ``s1 = min(32767, S[a] + round(f * KC[a], 15))``;
    * ``c1 = C[a] - round(f * KS[a], 15)``;
    * quadrant 0 gives (cos, sin) = (c1, s1), quadrant 1 gives (-s1, c1), quadrant 2 gives
      (-c1, -s1) and quadrant 3 gives (s1, -c1).

Mixer
    ``w_I = sat16(round(u_I * cos - u_Q * sin, 15))``

    ``w_Q = sat16(round(u_I * sin + u_Q * cos, 15))``

Gain
    The carrier gain G is unsigned Q2.14 (16384 is unity).

    ``g = sat16(round(w * G, 14))`` for each rail.

    A carrier that is inactive for sample n contributes g = 0 for that sample, whatever its
    filter still holds.

Sum
    The composite sample is ``s = sat16(g_0 + g_1)`` for each rail. A sample where either
    rail saturates raises the chain's ``sum_sat`` event once.

CFR
---

The crest-factor reduction has three cascaded peak-cancellation stages and a hard clipper,
specified in :doc:`cfr`. Each stage and the clipper have the fixed depths of the latency
table, whether they are enabled or not. Stage s (0, 1 or 2) is enabled when s is below
``stages``, so ``stages`` = 0 turns every stage off, and a commit with a stage enabled needs a
valid pulse bank.

Half-band interpolation
-----------------------

The half-band filter has the 19 taps g[0..18] of :doc:`coefficients`, in Q1.15 with a DC
gain of two. The centre tap g[9] is 32768 and every other odd-indexed tap is zero. For
composite input s[n],

``z[2n] = sat16(round(sum over t = 0..9 of g[2t] * s[n - t], 15))``

``z[2n + 1] = s[n - 4]``

for each rail. A sample where either rail of z[2n] saturates raises the chain's ``hb_sat``
event.

Predistorter
------------

The actuator runs on the sample stream z[j], j = 2n + lane, at 737.28 Msps.

Magnitude and LUT address
    ``m[j] = floor(sqrt(z_I[j]^2 + z_Q[j]^2))``, exactly. With ``mc = min(m, 32767)``, the
    LUT index is ``idx = mc >> 9`` (0..63) and the fraction is ``frac = mc & 511``.

Branches
    Branch b has a sample delay d_b and an envelope delay e_b. Branches 0 to 3 are memory
    taps with d_b = e_b = b. Branches 4 to 7 are cross terms with d_b = ``cross_d[b - 4]``
    and e_b = ``cross_e[b - 4]``, each 0..3.

Interpolated gain
    Each branch has a LUT of 64 complex entries L_b[0..63] with 16-bit rails in Q2.14. For
    output sample j, with idx and frac taken from m[j - e_b],

    ``G_b = L_b[idx] + round((L_b[idx1] - L_b[idx]) * frac, 9)``

    for each rail, where ``idx1 = min(idx + 1, 63)``.

Branch product
    ``r_b = round(x_I * G_bI - x_Q * G_bQ, 10) + j * round(x_I * G_bQ + x_Q * G_bI, 10)``

    where x = z[j - d_b].

Output
    ``y[j] = sat16(round(sum over enabled branches of r_b, 4))`` for each rail. A branch
    whose bit in ``branch_en`` is clear contributes zero. Each output sample where either
    rail saturates adds one to the chain's ``dpd_sat`` event.

    With branch 0 alone enabled and every entry of L_0 equal to 16384 + 0j, y[j] = z[j]
    exactly. This is the identity predistorter.

Bypass
    With ``bypass`` set, y[j] = z[j] at the same latency.

Banks
    Each branch has two LUT banks. Pair P[n] uses the bank that applies to n for all eight
    branches and both samples, although the branch products reach back to samples of
    earlier pairs. The LUT contents are unknown after reset until written.

LUT write port
    A write (``mtp_lut_wr_t``) names a bank, a branch, an entry and a complex value. The
    predistorter accepts it only while the bank is not selected for the next pair and no
    pair in its pipeline uses the bank, and holds ``ready`` low otherwise. A write therefore
    never changes a bank while any sample is computed from it. Writes take effect in order.

Output stage
------------

Each rail of a pair is scaled twice on its way to the DAC port, first by the chain's output
gain and then by the ramp gain:

``y1 = sat16(round(x * G, 14))``

``y = round(y1 * R(t), 14)``

G is the chain's output gain in unsigned Q2.14, and R(t) is the ramp gain, from 0 to 16384,
of the clock t in which the pair is at the DAC port. With R(t) = 16384 the result is y = y1
exactly. Each output sample where either rail of y1 saturates adds one to the chain's
``out_sat`` event. A chain that is disabled for a pair has y1 = 0, so the pair counts no
saturation, and it drives zero data with ``dac_valid`` low in that clock. An enabled chain
drives ``dac_valid`` high on every clock. Every
field used below (G, ``ramp_step``, ``protect_enable``, ``peak_threshold``,
``avg_threshold`` and ``avg_window_log2``) is taken from the configuration that applies to
the pair concerned.

Clocks are numbered from reset as for the strobe, so clock 0 is the first clock after reset
and pair P[n] is at the DAC port in clock n + 688. The rules below use t for the clock in
which a pair is at the DAC port.

Ramp gain
    R(t) is 0 when the chain is disabled for the pair at the DAC port in clock t. Otherwise

    * ``R(t) = max(R(t-1) - 4096, 0)`` when F(t) is set,
    * ``R(t) = 16384`` when F(t) is clear and ``ramp_step`` is 0,
    * ``R(t) = min(R(t-1) + ramp_step, 16384)`` when F(t) is clear and ``ramp_step`` is not 0,

    with R(-1) = 0. F(t) = L(t - 3) is the chain's fault latch three clocks earlier (see
    below). A chain that is enabled with ``ramp_step`` set therefore rises from zero in
    steps at its configured rate, while a fault takes the gain from 16384 to 0 in four
    clocks (8 samples) through 12288, 8192 and 4096. The fall does not depend on
    ``ramp_step``. The ``pa_ramp`` output
    is R(t), and ``pa_en`` is high in clock t when the chain is enabled for the pair at the
    DAC port and R(t) is above zero. Both are aligned with ``dac_data``, and ``pa_en`` is
    low in reset.

Sample power
    The power of a sample is ``p = y1_I^2 + y1_Q^2``, taken on y1 before the ramp gain, as
    an unsigned value of at most 2^31.

Peak detector
    A pair has a peak event when ``protect_enable`` is set and either of its samples has
    ``p > peak_threshold``.

Average detector
    Clock t ends a block when ``t mod 2^W = 2^W - 1``, where W is the ``avg_window_log2``
    of the pair at the DAC port in clock t. W takes every value of its 4-bit field, 0 to
    15, so a block is 1 to 32,768 clocks long. The block sum S is the sum of p over both
    samples of every pair at the DAC port from the clock after the previous block end (or
    from clock 0) up to and including clock t. The block has an average event when
    ``protect_enable`` is set and ``(S >> (W + 1)) > avg_threshold``. While W is constant
    every block covers exactly 2^W pairs and S >> (W + 1) is the mean sample power rounded
    down. After a commit that changes W, the first block under the new W runs from the
    previous block end, whatever its length. A clock with ``t mod 2^15 = 2^15 - 1`` ends a
    block for every W, so no block is longer than 32,768 clocks and S is at most 2^47. The
    sum is kept exactly, with no wrap or saturation.

Fault latch
    Each chain has a fault latch L with one sticky bit per cause (pin, peak, average). L(0)
    is clear, and L is set in a clock exactly when one of its cause bits is set. For each
    cause,

    ``bit(t+1) = cause(t) or (bit(t) and not clear(t))``

    where clear(t) is the chain's clear pulse from a write of 1 to its bit in
    ``PA_CLEAR``, in the clock in which the pulse reaches the output stage. A clear in a
    clock in which a cause is present therefore leaves L set. The causes in clock t are:

    * pin: the level of the chain's ``pa_fault`` pin (active high) at the rising edge that
      starts clock t - 1, after the two flops of the synchronizer, which hold zero in reset.
      The synchronizer leaves reset with the rest of the chain, so it first samples the pin
      at the edge that ends clock 0, and the pin cause is zero in clocks 0 and 1.
    * peak: a peak event of the pair at the DAC port in clock t.
    * average: an average event of the block that ends in clock t - 1.

    The chain's ``PA_FAULT`` interrupt is raised in every clock t + 1 in which L is set by a
    cause while L(t) was clear or clear(t) was high, so a clear that relatches raises it
    again. The pin cause does not depend on ``protect_enable``.

Registers
    The register file is connected to the stage with no register in between. The clocks at
    which ``PA_CLEAR``, ``PA_STATUS`` and ``IRQ_RAW`` act on the latch are given in the
    interface document, section PA control.

The table gives the resulting timing from 16384 to zero. The bound is 64 samples from the
pin changing, or from the over-power pair leaving the predistorter, which is 8 clocks before
that pair is at the DAC port. In normal mode that is 32 clocks, and the 400 MHz mode needs the
same 64 samples in 16 clocks, so the fault path is built to finish within 16 clocks in both
modes. The last column counts clocks from the pin changing (in clock s - 1) or from the pair
leaving the predistorter (in clock t0 - 8) to the first clock with zero output.

==========================================  ==================  ==================  ======
cause                                       first reduced R(t)  first zero output   clocks
==========================================  ==================  ==================  ======
peak event, pair at the DAC port in t0      t0 + 4              t0 + 7              15
average event, block ending in t0           t0 + 5              t0 + 8              16
pin sampled high at the edge starting s     s + 5               s + 8               9
==========================================  ==================  ==================  ======

The pin figure assumes that the first flop of the synchronizer resolves at the edge that
samples the change. A change close enough to an edge to leave that flop undecided can be
taken one edge later, which adds one clock.

For example, with ``ramp_step`` = 256 an enabled chain reaches unity on its 64th pair at the
DAC port. If the pair at the DAC port in clock 1000 then has a peak event, L(1001) is set,
R(1004) = 12288, R(1005) = 8192, R(1006) = 4096 and R(1007) = 0, so ``pa_en`` is low from
clock 1007. The pair itself and the next three are still sent at unity gain. R stays at zero
until a clear arrives in a clock with no cause present, and then rises again by 256 per
clock, starting three clocks after the latch clears.

DUC implementation notes
------------------------

Until composite sample 0 reaches its output, the DUC drives zero samples with the marker low.
The units after it therefore see zeros before sample 0, in the same way as the interpolation
treats x[k] before reset. A carrier's underflow event is a one-clock pulse in the clock after
the strobe that misses ``tvalid``, and the ``sum_sat`` event is a one-clock pulse in the clock in
which the saturated composite sample is on the DUC output.
