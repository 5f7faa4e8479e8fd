Physical design
===============

We synthesize the block whole at the slow corner, lay out every unit of ``gdf_top`` on its own, and lay out the whole block once more in one piece.
All layouts start from the one set of layout settings in ``syn/config.mk`` and the one constraint file ``syn/gdf.sdc``, and go through synthesis, placement, clock tree, routing and sign-off.
Each routed netlist is then proved equal to its RTL.
The commands behind each make target are described in the README of the tools folder.

Each figure below names the commit of the RTL it was measured on.
The release RTL is that of commit 876658a, and its sign-off runs come first.
The sections after them keep the runs of earlier commits, and a later change of a unit's RTL, or of a package, needs its runs again.

Release sign-off
----------------

The release RTL is that of commit 876658a, which mends the sequencer's constellation apply in data mode, gates ``o_rx_tvalid`` and ``o_phase_req`` with their resets, and enables the released and gear-2 updates of g by the released enable alone.
Against the RTL of commit abc5968 it changes ``gdf_seq``, ``gdf_dfe`` (``gdf_dfe_ctrl``), ``gdf_stream`` (``gdf_stream_rx``), ``gdf_tloop`` and two assertions of ``gdf_top``.
The layout is a new run of the unchanged flow, and no ECO or metal change was used.
The runs below were made on that RTL on an otherwise idle 8-core machine, each step on its first attempt.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``make synth JOBS=4``
     - 228,515 cells, 35,850 registers, 3,809,584 um2 with both SRAM macros; the estimate meets 96 MHz with 0.27 ns to spare on a path from ``u_ec.g_lane[3].u_lane.o_product[0]`` into the canceller's adder tree; worst slack with ideal clocks -2.567 ns, from ``u_dfe.o_dec_level[2]`` into the FBF sum
   * - ``make pnr UNIT=gdf_top JOBS=4``
     - pass: 308,381 cells, 4,467,900 um2, setup slack 0.450 ns (slow) and 2.544 ns (fast), hold slack 0.366 and 0.126 ns, every net routed, no router DRC, about 4.5 minutes
   * - ``make gate-reset``
     - pass, 6,640 cycles, every output that a reset rule holds low is low from the first cycle of a hard and of a soft reset, every control output known
   * - ``make gate-replay``
     - pass, equal to the bit-exact model at every cycle into data mode (symbol 175,189) and 3,065 received beats, 30,620,602 checks, 347 s
   * - ``make synth-unit pnr equiv UNIT=gdf_seq JOBS=2``
     - 3,845 cells after synthesis, 5,226 after layout, setup 1.424 and 4.692 ns, hold 0.256 and 0.192 ns, no router DRC, proved equal
   * - ``make synth-unit pnr equiv UNIT=gdf_dfe JOBS=2``
     - 45,167 and 59,114 cells, setup 1.015 and 4.871 ns, hold 0.392 and 0.166 ns, no router DRC, proved equal
   * - ``make synth-unit pnr equiv UNIT=gdf_stream JOBS=2``
     - 4,270 and 6,577 cells, setup 3.228 and 3.605 ns, hold 0.214 and 0.190 ns, no router DRC, proved equal
   * - ``make synth-unit pnr equiv UNIT=gdf_tloop JOBS=2``
     - 2,298 and 2,985 cells, setup 0.313 and 3.318 ns, hold 0.229 and 0.199 ns, no router DRC, proved equal
   * - ``gdf_ec``, ``gdf_regs`` and ``gdf_mon`` on commit abc5968
     - ``gdf_ec`` 170,832 cells, setup 0.531 and 4.452 ns, hold 0.622 and 0.136 ns, proved equal; ``gdf_regs`` 14,162 cells, 2.702 and 3.528 ns, 0.295 and 0.167 ns, proved equal; ``gdf_mon`` 18,046 cells, 1.033 and 2.732 ns, 0.350 and 0.159 ns, not proved equal, because the checker used up its 1,800 s with 2 compare points undecided and 393 registers without a partner (exit 2); no router DRC in any
   * - ``gdf_agc`` on commit 5210175
     - 7,745 cells, setup 0.540 and 4.557 ns, hold 0.308 and 0.180 ns, proved equal, no router DRC
   * - ``gdf_tx``, ``gdf_rxfe`` and ``gdf_ted`` on commit b7a3e32
     - the rows of the unit table below
   * - the units not run again
     - their files are those of the release; the package is the release's at commit abc5968, and at commits 5210175 and b7a3e32 it differs only in the canceller's constants, which ``gdf_agc``, ``gdf_tx``, ``gdf_rxfe`` and ``gdf_ted`` do not read

