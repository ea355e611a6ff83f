Interface
=========

Metope-DFE is a four-chain transmit digital front end on one clock, ``clk`` at 368.64 MHz.
Software drives it over APB4. Carrier samples enter on AXI4-Stream ports, DAC samples leave
on one parallel port per chain, and the block moves capture data and tables to and from host
memory as an AXI4 manager. The arithmetic of the transmit path is in :doc:`spec/transmit`,
and the register map is in :doc:`registers`.

The top level is ``mtp_dfe`` with parameter ``NumChains`` (4 in the shipped build, 2 and 1
in the reduced builds). Port widths below are for ``NumChains`` = 4. Chains 2k and 2k + 1
form pair k, which can run as one wide chain in the 400 MHz mode (:doc:`spec/wide`), so the
four-chain build has two pairs, the two-chain build one, and the one-chain build none.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - port
     - dir
     - width
     - function
   * - ``clk``
     - in
     - 1
     - the only clock, 368.64 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released synchronously inside the block
   * - ``car_tdata``
     - in
     - 8 x 32
     - carrier samples {Q, I}, 16-bit two's complement, port index chain * 2 + carrier
   * - ``car_tvalid``
     - in
     - 8
     - carrier sample valid
   * - ``car_tready``
     - out
     - 8
     - carrier ready, high on strobe clocks of active carriers only
   * - ``dac_data``
     - out
     - 4 x 64
     - DAC pair {Q1, I1, Q0, I0}, sample 0 is the earlier one
   * - ``dac_valid``
     - out
     - 4
     - high on every clock while the chain is enabled
   * - ``fb_data``
     - in
     - 56
     - feedback pair {Q1, I1, Q0, I0}, 14-bit two's complement
   * - ``fb_valid``
     - in
     - 1
     - low marks a dropped feedback pair
   * - ``obs_sel``
     - out
     - 2
     - chain index for the observation receiver's RF switch
   * - ``paddr`` ... ``pslverr``
     - in/out
     - APB4
     - register access, 16-bit byte address, 32-bit data, ``pstrb`` honoured, ``pprot``
       ignored
   * - ``m_axi_*``
     - in/out
     - AXI4
     - manager, 40-bit address, 128-bit data, 4-bit ID, all five channels
   * - ``pa_en``
     - out
     - 4
     - PA enable per chain
   * - ``pa_ramp``
     - out
     - 4 x 16
     - PA ramp level per chain, unsigned Q2.14
   * - ``pa_fault``
     - in
     - 4
     - PA fault per chain, asynchronous, active high
   * - ``irq``
     - out
     - 1
     - level interrupt, the OR of enabled interrupt status bits

Reset
-----

``rst_n`` resets the whole block, because there is one clock domain. It acts at once when it
falls, and it must stay low for at least one clock period. A shorter pulse may clear some
tree flops and not others, so its outcome is not defined. Every flop of the reset tree is cleared by ``rst_n`` itself, so the reset reaches every
unit in the same instant, even with no clock running. The release is synchronous. It passes the
two flops of the synchronizer and then a registered reset tree of two stages, with one
branch per shared unit and one per chain, and one leaf per unit. Every leaf is the same
number of clocks from the synchronizer, so every unit leaves reset on the same clock.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - rising edge
     - what happens
   * - E0
     - the first edge at which ``rst_n`` is sampled high, the first synchronizer flop rises
   * - E1
     - the synchronizer output rises
   * - E2
     - the branch flops rise
   * - E3
     - every leaf rises, and the cycle that begins here is the first cycle out of reset

The first cycle out of reset is strobe 0 of the carrier strobe. It starts at the third rising
edge after E0, so a source that releases ``rst_n`` on a ``clk`` edge and starts in that cycle
sees four clocks in which the block is still in reset.

While the block is in reset, no port accepts or starts a transfer. Every ``car_tready`` is
low, ``pready`` is low so an APB transfer waits, ``dac_valid`` and ``pa_en`` are low, the AXI
manager drives no ``awvalid``, ``wvalid`` or ``arvalid``, and ``irq`` is low. An APB transfer
that is waiting when the reset ends completes in the second cycle out of reset.

