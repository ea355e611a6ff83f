Capture memory and arbiter
==========================

The capture memory (``mtp_cap``) holds one reference capture and one feedback capture per
slot. Four requesters share it through one arbiter: the reference writer, the feedback
writer, the adaptation reader and the export reader. The memory serves exactly one word per
clock, and every grant moves one 256-bit word. The two writers cannot be refused, so each
has a small FIFO inside the unit, and the arbiter serves a writer ahead of everything else
once its FIFO gets close to full. The readers share what is left under a per-window budget
and a weighted round robin. The scheme follows the RB_lottery arbiter of "A Precise
Bandwidth Control Arbitration Algorithm for Hard Real-Time SoC Buses" (sections RB_lottery
Architecture, The Implementation and RB_lottery Algorithm Flow), with a deterministic
weighted round robin in place of the lottery.

Cycles are numbered so that a value applied to an input during cycle t is seen by the logic
in cycle t. A register loaded at the end of cycle t shows its new value in cycle t + 1.

Memory layout
-------------

The memory has 2,048 words of 256 bits. A word holds eight samples of 32 bits, each packed
{Q, I} with I in the low half. Sample 0 of a word sits in bits [31:0] and is the earliest
one, sample 7 sits in bits [255:224]. Words 0 to 1023 form the reference region and words
1024 to 2047 the feedback region. The memory is built from eight ``mtp_ram_sp`` instances of
256 words. Address bits [10:8] select the instance and bits [7:0] the word inside it, so the
reference region is instances 0 to 3 and the feedback region instances 4 to 7.

A capture of N samples fills N/8 words in each region. The length is set by ``cap_len``:

.. list-table::
   :header-rows: 1

   * - ``cap_len``
     - N (samples)
     - Slots
     - Words per slot and region
   * - 0
     - 2,048
     - 4
     - 256
   * - 1
     - 4,096
     - 2
     - 512
   * - 2 or 3
     - 8,192
     - 1
     - 1,024

Slot s of a capture of N samples occupies words s * N/8 to (s + 1) * N/8 - 1 of each region.
Sample j of the capture is in word j/8 of the slot, at position j mod 8. For example, with
N = 4,096, sample 100 of the feedback capture in slot 1 is in word 1024 + 512 + 12 = 1548,
bits [159:128].

The unit does not check addresses against slots. Every writer and reader must use addresses
of a slot it owns. The reference writer may only address the reference region and the
feedback writer only the feedback region. Both rules on the writers are asserted.

Ports
-----

``mtp_cap`` has the type parameters ``req_t`` (default ``mtp_cap_req_t``) and ``rsp_t``
(default ``mtp_cap_rsp_t``). All single-bit commands are one-clock pulses.

.. list-table::
   :header-rows: 1
   :widths: 24 6 14 56

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and active-low asynchronous reset
   * - ``arb_cfg``
     - in
     - ``mtp_arb_cfg_t``
     - window, per-requester budgets and weights, used in every cycle
   * - ``cap_len``
     - in
     - ``CapLenW``
     - requested capture length
   * - ``ref_push_valid``, ``ref_push``
     - in
     - 1, ``req_t``
     - reference writer word (``write`` = 1, full word address, data)
   * - ``fb_push_valid``, ``fb_push``
     - in
     - 1, ``req_t``
     - feedback writer word
   * - ``ref_level``, ``fb_level``
     - out
     - 3
     - number of words held in each writer FIFO
   * - ``adapt_req_valid``, ``adapt_req_ready``, ``adapt_req``
     - in, out, in
     - 1, 1, ``req_t``
     - adaptation reader request (``write`` = 0)
   * - ``adapt_rsp_valid``, ``adapt_rsp``
     - out
     - 1, ``rsp_t``
     - adaptation reader response
   * - ``exp_req_valid``, ``exp_req_ready``, ``exp_req``
     - in, out, in
     - 1, 1, ``req_t``
     - export reader request (``write`` = 0)
   * - ``exp_rsp_valid``, ``exp_rsp``
     - out
     - 1, ``rsp_t``
     - export reader response
   * - ``alloc_valid``
     - in
     - 1
     - allocate a slot for a capture
   * - ``alloc_ok``, ``alloc_slot``
     - out
     - 1, ``CapSlotW``
     - a free slot exists, and the slot an allocation takes in this cycle
   * - ``cap_end_valid``, ``cap_end_slot``, ``cap_end_keep``
     - in
     - 1, ``CapSlotW``, 1
     - the capture into a slot has ended, kept for a holder or dropped
   * - ``hold_release_valid``, ``hold_release_slot``
     - in
     - 1, ``CapSlotW``
     - the holder releases a slot
   * - ``exp_acquire_valid``, ``exp_acquire_slot``
     - in
     - 1, ``CapSlotW``
     - an export takes a slot
   * - ``exp_acquire_ok``
     - out
     - 1
     - the slot on ``exp_acquire_slot`` can be taken by an export in this cycle
   * - ``exp_release_valid``, ``exp_release_slot``
     - in
     - 1, ``CapSlotW``
     - the export releases its slot
   * - ``slot_free``
     - out
     - 4
     - free map, bit s set when slot s exists at the effective length and has no owner
   * - ``eff_len``
     - out
     - ``CapLenW``
     - effective capture length (0, 1 or 2)