Slacks are given for the slow and then the fast corner.
The whole block's fast-corner hold slack of 0.126 ns is above zero but short of the 0.2 ns margin that ``syn/config.mk`` asks the repair for, as in the layouts below.
``gdf_tloop``'s worst path lies inside its loop filter (``s1_prop_r[0]`` to ``s2_out_r[29]``), which the change does not touch.

Constraints
-----------

Every unit is timed at 96 MHz (10.417 ns) with 0.30 ns of clock uncertainty.
Inputs and outputs carry separate maximum and minimum delays, as a share of the period:

.. list-table::
   :header-rows: 1

   * - ports
     - maximum delay
     - minimum delay
   * - inputs
     - 30%
     - 5%
   * - outputs
     - 30%
     - 0%

A unit's ports are the block's internal interfaces, so these budgets stand in for the neighbouring unit.
In the layout of the whole block they apply to the block's own ports only, and the paths between units are timed end to end.

Reset paths to outputs
~~~~~~~~~~~~~~~~~~~~~~

Four outputs are low from the first cycle of the reset that applies to them, so each is gated with that reset behind its flop.
``o_pready`` and ``o_rx_tvalid`` are gated with ``i_rst_n``, and ``o_tx_tready`` and ``o_phase_req`` with the datapath reset, which combines ``i_rst_n`` with the soft reset flop of ``gdf_regs``.
Each output therefore has a path from the ``i_rst_n`` port through gates alone, and in the whole block that path runs through the reset's buffer tree.
It gets the period less both 30% budgets and the clock uncertainty, 3.867 ns.
The figures below show that this leaves room, so we keep the budgets as they are.
They are setup slacks in ns at the slow corner, on the RTL of commit aeffd29.
The netlist of ``make synth`` was timed without wires, and the layouts with their extracted parasitics.

.. list-table::
   :header-rows: 1

   * - path from ``i_rst_n``
     - unit layout
     - whole block, netlist of ``make synth``
     - whole block, layout
   * - to ``o_rx_tvalid``
     - 3.419 (``gdf_stream``)
     - 3.019
     - 1.460
   * - to ``o_phase_req``
     - 2.534 (``gdf_tloop``)
     - 2.824
     - 1.950
   * - to ``o_tx_tready``
     - 3.255 (``gdf_stream``)
     - 2.880
     - 1.846
   * - to ``o_pready``
     - not run again
     - 3.106
     - 1.182

From the soft reset flop the paths to ``o_tx_tready`` and ``o_phase_req`` keep 2.978 and 3.082 ns in the whole-block layout.
At the fast corner the hold slack of these paths is 0.391 ns or more in the unit layouts and 0.967 ns or more in the whole block.
The whole-block layout on that RTL passes, with setup slack of 0.461 and 2.747 ns and hold slack of 0.508 and 0.141 ns, and its worst path runs between registers of the FFE (``u_dfe.u_ffe.g_r[19]`` to ``u_dfe.u_ffe.g_r[15]``).

Acceptance
----------

A layout passes when all of the following hold on the final database, with the extracted parasitics:

* the setup slack at the slow (1.08 V) and the fast (1.32 V) corner is zero or more,
* the hold slack at both corners is zero or more,
* every signal net is routed,
* the router reports no DRC violation.

``make pnr UNIT=<unit>`` runs the flow and then ``make pnr-report UNIT=<unit>``, which reads the metrics and reports that the flow wrote with ``syn/layout_check.py`` and gives the verdict.
The flow's metrics hold only the worst slack over both corners, so ``pnr-report`` also opens the final database with its extracted parasitics and reports the setup and hold slack of each corner (``syn/corner_slack.tcl``).
A corner figure that is missing fails the layout.
The worst paths are in the flow's final report under ``build/pnr/<unit>``.
``make equiv UNIT=<unit>`` proves the routed netlist equal to the RTL, and passes only on the checker's exit status 0.

Whole-block synthesis
---------------------

``make synth`` gave the following for ``gdf_top`` on the RTL of commit 37d930c (the equalizer's symmetric rounding, the master's loop gear and the new beta table), of commit f741be3 (step-tap learning on by reset) and of commit bf60001 (the gain steering and the level averages).

