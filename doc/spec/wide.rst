400 MHz mode
============

In the 400 MHz mode a pair of chains runs one carrier stream at twice the rate. Chains 2k and
2k + 1 form pair k. With the pair's ``wide`` bit clear they are two ordinary chains. With it set
they form one *wide chain*, whose *lead* is chain 2k and whose *partner* is chain 2k + 1. Each
half keeps its own hardware and computes one lane of the wide stream, and the two halves pass
each other only what a lane needs from its neighbour. No multiplier is added. The clock and the
carrier rate do not change, so a four-chain block runs four 200 MHz chains, two 400 MHz chains,
or one 400 MHz chain with two 200 MHz chains. Wide mode needs both chains of a pair, so the
one-chain build has none, and the two-chain build has one pair.

================  =================================  =========================================
point             normal mode                        wide mode
================  =================================  =========================================
carriers          two per chain, 122.88 Msps         two per wide chain, on the lead's ports
composite, CFR    368.64 Msps, one sample a clock    737.28 Msps, two samples a clock
half-band to DAC  737.28 Msps, two samples a clock   1,474.56 Msps, four samples a clock
IBW               200 MHz                            400 MHz
================  =================================  =========================================

Sample numbering
----------------

Strobes are numbered k as in normal mode, and the clock of strobe k is clock m = 3k. The wide
chain takes carrier sample x[k] of each of its two carriers from the lead's carrier ports.

The DUC interpolates by six, so wide composite sample w = 6k + p (p = 0 .. 5) has x[k] as its
newest input. Lane l (0 or 1) of the composite stream in clock m = 3k + q (q = 0 .. 2) carries
wide composite sample w = 2m + l = 6k + 2q + l. Lane 0 is computed and processed by the lead,
lane 1 by the partner, from the DUC through the CFR.

The half-band filter interpolates the wide composite by two. Wide output sample v = 4m + i
(i = 0 .. 3) is computed in clock m. The lead computes and drives samples i = 0 and 1 of clock m
on its DAC port (``s0`` = 4m, ``s1`` = 4m + 1) and the partner samples i = 2 and 3 on its own
(``s0`` = 4m + 2, ``s1`` = 4m + 3). Both DAC valids rise and fall together. The JESD204
transport takes the wide chain's four samples of a clock in the order of v.

Latency
-------

The latency is the same number of clocks in both modes. If x[k] is accepted at the strobe in
clock t, the four DAC samples of clock 3k + q leave both ports in clock t + L + q, for q = 0, 1,
2, with L = 688. A stage that only wide mode needs is in the path in normal mode as well, so no
budget of the latency table changes.

Configuration
-------------

The pair's ``wide`` bit is part of the committed configuration and changes only at a commit. In
wide mode every unit of both halves works from the lead's slice of the configuration, and the
partner's own fields are kept, read back and ignored. The commit marker enters both halves in
the same clock and travels through them in lockstep, so both lanes change configuration at the
same wide sample.

Capture and adaptation of a wide chain are not part of this release of the mode. A commit that
sets ``adapt.enable`` on the lead of a wide pair, or that sets ``wide`` for a pair whose lead
has ``adapt.enable`` set, is refused with PSLVERR, so a wide chain runs with an imported LUT or
in bypass. A capture started by software for either chain of a wide pair records the lead's
own samples (its DPD input pair, wide samples 4m and 4m + 1, and the feedback pair as it
arrives) and is meant for debug only.

DUC
---

In wide mode both halves of the pair run their own DUC on the same carrier samples, the
lead's. Together they form one polyphase interpolator by six: the lead computes the even
phases and the partner the odd phases of a 108-tap filter at 737.28 Msps. Each half keeps
its 18 multipliers per rail and carrier, its mixer, its gain and its sum, so only the
coefficient set, the NCO step and the NCO start phase differ from normal mode. The pipeline
depth is the same, and the DUC is 16 clocks deep in both modes.

Each half numbers its output samples as in normal mode. Output sample n = 3k + q (q = 0, 1,
2) of half l (0 for the lead, 1 for the partner) leaves the DUC in the same clock as it does
in normal mode, and in wide mode it carries wide composite sample w = 2n + l = 6k + 2q + l.
Every step below that the transmit path specification gives per composite sample applies to
each half's sample n unchanged, unless this section says otherwise.

Interpolation
~~~~~~~~~~~~~

