Observation path
================

The observation unit (``mtp_obs``) captures the transmit reference and the feedback of one
chain at a time into the capture memory. It drives the observation receiver's RF switch,
removes DC from the feedback, packs both streams into 256-bit words for the two writer ports
of the capture memory and screens the capture while it runs. At the end it hands the slot to
a holder and reports the screening results to the register file.

Cycles are numbered as in :doc:`capture`. A value applied to an input during cycle t is seen
by the logic in cycle t, and a register loaded at the end of cycle t shows its new value in
cycle t + 1. The operators ``>>>`` and ``sat`` follow :doc:`transmit` (section Number
formats), and ``sat14(v)`` clamps ``v`` to [-8192, 8191].

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 6 20 46

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and active-low asynchronous reset
   * - ``obs_cfg``
     - in
     - ``mtp_obs_cfg_t``
     - committed observation configuration (``cap_len`` is not used here)
   * - ``cap_start``, ``cap_chain``
     - in
     - 1, ``ChainIdxW``
     - capture command, a one-clock pulse with the chain to capture
   * - ``ref_pairs``
     - in
     - ``mtp_tx_pair_t`` per chain
     - each chain's predistorter input pair with its commit marker
   * - ``fb_data``, ``fb_valid``
     - in
     - 56, 1
     - feedback pair {Q1, I1, Q0, I0} of 14 bits, and its valid
   * - ``obs_sel``
     - out
     - ``ChainIdxW``
     - chain selected for observation
   * - ``ref_push_valid``, ``ref_push``
     - out
     - 1, ``req_t``
     - reference word to the capture memory
   * - ``fb_push_valid``, ``fb_push``
     - out
     - 1, ``req_t``
     - feedback word to the capture memory
   * - ``ref_level``, ``fb_level``
     - in
     - 3
     - writer FIFO levels of the capture memory
   * - ``alloc_valid``, ``alloc_ok``, ``alloc_slot``
     - out, in, in
     - 1, 1, ``CapSlotW``
     - slot allocation
   * - ``cap_end_valid``, ``cap_end_slot``, ``cap_end_keep``
     - out
     - 1, ``CapSlotW``, 1
     - end of the capture into a slot, kept for a holder or dropped
   * - ``eff_len``
     - in
     - ``CapLenW``
     - capture length in force in the capture memory
   * - ``cap_busy``
     - out
     - 1
     - a capture command is being served
   * - ``cap_done``, ``cap_fail``, ``cap_discard``
     - out
     - 1 each
     - outcome pulses
   * - ``cap_slot``, ``cap_sat_count``, ``cap_drop_count``
     - out
     - ``CapSlotW``, 16, 16
     - slot and screening counts, valid with an outcome pulse
   * - ``cap_ref_power``, ``cap_fb_power``, ``cap_flat``
     - out
     - 48, 48, 1
     - power sums and flatline flag, valid with an outcome pulse

``NumChains`` (1 to 4) sets the number of reference inputs. ``req_t`` is a type parameter
with default ``mtp_cap_req_t``. A ``cap_chain`` of ``NumChains`` or more selects chain 0.

Capture sequence
----------------

The unit is idle after reset, with ``obs_sel`` = 0. A ``cap_start`` in a cycle s in which
``cap_busy`` is low is accepted. A start while ``cap_busy`` is high is ignored, and the
register file shows the busy state to software. ``cap_busy`` is high from cycle s + 1 up to
and including the cycle of the final outcome pulse, so a new start can be accepted in the
next cycle.

*Chain switch and settle.* If ``cap_chain`` differs from ``obs_sel`` in cycle s, the start
switches the chain. ``obs_sel`` takes the new chain from cycle s + 1 on, the DC-removal
state is cleared, and the feedback is ignored in the ``settle`` cycles s + 1 to s + settle.
Otherwise, or when ``settle`` is 0, there is no settle time. The allocation cycle is
a = s + 1 + settle for a switch and a = s + 1 without one. ``obs_sel`` changes at no other
time, so it is stable while a capture runs.

