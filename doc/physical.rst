Physical design
===============

We synthesize the block whole at the slow corner and lay it out unit by unit.
At about 140,000 cells the whole block is past the 40,000-cell size that the requirements set for one layout, so every unit of ``gdf_top`` goes through synthesis, placement, clock tree, routing and sign-off on its own, from the one set of layout settings in ``syn/config.mk`` and the one constraint file ``syn/gdf.sdc``.
Each routed netlist is then proved equal to its RTL.
The commands behind each make target are described in the README of the tools folder.

The figures below were measured on the tree at commit c639326.
A later change of the RTL needs the runs again.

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

Acceptance
----------

A unit passes layout when all of the following hold on the final database, with the extracted parasitics:

* the worst setup slack over the slow (1.08 V) and fast (1.32 V) corners is zero or more,
* the worst hold slack over both corners is zero or more,
* every signal net is routed,
* the router reports no DRC violation.

``make pnr UNIT=<unit>`` runs the flow and then ``make pnr-report UNIT=<unit>``, which reads the metrics and reports that the flow wrote with ``syn/layout_check.py`` and gives the verdict.
The worst paths of both corners are in the flow's final report under ``build/pnr/<unit>``.
The unit results below were judged when only setup at the slow corner and hold at the fast corner counted, but none of their four slacks is negative, so they pass this rule as well.
``make equiv UNIT=<unit>`` proves the routed netlist equal to the RTL, and passes only on the checker's exit status 0.

Whole-block synthesis
---------------------

``make synth`` gave the following for ``gdf_top`` at commit 6a31068, on the RTL of commit 37d930c, which adds the equalizer's symmetric rounding, the master's loop gear and the new beta table, and on the RTL of commit f741be3, with step-tap learning on by reset.

.. list-table::
   :header-rows: 1

   * - figure
     - 6a31068
     - 37d930c
     - f741be3
   * - cells
     - 188,182
     - 194,078
     - 194,319
   * - registers
     - 29,730
     - 30,157
     - 30,194
   * - area, both SRAM macros included
     - 3,202,988 um2
     - 3,277,565 um2
     - 3,279,532 um2
   * - slack by the synthesis estimate of the layout
     - +0.04 ns
     - +0.03 ns
     - +0.10 ns
   * - worst slack with ideal clocks, before any repair
     - -2.920 ns
     - -2.957 ns
     - -2.577 ns
   * - total negative slack with ideal clocks
     - -3,992 ns
     - -4,988 ns
     - -4,189 ns

At 37d930c the estimate's latest path runs from ``u_ted.s1_first_r`` to ``u_ted.beta_settled_r`` in the timing error detector, and the worst ideal-clock path from ``u_ec.g_lane[0].u_lane.o_product[0]`` to ``u_ec.u_sum.part_r[0][30]``, followed by the front end near -2.41 ns (``u_rxfe.s1_code_r`` to ``u_rxfe.s2_high_r``).
At f741be3 the estimate's latest path runs from ``u_dfe.u_ffe.m2_first_r`` to ``u_dfe.u_ffe.acc_r[35]`` in the FFE, and the worst ideal-clock path is again the first stage of the canceller's adder tree (``u_ec.g_lane[3].u_lane.o_product[1]`` to ``u_ec.u_sum.part_r[0][30]``).
The rest of this section describes the run at 6a31068.

The estimate counts wires, the clock tree and port buffers, and its latest path runs from ``u_ec.lane_slot_r[0]`` to ``u_ec.g_lane[8].u_lane.ring_r[19][20]``, the slot select into one lane's step-tap ring.
The ideal-clock slack has wires by fan-out alone and no repair.
Its worst path runs from ``u_ec.g_lane[11].u_lane.o_product[1]`` to ``u_ec.u_sum.part_r[2][30]``, the first stage of the canceller's adder tree over the lane products, and the next group, near -2.28 ns, runs from ``u_rxfe.s3_exponent_r[0]`` to ``u_rxfe.s4_line_r`` in the front end.
Synthesis counts 31% of the gates in the twelve canceller lanes and 15% in the canceller's history array.
It also reports 3,114 register bits as constants (``u_agc.atten_g_r[0]`` among them, which is six times a sum and so always even).
The estimate leaves only 0.04 ns, so the canceller's lane and adder tree paths are the first to watch when ``gdf_ec`` is laid out again.

The synthesis at commit c639326 warned that an unknown value could reach ``o_sym_level`` of ``gdf_tx``, from a Gray decode that read past the end of its word for width codes above 5.
The Gray map now decodes every index bit from the word alone and maps those codes as 2-PAM, and ``make synth-unit UNIT=gdf_tx`` gives no such warning since (2,275 cells, met by the layout estimate with 0.20 ns to spare).

Unit layouts
------------