.. list-table::
   :header-rows: 1

   * - figure
     - 37d930c
     - f741be3
     - bf60001
   * - cells
     - 194,078
     - 194,319
     - 198,040
   * - registers
     - 30,157
     - 30,194
     - 30,509
   * - area, both SRAM macros included
     - 3,277,565 um2
     - 3,279,532 um2
     - 3,325,217 um2
   * - slack by the synthesis estimate of the layout
     - +0.03 ns
     - +0.10 ns
     - +0.12 ns
   * - worst slack with ideal clocks, before any repair
     - -2.957 ns
     - -2.577 ns
     - -2.748 ns
   * - total negative slack with ideal clocks
     - -4,988 ns
     - -4,189 ns
     - -3,906 ns

At bf60001 the clock is met by the estimate, which counts wires, the clock tree and port buffers.
Its latest path runs from ``i_paddr[2]`` to ``u_regs.read_word_r[14]``, the register read decode behind the APB port.
The ideal-clock slack has wires by fan-out alone and no repair, and synthesis maps for area wherever the estimate leaves time.
Its worst path is again the first stage of the canceller's adder tree (``u_ec.g_lane[11].u_lane.o_product[0]`` to ``u_ec.u_sum.part_r[2][30]``), a ripple carry chain of about 60 gates, followed by the front end's DC accumulator near -2.29 ns (``u_rxfe.dc_acc_r[1]`` to ``u_rxfe.dc_acc_r[31]``).
The layouts below repair these paths: the canceller closes at the slow corner with 0.987 ns to spare on its own and the whole block with 0.637 ns, so no path needs a change of the RTL.
Synthesis reports 3,092 register bits as constants (``u_agc.atten_g_r[0]`` among them, which is six times a sum and so always even).
It takes 32 s on three threads and peaks at 1.1 GB.

On the RTL of this round's merge (the canceller, sequencer and equalizer split into sub-modules, the equalizer's finer FBF word, FFE settling and gain acquisition, the monitor's silence detector and entry flag), ``make synth`` gives 202,380 cells, 30,830 registers and 3,377,421 um2 with both SRAM macros.
The estimate meets the clock with 0.02 ns to spare, on a path from the canceller's pass control (``u_ec.lane_slot_r[0]``) into the step-tap ring of lane 1, and the worst slack with ideal clocks is -2.567 ns (total -4,903 ns).
``make gate-reset`` passes on that netlist.

With the register read decode taken from an address flop (commit 8c731f9, see Register read timing), ``make synth`` gives 202,291 cells, 30,890 registers and 3,377,329 um2.
The estimate meets the clock with 0.01 ns to spare, on the same path as on the merged RTL (``u_ec.lane_slot_r[0]`` into ``u_ec.g_lane[10].u_lane.ring_r[19][18]``), and no path from ``i_paddr`` is among the worst paths it reports.
The worst slack with ideal clocks is -2.887 ns (total -5,051 ns), again in the canceller's adder tree (``u_ec.g_lane[6].u_lane.o_product[1]`` to ``u_ec.u_sum.part_r[1][30]``).
It took 106 s on two threads at a load of about 20, and peaked at 1.0 GB.
The first version of the change (commit 992c1c7) gave 201,755 cells and 0.11 ns to spare, so the estimate's margin moves by about 0.1 ns between runs of nearly the same RTL.

At 37d930c the estimate's latest path runs from ``u_ted.s1_first_r`` to ``u_ted.beta_settled_r`` in the timing error detector, and at f741be3 from ``u_dfe.u_ffe.m2_first_r`` to ``u_dfe.u_ffe.acc_r[35]`` in the FFE.

The synthesis at commit c639326 warned that an unknown value could reach ``o_sym_level`` of ``gdf_tx``, from a Gray decode that read past the end of its word for width codes above 5.
The Gray map now decodes every index bit from the word alone and maps those codes as 2-PAM, and no synthesis since gives that warning.

Whole-block layout
------------------

``make pnr UNIT=gdf_top`` lays out the netlist of ``make synth`` in one piece, from the same settings and constraints as the units.
On the merged RTL with the register read decode from an address flop (commit 8c731f9) it closed on its first attempt, with two threads (``JOBS=2``).
The RTL of commit bf60001, before this round's merge, is given beside it, with three threads.