Accesses and read latency
-------------------------

Requesters are numbered as in the package: reference writer 0 (``ReqRef``), feedback writer 1
(``ReqFb``), adaptation reader 2 (``ReqAdapt``) and export reader 3 (``ReqExport``). The
arbiter decides in every cycle which of them, if any, is granted. A granted writer has the
head word of its FIFO popped in that cycle. A granted reader sees ``req_ready`` high in that
cycle. ``req_ready`` depends on ``req_valid`` in the same cycle, and a reader must hold
``req_valid`` and ``req`` until it is granted.

The access itself runs two cycles later through a fixed pipeline:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - arbitration, FIFO pop or ``req_ready``, access register loaded
   * - t + 1
     - RAM instance enabled with the registered address, write performed or read started
   * - t + 2
     - read word out of the instance, selected by the registered address bits [10:8]
   * - t + 3
     - ``rsp_valid`` high on the port of the reader granted in cycle t, with the word in
       ``rsp.rdata``

A read granted in cycle t therefore has its response in cycle t + 3 exactly, on its own
port, so responses come back in request order. A reader can keep one request granted every
cycle. A read returns the word as left by every write granted in an earlier cycle. A word
that still waits in a writer FIFO is not visible to a reader. The unit never refuses or
delays a response, so a reader must always be able to take one.

Writer FIFOs
------------

Each writer pushes one word with ``push_valid``. There is no ready. A writer packs four
clocks of two samples into one word, so it pushes at most once in any four consecutive
cycles, and the unit asserts this spacing. A pushed word can be granted from the next cycle
on.

Each writer FIFO is an ``mtp_fifo`` of depth 4. The level of a writer is the FIFO count at
the start of the cycle, so it counts pushes and pops of earlier cycles only. The warning
line is one free entry. A writer is urgent in a cycle when its free space is at the warning
line or below, which is a level of 3 or 4. A writer requests the memory whenever its level is
1 or more.

We show below that the level never goes above 3, so the fourth entry is spare and a push
always finds room. A push into a full FIFO is asserted against.

A writer below the warning line waits for the round robin like a reader, and its budget
applies while it keeps pushing. Once a writer has gone four cycles without a push, its words
are the tail of a capture (or the writer is running below full rate), and its budget no longer
blocks it. The tail therefore leaves the FIFO through the round robin whatever the budget,
including a budget of 0, and a capture never hangs on its last words. The observation unit
waits until both levels read 0 before it ends a capture.

For example, take a reference writer with a budget of 0 at full rate. It is granted only
when urgent, so its level runs up to 3 between grants. After its last push in cycle t, it is
still blocked in cycles t + 1 to t + 4 (unless urgent), and from cycle t + 5 it is a
candidate of the round robin until its FIFO is empty.

Arbitration
-----------

The arbiter has the following state. All of it is reset to zero.

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - ``win_count``
     - 13
     - cycle number within the current window
   * - ``used[r]``
     - 13 each
     - grants to requester r in the current window
   * - ``credit[r]``
     - 4 each
     - round-robin credits left to requester r in the current round
   * - ``ptr``
     - 2
     - requester that has first turn in the round robin

The configuration fields are read in every cycle, so a change takes effect in the cycle it
appears. The window length is ``W = min(max(window, 256), 4096)``. The effective weight of
requester r is ``weight[r]``, or 1 where ``weight[r]`` is 0.

In every cycle t the arbiter does the following, with all state as it is at the start of
the cycle.

1. **Requests.** ``req[0]`` is ``ref_level > 0``, ``req[1]`` is ``fb_level > 0``,
   ``req[2]`` is ``adapt_req_valid`` and ``req[3]`` is ``exp_req_valid``.

2. **Deadline first.** Writer w is urgent when its level is 3 or more. If one writer is
   urgent, it is granted. If both are, the one with the higher level (less slack) is
   granted, and the reference writer is granted when the levels are equal. Budgets, readers
   and the round-robin state play no part here, and the round-robin state does not change in
   this cycle.