*Allocation.* ``alloc_valid`` is high in cycle a only. If ``alloc_ok`` is low there, no slot
is free and the command ends in cycle a with ``cap_fail`` high and ``cap_done`` low. This is
the only case in which ``cap_fail`` comes without ``cap_done``, which is how software tells
a missing slot from a failed screening. Otherwise the capture takes slot ``alloc_slot`` and
the length N = 2048 << ``eff_len`` as both stand in cycle a.

*Window.* The capture holds the port values of the N/2 cycles a + 1 to a + N/2. Pair m of the
window (m = 0 to N/2 - 1) is the pair of cycle a + 1 + m, and it gives capture samples 2m
(sample 0 of the pair) and 2m + 1. Both writers use the same window.

*End.* Let f0 = a + N/2 + 16. The capture ends in the first cycle f >= f0 in which
``ref_level`` and ``fb_level`` are both 0. In that cycle ``cap_end_valid`` is high with
``cap_end_keep`` = 1, and ``cap_done`` pulses with the results. ``cap_fail`` pulses in the
same cycle if the screening failed. A failed capture is kept like a passing one, so software
can export it, and the holder must release the slot in both cases. The wait for empty
FIFOs is needed because the capture memory may still hold the last words in a writer FIFO
(see :doc:`capture`, section Writer FIFOs).

An example: with ``settle`` = 100, ``obs_sel`` = 0 and ``eff_len`` = 0, a start for chain 2
in cycle 1000 gives ``obs_sel`` = 2 from cycle 1001, allocation in cycle 1101, the window
1102 to 2125, and the end in cycle 2141 or later.

Feedback path
-------------

Each feedback pair is split into samples x0 (bits [27:0], I in [13:0]) and x1 (bits
[55:28]). Every rail is a 14-bit two's complement value.

*DC removal.* Each rail has a 31-bit signed state m that holds the DC estimate in units of
2^-16 of a 14-bit code. In every cycle t, with the samples of the pair of cycle t,

* the outputs are ``y0 = sat14(x0 - (m >>> 16))`` and ``y1 = sat14(x1 - (m >>> 16))`` when s
  is not 0, and ``y0 = x0``, ``y1 = x1`` when s is 0 (s is ``dc_shift`` as it stands in cycle
  t);
* the state is updated with u = (x0 + x1) * 2^15 to
  ``m - (m >>> s) + (u >>> s)``.

The state update is replaced as follows, in this order of precedence:

1. reset, or the accepted start of a chain switch in cycle t: m becomes 0;
2. s = 0: m becomes 0;
3. a settle cycle, or ``fb_valid`` low: m keeps its value.

The filter runs in every cycle, also between captures, so the estimate follows the selected
chain. Both samples of a pair use the same estimate, taken before the update with that pair.
As an example, with s = 4 and a constant input of 800 on one rail from a cleared state,
u = 1600 * 2^15 = 52,428,800 and m after the first pair is u >>> 4 = 3,276,800 (50 codes).
The first pair is written as 800 and the second as 750.

*Marks.* A sample is dropped when ``fb_valid`` is low in its cycle, so both samples of the
pair are dropped. A sample that is not dropped is saturated when its raw I or Q rail is
-8192 or 8191.

*Feedback word.* Each capture sample is written as 32 bits, {Q, I} with I in the low half:

.. list-table::
   :header-rows: 1

   * - Sample
     - I rail (16 bits)
     - Q rail (16 bits)
   * - normal
     - {y_I, 2'b00}
     - {y_Q, 2'b00}
   * - saturated
     - {y_I, 2'b01}
     - {y_Q, 2'b00}
   * - dropped
     - 16'h0002
     - 16'h0000

Bit 0 of the I rail marks saturation and bit 1 marks a drop. The Q rail spare bits are zero.
A saturated sample keeps its DC-removed data.

Reference path
--------------

The reference word takes the pair of chain ``obs_sel`` from ``ref_pairs`` as it is, sample 0
then sample 1, 16-bit I and Q. The commit marker bit is not written.

Words and addresses
-------------------

Each writer packs four consecutive window pairs into one 256-bit word, so word w of the
capture holds window pairs 4w to 4w + 3, that is capture samples 8w to 8w + 7, with sample
8w in bits [31:0]. Word w is pushed with address ``slot * N/8 + w`` on the reference port and
``1024 + slot * N/8 + w`` on the feedback port, with ``write`` = 1. Word w is pushed in cycle
a + 4w + 8, the same cycle on both ports, so each port pushes exactly once in every four
cycles during a capture and never outside one. The capture memory takes every push without
backpressure.

Screening
---------

The screening covers the N samples of the window.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Result
     - Definition
   * - ``cap_sat_count``
     - number of saturated samples
   * - ``cap_drop_count``
     - number of dropped samples
   * - ``cap_ref_power``
     - sum over the reference samples of I^2 + Q^2 of the 16-bit rails
   * - ``cap_fb_power``
     - sum over the feedback samples of I^2 + Q^2 of the 16-bit rails with the two spare
       bits taken as zero, that is 16 * (y_I^2 + y_Q^2), and 0 for a dropped sample
   * - ``cap_flat``
     - a run of identical feedback samples is longer than ``flat_len``

*Flatline.* Run lengths r are counted over the raw 14-bit feedback, sample by sample through
the window. A dropped sample has r = 0. Any other sample has r = r_prev + 1 when both of its
raw rails equal those of the previous sample, and r = 1 otherwise, where r_prev is the run
of the previous sample of the window and 0 for the first one. ``cap_flat`` is set when some
sample has r > ``flat_len``. At the reset value ``flat_len`` = 0 every capture with a sample
that is not dropped reports a flatline, so software must set the field before screening,
like the ratio window.

*Power ratio.* With F = ``cap_fb_power`` * 4096 and R = ``cap_ref_power``, the ratio passes
when ``ratio_lo`` * R <= F <= ``ratio_hi`` * R, where the two bounds are unsigned Q4.12.
There is no divider. The products are exact (64 bits).

*Outcome.* The capture fails when ``cap_sat_count`` > ``sat_limit``, ``cap_drop_count`` >
``drop_limit``, ``cap_flat`` is set, or the ratio does not pass. The limits reset to 0, so by
default one saturated or dropped sample fails the capture. ``flat_len``, ``sat_limit``,
``drop_limit``, ``ratio_lo`` and ``ratio_hi`` are taken as they stand in the allocation cycle
a, so a commit during the capture does not change its screening.

The counts, powers, ``cap_flat`` and ``cap_slot`` are valid in the cycle of an outcome pulse
and read 0 in every other cycle. With a missing slot they read 0 as well. In the cycle of ``cap_discard`` the counts, powers and
``cap_flat`` read 0 and ``cap_slot`` is the dropped slot.

Commit marker and retry
-----------------------

A commit marker on the reference pair of chain ``obs_sel`` in a window cycle means that the
capture would mix two configurations. If pair m of the window carries a marker, the capture
is discarded. Pushes stop after cycle a + m + 2, so word w is pushed only when 4w + 6 <= m,
and the unit waits for the first cycle d >= a + m + 3 in which both writer levels are 0. In
cycle d, ``cap_end_valid`` is high with ``cap_end_keep`` = 0, which frees the slot, and
``cap_discard`` pulses. Cycle d + 1 is a new allocation cycle, without settle or DC clear,
and the capture starts again from the allocation rule above. A discard is not a failure,
``cap_busy`` stays high and a marker on another chain has no effect. A marker in a cycle
outside a window is not checked, and a marker on the first window pair also discards the
capture.

Reset
-----

Reset returns the unit to idle, sets ``obs_sel`` to 0, clears the DC state, the screening
state and every pipeline valid, and pushes nothing. A capture that was running is lost
without a pulse. The capture memory must be reset with the unit, because a slot that the
unit had allocated is freed only by the capture memory reset.

Assertions
----------

The unit checks the following in simulation:

* each writer pushes at most once in four cycles, and only while a capture window or its
  flush is in progress;
* a marker on a window pair is followed by ``cap_discard`` and a slot end with
  ``cap_end_keep`` = 0, and ``cap_discard`` never comes with ``cap_done``;
* ``obs_sel`` is stable while ``cap_busy`` is high;
* a completed capture has pushed exactly N/8 words on each port;
* ``cap_end_valid`` is issued only when both writer levels are 0.