After reset every chain and carrier is disabled, the predistorter is in bypass and the
register values are those of :doc:`registers`. The LUT and pulse bank contents are unknown
and every bank is marked invalid until it is imported. A chain can start to adapt only on an
imported LUT bank, because the coefficient manager keeps driving the bank it starts with.

Inside the block the reset is kept out of the port logic. Where a unit's port must be
closed in reset and open from the first cycle out of reset (the carrier ports and the LUT
write port of each chain), it takes its own copy of the release from a separate tree leaf,
so the leaves that drive the reset pins drive nothing else. The pulse write port of each CFR
stage and the job port of time alignment take their first transfer one clock later, in the
second cycle out of reset, because their ready is registered. No transfer can reach either
port earlier, because their sources are idle until software starts an import or a job.
Recovery and removal on the asynchronous reset pins can only be timed in a layout that holds
the reset tree with the units it drives, once the tree has its buffers.

Carrier ports
-------------

The carrier ports follow AXI4-Stream with ``tdata``, ``tvalid`` and ``tready``. The block
takes one sample per carrier every third clock, on the carrier strobe. An active carrier
raises ``tready`` on each strobe and on no other clock. A source may hold ``tvalid`` high at
all times, and a sample is transferred in a clock where both are high. If ``tvalid`` is low
on a strobe of an active carrier, the block inserts a zero sample, counts an underflow and
sets the carrier's underflow interrupt status, and the timing never slips. An inactive
carrier keeps ``tready`` low.

DAC ports
---------

Each chain drives one pair per clock. If a carrier sample is accepted in clock t, the DAC
pairs that have it as their newest input appear in clocks t + 688, t + 689 and t + 690. The
latency is the same for every chain, carrier and mode, and :doc:`spec/transmit` defines the
samples exactly. A disabled chain drives zero with ``dac_valid`` low.

The JESD204 transport layer between a DAC port and its converter is not part of the block,
and the testbench models it (``dv/harness/jesd_transport.py``). We take the JESD204C
transport layer, which is the same as in JESD204B, with M = 2 converters (I is converter 0
and Q is converter 1), N = N' = 16, S = 2 and no control or tail bits. One pair then fills
one frame, so the frame clock is ``clk`` and a chain sends one frame in every clock with
``dac_valid`` high. A frame holds I0, I1, Q0 and Q1 in that order, each MSB first, and its
eight octets are dealt out over L lanes with F = 8 / L octets per lane, the first F on lane
0. For example, the pair {Q1, I1, Q0, I0} = {0xFFFE, 0x9ABC, 0x5678, 0x1234} gives the
frame 12 34 9A BC 56 78 FF FE. On four lanes (F = 2), lane 0 sends 12 34, lane 1 9A BC,
lane 2 56 78 and lane 3 FF FE.

Ports of a wide pair
--------------------

A wide pair drives one carrier stream at twice the rate over the ports of both its chains, as
follows. Every other port works as in normal mode, and the latency from a carrier port to
both DAC ports is the 688 clocks of normal mode.

=================================  ===========================================================
port                               wide pair k (lead 2k, partner 2k + 1)
=================================  ===========================================================
``car_tdata``, ``car_tvalid``      the lead's two ports carry the wide chain's two carriers.
                                   The partner's two ports are ignored.
``car_tready``                     the lead's ports as in normal mode, on every strobe of an
                                   active carrier. The partner's stay low.
``dac_data``, ``dac_valid``        the lead's port carries wide samples 4m (``s0``) and
                                   4m + 1 (``s1``) of clock m, the partner's 4m + 2 and
                                   4m + 3. Both valids are equal in every clock.
``pa_en``, ``pa_ramp``             the lead's pins drive the wide chain's PA. The partner's
                                   ``pa_en`` is low and its ``pa_ramp`` is 0.
``pa_fault``                       the lead's pin protects the wide chain. The partner's pin is
                                   ignored.
=================================  ===========================================================

