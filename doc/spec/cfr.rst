Crest-factor reduction
======================

The CFR has three cascaded peak-cancellation stages followed by a hard clipper, on the
composite sample stream of one chain at one sample per clock. Each stage finds the peaks of
its input above a threshold, subtracts a scaled copy of a stored cancellation pulse centred on
each peak, and passes the result on. A peak that finds no free pulse generator is left for
the next stage. The clipper then limits whatever is left. The number formats and operators
are those of :doc:`transmit`.

Stage
-----

Stage s (0, 1 or 2) is enabled for sample n when s is below the ``stages`` field that
applies to n. No sample of a disabled stage is a peak, so once the pulses of earlier peaks
have ended, a disabled stage passes its input unchanged. The stage output keeps the index of
its input sample, and its depth is 192 clocks whether it is enabled or not.

Power and threshold
    ``p[n] = x_I[n]^2 + x_Q[n]^2`` (unsigned, up to 2^31). With T the stage's ``threshold``
    (unsigned 16 bits), sample n is above the threshold when ``p[n] > T^2``.

Peak
    With h the stage's ``win_half`` (0 to 7), sample n is a peak when it is above the
    threshold, ``p[n] > p[m]`` for every m from n - h to n - 1, and ``p[n] >= p[m]`` for every
    m from n + 1 to n + h. Of equal neighbouring maxima the earliest is the peak. Samples
    before reset count as zero. The threshold, window, enable and pulse bank are those that
    apply to sample n.

Scale
    For a peak, ``m = floor(sqrt(p[n]))`` and ``r = floor(2^31 / m)``, the shared magnitude
    and reciprocal. Then ``k = (T * r) >> 16`` and ``a = 32768 - k``, which is
    ``1 - T/|x|`` in Q0.15. The cancellation amplitude is

    ``c_I = round(x_I[n] * a, 15)``, ``c_Q = round(x_Q[n] * a, 15)``.

Pulse length
    Each bank b has a length L = ``pulse_half[b]`` (0 to 127), and a pulse from it plays the
    taps 127 - L to 127 + L, centred on the peak. The generator steps through whole rows of the
    bank, from the first index ``i0 = 8 * ((127 - L) >> 3)`` to the last index
    ``i1 = min(8 * ((127 + L) >> 3) + 7, 254)``, and plays zero for the indices outside
    127 - L to 127 + L. Index i of the pulse for the peak at n lands on sample n - 127 + i, so
    the pulse *occupies* samples n - 127 + i0 to n - 127 + i1. With L = 127 this is the whole
    pulse of 255 taps. The bank and its length are those that apply to sample n, and the
    generator keeps both until its pulse ends, even if a commit changes them meanwhile.

    For example, L = 40 gives i0 = 80 and i1 = 167, so a peak at sample 1000 occupies samples
    953 to 1040 and plays taps 87 to 167 on samples 960 to 1040.

Peak queue
    A qualified peak waits in a queue of 16 entries, first in first out, with its scale, bank
    and length, until the clock in which it takes a generator. The peak at sample n is decided
    in clock ``d = n + 32`` (sample n enters the stage in clock n) and is *due* in clock
    ``d + i0``. In each clock t:

    1. A peak decided in t joins the tail of the queue. If the queue already holds 16 peaks
       and none leaves in t, the new peak is dropped instead, as a miss.
    2. The peak at the head, which can be the one that has just joined, leaves when it is due
       in t or earlier. If it is due in t, it takes the lowest-numbered free generator, or it
       is a miss if none is free. If it was due before t, it is a miss. At most one peak
       leaves per clock.

    A generator is free for a peak when the last pulse given to it occupies no sample from the
    first sample the new pulse occupies onwards, that is, when its last occupied sample is
    below n - 127 + i0, and when that last pulse was due at least 23 clocks earlier. A
    generator holds only one pulse that waits for its first index, so the second condition
    matters only for pulses that occupy fewer than 23 samples. Peaks are due in the order of their samples as long as the length
    does not change, so a peak is late only when a commit has changed ``pulse_bank`` or
    ``pulse_half`` between two peaks that are in the queue together.

    A generator given a peak fetches its first rows during a row lead of 23 clocks after the
    due clock and then steps through its indices, one per clock, so it is held for 23 clocks
    plus the occupation. The row lead overlaps the end of its previous pulse, which is why
    the free rule above looks at occupied samples only.

    Every miss raises the stage's miss event once, in the clock after it happens. A miss in
    step 1 and one in step 2 cannot fall in the same clock, because a full queue takes a new
    peak whenever its head leaves.

    With L = 127 for the banks in use, every peak is due in the clock it is decided, the queue
    is always empty, and the stage behaves exactly as a stage without a queue whose
    generators play 255 taps: a generator is free for the peak at n when its last pulse ended
    before sample n - 127.