3. **Bandwidth regulator.** Requester r is blocked when ``used[r] >= budget[r]``, except a
   writer in its tail, which is never blocked. A writer is in its tail in cycle t when it
   pushed in none of the cycles t - 4 to t - 1. Both writers start in their tail after reset.
   A budget of 0 blocks a reader for the whole window, and a budget of W or more never blocks
   a requester.

4. **Weighted round robin.** This step runs only when no writer is urgent. The candidates are
   the requesters with ``req[r]`` high that are not blocked. If there are none, nobody is
   granted and the round-robin state does not change. Otherwise:

   a. If at least one candidate has ``credit[r] > 0``, the winner is the first such
      candidate in the order ``ptr``, ``ptr + 1``, ``ptr + 2``, ``ptr + 3`` (modulo 4). Its
      credit drops by one, and the other credits keep their values.
   b. If no candidate has credit left, the round ends and a new one starts in the same
      cycle. Every credit is reloaded with its effective weight, the winner is the first
      candidate in the order from ``ptr``, and its credit is its effective weight minus one.

   In both cases ``ptr`` becomes the winner plus one (modulo 4).

5. **Counting.** A window is the W cycles from ``win_count`` = 0 to ``win_count`` = W - 1,
   and every grant belongs to the window of the cycle in which it is made, the last cycle
   included. In the last cycle (``win_count >= W - 1``) the grant is checked against the
   budget like any other, and at the end of that cycle ``win_count`` and every ``used[r]``
   are cleared, because no later cycle of the window is left to block. Nothing carries into
   the next window. In every other cycle ``win_count`` increments and the granted
   requester's ``used`` increments. Urgent grants are counted like any other grant, so a
   writer that was urgent is blocked earlier in step 3, but it is still served in step 2
   whenever it is urgent again.

The first window starts in the first cycle after reset, with ``win_count`` = 0. After reset
every credit is 0, so the first round-robin grant starts a new round.

A short example with weights 1, 1, 2 and 2, no budget limits, no urgent writer and every
requester requesting all the time: starting at ``ptr`` = 0 with zero credits, the grants go
0, 1, 2, 3, 2, 3, and then a new round starts with 0 again. Now let the adaptation reader stop after its first grant. The order becomes 0,
1, 2, 3, 3, and then the round ends, because no candidate has credit left, even though the
adaptation reader still holds one.

While its budget is constant over a window, a requester gets at most its budget of grants
in step 4 in that window, the grant of the last cycle included, apart from the grants of a
writer in its tail. Every step-4 grant needs ``used < budget`` in its cycle and raises
``used`` by one, and the last cycle needs it too, so a budget of B allows B grants and never
B + 1. Readers are never urgent or in a tail, so the bound is exact for them. Note that the
bound holds for windows as the arbiter counts them. A span of W cycles that straddles two
windows can hold up to twice the budget.

A writer in its tail is a candidate in every round, so each of its words is granted within
two rounds of the round robin. A round holds at most as many step-4 grants as the four
effective weights add up to.

Deadline argument
-----------------

We need two facts: no writer level goes above 3, and a writer that is urgent in cycle t is
granted in cycle t or t + 1. The argument uses only the rules above and the push spacing, and
it holds whatever the readers, budgets and weights do. Step 2 ignores all of those, so an
urgent writer can only lose to the other writer, and only when that one is urgent with a
higher level, or with the same level if it is the reference writer. Let ``L_w(t)`` be the level of
writer w in cycle t and ``p_w(t)``, ``g_w(t)`` its push and grant (0 or 1), so
``L_w(t+1) = L_w(t) + p_w(t) - g_w(t)``.

*The level stays at 3 or below.* Suppose it holds up to cycle t and ``L_w(t+1) = 4``. Then
``L_w(t) = 3``, w pushed in t and lost, so the other writer v was granted with
``L_v(t) = 3`` on a tie, and v is the reference writer. Because w pushed in t, it did not
push in t - 1, so ``L_w(t-1) = 3`` and w lost in t - 1 as well. The winner in t - 1 was
again v at level 3, and since ``L_v(t) = 3`` after a grant, v pushed in t - 1. So v did not
push in t - 2, which gives ``L_v(t-2) = 3`` with no grant to v, and w did not push in t - 2
either, which gives ``L_w(t-2) = 3`` with no grant to w. Both writers were urgent in t - 2
and neither was granted, which step 2 never allows.