.. list-table::
   :header-rows: 1

   * - figure
     - 8c731f9
     - bf60001
   * - cells after layout, buffers and hold cells included
     - 272,076
     - 267,126
   * - standard cell area
     - 3,894,620 um2
     - 3,820,310 um2
   * - area with both SRAM macros, and share of the core
     - 4,195,915 um2, 44%
     - 4,121,607 um2, 43%
   * - setup slack, slow and fast corner
     - 0.449 and 2.507 ns
     - 0.637 and 2.766 ns
   * - hold slack, slow and fast corner
     - 0.543 and 0.086 ns
     - 0.443 and 0.106 ns
   * - nets routed, and unrouted
     - 261,340, and none
     - 257,293, and none
   * - router DRC violations
     - 0
     - 0
   * - antenna, slew, capacitance and fan-out violations
     - 0
     - 0
   * - equivalence of the routed netlist (``make equiv UNIT=gdf_top``)
     - not run
     - no answer within 3,600 s, so it fails (see below)
   * - run time and peak memory of ``make pnr``
     - 32 min 39 s at a load of 18 to 22, 2.6 GB
     - 19 min 50 s at a load of 16 to 21, 2.6 GB

At 8c731f9 the worst setup path at the slow corner runs from the reset port ``i_rst_n``, behind its 30% input delay, to ``u_rxfe.s1_adc_r[2]``.
The worst path between registers runs from ``u_dfe.u_ffe.g_r[16]`` to ``u_dfe.u_ffe.g_r[7]`` with 0.57 ns to spare, and the worst hold path at the fast corner from ``u_dfe.window_r[48]`` to ``u_dfe.u_ffe.rd_x_prod_r[1][0]``.
No path from ``i_paddr`` is among the worst any more.
The first version of the change (commit 992c1c7) also closed on its first attempt, with 271,872 cells, setup slack of 0.480 and 2.488 ns and hold slack of 0.559 and 0.141 ns, in 21 min 1 s.

At bf60001 the worst setup path at the slow corner ran from the input port ``i_paddr[5]`` to ``u_regs.read_word_r[13]``, the register read decode that the synthesis estimate also named.
Its worst path between registers ran from ``u_ec.ctx_r[49]`` into the step-tap ring of lane 4 (``u_ec.g_lane[4].u_lane.ring_r[19][15]``) with 0.72 ns to spare, and the worst hold path at the fast corner from ``u_ec.u_sum.acc_lo_r[16]`` to ``u_ec.u_sum.est_r[16]``.
The paths between units are timed end to end in this layout, and the worst paths lie inside units or behind the block's ports.

On the merged RTL before the read decode change (commit b7a3e32) the same flow (one attempt, ``JOBS=2``) gave 272,207 cells, no router DRC, hold slack of 0.693 and 0.134 ns and setup slack of 2.480 ns at the fast corner, but -0.255 ns at the slow corner, so it failed.
The violating path ran from the input port ``i_paddr[4]`` to ``u_regs.read_word_r[5]``, and the section on register read timing below gives the fix.

``make equiv UNIT=gdf_top EQ_BUDGET=3600`` gave no answer: the checker used up its budget of 3,600 s without finding a relation between the registers of the RTL and of the routed netlist, and left 3,692 registers without a partner.
It ended with exit status 2, which fails the check.
Its diagnosis suggests naming the reset (``i_rst_n`` low) for the search, which no unit needed.
A second run with the reset named (``make equiv UNIT=gdf_top EQ_RESET=i_rst_n EQ_BUDGET=2100``) gave no answer either, after 2,034 s and 3.7 GB, again with 3,692 registers without a partner.
Each unit's routed netlist is proved equal to its RTL below, so the equivalence of the block is taken unit by unit, but the routed netlist of the whole block is not proved.

In the whole block and in ``gdf_ec``, ``gdf_dfe``, ``gdf_mon`` and ``gdf_stream``, hold repair after the clock tree stops at the flow's limit on inserted buffers (43,529 hold buffers in the whole block at 8c731f9, 940 in ``gdf_stream`` at b7a3e32, and 21,798 in ``gdf_ec`` at bf60001).
Every layout at the commits above keeps 0.086 to 0.199 ns of hold slack at the fast corner, short of the 0.2 ns margin that ``syn/config.mk`` asks the repair for, but above the zero that the acceptance rule needs.

Unit layouts
------------

