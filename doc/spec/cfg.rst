Configuration unit
==================

The configuration unit (``mtp_cfg``) is the APB4 register file of the DFE. Software writes the
shadow copy of the configuration struct at any time and then writes the commit register. The
shadow is copied into a pending struct in that same cycle and moves into the committed struct
``cfg`` at the next carrier strobe with no commit marker in flight. The unit also generates the
carrier strobe, keeps the validity of every pulse and LUT bank, counts transmit events, raises the
interrupt and turns the trigger registers into command pulses for the capture and DMA units. It
also holds the adaptation job scheduler and the adaptation registers, which show the state of
the coefficient manager.

The register map itself is in the register map document. This page gives the behaviour behind it.
Cycle numbers below count clock cycles, and a value "in cycle n" is the value a register holds
between the rising edges that start and end cycle n. Cycle 0 is the cycle that ends with the first
rising edge of ``clk`` at which ``rst_n`` is high.

Ports
-----

========================== ========= ==========================================================
Port                       Direction Description
========================== ========= ==========================================================
``clk``                    in        368.64 MHz clock
``rst_n``                  in        Active-low reset, asynchronous assert, synchronous release
``paddr`` ... ``pslverr``  in/out    APB4 subordinate, 16-bit address, 32-bit data
``cfg``                    out       Committed configuration struct (``mtp_cfg_t``)
``strobe``                 out       Carrier sample strobe, one cycle in three
``marker``                 out       Commit marker, high in the strobe cycle where ``cfg`` changes
``events``                 in        Transmit event increments (``mtp_event_t``)
``cmd``                    out       Capture, slot, export and import commands (``mtp_cmd_t``)
``cmd_status``             in        Capture, export and import status (``mtp_cmd_status_t``)
``bank_use``               out       Pulse and LUT banks selected or draining (``mtp_bank_use_t``)
``irq``                    out       Level interrupt
``pa_status``, ...         in/out    PA protection status, fault set pulses and clear pulses
``eff_len``                in        Capture length in force in the capture memory
``job_*``                  in/out    Jobs to the coefficient manager (``mtp_job_t``), job ends
                                     and the running job's chain and step
``coef_status``            in        Per-chain state of the manager (``mtp_coef_status_t``)
``coef_rd_*``              in/out    Read port of the coefficient store, data one clock after
                                     the address
``align_result*``          in        Alignment results (``mtp_align_result_t``)
``nmse_done``, ...         in        NMSE results (``mtp_nmse_result_t``)
``adapt_enable``           out       Per chain, chain and adaptation enabled in ``cfg``
``tx_change``              out       Per chain, pulse with a marker whose commit changed the
                                     chain's transmit settings
``unfreeze``               out       Per chain, pulse from an ADAPT_UNFREEZE write
``lut_bank_own``, ...      in        Bank ownership, select, write-back and update begin and end
                                     pulses of the manager
========================== ========= ==========================================================

The parameter ``NumChains`` (1 to 4, default 4) sets the number of mapped chains. Fields of
``cfg`` for chains at or above ``NumChains`` keep their reset values, their events are ignored and
their registers are unmapped.

Carrier strobe
--------------

A modulo-3 phase counter is held at 0 in reset, so cycle 0 is a strobe cycle and ``strobe`` is
high in cycles 0, 3, 6 and so on. ``strobe`` is also high while
``rst_n`` is low, and units must ignore it then. A 32-bit counter numbers the strobes, the one in
cycle 0 being strobe 0. STROBE_COUNT reads the number of strobe cycles before the access cycle,
which in a strobe cycle is the number of that strobe. The counter wraps after 2^32 strobes.

APB access
----------

The subordinate has no wait states once out of reset. ``pready`` is low while ``rst_n`` is low and
in cycle 0, and high from cycle 1 on, so no transfer completes in reset. A transfer whose setup
phase is in cycle 0 completes in cycle 1, and one whose access phase starts in cycle 0 gets one
wait state. A read returns the register state in its access cycle. A write takes effect at the end of
its access cycle and is visible to a read whose access cycle comes later. ``pprot`` is ignored.
Byte enables apply to every write. A byte of an RW field whose ``pstrb`` bit is low keeps its
value, and a W1C bit in such a byte is not cleared. The commit register, the trigger registers and
the event counters act only on a write with ``pstrb[0]`` set. A write without it does nothing and
gets no error.