The JESD204 transport of a wide pair carries the four samples of a clock in the order lead
``s0``, lead ``s1``, partner ``s0``, partner ``s1``. The testbench model takes them as one
frame of M = 2 converters and S = 4 samples, I0 to I3 and then Q0 to Q3, dealt over the lanes
as in normal mode.

Feedback and observation select
-------------------------------

``obs_sel`` names the chain whose feedback the observation receiver should deliver. It
changes only when software starts a capture of another chain, and the feedback is then
ignored for the configured settle time. ``fb_data`` carries two 14-bit samples per clock,
and a clock with ``fb_valid`` low is a dropped pair. :doc:`spec/observation` gives the
capture sequence, the DC removal, the marks written for dropped and saturated samples, and
the screening.

APB4
----

The subordinate completes every transfer in its access phase with no wait states from the
second cycle out of reset on. ``pready`` is low in reset and in the first cycle out of
reset, so a transfer whose access phase falls in that cycle gets one wait state.
:doc:`spec/cfg` gives the exact timing. ``pslverr`` is raised, and the transfer has no
effect, for:

* an address that is not mapped, including the registers of chains at or above
  ``NumChains``;
* a write to a read-only register;
* a write to ``COMMIT`` while the pending configuration is still occupied;
* a write to ``COMMIT`` whose snapshot selects an invalid pulse or LUT bank on an enabled
  chain, selects the bank that the running import writes on any chain setting, or enables
  adaptation of the chain of a running LUT or coefficient import;
* an import start that is refused because its bank is selected by the committed or the
  pending configuration, because the chain adapts (for a LUT or coefficient import), or
  because another import is still running.

Reads have no side effects. Write-only fields read as zero.

AXI4 manager
------------

The manager writes capture exports with ID 0 and reads table imports with ID 1, in INCR
bursts of 16-byte beats that never cross a 4 KB boundary. ``awcache`` and ``arcache`` are
``4'b0011`` and the protection bits are zero. An error response aborts its transfer, sets
the error status and raises the interrupt. :doc:`spec/dma` gives the host memory layout, the
burst split, the outstanding limits and the error handling. The import targets are pulse
tables, LUT tables and coefficient sets.

PA control
----------

Each chain has a PA enable, a ramp level and a fault input. ``pa_ramp`` is the ramp gain R
that scales the chain's output (16384 is unity), and ``pa_en`` is high while the chain is
enabled and R is above zero. ``pa_fault`` is asynchronous and is synchronized inside the block
by two flops that sample it at rising edges of ``clk``. A fault must hold ``pa_fault`` high for
at least two clock periods. A shorter pulse may be missed. A fault at the pin, or an
over-power event of the chain's peak or average detector, latches the chain's fault and ramps
R to zero, so the chain's DAC output is zero within 64 samples of the pin changing or of the
over-power sample leaving the predistorter. That is 32 clocks in normal mode and 16 in wide
mode, and the block takes 9 clocks from the pin, 15 from a peak and 16 from an average
over-power in both modes. ``pa_en`` then falls and the ``PA_FAULT`` interrupt status of the
chain is set. Output resumes only after software writes ``PA_CLEAR``. The exact ramp and
detector arithmetic is in :doc:`spec/transmit`, section Output stage.

The register file drives the output stage with no register in between, so the PA registers
act on fixed clocks. In the table, w is the access cycle of an APB transfer, t a clock in
which the chain has a fault cause, and L(t) the chain's fault latch in clock t, all as
defined in :doc:`spec/transmit`, section Output stage.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - event
     - effect
   * - write of 1 to a chain's bit of ``PA_CLEAR`` in cycle w
     - the clear pulse is at the output stage in clock w + 1, so a latch with no cause in
       clock w + 1 reads clear from clock w + 2
   * - fault cause in clock t
     - L(t + 1) is set, and the ``PA_FAULT`` interrupt is raised in clock t + 1 if L(t) was
       clear or a clear pulse was at the stage in clock t
   * - read of ``PA_STATUS`` in cycle w
     - returns L(w) and the three cause bits of clock w
   * - interrupt raised in clock u
     - the chain's ``PA_FAULT`` bit of ``IRQ_RAW`` is set from clock u + 1, and ``irq`` rises
       in clock u + 1 if the bit is enabled
   * - write of 1 to the chain's ``PA_FAULT`` bit of ``IRQ_STATUS`` in cycle w
     - the ``IRQ_RAW`` bit reads clear from clock w + 1, unless an interrupt is raised in
       clock w, which keeps it set