The rows of ``gdf_tx``, ``gdf_rxfe``, ``gdf_ted``, ``gdf_tloop`` and ``gdf_stream`` were measured on the merged RTL of commit b7a3e32, and the row of ``gdf_regs`` on commit 8c731f9, which changes only the register file's read decode.
The files of those five units and the packages are the same at both commits.
The rows of ``gdf_agc``, ``gdf_seq`` and ``gdf_mon`` were measured on the merged RTL of commit b7a3e32 too, and those of ``gdf_ec`` and ``gdf_dfe`` on commit bf60001.
Section Release sign-off gives the runs of ``gdf_seq``, ``gdf_dfe``, ``gdf_stream`` and ``gdf_tloop`` on the release RTL and the commits on which the other units were last laid out.
Cells and area after synthesis come from ``make synth-unit`` and include both SRAM macros of ``gdf_mon``.
Cells and area after layout count standard cells only, buffers and hold cells included, and come from ``make pnr``, as do the slacks of each corner, unrouted nets and router DRC.
The KLayout DRC column is ``make pnr-drc``, and the equivalence column is ``make equiv`` on the routed netlist.
Slacks are in ns.

.. list-table::
   :header-rows: 1

   * - unit
     - cells, synthesis
     - registers
     - area, synthesis (um2)
     - cells, layout
     - area, layout (um2)
     - setup, slow
     - setup, fast
     - hold, slow
     - hold, fast
     - unrouted nets
     - router DRC
     - KLayout DRC
     - equivalence
     - layout verdict

   * - gdf_ec
     - 97,960
     - 17,703
     - 1,609,755
     - 139,300
     - 2,057,380
     - 0.987
     - 4.789
     - 0.392
     - 0.160
     - 0
     - 0
     - not run
     - pass
     - pass
   * - gdf_dfe
     - 43,919
     - 6,002
     - 643,639
     - 57,457
     - 797,149
     - 1.225
     - 4.668
     - 0.343
     - 0.146
     - 0
     - 0
     - not run
     - pass
     - pass
   * - gdf_tx
     - 2,241
     - 181
     - 28,518
     - 2,659
     - 33,316
     - 2.147
     - 3.283
     - 0.209
     - 0.199
     - 0
     - 0
     - not run
     - pass
     - pass
   * - gdf_rxfe
     - 8,702
     - 1,047
     - 122,933
     - 10,999
     - 150,080
     - 0.943
     - 5.527
     - 0.281
     - 0.183
     - 0
     - 0
     - not run
     - pass
     - pass
   * - gdf_agc
     - 6,178
     - 644
     - 82,699
     - 7,664
     - 99,979
     - 0.846
     - 4.693
     - 0.283
     - 0.189
     - 0
     - 0
     - not run
     - pass
     - pass
   * - gdf_ted
     - 2,481
     - 280
     - 34,843
     - 3,456
     - 44,834
     - 1.402
     - 5.235
     - 0.242
     - 0.194
     - 0
     - 0
     - not run
     - pass
     - pass
   * - gdf_tloop
     - 2,221
     - 263
     - 31,119
     - 2,892
     - 38,612
     - 0.963
     - 4.520
     - 0.215
     - 0.197
     - 0
     - 0
     - not run
     - pass
     - pass
   * - gdf_seq
     - 3,596
     - 419
     - 48,948
     - 4,909
     - 62,586
     - 0.871
     - 4.449
     - 0.231
     - 0.195
     - 0
     - 0
     - not run
     - pass
     - pass
   * - gdf_stream
     - 4,273
     - 939
     - 77,591
     - 6,575
     - 105,315
     - 2.810
     - 3.632
     - 0.216
     - 0.193
     - 0
     - 0
     - not run
     - pass
     - pass
   * - gdf_mon
     - 12,829
     - 1,854
     - 493,537
     - 17,975
     - 248,747
     - 1.349
     - 2.861
     - 0.188
     - 0.167
     - 0
     - 0
     - not run
     - no answer (fail)
     - pass
   * - gdf_regs
     - 9,030
     - 1,561
     - 141,071
     - 14,010
     - 192,134
     - 3.453
     - 3.697
     - 0.267
     - 0.160
     - 0
     - 0
     - not run
     - pass
     - pass

No unit has a slew, capacitance or fan-out violation, or an antenna violation after routing.

On the RTL of commit aeffd29 ``gdf_tloop`` gave 2,298 cells and 263 registers in synthesis, 2,985 cells and 39,173 um2 after layout, setup slack of 0.313 and 3.318 ns and hold slack of 0.229 and 0.199 ns.
``gdf_stream`` gave 4,270 cells and 939 registers, 6,577 cells and 105,110 um2, setup slack of 3.228 and 3.605 ns and hold slack of 0.214 and 0.190 ns.
Both layouts pass with every net routed and no router DRC, and ``make equiv`` proves both routed netlists equal to their RTL.
The worst path of ``gdf_tloop`` runs between registers of the loop filter (``s1_prop_r[0]`` to ``s2_out_r[29]``), which the gating does not change.
The layout of commit b7a3e32 had 0.963 ns of setup slack at the slow corner.