The wide filter of class c (the carrier's ``bw_class``) has the 108 taps H_c[0..107] of the
400 MHz mode table in the constant tables document, in Q1.15 with a DC gain of six. For
sample n = 3k + q of half l,

``v_l[n] = sum over j = 0..17 of ((H_c[6j + 2q + l] * x[k - j]) >>> 2)``

``u_l[n] = sat16(round(v_l[n], 13))``

for each rail separately. Both halves hold the same x[k], the samples taken from the lead's
carrier ports (see Carrier ports below). The class and the mode are those that apply to
sample n. In normal mode the normal taps h_c are used as before, in both halves.

For example, in the clock where the lead computes H_c[0], H_c[6], ..., H_c[102] against
x[k] .. x[k - 17] (wide sample 6k), the partner computes H_c[1], H_c[7], ..., H_c[103]
against the same samples (wide sample 6k + 1).

Coefficient sets
~~~~~~~~~~~~~~~~

The four wide sets are designed like the normal ones, with ``scipy.signal.remez`` at
737.28 Msps, the passband edge of the class, a stopband from 122.88 MHz less that edge to
368.64 MHz and a stopband weight of ten, then scaled by six and rounded to Q1.15. They
are produced by ``make tables``, together with the normal sets.

A 400 MHz stream needs no narrower filter than a 200 MHz one, because the images of a
carrier still sit at multiples of 122.88 MHz from it, before the mixer. The filter spans
18 carrier samples in both modes, so the transition band and the attainable rejection are
the same, and 18 taps per phase fit the multipliers that normal mode already has. No set
needs more.

The limits are those of the normal sets: at least 60 dB image rejection and at most 0.1 dB
passband ripple for every class, with the rejection taken as the largest response from
122.88 MHz less the passband edge to 368.64 MHz. The constant tables document lists each
set's own figures, computed by ``make tables`` from the rounded taps. The worst class is
class 3 (100 MHz) with 71.5 dB and 0.039 dB. The NCO offset does not enter the filter, so
these figures hold for a carrier anywhere within +/-200 MHz less half its bandwidth.

NCO
~~~

In wide mode the NCO runs at the wide rate. The phase of wide sample w is

``phi[w + 1] = phi[w] + fcw`` modulo 2^32,

so a positive fcw shifts the carrier up by fcw * 737.28 MHz / 2^32. Each half computes the
phases of its own samples, and its accumulator steps by 2 * fcw modulo 2^32 per clock:

``phi_l[n + 1] = phi_l[n] + S`` modulo 2^32,

where S is fcw in normal mode and 2 * fcw in wide mode, both of the configuration that
applies to sample n + 1.

After reset phi_l[0] = 0 in both halves. A commit at strobe k0 sets the phase of sample
3 * k0 if it changes the carrier's ``nco_fcw``, makes the carrier active, or changes
``wide``. It is set to 0 in normal mode and in the lead, and to fcw in the partner of a wide
pair. Otherwise the phase continues across commits. From such a commit on, wide sample
w = 6 * k0 + i has phase i * fcw modulo 2^32 on both lanes, so the partner stays one wide
sample ahead of the lead.

For example, a carrier at +150 MHz has fcw = 0x34155555. From the commit that makes it
active, the lead's phases are 0, 0x682AAAAA, 0xD0555554, ... and the partner's 0x34155555,
0x9C3FFFFF, 0x046AAAA9, ...

The cosine and sine of each phase come from the quarter-wave tables exactly as in normal
mode. The lanes together evaluate the same NCO as a single accumulator at 737.28 Msps, so
the spur level is that of normal mode at the same fcw, and the limit of -80 dBc holds.

Mixer, gain and sum
~~~~~~~~~~~~~~~~~~~

Each half mixes, scales and sums its own samples with the formulas of normal mode, using
its own u_l[n] and phi_l[n]. A carrier inactive for sample n contributes zero on both lanes.
The composite sample of half l is ``s_l[n] = sat16(g_0 + g_1)`` for each rail.

Carrier ports
~~~~~~~~~~~~~

The two carriers of a wide chain enter on the lead's carrier ports, which behave as in
normal mode under the lead's configuration. The partner's DUC is given the same ``tdata``
and ``tvalid`` by the top level and takes x[k] by the same rule as the lead, from the same
transfer. It keeps its own ``tready`` output low throughout wide mode, so the partner's
carrier ports accept nothing and their ``tdata`` and ``tvalid`` are ignored.

A carrier is active when its own enable and the chain enable are set. Since the
configuration unit gives the partner the lead's slice, both halves agree on every strobe.

Configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~

Each half loads ``wide`` with the rest of its slice at the commit marker. The coefficient set,
the NCO step and the partner's ``tready`` follow the same sample boundary as the other
fields, so wide mode applies to samples n >= 3 * k0 and to x[k0] onward. The marker leaves
the lead with wide sample 6 * k0 and the partner with 6 * k0 + 1, in the same clock.

The filter history is not cleared at a mode change, and it need not be. The configuration unit
changes ``wide`` only while both chains are disabled and stay disabled in that commit, and
commits are at least the transmit latency apart. An inactive carrier feeds zeros into the
history, so the history holds only zeros when a mode change reaches the DUC, and a later
commit must enable the chain. That commit also restarts the NCO of every carrier it makes
active.

Events
~~~~~~

In wide mode each event is raised by one half only, so the sum of both halves' event bits,
which the configuration unit counts on the lead, counts every event of the wide chain once.

==================  ==================================  =========================================
event               lead                                partner
==================  ==================================  =========================================
``underflow[c]``    as in normal mode, one per strobe   never raised in wide mode
                    of an active carrier without
                    ``tvalid``
``sum_sat``         its own lane, one per saturated     its own lane, one per saturated sample
                    sample                              (lane 1)
==================  ==================================  =========================================

The pulses keep their normal-mode timing: an underflow in the clock after the strobe, a
``sum_sat`` in the clock in which the saturated sample is on the DUC output.

The DUC raises no event for a disabled chain, and both chains of a pair are disabled around a
mode change, so none of its events can be counted under the other mode.

Latency and reset
~~~~~~~~~~~~~~~~~

If x[k] is accepted at the strobe in clock t, sample n = 3k + q of each half is on its DUC
output in clock t + 16 + q, in both modes. Until sample 0 reaches the output after reset,
each half drives zeros with the marker low. Reset clears ``wide`` in both halves along with
the rest of the configuration registers of the DUC.

Wide pair at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~

The top level connects the partner's DUC to the lead's ``car_tdata`` and ``car_tvalid`` while
the partner's ``chain_cfg.wide`` is set, and to its own ports otherwise. It can switch on
that field alone, because the field changes only while both chains are disabled and no
carrier is taking samples. The partner's ``car_tready`` pins stay low in wide mode because
the partner's DUC holds its own ``tready`` low. A chain with no pair gets ``Partner`` = 0 and
never sees ``wide``.

===================  ====================================  ====================================
port                 lead (chain 2k)                       partner (chain 2k + 1)
===================  ====================================  ====================================
``car_*[2ch + c]``   carrier c of the wide chain           ``tready`` low, ``tdata`` and
                                                           ``tvalid`` ignored
``dac_data``         ``s0`` = v(4m), ``s1`` = v(4m + 1)    ``s0`` = v(4m + 2), ``s1`` = v(4m + 3)
``dac_valid``        high with the partner's               high with the lead's
===================  ====================================  ====================================

Here v is the wide output sample at 1,474.56 Msps and m the clock, as in the sample
numbering of this chapter. The latency from a lead's carrier port to both DAC ports is the
688 clocks of normal mode.

Crest-factor reduction
----------------------

In wide mode the CFR of the lead processes lane 0 and the CFR of the partner lane 1. Each half
keeps its own three stages, main delay, generators, pulse store and clipper, and works from
the lead's slice of the configuration, which the partner receives whole. The two halves of
a stage make the same peak decisions in the same clocks: each one qualifies peaks on both
lanes from both lanes' sample powers, and both queue the same peak and give it to generator
g of both halves, which we call generator pair g. The lead's generator plays the even taps of
the wide pulse from the lead's bank and the partner's generator the odd taps from the
partner's bank, and the stage steers each generator's output to the lane on which its taps
land. The link between the halves carries only registered values, and every stage keeps its
depth of 192 clocks and the clipper its depth of 40 clocks, as in normal mode.

The normal-mode rules of the stage (threshold, scale, pulse length, peak queue, generators,
output and pulse rows) hold per lane unless this section says otherwise. Below, m is a clock
index, lane l of clock m carries wide sample w = 2m + l, and p[w], x[w] are the power and the
sample of the stage input.

Mode
~~~~

A stage takes ``wide`` from the configuration at the commit marker, like its other fields, and
the marker enters both halves in the same clock. All settings of both lanes of clock m
(``stages``, ``threshold``, ``win_half``, ``pulse_bank``, ``pulse_half``, the clipper fields)
are those that apply to clock m. In normal mode, and in the one-chain build, a CFR ignores
its link input and its behaviour is that of the normal-mode specification. A chain without a
partner in the build (the one-chain build, and the last chain of a build with an odd number
of chains) has its link input tied to zero and ``wide`` never set.

Peak qualifier
~~~~~~~~~~~~~~

With T the stage's ``threshold`` and h its ``win_half``, counted in wide samples, wide sample
w is a peak when ``p[w] > T^2``, ``p[w] > p[v]`` for every v from w - h' to w - 1, and
``p[w] >= p[v]`` for every v from w + 1 to w + h', where h' = max(h, 1). A ``win_half`` of 0
therefore acts as 1 in wide mode. Samples before reset count as zero on both lanes. With h' of
1 or more the two samples of one clock can't both be peaks, because a lane-0 peak needs
``p[2m] >= p[2m + 1]`` and a lane-1 peak ``p[2m + 1] > p[2m]``, so at most one peak is
decided per clock and stage, and of two equal samples above the threshold in one clock the
one on lane 0 is the peak. The other is no peak and, as in normal mode, it is not counted as a
miss.

The scale of the peak at w is computed from x[w] and T exactly as in normal mode. The peak of
clock m is decided in clock ``d = m + 32`` in both halves, where clock m is the clock in which
the lane samples of clock m enter the stage.

Peak queue and generator pairs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The queue is the normal-mode queue, and each entry also holds the lane of its peak. With L
the length that applies to clock m, i0 and i1 follow from L as in normal mode, and the peak is
due in clock d + i0. A late peak, a full queue and a peak that finds no free pair are misses.

Generator pair g is free only when both halves' generator g are free, and both halves always
agree on it. The lead plays index i of a pulse for lane clock m - 127 + i, and the partner
plays index i for lane clock m - 127 + i + l, one clock later for a lane-1 peak. A pair
therefore occupies lane clocks m - 127 + i0 to m - 127 + i1 + l, and it is free for a new
peak when its last occupied lane clock is below the new peak's m - 127 + i0 and its last peak
was due at least 23 clocks earlier. For lane-0 peaks this is the normal-mode rule.

Both halves latch the bank and its length when the pair takes the peak, so a bank switch
never splits a wide pulse over two banks. Each half holds that bank busy in its own pulse
store until its own generator has played its last index.

Wide pulse
~~~~~~~~~~

A wide pulse U has up to 509 complex taps U[0] to U[508] at the wide rate, centred on U[254].
Software splits it into the two halves' banks at the same row positions: bank index i of the
lead holds U[2i] (i = 0 to 254), and bank index i of the partner holds U[2i + 1] (i = 0 to
253), with partner index 254 zero. Both halves play indices 127 - L to 127 + L of their own
bank, so the pulse played is U[254 - 2L] to U[255 + 2L]. A pulse windowed to the 4L + 1 taps
around its centre has U[255 + 2L] = 0.

Tap placement
~~~~~~~~~~~~~

Tap u of the pulse for the peak at wide sample w lands on wide sample w - 254 + u, with the
contribution of normal mode, ``round(c * U[u], 15)`` per rail. In lane clocks this gives:

==========  ==========================  ================  ===============================
peak        half and bank index i       tap               lands on
==========  ==========================  ================  ===============================
w = 2m      lead, index i               u = 2i            lane 0, clock m - 127 + i
w = 2m      partner, index i            u = 2i + 1        lane 1, clock m - 127 + i
w = 2m + 1  lead, index i               u = 2i            lane 1, clock m - 127 + i
w = 2m + 1  partner, index i            u = 2i + 1        lane 0, clock m - 126 + i
==========  ==========================  ================  ===============================

For example, take L = 127 and a peak at wide sample w = 2001, so m = 1000 and l = 1. The
lead's index 127 (U[254], the centre) lands on lane 1 of clock 1000, which is w itself. The
partner's index 126 (U[253]) lands on lane 0 of clock 1000 (wide sample 2000) and its index
127 (U[255]) on lane 0 of clock 1001 (wide sample 2002). The lead starts with index 0 (U[0])
on lane 1 of clock 873 (wide sample 1747) and the partner with index 0 (U[1]) on lane 0 of
clock 874 (wide sample 1748). So the partner plays every index one clock after the lead, and
the pair occupies lane clocks 873 to 1128. For a peak at w = 2000 both halves would play
index i in clock 873 + i, the lead on lane 0 and the partner on lane 1.

Output and steering
~~~~~~~~~~~~~~~~~~~

A generator's output goes to its own half's lane for a lane-0 peak and to the other half's
lane for a lane-1 peak. The output of lane l in clock m is

``y = sat16(x[2m + l] - sum of the contributions that land on wide sample 2m + l)``

for each rail, summed over the generators of both halves.

Clipper
~~~~~~~

Each half clips its own lane with the lead's clipper settings, exactly as in normal mode, and
raises its own clip event for its own lane.

Events
~~~~~~

Both halves see every miss of a wide stage, and only the lead raises it, in the clock after
the miss (the peak at sample n that is due in its decision clock misses with its event 33
clocks after the sample entered the stage, as in normal mode). The partner raises misses only
for peaks decided in normal mode, so every miss event of the partner belongs to the
partner's own counter. A clip event is raised in the clock in which the clipped sample leaves
the clipper. Next to it, each CFR drives ``clip_wide``, the ``wide`` bit under which that
sample was processed, so the configuration unit adds a partner's clip to the lead's counter
exactly when ``clip_wide`` is set, even when pulse tails of the old mode are clipped after a
mode change. A clock with clips on both lanes counts two clips, and every miss counts once.

Mode changes and banks
~~~~~~~~~~~~~~~~~~~~~~

Each half's pulse store is written only by imports to its own chain, so software writes the
even taps of a wide pulse to the lead and the odd taps to the partner. The CFR does not check
that the two halves of a bank hold the halves of the same pulse, and the configuration unit
keeps a bank out of use until both halves have been imported. The bank switch rule of normal
mode holds in each half.

The configuration unit accepts a change of ``wide`` only while both chains of the pair are
disabled and stay disabled, and it keeps markers at least 699 clocks apart. A pulse affects
samples up to 127 after its peak in normal mode and up to 128 lane clocks in wide mode, and a
peak leaves the queue at most 152 clocks after its sample entered, so every pulse and queued
peak of the old mode has ended before the first sample of the new mode enters, and the
disabled chains present zero samples, which are never peaks. The stage asserts that no
pulse is playing and no peak is queued when a marker changes ``wide``.

Link
~~~~

Each stage sends the other half the values below, all from registers, and takes the other
half's values into registers as they arrive, so the wire between two chains has a whole
clock. The top connects the lead's ``link_out`` to the partner's ``link_in`` and back, with no
logic between.

===========  =====  ==========================================================================
field        bits   content
===========  =====  ==========================================================================
``power``    32     power of the stage's own input sample, 2 clocks after the sample entered
``scale``    32     cancellation amplitude of its own input sample, 31 clocks after it entered
``cross_i``  21     sum of its generators whose output goes to the other lane (I rail)
``cross_q``  21     the same for the Q rail
``alloc``    8      its generator allocation of the previous clock, for the lockstep check
===========  =====  ==========================================================================

Half-band filter and predistorter
---------------------------------

In wide mode the half-band filters and predistorters of the two halves work on one stream.
Each half keeps its own filter, magnitude units, branches and LUTs, and computes two of the
four output samples of a clock: the lead samples i = 0 and 1, the partner samples i = 2 and
3. What a sample needs from the other lane reaches it over a link of registered samples
between the halves. Both halves have the same pipeline, so the filter keeps its depth of
LatHb = 16 clocks and the predistorter its LatDpd = 32 clocks in both modes, and the two
halves of a wide chain run in lockstep. No multiplier is added: each half still has five
multiplies per rail in the filter, two magnitude units and the branch multiplies of its own
two samples.

Streams of a wide chain
~~~~~~~~~~~~~~~~~~~~~~~

Both halves take a composite sample in every clock, and clock m below is the clock in which
composite clock m of Sample numbering reaches them. The streams are defined by clock and
half, whatever mode applied when the samples were taken:

* ``s[2m + l]`` is the sample at the composite input of half l in clock m, where l = 0 is the
  lead and l = 1 the partner.
* ``z[4m + i]`` is filter output i of clock m: ``s0`` and ``s1`` of the lead's filter output
  for i = 0 and 1, ``s0`` and ``s1`` of the partner's for i = 2 and 3.

Every sample before reset is zero. Because the streams do not depend on the mode, a model
needs no special case at a change of ``wide`` (see Configuration and mode changes below).

Half-band filter
~~~~~~~~~~~~~~~~

The filter of the wide chain is the normal filter of Half-band interpolation in the transmit
path, run on the wide stream with the same 19 taps g[0..18]. For each rail and every wide
composite index w,

``z[2w] = sat16(round(sum over t = 0..9 of g[2t] * s[w - t], 15))``

``z[2w + 1] = s[w - 4]``

The four output samples of clock m are therefore:

===  ===========  ==================================================  =========  ========
i    sample       value                                               half       port
===  ===========  ==================================================  =========  ========
0    z[4m]        filter with newest input s[2m]                      lead       ``s0``
1    z[4m + 1]    s[2m - 4], lane 0 of clock m - 2                    lead       ``s1``
2    z[4m + 2]    filter with newest input s[2m + 1]                  partner    ``s0``
3    z[4m + 3]    s[2m - 3], lane 1 of clock m - 2                    partner    ``s1``
===  ===========  ==================================================  =========  ========

For example, the lead's filter in clock m reads lane 0 of clocks m down to m - 4 and lane 1
of clocks m - 1 down to m - 5, and the partner's reads both lanes of clocks m down to m - 4.
Relative to its input rate the response is that of the normal filter, so the filter that
passes the 200 MHz bandwidth in normal mode passes 400 MHz in wide mode, with the same ripple
and image rejection.

Each half raises its own ``hb_sat_event`` for its filtered sample, the lead for v = 4m and the
partner for v = 4m + 2, in the clock in which that sample leaves the filter, as in normal
mode.

Predistorter
~~~~~~~~~~~~

The actuator formulas of Predistorter in the transmit path apply to the wide stream z[v]
with the sample index j replaced by v: the magnitude m[v] and LUT address come from z[v],
and branch b multiplies ``x = z[v - d_b]`` by the gain interpolated at the address of
``m[v - e_b]``. The delays d_b and e_b (0 to 3, ``cross_d`` and ``cross_e`` for branches 4 to
7) count wide samples. The branch product, the branch enables, the rounded sum, the
saturation and the identity predistorter are unchanged. Each half computes y[v] for its own
two samples, which leave on its ``pair`` port as ``s0`` and ``s1``: the lead y[4m] and
y[4m + 1], the partner y[4m + 2] and y[4m + 3].

The samples that each output can reach are:

==========  =========  =====================================================================
output      half       z[v], z[v - 1], z[v - 2], z[v - 3] are
==========  =========  =====================================================================
y[4m]       lead       lead ``s0`` of m, partner ``s1`` and ``s0`` of m - 1, lead ``s1`` of m - 1
y[4m + 1]   lead       lead ``s1`` and ``s0`` of m, partner ``s1`` and ``s0`` of m - 1
y[4m + 2]   partner    partner ``s0`` of m, lead ``s1`` and ``s0`` of m, partner ``s1`` of m - 1
y[4m + 3]   partner    partner ``s1`` and ``s0`` of m, lead ``s1`` and ``s0`` of m
==========  =========  =====================================================================

The magnitudes follow the same table. For example, with branch 4 enabled, ``cross_d[0]`` = 3
and ``cross_e[0]`` = 1, the partner's y[4m + 2] multiplies its own ``s1`` of clock m - 1 by the
gain addressed by the magnitude of the lead's ``s1`` of clock m.

With ``bypass`` set, y[v] = z[v] at the same latency. Each half adds its own saturated
samples (0 to 2) to its ``dpd_sat_event``, and the configuration unit adds the partner's
count into the lead's counters. Neither unit raises an event around a change of ``wide``,
because the samples there are zero (see Configuration and mode changes), so it does not matter
at which clock the counting switches for these two events.

Banks and LUT writes
~~~~~~~~~~~~~~~~~~~~

Both halves of a wide chain hold the same LUT contents and use the same bank for clock m, for
every branch and all four samples. The bank of a clock follows the normal rules: the
``lut_bank`` field loaded with the marker, or while the coefficient manager owns the select,
its ``lut_bank_sel`` two clocks after the inputs. Both halves get the marker in the same clock
and the same ``chain_cfg``, and in every clock in which the pair is wide in the committed
configuration the top drives the partner's ``lut_bank_own`` and ``lut_bank_sel`` with the
lead's. A bank swap therefore takes effect at the same clock m in both halves.

The top delivers every LUT write of the wide chain, from the coefficient manager or an
import, to both halves. Both halves see the same ``lut_wr``. The valid into each half is the
source's valid and the other half's ``lut_wr_ready``, and the source sees the AND of the two
readies. A half takes a write in a clock in which its valid and its ready are high, so the
two halves take each write in the same clock, and it lands in both one clock later. Writes
take effect in order, as in normal mode.

Each half computes ``lut_wr_ready`` from its own state by the rule of Predistorter in the
transmit path: low in reset and while the written bank is selected, may be selected by a
marker in the filter, is the owned select or one of its two delayed copies, or is carried by
any pair in the half's pipeline. A write is taken only while both halves are ready, so it
never changes a bank that a sample in flight in either half uses. In wide mode the two readies
are equal from LatHb + LatDpd clocks after the marker that set ``wide`` entered the filter. Before then the
partner's pipeline still holds pairs of its old mode, and its ready can be low while the
lead's is high, which only delays the write.

Configuration and mode changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both units take ``chain_cfg.wide`` with the marker, as the actuator takes its ``dpd`` slice:
the filter when the marker enters it, the actuator when the marker leaves the filter. The
samples of clock m0, the marker's clock, and every later clock use the new mode, and the
earlier clocks the old one. In wide mode both halves work from the lead's ``dpd`` slice,
because the partner's ``chain_cfg`` equals the lead's.

Neither unit clears its history at a change of ``wide``. The first outputs of the new mode
read samples of the old mode through the stream definitions above, up to five clocks back in
the filter and one clock back in the actuator. In the block these samples are zero: a change
of ``wide`` is committed only while both chains have been disabled for a whole configuration,
so their carriers have contributed nothing to the composite stream for hundreds of clocks
before the marker reaches the filter.

Reference tap
~~~~~~~~~~~~~

``ref_pair`` is the half's filter output with its marker, LatHb clocks after the composite
sample, in both modes. In wide mode the lead's carries z[4m] and z[4m + 1] and the partner's
z[4m + 2] and z[4m + 3]. A reference writer that takes all four samples of a wide chain is
later work, and the predistorter does not merge the two taps.

Link between the halves
~~~~~~~~~~~~~~~~~~~~~~~

Each half drives ``link_out`` toward the other half and receives ``link_in`` from it. Every
field of ``link_out`` is a flop output with no combinational path from any input, so the
wire between two chains has a whole clock and the halves form no loop. The ``sample`` and
``env`` fields leave one clock ahead of the half's own use of them, and the receiving half
registers them on arrival, where they stand beside its own values of the same clock m. The
``composite`` field is the half's input sample registered once, and the receiving filter pads
it by one clock less than its own input.

===============  ================  ==========================================================
field            type              content
===============  ================  ==========================================================
``composite``    ``mtp_iq_t``      the half's composite input sample, one clock after its port
``sample``       ``mtp_pair_t``    the half's filter output pair, one clock before the
                                   actuator's sample window takes it
``env``          2 LUT addresses   index and fraction of the magnitudes of ``s0`` and ``s1``,
                                   one clock before the envelope window takes them
===============  ================  ==========================================================

The link runs in both modes, and a half in normal mode ignores ``link_in``.

Ports
~~~~~

==================  ===========  =============================================================
port                direction    description
==================  ===========  =============================================================
``Partner``         parameter    1 in chain 2k + 1, 0 otherwise
``link_out``        output       ``mtp_dpd_link_t`` toward the other half of the pair
``link_in``         input        ``mtp_dpd_link_t`` from the other half, ``'0`` on a chain
                                 with no partner
==================  ===========  =============================================================

The top connects ``link_out`` of chain 2k to ``link_in`` of chain 2k + 1 and back. A chain with
no partner (the one-chain build, or the last chain of a build with an odd chain count) has
``link_in`` tied to ``'0`` and never sees ``wide`` set. Both halves must leave reset in the same
clock, which the reset tree gives every chain leaf.

Output stage
------------

A wide chain has one ramp gain and one fault latch, both in the lead's output stage and
driven by the lead's PA pins. Each half scales its own two samples of a clock by the output
gain, exactly as in normal mode, and both halves apply the lead's ramp gain to their samples
of the same clock. The lead's detectors look at all four samples of a clock. The partner
drives its PA pins inactive, ignores its own ``pa_fault`` pin and only passes its sample
powers to the lead. Everything in the Output stage section of the transmit chapter holds for
the wide chain, with the changes given here. In particular the clocks at which a cause sets
the latch and the latch moves the ramp are the same in both modes, so a fault takes the
same number of clocks to reach zero output and twice as many samples.

Both halves process their pairs under the lead's configuration (the partner's
``chain_cfg`` equals the lead's), so G, ``ramp_step``, ``protect_enable``, the thresholds,
``avg_window_log2`` and the chain enable are the same in both halves for every clock. Clocks
t are numbered from reset as in normal mode, and t is always the clock in which the pair
concerned is at the DAC port. A half *is wide in clock t* when the pair at its DAC port in
clock t was processed under a configuration with ``wide`` set. Because the commit marker
enters both halves in the same clock and both have the same depth, the lead and the partner
are wide in the same clocks.

Samples and gain
~~~~~~~~~~~~~~~~

In clock t the lead's DAC port carries wide samples 4m and 4m + 1 and the partner's DAC
port carries 4m + 2 and 4m + 3 of the same wide clock m (section Sample numbering). Each half
computes ``y1 = sat16(round(x * G, 14))`` for its own two samples, and every one of the four
samples of clock t leaves as

``y = round(y1 * R(t), 14)``

where R(t) is the lead's ramp gain of clock t, computed by the rule of normal mode from the
lead's enable, ``ramp_step`` and latch:

* ``R(t) = 0`` when the chain is disabled for the pair at the DAC port in clock t,
* ``R(t) = max(R(t-1) - 4096, 0)`` when F(t) = L(t - 3) is set,
* ``R(t) = 16384`` when F(t) is clear and ``ramp_step`` is 0,
* ``R(t) = min(R(t-1) + ramp_step, 16384)`` otherwise,

with R(-1) = 0 and L the lead's latch. All four samples of a clock therefore always carry
the same ramp gain.

Each half reports the number of its DAC port's samples that saturate, as in normal mode.
The configuration unit adds the partner's number into the lead's counter, so the wide chain's
count covers all four samples.

PA pins
~~~~~~~

==============  ==================================  ==========================================
pin             lead                                partner, in every clock in which it is wide
==============  ==================================  ==========================================
``pa_ramp``     R(t)                                0
``pa_en``       high when enabled and R(t) > 0      low
``pa_fault``    a cause of the wide chain's latch   ignored
==============  ==================================  ==========================================

The PA of a wide chain is therefore driven from the lead's pins, and nothing changes at the
top level: every chain keeps its own pins.

Detectors
~~~~~~~~~

The lead computes the sample power ``p = y1_I^2 + y1_Q^2`` of each of the four samples of
clock t, two of them from the partner's y1. Each is at most 2^31.

Peak detector
    The pair at the DAC port in clock t has a peak event when ``protect_enable`` is set and
    any of the four samples has ``p > peak_threshold``.

Average detector
    Blocks end at the same clocks as in normal mode, when ``t mod 2^W = 2^W - 1``, with W the
    ``avg_window_log2`` of the pair at the DAC port in clock t. A block is 2^W clocks long,
    which is 2^(W+2) samples in wide mode and 2^(W+1) samples in normal mode. The block sum
    S adds p of the lead's two samples of every clock of the block, and p of the partner's
    two samples of every such clock in which the lead is wide. A block is at most 32,768
    clocks long (section Output stage of the transmit chapter), so S is at most 2^48, and it
    is kept exactly (49 bits) with no wrap or saturation. The block has an average event
    when ``protect_enable`` is set and ``(S >> n) > avg_threshold``, with n = W + 2 if the
    lead is wide in the clock that ends the block and n = W + 1 otherwise.
    ``protect_enable``, W and ``avg_threshold`` are those of the pair at the DAC port in the
    clock that ends the block. While W and ``wide`` are constant, S >> n is the
    mean sample power of the block rounded down.

The partner's own detectors keep running while it is wide. They follow the normal-mode
rules on the partner's two samples, with n = W + 1, and their events are dropped because a
wide partner has no causes (see Fault latch and clear). The partner's block sum therefore
runs on across a change of mode exactly as a normal chain's does.

A commit that changes ``wide`` is only accepted while both chains are disabled (section
Configuration). The markers that disable the pair, change its mode and enable it again reach
the output stage at least 699 clocks apart, and the output is zero between the first and the
last. A long block can still span the change. It is summed and shifted by the rule above,
although its result is then not a mean. When the pair leaves wide mode, the lead shifts by
W + 1 a block whose older clocks added four samples, so the result reads high and the
detector stays conservative. When the pair enters wide mode, the lead shifts by W + 2 a
block whose older clocks added only two samples, so the result reads low. For example, a
W = 15 block with 20,000 normal clocks at sample power P, then 1,398 clocks of zero and
11,370 wide clocks at P gives ``S >> 17`` of about 0.65 P, while the power over the time of
the block is about 0.96 P. Software that relies on the average detector across a change of
mode should give W a value of 9 or less (512 clocks) in the commits that disable the pair
and change its mode. A block then ends in each of the two gaps, so every block holds the
powers of one mode only and is shifted by the rule of that mode.

Fault latch and clear
~~~~~~~~~~~~~~~~~~~~~

The lead's latch L follows the normal-mode rules, with the lead's clear pulse, and its causes
in clock t are:

* pin: the lead's ``pa_fault`` pin, through the lead's synchronizer, as in normal mode;
* peak: a peak event (over the four samples) of the pair at the DAC port in clock t;
* average: an average event (over the four samples) of the block that ends in clock t - 1.

These are the clocks of normal mode. ``PA_STATUS``, ``PA_CLEAR`` and the ``PA_FAULT``
interrupt of the lead act on L at the clocks given in the interface document, section PA
control.

In every clock in which the partner is wide, its three causes are zero. Its pin, its own
samples and its own detectors therefore never set its latch. The partner's latch keeps the
state that it had when the pair became wide, still clears on the partner's own
``PA_CLEAR`` and shows in the partner's ``PA_STATUS``, and it raises no interrupt, because
no cause can set it. The latch has no effect on any output while the partner is wide. The
partner's ``PA_STATUS`` reads its latch and its three cause bits as in normal mode, so the
PIN bit keeps its state from before the pair became wide (or reads 0 after a clear) and
never follows the ignored pin. Software should clear a fault of either chain before it sets
``wide``, so that both chains start clean when the pair goes back to normal mode.

Fault timing
~~~~~~~~~~~~

The clocks below hold in both modes. A cause in clock t sets L(t + 1), and the ramp falls
from clock t + 4. Starting from R = 16384, every sample at the DAC ports in a clock is
scaled by that clock's R:

====================  =====
clock                 R
====================  =====
t to t + 3            16384
t + 4                 12288
t + 5                 8192
t + 6                 4096
t + 7 and later       0
====================  =====

A clock carries two samples in normal mode and four in wide mode, so the fall takes 8 or 16
samples. Counted from the pin changing or from the over-power sample leaving the
predistorter, the output is zero after:

=========================================  ===========  ===========  ========  ========
cause                                      cause clock  first zero   clocks    samples,
                                                        output                 wide
=========================================  ===========  ===========  ========  ========
peak event, pair at the DAC port in t0     t0           t0 + 7       15        60
average event, block ending in t0          t0 + 1       t0 + 8       16        64
pin sampled high at the edge starting s    s + 1        s + 8        9         36
=========================================  ===========  ===========  ========  ========

The over-power pair leaves the predistorter in clock t0 - 8 (LatOut is 8 in both modes).
The pin changes in clock s - 1, and a change that leaves the first synchronizer flop
undecided can be taken one edge later, which adds one clock. In wide mode the average
detector takes the whole bound of 64 samples.

If the lead's pin is sampled high at the edge that starts clock 2000, for example, the
lead's latch is set in clock 2002, the four samples of clock 2005 leave with R = 12288, those
of clocks 2006 and 2007 with 8192 and 4096, and from clock 2008 all four samples are zero and
``pa_en`` of the lead is low. A pin fault on the partner does
nothing at any clock.

A cleared latch lets the ramp rise again three clocks after L clears, at ``ramp_step`` per
clock for all four samples, exactly as in normal mode.

Link between the halves
~~~~~~~~~~~~~~~~~~~~~~~

Each output stage sends a link word to the other half of its pair. It comes from flops, and
the receiving half takes it into a flop through one select at most, so the wire between the
chains has a whole clock. The top level connects chain 2k's ``link_out`` to chain 2k + 1's
``link_in`` and back, and ties ``link_in`` to zero for a chain with no pair (the chain of the
one-chain build, or a last chain 2k with no chain 2k + 1).

=========  =====  ==================================================================
field      bits   content
=========  =====  ==================================================================
``ramp``   15     the sender's ramp state, which is R of the pair three clocks
                  from the DAC port; the partner loads the lead's into its gain
                  register in the same clock in which the lead loads its own
``power``  2x32   the sender's two sample powers; the lead registers the partner's
                  in the same clock in which it adds its own two
=========  =====  ==================================================================

Normal mode uses the same pipeline with the partner's powers taken as zero, so the fault
clocks above are the same in both modes. The link words are ignored while a half is not
wide.

Both output stages leave reset together with the rest of the block. A lead held in reset
alone would send a ramp of zero, so the partner's output would be zero, and a partner held
in reset alone would send powers of zero.

Configuration unit
------------------

The configuration unit keeps one ``wide`` bit per pair in the shadow, pending and committed
configuration, like every other field, and turns it into three things: the slice each half
of a wide pair sees in ``cfg``, the checks that keep a mode change away from live state, and
the bookkeeping that makes a wide chain look like one chain to software. Pair k exists when
chains 2k and 2k + 1 are both below ``NumChains``, so the four-chain build has pairs 0 and
1, the two- and three-chain builds have pair 0 and the one-chain build has none.

Registers
~~~~~~~~~

Two registers are added. Both are shadow registers, written at any time and committed with
the rest of the shadow.

======================  =======  ==========  ======  =====  ===========================================
Register                Address  Field       Bits    Reset  Description
======================  =======  ==========  ======  =====  ===========================================
PAIR_CTRL               0x2020   WIDE        1:0     0      Bit k set makes pair k one wide chain led
                                                            by chain 2k
CH_CFR_PULSE            0x1044   HALF0       6:0     127    Half length of the pulses of bank 0
(stride 0x100)                   HALF1       14:8    127    Half length of the pulses of bank 1
======================  =======  ==========  ======  =====  ===========================================

A bit of PAIR_CTRL.WIDE for a pair that does not exist reads 0 and ignores writes, so the
one-chain build reads PAIR_CTRL as 0. A write of bit k sets the ``wide`` field of both chains
2k and 2k + 1 in the shadow, so the two fields of a pair are always equal in every copy.
CH_CFR_PULSE holds ``cfr.pulse_half[b]`` of the chain. Its meaning is given in the CFR
section. The configuration unit does not check its value, and a change of it counts as a
change of the chain's CFR fields for ``tx_change``.

Two existing registers get new values:

======================  ===========  =============================================================
Register                Field        Change
======================  ===========  =============================================================
COMMIT_STATUS           REASON       Bits 6:4 as before. New value 4: a change of a pair's
                                     ``wide`` bit is refused. New value 5: a wide lead has
                                     ``adapt.enable`` set.
COMMIT_STATUS           MODE_CAUSE   New field, bits 16:12, why the last mode change was refused
                                     (see below). It reads 0 unless REASON reads 4.
IMP_STATUS              REASON       Bits 6:4 as before. New value 4: a LUT or coefficient import
                                     addressed to the partner of a wide pair, or to a chain
                                     whose pair changes mode
======================  ===========  =============================================================

BANK_VALID keeps its layout: pulse bank b of chain c is bit 2c + b and LUT bank b of chain c
is bit 8 + 2c + b.

The partner in ``cfg``
~~~~~~~~~~~~~~~~~~~~~~

The three copies hold each chain's own fields, and the chain registers of a partner read back
exactly what software wrote. Only the output ``cfg`` differs. When the committed ``wide`` bit
of pair k is set, ``cfg.chain[2k + 1]`` equals ``cfg.chain[2k]`` field by field, ``wide``
included, so every unit of the partner loads the lead's slice at the marker. This is the
*effective slice* of the partner. In every other case a chain's effective slice is its own.

The rules below speak of effective slices. For a struct S (the snapshot of a commit, the
pending struct or the committed struct) the effective slice of chain 2k + 1 is
S.chain[2k] when S has pair k wide, and S.chain[2k + 1] otherwise.

``adapt_enable`` is 0 for the partner of a pair that is wide in ``cfg``, so the coefficient
manager and the scheduler never see the partner adapting, and the manager never owns or
writes back the partner's bank. REASON 5 keeps the lead from adapting as well, so a wide
chain runs with an imported LUT or in bypass. ``tx_change`` of the partner compares
effective slices.

Mode change
~~~~~~~~~~~

A commit *changes the mode* of pair k when the snapshot's ``wide`` bit of pair k differs from
the committed one. Capture and adaptation of a wide chain are not part of this release, so
the lead of a wide pair may not have ``adapt.enable`` set. A commit is checked against the
state of its access cycle w in this order:

====== ====================== ===============================================================
REASON Name                   Condition in cycle w
====== ====================== ===============================================================
1      Pending occupied       PENDING reads 1.
4      Mode change refused    The commit changes the mode of a pair, and a chain of that pair
                              has any of the causes below.
5      Wide lead adapts       The snapshot has pair k wide and ``adapt.enable`` set in chain
                              2k's own slice, whatever its ``enable``. CHAIN is 2k, for the
                              lowest such pair.
2, 3   Invalid bank           As in normal mode, checked on effective slices.
====== ====================== ===============================================================

REASON 5 covers both a commit that sets ``wide`` while the lead has ``adapt.enable`` set and
one that sets ``adapt.enable`` on the lead of a pair that stays wide. The partner's own
``adapt.enable`` is not checked, because it is never used while the pair is wide.

A chain of the pair has a *cause* when one of these holds in cycle w. Each has one bit in
COMMIT_STATUS.MODE_CAUSE.

====  =========  ==========================================================================
Bit   Name       Condition for chain c
====  =========  ==========================================================================
12    ENABLE     ``enable`` of c's effective slice is set in the committed struct or in the
                 snapshot.
13    JOB        The scheduler has a job of c in flight (from its capture start to the
                 manager's job end, the queued job included), the manager runs a job of c
                 (``job_busy`` with ``job_chain`` = c), or the manager owns c's LUT bank
                 select (``lut_bank_own``).
14    CAPTURE    A capture of c runs on the observation path: CAP_STATUS.BUSY reads 1 and
                 the last capture start accepted while CAP_STATUS.BUSY read 0 named c, or
                 ``cmd.cap_start`` is high in cycle w and names c. Scheduler and software
                 captures count alike.
15    TRIAL      The manager shows an update of c under trial (CH_ADAPT_STATUS.TRIAL).
16    IMPORT     IMP_STATUS.BUSY reads 1 and the import in flight names c, whatever its
                 target.
====  =========  ==========================================================================

The pairs are checked from pair 0 up, and within a pair the lead first. COMMIT_STATUS.CHAIN
gives the first chain with a cause and MODE_CAUSE that chain's causes, all of them. An
accepted commit, and a commit refused with another reason, set MODE_CAUSE to 0.

Because ENABLE looks at the effective slices of both copies, a chain that is enabled in the
committed struct blocks the change even if the commit disables it. Software first commits
the pair disabled, then commits the mode change with the pair still disabled, then enables
the new chain in a third commit. A chain that software has just disabled can still show JOB
or TRIAL for a few cycles while the manager gives up its bank (the trial is rolled back one
cycle after ``adapt_enable`` falls and the ownership ends a cycle later), and a job whose
capture ran before the disable stays in flight until the manager ends it with an abort.
Software polls COMMIT_STATUS or waits for ADAPT_STATUS.BUSY and CAP_STATUS.BUSY to clear.

An accepted mode change acts in the cycle after w, long before its marker:

- every pulse bank and every LUT bank of both chains of the pair reads invalid in BANK_VALID
  from cycle w + 1, in both directions of the change;
- ``coef_clear`` of both chains is high in cycle w + 1 for one cycle. The coefficient manager
  then drops both chains' baselines (flag, sums, count and mean), any measurement, trial and
  hold, sets their active and last good banks and their last good set pointer to 0, and
  rewrites both coefficient sets of both chains to the identity (coefficient 0 is 1.0, all
  others 0), as after reset. Each chain has 32 words per set (24 coefficients and 8 unused),
  written in both sets at once, one word a clock after one clock to start the chain, so the
  rewrite takes 66 clocks for a pair when no engine write of another chain comes between. An
  engine write takes the store's write port first and delays the rewrite by one clock. A
  coefficient import of any chain waits while the rewrite runs, so ``coef_wr_ready`` of the
  manager is low from cycle w + 2 for 33 clocks per chain. Reject counts, the freeze,
  the job counters and the last NMSE are kept.

The new mode therefore starts with CFR stages that must stay off (REASON 2) and a
predistorter that must stay bypassed (REASON 3) until software imports new banks. The last
good bank of a chain that starts to adapt is checked as in normal mode.

Between w and the marker the pending struct holds the change. Imports of pulse banks are
accepted as usual and a bank they complete reads valid, because its contents were written for
the new mode. LUT and coefficient imports to either chain of the pair are refused with IMP
REASON 4 while the pending struct is occupied with a mode change of the pair, so no LUT import
is split between the routing of the two modes.

Why no sample of the new mode meets the old one
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let marker A be the commit that disables the pair, marker B the mode change and marker C the
commit that enables the new chain. The rules above put at least one marker between each two
of them, and markers are at least 699 clocks apart, so B is at least 699 clocks after A and C
at least 699 clocks after B. Every unit sees the markers at fixed offsets from the carrier
ports, so these spacings hold at every unit's input. Counted in clocks of one lane, which
advance one sample per clock in both modes, the output of each unit depends on these spans of
its input:

===================  ===================================================  ============
unit                 history                                              clocks
===================  ===================================================  ============
DUC                  an inactive carrier contributes zero, whatever its   0
                     filter holds
CFR stage            peak window up to 7 samples, and a pulse reaching    135
                     127 clocks from its peak, one more on the partner
                     for a lane-1 peak
CFR, three stages                                                         405
clipper              none                                                 0
half-band filter     19 taps at the output rate, 10 input samples         10
predistorter         memory and cross-term delays up to 3 output          2
                     samples
output stage ramp    R is 0 while the chain is disabled                   0
total                                                                     417
===================  ===================================================  ============

From marker A on, the DUC of both halves feeds zeros (a disabled chain has no active
carrier), and a unit whose input has been zero for longer than its span holds only values
computed from zeros, which are zero in both modes. 417 clocks is less than 699, so at marker B
every history of both halves (DUC filter, peak window, pulse generators and the peak queue,
half-band and predistorter history, output ramp) holds zeros, and the new layout of that
history, interleaved or not, reads zeros too. The DUC filter holds 18 carrier samples (54
clocks), which are zero from A on because an inactive carrier takes x = 0. Marker C, which
brings the first carrier samples of the new mode, comes at least 1,398 clocks after the last
old sample, and it also restarts the NCO of every carrier it makes active.

Two pieces of output stage state are not histories of samples and do cross the change: the
PA fault latch, which is sticky until PA_CLEAR by design, and the block sum of the average
power detector. A block of 2^W clocks with W at most 10 (1,024 clocks) ends inside the gap of
at least 1,398 clocks of zero output, so it holds no old power. With W of 11 or more the block
that spans the gap adds the power of the last old pairs to the first new ones, and the
output stage section defines how that block is scaled. When leaving wide mode the mixed
block overstates the mean power, and when entering it the mixed block can understate it,
because the scaling of the new mode is applied to the clocks of the old one.

Bank ownership in wide mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pair is *wide for imports* when its ``wide`` bit is set in the committed struct or in the
occupied pending struct. An IMP_START write is checked in this order:

====== ====================== =============================================================
REASON Name                   Condition in cycle w
====== ====================== =============================================================
3      Bad target or chain    As in normal mode.
1      Import in flight       As in normal mode.
4      Wide partner           The target is a LUT bank or the coefficients, and the chain is
                              the partner of a pair that is wide for imports, or the pending
                              struct is occupied and changes the mode of the chain's pair.
2      Bank selected          As in normal mode, with the checks below for a partner.
====== ====================== =============================================================

Pulse imports go to each half's own banks in both modes. Software splits a wide pulse into
its even taps, imported to the lead, and its odd taps, imported to the partner, with the
same bank index. LUT and coefficient imports of a wide chain are addressed to the lead, and
the top level writes the LUT entries into both halves.

A wide pulse bank must never go on air with its two halves from different pulses. While a
pair is wide for imports, an accepted pulse import into bank b of one half also makes bank b
of the other half invalid if bank b was valid in both halves. Each half's bank then reads
valid again at its own ``imp_done``, so bank b reads valid in both halves, and can be
selected with CFR stages on, only once both halves have been imported since it last read
valid in both. For example, with bank 0 valid in both halves, an import of the partner's odd
taps leaves bits 0 and 2 of BANK_VALID clear until it ends, then sets bit 2 only, and a
commit that selects pulse bank 0 with stages on is refused with REASON 2 and CHAIN 0 until
the lead's import has ended too.

Every check of a partner's bank uses the effective slices and the lead's live manager state:

- ``bank_use.pulse_selected`` and ``lut_selected`` of chain 2k + 1 are computed from the
  effective slices of the committed and the pending struct. ``lut_selected`` of a partner
  that is wide in the committed struct also has the lead's ``lut_bank_own`` and
  ``lut_bank_sel``.
- ``bank_use.pulse_draining`` and ``lut_draining`` record the banks of the effective slice
  that ``cfg`` held before the last marker.
- The partner *adapts* (REASON 2 of an import) when ``adapt.enable`` is set in its effective
  slice of the committed or the occupied pending struct, or when the manager owns the lead's
  bank select or runs a job of the lead.
- The commit check (REASONs 2 and 3) reads the partner's effective slice against the
  partner's own valid bits and imports.

While a pair is wide in the committed struct, the validity of the partner's LUT banks follows
the lead's: an accepted LUT import to the lead makes the same bank of both chains invalid,
and its ``imp_done`` makes both valid. A ``lut_write_begin`` or ``lut_write_end`` of the lead
acts on the partner's bank as well. Pulse banks keep their own validity.

Scheduler
~~~~~~~~~

The partner of a pair that is wide in ``cfg`` has ``adapt_enable`` low, so it is never
ready, due or picked, and its interval timer does not run. An ADAPT_JOB write that names the
partner of a pair that is wide in ``cfg`` gets PSLVERR and requests nothing. The lead cannot
have ``adapt.enable`` set while the pair is wide (REASON 5), so an ADAPT_JOB write for it is
accepted and dropped as for any chain that does not adapt. The scheduler therefore starts no
capture for a wide chain, and a software capture of it is for debug only.

Events and interrupts
~~~~~~~~~~~~~~~~~~~~~

While pair k counts as wide for an event, the counter of that event of chain 2k adds the
increments of both halves in a clock, and the counter of chain 2k + 1 adds nothing. A one-bit
event can therefore add 2 in one clock, and ``dpd_sat`` or ``out_sat`` up to 4. Counters
still stop at 65535. An UNDERFLOW interrupt bit of the partner is ORed into the lead's bit of
the same carrier, and the partner's bits stay clear. Each unit's section says which half
raises each event, so that no event of the wide chain is counted twice.

Events are raised by units along the pipeline, up to 680 clocks after the marker of their
samples left the configuration unit. So each event follows a mode change only once the
marker has reached the unit that raises it. With the marker in cycle t, an event of the
table below counts with the ``wide`` bits of ``cfg`` from cycle t + D on, and with the
``wide`` bits that ``cfg`` held before the marker in cycles t to t + D - 1.

=====================================  ============  ======================================
Event                                  D (clocks)    Unit input the marker has reached
=====================================  ============  ======================================
``underflow``                          0             carrier ports
``sum_sat``, ``cfr_miss[0]``           16            DUC output, CFR stage 0
``cfr_miss[1]``                        208           CFR stage 1
``cfr_miss[2]``                        400           CFR stage 2
``clip``                               592           clipper
``hb_sat``                             632           half-band filter
``dpd_sat``                            648           predistorter
``out_sat``                            680           output stage
=====================================  ============  ======================================

The markers are at least 699 clocks apart, so D never reaches the next marker. Around a
mode change every event is counted in the mode of its sample. The last samples with old
content pass each unit at most 609 clocks (417 clocks of history plus a unit depth of at
most 192) after marker A reached it, so before marker B does, and the first samples with new
content reach a unit at least 294 clocks after marker B, because marker C comes 699 clocks
after B and a pulse reaches back at most 405 clocks across the three stages.

PA_STATUS, PA_CLEAR and the PA_FAULT and FREEZE interrupt bits stay per chain. The partner is
never adapted in wide mode, so its adaptation registers keep the values left by the clear.

Examples
~~~~~~~~

Chains 0 and 1 transmit in normal mode, chain 0 adapts with an update under trial, and
software wants pair 0 wide.

1. A commit with PAIR_CTRL.WIDE = 1 and both chains still enabled is refused with REASON 4,
   CHAIN 0 and MODE_CAUSE bits ENABLE, JOB and TRIAL (chain 0 is enabled, the manager owns
   its bank and an update is under trial).
2. Software clears CH_CTRL.ENABLE of both chains and PAIR_CTRL.WIDE, and commits. This
   commit changes no mode and is accepted. Its marker is in cycle t.
3. Software sets PAIR_CTRL.WIDE again and clears CH_ADAPT_CTRL.ENABLE of chain 0 (with it
   set the commit is refused with REASON 5). A commit written in cycle t meets chain 0's
   trial, which is rolled back only at the end of cycle t, and is refused with REASON 4,
   CHAIN 0 and MODE_CAUSE bits JOB and TRIAL. Once ADAPT_STATUS.BUSY and CAP_STATUS.BUSY
   read 0 and the manager has given up the bank, a commit in cycle w meets no cause and is
   accepted. From w + 1 BANK_VALID reads 0 in bits 0 to 3 and 8 to 11, and
   CH_ADAPT_STATUS.BASELINE of chains 0 and 1 reads 0. The marker comes at least 699 clocks
   after t.
4. Software imports pulse bank 0 of chain 0 (even taps) and of chain 1 (odd taps), and LUT
   bank 0 of chain 0. BANK_VALID then reads bits 0, 2, 8 and 10 set, the last because the
   LUT import reaches the partner too. An import of LUT bank 1 of chain 1 is refused with IMP
   REASON 4.
5. Software sets CH_CTRL.ENABLE and CH_CFR_CTRL.STAGES of chain 0, with ``pulse_bank`` 0 and
   ``lut_bank`` 0, and commits. The commit checks pulse bank 0 of both chains and is accepted.
   ``cfg.chain[1]`` now equals ``cfg.chain[0]``, while CH_CTRL of chain 1 still reads 0.

Leaving wide mode is the mirror: disable chain 0 (the partner follows), commit, commit
PAIR_CTRL.WIDE = 0 with chain 1's own ENABLE clear, then import and enable each chain. A
commit that clears WIDE while chain 1's own CH_CTRL.ENABLE is 1 is refused with REASON 4,
CHAIN 1 and MODE_CAUSE ENABLE, because the snapshot's effective slice of chain 1 is then its
own.

As an event example, with pair 0 wide, take a clock in which both halves raise ``clip``, both
samples at the partner's DAC port saturate (``out_sat`` = 2) and none at the lead's. That clock
adds 2 to EVT_CLIP and 2 to EVT_OUT_SAT of chain 0, and nothing to chain 1.
