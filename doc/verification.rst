Verification
============

Reference model
---------------

The reference model is the Python package ``mtp_model`` in ``dv/model``. It computes the DAC
output of one transmit chain from the samples offered at its two carrier ports and the list of
configurations that apply, with the arithmetic of the Transmit path specification. It knows
nothing of clock cycles. A carrier sample is indexed by its strobe k, a composite sample and a
DAC pair by n = 3k + p, and a DAC sample by j = 2n + lane. The tests turn these indexes into
clock cycles with the fixed latency, so pair n is expected at the DAC in cycle c0 + 688 + n,
where c0 is the cycle of strobe 0. A bit-exact comparison at that cycle also checks the latency.

The model is vectorized with int64 numpy arrays. A chain with two carriers, every predistorter
branch enabled and 100,000 strobes (300,000 pairs) takes about 1.2 s. The constant tables are
read from the Constant tables document itself, so the model and the document cannot drift
apart.

A configuration (``ChainConfig``) holds the chain enable, two carriers (enable, class, NCO word,
gain), the CFR settings, the predistorter settings and the output gain. A ``Schedule`` lists the
configurations by the strobe k0 from which each applies. The first entry starts at strobe 0 and
is the reset configuration, and each later entry is a commit whose k0 the test reads back from
``COMMIT_STAMP``. The LUT contents are passed as an array of (bank, branch, entry, rail).

``run_chain`` returns the DAC pairs, ``dac_valid`` for each pair and every intermediate stream
(accepted samples, filter, mixer and gain outputs, composite, half-band output, actuator output).
It also returns the transmit events per index, which sum to the counters of the register map.

==================  ============================================================
event               counted per
==================  ============================================================
``underflow``       strobe where an active carrier has ``tvalid`` low
``sum_sat``         composite sample where either rail of the carrier sum clamps
``hb_sat``          pair where either rail of z[2n] clamps
``dpd_sat``         DAC sample where either rail of the actuator output clamps
``out_sat``         DAC sample where either rail of the output gain clamps
==================  ============================================================

The transmit model's ``run_chain`` leaves the CFR out, which is exact for the tests that keep
every stage and the clipper off. Tests with the CFR on use ``cfr.run_chain_cfr``, which runs
the CFR model of the section CFR tests in the same place in the chain. A wide pair has its own
entry points, described in the section 400 MHz mode model.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where the specification leaves a choice, we took the readings below.

* A carrier "becomes active" when its own enable and its chain enable are both set after a
  commit and not both before it, so enabling the chain also restarts the NCO phase.
* The predistorter settings (bank, branch enables, cross-term delays and bypass) all apply per
  pair, like the bank, and an actuator output in bypass never counts as saturated.
* A waiting APB transfer completes in the second cycle out of reset (cycle 1), because
  ``pready`` is low in cycle 0. Interface (section Reset) and Configuration unit (section APB
  access) agree on this, and the tests check it.
* Every carrier is disabled after reset, so no carrier transfer can happen in the first clock out
  of reset. The reset test holds ``tvalid`` high from that clock and checks that ``tready`` stays
  low until the first commit.
* The NCO spur limit of the specification (-80 dBc) is checked in the DUC unit test. The
  top-level spur test reports the spur-free range at the DAC port and holds it to the value
  computed from the model output.

Stimulus
~~~~~~~~

NR carriers come from py3gpp. ``nrSymbolModulate`` maps random bits (QPSK to 256-QAM, fixed seeds)
onto every subcarrier of the 51, 106, 162 or 273 resource blocks of the carrier's class, and
``nrOFDMModulate`` builds the symbols with 30 kHz spacing and a 4,096-point transform directly at
122.88 Msps, so no resampling is needed. The waveform is scaled to an RMS level 15 dB below 16-bit
full scale in the top-level tests and rounded to integers. One symbol with its cyclic prefix is
4,448 samples.

Model tests
~~~~~~~~~~~

The model has its own pytest files in ``dv/model``. They check the properties that the
specification states, with independent computations where one exists.

============================================  ===================================================
test                                          check
============================================  ===================================================
``test_duc_matches_convolution``              fcw = 0 and unity gain in every class against
                                              ``numpy.convolve`` on the upsampled input, exact for
                                              inputs that are multiples of four and within one LSB
                                              otherwise
``test_halfband_matches_upfirdn``             half-band output against ``scipy.signal.upfirdn``
``test_identity_lut_gives_input``             identity LUT gives y = z on random full-range samples
``test_identity_lut_equals_bypass_at_dac``    identity LUT and bypass give the same DAC words
``test_nco_*``                                table end points, accuracy, phase accumulation,
                                              the phase reset rule across commits
``test_commit_splits_at_sample_index``        a commit changes the output from pair 3 * k0 on
``test_underflow_inserts_zero_and_counts``    zeros and counts per missing ``tvalid``
``test_duc_figures``, ``test_halfband_*``     ripple and image rejection of the tables
============================================  ===================================================

The filter check computes the passband ripple and the image rejection of each table, with the
stopband starting where the first image begins (122.88 MHz less the passband edge for the DUC,
368.64 MHz less the passband edge for the half-band filter). It requires the stated figures to
within their rounding, and a rejection no more than 6.02 dB (one coefficient bit) below a
``scipy.signal.remez`` design of the same length and band edges, searched for the same ripple
and rounded to 16-bit taps. The figures below come from ``test_model_filters.py``, which
``make test`` runs.

=============  ==========  ===========  ===============  ===================
filter         ripple, dB  stopband     rejection, dB    remez design, dB
=============  ==========  ===========  ===============  ===================
DUC class 0    0.0002      113.34 MHz   87.41            86.71
DUC class 1    0.0003      103.38 MHz   84.75            87.70
DUC class 2    0.0003      93.38 MHz    84.65            87.90
DUC class 3    0.0405      73.74 MHz    71.46            71.46
half-band      0.0020      268.64 MHz   78.27            78.27
=============  ==========  ===========  ===============  ===================

Top-level transmit tests
~~~~~~~~~~~~~~~~~~~~~~~~

The top-level tests in ``dv/tests`` run on the harness with ``NumChains`` = 4. Each test starts
the carrier players before the commit that enables its carriers, so the first transfer falls on
the commit strobe k0. Every recorded DAC clock is compared with the model, including the clocks
before the first pair, which must show ``dac_valid`` low and zero data. Every commit is also
checked against the rule of Configuration unit, section Commit, so its stamp must be the first
strobe at least two cycles after the commit write and at least 233 strobes after the previous
marker. The transmit tests clear the event counters once the pipeline has run a full latency
after reset and then compare them with the model's events, and the register tests check the
counters before that. The three ``out_sat`` cases keep every count from reset instead.

===================================  ==========================================================
test                                 check
===================================  ==========================================================
``one_carrier_bypass``               one 100 MHz NR carrier on chain 0, predistorter bypassed,
                                     bit-exact, latency and event counters
``one_carrier_identity_lut``         the same through an identity LUT imported into bank 1
``four_chains_random_seed1``, ``2``  two carriers per chain on all chains, random classes,
                                     offsets, gains and modulations on fixed seeds
``four_chains_random_lut``           the same with random LUT banks, branches and cross terms
``carrier_underflow``                gaps and a stream running dry, counters, IRQ_RAW,
                                     IRQ_STATUS, ``irq``, clearing by write
``latency_carriers_and_chains``      688 clocks on each chain with two, one and no carriers
``latency_cfr_stage_counts``         688 clocks with the clipper and with one to three CFR stages
``latency_lut_modes``                688 clocks through the actuator, both banks, all branches
``layout_change``                    two 40 MHz carriers become 100 MHz plus 20 MHz mid-stream,
                                     then a gain-only commit keeps the NCO phase
``quick_commits_dr3``                commit B held behind A, a shadow write and a refused third
                                     commit while B is pending, B exactly 233 strobes after A
``image_rejection_and_nco_spurs``    a tone on the DAC output against the stated class 3 and
                                     half-band rejection figures
``out_sat_counts_samples``           a tone at half the composite rate and an output gain of
                                     2.0 saturate sample 1 of each pair alone: EVT_OUT_SAT
                                     equal to the model's count of saturated samples
``out_sat_counts_both_samples``      the same with a DC carrier, which saturates both samples
``out_sat_after_chain_disable``      the DC carrier with the chain disabled behind it: the
                                     filter tail after the disabling commit counts nothing
``register_reset_values``            every register of every chain against the header
``register_access_types``            RW read-back and byte enables, RO, WO, WC and W1C
``unmapped_and_read_only_errors``    PSLVERR and no effect on unmapped and read-only addresses
``reset_mid_traffic``                outputs idle in reset, an APB read waiting across the
                                     release, ``tready`` low after it, then a bit-exact restart
``apb_in_first_cycle_after_reset``   a write with its setup phase in the first clock out of reset
===================================  ==========================================================

The LUT tests load their banks through the AXI manager import, with the table layout of AXI4
manager, section Table layout. ``latency_cfr_stage_counts`` imports a pulse bank first,
because a commit with one to three stages needs a valid one. Its thresholds are never
reached, so the pulse contents do not show in the output.

Harness
-------

Every top-level test runs on ``mtp_tb`` (``dv/harness``), a SystemVerilog testbench that wraps
``mtp_dfe`` and keeps Python off the per-clock path for the data streams. Python loads sample
memories from files, starts players and recorders with one-clock commands, waits with long
timers and reads the recordings back as numpy arrays. Only the APB driver and the AXI memory
run in Python clock by clock, because their traffic is light. ``mtp_tb`` has the parameters
``NumChains`` and ``SelfTest``. With ``SelfTest`` = 1 it instantiates the stand-in described
below instead of ``mtp_dfe``. The APB, AXI, PA and ``irq`` pins of the design are ports of
``mtp_tb`` with the same names, so a test drives and reads them directly.

``tb_cycle`` counts clocks and is held at zero while ``rst_n`` is low. Every time stamp of the
harness is the ``tb_cycle`` value at the rising edge that samples the event, so a transfer
stamped c and a recorded clock stamped c were sampled at the same edge.

Commands
~~~~~~~~

A command is held on ``tb_cmd`` for one rising edge. ``tb_cmd_mask`` selects players (bit
chain * 2 + carrier) or recorders (bit chain for a DAC port, bit ``NumChains`` for the feedback
port), and file commands take their file name from ``tb_file`` (a packed string of up to 256
characters). ``Harness.command`` returns after the following falling edge, so the file work of
the command edge is done by then.

==========  ====================  ==========================================================
code        command               effect
==========  ====================  ==========================================================
1           ``PLAY_LOAD``         load samples, ``tb_cmd_arg`` of them, into the masked players
2           ``GAP_LOAD``          load one gap bit per sample into the masked players
3           ``PLAY_START``        start the masked players from sample 0, repeating the
                                  loaded samples when ``tb_cmd_flag`` is set
4           ``RECORD_START``      record ``tb_cmd_arg`` clocks, from the next clock, or from the
                                  first clock with valid high when ``tb_cmd_flag`` is set
5           ``RECORD_DUMP``       write the recorded clocks of the masked recorder to a file
6           ``FEEDBACK_LOAD``     load ``tb_cmd_arg`` feedback words
7           ``NOISE_LOAD``        load loopback noise, repeating every ``tb_cmd_arg`` clocks
8           ``DROP_LOAD``         load the loopback drop mask, repeating every ``tb_cmd_arg``
                                  clocks
9           ``FEEDBACK_START``    restart the feedback source in mode ``tb_cmd_arg``
10          ``LOOP``              start (``tb_cmd_arg`` = 1) or stop (0) the PA loop, which
                                  drives the feedback port while it runs
==========  ====================  ==========================================================

Carrier players
~~~~~~~~~~~~~~~

Each carrier port has a player with 65,536 samples of 32 bits ({Q, I}) and one gap bit per
sample. A started player offers sample k and moves on when ``tvalid`` and ``tready`` are both
high. If the gap bit of sample k is set, the player first holds ``tvalid`` low through one clock
in which ``tready`` is high, which costs exactly one transfer opportunity (one underflow on the
real design). The player never lowers ``tvalid`` before a transfer, so it follows the
AXI4-Stream rules. It counts accepted transfers and stamps the first one. Its control state is
reset by ``rst_n``, because a stream source must drive ``tvalid`` low in reset, so a test
restarts the player after a reset. The sample and gap memories keep their contents. A player
started with the repeat flag goes back to sample 0 after its last sample, which the
closed-loop tests use to play one NR slot for as long as a test runs.

Recorders
~~~~~~~~~

Each DAC port has a recorder of 65,536 clocks of {``rst_n``, ``dac_valid``, ``dac_data``}, and the
feedback port has one of {``rst_n``, ``fb_valid``, ``fb_data``}. A recorder ignores ``rst_n``
and logs it as data, so a test can record through a reset and see where it fell. It stamps the
first recorded clock, and index k of a dump was sampled at that stamp plus k as long as no reset
intervened. ``Harness.dump_recorder`` returns a ``Recording`` with ``i0``, ``q0``, ``i1``, ``q1``,
``valid`` and ``rst_n`` per clock. It refuses a recorder that is still recording, and any line
of the dump that does not parse, or a line count other than the recorded count, raises.

Feedback source
~~~~~~~~~~~~~~~

The feedback source models the observation receiver, so ``rst_n`` does not stop it. It has
four modes.

=====  ===============  =====================================================================
mode   name             ``fb_data`` and ``fb_valid``
=====  ===============  =====================================================================
0      off              zero and low
1      file             one 57-bit word {valid, Q1, I1, Q0, I0} per clock, then off
2      file loop        the same, repeating
3      loopback         the DAC pair of the chain on ``obs_sel``, processed as below
=====  ===============  =====================================================================

In loopback the DAC pair of the chain selected by ``obs_sel`` is taken as zero in clocks where
its ``dac_valid`` is low. The sample stream is delayed by ``tb_lb_delay`` samples (0 to 2,047,
so an odd delay moves samples across pair boundaries). Each delayed sample x is multiplied by
the complex gain g (``tb_lb_gain_i`` and ``tb_lb_gain_q``, Q2.14, so 16,384 is unity), and each
rail of the product p is shifted right by s = ``tb_lb_shift`` with rounding half up,
(p + 2^(s-1)) >> s. The noise of the clock (16-bit signed per rail) is added, and the result is
clipped to -8,192 to 8,191. In a clock whose drop bit is set, ``fb_valid`` is low and
``fb_data`` is zero, and ``fb_valid`` is high in all other clocks. The noise and drop masks are
indexed by clocks since ``FEEDBACK_START`` and repeat with their own lengths (length zero
switches them off). ``tb_fb_first`` stamps the first clock of the restarted source. With unity
gain a full-scale 16-bit rail needs s = 16 to land on 14 bits.

Python side
~~~~~~~~~~~

``mtp_harness.Harness`` starts the 2,712 ps clock, resets, and loads, starts, waits for and
dumps the players, recorders and feedback source from numpy arrays. ``Harness.reset`` holds
``rst_n`` low for a number of clocks at any time, from just after a rising edge or from a
falling edge, and releases it just after a rising edge. An APB call made right after it waits
through the release of the reset tree and completes in the second clock out of reset. A test
that needs its setup phase in the first clock out of reset (tb_cycle 4) first calls
``Dfe.first_clock_out_of_reset``. ``mtp_harness.sources`` lists the files of
a build, the stand-in included. The memory files are written to ``harness_files`` in the
simulator's working directory, so a test passes a folder under its build folder as
``test_dir``.

``apb.ApbDriver`` runs one transfer at a time and returns ``pslverr`` (and the read data). A
transfer caught by a reset waits and completes after it, which is what the port interface
requires. It raises ``ApbError`` if ``pready`` is high or unknown in reset, or if it stays low
for ``timeout`` clocks out of reset (64 by default). Between transfers the address, data,
strobes and ``pprot`` carry random values.

``axi_memory.AxiMemory`` is a byte-addressed dictionary behind the AXI4 manager port. It takes
AW, W and AR with seeded random ready, answers B and R after ``b_latency`` and ``r_latency``
clocks with seeded random gaps in ``bvalid`` and ``rvalid``, and accepts W beats ahead of their
AW. Responses come in order. A write burst that touches a range given to ``add_error_range``
gets SLVERR and writes nothing, and a read beat that touches one gets SLVERR. Idle response
payloads carry random values. A reset clears every transfer in flight. While nothing is
outstanding the memory waits for a valid to rise instead of running every clock. The checks
below raise ``AxiProtocolError`` in the memory task, which fails the test. A test that expects
one awaits the task and reads its exception instead.

===============================  =============================================================
check                            violation
===============================  =============================================================
burst type                       ``awburst`` or ``arburst`` other than INCR
size                             ``awsize`` or ``arsize`` other than 4 (16 bytes)
length                           ``awlen`` or ``arlen`` above 15
4 KB boundary                    a burst whose first and last beats lie in different 4 KB pages
``wlast``                        ``wlast`` on any beat but the last of its AW, or missing on it
handshake                        ``awvalid``, ``wvalid`` or ``arvalid`` falling before its ready,
                                 or its payload changing while it waits
unknown valid                    ``awvalid``, ``wvalid`` or ``arvalid`` not 0 or 1 out of reset
valid in reset                   ``awvalid``, ``wvalid`` or ``arvalid`` high while ``rst_n`` is low
===============================  =============================================================

