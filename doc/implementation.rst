Implementation
==============

This document gives the results of synthesis, layout and the gate-level checks, with the make
target that measured each. None of them runs in CI.

Synthesis
---------

``make timing`` synthesizes each unit on its own and times it with OpenSTA against 2.713 ns
at the slow corner, before layout, with no wire load and an ideal clock. Every unit meets it,
the CFR with the least slack (813.0 ps, one pulse-tap multiply in a generator). The units
that the 400 MHz mode changed were timed again on the RTL of the mode, as below.

``make synth`` elaborates each build whole with slang and synthesizes every distinct module
once at the ASAP7 slow corner (RVT cells, fakeram macros for arrays over 4,096 bits). The
units, one chain and the top level are kept apart. Large submodules that repeat are
synthesized once and kept as instances (parts): the pulse generators of the CFR stages, the
filter rails and carriers of the DUC, the correlator lanes of time alignment, the Gram lanes
of the adaptation engine and the DPD branches. Instances with the same elaborated RTLIL share
one part, so the 24 generators of a chain need eight runs, one for each slot index. Smaller
repeated modules such as the floating-point units stay flattened, because as parts they cost
far more slack or area than they saved in run time (the engine's worst slack fell from
811.5 ps to 272.6 ps in a trial with the floating-point units as parts). A module's netlist
is cached under a key of its elaborated RTLIL and its sources, so the one-chain build reuses
everything it shares with the four-chain build. The modules are then linked into one netlist
per build, and OpenSTA times that netlist whole against 2.713 ns with data pins only and no
input or output delays, so paths between units are included. The reset nets are listed apart
with their fanout and are not timed, because their recovery and removal checks wait for the
reset buffers of layout.

The module runs shared the machine with layout runs and tests (load average 11 to 25 on 8
cores), so the synthesis times only give the order of magnitude.

Unit timing of the 400 MHz mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CFR, the DUC and the register file were run through ``make timing``
(``syn/unit_timing.sh mtp_cfr mtp_duc mtp_cfg``) on the RTL of the mode. Each unit is
synthesized with its default parameters, so the CFR and the DUC are in the lead's form
(``Partner`` = 0) and the register file has four chains. The figures are register to
register inside the unit. The last column is the slack of the 20th of the worst endpoints
that the run lists, so every endpoint outside the list has at least that slack.

.. list-table::
   :header-rows: 1

   * - unit
     - WNS (ps)
     - TNS (ps)
     - worst data-path slack (ps)
     - worst path
     - 20th worst endpoint (ps)
   * - CFR
     - 0.0
     - 0.0
     - 813.0 (met)
     - ``g_stage[2].u_stage.g_gen[1].u_gen.tap_q[0]`` to ``g_stage[2].u_stage.g_gen[1].u_gen.prod_iq_q[31]``
     - 837.2
   * - DUC
     - 0.0
     - 0.0
     - 985.0 (met)
     - ``g_carrier[0].u_carrier.u_q[20]`` to ``g_carrier[0].u_carrier.mix_qs_q[31]``
     - 1,043.4
   * - CFG
     - 0.0
     - 0.0
     - 1,591.8 (met)
     - ``u_commit.phase_q[1]`` to ``u_commit.strobe_count_q[31]``
     - 1,647.0


In the CFR all 20 worst endpoints are pulse-tap products of the generators, where the tap
select sits in front of the 16x16 multiply, as before the mode. The peak queue, the generator
allocation, the cross-lane window compares and the pulse sums of each stage are none of them,
so each of their paths has at least 837.2 ps. In the DUC the worst paths are the mixer
products and the filter products of both carriers, and the wide coefficient select into
``coef_q`` is not among them (at least 1,043.4 ps). In the register file the strobe counter
and the event counters take all 20 places, so the commit check with the mode-change causes,
which ends in the pending struct and the commit status, has at least 1,647.0 ps. No path
failed, so no RTL was changed.

Some paths of the mode are still untimed. The link between the two halves of a wide pair
crosses the unit ports, which ``make timing`` leaves unconstrained. Every link signal leaves
its half from a flop and is registered on arrival in the other half, behind at most the gate
of the cross sum in wide mode, so each of these paths is one flop to one flop through the
top-level wiring. The partner's forms (``Partner`` = 1) of the CFR and the DUC were not run.
They use the same logic with the other lane's window slots, table phases and start offset.
Paths between the register file and the units, such as ``cfg`` into the DUC's coefficient
select or the manager's bank write-back into the commit check, are paths between units, which
only ``make synth`` times (section Timing below). The CFR took about an hour to synthesize
on the shared machine, and the DUC about half an hour.

Cells and area
~~~~~~~~~~~~~~

The rows of the chain units give one chain, and the totals count every instance, so the
four-chain total holds four of each. A unit row includes its parts, and the part rows are
shown for reference only. The synthesis time of a unit counts the unit and each of its
distinct parts once.