On the merged RTL the routed netlist of ``gdf_mon`` is no longer proved equal to its RTL.
``make equiv UNIT=gdf_mon`` ended after 928 s with exit status 2 (no answer), with 392 registers without a partner and the checker's advice to name the reset, so it fails.
The same check passed at bf60001, before the monitor's silence detector and entry flag.
``gdf_ec`` has grown to about 98,000 cells in synthesis and 139,000 after layout with the step taps, and is still laid out whole.

In every run so far the platform's KLayout deck, a subset of the kit's rules, reported nothing but the global and windowed density rules of Activ and Metal1 to Metal5.
The chip's fill has to meet those, so ``make pnr-drc`` lists them without judging them.
On the layouts of commit c639326 it found 9 to 46 such results a unit, and on the layout of ``gdf_mon`` at bf60001 it found 7 and passed, in 19 min 33 s with 1.7 GB.
It was not run on any later layout, that of ``gdf_mon`` at b7a3e32 included, for the time it takes.

Register read timing
--------------------

On the merged RTL the whole-block layout missed setup at the slow corner by 0.255 ns, from ``i_paddr[4]`` to ``u_regs.read_word_r[5]``.
The read decode and the 32-bit read mux over every register sat behind the port's 30% input delay (3.125 ns), and at bf60001 the same path was already the latest one of the synthesis estimate.
The register file now takes the word address into a flop that follows ``i_paddr`` in every cycle outside an access phase, so in the access phase it holds the address of the setup phase.
The decode, the read mux, the error flag, the write enables and the counter clears all work from that flop.
A transfer still takes one wait state (two for a snapshot read), so the bus timing and the register tests are unchanged.
The snapshot RAM keeps its address from the port in the setup phase, because its word has to come two cycles later.

The flop has no reset, because a transfer can have its setup phase in the last reset cycle or keep its access phase through a reset.
A first version (commit 992c1c7) loaded the flop in setup phases only and reset it, and the APB proof of the register file (``make formal-regs_apb``) found that it then served a transfer whose access phase ran through a reset at address zero.
An assertion in ``gdf_regs`` checks in simulation that every setup phase is followed by its access phase with the same address and direction.

Snapshot read timing
--------------------

At commit c639326 ``gdf_mon`` missed setup at the slow corner on all 32 bits of ``o_snap_rdata``, by 0.097 ns.
The path ran from the read clock of the 512 x 32 two-port SRAM (6.642 ns to its data out at the slow corner) through the read select to the output port, against 3.125 ns of output delay.
The RTL now registers the read data inside ``gdf_mon_snap``, and ``gdf_regs`` gives a snapshot read one more wait state.
With both macros of the 600-word snapshot, ``gdf_mon`` now meets setup at the slow corner with 0.980 ns to spare, on a path from ``i_rst_n`` into the error power average.

Gate-level reset
----------------

``make gate-reset`` runs ``dv/gate/gdf_gate_reset_tb.sv`` on the netlist of ``make synth`` in the project simulator, with the kit's cell models, timing checks and path delays off, and four-state values, so every register starts unknown.
Every input is known from time zero.
The testbench runs five resets:

* a hard reset of 16 cycles from the unknown start,
* a soft reset, written to CTRL in traffic,
* a hard reset of three cycles in traffic,
* a soft reset and then a hard reset of three cycles, each started while a phase step request is outstanding and the front end holds off its acknowledge.

The front end strobes through every reset, and transmit data is offered whenever the hard reset is off.
A read of the ID register starts in the first cycle after each hard reset ends, and right after the first soft reset write.
For the last two resets the quiet time and the gain acquisition time are written to one symbol and the loop's proportional shift of gear 0 to zero, so the slave adapts with its loop on a few symbols after each reset and steps on the random ADC words.
Each of these resets must start with ``o_phase_req`` high.

From the first clock edge on, the testbench checks at every cycle that ``o_pready``, ``o_tx_tready``, ``o_rx_tvalid``, ``o_phase_req``, ``o_irq``, ``o_link_up``, ``o_pga_code``, ``o_afe_rate`` and ``o_tx_loop_timed`` are known.
In every cycle of a hard reset, the first included, it also checks that the first four are low, and in the four cycles of a soft reset that ``o_tx_tready`` and ``o_phase_req`` are low, as the Resets section of the interface specification requires.
The soft reset starts in the cycle in which ``o_pready`` completes the ``CTRL`` write, because the register file acts in the first access cycle and drives its commands from the next.
Every ID read must complete within eight cycles, without an error and with 0x47440100.