``prdata`` and ``pslverr`` are driven from registers that sample the request in the cycle before
the access cycle (the setup cycle), so no APB input reaches them through logic. They are valid in
the access cycle only.

A transfer gets PSLVERR and changes nothing in the following cases.

============================================ ==================================================
Case                                         Notes
============================================ ==================================================
Unmapped address                             Read or write. Includes ``paddr[1:0]`` not 0,
                                             chains at or above ``NumChains`` and every address
                                             not in the register map. A read returns 0.
Write to a read-only register                A register whose fields are all RO.
Refused commit                               See the commit section (REASON 1 to 5).
Refused import start                         See the import section (REASON 1 to 4).
Job request for a wide partner               An ADAPT_JOB write that names the partner of a
                                             pair that is wide in ``cfg``.
============================================ ==================================================

Commit
------

The unit holds three copies of the configuration. The shadow is written over APB, the pending
struct holds an accepted commit until its strobe, and the committed struct drives ``cfg``. Shadow
registers read back the shadow, not ``cfg``.

A write of 1 to COMMIT.GO in access cycle w is checked against the state in cycle w. If it is
accepted, the whole shadow as it stands in cycle w is copied into the pending struct, so shadow
writes after w never reach it, and COMMIT_STATUS.PENDING reads 1 from cycle w + 1. A LUT bank
write-back in cycle w counts as part of the shadow of cycle w (see Coefficient manager and LUT
banks below). The pending struct is taken in the first strobe cycle t that satisfies both of
these:

- t >= w + 2, because the decision is made one cycle ahead from the registered pending flag.
- t >= t0 + LatTotal + 9, where t0 is the cycle of the previous marker.

In cycle t, ``marker`` is high, ``cfg`` already holds the new struct, PENDING reads 0 and
COMMIT_STAMP reads the number of strobe t. A unit can therefore use ``cfg`` combinationally when
``marker`` is high and register its slice there. The marker is in flight from cycle t through
cycle t + LatTotal + 8, and COMMIT_STATUS.BUSY reads 1 over that span. With LatTotal = 688, two
markers are at least 699 cycles apart, because 697 is the smallest spacing and the next one that
is a multiple of 3 is 699. ``cfg`` changes in no other cycle.

As an example, after reset a commit written in cycle 4 takes effect in cycle 6 with stamp 2, and
BUSY reads 1 from cycle 6 to cycle 702. A second commit written in cycle 10 is accepted, stays
pending and takes effect in cycle 705 with stamp 235. A third commit written in cycle 100 is
refused, because the pending struct is occupied.

A commit write is refused, with PSLVERR, in these cases, checked in this order:

====== ====================== =============================================================
REASON Name                   Condition in cycle w
====== ====================== =============================================================
1      Pending occupied       PENDING reads 1.
4      Mode change refused    The commit changes a pair's ``wide`` bit while a chain of the
                              pair is enabled, adapting, captured or imported (see the
                              400 MHz mode chapter, section Configuration unit).
5      Wide lead adapts       A wide pair's lead has ``adapt.enable`` set in the snapshot
                              (same section).
2      Invalid pulse bank     A chain with ``enable`` set and ``cfr.stages`` not 0 selects a
                              pulse bank that is not valid, or the chain of a pulse import
                              in flight selects the bank that the import writes.
3      Invalid LUT bank       A chain with ``enable`` set and ``dpd.bypass`` clear selects a
                              LUT bank that is not valid, or a chain that starts to adapt
                              selects a LUT bank that is not valid, whatever its
                              ``dpd.bypass``, or the chain of a LUT import in flight selects
                              the bank that the import writes, or the chain of a LUT or
                              coefficient import in flight has ``adapt.enable`` set.
====== ====================== =============================================================

A chain *starts to adapt* when the commit has both ``enable`` and ``adapt.enable`` set for it and
``cfg`` in cycle w does not. Only the settings in the first half of reasons 2 and 3 read a bank, so
a chain brought up with CFR off and the predistorter bypassed needs no import, and an invalid bank
that no import is writing can be selected by it, as long as the chain does not start to adapt. The
bank that an import is writing is different. An import is in flight while IMP_STATUS.BUSY reads 1,
and its bank is the one named by the accepted IMP_START. A CFR stage and the predistorter hold the
bank they select busy whether they read it or not, and the import waits for a busy bank, so a
commit that selected it, even with CFR off, the predistorter bypassed or the chain disabled, would
hold the import until a later commit selected the other bank. We refuse such a commit instead,
whatever the chain's ``enable``, ``cfr.stages`` and ``dpd.bypass``. Enabling adaptation during a
LUT or coefficient import of the chain is refused for the same reason, because the manager would
take over the chain's banks and could write or select the bank under import.

