Test plan
=========

Tests are cocotb testbenches on Verilator, run by ``make test`` through pytest. Each is
self-checking against the reference model or an independent Python reference, on fixed
seeds, with assertions on, random initial state and a simulated-time watchdog. The tables
below name the test files. A line marked planned has no test yet.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - file
     - cases
   * - ``dv/units/common``
     - FIFO order, count and backpressure; both RAM wrappers in behavioural and macro views;
       synchronizers; reset tree assertion and release clock; delay; magnitude on corners and
       220,000 random samples; reciprocal on all 65,536 inputs
   * - ``dv/units/cfg``
     - reset values and access types against the header, unmapped addresses, commit snapshot
       (DR-3), commit timing, import acceptance and bank validity (DR-2, R2-5), commands,
       counters and interrupts, reset in traffic, both builds
   * - ``dv/units/duc``
     - mixed traffic with commits, full scale, reset in traffic, filter response against
       SciPy, NCO spurs, random configurations
   * - ``dv/units/cfr``, ``dv/units/out``
     - exact depth of data and marker, slice loads, saturation, disabled chain, reset in
       traffic
   * - ``dv/units/dpd``, ``dv/units/dpd_tb``
     - a basic test, and the predistorter's own testbench: random LUTs on every
       branch, bank swaps under writes with a check that no pair mixes banks, latency in
       every mode, reset in traffic
   * - ``dv/units/obs``
     - captures against the real capture memory, DC removal, marks and counts, flatline,
       ratio window, marker discard and retry, no free slot, reset in a capture
   * - ``dv/units/cap``, ``dv/units/cap_arb``
     - memory through every port, slots and DR-7, a PDR proof of the writer levels and
       deadline, and the arbiter's own testbench against an independent cycle model, with
       the export share in every window
   * - ``dv/units/dma``
     - every export region and length, outstanding bursts, refusals, write and read errors,
       LUT and coefficient import, reset in a transfer
   * - ``dv/units/align``
     - results and aligned stream bit-exact with the model over lag ranges 0 to 1023, delays
       0 to 511, all 64 phases and N = 2,048 to 8,192, with marks, noise and grant gaps; delay
       steps at sample 1,200 (R2-1, R3-1), noise-only and flatline feedback, idle after a
       reject (R3-3), aborts in every pass, reset in a job, a job in the first cycle after reset
   * - ``dv/units/fp``, ``dv/units/nmse``, ``dv/units/solve``
     - add, multiply, reciprocal square root and conversions against NumPy float32 with
       flush, special values and every corner class; the NMSE task against float64; the
       solver against a float64 Cholesky within the stated bound, pivots just above and below
       the threshold, rank-one and zero matrices, aborts, reset mid-solve
   * - ``dv/units/adapt``
     - normalized Gram bit-exact at the solver's load port, the step within its bound, 1 to 24
       coefficients and all 255 branch patterns with the cross term d = 0 beside tap 0
       (R2-3), tone and silence rejected at the pivot test (DR-6), layouts out of range,
       aborts at 11 points, reset mid-solve, the first access after reset
   * - ``dv/units/coef``
     - judge cases and their one-ulp edges, damping and LUT entries bit-exact with a NumPy
       reference, bank swap and rollback, three rejects to freeze and unfreeze, aborts in
       every step, a commit change at acceptance, import and readback, reset in a job, random
       jobs

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - file
     - cases
   * - ``dv/tests/test_top_transmit.py``
     - one NR carrier in bypass and through an identity LUT, four chains with random
       configurations, underflow, latency in every mode (with CFR stages on: known issue),
       layout change, DR-3, image rejection and NCO spurs, register reset values and access
       types, PSLVERR, reset in traffic, APB in the first cycle after reset
   * - ``dv/tests/test_top_capture.py``
     - capture export bit-exact with the loopback, full load at windows of 256 and 4,096
       with the export share, AXI backpressure and errors, LUT import through the DPD,
       DR-2, R2-5, DR-7, reset in a capture and an export, screening, marker discard
   * - ``dv/tests/test_top_one_chain.py``
     - the reduced build: registers, absent chains, one carrier, reset, capture and export
   * - ``dv/tests/test_harness.py``
     - the harness against a stand-in of the top level
   * - ``dv/tests/test_top_adapt.py``
     - closed loop through the PA model on the one-chain build: loop delay and uncorrected
       ACLR, no job before a request, the predistortion target, 30 dB SNR with saturated,
       dropped, delay-stepped and misaligned captures, silence and a single tone frozen after
       three rejects (DR-6), PA fault during a trial (DR-1), flatline and saturation, carrier
       gain commit with a trial on air (DR-4), gain commit during correlation (R2-6),
       adaptation off in the update step (R2-4), over-power and three failed captures during a
       trial (DR-1), reset in a job with an access in the first cycle after reset
   * - ``dv/tests/test_top_align.py``
     - an alignment job on the one-chain build beside full-load writers and export: no sample
       lost, export share per window, alignment registers equal to the model
   * - ``dv/tests/test_top_sched.py``
     - adaptation registers after reset, rejects to freeze and unfreeze, the capture-length
       gate of the scheduler
   * - ``dv/tests/test_top_adapt_four.py``
     - four chains adapting while exports of a held slot run back to back, with every export
       intact and the jobs in round robin
   * - ``dv/model/test_coef_model.py``, ``dv/model/test_pa_model.py``
     - the coefficient manager model (single-precision rounding, conversion, judging, freeze)
       and the PA model (blocks, compression, ACLR, three cycles of the specified adaptation
       through the models alone)

Planned
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - area
     - case
   * - adaptation
     - delay step at sample 1,200 of a 2,048-sample capture with no baseline (R2-1)
   * - adaptation
     - 30 dB feedback SNR, unchanged bank and a bank 2 dB worse, judged over several
       captures (R2-2, DR-5)
   * - adaptation
     - a capture in flight across the marker of a transmit commit with adaptation on, at top
       level (the discard itself is covered by ``commit_marker_discards_capture``)
   * - adaptation
     - single tone reaching the pivot test at top level; the alignment rejects a tone
       before the Gram, so no top-level case sees ``CausePivot``
   * - capture
     - capture length change while the engine owns a slot (DR-7)
   * - formal
     - SymbiYosys proofs of bank atomicity and of the arbiter's no-loss and deadline
       properties at top level