The memory does not check address alignment, ``wstrb``, ``awcache``, ``awprot`` or ID
ordering, and it never reorders responses.

Self-test
~~~~~~~~~

``dv/tests/test_harness.py`` builds ``mtp_tb`` with ``SelfTest`` = 1 and ``NumChains`` = 4 and
runs the cocotb tests of ``tb_harness.py``. The stand-in ``mtp_dfe_selftest`` has exactly the
ports of ``mtp_dfe``. It raises every ``tready`` on every third clock, and in the next clock each
chain drives its two carriers (or zero for a missed sample) as DAC samples 0 and 1 with
``dac_valid`` high. Its APB register file has one wait state at every address with bit 2 set,
and it starts one AXI write burst (W beats ahead of AW, beat k holding the words seed + 4k to
seed + 4k + 3) and one read burst into a buffer that APB reads back. A fault field makes one
deliberately bad write burst, and the stand-in also counts ``fb_valid`` clocks, folds
``fb_data`` into a checksum and keeps the ``pprot`` of the last write. Expected values are
computed in the tests.

=========================  ========================================================================
test                       check
=========================  ========================================================================
``streams_round_trip``     eight players with gaps, every sample back at its DAC port in order, a
                           zero for each gap, transfer counts and first stamps, strobe spacing
``apb_driver``             setup phase in the first clock out of reset, byte strobes, wait states,
                           PSLVERR, ``pprot``, the ``pready`` timeout, a read waiting across a
                           reset, PA pins
``axi_memory_bursts``      a 16-beat write ending on a 4 KB page end and a 12-beat read under
                           backpressure, SLVERR ranges, a reset with a read in flight
``axi_protocol_checks``    early ``wlast``, 8-byte size, FIXED burst, unstable W payload,
                           ``awvalid`` dropped, ``awlen`` 16 and a 4 KB crossing each raise
``feedback_loopback``      1,600 clocks of loopback with an odd delay, gain, rounding, noise,
                           clipping and drops against a Python computation, after a restart
``feedback_file``          file words once and in a loop, and the count and checksum at the pins
``reset_in_traffic``       a reset mid-stream stops the player, shows in the record, restarts
                           ``tb_cycle``, and the stream runs again from sample 0
=========================  ========================================================================

All seven pass when ``dv/tests/test_harness.py`` runs, as it does in ``make test``. The stand-in
cannot produce an unknown valid or a valid in reset, so those two AXI checks are not exercised
here. The self-test builds only the stand-in, and ``mtp_dfe`` itself meets the harness in the
top-level tests.

Arbiter testbench
-----------------

The arbiter testbench in ``dv/units/cap_arb`` drives the four requesters of ``mtp_cap`` and
compares the unit in every cycle with ``arb_model``, a cycle model written from the capture
memory specification (sections Accesses and read latency, Writer FIFOs and Arbitration). The
model holds the window counter, the grant counts, the credits and the pointer, the two writer
FIFOs, the access pipeline and the memory contents. It takes the configuration, the pushes and
the reader requests of a cycle and returns the grant, the levels and the response due in that
cycle. The slot ports are held idle with ``cap_len`` at 0, since the slot logic has its own
tests.

The testbench drives the inputs at the falling clock edge and samples the outputs once they
have settled, so each cycle is driven and sampled once. A writer grant cannot be seen directly
at the ports. It shows in the next level, which is the level plus the push less the grant, so a
wrong writer grant is reported one cycle late with the grant that the levels imply. The checks
of every cycle are below.

==========================  ===================================================================
check                       compared
==========================  ===================================================================
reader grant                ``adapt_req_ready`` and ``exp_req_ready`` against the model grant
writer grant                ``ref_level`` and ``fb_level`` against the model levels
read response               ``rsp_valid`` on both ports and ``rsp.rdata`` against the model,
                            three cycles after the grant
level bound                 no level above 3, from the ports alone
deadline                    a writer at level 3 or more that is not granted is granted in the
                            next cycle, from the ports alone
==========================  ===================================================================

A word that was never written reads as undefined, so for such a read only the timing is
compared. Readers pick one of the last 16 pushed addresses about a third of the time, which
puts many reads right behind the write of the same word.

Tests
~~~~~

============================  =================================================================
test                          stimulus and checks
============================  =================================================================
round-robin example           the model alone, on the two grant sequences of the weighted
                              round-robin example in the specification
``arb_random``                60 phases that cycle through the window classes, then a drain
                              and a read-back of every address ever pushed
``arb_export_share``          export requesting continuously under feasible budgets, with the
                              export grants of every window held to the budget
``arb_reset``                 20 resets in mid-traffic, then a drain and a read-back
``arb_writer_tail``           writers with a budget of 0 or 1 stop pushing while both readers
                              request continuously, and both FIFOs must empty within a bound
============================  =================================================================