On the netlist of the release RTL (commit 876658a, 228,515 cells) the testbench passes, with 6,640 cycles checked and every control output known.
The test sees the fault it checks for. On the netlist of commit abc5968, where ``o_rx_tvalid`` and ``o_phase_req`` are not gated with their resets, ``o_phase_req`` is high in the first cycle of the soft reset and of the hard reset that start with a held request (cycles 3,637 and 6,035).
The run takes 5 s and 0.4 GB.
A copy of the testbench with reset never asserted finds an unknown control output in each of its 43,064 checked cycles on the netlist of commit abc5968, which shows that it sees unknown outputs.

Gate-level replay
-----------------

``make gate-replay`` runs the netlist of ``make synth`` as the slave end of the replay testbench described in "Replay of one end against the model", against the closed-loop model far end on reference loop 1 at 4 MBd.
The harness is built for the netlist with the kit's cell models and leaves out the comparison of nets inside the block, which a flat netlist does not have.
Its twin model still runs on exactly the netlist's inputs and is compared in every cycle outside reset at the ports: each DAC word, the PGA code, phase requests and their direction, transmit ready, every received beat with its data and marks, the link-up flag, the loop-timed flag and the front end rate.
Every 8,192 symbols, and once at the end, all 600 snapshot words are read over APB and compared with the twin's coefficients.
Registers start from random values, and the run goes from cold start into data mode and through 3,000 data symbols.
It passes only when the harness passes and at least one beat was received.

The harness's front end model ignores the block's outputs in the cycle before the first clock edge, because they still hold the random start state there, and that state differs between the RTL and a netlist.
It keeps its own reset state (PGA code 0, crystal-timed DAC, no request) for that cycle.
Before this, the netlist's random start showed the loop-timed flag high and a PGA code of 44 in that cycle, the model moved its DAC grid and queued two gain changes, and the netlist replay took a different path from the RTL replay from about symbol 70,000 on, while each stayed equal to its own twin.

.. list-table::
   :header-rows: 1

   * - netlist
     - data mode at symbol
     - symbols
     - received beats
     - snapshots
     - checks
     - run time
     - result
   * - commit 51aa86d (step taps, receive-alone handover), 183,715 cells
     - 149,971
     - 153,098
     - 3,096
     - 19
     - 26,377,997
     - 1,382 s at a load of 20 to 29, and about 3.5 minutes to build the harness and the loop model
     - pass
   * - commit 6a31068, 188,182 cells
     - 142,979
     - 146,106
     - 3,065
     - 18
     - 25,174,223
     - 988 s at a load of 15 to 24, and about 2 minutes to build the harness
     - pass
   * - commit 37d930c, 194,078 cells
     - 142,060
     - 145,187
     - 3,065
     - 18
     - 25,016,701
     - 540 s at a load of about 20, and about 1 minute to build the harness
     - pass
   * - commit bf60001, 198,040 cells
     - 142,118
     - 145,245
     - 3,065
     - 18
     - 25,026,671
     - 2,203 s (576 processor seconds) at a load of 16 to 21, and about 40 s to build the harness, 1.1 GB
     - pass
   * - commit 992c1c7, 201,755 cells
     - 142,148
     - 145,275
     - 3,065
     - 18
     - 25,031,866
     - 923 s (483 processor seconds with the build) at a load of 9 to 25, and about 30 s to build the harness, 1.1 GB
     - pass
   * - commit 8c731f9, 202,291 cells
     - 142,148
     - 145,275
     - 3,065
     - 18
     - 25,031,866
     - 1,647 s (527 processor seconds with the build) at a load of 18 to 22, and about 35 s to build the harness, 1.1 GB
     - pass

The slave reaches data mode on its first training, with phase 2 from about symbol 70,000, 3A from about 110,000 and 3B from about 130,000.
``make test-replay_slave`` on the RTL of commit bf60001 took the same path as its netlist: data mode at symbol 142,118, and the same 3,485,723 cycles, 3,024 phase steps, 3,065 received beats and 18 snapshots, with progress lines every 10,000 symbols that are equal but for the count of checks, which is larger on the RTL because it compares the nets inside the block too.
It used 173 processor seconds, so the netlist runs about 3.3 times slower than the RTL.
On the RTL of commit 8c731f9 the two again took one path, with data mode at symbol 142,148, 3,486,443 cycles, 3,025 phase steps, 3,065 received beats, 18 snapshots and equal progress lines.

