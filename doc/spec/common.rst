Shared building blocks
======================

The blocks in ``rtl/common`` are used by every unit of the DFE. They hold the
FIFO, the two RAM wrappers, the synchronizers, a fixed delay line and the two
arithmetic pipelines (magnitude and reciprocal). All of them run on ``clk``.
Blocks with control state take the active-low asynchronous reset ``rst_n``.

In this document a block has a latency of L clocks when a value applied to its
input during clock cycle t shows at its output during cycle t + L. A latency of
zero is a wire.

FIFO (mtp_fifo)
---------------

``mtp_fifo`` is a flop-based first-word fall-through FIFO with a valid/ready
handshake on both sides. ``data_t`` is the entry type and ``Depth`` the number
of entries. Depth can be any value of 2 or more (it need not be a power of
two), and a smaller value stops elaboration with an error.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``in_valid``
     - in
     - 1
     - Write side has an entry
   * - ``in_ready``
     - out
     - 1
     - FIFO is not full
   * - ``in_data``
     - in
     - ``data_t``
     - Entry to write
   * - ``out_valid``
     - out
     - 1
     - FIFO is not empty
   * - ``out_ready``
     - in
     - 1
     - Read side takes the head entry
   * - ``out_data``
     - out
     - ``data_t``
     - Head entry
   * - ``count``
     - out
     - ``$clog2(Depth+1)``
     - Number of entries held

A push happens on a clock edge where ``in_valid`` and ``in_ready`` are both
high, and a pop where ``out_valid`` and ``out_ready`` are both high. ``in_ready``
is high when ``count < Depth`` and ``out_valid`` when ``count > 0``. Both depend only on the FIFO state, never on the opposite
handshake, so a full FIFO refuses a push even when the head is popped in the
same cycle. A push and a pop in one cycle both take effect and leave ``count``
unchanged. A pushed entry can be popped in the next cycle at the earliest, and
entries leave in the order they arrived. After reset the FIFO is empty.

The full throughput of one entry per clock is reached whenever the FIFO holds
at least one entry and is not full.

The FIFO asserts that no push happens when full, that no pop happens when
empty, that ``count`` never exceeds ``Depth``, and that ``out_data`` holds
its value while ``out_valid`` is high and ``out_ready`` is low.

Single-port RAM (mtp_ram_sp)
----------------------------

``mtp_ram_sp`` holds ``Depth`` words of ``Width`` bits and serves one access
per clock. The address is ``$clog2(Depth)`` bits wide.

.. list-table::
   :header-rows: 1

   * - ``en``
     - ``we``
     - Operation
   * - 0
     - x
     - none, ``rdata`` holds
   * - 1
     - 1
     - ``wdata`` is written to ``addr``, ``rdata`` holds
   * - 1
     - 0
     - the word at ``addr`` shows on ``rdata`` in the next cycle

``rdata`` keeps the last word read until the next read. Before the first read
it is undefined, and so is the content of a word before it is first written.
The address must be below ``Depth`` whenever ``en`` is high. This is asserted.

1R1W RAM (mtp_ram_1r1w)
-----------------------

``mtp_ram_1r1w`` has one write port (``wr_en``, ``wr_addr``, ``wr_data``) and
one read port (``rd_en``, ``rd_addr``, ``rd_data``), both usable in every
clock. A read returns the addressed word on ``rd_data`` in the next cycle, and
``rd_data`` holds until the next read. When a read and a write address the same
word in one cycle, the read returns the old word. Both addresses must be below
``Depth`` while their enable is high.

RAM mapping in synthesis
------------------------

In simulation both RAMs are behavioural arrays. When ``SYNTHESIS`` is defined,
an array of 4,096 bits or less stays a flop array, and a larger one is built
from the ASAP7 fakeram macro of the same size. A size with no matching macro
stops elaboration with an error.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Width x Depth
     - Macro
   * - ``mtp_ram_sp``
     - 256 x 256
     - ``fakeram7_256x256``
   * - ``mtp_ram_sp``
     - 256 x 64
     - ``fakeram7_64x256``
   * - ``mtp_ram_1r1w``
     - 64 x 128
     - ``fakeregfile_128x64``