*An urgent writer waits at most one cycle.* Suppose w is urgent in cycle t and loses in both
t and t + 1. In t the winner v had ``L_v(t) >= L_w(t) >= 3``, so both were at 3, v is the
reference writer and w the feedback writer. In t + 1, ``L_w(t+1) = 3 + p_w(t)`` and
``L_v(t+1) = 2 + p_v(t)``, and v can win again only if v pushed in t, w did not, and both are
at 3. As v pushed in t, it did not push in t - 1, so ``L_v(t-1) = 3`` and v was not granted
in t - 1 although it was urgent. The only way is a grant to w in t - 1 with a level above 3,
which the first fact rules out.

With these two facts, depth 4 and a warning line of one free entry are enough, and a FIFO
never overflows. Note that two urgent writers are then always both at level 3, so the level
comparison of step 2 never decides in practice and the tie rule does. Both facts are
asserted in the arbiter, and ``make formal`` proves them on the whole capture memory with
SymbiYosys, with free reader requests, configuration and pushes. Both writers at full rate
take half of the memory, and the readers get the rest.

Slots and ownership
-------------------

A slot has three owner flags: capture, holder and export. A slot is free when it has no
owner, and only slots below ``4 >> eff_len`` exist. ``slot_free`` shows the free slots that
exist. The holder is software or the adaptation engine, whichever the sequencer hands the
slot to. The unit tracks only that the slot is held.

In every cycle the unit evaluates every command against the flags as they are at the start
of the cycle and applies all of them together at the end of it:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Effect
   * - ``alloc_valid``
     - If ``alloc_ok``, the lowest free slot that exists (``alloc_slot``) gets the capture
       flag. Otherwise nothing happens and the allocation has failed. ``alloc_slot`` is 0
       when no slot is free.
   * - ``cap_end_valid``
     - The capture flag of ``cap_end_slot`` is cleared. With ``cap_end_keep`` the holder
       flag is set in the same edge, otherwise the slot becomes free unless an export owns
       it. The capture flag must be set, which is asserted.
   * - ``hold_release_valid``
     - The holder flag of ``hold_release_slot`` is cleared. A release of a slot that is not
       held has no effect, because software can issue it.
   * - ``exp_acquire_valid``
     - If ``exp_acquire_ok``, the export flag of ``exp_acquire_slot`` is set. The slot must
       exist, be held and not be exported already. Otherwise nothing happens.
   * - ``exp_release_valid``
     - The export flag of ``exp_release_slot`` is cleared. The flag must be set, which is
       asserted.

A slot freed in cycle t can be allocated from cycle t + 1. An export can acquire a slot in
the same cycle as its holder releases it, and then keeps it until its own release. A slot
that is kept at the end of a capture can be acquired by an export from the next cycle. When
a holder release and a capture end with ``cap_end_keep`` name the same slot in one cycle,
the slot ends up held.

*Capture length.* ``eff_len`` is the length in force, and the slot numbers and the free map
follow it. In a cycle in which every slot is free and ``alloc_valid`` is low, ``eff_len`` is
loaded with ``cap_len``, with 3 taken as 2. Otherwise it keeps its value. A new length
therefore waits until every owner has released every slot of the old length, so a capture
never writes words that a slot of the old length still owns. An allocation made in a cycle
in which the length could change uses the old length, and every new capture keeps a slot
owned, so the sequencer must stop allocating for a new length to take effect.

For example, with ``eff_len`` = 0, slot 3 held by the engine and ``cap_len`` changed to 2,
``slot_free`` stays 4'b0111 and captures can still use slots 0 to 2. If slot 3 is the last
owned slot and is released in cycle t, cycle t + 1 sees every slot free, and unless an
allocation is made in that cycle, ``eff_len`` reads 2 and ``slot_free`` reads 4'b0001 from
cycle t + 2.

Reset
-----

Reset empties both writer FIFOs, frees every slot, sets ``eff_len`` to 0 and clears the
arbiter state and the access pipeline, so no response is in flight. The memory content is
not cleared, and a word reads as undefined until it is first written after power-up.

Assertions
----------

The unit checks the following as concurrent assertions in simulation:

* at most one requester is granted in a cycle;
* a grant goes only to a requester that requests;
* an urgent writer that is not granted in a cycle is granted in the next;
* no writer level goes above 3, and no push arrives at a full FIFO;
* a requester that is blocked and not urgent is not granted, where a writer in its tail is
  never blocked;
* each writer pushes at most once in four cycles, with ``write`` set and an address in its
  own region;
* reader requests have ``write`` clear and are held until granted;
* a capture end and an export release name a slot that has the matching flag.