As an example, chain 0 transmits with ``cfr.stages`` = 0 and pulse bank 0, and software starts
a pulse import into bank 1 of chain 0. Until IMP_STATUS.BUSY reads 0, a commit that sets chain 0
to pulse bank 1 is refused with REASON 2 and CHAIN 0, also with ``cfr.stages`` still 0, while a
commit that keeps bank 0 is accepted. Every accepted import therefore ends by itself, at the
latest once the pulses and pairs of a bank that was just switched away from have drained.

A chain that starts to adapt is checked even in bypass because the coefficient manager takes the
committed ``lut_bank`` as its active and last good bank and drives the predistorter with it from
then on, whatever a later commit names. If that bank were invalid, a later commit that clears
``dpd.bypass`` and names a valid bank would pass the check and put the unknown contents on air.
For example, with only LUT bank 1 of chain 0 imported, a commit that enables chain 0 with
``dpd.bypass`` set, ``lut_bank`` = 0 and ``adapt.enable`` set is refused with REASON 3 and
CHAIN 0. The same commit naming bank 1 is accepted.

Once a chain adapts, the check of the first half of reason 3 is all we need. The manager writes
only the bank it does not drive, marks it invalid for the whole update and swaps to it in the
cycle its ``lut_write_end`` makes it valid, so the bank it drives stays valid. A commit that
clears ``dpd.bypass`` on an adapting chain therefore never reads an invalid bank, and the
simulation assertion ``a_owned_bank_valid`` checks this.

Reasons 2 and 3 are checked chain by chain from chain 0 up, so COMMIT_STATUS gives the reason
and the number of the lowest failing chain, and a chain that fails both reports reason 2. For
example, when chain 0 fails only reason 3 and chain 1 only reason 2, REASON reads 3 and CHAIN
reads 0. Every commit write with GO set updates REASON, CHAIN and MODE_CAUSE, and
an accepted one sets all three to 0. A write with GO clear does nothing. In a block with a wide
pair, reasons 2 and 3 read the partner's settings from the lead, as the 400 MHz mode chapter
describes.

Bank validity and import
------------------------

Each mapped chain has two pulse banks and two LUT banks, and BANK_VALID shows one bit for each. At
reset every bank is invalid, because its contents are unknown. Software loads a bank through an
import: it writes IMP_ADDR_LO and IMP_ADDR_HI, then IMP_START with the target, chain and bank.

An IMP_START write in access cycle w is checked against the state in cycle w, in this order:

====== ====================== =============================================================
REASON Name                   Condition in cycle w
====== ====================== =============================================================
3      Bad target or chain    TARGET is 3, or CHAIN is at or above ``NumChains``.
1      Import in flight       IMP_STATUS.BUSY reads 1.
4      Wide partner           A LUT or coefficient import to the partner of a wide pair, or
                              to a chain whose pair changes mode in the pending struct (see
                              the 400 MHz mode chapter).
2      Bank selected          For a pulse or LUT target, the bank is selected by ``cfg`` or
                              by the pending struct (``bank_use.*_selected``).
====== ====================== =============================================================

The selection check uses the raw bank select fields, whether or not the chain is enabled, and
the commit check keeps every chain off the bank under import in the same way (reasons 2 and 3
above), so no configuration selects that bank until the import ends. A
refused start gets PSLVERR, sets IMP_STATUS.REFUSED (cleared by writing 1) and records its reason
in IMP_STATUS.REASON. An accepted start sets REASON to 0, and from cycle w + 1:

- ``cmd.imp_start`` is high for that one cycle, with ``imp_target``, ``imp_chain``, ``imp_bank``
  and ``imp_addr`` (the IMP_ADDR value of cycle w), which hold until the next accepted start.
- A pulse or LUT target bank reads invalid, so a commit that selects it is refused even before
  the first data arrives.
- IMP_STATUS.BUSY reads 1.

While BUSY is 1, a cycle with ``cmd_status.imp_done`` ends the import and makes the target bank
valid from the next cycle. A cycle with ``cmd_status.imp_error`` ends the import and leaves the
bank invalid, and so does a cycle with both. A coefficient import ends the same way and changes
no bank. ``imp_done`` and ``imp_error`` while BUSY is 0 change no bank. The register file does not
look at ``cmd_status.imp_busy``.