In every test, each window that ran under one configuration is also checked against the budget
rule: the round-robin grants of a requester in the window, counted from the ports and including
the grant of the last cycle, must not exceed its budget. Grants to an urgent writer and to a
writer in its tail (no push in the last four cycles, taken from the testbench's own push log)
are left out. On a copy of the arbiter and model that ignore the budget in the last cycle of a
window, this check fails in ``arb_random``, ``arb_export_share`` and ``arb_reset``.

``arb_writer_tail`` runs 12 rounds with random weights, the writers at full or lower rate for
40 to 400 cycles, then off. The FIFOs must be empty within 5 + 12 x (sum of the effective
weights) cycles of the last push. On the arbiter without the tail rule it fails in its first
round with two words stranded in the reference FIFO.

In ``arb_random`` the window field takes 256, a random value between 257 and 4,095, 4,096, a
value below 256 and a value above 4,096, in turn. Every requester draws its own budget, which is
0, 1 to 8, up to half the window, up to the window less one, the window itself, or a value
above the window up to 8,191. Weights are drawn from 0 to 15. Each writer runs at full rate
(one push every 4 cycles with a random phase), at a random lower rate (gaps of 4 to 24 cycles)
or not at all. Each reader requests continuously, in random bursts or not at all. Half of the
configuration changes fall on a window start and half fall anywhere in a window. At the end the
budgets are opened, both FIFOs are drained and both readers read back every address that was
pushed. Each word must equal the last word pushed to that address, which is taken from the push
log and not from the model. The test also asserts that both writers were urgent together at
least once, that every requester was blocked by its budget at some point and that more than
10,000 reads were compared.

In ``arb_export_share`` the writers run at full rate or at a lower rate, and the adaptation
reader requests continuously or in bursts. We call a set of budgets feasible when the
adaptation budget is at most a quarter of the window and the export budget is at most
W - W/2 - (adaptation budget) - 12, because writers at full rate take half of the window and
up to three words of each FIFO can carry over from the previous window. The test runs eight
budget sets of ten windows at 256 cycles, four sets of three windows at 4,096 cycles and two
sets of three windows at a random length in between. The configuration changes only at a window
start. In each window that ran under one configuration with export requesting throughout, the
number of export grants must be within 2% of W of the export budget (taken as W where it is
larger). The count includes a grant in the last cycle of the window.

In ``arb_reset`` both writers run at full rate, and ``rst_n`` is driven low at a falling edge
for 1 to 4 cycles after 50 to 1,500 cycles of traffic. During reset both levels and both
``rsp_valid`` outputs must be 0. After reset the model starts again from its reset state, with
the memory kept.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The requesters are reset with the unit, so they drop their requests and pushes while
  ``rst_n`` is low. A reader request that was waiting at reset is dropped, and ``req_ready`` is
  not checked during reset.
* A write granted in the cycle before reset is asserted may or may not reach the RAM, because
  reset clears the access register before the write edge. The model accepts either word at that
  address, and the read-back of ``arb_reset`` leaves such words out.
* Words still in a writer FIFO at reset are lost, as the Reset section says, so ``arb_reset``
  reads back against the model memory rather than the push log.

Known limits
~~~~~~~~~~~~

* Reset is asserted and released only at a falling clock edge.
* The assertions of the unit are only seen to stay quiet. No test drives a protocol violation
  (a push into a full FIFO, a push too early, a reader request changed while waiting) to show
  that they fire.
* The window clamp above 4,096 only shows after 4,096 cycles of a phase, so of the three tests
  only ``arb_random`` can detect a missing upper clamp.

Capture tests
-------------

The capture side of the reference model sits next to the transmit model in ``mtp_model``.
``observation`` does the DC removal, the sample marks, the 32-bit capture words and the
screening of one capture, clock by clock where the specification has state. ``capture``
gives the memory layout, the push cycles, the slot ownership with the length in force, and
the start cycles of the regulator windows. ``export`` gives the host byte layout of an export
and of a LUT table and the burst splitting, and ``loopback`` models the testbench's
observation receiver, so a test can predict the feedback port from the transmit model. Their
pytest file ``dv/model/test_capture_model.py`` checks the worked examples of the
specification (the DC filter, the sample location with N = 4,096, the length change, the
burst split of 1,024 beats) and compares the loopback with a sample-by-sample computation.

The top-level tests are in ``dv/tests/tb_capture.py``. A test predicts every word of a
capture from the transmit model and the loopback model and compares the exported host bytes
with it, so the reference region, the feedback region, the marks and the host layout are all
checked bit-exactly. The outcome registers (``CAP_STATUS``, ``CAP_COUNTS`` and the power
sums) are compared with the model's screening of the same window.

========================================  ==========================================================
test                                      check
========================================  ==========================================================
``capture_export_bit_exact``              chain 2 after a switch with 100 settle clocks, DC removal
                                          with a DC offset in the loopback noise, an odd loopback
                                          delay, both regions exported to an address 192 bytes below
                                          a 4 KB boundary, the AW bursts, and the feedback port
                                          against the loopback model
``full_load_window_256``, ``4096``        captures run while the previous capture is exported, every
                                          export equal to the model, and the export words per
                                          regulator window equal to the budget within 2% of the
                                          budget
``writer_budget_zero``                    both writer budgets at 0, a capture alone and one beside
                                          an export, both ending and exported equal to the model.
                                          On the arbiter without the tail rule the first capture
                                          is still busy 40,000 clocks after its start
``axi_backpressure_and_errors``           an export under AW, W and B backpressure, an export with
                                          SLVERR on one burst (``EXP_ERROR``, ``irq``, no data beat
                                          with strobes after the abort, the slot back with its
                                          holder), an import with SLVERR (bank invalid, a commit
                                          selecting it refused with reason 3) and an import under AR
                                          and R backpressure
``lut_import_then_dpd_path``              an identity LUT imported under read backpressure and run
                                          through the actuator, then a random LUT on every branch
                                          with cross terms, bit-exact at the DAC
``dr2_commit_during_slow_import``         three commits selecting a bank while a slowed import
                                          writes it are refused, the DAC output matches the model
                                          without them, and the commit after the import is taken
``r2_5_commit_before_import_writes``      a commit selecting a bank whose import has been accepted
                                          but has received no read data is refused
``dr7_length_change_with_owned_slots``    ``SLOT_FREE`` while slots are held by software and by a
                                          slow export, a capture at the old length, the old slots
                                          exported and compared, and the new length only after the
                                          last release
``reset_mid_capture_and_export``          a reset in a capture window and one during an export, each
                                          followed by an access in the first clock out of reset
                                          (``CAP_STATUS`` read, ``EXP_START`` refused)
``reference_after_reset_is_zero``         a capture started in the first clocks out of reset sees
                                          a zero reference on a disabled chain
``screening_saturated_dropped_flatline``  saturated, dropped and flatlined captures fail with the
                                          model's counts, and their marked words are exported
``commit_marker_discards_capture``        a gain commit whose marker crosses the window discards the
                                          capture, and the retried capture matches the model under
                                          the new gain
========================================  ==========================================================

How the export share is measured
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The export reader's grants are not visible at the pins, so we count them at the AXI port. A
monitor stamps every W handshake, and a memory word counts as moved in the clock of its
second beat. The export specification bounds the words granted but not yet sent at four, so
in any window the moved words differ from the grants by at most four. When the export uses
up its budget well before a window ends, its buffer is empty at the window edges and the two
counts agree exactly. Note that the check allows one word at a budget of 64 and two at 128,
so a window edge that found words in the buffer could fail it although the grants meet the
budget. The window starts follow the arbiter rules, from the first
clock out of reset with the 4,096-clock reset window until the commit marker that sets the
test's window. A window is judged only when an export was running across the whole of it,
because only then does the export request continuously. Each window must then show the
export budget within 2% of the budget, and the test logs the largest deviation. The arbiter
testbench holds its windows to 2% of the window length instead.

Readings of the capture specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The reference writer taps the predistorter input, and we take pair n to be there in clock
  strobe 0 + 648 + n, the DUC, CFR and half-band budgets of the latency table. When the
  exported reference is off by a few clocks, the failure message says by how many.
* The arbiter takes its window, budgets and weights from the committed configuration, so a
  new window applies from the commit marker.
* The export host address is taken from ``EXP_ADDR_LO`` and ``EXP_ADDR_HI`` as written, with
  bits [3:0] ignored.

Results
~~~~~~~

The export share below was measured by the two full-load tests, which ``make test`` runs on
the shipped build with assertions on.

==========  ======  ===============  ===============  ==========================
window      budget  windows judged   largest error    share of the budget
==========  ======  ===============  ===============  ==========================
256         64      20               0 words          0.00%
4,096       128     5                0 words          0.00%
==========  ======  ===============  ===============  ==========================

In the 4,096-clock case each export spans about four windows, and the next capture runs only
in the first of them, so most judged windows of that case see the export alone. The
adaptation reader is idle in these tests. ``dv/tests/test_top_align.py`` runs an alignment
job, which reads through the adaptation reader, beside both writers at full load and an export,
so all four requesters are active there.

Predistorter testbench
----------------------

The predistorter has a testbench of its own in ``dv/units/dpd_tb``, written from the
transmit specification and the port list of ``mtp_dpd``. A coroutine drives one composite
sample, the chain configuration and the LUT write port every clock and logs every output.
The checks run on the logs afterwards against the model's half-band and predistorter
functions, applied per commit segment with that segment's LUT contents
(``mtp_model.dpd_stream``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it checks
   * - ``random_luts_bypass_and_lut_modes``
     - random LUTs on every branch, loaded through the write port, random branch enables and
       cross-term delays, bypass, and full-scale input, bit-exact with the event counts
   * - ``bank_swaps_under_writes``
     - 22 commits, each swapping the bank, while new contents are written into the inactive
       bank. Every pair is bit-exact, and for every swap the pairs around it differ from a
       deliberately mixed computation (lanes or branches from the other bank), so a pair
       that mixed banks would be seen. Writes to the selected bank or to a bank still in
       flight are held and land later in order.
   * - ``latency_every_mode``
     - 48 clocks from the marker and from a single impulse in seven modes
   * - ``reset_mid_traffic``
     - a reset with writes running and a marker inside the unit, then a write and a sample in
       the first clock after reset
   * - ``write_in_first_clock_after_reset``
     - the write port takes a write to a free bank in the first clock after reset

Pairs in the first 48 clocks after a reset are not compared, except for their marker bit,
because the actuator's pipeline is not reset and its output is not defined there.

One-chain build
---------------

``dv/tests/test_top_one_chain.py`` runs the reduced build (``NumChains`` = 1) under the same
harness. It reuses the register, reset, one-carrier and ``out_sat`` transmit tests, and adds
checks that the registers of chains 1 to 3 are unmapped, that an import to an absent chain is
refused, that only chain 0's underflow bits can set, that a write in the first cycle out of
reset lands, and a capture of chain 0 exported over AXI and compared with the capture model.

Wide pairs
----------

``dv/tests/test_top_wide.py`` runs the 400 MHz mode on the two-chain build (``NumChains`` = 2,
``rtl/mtp_dfe_2ch.f``), whose only pair is chains 0 and 1, and the mixed-pair case on the
four-chain build. The harness is the same. The lead's and the partner's DAC recorders start on
their own first valid clock, and ``jesd_transport.join_wide`` joins the two recordings into four
samples a clock, the lead's ``s0`` and ``s1`` then the partner's, after checking that both
start in the same clock and that their valids agree in every clock. ``frame_wide_recording``
frames those four samples on a link with S = 4, so a frame of 16 octets carries I of samples 0
to 3 and then Q of samples 0 to 3, and the bit-exact case deframes it on 2, 4 and 8 lanes with
separate code.

The model is ``mtp_model.wide.run_wide_chain`` for a wide chain and ``mtp_model.wide.run_pair``
for a pair across mode changes. ``dv/tests/wide_env.py`` feeds them the lead's two port streams
and compares every recorded clock with model clock m = cycle - strobe 0 - 688, all four
samples at once. The test pulses are designed at 737.28 Msps with 509 taps (a sinc per carrier
moved to its offset, a Kaiser window of beta 6 and the centre tap 254 at 32767), split into the
even taps for the lead's bank and the odd taps for the partner's, and imported into both
halves. A LUT is imported into the lead alone. The odd DAC samples of a wide chain are the CFR
output delayed by four wide samples (z[2w + 1] = s[w - 4]), so with the predistorter in bypass
and unity output gain the PAR and EVM are measured on the CFR output itself. The carriers are
taken back to 122.88 Msps with the NCO phase of wide sample 6 * k0 + i set to i * fcw, a
601-tap low-pass filter and decimation by six. ``dv/tests/test_wide_env.py`` checks these
helpers on model data with no simulator.

========================================  ==========================================================
case                                      check
========================================  ==========================================================
``wide_cfr_random_lut_bit_exact``         carriers at -150 and +150 MHz, three stages with the
                                          stress settings and the clipper, a random LUT on all
                                          eight branches: both ports bit-exact, played peaks on
                                          both lanes in every stage (W-1), the lead's miss, clip
                                          and saturation counters equal to the model and the
                                          partner's at zero, the partner's carrier ports
                                          accepting nothing while random samples are offered
``wide_par_and_evm_targets``              the same carriers with the settings of the normal
                                          two-carrier case: PAR at 0.01 % CCDF of at most 7.0 dB
                                          over 131,000 composite samples and EVM of at most 3 %
                                          per carrier, equalized with the path without CFR
``latency_wide_and_normal``               the pair normal, wide and normal again: every clock of
                                          both ports equal to the model, 688 clocks measured in
                                          each segment and the first valid clock at t + 688
``mixed_pairs_latency``                   four-chain build, pair 0 wide and chains 2 and 3
                                          normal, enabled by one commit: every port bit-exact at
                                          688 clocks with the same first valid clock
``wide_image_rejection_and_nco_spurs``    a tone at +159.54 MHz: DUC images at least 60 dB and
                                          the stated figure of the wide class 3 set down, the
                                          half-band image at its stated figure, every other spur
                                          at most -80 dBc
``wide_layout_change``                    a new layout with its pulse imported mid-stream into
                                          the idle bank of both halves, bit-exact across the
                                          commit, with peaks played after it
``mode_change_rules``                     REASON 4 with CHAIN and MODE_CAUSE ENABLE while a chain
                                          is enabled, in the commit that disables it, in one that
                                          enables it and when leaving with the partner's own
                                          enable set; nothing changes on a refusal; after a change
                                          every bank of the pair invalid, old banks refused with
                                          REASON 2 and 3, a LUT import to the partner refused
``mode_change_starts_clean``              both chains busy with CFR and eight branches in normal
                                          mode, then wide as early as the rules allow: the first
                                          wide clocks equal a model started from reset
``bank_switches_and_imports_in_traffic``  three swaps of pulse and LUT banks, each bank re-imported
                                          right after the swap that leaves it, while it drains:
                                          every window bit-exact with a model in which each peak
                                          reads the contents of its own window, and around a swap
                                          every clock all from one LUT bank on both ports
``pa_fault_lead_pin``                     the lead's pin mid-traffic: the four samples of a clock
                                          follow the ramp of the fault timing table, zero within
                                          16 clocks, pins and PA_STATUS as specified
``over_power_each_half``                  a threshold first crossed on a lead sample, then (after
                                          a reset) on a partner sample: zero within 16 clocks of
                                          the sample leaving the predistorter
``partner_pin_ignored``                   the partner's pin high for 600 clocks changes no sample,
                                          pin, status or interrupt
``reset_in_wide_traffic``                 ports closed in reset, a PAIR_CTRL write in the first
                                          clock out of reset without a wait, reset values, and a
                                          bit-exact restart in wide mode
``queue_full_miss_w2``                    half length 7 and a window of 0: the queue-full drops
                                          counted from the model's peaks are above zero and
                                          EVT_CFR_MISS0 equals the model (W-2)
``mode_change_in_flight_w3``              after an update on chain 0: refusals with TRIAL, JOB and
                                          CAPTURE during a job's capture, with TRIAL and JOB while
                                          it is in the engine, with JOB after the pair is disabled
                                          if the engine still shows the job, and with IMPORT during
                                          a slow import; after the change the baselines, trials
                                          and coefficients cleared and old banks refused until new
                                          imports (W-3)
``partner_lut_import_refused_w4``         LUT imports to both banks of the partner and a
                                          coefficient import refused with IMP REASON 4 and no AXI
                                          read, a pulse import to the partner accepted, the
                                          output bit-exact on the lead's bank (W-4)
``partner_pulse_import_in_use_refused``   with the pair on pulse bank 1 and the partner's own,
                                          unused struct committed with bank 0, pulse imports into
                                          bank 1 of either half refused with IMP REASON 2 and no
                                          AXI read, and bank 0 of the partner still imported
``average_block_sum_w9``                  every sample at (-32768, -32768) for a whole block of
                                          2^15 clocks: the block sum of 2^48 raises the average
                                          event, the ramp falls from the block end + 5 and
                                          PA_STATUS shows the average cause alone (W-9)
``window_zero_w8``                        two stages with ``win_half`` 0 on the wide chain,
                                          bit-exact with the model's window of one sample, at
                                          most one peak a clock, miss counters equal
``wide_pulse_halves_w10``                 the odd taps of a new pulse imported alone into bank 0
                                          of the partner clear bits 0 and 2 of BANK_VALID during
                                          the import and set only bit 2 after it, a commit of bank
                                          0 with stages on is refused with REASON 2, and after the
                                          lead's even taps the switch plays the new pulse
                                          bit-exact (W-10)
``wide_lead_adapt_refused_w6``            ``adapt.enable`` on the lead refuses a mode change and a
                                          commit of a wide pair with REASON 5, CHAIN 0 and no
                                          pending struct, and the wide output stays bit-exact
                                          across the refusal (W-6)
``wide_pair_bypass_smoke``                CFR off and the predistorter bypassed: both ports carry
                                          the wide stream, the gap between the carriers at most
                                          -50 dB
========================================  ==========================================================

Mutants
-------

The mutants are deliberate test bugs. Each row of ``dv/mutants.tsv`` is a one-line fault on
a line drawn with ``shuf`` from a unit's RTL, half of them from control logic, with the
fault chosen from a fixed list of operators by ``scripts/mutants.py draw``. The table was
committed before any run. ``scripts/mutants.py run`` applies each row to a copy of ``rtl/``
and runs the row's test against it, which must fail. A build failure or a wall-clock time-out
does not count as caught, while a test's simulated-time watchdog does. A row whose line moved
is applied to the nearest line with the same text, where runs of white space count as one
space, so a line that the formatter realigned (M44) still matches.

To save time, a mutant first runs only the test case that caught it before, listed in
``dv/mutants_nodes.tsv``, and where the table names a cocotb case, only that case (the
simulation reads it from ``MTP_CASES``). If that run passes, the row's whole test file runs
after it. ``scripts/mutants.py nodes`` writes the table. It runs the whole file on the
mutant, takes the quickest failing test and its quickest failing cocotb case, and keeps the
case only when that case on its own passes on the unchanged RTL and fails on the mutant.

The 30 mutants are shared out per unit: common 2, cfg 3, duc 3, cfr 3, dpd 3, out 2, obs 2,
align 2, cap 3, adapt 3, coef 2 and dma 2. A unit's share joins the table when its own tests
first pass. Row M16 left the table because a later change deleted its line, and M24 was drawn in
its place. Rows M06 and M07 left it when the output stage was rewritten for PA protection, and
M25 and M26 were drawn in their place. Rows M28 and M33 left it when the reset of the data
registers on their lines was removed, and M34 and M35 were drawn in their place.

The RTL of the 400 MHz mode got its share in a second draw of eleven, from the lines that the
mode added (``scripts/mutants.py draw --since``): cfr 4, cfg 3, out 2 and dpd 2, each with
the test of the file it lies in. Row M26 left the table when the output stage was rewritten
for the 16-clock fault path, which removed its line. Its replacement was drawn twice on an
elaboration check (``if (LatOut != ...) $error``), which slang and Yosys refuse to elaborate
when it is inverted, so M47 and M48 left the table as rows that do not build, elaboration
checks are now left out of the draw like assertions, and M49 was drawn in their place.

A mutant that survives gets a new test, or an equivalence proof with eqy whose configuration
is in ``dv/mutants_equiv``, with the proof noted in the row:

* M10 changes the default of a response struct whose only field is assigned right after, and
  eqy proves it equivalent.
* M17 changes ``>`` to ``>=`` in a saturation whose limit is the value it returns, and eqy
  proves it equivalent.
* M38 sets the reset value of a CFR generator's ``play_high_q`` to ones. Its one reader is
  gated by ``play_q``, and the start that sets ``play_q`` loads it. A direct miter of the two
  generators did not close in 25 minutes of abc pdr, so ``M38.sby`` proves by k-induction, in
  both designs, that ``play_high_q`` holds the last start's value while ``play_q`` is set,
  which with that one reader makes every output equal. The same run with a gate that loads a
  wrong value at the start does not prove.
* M39 sets the reset value of the peak qualifier's ``wide_above_q`` to ones. Its one reader
  is gated by ``enable_cmp_q``, which is clear in the clock after reset. ``M39.sby`` proves a
  miter of the two qualifiers equal with abc pdr, unbounded, and the same miter against a
  gate whose ``enable_cmp_q`` is stuck at one fails at step 33.

One survivor is waived, and the rules allow two. M26 was waived too until its line left the
table:

* M12 sets the reset value of the DUC's three-clock strobe delay to ones. The delay refills
  with the real strobe within three clocks of reset, while every carrier is still inactive
  and the NCO word is still zero until the first commit, so no output can differ. eqy pairs
  the register in both designs and reports its next-state functions as different, so it
  cannot prove this, and a partitioned run did not finish in 15 minutes.
* M26 (left the table) set the reset value of the average detector's enable stage to one.
  That value lasted one clock, in which the block mean it gated was still zero.

PA protection tests
-------------------

The output stage protection has its own part of the reference model, ``mtp_model.protect``.
Unlike the rest of the model it runs clock by clock, because the ramp gain, the detectors and
the fault latch depend on time and not only on the sample index. Clock t counts from reset as in
Transmit path, section Output stage, so pair t - 688 is at the DAC port in clock t. The model
takes the y1 pairs that ``run_chain`` returns (the output gain applied, zero where the chain is
disabled), the protection fields of the pair at the DAC port in each clock, the ``pa_fault``
level at each rising edge and the clear pulses. It returns R(t), ``pa_en``, the fault latch with
its three cause bits, the clocks that raise the PA_FAULT interrupt, and the DAC pairs
y = round(y1 * R(t), 14). The protection fields are not part of ``ChainConfig``, so a test gives
them as a second ``Schedule`` of ``ProtectConfig`` entries on the same commit strobes.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The rising edge that starts clock 0 still falls in reset, so the synchronizer first samples
  the pin at the edge that starts clock 1. A pin held high through a reset therefore latches in
  clock 3.
* The average detector uses ``protect_enable`` and ``avg_threshold`` of the pair at the DAC port
  in the clock that ends the block.
* The model takes each PA_CLEAR write as a clear pulse in the clock after its access cycle, and
  every PA_STATUS and IRQ_RAW read is compared with the model in its access cycle, as the
  interface document gives them (section PA control). No read is left out because the model
  changes near it.

Model tests
~~~~~~~~~~~

``dv/model/test_protect_model.py`` checks the model against the rules and the worked example of
the specification.

============================================  ===================================================
test                                          check
============================================  ===================================================
``test_unity_ramp_passes_y1_exactly``         R = 16384 gives y = y1 on random full-range pairs
``test_ramp_rounding_of_negative_samples``    round half up on both signs and at the rail limits
``test_specification_example``                ramp step 256 reaches unity in 64 clocks, a peak
                                              in clock 1000 gives R(1004) = 12288, R(1007) = 0
                                              and ``pa_en`` low from 1007
``test_timing_table_and_bound``               first reduced and first zero R for the peak,
                                              average and pin causes, in 15, 16 and 9 clocks
``test_pin_cause_*``                          pin cause without ``protect_enable``, and the
                                              reset edge of the synchronizer
``test_fault_is_sticky_*``                    latch held after the pin falls, a clear with the
                                              pin high relatches and raises the interrupt again,
                                              ramp up three clocks after the latch clears
``test_clear_*``                              a clear while the detector trips relatches, and a
                                              clear in a quiet clock releases the latch until
                                              the next cause
``test_peak_threshold_*``                     strict comparison, either sample of a pair, off
                                              without ``protect_enable``
``test_average_matches_block_mean``           block events against a NumPy mean of each block
``test_window_change_*``                      the first block after a window change runs from
                                              the previous block end
``test_at_clocks_*``                          pairs, enables and settings placed 688 clocks late
============================================  ===================================================

Top-level tests
~~~~~~~~~~~~~~~

``dv/tests/test_top_pa.py`` runs the cases of ``tb_pa.py`` on the full design. Each case enables
all four chains with one 100 MHz NR carrier each, and the chains without a fault use ramp steps
of 0, 300 and 4000. A monitor samples ``pa_en`` and ``pa_ramp`` in every clock. Over 6,000
clocks from the first pair at the DAC port (2,000 after the restart in the reset case), every
chain is compared with the model clock by clock in its DAC data, ``dac_valid``, ``pa_en`` and
``pa_ramp``, which must equal R(t). The zero bound is measured on the recorded DAC data itself.
The last nonzero pair must come less than 32 clocks after the pin change, or after the
over-power pair left the predistorter (8 clocks before it is at the DAC port, and for a block,
its last pair).

==============================  ===============================================================
test                            check
==============================  ===============================================================
``pin_fault_mid_traffic``       pin of chain 2 raised at a random clock and phase, with
                                PA_STATUS and IRQ_RAW read back to back across the clocks in
                                which they rise. IRQ_RAW and ``irq`` show the fault. Two clears
                                with the pin high relatch and raise the interrupt again, and
                                IRQ_RAW is read exactly 2 and 3 clocks after their access cycles
                                (0, then 1). The latch holds after the pin falls, and a clear
                                then ramps the chain up at 256 per clock
``peak_over_power``             chain 0 with the peak threshold at the largest sample power of
                                its stream at carrier gain 8000. Commits raise the carrier gain
                                to 24000 and take it back one marker later. A clear during the
                                high gain, then a clear after it, with the same checks
``average_over_power``          the same on chain 3 with 256-clock blocks and the average
                                threshold at twice the largest 256-pair mean at the low gain
``ramp_steps_at_enable``        steps 0, 3, 100 and 5000 on chains 0 to 3, which reach unity
                                after 1, 5,462, 164 and 4 clocks
``reset_with_latched_fault``    chain 0 latched by its pin and chain 2 by the peak detector,
                                then a reset mid-cycle with the pin high. ``pa_en`` and ``irq``
                                are low in reset. A PA_STATUS read with its setup phase in the
                                first clock out of reset completes without a wait state and
                                reads 0. Chain 0 relatches from its pin and chain 2 does not, and
                                ``pa_en`` and ``pa_ramp`` are zero. The pin then falls, chain 0
                                is cleared, and all chains restart at ramp step 64, bit-exact
==============================  ===============================================================

The five cases and the 13 model tests pass. ``make test`` runs both files, and the PA file
takes about two and a half minutes with its build. The clocks from the reference to the last
nonzero pair, which ``test_top_pa.py`` logs in ``make test``, meet the 32-clock bound of the
specification:

============================  ===================================================  ======
cause                         reference                                            clocks
============================  ===================================================  ======
pin (chain 2)                 the clock in which the pin changed                   22
peak detector (chain 0)       the over-power pair leaving the predistorter         27
average detector (chain 3)    the last pair of the block leaving the predistorter  31
============================  ===================================================  ======

With the clear pulse moved to 2 clocks after the access cycle, ``pin_fault_mid_traffic`` fails
on the DAC data and ``pa_ramp``, and with each PA_STATUS read compared with the model one
clock before its access cycle it fails on the read right after the release clear. Both runs
were made on a copy of the testbench that did not have the exact IRQ_RAW reads, and they
have not been repeated on the present one.

These gaps remain:

* A read has its access phase at least 2 clocks after a PA_CLEAR access, so the latch value of
  the clock right after a clear is seen only through the DAC data and ``pa_ramp``.
* ``irq`` is sampled once per fault case.
* A pin pulse shorter than a clock, a pin change within 40 ps of a rising edge, a chain disabled
  while a fault is latched, and a window change at the top level are not tested. The window
  change is covered by the model tests only.
* After the reset, the relatch of the pin held high is seen only through PA_STATUS and
  IRQ_RAW, because the chain is disabled and R stays zero until the restart.
* Every case runs on one fixed seed.

CFR tests
---------

The CFR model is ``mtp_model.cfr``. ``run_cfr`` takes the composite samples of one chain from
sample 0 after reset, the CFR settings of every sample (``CfrSettings``, built from a
``Schedule`` so that a commit applies from sample 3 * k0) and both pulse banks as integer taps.
It returns the output samples, the peaks of each stage with the generator each one got (-1 for
a miss), and the clip events. The power, peak qualifier, scale and clipper work on whole
arrays, and only the peak queue and the generator allocation loop, from one event (a peak
decided or the head of the queue due) to the next. The pulse length L of each sample's bank
comes with the settings, and a stage plays the indices 127 - L to 127 + L of the pulse. When a bank is rewritten
during a run, the caller passes one pair of banks per version and the version that applies to
each sample.

The transmit model's ``run_chain`` does not call the CFR. ``cfr.apply_to_chain`` takes a result
of ``run_chain``, runs the CFR on its composite samples and recomputes the half-band filter, the
predistorter and the output stage from the CFR output, and ``cfr.run_chain_cfr`` does both
steps. The top-level CFR tests model their chains this way.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* With L = 127 a generator whose last peak was at sample n' is free for a peak at n when
  n - n' >= 255, which is its pulse ending before sample n - 127. With a shorter pulse it is
  free when its last occupied sample is below n - 127 + i0 and its last peak was due at least
  23 clocks earlier.
* A disabled stage qualifies no peak, so it raises no miss event.
* A peak near sample 0 plays only the taps that land on sample 0 or later.
* A peak reads the bank contents written before the commit that applies to its sample. The
  unit tests never commit the selection of a bank while rows into it are still held, and at
  the top level such a commit is refused, because the bank stays invalid until its import ends.

Cancellation pulse
~~~~~~~~~~~~~~~~~~

The test pulses come from ``cfr.design_pulse``. For each carrier of a layout it takes a sinc of
the carrier's occupied bandwidth (12 subcarriers of 30 kHz per resource block) moved to the
carrier's NCO offset, adds the carriers, applies a Kaiser window (beta 6) over the 255 taps and
scales the sum so that tap 127 is 32767 + 0j, then rounds to Q1.15. Each carrier is weighted by
its gain over the square root of its bandwidth, so the cancellation noise falls on each carrier
in proportion to its power. The layouts and settings are in ``dv/tests/cases/cfr_two_carrier.py``.

========  ==========================  ==========================  =========
layout    carrier 0                   carrier 1                   gains
========  ==========================  ==========================  =========
A         100 MHz at -45 MHz, 256QAM  40 MHz at +60 MHz, 64QAM    11000
B         60 MHz at -30 MHz, 64QAM    20 MHz at +70 MHz, 256QAM   12000
========  ==========================  ==========================  =========

Every carrier is at 15 dB below full scale before its gain. Two sets of settings are used:

=============  ======================  ================  =========
settings       stage thresholds        ``win_half``      clipper
=============  ======================  ================  =========
targets        15000, 15000, 15000     3, 3, 3           12150
stress         10500, 9800, 9200       1, 3, 7           9500
=============  ======================  ================  =========

The target settings leave most of the work to the clipper. Lower stage thresholds cost more EVM
for the same PAR, because all of the cancellation noise falls in the carriers, while part of
the clipper's noise falls outside them. The specification sets no out-of-band limit for the CFR
output, and these tests measure none.

Model tests
~~~~~~~~~~~

``dv/model/test_cfr_model.py`` holds a second, plain transcription of the specification that
works one sample at a time with Python integers, and compares the model with it.

==================================================  ================================================
test                                                check
==================================================  ================================================
``test_matches_transcription_with_commits``         four seeds of bursty samples, random pulses and
                                                    five random commits, output and event counts
``test_transcription_sees_misses_and_saturation``   a case with misses in every stage, clips and
                                                    saturated stage outputs, same comparison
``test_isolated_peak_is_cut_to_threshold``          a worked example, a = 10923 for T = 10000 and
                                                    a magnitude of 15000
``test_threshold_is_strict``                        p = T^2 is not a peak
``test_window_and_tie_rule``                        equal neighbours and each window size
``test_samples_before_reset_are_zero``              a peak at sample 1 after a smaller sample 0
``test_generator_allocation_and_free_rule``         the ninth close peak misses, and a generator is
                                                    free 255 samples after its peak but not 254
``test_disabled_stages_pass_through``               ``stages`` = 0 and the clipper off give y = x
``test_clipper_worked_values``                      worked values and magnitudes at the threshold
``test_bank_follows_the_peak_across_a_commit``      a pulse straddling a bank switch
``test_pulse_table_layout``                         rows, beats and the import table agree
``test_pulse_design_fits_the_layout``               over 99 % of the pulse energy in the carriers
``test_chain_with_cfr_off_equals_transmit_model``   ``run_chain_cfr`` with the CFR off equals
                                                    ``run_chain``
``test_chain_with_cfr_reduces_peaks``               three stages lower the largest magnitude
``test_rewritten_bank_applies_from_its_version``    bank versions apply by sample
==================================================  ================================================

``dv/model/test_cfr_queue_model.py`` checks the pulse length, the peak queue and the wide stage
against a third transcription that steps the queue one clock at a time, as the specification
words it, and plays each index on its lane and clock from the tap placement table.

===================================================  ===============================================
test                                                 check
===================================================  ===============================================
``test_normal_stage_matches_queue_transcription``    three seeds of dense bursts with thresholds,
                                                     windows, lengths and banks changing mid-run,
                                                     with misses from late peaks and a full queue
``test_pulse_length_example``                        L = 40 gives i0 = 80, i1 = 167 and taps on
                                                     samples 960 to 1040 for a peak at 1000
``test_shorter_pulses_free_generators_sooner``       nine close peaks: the ninth misses with 255
                                                     taps and two generators serve all with L = 15
``test_full_queue_drops_the_new_peak``               40 peaks in a row with L = 0: 16 queued, 24
                                                     dropped, and eight of the queued ones missed
``test_row_lead_keeps_a_generator_23_clocks``        one-row pulses 8 samples apart rotate over three
                                                     generators, because a generator takes its next
                                                     peak 23 clocks after its last one at the
                                                     earliest
``test_wide_stage_matches_lane_transcription``       three seeds on two lanes, outputs, peaks and
                                                     misses
``test_wide_pulse_placement_against_direct_``        an isolated peak on either lane, L of 127, 60
``convolution``                                      and 3, against x - round(c * U[u], 15) placed
                                                     by one convolution with the 509-tap pulse
``test_overlapping_wide_pulses_against_direct_``     eight overlapping pulses on both lanes against
``convolution``                                      the sum of their placed 509-tap copies
``test_wide_window_of_zero_acts_as_one``             a ``win_half`` of 0 takes the larger sample of a
                                                     clock, lane 0 on a tie, and one of a rising run
``test_wide_generator_pair_held_one_clock_``         a lane-1 peak holds its pair one lane clock
``more_for_lane_one``                                longer
``test_split_wide_pulse_layout``                     even taps to the lead, odd taps to the partner
===================================================  ===============================================

Unit testbench
~~~~~~~~~~~~~~

``dv/units/cfr_tb`` runs ``mtp_cfr`` with one sample per clock. The chain configuration
changes in the clock of each marker and holds until the next marker, at least 700 clocks later,
and the bits outside the CFR slice are random. Both banks are loaded through the pulse write
port before the stream starts: bank 1, then a marker selecting it, then bank 0. Every output
sample is compared with the model at a depth of 616 clocks, the markers must leave with their
samples, and the miss and clip pulses are counted per stage and compared with the model's
events. The stream is followed by 765 zero samples, so that the events of the last pulse tails
are counted too.

================================  ==========================================================
test                              check
================================  ==========================================================
``random_configs_and_commits``    bursty samples, random stage counts, thresholds, windows,
                                  banks and clipper settings over ten commits
``generators_run_out``            peaks 17 samples apart, misses in every stage
``two_nr_carriers``               the composite of layout A from the transmit model with its
                                  pulse and the stress settings, then two stages on bank 1
``bank_switches_straddled``       switches 0 to 1 to 0 with a pulse straddling the first
``bank_rewritten_after_switch``   the same while bank 0 is rewritten right after the first
                                  switch. The rows must be held, the straddling pulses
                                  must use the old taps and later ones the new
================================  ==========================================================

Top-level CFR tests
~~~~~~~~~~~~~~~~~~~

``dv/tests/test_top_cfr.py`` runs on the harness with ``NumChains`` = 4 and imports every pulse
over AXI with target 0. Each test compares every recorded DAC clock with the model bit-exactly,
as the transmit tests do.

==================================  ========================================================
test                                check
==================================  ========================================================
``two_carriers_bit_exact``          layout A on all four chains with three stages, the
                                    clipper and the stress settings, with the miss and clip
                                    counters against the model
``par_and_evm_targets``             layout A on all four chains with the target settings,
                                    the PAR and EVM targets
``layout_change_with_new_pulse``    layout A with its pulse in bank 1, then the pulse of
                                    layout B imported into bank 0 while the stream runs,
                                    and one commit to layout B on bank 0
``latency_stage_counts``            688 clocks with one, two and three stages, with the
                                    clipper, and with the clipper alone, every enabled stage
                                    finding peaks
==================================  ========================================================

The PAR is measured at the composite rate on the CFR output of the RTL. With the predistorter
in bypass and unity output gain, the second sample of each DAC pair is z[2n + 1] = s[n - 4],
the CFR output itself. Each chain records 65,536 clocks. The PAR is the ratio of the power
that 0.01 % of the samples exceed to the mean power, over the samples of all four chains.

For the EVM each carrier is moved to 0 Hz with its exact NCO phase, filtered (301 taps) and
taken down to 122.88 Msps, and each OFDM symbol that lies wholly in the recording (four per
carrier) goes through a 4,096-point FFT after its cyclic prefix. The resource elements are
equalized per subcarrier with the response that the same receiver measures on the model's
composite without CFR, which removes the DUC filter response and the receiver's delay. The EVM
of that path without CFR is reported next to each figure.

The figures below come from the ``par_and_evm_targets`` case, which runs under ``make test``.
The requirement is a PAR of 7.0 dB or less at no more than 3 % EVM per carrier.

========  =============  ==========  ==========  =====================
chain     carrier        EVM, %      symbols     without CFR, %
========  =============  ==========  ==========  =====================
0         0 (100 MHz)    2.45        4           0.05
0         1 (40 MHz)     2.20        4           0.02
1         0 (100 MHz)    2.06        4           0.09
1         1 (40 MHz)     1.53        4           0.02
2         0 (100 MHz)    2.31        4           0.07
2         1 (40 MHz)     1.92        4           0.02
3         0 (100 MHz)    2.22        4           0.07
3         1 (40 MHz)     1.72        4           0.02
========  =============  ==========  ==========  =====================

The PAR at 0.01 % CCDF is 6.87 dB over 262,128 composite samples, against 9.78 dB for the same
samples without CFR in the model. The stimulus is fixed by its seeds, so the figures repeat
exactly, and the margins are small (0.13 dB of PAR and 0.55 % of EVM). The EVM rests on four
symbols of each of eight carriers.

These are not tested: the ``chain`` field of a row write, a row write held only by a
configuration still in flight rather than by a playing pulse, and a reset in the middle of the
stream in the model testbench ``dv/units/cfr_tb``. A reset mid-stream is tested on one stage
(``dv/units/cfr_stage``) and on the depth and markers of ``mtp_cfr`` (``dv/units/cfr``).

400 MHz mode model
------------------

A wide pair is modelled from the samples at the lead's carrier ports and the lead's
configurations, which govern both halves. ``ChainConfig`` carries the pair's ``wide`` bit (set
in the lead's entries) and ``CfrConfig`` the pulse length of each bank (``pulse_half``).
``wide.run_wide_chain`` computes the wide composite s[w] for w = 6k + p, the wide CFR on it, the
half-band output and the predistorter on the 1,474.56 Msps stream v, and the output gain. Its
result gives the lead's DAC port of clock m as samples 4m and 4m + 1 (``lead_pairs``) and the
partner's as 4m + 2 and 4m + 3 (``partner_pairs``), so row m of both is at the DAC port in clock
c0 + 688 + m, as pair n is in normal mode. Settings apply per clock, from strobe m // 3.

The wide DUC reads the four 108-tap sets from the Constant tables document and runs the
interpolation of the transmit model with six phases. The NCO accumulates fcw per wide sample,
which is the lead's and the partner's accumulators of the 400 MHz mode chapter taken together.
The wide CFR (``cfr_wide``) takes the two halves' banks as software loads them, the lead's
with the even taps of the wide pulse and the partner's with the odd ones, and
``cfr_wide.split_wide_pulse`` does the split. The half-band filter and the predistorter are the
normal-mode functions run on the wide streams.

``wide.run_pair`` gives both DAC ports of a pair over a run in which the lead's ``wide`` bit
changes. It runs both chains in normal mode with their wide entries disabled and the wide
chain with its normal entries disabled, and takes each clock from the mode of its strobe. This
is exact because a mode change is accepted only while both chains are disabled, and every
history is zero by the time the other mode starts (Configuration unit, section Why no sample
of the new mode meets the old one).

``protect.run_pair_protect`` runs both output stages of a pair clock by clock. In wide clocks
the lead's stage sees all four samples and its ramp scales both ports, while the partner's
stage takes the lead's fields, keeps summing its own two samples, has its causes held at zero
and drives its PA pins inactive. The block sum is a Python integer, so it never wraps. ``commit_rules`` models the
commit and import checks of the configuration unit on whole structs: the mode change with its
causes, the refusal of adaptation on a wide lead, the effective slices, the bank invalidation
of an accepted change, the partner's LUT validity following the lead, a wide pulse bank that
needs both halves imported, and the refusals of imports and job requests for a wide partner.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* When different chains fail reasons 2 and 3 of a commit, the model reports the lowest failing
  chain, with reason 2 if that chain fails both.

Model tests
~~~~~~~~~~~

``dv/model/test_wide_model.py`` and ``dv/model/test_commit_rules_model.py`` hold the checks of the
400 MHz mode. The filter, spur and half-band checks compute their figures with SciPy from the
taps or from the model output, independently of the model's own arithmetic.

==================================================  ================================================
test                                                check
==================================================  ================================================
``test_wide_duc_matches_convolution``               fcw = 0, every class, against ``numpy.convolve``
                                                    of the input upsampled by six
``test_wide_duc_image_rejection_and_ripple``        ``scipy.signal.freqz`` of each set: at least
                                                    60 dB from 122.88 MHz less the edge, at most
                                                    0.1 dB ripple, and the stated figures
``test_wide_duc_image_rejection_in_the_model_``     a tone at the class 3 edge and its images at
``output``                                          122.88 MHz steps in the model's output
``test_wide_nco_*``                                 the phases of the +150 MHz example, the restart
                                                    at a commit, and spurs of at most -80 dBc from
                                                    ``scipy.signal.periodogram``, through the DUC
                                                    and of the NCO phasor alone
``test_wide_and_normal_commit_at_the_same_row``     a commit at k0 changes DAC row 3 * k0 on in both
                                                    modes, so both keep the latency of 688 clocks
``test_wide_halfband_*``                            the wide stream against ``scipy.signal.upfirdn``,
                                                    and the response at 1,474.56 Msps
``test_wide_predistorter_reaches_the_``             every output of a clock from the port samples
``samples_of_the_lane_table``                       named in the specification's lane table
``test_wide_bank_applies_per_clock``                a bank switch at k0 changes all four samples
``test_pair_mode_change_splices_the_two_modes``     normal, disabled and wide spans of a pair each
                                                    equal their own model
``test_partner_ports_ignored_in_wide_mode``         the partner's carrier ports change nothing
``test_wide_events_count_both_lanes_once``          underflow on the lead, saturation on both lanes
``test_wide_pin_fault_example``                     the pin example: R of 12288, 8192 and 4096, and
                                                    zero on all four samples from clock 2008
``test_wide_peak_on_any_of_four_samples``           a peak on each of the four samples, zero output
                                                    within 60 samples
``test_wide_average_is_the_mean_of_four_samples``   block events against a NumPy mean over four
                                                    samples a clock
``test_wide_clocks_silence_the_partner_*``          the partner's pin and latch in wide clocks
``test_average_block_across_a_mode_change``         a block that spans the change sums the partner
                                                    in wide clocks only
``test_partner_block_sum_runs_on_*``                the partner's own detector keeps summing under
                                                    the lead's fields while wide
``test_full_scale_blocks_latch_both_*``             W = 15 full-scale blocks: a wide sum of exactly
                                                    2^48, and both halves latch in the clock after
                                                    the first normal one
``test_entering_wide_mode_follows_the_examples``    the configuration unit's example, step by step
``test_leaving_wide_mode_*``                        the partner's own enable blocks the way back
``test_mode_change_causes_per_chain``               each cause on each chain of the pair
``test_partner_of_a_wide_pair_follows_the_lead``    job requests, imports and LUT validity of the
                                                    partner
``test_wide_lead_may_not_adapt``                    reason 5 on the lead's own ``adapt.enable``,
                                                    never on the partner's
``test_wide_pulse_bank_needs_both_halves_``         the example of one half imported: bank 0 stays
``imported``                                        out of use until the other half is imported
==================================================  ================================================

The wide DUC image rejection, passband ripple and NCO spur figures measured by these tests:

=============  ==========  ===============  =============
set            ripple, dB  rejection, dB    stated, dB
=============  ==========  ===============  =============
wide class 0   0.0000      88.67            88.7
wide class 1   0.0008      90.36            90.4
wide class 2   0.0003      89.18            89.2
wide class 3   0.0389      71.53            71.5
=============  ==========  ===============  =============

``dv/tests/test_top_wide_model.py`` runs a wide pair on the two-chain build and compares both DAC
ports with ``wide.run_wide_chain``, clock by clock, at the latency of 688 clocks. The pair is made
wide by a commit with both chains disabled, then its banks are imported and the wide chain is
enabled with two 100 MHz NR carriers at -150 and +150 MHz on the lead's ports, while the
partner's ports offer other samples that must never be taken.

============================  ==============================================================
test                          check
============================  ==============================================================
``wide_pair_bypass``          CFR off and the predistorter bypassed
``wide_pair_cfr_and_lut``     two stages on a bank of wide pulses with L = 40 (even taps
                              imported to the lead, odd taps to the partner), the clipper,
                              and random LUT banks on all eight branches with cross terms
============================  ==============================================================

With constant carriers at about -150 and +150 MHz, the largest spur of the wide composite is
-100.9 dBc, outside the images at multiples of 122.88 MHz from each carrier, which reach
-83.5 dBc. The NCO phasor alone, at three words, has its largest spur between -100.8 and
-101.3 dBc. ``make test`` runs these checks, and the figures were read from the same
computations.

Closed-loop adaptation tests
----------------------------

The adaptation tests close the loop around the design through a PA model in Python. The DAC
output of the chain on ``obs_sel`` goes through the PA model block by block, and the PA output
comes back as the feedback after a fixed delay, so the adaptation sees the same kind of signal
as it would in a radio.

PA model
~~~~~~~~

The PA is a memory polynomial with odd orders 1, 3 and 5 and three memory taps, followed by a
soft limiter. A DAC sample d (the 16-bit complex value) is normalized to x = d / 16384, and the
output is

``v[n] = sum over m = 0..2 and k = 1, 3, 5 of a(m, k) * x[n - m] * |x[n - m]|^(k - 1)``

``y[n] = v[n] / (1 + (|v[n]| / A)^(2p))^(1 / (2p))``

with A = 1.0, p = 2 and the coefficients below (``dv/model/mtp_model/pa.py``).

======  ====================  ====================  ====================
m       k = 1                 k = 3                 k = 5
======  ====================  ====================  ====================
0       1.0                   -0.150 - 0.045j       -0.030 + 0.012j
1       0.070 - 0.040j        -0.020 + 0.012j       0.006 - 0.003j
2       -0.025 + 0.015j       0.008 - 0.004j        -0.002 + 0.001j
======  ====================  ====================  ====================

Samples before the loop starts are zero. The model keeps its last two inputs from one block to
the next, so the output does not depend on the block size. The feedback codes are
``clip(round(8192 * y), -8192, 8191)`` for each rail, so a 16-bit DAC sample of 16,384 with no
distortion lands at code 8,192 minus its compression, and the loop gain from the reference
to the feedback on the capture's 16-bit scale is about 2 in amplitude. At the test drive (the
CFR output of the case below, about 5,450 RMS and 13,800 peak) a constant envelope at the
peak is compressed by 1.8 dB and one at the RMS level by 0.2 dB. The uncorrected ACLR at this
drive is 33.5 to 33.9 dBc, inside the 30 to 35 dBc that the PA model is meant to give.

ACLR
~~~~

The ACLR is measured on the noiseless PA output y, not on the feedback. The spectrum is a Welch
estimate at 737.28 Msps with 4,096-point Hann windows and half overlap, over 32,768 samples
(16,384 clocks) taken right after the update under test went on air. Each carrier's channel
power is the sum over its transmission bandwidth (N_RB x 12 x 30 kHz, so 98.28 MHz for class 3
and 38.16 MHz for class 1) around its offset. The adjacent band has the same width and lies one
channel bandwidth (100 or 40 MHz) further out, below the lowest carrier and above the highest.
The ACLR is the lower of the two ratios, in dBc. For the two-carrier case this is the 100 MHz
carrier at -45 MHz against the band centred at -145 MHz, and the 40 MHz carrier at +60 MHz
against the band centred at +100 MHz.

The NMSE that the robustness test calls *true* compares the noiseless PA output with the
predistorter input of the same samples, taken from the transmit model, after the best complex
gain. It is not the corrected NMSE that the engine reports.

Loop in the harness
~~~~~~~~~~~~~~~~~~~

``mtp_tb_pa_loop`` collects the DAC pairs of the observed chain in blocks of 128 clocks. At the
end of a block it shows the whole block on ``tb_loop_out`` and advances ``tb_loop_count``.
``pa_loop.PaLoop`` wakes on that change, which happens once per block, runs the PA model and
the impairments, and answers within the same clock on ``tb_loop_in``. The answer is played from
the fourth clock after the block end, so every DAC pair comes back exactly 132 clocks (264
samples) later. The observation and predistorter pipelines add their own fixed part, and the
total stays well inside the lag range of 512 that the tests configure. A block that has no
answer in time is played as dropped clocks and counted on ``tb_loop_late``, and no test passes
with a late block. The loop keeps running through a design reset.

The impairments act on the feedback only, over chosen ranges of loop clocks:

=============  ================================================================================
impairment     effect
=============  ================================================================================
noise          complex Gaussian noise at a set SNR against the feedback power of the test drive
gain           the PA output scaled before the 14-bit clip, so that peaks saturate
drop           ``fb_valid`` low
flat           a constant feedback code (a flatline)
delay          extra delay in samples, constant or switched on and off inside a capture
=============  ================================================================================

Stimulus
~~~~~~~~

The carriers are layout A of the CFR tests (100 MHz at -45 MHz and 40 MHz at +60 MHz, 15 dB
below full scale), one NR slot of 14 symbols each from py3gpp. Each slot is filtered to its
transmission bandwidth plus 0.5 MHz by zeroing FFT bins over the whole slot, so that the
players can repeat it without a seam and the waveform's own ACLR (about 74 dBc) is far above
the target. The CFR runs three stages at a threshold of 12,000 with a window half length of 3
and the clipper at 12,150. Without the channel filter, the unfiltered OFDM sidelobes alone limit
the ACLR at the predistorter input to about 46 dBc, which would hide the predistorter.

The tests adapt the three memory branches 0, 1 and 2 with orders 4, 2 and 2 (8 coefficients).
The other settings are mu = 128 (a full step), lambda = 2^-20, a pivot threshold of 2^-24,
lag range 512, confidence threshold 1,024 (4.0 in Q8.8), 2,048-sample captures and an interval
that never expires, so every job is started through ADAPT_JOB. With these orders an NR capture
has its smallest pivot near 3 x 10^-7 of the largest diagonal, and a single tone near
1.5 x 10^-8, so the pivot threshold separates the two by a factor of about four each way.

Tests
~~~~~

The cases are in ``dv/tests/tb_top_adapt.py`` (one-chain build) and
``dv/tests/tb_top_adapt_four.py`` (four-chain build), with the bench in
``dv/tests/tb_top_adapt_env.py``. Every job is started with ADAPT_JOB and followed through
CH_ADAPT_COUNT, CH_ADAPT_STATUS, CH_ADAPT_NMSE, ADAPT_CYCLES, ALIGN_LAG and ALIGN_PHASE.

========================================  ===============================================================
case                                      what it checks
========================================  ===============================================================
``loop_delay_and_uncorrected_aclr``       DAC output equal to the transmit model, feedback equal to the PA
                                          model exactly 132 clocks later, uncorrected ACLR 30 to 35 dBc
``no_job_before_request``                 no job starts when adaptation is enabled with an interval that
                                          never expires
``predistortion_target``                  ACLR of at least 45 dBc after three updates, from the identity
                                          set, with the LUT on air checked after each update
``robustness_noise_and_impairments``      30 dB feedback SNR with ADAPT_NOISE_POWER from a capture without
                                          transmit signal, then saturated, sparsely and fully dropped,
                                          delay-stepped and misaligned captures among clean ones, and no
                                          committed update worsening the true NMSE by more than 1 dB
``progress_under_noise``                  30 dB feedback SNR and 2,048-sample captures from the identity
                                          LUT, the ACLR and the true NMSE after every job, no committed
                                          update worse by more than 1 dB, and the jobs to reach 45 dBc
``singular_gram_freezes``                 silence after an update: three rejects, FREEZE, last good bank
``single_tone_rejected``                  a single tone is rejected three times and freezes the chain
``pa_fault_mid_adaptation``               PA fault pin during a trial's job: abort, no reject, rollback
``flatline_and_saturation_capture``       a flat and a saturated feedback reject with CauseCapture
``layout_change_mid_stream``              a carrier gain commit with a trial on air rolls back and clears
                                          the baseline (DR-4), and the next job measures
``gain_commit_during_correlation``        R2-6: the commit aborts the job in its alignment step
``adaptation_off_during_bank_write``      R2-4: enable cleared in the update step, last good bank written
                                          back to the shadow, a part-written bank invalid
``over_power_during_trial``               DR-1: a peak over-power event rolls the trial back
``failed_captures_during_trial``          DR-1: three failed captures roll back and freeze on the last
                                          good bank
``reset_mid_job``                         reset in the alignment step, registers at reset values in the
                                          first access after reset, and a new job after a new setup
``four_chains_round_robin_under_export``  four chains adapting at once while the held slot of a software
                                          capture is exported back to back: every export equal to the
                                          first, no job failing its capture or alignment, job ends in
                                          round robin
========================================  ===============================================================

Results
~~~~~~~

The ``predistortion_target`` case measured the figures below under ``make test`` (it is part of
``dv/tests/test_top_adapt.py``). The first job only measures, and each later job judged the
trial before it, accepted it and wrote the next update, so three updates took four jobs.

==================  ============  ===============  =====================
state               ACLR, dBc     ADAPT_CYCLES     job end
==================  ============  ===============  =====================
identity LUT        33.87         66,323           EndMeasure
after update 1      43.66         76,565           EndUpdate
after update 2      48.67         76,565           EndUpdate
after update 3      50.49         76,565           EndUpdate
==================  ============  ===============  =====================

The requirement is at least 45 dBc within three cycles. The ACLR is that of the worse side (the
100 MHz carrier against its lower adjacent band). ADAPT_CYCLES counts from the capture start to
the end of the job, so a job with a Gram and a solve of 8 coefficients takes 76,565 clocks,
of which the alignment with R = 512 is about 65,000. The judge needed no more captures per
cycle than in release 1.0, one job for each of the three cycles after the measuring job, and
the test asserts exactly that sequence of ends. We think each update
also absorbs part of the residual fractional delay of its capture, so the NMSE of the
robustness test is taken at the best delay.

The models alone, through the alignment and engine models and the coefficient manager model,
reach 36.8, 46.4, 51.3 and 52.2 dBc on periodic band noise (``test_pa_model.py``), so the
design's result is within a few dB of what the specified algorithm gives. With
ADAPT_NOISE_POWER at 0 every sigma is 0, so the NMSE values that the jobs report decide the
judging alone. The case replays them through the coefficient manager model and checks each
job's end and the CH_ADAPT_BASELINE value bit for bit.

In ``robustness_noise_and_impairments`` the noise capture measured 122,529 per sample on the
16-bit scale against the loop's 118,810, and that value went into ADAPT_NOISE_POWER. The twelve
jobs ended as below, with six updates, on the tree with the standard error of the engine
specification's current NMSE task.

===  ==============  ==========================  ===============================
job  impairment      end                         change of the true NMSE, dB
===  ==============  ==========================  ===============================
1    none            EndMeasure
2    none            EndUpdate                   -10.35
3    saturated       EndUpdate                   -5.76 (-38.69 to -44.45)
4    sparse drops    EndUpdate                   -1.32 (-44.45 to -45.77)
5    delay step      EndReject, CauseDelayStep
6    none            EndUpdate                   -1.71 (-44.68 to -46.39)
7    700 samples     EndReject, CauseConfidence
8    saturated       EndUpdate                   -0.46 (-45.61 to -46.07)
9    dropped         EndHold
10   sparse drops    EndHold
11   delay step      EndReject, CauseDelayStep
12   none            EndUpdate                   -1.35 (-43.87 to -45.22)
===  ==============  ==========================  ===============================

Every committed update improved the true NMSE, the least by 0.46 dB (job 8), against the limit
of a worsening of at most 1 dB (release 1.0: 0.34 dB worse at job 8, release 1.1: 0.11 dB
better at job 10). The starting figure of a step is measured again after any job that ended
without an update, which is why it can differ from the end of the step before. From job 4 on
the bank sat near -45 dB, about 3% of the noise ratio r, and the corrected NMSE read 0 in jobs
4, 6 and 9 (sparse drops, a clean capture and a dropped one) and 1.1e-5 to 1.8e-5 in the
others, so readings of 0 come from a bank near the noise floor here. Such a reading still carries the variance
``r^2 / count``. The drop of job 9 starts at a random clock up to 2,000 clocks after the request
and can miss most of the window, so this run does not show a fully dropped capture being
rejected. Both delay steps were rejected by the alignment.

``progress_under_noise`` shows how fast a chain adapts when its feedback is noisy. It measures
ADAPT_NOISE_POWER as the robustness case does (121,134 per sample against the loop's 118,810)
and runs jobs until the ACLR after a job reaches 45 dBc, for at most 16 jobs, with the ACLR taken
as in ``predistortion_target``. The aim is 45 dBc within twelve jobs. It was reached after job 7.
It was run again after the transmit path of the 400 MHz mode was merged, with the same jobs
and figures, and so was the robustness case, with the same ends and steps as above.

===  ============  ===========  ===============================
job  end           ACLR, dBc    change of the true NMSE, dB
===  ============  ===========  ===============================
0    identity LUT  33.78        (-28.27)
1    EndMeasure    33.72
2    EndMeasure    33.94
3    EndMeasure    33.52
4    EndMeasure    33.94
5    EndMeasure    33.90
6    EndUpdate     43.68        -10.14 (-28.55 to -38.69)
7    EndUpdate     48.77        -5.48 (-38.69 to -44.17)
===  ============  ===========  ===============================

Forming the baseline took five jobs. The identity bank read 1.543e-3, 1.022e-3, 1.531e-3,
1.208e-3, 1.551e-3 and 1.454e-3, and each reading further than 1 dB from the one before it
replaced it, because a baseline forms only from two readings within 1 dB of each other. The
first trial was accepted at its first capture. The case stops at the target, so it checks two
committed updates, both better. The robustness case, run on the same tree, ended with six
updates, the least of them 0.46 dB better, and it no longer holds on sparse drops before its
first decided trial (the known issue of readings of 0 still applies to its jobs 4 and 6).

In ``four_chains_round_robin_under_export`` the four chains ended their jobs in the order
0, 1, 2, 3, 0 while 220 exports of the held slot ran back to back, and every export was equal to
the first. The check that no capture sample was lost rests on those exports, on no job failing
its capture or alignment, and on the design's own assertions. The test does not compare the
captures of its jobs with a model. ``four_chain_captures_against_streams``
(``dv/tests/test_top_adapt_model.py``) does, word for word against the streams the harness
played.

Known limits
~~~~~~~~~~~~

* The stimulus, the noise and the impairments are fixed by their seeds, so each case runs one
  sequence of jobs. The robustness case runs twelve jobs, which shows the rate of the target
  only roughly.
* A single tone is rejected by the alignment (no clear correlation peak, or a delay step
  between the two windows) before the Gram, so the top level never reaches the pivot test
  with it. Silence fails screening as a flatline before the alignment.
* The delay step of the robustness case falls near sample 1,200 of the capture within about
  128 clocks, because the loop knows the time of a request only to the block.
* The true NMSE is taken at the best delay of the reference within two samples, in steps of
  1/64 sample, on the 32,768 samples after each update.

Coefficient checks
~~~~~~~~~~~~~~~~~~

After each update the test reads the set on air through ADAPT_COEF_SEL, ADAPT_COEF_RE and
ADAPT_COEF_IM, converts it to LUT entries with the coefficient manager model and runs the
transmit model with that LUT in the bank that CH_ADAPT_STATUS reports as active. The logged DAC
output of the loop must equal the model pair for pair. This checks the damped update, the
conversion and the bank write together without opening the design.

The coefficient manager model (``mtp_model.coef``) follows the judging rules of the
specification in single precision with flushed denormals. Its tests check the rounding of add
and multiply against the standard library's single rounding, the identity set (16,384 on branch
0 and zero elsewhere), a random polynomial against float64 within one LUT step, the order of
operations of Horner's rule, cross branches starting at power 1, the damped update, and the
judging cases: the first measurement, the 1 dB edge of the baseline pair, acceptance, rollback
and an undecided trial that holds after eight captures, the three-sigma rule on each side, a
non-finite capture, three rejects freezing on the last good bank, and a transmit change.

Judging at 30 dB feedback SNR
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The judge compares the corrected NMSE of a trial with the baseline's, so it is only as good as
its idea of how much one capture scatters. In release 1.0 it allowed for the feedback noise
alone, and two review cases failed at 30 dB feedback SNR. ``make judge-scatter``
(``dv/model/judge_scatter.py``) measures that scatter on the model, which is bit-exact with the
alignment and the NMSE task of the design. It builds captures of one bank as the one-chain loop
sees them (the two-carrier layout of the adaptation tests, the transmit and PA models, lag 344,
noise 30 dB below the signal, 14-bit feedback words, the noise floor from one noise capture),
64 windows of a long waveform per length, each with four noise draws and one without noise,
for two waveform seeds. It then removes one cause at a time: the noise, the fine phase (held at
the phase of a first job), the coarse lag, the gain estimate. What is left with the noise off
and the alignment held is the scatter of the waveform content of each window.

The table gives the relative standard deviation of x for the bank of the review cases (about
twelve noise standard errors above the floor) and for the identity bank, with the fine search
of release 1.0 and with the normalized search of the specification, as two seeds each.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 17 17

   * - part
     - review bank, 2,048
     - review bank, 8,192
     - identity, 2,048
     - identity, 8,192
   * - total, release search
     - 25.3%, 25.8%
     - 24.1%, 24.9%
     - 13.0%, 12.0%
     - 8.0%, 8.0%
   * - with the fine phase held
     - 11.2%, 11.5%
     - 5.5%, 6.0%
     - 11.1%, 9.9%
     - 5.4%, 5.1%
   * - total, normalized search
     - 17.8%, 19.4%
     - 9.3%, 9.5%
     - 12.4%, 11.3%
     - 6.0%, 5.7%
   * - fine phase, normalized search
     - 0.9%, 0.8%
     - 1.5%, 1.1%
     - 0.5%, 0.3%
     - 0.0%, 0.0%
   * - feedback noise, alignment held
     - 10.9%, 13.9%
     - 5.4%, 6.6%
     - 3.4%, 3.6%
     - 1.5%, 1.6%
   * - window content (noise off, alignment held)
     - 15.1%, 13.8%
     - 7.5%, 7.4%
     - 12.0%, 10.6%
     - 5.9%, 5.8%
   * - sigma of the NMSE task, release 1.1
     - 18.9%, 22.1%
     - 8.9%, 9.8%
     - 3.3%, 3.5%
     - 1.5%, 1.6%

The coarse lag was 344 in every capture, so it adds nothing, and the gain estimate adds at most
1.2%. With the release search the fine phase was 94% to 95% of the variance at 8,192 samples
and about 80% at 2,048. That search maximized ``P(F(p))``, and the cubic interpolator's gain
rises with p, so it settled one to two phase steps past the NMSE minimum, on the steep side,
and chose between two such phases by noise and window. For the review bank at 8,192 samples
the captures read 3.51e-4 at phase 2 and 5.58e-4 at phase 3, which is what the failing runs
showed. On that flank the banks also read closer together than they are: a bank 2 dB worse
read 1.24 dB worse at phase 2 and 0.68 dB worse at phase 3, so no variance term could have made
the judge roll it back. Holding the phase of the baseline's job would have removed the scatter
but kept the bias (the 2 dB worse bank was then rolled back in under 1% of simulated trials),
so the search itself was fixed. With the normalized search the phase part is at most 1.5%, and
holding the phase changes nothing measurable.

The same bias explains why the models read 15% to 20% below the design's NMSE in the review
cases. Those cases placed their banks with the NMSE of the model at zero delay, while the design
measured at its chosen phase on the flank (51% to 59% above, on this model's captures). The
14-bit quantization, the Farrow interpolator at a given phase, the window and the gain move x by
less than 5%. The design was wrong, and the review cases now place their banks with the NMSE of
model captures through the alignment model.

What remains is the feedback noise, which the standard error sigma of the NMSE task covers,
and the window content, which falls as 1/sqrt(N) and which sigma does not cover. The judge's
scatter term covers it, with c = 0.2 for one 2,048-sample capture against the largest measured
15.1%.

Up to release 1.1 the NMSE task's sigma was ``2 r / sqrt(count)``, which overstated the noise
near the floor by two to three times in variance, so the judge decided far less often than the
captures allowed. The specification now gives the first-order variance of x,
``(r^2 + 2 r x) / count`` (see the engine specification, section NMSE task). ``make
judge-scatter`` also places a bank at 40 units of the old sigma of one 8,192-sample capture and
compares both forms with the noise scatter measured with the alignment held, as the spread of
x over the four noise draws of each window. The table gives the relative standard deviation of
x for the two waveform seeds.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 14 14 14 14

   * - baseline bank
     - N
     - x / r
     - noise scatter
     - sigma
     - sigma, release 1.1
     - noise / sigma^2
   * - 12 sigma
     - 2,048
     - 0.26, 0.22
     - 10.9%, 13.9%
     - 11.6%, 13.3%
     - 18.9%, 22.2%
     - 0.89, 1.10
   * - 12 sigma
     - 8,192
     - 0.25, 0.23
     - 5.4%, 6.6%
     - 5.5%, 5.9%
     - 9.0%, 9.8%
     - 0.97, 1.24
   * - 40 sigma
     - 2,048
     - 0.82, 0.76
     - 4.9%, 5.2%
     - 4.8%, 5.1%
     - 5.9%, 6.4%
     - 1.03, 1.05
   * - 40 sigma
     - 8,192
     - 0.82, 0.78
     - 2.2%, 2.2%
     - 2.2%, 2.3%
     - 2.8%, 2.9%
     - 0.96, 0.89
   * - identity
     - 2,048
     - 1.47, 1.37
     - 3.4%, 3.6%
     - 3.3%, 3.4%
     - 3.3%, 3.5%
     - 1.07, 1.11
   * - identity
     - 8,192
     - 1.46, 1.41
     - 1.5%, 1.6%
     - 1.5%, 1.6%
     - 1.5%, 1.6%
     - 1.02, 1.02

The new sigma matches the measured noise to within the sampling error of 64 windows of three
degrees of freedom each (about 10% in variance), and the ratio stays near 1 from a quarter of
r to one and a half r. The old form was 0.34 to 0.45 of the measured variance at 12 sigma and
0.57 to 0.68 at 40 sigma, and it agreed only at the identity bank, where ``4 r^2`` happens to be
close to ``r^2 + 2 r x``. The largest ratio, 1.24 (12 sigma, 8,192 samples, second seed), is 2.4
standard errors of the estimate above 1. The scatter term with c = 0.2 leaves room for such an
understatement, because the content scatter it covers was at most 7.5% at 8,192 samples against
the 10% that c gives there.

``make judge-sweep`` (``dv/model/judge_sweep.py``) runs the model's judge, which is bit-exact
with the RTL's, on chains of model captures. Each chain forms its baseline and then judges one
trial of a bank placed in true NMSE (noise-free, at the best delay) relative to the baseline
bank: unchanged, 0.5, 1.2, 1.5 and 2 dB worse and 3 dB better. The baseline bank sits 12 or 40
noise standard errors above the floor or is the identity bank (about 64), the captures have
2,048 or 8,192 samples, they are clean or mixed (a quarter with dropped and a quarter with
saturated samples, marked and passed by raised screening limits, and one capture per chain with
a delay step that alignment rejects), and the baseline has the two captures of a new chain or
has grown to eight. That is 144 cells of 32 seeds. A cell passes when no bank 1.2, 1.5 or
2 dB worse is accepted, no unchanged or better bank is rolled back with a reject, and no chain freezes or
fails to reach its trial. With c = 0.2 and the standard error of the current NMSE task every cell passes
(``make judge-sweep``). Over the 768 chains of each trial bank, the 1.2 dB worse bank was
accepted in none and rolled back with a reject in one, the 1.5 dB worse bank was accepted in
none and rolled back with a reject in 27 (9 cells, up to 6 of 32), the 2 dB worse bank was
rolled back with a reject in 308, the 3 dB better bank was accepted in 757, and no unchanged or
better bank was rolled back with a reject. A selection of the rates (accepted, rolled back with a
reject, undecided at the eighth capture) follows, with the mean trial captures of the decided
chains in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - baseline, captures
     - 2 dB worse, 2,048
     - 3 dB better, 2,048
     - 2 dB worse, 8,192
     - 3 dB better, 8,192
   * - 12 sigma, two, clean
     - 0, 6, 94% (6.5)
     - 75, 0, 25% (1.8)
     - 0, 34, 66% (3.6)
     - 100, 0, 0% (1.0)
   * - 12 sigma, eight, clean
     - 0, 3, 97% (8.0)
     - 100, 0, 0% (1.2)
     - 0, 91, 9% (4.2)
     - 100, 0, 0% (1.0)
   * - 12 sigma, eight, mixed
     - 0, 3, 97% (2.0)
     - 100, 0, 0% (1.1)
     - 0, 91, 9% (3.6)
     - 100, 0, 0% (1.0)
   * - 40 sigma, eight, clean
     - 0, 12, 88% (7.2)
     - 100, 0, 0% (1.0)
     - 0, 97, 3% (3.5)
     - 100, 0, 0% (1.0)
   * - identity, two, clean
     - 0, 6, 94% (5.0)
     - 100, 0, 0% (1.1)
     - 0, 47, 53% (4.4)
     - 100, 0, 0% (1.0)
   * - identity, eight, clean
     - 0, 9, 91% (7.3)
     - 100, 0, 0% (1.0)
     - 0, 100, 0% (3.2)
     - 100, 0, 0% (1.0)

With a grown baseline the judge now accepts a bank 3 dB better at its first or second
2,048-sample capture in every chain, which meets the aim of at least 95% of chains before the
eighth capture, clean and mixed, at every baseline level. The aim of rolling back a bank 2 dB
worse with a reject in at least half of those chains is missed: 3% (12 sigma), 12% (40 sigma)
and 6% to 9% (identity). At 2,048 samples the content scatter term alone (c = 0.2, 20% per
capture) is larger than the distance between such a trial and the 1 dB limit allows, so the
trial is rolled back without a reject at its eighth capture. At 8,192 samples it is rolled back
with a reject in 91% to 100% of chains with a grown baseline. With release 1.1's sigma, the
3 dB better bank at 2,048 samples was held to its eighth capture in nearly every chain near the
floor. The known issues give the variance budget of the reject test. In short, with eight
captures on each side the 2 dB worse trial lies only 2.1 to 2.3 standard deviations above the
limit, the scatter term makes up 83% to 98% of the variance, and without any noise the
distance would still be 2.28.

A second attempt took the trial's scatter term at the limit, ``(c * lim)^2 * s / k``, in the
reject test instead of the sum of the terms at each capture's own x, with the noise terms and
the accept test unchanged. ``make judge-limit-variance`` (``dv/model/judge_limit_variance.py``)
runs both judges on the same captures of the sweep's 2,048-sample cells of the unchanged and
2 dB worse banks.

The figures below were measured with ``JUDGE_LIMIT_ARGS="--seeds 16"``, the first 16
seeds of each cell, because the run had to share the machine. They give the share of chains
rolled back with a reject with a grown baseline, for the judge of the specification and for
the attempt.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - baseline, captures
     - 2 dB worse, specification
     - 2 dB worse, scatter at the limit
   * - 12 sigma, clean
     - 6%
     - 25%
   * - 12 sigma, mixed
     - 0%
     - 25%
   * - 40 sigma, clean
     - 19%
     - 50%
   * - 40 sigma, mixed
     - 19%
     - 38%
   * - identity, clean
     - 19%
     - 56%
   * - identity, mixed
     - 6%
     - 19%

The attempt raised the rate in every cell but reached half of the chains in only two of six,
so the aim is still missed. With a baseline of two captures it rolled back 6% to 19% against
0% to 6%. The unchanged bank gave the same outcomes under both judges, accepted in 12% to 25%
of chains with a grown baseline and never rolled back. The attempt is not in the specification
or the RTL, and its safety was not run in the other cells of the sweep. It fell short because it
removes only the trial's share of the excess variance, while the baseline's scatter term still
counts with a weight of 1.585 and the trial's own term at the limit is still 63% of what it was
at 2 dB.

The full tables are printed by the target. With c = 0, the noise-only judge of release 1.0
applied to the same captures with the new sigma, 74 cells fail: it accepts a bank 1.2, 1.5 or
2 dB worse in 107 chains (104 of them 1.2 or 1.5 dB worse), rolls back an unchanged or better
bank with a reject in one, and in 768 chains with a grown baseline its check of the growing
baseline cleared the baseline again and again, so the trial was never judged.

The target also measures the accept rate of the worse banks on pooled model captures. Each
chain draws distinct windows, and one of eight noise draws per window, from pools of 128 clean
windows per bank. With release 1.1's sigma, no bank 1.2, 1.5 or 2 dB worse was accepted in
10,000 chains of each of the 12 clean cells, a one-sided 95% bound of 2.5e-5 over the 120,000
chains of a bank. That run has not been repeated with the current sigma, which is smaller near
the floor, so the bound does not hold for the current rule until it is
(``make judge-sweep JUDGE_SWEEP_ARGS="--reuse --rate-only"``). The pools are small and clean,
so such a bound covers the rule on these captures only.

The sweep exports a fixed subset (two seeds of every original cell and the seeds on which
c = 0 fails, 260 chains, and at most one chain per new cell on which c = 0 fails, 30 chains,
290 in all, ``dv/tests/cases/judge_sweep_chains.json``, generated by the target), which the
coefficient manager unit case ``judge_sweep_chains`` runs through the RTL. It checks every end
against the unit's reference and applies the outcome rule to what the unit did. With the
subset drawn by the current sweep all 290 chains pass. ``make judge-sweep-bug`` applies the
noise-only judge (the judge's scatter input tied to zero,
``dv/units/coef/noise_only_judge.patch``) to a copy of ``rtl/``, a deliberate test bug, and
passes only if that case then fails with at least one forbidden decision. It does: 131 of the
290 chains break the rule, with 29 forbidden decisions, 28 accepts of a worse bank (25 of them
1.2 or 1.5 dB worse) and one rollback of an unchanged or better bank with a reject.

Judge cases at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two review cases R2-2 and DR-5 (``dv/tests/tb_top_planned.py``) and the cases of
``dv/tests/tb_top_judge.py`` run the judge in the one-chain loop at 30 dB feedback SNR. Each
case measures ADAPT_NOISE_POWER from one 8,192-sample capture of the noise alone, checks that
ADAPT_JUDGE_SCATTER reads its reset value and writes 0.2 to it, and puts a bank on air that
is a blend of the identity and a set adapted through the models. We place that bank at twelve
standard errors of one 8,192-sample capture (about 2.7e-4) by the mean corrected NMSE of eight
noise-free model captures, taken through the alignment and NMSE models at the loop's lag of
344. The design measures at the fine phase it finds, so the NMSE of the model at zero delay is
not the right yardstick. With mu = 0 the first update puts the imported last good set under
trial, so the trial is the bank on air itself or a set placed the same way a given number of
dB away from it.

Every job is checked against the models. The alignment result and streams must equal the
alignment model on the words of the slot, the NMSE must be within the engine's bound of the
NMSE task, and the end must equal the coefficient manager model, replayed with the model's
sigma, the slot's length and the scatter the test wrote. A decision within 1e-3 of its
threshold is not compared, and none was. A case runs until the judge accepts or rejects the
trial, or rolls it back undecided at its eighth capture, and then compares CH_ADAPT_STATUS and
the reject count with the model. The outcome must follow the rule of its bank.

==========================================  ===========================================================
trial bank                                  rule
==========================================  ===========================================================
unchanged, 0.5 dB worse, 3 dB better        never rejected, and the chain never freezes
1.5, 2 or 4 dB worse                        rejected or rolled back undecided, never accepted, and
                                            never the last good bank
1 dB worse, at the limit (the hold cases)   neither accepted nor rejected, the chain holds within 72
                                            jobs, and it never freezes
==========================================  ===========================================================

The outcomes below were measured by these cases, which ``make test`` runs, with one seed each.
The last column is the trial's mean against the baseline's mean, as the judge held them at the
end.

=========================================  =======  ========  ====  ==========================  ========
case                                       samples  trial     jobs  outcome                     measured
=========================================  =======  ========  ====  ==========================  ========
``unchanged_bank_seed_81``                 2,048    0 dB      11    undecided at capture 8      -0.01 dB
``unchanged_bank_seed_82``                 2,048    0 dB      15    undecided at capture 8      +1.13 dB
``slightly_worse_bank_seed_83``            2,048    +0.5 dB   11    undecided at capture 8      +0.08 dB
``slightly_worse_bank_seed_84``            2,048    +0.5 dB   12    undecided at capture 8      +0.62 dB
``worse_bank_seed_85``                     2,048    +2 dB     10    undecided at capture 8      +1.77 dB
``worse_bank_seed_86``                     2,048    +2 dB     10    undecided at capture 8      +1.30 dB
``better_bank_seed_87``                    2,048    -3 dB     5     accepted at capture 3       -2.83 dB
``better_bank_seed_88``                    2,048    -3 dB     4     accepted at capture 1       -4.31 dB
``worse_bank_long_captures_seed_89``       8,192    +2 dB     10    undecided at capture 8      +2.02 dB
``much_worse_bank_long_captures_seed_91``  8,192    +4 dB     3     rejected at capture 1       +4.04 dB
``better_bank_long_captures_seed_90``      8,192    -3 dB     3     accepted at capture 1       -2.49 dB
``noisy_unchanged_bank_held``              8,192    0 dB      10    undecided at capture 8
``noisy_worse_bank_rolled_back``           8,192    +2 dB     10    undecided at capture 8
``just_worse_bank_seed_93``                2,048    +1.5 dB   10    undecided at capture 8      +2.51 dB
``just_worse_bank_long_captures_seed_94``  8,192    +1.5 dB   10    undecided at capture 8      +1.19 dB
``worse_bank_dropped_samples_seed_95``     8,192    +2 dB     10    undecided at capture 8      +1.85 dB
=========================================  =======  ========  ====  ==========================  ========

These outcomes were measured with the standard error of the current NMSE task, before the
transmit path of the 400 MHz mode was merged. After that merge only
``unchanged_bank_seed_82``, ``just_worse_bank_long_captures_seed_94`` and the two review cases
were run again, with the same outcomes, jobs and means, because the machine was shared. The
top-level pair assertions added after these runs were active in none of them. Only the two cases of the
3 dB better bank at 2,048 samples changed from release 1.1, where both were undecided at their
eighth capture. ``worse_bank_dropped_samples_seed_95`` had at least 40 dropped samples that
passed screening in every trial capture. The two review cases do not log the baseline's mean,
so their last column is empty.

``unchanged_bank_until_hold_seed_92`` goes on after the first trial. Each undecided trial
lets the next job add one capture to the baseline, and the chain must hold once the baseline
has eight captures (review case R2-2). Up to release 1.1 this case put the unchanged bank under
trial. With the current sigma the judge accepts that bank against a grown 2,048-sample baseline
in about one chain in five (22% clean and 19% mixed at the 12 sigma bank, 6% to 19% at the
other levels, ``make judge-sweep``). That accept is legal, since it only shows the trial within
1 dB, but it starts the baseline again from the trial's captures. In this seed's first run with
the current sigma the eighth trial was accepted at its second capture, and the case stopped at
its bound of 72 jobs with a baseline of three. The hold rule is about trials that the judge
cannot decide, so the case's stimulus was changed: it now puts a bank 1 dB worse, at the limit,
under trial, with the same seed. The trial mean of such a bank sits on the limit, so an accept
or a reject needs a 3-sigma excursion of the mean. The sweep has no cell at 1 dB, but the cells
on either side bracket it: at 2,048 samples the 1.2 dB bank was neither accepted nor rejected in
any of its 384 chains, and the 0.5 dB bank was accepted in at most 6% of chains with a grown
baseline and never rejected. The case keeps its checks (no reject, no freeze, the hold within
72 jobs, CH_ADAPT_STATUS and the reject count against the model) and now also fails on an
accept. ``hold_released_by_job_and_commit_seed_96`` also reached its holds with the unchanged
bank only because none of its trials happened to be accepted, so it uses the same bank and
checks.

With the bank at the limit (+1.00 dB as placed), ``unchanged_bank_until_hold_seed_92`` passed.
Its chain held after 64 jobs and seven trials, every trial undecided at its eighth capture, with
no reject, no freeze and the smallest decision margin 0.66, far from the 1e-3 below which an
end is not compared. It simulated 9.14 ms in 1,980 s of wall time on a machine shared with
other runs, so the time does not compare with the 1,166 s of the last CI run (unchanged bank,
release 1.1's sigma). The run with the unchanged bank and the current sigma went to its bound
of 72 jobs and simulated 10.3 ms.
``hold_released_by_job_and_commit_seed_96`` passed with the bank at the limit. Its chain held
first after 64 jobs, was skipped by its timer, was released by a software job, held again after
job 73, and was released by the carrier-gain commit, with every trial undecided at its eighth
capture, no reject and the smallest decision margin 0.78. It simulated 11.33 ms in 1,470 s of
wall time, against 1,315 s in the last CI run. An earlier run of it to the same simulated length
was stopped before its verdict was reported and is not counted.

With 2,048-sample captures and a baseline of two captures, the 3 dB better bank was accepted
at its first and third capture, and every other trial ended undecided, because the two
baseline captures carry most of the variance. At 8,192 samples
the judge decided the 4 dB worse and 3 dB better banks at their first capture, while the 2 dB
worse bank stayed undecided against a baseline of two captures. Forming a baseline at 2,048
samples took up to seven jobs (``unchanged_bank_seed_82``), because successive readings of one
bank fell more than 1 dB apart.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof under ``dv/formal`` through ``scripts/formal.py``.
Each proof has its own folder ``dv/formal/<proof>`` with the task ``<proof>.sby``, the wrapper
``mtp_fv_<proof>``, which is the only top of the task, and ``bug.tsv``. The wrapper instantiates
the RTL as it is, read with ``SYNTHESIS`` defined, and drives the other side of every interface
from free inputs that obey only the interface rules of the specification. Yosys takes only
immediate assertions, so the properties are written that way in clocked blocks of the wrapper.
The properties, apart from the lemmas that only help the induction, also run in Verilator
during ``make test`` as concurrent assertions at the end of the RTL module they speak of.
Three have no concurrent form (``import_not_pending``, ``write_in_capture`` and
``write_not_owned``), for the reasons given with their proofs below. The properties of the wide
pair proofs that compare the two halves of a pair run in the top level, which contains both
halves, and two properties of ``pair_banks`` have no concurrent form (see Wide pair proofs).

The script runs each task in ``$(BUILD)/formal/<proof>/proof``, ``JOBS`` at a time, with a
wall-clock limit of 900 s per run. Then, for each row of ``bug.tsv`` (file, line, old text, new
text), it copies ``rtl/`` and ``dv/formal`` to ``$(BUILD)/formal/<proof>/bug``, applies the row
to the copy and runs the task again. A file with several rows gets one copy per row, named
``bug1``, ``bug2`` and so on. A bug counts as caught only when sby reports FAIL
with a counterexample trace from reset. A failed induction step alone ends in UNKNOWN and does
not count. A proof that ends in anything but PASS (FAIL, UNKNOWN, TIMEOUT or ERROR), a bug that
is not caught, or a row of ``bug.tsv`` whose old text is not on its line fails the target. The script
prints one line per run and writes the same lines to ``$(BUILD)/formal/summary.tsv``.
``make formal PROOFS="cap_arb cap_progress"`` runs only the named proofs.

Yosys checks an assertion of a clocked block one step after the cycle it describes, so a
counterexample at step 4 is a violation in cycle 3, where cycle 0 is the reset cycle.

The run times below were measured by ``make formal`` with ``JOBS=2``, each proof on its own
(``PROOFS=...``), on a machine that was loaded by other runs. ``pulse_pair_banks`` was measured
with ``JOBS=3``, its proof and two bug runs together.
The bugs in the last column are deliberate test bugs. They are applied to the copy of ``rtl/``
only and are never a switch in the product.

.. list-table::
   :header-rows: 1
   :widths: 12 34 16 12 10 6 24

   * - proof
     - properties
     - sizes
     - depth
     - engine
     - time, s
     - deliberate test bug
   * - ``cap_arb``
     - No reference or feedback word is dropped or written twice, and each is written at its
       own address with its own data. No writer level goes above 3 and no push meets a full
       FIFO. An urgent writer is granted in that cycle or the next. One grant per cycle, only
       to a requester, and to a reader only within its budget. One RAM macro enabled per cycle
       and one read response per cycle.
     - FIFO depth 4, 2,048 words in eight macros, every configuration field free, data 8 bits
     - unbounded, k-induction with k = 8
     - smtbmc yices
     - 5.5
     - ``mtp_cap.sv``: the reference FIFO is also popped on a feedback grant. Caught by
       ``lemma_pending`` at step 4.
   * - ``cap_progress``
     - A reader that keeps requesting while it is within its budget is granted by its 50th
       cycle, and a writer with words in its FIFO by its 115th.
     - shipped sizes, with the window and grant counters cut to free values
     - unbounded, k-induction with k = 10
     - smtbmc yices
     - 67.1
     - ``mtp_cap_arb.sv``: the round robin searches from requester 0 instead of ``ptr``.
       Caught by ``lemma_behind`` at step 4.
   * - ``lut_banks``
     - No LUT write lands in the bank of a pair between its entry and its read stage. Both
       lanes of all eight branches carry the pair's bank. An owned select is on air two clocks
       after it changes. No write is taken for the bank on air or the owned select. An update
       starts on, and keeps to, the inactive bank of an owned select. The merge passes one
       source to one chain with its own payload, and grants a passed-over manager write in the
       next clock.
     - 2 chains with two full-size predistorters, manager controller at 4 chains, marker 4
       clocks after a commit
     - unbounded
     - abc pdr
     - 42.3
     - ``mtp_dpd.sv``: the owned select is left out of the busy rule of the write port.
       Caught by ``a_not_owned`` at step 3.
   * - ``coef_jobs``
     - A job ends once while it is open, and the next is accepted only after that end. The
       slot is released with the end, for the job's own slot and chain. An aborted job ends
       with the abort end and no swap, within 19 clocks with the unit bounds of the harness.
     - 2 chains at the ports, controller at 4 chains, alignment idle within 6 clocks and the
       engine's abort within 4 clocks of an abort
     - unbounded
     - abc pdr
     - 48.1
     - ``mtp_coef_ctrl.sv``: the end state is held while a job is offered. Caught by
       ``a_end_of_open_job`` at step 4.
   * - ``pulse_banks``
     - No pulse row is written into a bank that a generator holds, that the stage applies,
       or that the committed or pending configuration of a chain with CFR on selects. Every
       row request names the bank of its pulse and is read while the pulse holds the bank. A
       pulse keeps the bank of its peak's sample to its last tap, and a pulse that takes row 0
       from the stage's copy gets a copy made after the last write of that row. While a pulse
       import runs, no configuration selects its bank, whatever the CFR settings, and the
       stage applies it only until a marker already on its way arrives.
     - 1 chain, stage 0 with 8 generators, 32 rows and 2 banks (the shipped sizes)
     - unbounded, k-induction with k = 12
     - smtbmc yices
     - 26.1
     - ``mtp_cfg_banks.sv``: the import check ignores the bank selection. Caught by
       ``import_not_applied`` at step 3.
   * - ``cap_slots``
     - An allocation takes only a free slot that exists, and succeeds whenever one does.
       ``slot_free`` is exactly the set of existing slots with no owner. Every memory write
       lands in the capturing slot at its own length and in no slot that a holder or an export
       still owns, each at its own length, which covers a length change (DR-7). An owned slot
       keeps the length in force.
     - 1 chain, 4 slots, 2,048 words, lengths 0 to 2
     - unbounded, k-induction with k = 6
     - smtbmc yices
     - 4.3
     - ``mtp_cap_slots.sv``: the capture length loads while slots are owned. Caught by
       ``capture_slot`` and ``length_held`` at step 5.
   * - ``pair_banks``
     - While chains 0 and 1 are wide, both halves see the lead's slice and the same live pulse
       and LUT select. No import in flight writes a bank that its half uses, where the
       partner's use is the lead's live state. No table import runs for a wide partner, and a
       LUT import to a wide lead writes both halves.
     - register file commit and bank logic at 2 chains
     - unbounded
     - abc pdr
     - 5.9
     - ``mtp_cfg_commit.sv``: the partner's pulse bank use is taken from its own slice, not
       the lead's. Caught by ``pulse_import_unused`` at step 6. ``mtp_cfg_banks.sv``: LUT
       imports to a wide partner are no longer refused (design review W-4). Caught by
       ``table_import_not_partner`` at step 6. ``mtp_cfg_reg_pkg.sv``: the partner of a wide
       pair keeps its own slice, so the halves select different banks. Caught by
       ``pair_same_banks`` at step 5.
   * - ``lut_pair_banks``
     - Both predistorters of a pair run the same mode at every stage and, in wide mode, the
       same bank. A LUT write lands in both halves in the same clock and misses the bank of
       every wide stage of both halves up to the read stage.
     - 2 full-size predistorters linked as a pair, marker 4 clocks after a commit
     - unbounded
     - abc pdr
     - 7.7
     - ``mtp_cfg_reg_pkg.sv``: the partner of a wide pair keeps its own slice. Caught by
       ``pair_same_bank`` at step 21.
   * - ``pulse_pair_banks``
     - Both CFR stages of a pair run the same mode and, in wide mode, apply the same bank and
       allocate the same generators with the same bank. No pulse row is written into a bank that its half
       applies, reads, fills or holds in a generator, or that the other half applies in wide
       mode, and no import waits on a bank that a half applies with no marker on its way.
     - register file at 2 chains, stage 0 of both halves with 8 generators each, a store per
       half, peak queue of 2 entries, marker delay 1 to 15 clocks
     - bounded, depth 56
     - abc bmc3
     - 100.8
     - ``mtp_cfg_commit.sv``: as in ``pair_banks``. Caught by ``pair_import_not_applied`` at
       step 7. ``mtp_cfg_reg_pkg.sv``: as in ``pair_banks``. Caught by
       ``pair_write_not_applied`` at step 7.

Capture memory proof
~~~~~~~~~~~~~~~~~~~~

``mtp_fv_cap_arb`` instantiates ``mtp_cap`` with both writer FIFOs, the arbiter, the access
pipeline and the slot logic. The eight RAM instances map to the ``fakeram7_256x256`` macro, which
the task reads as a black box and cuts, so their read data is free. The writes are observed at
the macro ports (``en``, ``we``, ``addr``, ``wdata``). The environment assumes only the rules
below, and ``arb_cfg`` and ``cap_len`` are free in every cycle.

* Each writer pushes at most once in any four cycles, not in the reset cycle, with ``write``
  set and an address in its own region.
* Reader requests have ``write`` clear and stay valid and unchanged until granted.
* A capture end names a slot with the capture flag, and an export release a slot with the
  export flag.

We follow one word per writer. The wrapper counts the words of each writer that were pushed
and have not reached a macro yet (``pending_q``). A write in cycle t belongs to the writer
granted in cycle t - 1. The free input ``pick`` marks one push, the first in which it is high,
and the choice is then frozen, which is the same as a free word index fixed at reset. At that
push the wrapper stores the word and the number of older words still pending (``ahead_q``).
Every later write of the same writer counts ``ahead_q`` down, and the write that finds it at
zero must carry the stored address and data. A write without a pending word fails
``write_pushed``. For example, if the reference FIFO holds two words and the access register a
third when the tracked word is pushed, ``ahead_q`` is 3 and the fourth reference write after the
push must be the tracked word. A dropped word makes a younger word arrive in its place, and a
word written twice arrives where the next word was expected, so both fail for some choice of
``pick``.

k-induction closes with the lemmas below, which are proven with the rest. The task runs 8
steps, more than the induction needs, so that the base case reaches the counterexample of the
test bug.

* ``lemma_pending``: the pending count is the FIFO level plus one if the writer was granted in
  the previous cycle.
* ``lemma_pointers``: the FIFO write pointer is the read pointer plus the level.
* ``lemma_in_access``, ``lemma_in_fifo``: a tracked word that is not written yet is in the
  access register or in FIFO entry ``read_ptr + ahead_q``.
* ``lemma_access_write``: the access register holds a write exactly when a writer was granted
  in the previous cycle.

FIFO depth, warning line, memory layout and configuration fields are the shipped ones. Only
the data is narrowed, to 8 bits through the ``req_t`` type parameter, because the unit never
looks at ``wdata``. Every data bit moves through the same FIFO entry, head multiplexer and access
register under the same pointers and grants, so the proof of 8 bits holds for each of the 256.

In simulation the same checks run in ``mtp_cap``. A shadow queue per writer takes each pushed
word, and each write of that writer at the macro ports must match the head of the queue
(``a_write_in_order``, ``a_write_pushed``, ``a_words_pending``, ``a_write_granted``,
``a_one_macro``). The level, overflow and deadline properties are the arbiter's own
``a_*_level_bound``, ``a_*_no_overflow`` and ``a_*_urgent_served``.

Grant progress proof
~~~~~~~~~~~~~~~~~~~~

A reader waits in a cycle when it requests, is not blocked by its budget (the arbiter's
``blocked``) and is not granted. A writer waits when its level is not 0 and it is not granted.
``mtp_fv_cap_progress`` counts the waiting cycles in a row and asserts that a reader never
waits more than 49 of them and a writer never more than 114. So a reader within its budget is
granted by its 50th cycle and a writer with words by its 115th. Both bounds come from the
arguments below, not from a run.

Every waiting cycle of a reader grants someone else, because the reader is a candidate. Writer
w is granted at most its level at the start of the wait (3 or less) plus its pushes, and it
pushes at most once in four cycles, so the writers take at most 6 + (n + 3)/2 grants in a wait
of n cycles. While the waiting reader has no credit, the other reader wins only with its own
credit, so at most 15 times. Then a new round starts, which can grant the other reader once and
gives the waiting reader credit that it keeps until it wins. After that the other reader wins at
most once more, because the pointer then lies past it and the waiting reader comes first. So
n <= 6 + (n + 3)/2 + 17, which gives n <= 49.

A waiting writer is never granted, so its level only grows, and it pushes at most twice before
it becomes urgent. It is not a candidate only while it is blocked outside its tail, which is at
most the 4 cycles after its last push before the wait and the 4 cycles after each push in the
wait, so at most 12 cycles. In every other cycle someone else is granted. The other writer takes
at most 3 + (n + 3)/4 of them. The readers take at most their credit at the start (15 each)
before the writer holds credit, and one grant in the new round. After that each grant to a
reader moves the pointer closer to the writer, and the pointer can move past the writer only in
a cycle in which the writer is not a candidate, so the readers take at most 3 + 3 x 12 more.
This gives n <= 12 + 3 + (n + 3)/4 + 30 + 1 + 39, so n <= 114. Since a level never exceeds 3, a
word has at most two older words ahead of it, so it is granted within 3 x 115 cycles of its push
and written one cycle later. That last step is this argument only, and no assertion checks it.

The wrapper splits the grants of a wait into these kinds and asserts each limit as a lemma
(``lemma_every_cycle``, ``lemma_*_level``, ``lemma_push_*``, ``lemma_peer_*``, ``lemma_idle``,
``lemma_before*``, ``lemma_keep_credit``, ``lemma_no_credit_yet``, ``lemma_one_renew``,
``lemma_one_after``, ``lemma_behind``, ``lemma_pointer``), and k-induction closes at k = 10.

The task cuts ``win_count_q`` and ``used_q`` of the arbiter to free values in every cycle. This
only adds behaviour, because the budget test then sees any count, and it keeps the solver away
from the 13-bit counters. Only the push spacing is assumed. The reader, slot and address rules
do not reach the arbiter, and leaving them out also only adds behaviour. Every size is the
shipped one. In simulation the same bounds are ``a_granted_in_time`` in ``mtp_cap_arb``.

Limits of the capture proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The RAM read data is free, so read data and the read latency are not proven. Only one
  response per cycle is.
* Reset is asserted in the first cycle only. Reset in mid-traffic is not covered.
* That a pushed word is written within 3 x 115 + 1 cycles follows from the writer bound by
  the argument above. No assertion follows one word that far.
* The progress property takes the budget test from the arbiter's own ``blocked`` signal, and
  the budget count itself (at most B round-robin grants in a window) is not proven formally.
* Both deliberate test bugs are caught by a lemma in an early cycle, before the headline
  property fails. The headline assertions were shown to fail only in runs by hand on copies,
  which ``make formal`` does not repeat. With the write data of the access register taken
  from the feedback FIFO head on a reference grant, ``tracked_data`` failed at step 4. With
  the lemmas removed and the bug of ``cap_arb`` applied, a BMC of depth 16 failed on
  ``tracked_data`` at step 8. With the bound lowered to 10 cycles, a BMC of depth 24 failed
  on the reader bound at step 12.
* The tracked word comparison covers the 8 data bits of the narrowed request type.

LUT bank proof
~~~~~~~~~~~~~~

``mtp_fv_lut_banks`` wires the coefficient manager, the LUT write merge and two predistorters
as the top level does. Time alignment, the engine and the import are free within their
handshake rules. The configuration changes only at a commit with no marker in flight, its
marker reaches the predistorters 4 clocks later, and a write-back copies the owned select into
the bank field in the next clock. The import may name any bank at any time and holds its write
until it is taken, so the result does not rest on the register file's refusals. The manager
and an import writing at once under backpressure are reachable in this harness: a copy whose
merge ignores the manager's grant fails ``a_one_source``.

The predistorter has no size parameters, so it runs at full size. Its datapath (LUT contents,
multipliers, sums) lies outside the cone of every property and is not checked. The result
carries over to four chains because each predistorter and each chain's decode in the merge
stand alone, and the manager's controller is built for four chains in both. With a marker lead
of 2 clocks the deliberate bug is not caught, because the marker makes the bank busy at once,
so the harness uses 4. ``a_write_inactive`` (the manager never requests a write to its own
active bank) runs in simulation only, because PDR did not close it in about 5 minutes.

Coefficient job proof
~~~~~~~~~~~~~~~~~~~~~

``mtp_fv_coef_jobs`` runs the whole coefficient manager against free jobs, chain events and LUT
backpressure. Time alignment and the engine are ready exactly while idle, answer each request
once, give an aborted result in the clock after an abort, and go idle within A and E clocks of
an abort. Multiply-add results, store reads, judge comparisons and the store's init flag are
cut to free values, so every verdict is possible. Two properties carry design invariants in the
same assertion (the in-flight count of the damping and the chain state), because PDR did not
close without them in 15 minutes.

With A = 6 and E = 4 the abort ends within 19 clocks, and 18 fails at step 130 on the drain of
the LUT conversion. Runs by hand with A = 30 and with E = 30 proved 30 and 33, and 32 failed, so
the bound of the design was max(A, E + 3, 19). A counted because a job that waited for alignment
to take it could not end before alignment went idle, and alignment can take W + 1,150 clocks for
that (Time alignment specification, section Ports). A job now ends at once
when it is aborted in that wait. After that change a run by hand with A = 30 proved 19 clocks,
so A no longer counts, and with the engine's 200 clocks the bound is 203 clocks, within the
1,200-clock limit whatever the grant wait of time alignment. The runs with E = 30 and with a
bound of 18 were not repeated after the change. That every
accepted job ends is proven only after an abort. Without one it rests on the units answering,
which the specifications do not bound. ``a_abort_no_write`` runs in simulation only.

Pulse bank proof
~~~~~~~~~~~~~~~~

``mtp_fv_pulse_banks`` combines the commit and bank-validity logic of the register file for
one chain, one CFR stage with its eight generators, and its pulse store. Commits are free but
follow the register rules: none while the pending struct is occupied, none that makes a chain
with CFR on select an invalid pulse bank, none that selects the bank of the pulse import in
flight with any CFR setting, and none in the cycle of an import start. The marker
reaches the stage after a delay between 1 and 600 clocks that the solver picks. Import rows are
free, but only while a pulse import runs and only into its bank. The generator, row and bank
counts are package constants, so the proof runs at the shipped sizes, except the peak queue,
which has two entries instead of 16. The pulse lengths come free with every commit, so pulses
of every length and queue waits up to 120 clocks are in the model. The stage's ``wide`` input is
tied low, so the proof covers one stage in normal mode. The wide pair has its own bounded proof,
``pulse_pair_banks`` (see Wide pair proofs). Stages 1 and 2 and
chains 1 to 3 differ only by index. The power comparisons of the peak qualifier are cut to free
values, and the data paths are not in the model.

``import_unselected``, ``applied_settled`` and ``import_not_applied`` close the stall in which a
commit with CFR off selected the bank under import and the stage then held that bank busy until
a later commit, so the import never ended. In a run by hand on the earlier register file, without
the commit rule, ``import_unselected`` failed at step 4, and ``make formal`` does not repeat that
run. The proof shows that the stage lets go of the bank once the
marker arrives. That the engine count and the generators then let go within a pulse length is
read from the RTL and not proven, and no property bounds the length of the import itself.

The proof assumes that a generator's row queue never runs dry (``a_row_ready`` in simulation).
The Crest-factor reduction specification argues this from the row-0 copy, which the stage
fills as soon as a bank applies, and the proof does not. ``import_not_pending`` has no concurrent form, because ``mtp_cfg_banks`` does
not see whether the pending struct enables CFR on the chain. The LUT and coefficient inputs of
the register file are tied off in this task.

Wide pair proofs
~~~~~~~~~~~~~~~~

Three proofs take chains 0 and 1 as a pair that can go wide. They stand beside ``lut_banks``
and ``pulse_banks`` instead of extending them, so that those keep their run times. Commits in
all three follow the same rules: PAIR_CTRL sets both wide bits of a pair, and a commit that
changes them needs both chains disabled before and after, with nothing owned by the manager and
no import on either chain. Each harness builds its own view of the pair from the raw committed
struct (while the lead's wide bit is set, the partner takes the lead's whole slice) and states
its properties against that view, so they do not rest on the register file's copy of the
lead's slice.

``pair_banks`` contains the commit and bank-validity logic of the register file
(``mtp_cfg_commit`` and ``mtp_cfg_banks``) at two chains. Commits also follow the pulse and LUT
validity rules of the snapshot, and a wide lead does not adapt. Imports are free. The manager's
owned select and write-back are free, except that the manager takes a chain only while it adapts
with no table import of its own, never takes the partner of a pair that is or becomes wide, and
writes a select back only while it holds it. The properties are these:

* ``pair_same_banks`` and ``pair_same_slice``: while the pair is wide, the partner sees the
  lead's slice, with its pulse and LUT bank.
* ``pair_same_select``: both halves have the same live pulse select and LUT select, the latter
  being the owned select while the manager holds the lead.
* ``pulse_import_unused`` and ``lut_import_unused``: an import in flight never writes a bank
  that its half uses in the committed or pending struct or through the owned select, and for
  the partner of a wide pair that use is the lead's live state. As in ``pulse_banks``, the CFR
  and DPD settings do not matter.
* ``table_import_not_partner``: no LUT or coefficient import runs for the partner of a pair that
  is wide in the committed or pending struct.
* ``lut_import_both_halves``: a LUT import to a wide lead also writes the partner, whose bank
  then reads invalid and is not in use.
* ``partner_not_owned``, ``import_chain_mapped``, ``pulse_import_invalid`` and
  ``lut_import_invalid`` are proven with them.

``lut_pair_banks`` contains two full-size predistorters as lead and partner (``Partner`` set on
the second), with their links crossed. The harness writes out the pair wiring of the top level:
every LUT write of a wide chain enters both halves in the same clock, the partner takes the
lead's owned select, and the partner's own write port stays idle. The committed configuration
is a small model like the one in ``lut_banks`` (it changes only at a commit with no marker in
flight, its marker reaches both predistorters 4 clocks later, and a write-back lands in the next
clock), seen through the register file's view function. LUT writes are free in every clock,
with any bank. ``pair_same_mode`` and ``pair_same_bank`` hold at every stage from the
predistorter input to the end of the actuator: both halves run the same mode, and a wide stage
carries the same bank in both. ``pair_write_unused`` says that a write landing in either half
misses the bank of every wide stage of both halves up to the read stage, and
``pair_write_both`` that a write to a wide chain is taken by both halves in the same clock.

A first version read the configuration from ``mtp_cfg_commit`` itself, and PDR had not closed
it after about 10 minutes, so we use the small model. The harness assumes that the manager takes
a chain only while it is enabled and adapts in the committed configuration. Without that rule,
PDR found a trace in which the manager takes the partner in the clocks after a commit that
leaves wide mode, while the predistorters still run wide, and the halves then select different
banks until the marker arrives. The rule was not checked against the manager's RTL.

``pulse_pair_banks`` is bounded. It contains the register file at two chains, as in
``pair_banks`` but with the LUT side tied off, stage 0 of both halves (``Partner`` set on the
second) with their links crossed, and a pulse store per half. The ``wide`` input of each stage
comes from the committed configuration. The marker reaches both stages after the same free
delay of 1 to 15 clocks. Import rows go only to the store of the chain under import and only
into its bank. The power comparisons of both peak qualifiers are cut to free values, and while
both halves run wide, the wide comparisons and the lane tie-break are taken equal in both,
because both halves see the same four powers. The peak queue has two entries. The properties are
these:

* ``pair_same_mode`` and ``pair_same_bank``: both stages run the same mode and, in wide mode,
  apply the same bank.
* ``pair_lockstep``: after two clocks in wide mode, both halves allocate the same generators in
  the same clock (the formal form of ``a_pair_lockstep``).
* ``pair_alloc_bank``: when both halves allocate generator g in wide mode, both latch the same
  bank for the pulse.
* ``pair_write_not_applied``, ``pair_write_not_read``, ``pair_write_not_filled`` and
  ``pair_write_not_held``: a row written into a half's bank misses the bank that half applies,
  reads and fills, every bank its generators hold, and in wide mode the bank the other half
  applies.
* ``pair_import_not_applied``: while a pulse import runs, the half under import applies its bank
  only while a marker is on its way, as ``import_not_applied`` states for one chain.

The pulse store refuses a row for a busy bank, so a register file that lets an import into a
bank the partner applies does not corrupt the bank. The import then waits for a marker that may
never come. This is why the W-4 test bug of this proof is caught by
``pair_import_not_applied`` and not by a write property.

In a cover run by hand (smtbmc, depth 50), which ``make formal`` does not repeat, a write into
the partner's store in wide mode came at step 7 and the first allocation of a wide pair at step
39. An allocated pulse waits up to 22 clocks before its first tap, so within the depth of 56 the
generators of a wide pair hold a pending pulse but never play one, and no bank switch under a
playing pulse is reached. Steps past 56 took 20 s and more each, so the bound was not raised.
The induction that ``pulse_banks`` closes for one stage needs, for a pair, invariants on the
partner's idle first clock, the lane bits in the queue and the peak pipeline, the remaining
clock count of each generator (one more for a lane-1 pulse), and generator states that are
equal across the halves apart from that one-clock shift. They are not written yet.

Every property of the three pair proofs that compares the two halves also runs as a concurrent
assertion in the assertion section of ``mtp_dfe``, which contains both halves. The assertions
reach into the register file and the chain units by hierarchical name. Like the harnesses,
those of the register file build the pair view from the raw committed and pending structs
(``cfg_q`` and ``pending_cfg_q`` of ``mtp_cfg_commit``), so they do not rest on the register
file's view of the lead's slice. They run in every top-level test of ``make test``. The pair
unit testbenches contain no ``mtp_dfe`` and do not run them.

============================  =======================================  ======================
formal property               assertion in ``mtp_dfe``                 fired by
============================  =======================================  ======================
``pair_same_slice``           ``a_pair_same_slice``                    ``mtp_cfg_reg_pkg.sv``
``pair_same_banks``           ``a_pair_same_banks``                    ``mtp_cfg_reg_pkg.sv``
``pair_same_select``          ``a_pair_same_select``                   ``mtp_cfg_reg_pkg.sv``
``pulse_import_unused``       ``a_pulse_import_unused``                ``mtp_cfg_commit.sv``
``lut_import_unused``         ``a_lut_import_unused``                  not shown
``table_import_not_partner``  ``a_table_import_not_partner``           ``mtp_cfg_banks.sv``
``lut_import_both_halves``    ``a_lut_import_both_halves``             not shown
``partner_not_owned``         ``a_partner_not_owned``                  not shown
``pair_same_mode`` (LUT)      ``a_pair_dpd_mode``                      not shown
``pair_same_bank`` (LUT)      ``a_pair_dpd_bank``                      ``mtp_cfg_reg_pkg.sv``
``pair_write_unused``         ``a_pair_dpd_write_unused_lead``,        not shown
                              ``a_pair_dpd_write_unused_half``
``pair_write_both``           ``a_pair_lut_both``                      not shown
``pair_same_mode`` (pulse)    ``a_pair_cfr_mode``                      not shown
``pair_same_bank`` (pulse)    ``a_pair_cfr_bank``                      ``mtp_cfg_reg_pkg.sv``
``pair_lockstep``             ``a_pair_lockstep`` (``mtp_cfr_stage``)  not shown
``pair_alloc_bank``           ``a_pair_alloc_bank``                    not shown
``pair_write_not_applied``    ``a_pair_cfr_write_unused``              ``mtp_cfg_reg_pkg.sv``
``pair_import_not_applied``   ``a_pair_import_not_applied``            ``mtp_cfg_commit.sv``
============================  =======================================  ======================

The last column names the deliberate test bug of ``bug.tsv`` that made the assertion fail in
simulation. Each bug was applied to a copy of the repository, whose ``dv/simrun.py`` also raised
Verilator's error limit (``+verilator+error+limit``) so that every failing assertion was
reported and not only the first. With the ``mtp_cfg_reg_pkg.sv`` bug,
``bank_switches_and_imports_in_traffic`` and ``partner_lut_import_refused_w4`` both failed on
``a_pair_same_slice``, ``a_pair_same_banks`` and ``a_pair_same_select``, the first case also on
``a_pair_cfr_bank`` and ``a_pair_cfr_write_unused`` and the second on ``a_pair_dpd_bank``. With the
``mtp_cfg_banks.sv`` bug, ``partner_lut_import_refused_w4`` failed on
``a_no_partner_table_import`` of ``mtp_cfg_banks`` and then ``a_table_import_not_partner``.
With the ``mtp_cfg_commit.sv`` bug, ``partner_pulse_import_in_use_refused`` failed on
``a_pulse_not_in_use`` of ``mtp_cfg_banks``, ``a_pulse_import_unused`` and
``a_pair_import_not_applied``. No earlier top-level case imports a pulse into the bank that a
wide pair applies, so that case was added for this check.

No run of the three bugs made the assertions marked "not shown" fail, and no other fault was
run against them, so their failure in simulation is not demonstrated. The new assertions
passed in ``test_top_wide.py``, ``test_top_wide_model.py``, ``test_top_transmit.py``,
``test_top_capture.py``, ``test_top_features.py``, ``test_top_pa.py``, ``test_top_reset.py`` and
``test_top_one_chain.py`` (whose one-chain build has no pair, so only the two import checks
apply there) and have not yet run in the other top-level tests. The properties that concern one chain only keep their
earlier forms: ``pulse_import_invalid`` as ``a_pulse_import_invalid`` in ``mtp_cfg_banks``,
and the per-half parts of the write properties as ``a_write_not_readable`` in ``mtp_dpd`` and
``a_no_write_busy_bank``, ``a_read_busy_bank`` and ``a_fill_busy_bank`` in
``mtp_cfr_pulse_store``. ``import_chain_mapped`` and ``lut_import_invalid`` have no concurrent
form.

Capture slot proof
~~~~~~~~~~~~~~~~~~

``mtp_fv_cap_slots`` contains the observation path of one chain as the writer and the whole
capture memory with its FIFOs, arbiter and slots. Holder releases, export acquires, readers
and every configuration field are free in every cycle, and an export releases only a slot it
owns. An owner model follows the command table of the Capture specification and keeps each
slot's length at allocation. The deliberate bug is caught by ``length_held`` and
``capture_slot`` rather than by a word clash, because a clash needs a finished capture of about
1,030 clocks, past the base case, while the induction step covers it. The word-level checks
(``write_in_capture``, ``write_not_owned``) have no concurrent form, because ``mtp_cap_slots``
sees no addresses.