.. list-table::
   :header-rows: 1

   * - module
     - build
     - cells
     - macros
     - area (µm²)
     - synthesis (s)
   * - top level
     - one chain
     - 189
     - 0
     - 24.6
     - 1
   * - top level
     - four chains
     - 543
     - 0
     - 59.6
     - 1
   * - chain (wrapper only)
     - both
     - 0
     - 0
     - 0.0
     - 0
   * - DUC, per chain (shell, two carriers, four filter rails)
     - both
     - 172,836
     - 0
     - 20,933.0
     - 128
   * - DUC carrier, one of two, without its rails
     - both
     - 20,663
     - 0
     - 2,557.6
     - 57
   * - DUC filter rail, one of four
     - both
     - 32,739
     - 0
     - 3,932.9
     - 70
   * - CFR, per chain (shell and 24 generators)
     - both
     - 416,537
     - 9
     - 66,362.9
     - 513
   * - CFR generator, one of 24 (eight forms)
     - both
     - 11,651 to 12,204
     - 0
     - 1,485.7 to 1,549.9
     - 20 to 36 each
   * - DPD, per chain (shell and eight branches)
     - both
     - 423,094
     - 0
     - 53,853.7
     - 135
   * - DPD branch, one of eight
     - both
     - 49,008
     - 0
     - 6,103.6
     - 57
   * - OUT, per chain
     - both
     - 22,975
     - 0
     - 2,816.3
     - 61
   * - CFG
     - one chain
     - 27,982
     - 0
     - 4,252.3
     - 32
   * - CFG
     - four chains
     - 39,168
     - 0
     - 5,615.7
     - 56
   * - OBS
     - one chain
     - 30,946
     - 0
     - 4,067.0
     - 60
   * - OBS
     - four chains
     - 31,220
     - 0
     - 4,096.1
     - 61
   * - CAP
     - both
     - 23,208
     - 8
     - 25,411.9
     - 11
   * - DMA
     - one chain
     - 11,778
     - 0
     - 1,682.4
     - 7
   * - DMA
     - four chains
     - 11,706
     - 0
     - 1,679.6
     - 7
   * - COEF
     - one chain
     - 38,580
     - 4
     - 6,346.1
     - 54
   * - COEF
     - four chains
     - 43,554
     - 4
     - 6,844.5
     - 90
   * - time alignment (shell and 16 correlator lanes)
     - both
     - 315,453
     - 0
     - 39,217.2
     - 451
   * - correlator lane, one of 16
     - both
     - 10,703
     - 0
     - 1,304.9
     - 23
   * - adaptation engine (shell and 16 Gram lanes)
     - both
     - 575,652
     - 6
     - 74,095.1
     - 509
   * - Gram lane, one of 16
     - both
     - 24,190
     - 0
     - 2,997.6
     - 45
   * - **total**
     - one chain
     - 2,059,230
     - 27
     - 299,062.5
     - 1,962
   * - **total**
     - four chains
     - 5,182,272
     - 54
     - 732,883.5
     - 2,023


The figures are those of the current RTL, with the 400 MHz mode. ``make synth`` ran from an
empty cache with two module runs at a time (``SYNTH_JOBS`` = 2), on a machine shared with two
layout runs and tests. The four-chain build synthesized every module, and the one-chain build
then reused all of them except its own CFG, OBS, DMA, COEF and top level. Release 1.0 took
22,485 s of synthesis for the one-chain build with only the DPD branches as parts.