A commit and an import start are both APB writes, so they can never meet in one cycle. A commit
and ``imp_done`` can: the commit is checked with the import still in flight and the bank still
invalid, so a commit that selects the bank is refused.

``bank_use`` is driven from registers for every mapped chain and bank b:

- ``pulse_selected[ch][b]`` is high when ``cfg`` selects pulse bank b of chain ch, or the pending
  struct is occupied and selects it, and ``lut_selected`` likewise for LUT banks.
- ``pulse_draining[ch][b]`` is high while BUSY reads 1 and the struct that ``cfg`` held before the
  last marker selected pulse bank b, and ``lut_draining`` likewise.

An import into a draining bank waits until it has drained, because the CFR and the
predistorter keep their write ready low for a bank in use.

A LUT or coefficient import is also refused with REASON 2 while the chain *adapts*, which is
while any of these holds in cycle w: ``adapt.enable`` is set in ``cfg`` or in the occupied
pending struct, the manager owns the chain's bank select (``lut_bank_own``), or the manager runs
a job of the chain. The manager writes the inactive bank and swaps the banks on its own while a
chain adapts, so neither bank is free for an import then. A bank the manager owns is also
counted as selected in ``bank_use.lut_selected``.

Coefficient manager and LUT banks
---------------------------------

The manager marks the bank it updates. A ``lut_write_begin`` pulse makes the bank invalid from
the next cycle, and ``lut_write_end`` makes it valid, so a commit that selects a half-written
bank is refused with REASON 3. An update that is aborted after its first write gives no end, and
the bank stays invalid until an import or a later update fills it.

A ``lut_bank_writeback`` pulse for a chain copies ``lut_bank_sel`` into the chain's
``dpd.lut_bank`` field of the shadow, of ``cfg`` and of the pending struct in the next cycle.
This is the only change of ``cfg`` that comes without a marker. It wins over a software write of
CH_DPD_CTRL and over a launch in the same cycle, because the pending struct may still name a
bank the manager has rejected. Only the bank select changes, and the predistorter reads it at
the next marker, long after the write-back.

A commit whose access cycle is the cycle of the write-back is checked with the written-back
bank and copies it into the pending struct, as if the write-back had come a cycle earlier. For
example, chain 0 adapts with last good bank 0 while the shadow names bank 1. Commit A clears
``adapt.enable`` and its marker is in cycle t, so the write-back of bank 0 comes in cycle t + 1.
Whether commit B is written in cycle t, t + 1 or t + 2, its pending struct and then ``cfg``
name bank 0, and so does the shadow from cycle t + 2 on. If commit B enables adaptation again,
the manager takes bank 0 as its last good bank.

Commands
--------

A write with ``pstrb[0]`` set to CAP_START, SLOT_RELEASE or EXP_START in access cycle w drives the
matching start field of ``cmd`` high in cycle w + 1 only, with its parameters from the write
(EXP_START takes ``exp_addr`` from EXP_ADDR as it stands in cycle w). Parameters hold until the
next start of the same command. These commands are not checked here. The capture and DMA units
decide what a start does while they are busy, and the CAP_START chain field is passed on as
written. Two starts are never in consecutive cycles, because an APB transfer takes two.

The capture outcome is latched. In a cycle where ``cmd_status.cap_done``, ``cap_fail`` or
``cap_discard`` is high, CAP_STATUS.DONE, FAIL, DISCARD, FLAT and SLOT, CAP_COUNTS and the power
registers take that cycle's values and show them from the next cycle. CAP_STATUS.BUSY, SLOT_FREE
and EXP_STATUS.BUSY show ``cmd_status`` live.

Event counters
--------------

Every field of ``events`` for a mapped chain has its own 16-bit counter. In each cycle the counter
adds the field value (0 or 1 for one-bit fields, 0 to 2 for ``dpd_sat`` and ``out_sat``, which
count saturated samples) and stops at 65535. A write with ``pstrb[0]`` set in cycle w loads the
counter with the increment of cycle w, so an event in the clear cycle is not lost. For example,
an ``out_sat`` of 2 takes a counter at 65534 to 65535, and a clear in a cycle with ``dpd_sat`` = 2
leaves the DPD counter at 2. The lead of a wide pair also adds the partner's value, as the
400 MHz mode chapter describes.

Adaptation registers
--------------------