Generators
    Each stage has eight pulse generators, numbered 0 to 7. A generator given the peak at
    sample n plays, for each index i from i0 to i1,

    ``g_I = round(c_I * P_I[i] - c_Q * P_Q[i], 15)``

    ``g_Q = round(c_I * P_Q[i] + c_Q * P_I[i], 15)``

    on sample n - 127 + i, with P[i] taken as zero outside 127 - L to 127 + L. The taps are
    complex with 16-bit rails in Q1.15.

Output
    ``y[n] = sat16(x[n] - sum of g over the generators whose pulse covers n)``, for each rail.

A pulse that starts before a commit and ends after it is played in full. Its contribution
to samples on both sides of the commit is computed with the settings of its peak.

Clipper
-------

With ``clip_enable`` set for sample n and C its ``clip_threshold``, the clipper computes
``m = floor(sqrt(x_I^2 + x_Q^2))``. If m > C, it scales the sample to the threshold,
``a = (C * floor(2^31 / m)) >> 16`` and ``y = round(x * a, 15)`` for each rail, and raises the
chain's clip event in the clock in which the clipped sample leaves the clipper. Otherwise,
and with ``clip_enable`` clear, ``y = x``. Its depth is 40 clocks either way.

Pulse store
-----------

Each chain has two pulse banks of 255 complex taps. A bank is held as 32 rows of eight taps,
tap 8j + i of row j in bits [32i+31:32i], {Q, I} with I in the low half, and tap 255 is zero.
Every stage keeps its own copy of both banks, so an import writes all three copies of the
bank at once. A bank is written only by an import. The import table is the 32 rows in order,
1,024 bytes, and each 128-bit AXI beat carries four taps, the low half of a row first.

The pulse store takes a row write only while no generator of the chain uses the bank, no peak
in a stage's queue or peak qualifier selects it and no configuration in flight selects it,
and holds the write back otherwise. A stage holds the bank
that applies to its input busy even when the stage or the whole CFR is off. The register file
refuses an import into a bank selected by the committed or pending configuration, and a commit
that selects the bank under import, so in practice a write waits only for the pulses of a bank
that was just switched away from. The
write ready is registered, so it is low during reset and in the first cycle out of reset, and
the first row can be taken in the second cycle.

Timing
------

The contribution of index i of the pulse for the peak at sample n is subtracted in the clock
in which sample n - 127 + i leaves the stage's main delay, so every stage keeps a depth of
exactly 192 clocks. The peak qualifier needs the h samples after n and the scale takes the
magnitude and reciprocal pipelines, so a peak is decided 32 clocks after its sample enters the
stage, and a pulse that starts at index 0 reaches the output 65 clocks after that sample
entered. The miss event of a peak that is due in the clock it is decided follows 33 clocks
after its sample entered.

Pulse rows
----------

Each generator reads its pulse rows from the stage's pulse store, one row of eight taps in
every eighth clock (its read slot), and keeps up to two rows queued ahead of the row it
plays. A pulse that starts at index 0 takes row 0 from a copy that the stage keeps of row 0
of each bank, so it reads rows 1 to ``i1 >> 3``. The copy is dropped whenever the bank is
idle, because only then can an import rewrite it. When the bank that applies to the stage
input has no copy, the stage reads its row 0 into the copy through the bank's own macro,
which no generator is reading at that time, so the copy is in place long before the first
pulse from that bank is due.

A pulse that starts at index 0 therefore reads at most 31 rows in 255 clocks, or ``i1 >> 3``
rows in ``i1 + 1`` clocks, and leaves the generator's row queue at least as full as it found
it. A pulse that starts at a later index reads exactly as many rows as it occupies and plays
one row in every eight clocks, which is the rate of its read slot. Pulses back to back on
one generator therefore never empty its row queue, and the generator asserts this
(``a_row_ready``).

Pulse bank switches
-------------------

A generator keeps the bank of its pulse until the pulse ends, so the old bank stays busy
after a switch until its last pulse has ended. The stage also keeps one rule at its input,
which the configuration unit's spacing of at least 699 clocks between any two markers always
meets:

* Two commit markers that change ``pulse_bank`` must reach a stage at least 512 clocks apart.

The stage asserts it (``a_bank_switch_spacing``).
