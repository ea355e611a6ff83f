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
   * - SymbiYosys proofs of bank atomicity and of the arbiter at top level
     - Not run in CI yet. The capture memory's own test runs one bounded-free (PDR) proof of
       the arbiter's levels and deadline.
   * - Coverage and formal targets (``make coverage``, ``make formal``)
     - Not written yet. Every unit now runs at the top level, so they are the next work. The
       mutant table has its 30 rows, and all of them run in CI.
   * - Unit layouts (``make pnr``)
     - Two layouts have finished, the CFR pulse generator and the AXI manager, and both pass.
       One DUC filter rail was still being laid out, and the CFR peak engine, clipper and
       pulse store were synthesized only. The other units are in no layout yet. The README,
       section Place and route, lists them with the reasons.
   * - Gate-level checks on the one-chain netlist (``make gl-reset``, ``make gl-sim``)
     - Not run, because no run of ``make synth`` has finished the one-chain netlist. Both
       checks have run and passed on the synthesized AXI manager only.
   * - Whole-build synthesis and timing
     - ``make synth`` now synthesizes each distinct module once and links them, but no run
       has finished yet. On a shared machine it was stopped before the DUC, CFR, DPD, time
       alignment and the adaptation engine were synthesized, so neither build has been timed
       whole, and the README gives figures for the other modules only.

Timing
------

Setup timing before layout has been run per unit (``make timing``), where every data path
meets 2.713 ns. The figures have no wire load and an ideal clock, and neither hold timing nor
the fast corner was checked. The whole-build timing of ``make synth`` is not done yet (see
above), so the paths between units have not been timed since the adaptation units were
wired in. The layout flow (``make pnr``) times both corners after routing. So far the CFR
pulse generator and the AXI manager have been routed, and both meet both corners.

Each layout holds one unit or part of one, so no path between units is timed after routing.
Its ports get a budget instead: a third of the period on each side, and a 20 ps minimum
delay taken from the clock pin of one register of the unit. The budget assumes that the
neighbouring registers see the same insertion delay as that register, which only a layout of
the whole chain can confirm.

The reset now reaches each unit from its own leaf of a registered tree, and no leaf drives
data logic. ``make synth`` lists every reset net with the number of reset pins it drives and
does not time them, because their recovery and removal checks only mean something once the
reset buffers are placed. Whether they close is known only after layout.

Continuous integration time
---------------------------

``.ci/run`` aims at ten minutes. On a clean clone with an empty HOME, on a machine with 8
cores, it took 1,163 seconds (about 19 minutes) and ended with 308 passed and 0 failed. One
unit synthesis ran on the same machine at the time. The tests alone took 19 minutes with the
mutants beside them, and the longest single tests are the four-chain adaptation test (about
12 minutes with its build), the CFR target test and two full-load capture tests (about 10
minutes each). The aim is missed. Limited to 2 cores, an earlier run without the adaptation
tests took 39 minutes.

Tests that fail
---------------

No test of ``make test`` fails or is marked as an expected failure.

The CFR stage test ``miss_chain_7`` now drives bank switches closer together than the stage
accepts, and it passes when the stage's input check (``a_bank_switch_spacing``) stops it.

Weaknesses
----------

These were found while building and testing the units. None of them makes a test fail.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - weakness
   * - capture writer budgets
     - A writer that has not pushed for four cycles is outside its budget, so the tail of a
       capture always leaves its FIFO. A writer that pushes below full rate is outside its
       budget in the gaps between its pushes too, and then takes round-robin turns that its
       budget would have refused.
   * - capture length change
     - A new length waits until every slot is free and no allocation is requested in that
       cycle, so software must stop starting captures for it to take effect.
   * - ready after reset
     - The pulse write port of each CFR stage and the job port of time alignment take their
       first transfer in the second cycle out of reset, one clock after the other ports,
       because their ready is registered. No source can offer them anything earlier.
   * - reset copies of the DUC and DPD
     - Their port logic takes a copy of the release (``out_of_reset``) from its own tree
       leaf. A testbench that drives these units on their own must drive it together with
       ``rst_n``, and only the assertions on the ports (``a_tready_on_strobe``,
       ``a_no_write_in_reset``) check that the two agree.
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
       against a bound of 32.
   * - CFR pulse bank switches
     - A stage keeps its generators supplied with pulse rows only while bank switches reach
       it at least 512 clocks apart. The chain always meets this, but a stage used on its
       own must be driven to meet it, and only an assertion checks it.
   * - coefficient manager unit test
     - Its NumPy reference of the judge, the damping and the LUT conversion was written
       together with the RTL. The top-level tests use the independent model
       (``dv/model/mtp_model/coef.py``), which agrees with it on 200 random layouts, and
       compare each job's end and baseline with it. A one-ulp error in the 10^0.2 constant of
       the judge is not caught by any test.
   * - alignment stages
     - A few control stages are wider than one 32-bit add: the ``lg()`` priority encoder and
       shift (65 bits, no carry chain), the delay-step test (a 12-bit subtract and two
       compares) and the power maximum (two compares into a mux). ``make timing`` meets
       2.713 ns with them. The power search runs after each pass, which costs about 30
       clocks a pass, and the Farrow filter has 96 small multipliers (20 x 7 bits).
   * - Gram accumulators and throughput
     - The 348 accumulators of 96 bits are flops, because no macro fits their shape. Every
       stream beat takes ceil(entries / 16) clocks, also a beat that is not a term, and the
       normalization walks the accumulators twice.
   * - solver schedule
     - For M = 24 the pipelines issue in about 5,200 of the 9,434 clocks. Each column still
       waits for its pivot, reciprocal square root and scaling before the next begins.
   * - reciprocal square root
     - The seed table and Newton steps were checked exhaustively over all 2^24 significands
       on a Python model of the RTL (worst relative error 2^-23.8). The RTL itself is
       checked on about 9,800 values.
   * - step error bound
     - At lambda = 2^-8 the specification's bound on the step is loose (about 1e-3) and
       would not see one dropped Gram term. The adapt unit test therefore also runs at
       lambda = 1 and checks the normalized Gram bit-exact at the solver's load port, which
       is an internal signal.
   * - closed-loop tests
     - Each test runs one fixed sequence of jobs. A tone is rejected by the alignment
       (low confidence or a delay step) before the Gram at top level, and silence fails
       screening as a flatline, so the pivot test is exercised in the adapt unit test only.
       The loss check of the four-chain test rests on exports that match, jobs that pass
       their capture and the design's assertions, not on a comparison of each capture with
       a model. The layout-change test does not check that no capture straddles the commit
       marker, the delay step lands within about 128 clocks of sample 1,200, and no test
       shows a fully dropped capture rejected.
   * - write-back into the pending struct
     - When adaptation is switched off, the last good bank number goes into the committed,
       pending and shadow fields. The pending case has no test.
   * - LUT write merge
     - The merge of the manager's and the import's LUT writes at the top level has no unit
       test. It is exercised by the closed-loop tests only. Verilator reported a false
       combinational loop through it once, and its ready logic was split since.