The macros do not promise to hold their output after a write or an idle
cycle. We therefore keep a copy of the last word read in flops next to each
macro and select it whenever the previous cycle was not a read, so the wrapper
behaves the same in both views. This costs ``Width`` flops per macro. The
regfile write mask is tied high.

Our simulation models of the macros (``rtl/common/macros``) drive an undefined
value on the output after any cycle that was not a read. The 1R1W model returns
the old word on a same-address read and write, and the wrapper relies on the
macro doing the same. The models are listed in ``common/macros/macros.f`` and
not in ``common.f``, because synthesis takes the macros from their Liberty
views.

Synchronizers
-------------

``mtp_sync2`` passes ``d`` (``Width`` bits) through two flops to ``q``. Both
flops reset asynchronously to ``ResetValue``. Each bit is synchronized on its
own, so a multi-bit ``d`` must be Gray coded or held stable long enough for the
receiver to sample it twice.

``mtp_rst_sync`` drives ``rst_n_out`` low as soon as ``rst_n_in`` falls. After
``rst_n_in`` rises, ``rst_n_out`` rises on the second rising edge of ``clk``.

``mtp_rst_tree`` distributes the output of ``mtp_rst_sync`` (``release_n``). It has a
branch flop and a leaf flop for each of ``Units`` shared units, and for each of ``Chains``
chains a branch flop with ``ChainLeaves`` leaf flops behind it. Every flop is cleared by
``rst_n`` directly, and every leaf rises on the second rising edge after ``release_n``
rises.

Delay line (mtp_delay)
----------------------

``mtp_delay`` delays ``d`` by ``Depth`` clocks through a chain of flops
(``q`` in cycle t + Depth equals ``d`` in cycle t). With ``Depth = 0`` it is a
wire. With ``Reset = 1`` every stage is reset to zero, which is the setting for
valids and markers. With ``Reset = 0`` the stages have no reset and ``q`` is
undefined for the first ``Depth`` cycles.

Magnitude (mtp_mag)
-------------------

``mtp_mag`` computes the integer magnitude of one sample per clock.

.. math::

   \mathrm{mag} = \left\lfloor \sqrt{I^2 + Q^2} \right\rfloor

I and Q are the 16-bit two's complement fields of ``sample``
(``mtp_pkg::mtp_iq_t``). The result is exact for every input. The sum of
squares needs 32 bits, because it reaches 2^31 for I = Q = -32768, and the
largest magnitude is 46,340, so ``mag`` is an unsigned 16-bit value. For
example I = 3, Q = -4 gives 5, and I = Q = 32767 gives 46,339.

The block is a free-running pipeline with a latency of
``mtp_pkg::MagLatency`` (10) clocks and no enable. The stages are:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - I*I and Q*Q, two 16 x 16 multipliers in parallel
   * - 2
     - Sum of the squares (32 bits)
   * - 3 to 10
     - Square root, two root bits per stage, most significant first

The root is found digit by digit in radix 4. Each stage appends the next four
bits of the sum to the partial remainder and subtracts the three trial terms
8r + 1, 16r + 4 and 24r + 9 in parallel, where r is the partial root. The
largest digit whose trial leaves a non-negative remainder is taken. The partial
root is also carried as 3r + 1, so every trial term is a shift of a register
and no stage chains two carry-propagate adds.

Reciprocal (mtp_recip)
----------------------

``mtp_recip`` computes, for one 16-bit unsigned ``d`` per clock,

.. math::

   q = \left\lfloor \frac{2^{31}}{d} \right\rfloor \quad (d \ge 1), \qquad
   q = \mathrm{FFFFFFFF_{16}} \quad (d = 0)

exactly, as an unsigned 32-bit value. For example d = 1 gives 8000_0000 (hex),
d = 3 gives 2AAA_AAAA and d = 65,535 gives 32,768.

The block is a free-running pipeline with a latency of
``mtp_pkg::RecipLatency`` (17) clocks and no enable. Stage 1 registers d and
forms 3d. Stages 2 to 17 each produce two quotient bits by restoring radix-4
division of 2^31: the remainder is shifted by two bits, d, 2d and 3d are
subtracted in parallel, and the largest multiple that fits is taken. With
d = 0 every trial fits, which gives the all-ones result without a special case.