For example, take a chain whose pin fault has gone away and a ``PA_CLEAR`` write with its
access phase in cycle 1000. The latch is still set in clock 1001 and clear from clock 1002,
so the next APB read, whose access phase is in cycle 1002 at the earliest, returns
``PA_STATUS.FAULT`` = 0. A pin cause first present in clock 2000 shows in ``PA_STATUS`` from
clock 2001 and in ``IRQ_RAW.PA_FAULT`` from clock 2002.

Where requests meet
-------------------

Several requests can meet on one register, bank or memory. The outcome is defined in each
case.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - a shadow write and a commit
     - APB carries one transfer at a time, so they never share a cycle. The commit copies the
       shadow as it stands when the commit write completes, and a later shadow write never
       changes the pending or committed configuration.
   * - a commit while an earlier commit is held
     - the pending configuration is occupied, so the second commit gets ``pslverr`` and has
       no effect.
   * - a commit and a table import
     - both are APB writes and never share a cycle. An import is accepted only if its bank is
       selected by neither the committed nor the pending configuration, and the bank is
       invalid from the cycle the import is accepted until its last write. A commit that
       selects an invalid bank gets ``pslverr``. Whichever write comes first therefore wins,
       and the other is refused.
   * - an import and a bank still draining
     - an import into a bank that only the previous configuration still uses is accepted,
       and its writes wait until no sample in flight uses the bank.
   * - a capture and an export on one slot
     - a capture writes only into a free slot, and an export takes only a slot that is held
       after its capture ended. An export of a free slot or of a slot still being captured
       is refused with no traffic (``EXP_STATUS.REFUSED``).
   * - a capture-length change and owned slots
     - the new length takes effect only in a cycle when every slot is free, so no capture
       writes words that a slot of the old length still owns.
   * - the four requesters of the capture memory
     - one word per clock. A writer near full is served first, then the window budgets and
       the weighted round robin decide, as :doc:`spec/capture` gives cycle by cycle.
   * - a software ``CAP_START`` and a scheduled capture
     - the scheduler starts nothing while a ``CAP_START`` write is on the bus or its start
       pulse is out, so the two never start in one clock. A start while the observation path
       is busy is ignored there, and that includes a scheduled capture that started before
       the write's setup cycle. Software sees the scheduled captures in ``CAP_STATUS`` like
       its own and cannot tell which capture ran, so it disables adaptation and waits for
       ``CAP_STATUS.BUSY`` to fall before it starts a capture of its own.
   * - an abort cause and a captured job
     - a transmit commit, a latched PA fault or cleared adaptation on a chain whose job is
       being captured or waits for the coefficient manager aborts that job when the manager
       takes it, with ``EndAbort`` and no reject, as :doc:`spec/cfg` gives in section Job
       scheduler.
   * - LUT writes of an import and of the coefficient manager
     - both share the chains' LUT write bus, one write per clock. When both wait, they take
       turns clock by clock, so neither waits for the other's whole table. An import is
       refused while the chain adapts, so the two never write one chain's bank at once.
   * - slot releases of software and of the coefficient manager
     - both go to the one release port of the capture memory. A manager release in the
       clock of a software ``SLOT_RELEASE`` is passed on one clock later, so neither is lost.
   * - the manager's bank select and a commit
     - while a chain adapts, the manager's select replaces the configured LUT bank from the
       next sample pair on, and a commit changes only the other predistorter fields. When a
       commit disables adaptation, the manager writes its last good bank into the
       configuration, so the predistorter keeps that bank when the commit's marker reaches
       it. A commit written in the clock of that write-back takes the written-back bank too.
       A commit that starts adaptation must name a valid LUT bank even with the predistorter
       bypassed, or it gets ``pslverr``.