The per-chain registers CH_ADAPT_STATUS, CH_ADAPT_COUNT, CH_ADAPT_REJECTS, CH_ADAPT_NMSE and
CH_ADAPT_BASELINE read the manager's ``coef_status`` of the chain live, and ADAPT_STATUS reads
``job_busy``, ``job_chain`` and ``job_step`` live with the scheduler's queue flag. ALIGN_LAG,
ALIGN_PHASE and ALIGN_CONF show the last alignment result, aborted or not, from the cycle after
its ``result_valid``. ALIGN_GAIN_RE and ALIGN_GAIN_IM show the gain of the last NMSE result that
was not aborted. All of these reset to 0.

ADAPT_COEF_SEL drives the read address of the coefficient store, and ADAPT_COEF_RE and
ADAPT_COEF_IM read the data port. The store answers one clock after the address, and the select
is a register, so a read that follows the select write is always at least two clocks later and
needs no wait state. The two halves are read in separate transfers, so an update between them
can pair the real part of one set with the imaginary part of the next. ADAPT_COEF_SEL resets to
0, which names coefficient 0 of chain 0's last good set, and that set is the identity after
reset, so ADAPT_COEF_RE reads 0x3F800000 (1.0) after reset.

A write of ADAPT_JOB with ``pstrb[0]`` set requests a job for its chain (ignored for a chain at
or above ``NumChains``). A write of ADAPT_UNFREEZE pulses ``unfreeze`` of each chain whose bit
is 1 in the next cycle.

``tx_change`` of a chain is high in a marker cycle when the launched struct differs from the
previous ``cfg`` in the chain's carriers (enable, class, NCO word or gain), its CFR fields or its
output gain. ``adapt_enable`` is ``enable`` and ``adapt.enable`` of the chain in ``cfg``.

Job scheduler
-------------

The scheduler decides which chain is captured next for adaptation. Each chain has a 24-bit
interval timer that counts down once every 16 clocks, from a prescaler that runs freely from
reset. The timer holds ``adapt.interval`` from the cycle after the chain's job end and from the
cycle after ``adapt_enable`` rises, and it stops at 0. Because the prescaler is not
restarted, a chain with interval I that nothing else holds up starts its next capture between
16 (I - 1) + 3 and 16 (I - 1) + 18 clocks after its job end, counting the job end cycle as 0 and
the capture start as the cycle of ``cmd.cap_start``. An interval of 0 makes the chain due at once.

A chain is *ready* when ``adapt_enable`` is high and was high in the clock before (its timer
is loaded in the clock the enable rises), the manager shows it neither frozen nor
holding, its PA fault is not latched (``pa_status`` bit 0), no job of it is in flight and its
orders sum to 1 to 24. A job is in flight from its capture start until the manager's
``job_end_valid`` for the chain, or until its capture ends without a slot. A chain whose orders
sum to 0 or more than 24 is never captured, so it gets no job at all. A ready chain is *due* when
its timer is 0, or when software has requested a job for it. An ADAPT_JOB request is kept for an
enabled chain that is not frozen, ignores the hold and the timer, and is cleared when the chain's
capture is kept, or when the chain's adaptation is disabled or frozen.

The scheduler starts a capture in cycle t + 1 when these hold in cycle t:

- a chain is due, picked in round robin starting after the chain last started;
- ``cmd_status.cap_busy`` is low and no capture of the scheduler is running or being started;
- no write to the CAP_START address is on the bus (``psel`` and ``pwrite`` high, in the setup or
  the access cycle) and no software ``cap_start`` is in the cycle;
- the queue holds no captured job;
- ``slot_free`` is not zero;
- ``eff_len`` equals ``obs.cap_len`` of ``cfg`` (with 3 taken as 2).

``cmd.cap_start`` and ``cmd.cap_chain`` carry the scheduler's start. A software start is passed
through when the scheduler does not start, and is dropped if both start in one cycle, which the
rules above prevent. The write is seen from its setup cycle on because the scheduler decides a
clock ahead, so its start never falls in the access cycle of a CAP_START write, where it would
make the observation path ignore the software start in the next clock. The address is decoded
from ``paddr`` directly, and ``pstrb`` is not looked at.

The capture then runs on the observation path. A capture discarded by a marker is retried there
and changes nothing here. When it ends with ``cap_done``, the capture is queued as a job with
the chain, ``cap_slot``, ``eff_len``, ``cap_fail`` and whether software asked for it, and
``job_valid`` is high from the next cycle until ``job_ready``. A capture that failed screening is
queued the same way. A capture that found no slot (``cap_fail`` without ``cap_done``) ends the
chain's flight, and the chain is retried when it is next due.