Cells and area after synthesis come from ``make synth-unit``, and include the SRAM macro for ``gdf_mon``.
Since the snapshot grew to 600 words, ``gdf_mon`` holds two 512 x 32 macros.
``make synth-unit UNIT=gdf_mon`` then gave 11,077 cells with both macros, met by the layout estimate with 0.01 ns to spare, and the layout of ``gdf_mon`` has not been run again since.
Cells and area after layout count standard cells only, buffers and hold cells included, and come from ``make pnr``, as do the slacks, unrouted nets and router DRC.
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
     - 60,032
     - 10,133
     - 955,416
     - 83,114
     - 1,211,060
     - 1.008
     - 4.684
     - 0.403
     - 0.135
     - 0
     - 0
     - pass
     - pass
     - pass
   * - gdf_dfe
     - 36,903
     - 5,497
     - 558,275
     - 50,313
     - 702,808
     - 1.062
     - 4.787
     - 0.251
     - 0.148
     - 0
     - 0
     - pass
     - pass
     - pass
   * - gdf_tx
     - 2,266
     - 181
     - 28,687
     - 2,683
     - 33,314
     - 1.851
     - 3.187
     - 0.209
     - 0.198
     - 0
     - 0
     - pass
     - pass
     - pass
   * - gdf_rxfe
     - 8,683
     - 1,047
     - 122,716
     - 11,014
     - 149,998
     - 1.066
     - 5.156
     - 0.299
     - 0.188
     - 0
     - 0
     - pass
     - pass
     - pass
   * - gdf_agc
     - 2,843
     - 345
     - 39,792
     - 3,756
     - 49,934
     - 1.208
     - 5.266
     - 0.231
     - 0.195
     - 0
     - 0
     - pass
     - pass
     - pass
   * - gdf_ted
     - 2,439
     - 279
     - 34,313
     - 3,397
     - 44,084
     - 1.551
     - 5.049
     - 0.239
     - 0.195
     - 0
     - 0
     - pass
     - pass
     - pass
   * - gdf_tloop
     - 1,834
     - 237
     - 26,554
     - 2,431
     - 33,296
     - 0.907
     - 5.200
     - 0.230
     - 0.199
     - 0
     - 0
     - pass
     - pass
     - pass
   * - gdf_seq
     - 2,289
     - 264
     - 30,996
     - 3,143
     - 40,028
     - 2.380
     - 5.537
     - 0.223
     - 0.194
     - 0
     - 0
     - pass
     - pass
     - pass
   * - gdf_stream
     - 4,338
     - 936
     - 77,095
     - 6,691
     - 105,520
     - 3.004
     - 3.501
     - 0.240
     - 0.199
     - 0
     - 0
     - pass
     - pass
     - pass
   * - gdf_mon
     - 10,851
     - 1,602
     - 314,581
     - 14,984
     - 211,704
     - 1.253
     - 2.802
     - 0.410
     - 0.172
     - 0
     - 0
     - pass
     - pass
     - pass
   * - gdf_regs
     - 7,177
     - 1,332
     - 117,098
     - 11,287
     - 160,337
     - 3.339
     - 3.681
     - 0.246
     - 0.166
     - 0
     - 0
     - pass
     - pass
     - pass

No unit has a slew, capacitance or fan-out violation, or an antenna violation after routing.
``gdf_ec`` is itself past 40,000 cells after layout and was still laid out whole, in about two and a half minutes.

The platform's KLayout deck, a subset of the kit's rules, reports nothing in any unit but the global and windowed density rules of Activ and Metal1 to Metal5 (9 to 46 results a unit).
The chip's fill has to meet those, so ``make pnr-drc`` lists them without judging them.

Snapshot read timing
--------------------

At commit c639326 ``gdf_mon`` missed setup at the slow corner on all 32 bits of ``o_snap_rdata``, by 0.097 ns.
The path ran from the read clock of the 512 x 32 two-port SRAM (6.642 ns to its data out at the slow corner) through the read select to the output port, against 3.125 ns of output delay.
The RTL now registers the read data inside ``gdf_mon_snap``, and ``gdf_regs`` gives a snapshot read one more wait state.
``make pnr UNIT=gdf_mon`` and ``make pnr UNIT=gdf_regs`` were run again on that RTL (commit 2b2415c), and ``make equiv UNIT=gdf_mon`` proved the routed netlist equal to it.
The other rows are from commit c639326, and their units have changed since then only in assertions, which synthesis does not read.

Gate-level reset
----------------

``make gate-reset`` runs ``dv/gate/gdf_gate_reset_tb.sv`` on the netlist of ``make synth`` in the project simulator, with the kit's cell models, timing checks and path delays off, and four-state values, so every register starts unknown.
Every input is known from time zero.
The testbench runs three resets:

* a hard reset of 16 cycles from the unknown start,
* a soft reset, written to CTRL in traffic,
* a hard reset of three cycles in traffic.

The front end strobes through every reset, and transmit data is offered whenever the hard reset is off.
A read of the ID register starts in the first cycle after each hard reset ends, and right after the soft reset write.

From the first clock edge on, the testbench checks at every cycle that ``o_pready``, ``o_tx_tready``, ``o_rx_tvalid``, ``o_phase_req``, ``o_irq``, ``o_link_up``, ``o_pga_code``, ``o_afe_rate`` and ``o_tx_loop_timed`` are known.
While the hard reset is on, it also checks that the first four are low, as the Resets section of the interface specification requires.
Every ID read must complete within eight cycles, without an error and with 0x47440100.
All 1,830 checked cycles passed on the netlist at commit c639326, with every control output known from the first clock edge of reset, and again on the netlist at commit 6a31068.
With reset never asserted the same testbench fails on every cycle, which shows that it sees unknown outputs.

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

The slave reaches data mode on its first training, with phase 2 from about symbol 70,000, 3A from about 110,000 and 3B from about 130,000.
``make test-replay_slave`` on the RTL of the same commit took the same path: data mode at symbol 149,971, and the same 3,674,184 cycles, 3,036 phase steps, 3,096 received beats and 19 snapshots, with equal progress lines every 10,000 symbols.
It ran in 259 s.

The run is too long for the per-landing CI, so it is a target of its own, like ``make gate-reset``, and both need ``make synth`` first.

Not run
-------

* A layout of the whole block, because it is past the size for one layout. The paths between units are timed only against the port budgets above, and no layout times them end to end.
* An equivalence check of the whole block. Each unit is checked on its own.
* LVS, and DRC with the kit's full sign-off deck. DRC here is the router's own check and the platform's KLayout deck.
* A functional test of the netlist as master, and of a routed netlist. The replay above takes the synthesized netlist as slave only.
* Setup at the fast corner and hold at the slow corner are reported for information and are not part of the verdict.