The run is too long for the per-landing CI, so it is a target of its own, like ``make gate-reset``, and both need ``make synth`` first.

Run times
---------

The sign-off steps of a release run one command each, in this order, and each writes its verdict to ``build/checks`` (the release used ``JOBS=4`` for the whole block and ``JOBS=2`` for the units):

* ``make synth JOBS=2``
* ``make pnr UNIT=gdf_top JOBS=2``
* ``make synth-unit pnr equiv UNIT=<unit> JOBS=2`` for each unit, which stops at the first step that fails
* ``make gate-reset``
* ``make gate-replay``

The times below were taken on the shared 8-core machine with two threads for synthesis and layout (``JOBS=2``) at commits b7a3e32 and 8c731f9, at a load of 8 to 25.
The rows of ``gdf_ec``, ``gdf_dfe``, ``make pnr-drc`` and of the whole block's equivalence are from commit bf60001, with three threads at a load of 16 to 21.
Peak memory is that of the largest process of the step.

.. list-table::
   :header-rows: 1

   * - command
     - wall time
     - peak memory
   * - ``make synth JOBS=2``
     - 1 min 46 s
     - 1.0 GB
   * - ``make synth-unit UNIT=<unit> JOBS=2``
     - 1 to 13 s a unit (``gdf_regs`` the longest), 65 s for ``gdf_ec`` at bf60001
     - below 1 GB
   * - ``make pnr UNIT=gdf_top JOBS=2``
     - 21 to 33 minutes
     - 2.6 GB
   * - ``make pnr UNIT=gdf_ec JOBS=3``
     - 8 min 28 s
     - 1.5 GB
   * - ``make pnr UNIT=gdf_dfe JOBS=3``
     - 9 min 43 s
     - 0.8 GB
   * - ``make pnr UNIT=<unit> JOBS=2`` for ``gdf_agc``, ``gdf_seq`` and ``gdf_mon``
     - 2 min (``gdf_seq``) to 2 min 54 s (``gdf_mon``)
     - 0.4 to 0.7 GB
   * - ``make pnr UNIT=<unit> JOBS=2`` for ``gdf_tx``, ``gdf_ted``, ``gdf_tloop``, ``gdf_rxfe`` and ``gdf_stream``
     - 53 s (``gdf_tx``) to 1 min 38 s (``gdf_stream``)
     - below 0.5 GB
   * - ``make pnr UNIT=gdf_regs JOBS=1``
     - 4 min 35 s
     - 0.5 GB
   * - ``make equiv UNIT=gdf_top``
     - 59 min 29 s, no answer at ``EQ_BUDGET=3600``
     - 3.8 GB
   * - ``make equiv UNIT=gdf_ec``
     - 12 min 5 s
     - 2.1 GB
   * - ``make equiv UNIT=gdf_dfe``
     - 3 min 30 s
     - 1.0 GB
   * - ``make equiv UNIT=gdf_mon``
     - 15 min 28 s, no answer
     - 0.8 GB
   * - ``make equiv UNIT=<unit>`` for each of the other units
     - 2 s (``gdf_ted``) to 3 min 12 s (``gdf_rxfe``)
     - up to 1.2 GB
   * - ``make pnr-drc UNIT=gdf_mon``
     - 19 min 33 s
     - 1.7 GB
   * - ``make gate-reset``
     - 5 s
     - 0.4 GB
   * - ``make gate-replay``
     - 16 to 28 minutes, of which about 30 s build the harness
     - 1.1 GB

The equivalence check of the whole block needs more than an hour on this machine, and has given no answer so far.
On a quiet machine every step is shorter, by up to a factor of four for the simulations.

Not run
-------

* LVS, and DRC with the kit's full sign-off deck. DRC here is the router's own check and the platform's KLayout deck.
* The KLayout deck (``make pnr-drc``) on the layouts of this round other than ``gdf_mon``, the whole block included, for the time it takes.
* A functional test of the netlist as master, and of a routed netlist. The replay above takes the synthesized netlist as slave only.
* A second attempt at the whole-block layout, which the first did not need.
* An equivalence check of the whole block at 8c731f9, and one with a budget of more than an hour, for lack of time.
* Layouts of ``gdf_ec``, ``gdf_regs``, ``gdf_mon``, ``gdf_agc``, ``gdf_tx``, ``gdf_rxfe`` and ``gdf_ted`` on the release RTL, whose files are those of their last runs.
