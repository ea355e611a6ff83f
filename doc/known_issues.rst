Known issues
============

This list holds every feature that is not built yet, every target that is not met or not
measured yet, and every test that fails. Each line gives the reason.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - Time alignment, adaptation engine and coefficient manager
     - Not built. The adaptation reader port of the capture memory is tied idle, the
       coefficient import target ends with an import error, and the rules that the second
       review settled for them are only in the specification.
   * - Adaptation job scheduler
     - Not built. Captures start only from software.
   * - SymbiYosys proofs of bank atomicity and of the arbiter at top level
     - Not run in CI yet. The capture memory's own test runs one bounded-free (PDR) proof of
       the arbiter's levels and deadline.
   * - Coverage, formal and layout targets (``make coverage``, ``make formal``, ``make pnr``,
       ``make synth``)
     - Not written yet. They join once every unit runs at the top level.

Targets not measured yet
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - Predistortion: 45 dBc ACLR within three adaptation cycles
     - Not measurable without adaptation.
   * - Robustness: no committed update worsens NMSE by more than 1 dB
     - Not measurable without adaptation.

Timing
------

Only a per-unit synthesis with setup timing before layout has been run (``make timing``).
Every unit meets 2.713 ns there, but the figures have no wire load and an ideal clock, paths
between units are not timed, and neither hold timing nor the fast corner was checked. The
layout flow (``make pnr``) and the full-size synthesis (``make synth``) are not written yet.

Continuous integration time
---------------------------

``.ci/run`` aims at ten minutes. On a machine with 8 cores it took about 13 minutes from a
clean clone, of which the tests took 7 and the mutants about 5. A machine with 2 cores
takes longer.

Tests that fail
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``miss_chain_7`` (``dv/units/cfr_stage``)
     - Seven back-to-back pulses on one generator, each of which must fetch its own first row
       because the bank changes between them, outrun the slotted row read, and the generator's
       row queue runs dry (assertion ``a_row_ready``). Six pass. Such a sequence needs a bank
       switch between every two pulses, which the commit rule of one marker per CFR depth
       does not allow at the top level, but the stage alone does not exclude it. Marked as an
       expected failure.

Weaknesses
----------

These were found while building and testing the units. None of them makes a test fail.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - weakness
   * - capture writer budgets
     - A writer below its warning line obeys its window budget, so with a budget of 0 the last
       words of a capture never leave its FIFO and the capture never ends. Software must give
       each writer a budget of at least 1. Nothing in hardware enforces it.
   * - capture length change
     - A new length waits until every slot is free and no allocation is requested in that
       cycle, so software must stop starting captures for it to take effect.
   * - predistorter after reset
     - The actuator pipeline is not reset, so its output is not defined in the first 48
       clocks after reset. The reset configuration is bypass, which counts no saturation,
       and the output stage keeps the chain disabled then, so nothing reaches the DAC port.
   * - register file unit test
     - Its Python model was written together with the RTL, so it is not an
       independent check. The top-level register tests were written from the register map
       alone.
   * - arbiter in Verilator
     - Verilator reports a false combinational loop (UNOPTFLAT) through the budget-blocked
       vector of the arbiter when building the testbenches. Yosys finds no loop in
       ``make elab``. It slows simulation only.
   * - harness AXI memory
     - The AXI4 subordinate model does not check address alignment, write strobes, cache or
       protection bits, or ID ordering, and it returns responses in order.
   * - adaptation reader
     - The adaptation reader of the capture memory is tied idle, so no test has all four
       requesters active.
   * - CFR targets
     - The PAR and EVM targets are met with thin margins (0.13 dB and 0.55%), and with the
       settings of the test the clipper does most of the reduction. Out-of-band emission after
       the CFR is not measured, because the requirements set no limit for it.
   * - CFR stage register widths
     - A few stages are slightly wider than one 16x16 multiply or one 32-bit add: the scale
       multiply is 16x17, the generator's add and rounding are 33 bits, and the 8-to-1 tap
       select sits in front of the multipliers. ``make timing`` still meets 2.713 ns before
       layout.
   * - PA protection margins
     - The average detector reaches a zero output 31 clocks after the over-power block,
       against a bound of 32. The top-level PA tests search the PA_CLEAR delay over 1 to 16
       clocks instead of checking the specified one, and read PA_STATUS and IRQ_RAW only where
       they have been steady for 16 clocks.
