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
   * - CFR peak engine, pulse generators and hard clipper
     - The CFR passes samples through its full fixed depth unchanged. The stage count,
       thresholds, windows and clipper settings are held but have no effect, and the miss and
       clip events never fire.
   * - CFR pulse store and pulse import
     - Not built. An import to the pulse target ends at once with an import error, and the
       pulse banks stay invalid, so a commit with CFR stages enabled is refused.
   * - Output power detectors, gain ramp and PA protection
     - Not built. ``pa_en`` is low, ``pa_ramp`` is zero and ``pa_fault`` is ignored.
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
   * - CFR: 7.0 dB PAR at 0.01% CCDF with at most 3% EVM
     - Not measurable without the peak engine.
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

Tests that fail
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``latency_cfr_stage_counts`` (``dv/tests/test_top_transmit.py``)
     - A commit with one to three CFR stages needs a valid pulse bank, and the pulse store and
       its import are not built, so the commit is refused. The test is marked as an expected
       failure and does not fail CI.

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
     - Its Python model was written with the RTL by the same designer, so it is not an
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