The queue holds one job. The next capture can run while the manager works on another chain's
job, but none starts while a job waits, so every kept capture finds room. ADAPT_STATUS.QUEUED
reads the queue flag.

The job goes to the manager with an abort flag, ``job_abort``, which is valid while
``job_valid`` is high. The flag tells the manager that the job's chain met an abort cause after
its capture started: a ``tx_change`` pulse, a latched PA fault (``pa_status`` bit 0) or
``adapt_enable`` low. In the cycle the manager takes the job, ``job_abort`` is high exactly when
such a cause came in some cycle from the scheduler's capture start (the cycle of its
``cmd.cap_start``) to the cycle before. A ``cap_discard`` of the capture moves the start of that
window to the discard cycle, because the capture is retried after the commit marker and the
samples we keep come after every earlier cause. A software capture changes nothing here. The
causes in the cycle the job is taken are the manager's own (see :doc:`adaptation`, section
Aborts). For example, with the capture started in cycle 1,000, a PA fault latched in cycles 1,800
to 1,850 and cleared by software, and the job taken in cycle 5,000, ``job_abort`` is high. Had a
marker discarded the capture in cycle 1,900, it would be low.

ADAPT_CYCLES holds, from the cycle after a job end, the clocks from the scheduler's capture start
of that chain to the cycle of the job end, with a 32-bit counter that wraps. For example, a
capture started in cycle 100 whose job ends in cycle 70,100 reads 70,000.

Interrupts
----------

IRQ_RAW latches each source in the cycle after it fires, whatever IRQ_ENABLE holds. IRQ_STATUS
reads IRQ_RAW AND IRQ_ENABLE, and writing 1 to an IRQ_STATUS bit clears that bit of IRQ_RAW,
enabled or not. A source that fires in the cycle of its clear stays set. ``irq`` is the OR of
IRQ_RAW AND IRQ_ENABLE, so it rises in the cycle after the source fires, or after the enable
write.

============ ===============================================================
Source       Set by
============ ===============================================================
UNDERFLOW    ``events.underflow[ch][c]``, bit 2 * ch + c
CAP_DONE     ``cmd_status.cap_done``
CAP_FAIL     ``cmd_status.cap_fail``
EXP_DONE     ``cmd_status.exp_done``
EXP_ERROR    ``cmd_status.exp_error``
IMP_DONE     ``cmd_status.imp_done``
IMP_ERROR    ``cmd_status.imp_error``
PA_FAULT     ``pa_fault_set[ch]``, bit 14 + ch, when a chain's PA fault latches
JOB_DONE     ``job_end_valid``
JOB_REJECT   ``job_end_valid`` with ``job_end`` = ``EndReject``
FREEZE       ``coef_status[ch].frozen`` rising, bit 20 + ch
============ ===============================================================

PA_STATUS reads the output stages' ``pa_status`` inputs live, four bits per chain. A write of
1 to a PA_CLEAR bit in access cycle w pulses ``pa_clear`` of that chain in cycle w + 1. Bits
of chains at or above ``NumChains`` are ignored.

Reset
-----

``rst_n`` is the only reset of the unit. While it is low, every register returns to its reset
value, ``cfg`` returns to the reset struct, the pending struct and the marker are cleared, every
bank is invalid, no import is in flight, ``cmd`` starts and ``irq`` are low and ``pready`` is low.
A transfer under way when reset asserts does not complete while ``rst_n`` is low. A requester
that is reset too drops it, and one that holds it sees it complete in cycle 1, against the reset
state.

The reset values of the shadow, which are also those of ``cfg``, leave the block silent and safe.
Every chain and carrier is disabled, all CFR stages and the clipper are off, and the predistorter
is bypassed (``dpd.bypass`` = 1) because the LUT contents are unknown. The carrier gains and the
chain output gain are 16384 (1.0 in Q2.14), so a chain that software enables passes its carriers
at unity gain. The arbiter window is 4096 cycles, the largest legal value (0 is not legal), every
budget is 4096 grants, which never blocks a requester, and every weight is 1. All other fields are
0. Among these, the capture power ratio window must be set by software before a capture is
screened. A ramp step of 0 means no ramp, so a chain that software enables starts at full
gain.