Against release 1.1 (2,013,560 and 4,998,776 cells) the one-chain build has 45,670 cells
more (2.3%). Most of them are in the CFR (41,620 more), whose pulse length per bank, peak
queue and two-lane qualifier came with the mode. The DPD grew by 2,561, the engine by 3,170
(the NMSE task's new standard error), and CFG and the DUC by 798 and 905. Time alignment and
OBS, whose RTL did not change, came out 3,770 cells smaller and 628 larger, which gives an
idea of the spread from one synthesis to the next. The four-chain top level has 543 cells
against 237, for the pairing of the two halves.

Timing
~~~~~~

.. list-table::
   :header-rows: 1

   * - build
     - WNS (ps)
     - TNS (ps)
     - worst data-path slack (ps)
     - worst path
   * - one chain
     - 0.0
     - 0.0
     - 811.5 (met)
     - ``u_adapt/u_norm.walk_q`` to ``u_adapt/u_gram.g_lane[0].u_lane/acc_im_hi_q[2][23]``
   * - four chains
     - 0.0
     - 0.0
     - 677.0 (met)
     - ``u_cfg/u_commit.cfg_q[1468]`` to ``g_chain[3].u_chain/u_cfr/g_stage[0].u_stage.u_peak.thr_square_q[30]``


All 200 reported endpoints of the one-chain build run from the normalizer's walk counter into
the Gram lanes (811.5 to 811.6 ps), so every other endpoint has at least 811.5 ps. The paths
from the alignment stream into the basis generator, which led in release 1.1 with 680.3 ps,
are no longer among them. In the four-chain build the ten worst paths run from one bit of the
committed configuration of chain 1 or chain 3 into the threshold squares of that chain's CFR
peak engines (677.0 to 776.5 ps). Chains 1 and 3 are the partners of the two pairs, and the
one-chain build has no partner. These paths cross from ``cfg`` into the units, so only
``make synth`` times them. No data path of either build fails, so no RTL was changed.

The first four-chain timing of ``make synth`` was stopped by the kernel for memory, because
two layouts and tests shared the machine. So the linked netlist of 5.2 million cells was
timed again on its own, with ``syn/synth.sh`` and ``FILELIST=mtp_dfe TIMING_ONLY=1`` on the
netlists already written, in 212 s at a peak of 14.7 GB. The one-chain build was timed within
``make synth`` (219 s for its run).

Reset nets
~~~~~~~~~~

The reset nets of the one-chain build are listed below with the reset pins they drive. The
listing follows the nets into the parts. They are unbuffered before layout and are not timed
here.

.. list-table::
   :header-rows: 1

   * - net
     - drives
     - reset pins
   * - ``rst_n`` port
     - the top level
     - 25
   * - chain leaf 0
     - DUC of chain 0
     - 1,633
   * - chain leaf 1
     - CFR of chain 0
     - 7,150
   * - chain leaf 2
     - DPD of chain 0
     - 1,627
   * - chain leaf 3
     - OUT of chain 0
     - 985
   * - unit leaf 0
     - CFG
     - 4,649
   * - unit leaf 1
     - OBS
     - 453
   * - unit leaf 2
     - CAP
     - 125
   * - unit leaf 3
     - DMA
     - 217
   * - unit leaf 4
     - time alignment
     - 993
   * - unit leaf 5
     - adaptation engine
     - 381
   * - unit leaf 6
     - COEF
     - 1,803
   * - unit leaf 7
     - top level
     - 4


The two synchronizer flops, the branch flops and chain leaves 4 and 5 drive data pins only
(between 1 and 9 each), and no net drives both reset and data pins. The largest nets are
chain leaf 1 (7,150 pins in the CFR) and unit leaf 0 (4,649 pins in the CFG), which layout
must buffer.

Place and route
---------------

One chain is about two million cells and the four-chain build about five million, while the
OpenROAD flow needs about 18 GB for 60,000 cells. So we lay out unit by unit on this 24 GB
machine. ``make pnr`` runs the stock OpenROAD flow for ASAP7 at ``$FLOW_HOME`` once per entry of
``PNR_UNITS``, from ``syn/pnr/config.mk`` (with ``UNIT`` naming the layout) and
``syn/pnr/constraint.sdc``. Each run keeps its own work folder under ``$(BUILD)/pnr/<unit>``. A
unit whose ports are all packed is its own top. The others go through a wrapper in
``syn/pnr/`` that only instantiates them and packs their array ports. A large unit is laid out
through the modules it repeats, so one layout holds a single CFR pulse generator, for example,
and not the eight of a stage.

The constraints are the same for every layout. The clock is 2.713 ns with 50 ps of setup and
10 ps of hold uncertainty. Every input and output gets a third of the period as its maximum
delay and 20 ps as its minimum delay, referenced to the clock pin of one register of the unit,
because the neighbouring units hang on the same clock tree. There are no timing exceptions.
Both corners are timed: WC (slow cells, 0.63 V, 100 °C) and BC (fast cells, 0.77 V, 25 °C).
Arrays over 4,096 bits become fakeram macros, which the flow places with a 2 µm halo.

A layout passes when every net is routed, the detailed router reports no DRC violation and
no setup or hold slack is negative at either corner. The flow stops with an error on an
unrouted net. After the flow, OpenROAD runs ``syn/pnr/corner_slack.tcl`` on the routed database
with its extracted parasitics and writes the worst slack of each path group per corner.
``make pnr-report`` (``syn/pnr_report.py``) reads these reports into the table below and fails
on a miss or on a report it cannot read. Every layout also times recovery and removal of the
unit's reset pins from its reset port, under the port budget (path group ``asynchronous``), and
the slacks include them.

Layouts that pass
~~~~~~~~~~~~~~~~~

The table is the output of ``make pnr-report`` with the default ``PNR_UNITS``. Cells and area
leave out the filler cells, and the run time is the sum of the flow's stages on a shared
machine. The rows of ``cfr_generator``, ``out``, ``duc_nco`` and ``dpd_hb`` ran on the current
RTL. The rows of ``dma``, ``obs`` and ``top_logic`` come from runs on the RTL of release 1.0 and
the others from runs on the RTL of release 1.1, and none of the modules they hold has changed
since.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
     - area (µm²)
     - routed nets
     - DRC
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - run time (min)
     - result
   * - cfr_generator
     - 13,968
     - 0
     - 1,736.3
     - 14,016
     - 0
     - 617.7
     - 23.7
     - 755.2
     - 10.1
     - 19
     - pass
   * - dma
     - 13,603
     - 0
     - 1,839.8
     - 13,320
     - 0
     - 627.0
     - 18.5
     - 751.5
     - 8.9
     - 98
     - pass
   * - out
     - 25,250
     - 0
     - 3,065.3
     - 24,594
     - 0
     - 846.7
     - 15.9
     - 1489.0
     - 7.2
     - 24
     - pass
   * - duc_nco
     - 4,863
     - 0
     - 555.7
     - 4,573
     - 0
     - 872.2
     - 10.7
     - 1347.1
     - 7.2
     - 8
     - pass
   * - dpd_hb
     - 13,136
     - 0
     - 1,863.0
     - 12,370
     - 0
     - 668.3
     - 16.2
     - 769.3
     - 9.8
     - 13
     - pass
   * - obs
     - 33,829
     - 0
     - 4,399.8
     - 32,582
     - 0
     - 213.3
     - 13.4
     - 522.1
     - 5.3
     - 113
     - pass
   * - top_logic
     - 505
     - 0
     - 47.8
     - 539
     - 0
     - 425.5
     - 23.3
     - 668.1
     - 10.2
     - 5
     - pass
   * - fp_i2f
     - 1,323
     - 0
     - 169.1
     - 1,221
     - 0
     - 962.6
     - 12.0
     - 1400.5
     - 11.0
     - 34
     - pass
   * - cap
     - 30,879
     - 8
     - 26,284.4
     - 30,664
     - 0
     - 100.7
     - 57.8
     - 510.6
     - 6.9
     - 101
     - pass
   * - duc_fir
     - 35,170
     - 0
     - 4,341.6
     - 34,158
     - 0
     - 139.8
     - 46.1
     - 1009.9
     - 17.8
     - 60
     - pass
   * - align_power
     - 13,915
     - 0
     - 1,646.7
     - 14,755
     - 0
     - 555.1
     - 3.8
     - 719.0
     - 2.8
     - 37
     - pass
   * - align_control
     - 12,705
     - 0
     - 1,469.0
     - 14,088
     - 0
     - 259.1
     - 11.4
     - 589.0
     - 8.4
     - 45
     - pass
   * - align_reader
     - 13,040
     - 0
     - 1,740.6
     - 12,545
     - 0
     - 781.4
     - 19.1
     - 1296.6
     - 12.0
     - 25
     - pass


The ``cfr_generator`` layout holds one CFR pulse generator (``mtp_cfr_generator``), the module
with the least setup slack before layout (``make timing``), in the partner's form, which is the
larger of the two. The ``dma`` layout holds the AXI manager (``mtp_dma``) with the parameters of
the four-chain build, ``out`` the output stage of one chain (``mtp_out`` with ``mtp_out_power``),
``duc_nco`` the carrier NCO (``mtp_duc_nco``), ``dpd_hb`` the DPD half-band (``mtp_dpd_hb``) and
``duc_fir`` one rail of the DUC polyphase filter (``mtp_duc_fir``). ``out`` and ``dpd_hb`` are
laid out in the lead's form (``Partner`` = 0), and their partner's form has had no layout. The ``obs`` layout holds the observation path (``mtp_obs`` with its DC, screen,
power and ratio modules) with the parameters of the four-chain build. The ``fp_i2f`` layout
holds the integer to floating-point converter of the engine's normalizer and NMSE units
(``mtp_fp_i2f`` with the shared rounding stage ``mtp_fp_round``). The ``cap`` layout holds the
capture memory with its eight macros and the arbiter (``mtp_cap``, ``mtp_cap_arb``,
``mtp_cap_slots`` and the ``mtp_ram_sp`` wrappers), and its floorplan is described below.
The ``align_reader`` layout holds the capture reader of time alignment (``mtp_align_reader``). Its stages up to global routing ran earlier on the same alignment RTL, and their files were dated anew so that the flow went on from there after the register file and manager changed. The ``align_power`` layout holds the power and score search of time alignment
(``mtp_align_power``) at its shipped size, and ``align_control`` its job control with the fine
score comparison (``mtp_align_ctrl`` and ``mtp_align_score``, wired as in the unit). The
``align_control`` top has 3,012 port bits, more pin places than the die of 40% utilization
has, so its core is made larger (22%). The run times of ``cap`` and ``duc_fir`` include their
stages up to global routing, which ran earlier on the same RTL.

The ``top_logic`` layout holds the top level's own logic in a wrapper: the reset synchronizer,
the reset tree with the four-chain parameters (8 unit leaves, 6 leaves per chain) and the
LUT write merge, which is reset from the top level's leaf as in ``mtp_dfe``. Synthesis would
merge the alike flops of the tree into one flop per stage, so the layout marks them ``keep``
(``syn/pnr/keep_reset_tree.tcl``, as ``make synth`` does), and all 47 flops remain. Its
``asynchronous`` path group times recovery and removal of every tree flop from the reset
port and of the merge flop from its leaf. The least removal slack is that of the merge flop
(10.2 ps at BC). The leaves leave the layout through output ports under the usual port
budget, so the wires from a leaf to the reset pins of its unit are still in no layout.

The hold slack is small everywhere, because the flow repairs hold only up to zero and the
10 ps of hold uncertainty are already counted in it. A first ``fp_i2f`` run missed by 0.47 ps
at WC on an input port, because the final extraction came out slightly faster than the
estimate that the repair had worked on. The first ``dpd_hb`` run on the current RTL missed the
same way by 1.8 ps at WC, from the ``composite`` input port through one input buffer into the
first flops of the input delay (``u_pad``). So ``fp_i2f`` and ``dpd_hb`` repair hold up to 10 ps
(``HOLD_SLACK_MARGIN``), and ``cap`` up to 20 ps, and the final extraction still took 13 ps of
those 20 at the macro write pins of ``cap`` (6.9 ps left at BC).

Layouts that have not passed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These layouts had two rounds of work, some of them only up to synthesis, and are listed
with their best figures. All of them ran on the RTL of release 1.1 or earlier. Since then the
400 MHz mode has changed the peak engine and the pulse store of ``cfr_parts``, the
coefficient store and chain control of ``coef`` and the register file of ``cfg``, so those
three rows are of RTL that is no longer current. The modules of the other rows have not
changed. The cell counts and areas of ``cfr_parts``, ``coef`` and ``solve_parts`` are
those of their routed databases. The others come from the flow's own synthesis (stage 1), before
placement and buffering, and ``make pnr-synth-report`` prints them.

.. list-table::
   :header-rows: 1

   * - layout
     - modules
     - cells
     - macros
     - area (µm²)
     - best state
   * - ``cfr_parts``
     - CFR peak engine, clipper and one pulse store with its two macros (``mtp_cfr_peak``, ``mtp_cfr_clip``, ``mtp_cfr_pulse_store``, with ``mtp_mag``, ``mtp_recip`` and ``mtp_cfr_marker``)
     - 46,136
     - 2
     - 9,896.6
     - routed, 0 DRC, setup WC 182.9 ps and BC 747.1 ps, hold WC 19.5 ps and BC -2.5 ps (miss) on the RTL of release 1.1
   * - ``coef``
     - coefficient manager (``mtp_coef`` whole), four-chain parameters
     - 47,968
     - 4
     - 7,112.5
     - routed, 0 DRC, setup WC 62.8 ps and BC 490.5 ps, hold WC 45.6 ps and BC -4.9 ps (miss) on the RTL of release 1.1; -2.1 ps on the RTL before the review fixes
   * - ``solve_parts``
     - the solver's setup and one triangle store with its macro, beside the Gram normalizer (``mtp_adapt_solve_setup``, ``mtp_adapt_solve_mem``, ``mtp_adapt_norm``, with ``mtp_fp_add``, ``mtp_fp_mul`` and ``mtp_ram_1r1w``)
     - 18,639
     - 3
     - 3,186.7
     - routed, 0 DRC, setup WC 222.3 ps and BC 754.4 ps, hold WC 9.9 ps and BC -3.6 ps (miss)
   * - ``cfg``
     - register file and scheduler (``mtp_cfg`` with its commit, events, banks, adapt and sched modules), four-chain parameters
     - 35,562
     - 0
     - 5,167.9
     - stopped in clock tree synthesis on the RTL before the review fixes; globally routed on the register file of release 1.0 (setup 157.7 ps, hold 10.3 ps)
   * - ``align_parts``
     - one correlator lane (``mtp_align_lane``) and the Farrow interpolator with 4 of its 16 lanes
     - 36,590
     - 0
     - 5,007.1
     - synthesized only
   * - ``solve_fp``
     - the solver's complex multiply-subtract lane (``mtp_adapt_solve_mac``) and reciprocal square root (``mtp_fp_rsqrt``)
     - 34,772
     - 0
     - 4,443.7
     - synthesized only
   * - ``dpd_branch``
     - one DPD actuator branch (``mtp_dpd_branch``)
     - 50,231
     - 0
     - 6,346.1
     - synthesized only, too large for this machine
   * - ``adapt_solve``
     - the whole Cholesky solver (``mtp_adapt_solve``)
     - 109,383
     - 6
     - 15,663.2
     - synthesized only, too large for this machine


The three routed misses sit on macro pins that an input port drives through buffers alone,
with the port's 20 ps minimum delay and the macro's 50 ps hold time. ``cfr_parts`` misses on five
write-data pins of one pulse-store macro, fed from ``store_wr``, ``coef`` on the read address of a
coefficient-store macro, fed from ``coef_rd_index`` and ``coef_rd_chain``, and ``solve_parts`` on two
write-data pins of its triangle-store macro, fed from ``mem_wr_data``. The input delay is
referenced to the clock pin of one register of the unit. In ``coef`` the clock tree reaches the
macro's read clock about 30 ps after that register at BC, and in ``cfr_parts`` the path is one
input buffer, about 33 ps from the port to the pin against the 50 ps hold time and 10 ps of
uncertainty. The repair after global routing brought them to a few picoseconds above zero, and
the final extraction took the rest. The second attempt of each repaired hold to 20 ps
(``HOLD_SLACK_MARGIN``, from clock tree synthesis on for ``cfr_parts`` and from synthesis on the
RTL of release 1.1 for ``coef``), and ended at -2.9 ps and -4.9 ps, so the margin was not enough. The
repair found these pins above its margin in the global routing estimate and left
``store_wr[99]`` with no hold buffer. A larger margin, a clock tree that balances the macros
against the registers, or a register in front of each macro pin that a port drives would be
the next step. In the whole chip these pins are driven by registers of the neighbouring unit,
so only a layout with its neighbour can show whether the path misses there.

``cfr_parts`` routed in 21 minutes at 17.4 GB in its second attempt, and ``coef`` in 34 minutes
at 16.1 GB. ``solve_parts`` had its first complete run, with no hold margin, after a first
detailed routing that was stopped for memory. ``cfg`` was not run again, because its detailed routing would have needed the
memory that ``coef`` held. ``align_parts`` and ``solve_fp`` did not get a run.

Capture memory
~~~~~~~~~~~~~~

The eight ``fakeram7_256x256`` macros of ``cap`` have every pin on their west edge. Left to the
macro placer, they formed one block, and the repair after global routing put buffers
inside it that detailed placement could not legalize (DPL-0036). So we place them by hand
(``syn/pnr/cap_macros.tcl``) in two columns of four, the left column mirrored, with all pins
facing one channel of standard cells between the columns. The rows of macros are 88.56 µm
apart, a multiple of 2.16 µm, so the macro pins stay on the M4 tracks and the macros on the
row grid. The die is 115.8 µm by 356.4 µm with a 45 µm channel, and the 1,707 ports are
placed on its top and bottom edges only, because M4 pins on the side edges would sit
behind the macros. The repair after global routing runs.

The clock tree drives the macro clock pins through a separate branch, in which one buffer
drives the clock pins of four macros over a long wire (243 ps of wire delay and 575 ps of
slew at the pin at BC). So at BC the macro clock arrives about 130 ps after the clock of the
write-data registers, and the macro adds 50 ps of hold time. The hold repair after clock
tree synthesis found 1,003 endpoints below its 20 ps target, nearly all macro write-data
pins, and inserted 2,041 buffers, and the repair after global routing added 24 more. A clock
tree with a buffer at each macro would need far fewer hold buffers, and we have not tried one.

The detailed router started from 6,295 violations and needed four iterations (754, 337, 3
and 0). It took 74 minutes on 6 threads and 16.0 GB at its peak. An earlier floorplan with a
133 µm channel (die 204.1 µm by 356.4 µm) reached 21.3 GB in the first iteration and was
stopped. The router's memory seems to follow the row area here, perhaps because the M1 and
M2 power rails and their vias cover every row (4.7 million V1 shapes in that run and
1.5 million with the 45 µm channel).

Modules in no layout
~~~~~~~~~~~~~~~~~~~~

Each module of the one-chain build that no passing layout holds is listed with its reason.
Reduced sizes were sized with the flow's synthesis alone: a ``Generators`` parameter of the CFR
stage gives 35,581 cells at one generator, because the peak engine of every stage is about
20,000 cells, and a ``Lanes`` parameter of the DPD branch gives 33,274 cells at one lane, because
the two LUT banks in flops are about 16,300 cells. Neither layout was run, so
neither parameter was added. The flow's hierarchical mode (``BLOCKS``) would harden a repeated
module as a macro inside its parent's layout, but slang keeps every parameter of a blackboxed
instance, which OpenSTA refuses (STA-0171), and the flow reads a block's timing only at one
corner, so it has not been used.

.. list-table::
   :header-rows: 1

   * - module
     - reason
   * - ``mtp_cfr_peak``, ``mtp_cfr_clip``, ``mtp_cfr_marker``, ``mtp_cfr_pulse_store``, ``mtp_mag``, ``mtp_recip``
     - ``cfr_parts`` missed hold at BC by 2.5 ps on the RTL of release 1.1 after two attempts, and has had no layout on the current RTL (above)
   * - ``mtp_coef`` with ``mtp_coef_chains``, ``_ctrl``, ``_damp``, ``_judge``, ``_lut`` and ``_store``, ``mtp_fp_f2i16``
     - ``coef`` missed hold at BC by 4.9 ps on the RTL of release 1.1 after two attempts, and has had no layout on the current RTL (above)
   * - ``mtp_cfg`` with ``mtp_cfg_adapt``, ``_banks``, ``_commit``, ``_events`` and ``_sched``
     - ``cfg`` was stopped in clock tree synthesis and has had no layout on the current RTL (above)
   * - ``mtp_align_lane``, ``mtp_align_farrow``
     - ``align_parts`` did not get a run
   * - ``mtp_adapt_solve_mac``, ``mtp_fp_rsqrt``, ``mtp_fp_rsqrt_table``
     - ``solve_fp`` did not get a run
   * - ``mtp_adapt_solve_setup``, ``mtp_adapt_solve_mem``, ``mtp_adapt_norm``, ``mtp_fp_add``, ``mtp_fp_mul``, ``mtp_ram_1r1w``
     - ``solve_parts`` misses hold at BC by 3.6 ps (above)
   * - ``mtp_dpd_branch``
     - one branch is 50,231 cells, and its two lanes are fixed inside the module, so no smaller slice can be made by instantiation
   * - ``mtp_dpd``
     - one branch alone is 50,231 cells, and the shell's own logic is about 22,900
   * - ``mtp_cfr_stage``, ``mtp_cfr``
     - a stage holds eight generators and a peak engine of about 20,000 cells, and even one generator gives 35,581 cells
   * - ``mtp_duc_carrier``, ``mtp_duc``
     - a carrier holds two filter rails of about 34,000 cells each beside its own 14,500
   * - ``mtp_align_corr``, ``mtp_align``
     - one correlator lane is 10,974 cells, the final pass needs three lanes and the fine search sixteen, so no working lane count comes near 15,000, and the Farrow's 16 lanes are generate blocks, not a module
   * - ``mtp_adapt_gram_lane``, ``mtp_adapt_gram``, ``mtp_adapt_basis``
     - a Gram lane is 24,419 cells at the shipped 24 coefficients, and the Gram and the basis generator fit only at reduced sizes whose parameters were not added
   * - ``mtp_adapt_nmse``
     - 32,092 cells, with four fixed floating-point units of which the reciprocal square root alone is 11,543
   * - ``mtp_adapt_solve``, ``mtp_adapt``
     - the solver has one MAC lane of 24,559 cells and its own logic of about 55,000, and the engine holds it
   * - ``mtp_chain``, ``mtp_dfe``
     - about two million cells in the one-chain build


Gate-level checks
-----------------

The gate-level checks take the netlist of ``make synth`` through ``GL_NETLIST``, either the linked
netlist of a build or a list of module netlists. ``make gl-netlist`` turns the cells of each
module into their Liberty functions with Yosys, one module at a time, and folds constants and
duplicate gates with unknown values kept as they are. A part such as a Gram lane stays a module
of its own and is instanced as often as in the build. ``GL_UNITS`` keeps only the named units,
the top among them, with the parts below them. Both checks first compare the fakeram
simulation models (``rtl/common/macros``) with the pins of their Liberty views and stop on a
difference.

``make gl-sim`` runs existing top-level cocotb cases on that logic in Verilator, with random
initial values and each case from power-up in its own simulator. With ``GL_WITH_RTL=1`` the RTL
of the build stands in for the units that the netlist or ``GL_UNITS`` leaves out. The parts of
the netlist are then renamed, so that an RTL unit keeps its own submodules, and an RTL unit
that declares ``NumChains`` gets the build's value, as the top would have passed it. A port
whose width differs between the netlist and an RTL unit fails the check, since Verilator
only warns about it.

.. list-table::
   :header-rows: 1

   * - ``GL_SIM``
     - cases
     - compared with the model
   * - ``transmit``
     - ``one_carrier_bypass``
     - DAC port bit-exact
   * - ``duc``
     - ``two_carriers_over_lanes``
     - two carriers at the DAC port and framed on 1, 2 and 4 lanes
   * - ``cfr``
     - ``cfr_miss_into_clipper``
     - peak misses, clips and the DAC port with one stage and the clipper
   * - ``dpd_capture``
     - ``reset_reasserted_during_release``, ``capture_loopback_export``
     - DAC port through an imported random LUT after repeated resets, and exported captures word by word
   * - ``align``
     - ``align_job_under_full_load``
     - alignment registers of one job, the job's capture and the exports around it
   * - ``adapt``
     - ``coefficient_import_seeds_update``
     - alignment, NMSE and the trial set of a solved job
   * - ``dma``
     - ``dma_export_regions``, ``dma_import_lut``, ``dma_reset_mid_transfer``
     - the four-chain ``mtp_dma`` alone


The ``align`` and ``adapt`` cases read the ports of the alignment unit and the capture memory of
the RTL, so the capture unit must stay RTL in these two.

``make gl-reset`` runs the same logic in Icarus, where every flop and macro word starts unknown.
Every input is held at zero and ``rst_n`` low for 16 clocks, and the check fails if a control
output is unknown in the last reset clock or in any of the 200 clocks after the release. For
``mtp_dfe`` the control outputs are carrier ready, DAC valid, PA enable, IRQ, APB ready and every
AXI valid and ready, and each unit that can be checked alone has its own list in
``dv/gl/reset_check.py``. At the top level the check also watches those lists of the units
below it by their hierarchical names, 71 outputs in all for ``mtp_dfe``. A unit output that only
a part held unknown can drive may be left out only by an entry with its reason in that script,
which the check prints, and the netlist of release 1.1 needed none. The check also fails if the enable
or write address of a macro is
unknown at a clock edge where it could spoil a known word, because the macro models then skip
the write. ``GL_CELLS=models`` runs the check on the ASAP7 cell models (the ``*RVT*.v`` and
``empty.v`` files of the platform) instead, which needs about twice the memory.

``GL_UNKNOWN_PARTS`` names part types whose outputs the reset check holds at X. A gate turns an
unknown input into an unknown output or into the value it has anyway, and a flop does the same
while its reset is known. Every asynchronous reset comes from the reset tree, which ``rst_n``
clears directly, and the macro enables are watched as above. So a control output that is
known with the parts unknown has the same value in the whole netlist. An unknown one fails the
check even though the whole netlist may have it known.

Icarus needs about 6.5 KB per gate-level cell of the logic and Verilator about 9 to 11 GB per
million cells, counting every instance of a part. The whole one-chain netlist of about
2,000,000 cells would therefore need about 13 GB in Icarus and about 20 GB in Verilator, which
the layout runs did not leave free. So the reset check holds the data-path parts unknown, and
the Verilator runs each take one or two units at gate level. Together the Verilator runs put
every module of the one-chain build at gate level once.

The runs took two netlists of the one-chain build. The final one is that of the RTL of release
1.1. None of the checks has run on the netlist of the current RTL, which the 400 MHz mode and
the output stage's saturation count have changed. The other was written a few hours before from the same work, before the fixes of the
review before release 1.1 (findings RV-4 to RV-7), and differs from the final one only in CFG,
COEF and the top level. Every ``gl-sim`` case and the top-level reset check ran on the final
netlist, and most of them also on the other one. The ``dma`` case took ``mtp_dma`` of the
four-chain build, which the fixes did not change. The floating-point units, the
magnitude and the reciprocal are no parts of these netlists, so the reset check holds 68 part
instances unknown (8 DPD branches, 4 DUC filter rails, 16 Gram lanes, 16 correlator lanes and
24 CFR generators).

.. list-table::
   :header-rows: 1

   * - target
     - netlist
     - gate level
     - cells
     - result
     - build
     - memory
   * - ``make gl-reset GL_UNKNOWN_PARTS="mtp_dpd_branch mtp_adapt_gram_lane mtp_align_lane mtp_duc_fir mtp_cfr_generator"``
     - final
     - the whole netlist, 68 part instances held unknown
     - 2,013,372
     - passed, none of the 71 watched control outputs unknown, 27 macros never written with an unknown enable or address
     - 119 s (Yosys) and 1,307 s (Icarus)
     - 4.4 GB
   * - ``make gl-sim GL_SIM=align GL_UNITS="mtp_dfe mtp_chain mtp_align mtp_obs mtp_dma mtp_coef" GL_WITH_RTL=1``
     - final
     - top, chain, alignment, OBS, DMA, COEF with 4 macros
     - 400,176
     - passed, lag, phase and confidences equal to the model
     - 417 s
     - 4.8 GB
   * - ``make gl-sim GL_SIM=duc GL_UNITS="mtp_dfe mtp_chain mtp_duc mtp_cfg" GL_WITH_RTL=1``
     - final
     - top, chain, DUC, CFG
     - 199,294
     - passed, 13,341 pairs bit-exact and equal on 1, 2 and 4 lanes
     - 243 s
     - 2.4 GB
   * - ``make gl-sim GL_SIM=transmit GL_UNITS="mtp_dfe mtp_chain mtp_out" GL_WITH_RTL=1``
     - final
     - top, chain, OUT
     - 23,266
     - passed, 13,341 pairs bit-exact
     - 65 s
     - 0.5 GB
   * - ``make gl-reset GL_UNKNOWN_PARTS="mtp_dpd_branch mtp_adapt_gram_lane mtp_align_lane mtp_duc_fir mtp_cfr_generator"``
     - before the fixes
     - the whole netlist, 68 part instances held unknown
     - 2,014,158
     - passed, as above
     - 193 s (Yosys) and 1,415 s (Icarus)
     - 4.4 GB
   * - ``make gl-sim GL_SIM=dpd_capture GL_UNITS="mtp_dfe mtp_chain mtp_dpd mtp_out mtp_cap" GL_WITH_RTL=1``
     - final
     - top, chain, DPD with eight branches, OUT, CAP with 8 macros
     - 466,985
     - 2 passed, 8,868 DAC pairs bit-exact after the resets, and the exported captures
     - 358 s
     - 4.3 GB
   * - ``make gl-sim GL_SIM=cfr GL_UNITS="mtp_dfe mtp_chain mtp_cfr" GL_WITH_RTL=1``
     - final
     - top, chain, CFR with 9 macros
     - 375,052
     - passed, peak misses, clips and 13,341 pairs equal to the model
     - 425 s
     - 4.6 GB
   * - ``make gl-sim GL_SIM=adapt GL_UNITS="mtp_dfe mtp_chain mtp_adapt" GL_WITH_RTL=1``
     - final
     - top, chain, adaptation engine with 6 macros
     - 572,609
     - passed, a measure and then an update whose trial set is within the bound of the model step
     - 480 s
     - 5.4 GB
   * - ``make gl-sim GL_SIM=dma GL_TOP=mtp_dma GL_PARAMS="NumChains=4" GL_UNITS=mtp_dma``
     - four-chain, before the fixes
     - ``mtp_dma`` alone, RTL capture memory around it
     - 11,699
     - 3 passed: export regions (7 exports of 2,048 to 8,192 samples), LUT import to chains 0, 2 and 3, reset in a transfer
     - 15 s
     - 0.3 GB
   * - ``make gl-reset GL_TOP=mtp_cap``
     - before the fixes
     - ``mtp_cap`` alone with 8 macros
     - 23,196
     - passed
     - 182 s
     - 2.6 GB


Each check was also run on a copy of a netlist with a deliberate test bug:

.. list-table::
   :header-rows: 1

   * - deliberate test bug (on a copy)
     - check
     - result
   * - every reset pin of ``mtp_cap`` (125 pins on ``rst_n``) tied high
     - ``make gl-reset GL_TOP=mtp_cap``
     - failed, 1,407 unknown control samples
   * - the same copy of ``mtp_cap`` in the whole netlist (before the fixes)
     - ``make gl-reset`` at the top level, parts held unknown as above
     - failed, every control output of ``u_cap`` unknown in all 201 samples (1,407 unknown
       samples), and every other output known
   * - the inverter that drives ``dac_data[18]`` in ``mtp_out`` replaced by a buffer
     - ``make gl-sim GL_SIM=transmit`` as above
     - failed, all 13,341 pairs mismatched


The top-level reset check watches each unit's own control list, so it also catches the
capture memory with its reset cut, which it missed when it watched only the top level's
outputs. The chain, DUC, CFR, DPD and engine have no list of their own and are watched only
through the outputs they drive, and with zero inputs for 200 clocks the check covers only the
reset and idle state.

The runs shared the machine with layout runs, so the times only give the order of magnitude.
Each case reaches only what it drives, so a module at gate level is not exercised in full.
The CFR case uses one of three stages, and only the adaptation case solves. The Verilator runs
are two-state and do not model delays. A unit checked alone by ``make gl-reset`` sees zeros on
its inputs, and the top-level reset check holds the data-path parts unknown. Neither check ran
on the whole netlist without parts held unknown or outside the RTL.


