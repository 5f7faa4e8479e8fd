Formal proofs and coverage
==========================

We prove the properties that simulation misses most easily on four places of the block: the activation sequencer, the phase-step handshake of the timing loop, the streams (their FIFOs, the receive output register and the transmit path) and the register file's APB handshake.
Each proof is a SymbiYosys file in ``dv/formal`` with a harness module beside it.
The harness instantiates the unit, leaves every input free apart from the few rules listed below, and states the properties from the unit's ports.
Where a property needs the unit's own state to close by induction, the harness reads that register by its hierarchical name and asserts the relation, so the helper is proved too.

The front end is Yosys with its slang reader, which takes immediate assertions and a clocked ``assert property`` of one expression only.
The harnesses are written in that form.
The concurrent SVA forms stay in the RTL, where the simulator runs them in every test, and the table of twins below shows which properties have one.
``gdf_seq`` and ``gdf_tloop`` are read with ``FORMAL`` defined and ``SYNTHESIS`` undefined, so their own one-expression assertions join the proof.
The stream files are read with ``SYNTHESIS`` defined, because their assertion blocks hold sequence operators that the reader refuses, and the FIFO's ``FORMAL`` block adds its tag invariants.
``gdf_regs`` is read with ``SYNTHESIS`` defined for the same reason.

Running
-------

``make formal`` runs every proof, prints one line a proof and fails on any failure.
``make formal-NAME`` runs one.
A proof passes only when the solver reports PASS.
A counterexample, an induction that does not close within the depth, an error or the time limit (``FORMAL_TIMEOUT``, 900 s) fails it.
Results go to ``build/formal``, with the solver's log and any trace of each proof.

Every proof but ``seq_pair`` uses the engine ``smtbmc yices`` in prove mode, that is, a base case and k-induction to the depth in the file.
Each of them closes by induction, so it holds for every reachable state and not only up to the depth.
``seq_pair`` is a bounded check (``abc bmc3``), described with its property below, and it takes most of the target's time.
The covers of data mode described below take about 6 minutes each on a loaded machine, the slave's with a time limit of 1,800 s.


.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - depth
     - assertions
     - result
   * - ``stream_fifo``
     - ``gdf_stream_fifo``, 4 entries of 2 bits
     - 12
     - 10
     - proved by k-induction
   * - ``stream_rx``
     - ``gdf_stream_rx`` as shipped (32-entry FIFO, 64-symbol delay line)
     - 8
     - 42
     - proved by k-induction
   * - ``stream_tx``
     - ``gdf_stream`` as shipped, both directions
     - 8
     - 69
     - proved by k-induction
   * - ``seq``
     - ``gdf_seq`` with its four sub-modules, 20-bit timers
     - 12
     - 37
     - proved by k-induction
   * - ``seq_pair``
     - two ``gdf_seq``, a master and a slave, with a stand-in pattern detector
     - 48
     - 2 and both units' own
     - no failure within the depth (bounded)
   * - ``tloop``
     - ``gdf_tloop`` as shipped
     - 12
     - 15
     - proved by k-induction
   * - ``regs_apb``
     - ``gdf_regs`` as shipped, every register of the map
     - 6
     - 9
     - proved by k-induction

The assertion counts include the unit's own one-expression assertions.
Yosys merges assertions of the same expression, so the unit's and the harness's check that the step request is low in reset count once in ``tloop``.

Two cover runs (``seq_cover`` and ``tloop_cover``, mode cover, depth 24) show that the harness rules leave the interesting traffic reachable, and they fail if any cover statement is not reached.

.. list-table::
   :header-rows: 1

   * - cover
     - reached at step
   * - quiet state left after four symbols
     - 10
   * - master enters phase 2
     - 8
   * - retrain from phase 2 after three symbols
     - 14
   * - a step up and a step down taken
     - 8
   * - a third request after two steps
     - 11
   * - a request held across a receive tick without an ack
     - 8

Four more cover runs reach the end of activation, the missed-marker retrain and the first received beat, each from reset in its own harness.
Their environments are narrower than those of the proofs, but every trace they allow is also allowed by the proof harness of the same unit, so a reached cover shows that the proof's rules do not shut out data mode or the receive stream.

* ``seq_cover_master`` and ``seq_cover_slave`` (``gdf_seq_cover_harness.sv``) run the sequencer in one role with fixed short timers (every stage one tick, every limit out of reach), a receive tick every other cycle, a decoded bit in every cycle, both flags high, and the loss-of-signal input, the transmitter's data flag, the beta-settled and dither-done inputs and the bits free.
  The cover is the entry to data mode, phase 4 with ``o_data_up_evt``, before any retrain.
  No setting shortens the two 32-bit pattern runs and the marker that the path needs, so the trace is over 100 cycles long.
  The solver checks the cover only from step 100 for the master and 106 for the slave (``skip``), because each earlier step is a deep query with no trace, and with checks from step 80 the two runs took 4 and 14 minutes on a loaded machine.
  The shortest traces are 107 and 113 steps, two more than before the receive-alone handover and the master's dither stage, so both skips still lie below them.
* ``seq_cover_missed`` runs the master's harness with ``OPEN_LIMIT`` at 20 ticks, so that the absence count runs out within the depth of 150, and covers a retrain with ``CAUSE_MISSED_MARKER`` before any other retrain.
  The shipped limit of 512 ticks would need a depth above 1,000 cycles.
  The shortest trace is 107 steps, and ``make formal-seq_cover_missed`` took 140 s on the shared machine.
* ``stream_rx_cover`` (``gdf_stream_rx_cover_harness.sv``) runs ``gdf_stream_rx`` in data mode with a decision every other cycle, PAM-4, and the levels, suspect flag and ready free.
  The cover is the first beat offered with its first mark (``tuser[1]``).
  The beat leaves the 64-decision delay line only after 64 decisions, which bounds the trace from below at 130 cycles.

.. list-table::
   :header-rows: 1

   * - cover
     - depth
     - reached at step
     - run time
   * - master enters phase 4
     - 150
     - 107
     - 6 minutes
   * - slave enters phase 4
     - 200
     - 113
     - 6 minutes
   * - first received beat offered
     - 160
     - 136
     - 26 s

These figures are from ``make formal-seq_cover_master``, ``formal-seq_cover_slave`` and ``formal-stream_rx_cover`` on the design with the step taps and the receive-alone handover, on the shared machine at a load of about 20.

Environment
-----------

Every harness holds reset in the first cycle, because the solver starts from any state.
In ``stream_rx``, ``stream_tx`` and ``tloop`` the properties of outputs in reset are checked in that cycle too, so the base case already covers a reset that arrives in any state.
Beyond that:

* ``seq``: receive ticks (``i_rx_valid``) are at least two cycles apart, which every rate exceeds.
  Configuration, flags, pulses, pattern bits and the frequency estimate are free in every cycle.
* ``tloop``: nothing is constrained.
  The acknowledge may come in any cycle, also without a request, and the mode and configuration may change in any cycle.
* ``stream_rx`` and ``stream_tx``: the soft reset is asserted whenever the hard reset is, as at the top level, and decisions are never in consecutive cycles (the unit's own input rule).
  Both stream interfaces, the constellation apply, the data mode and the transmit direction are free, so the source need not hold an offered beat, and the line pops only while the transmit direction is open, as gdf_tx does.
* ``stream_fifo``: no push while full and no pop while empty, as the FIFO's users guarantee.
* ``regs_apb``: the master keeps the APB4 rules.
  Every access phase follows a setup phase or an access phase without ready, and in it ``i_paddr``, ``i_pwrite``, ``i_pwdata`` and ``i_pstrb`` hold their values of the cycle before.
  The bus is idle in the first cycle, reset may rise and fall in any later cycle, also inside a transfer, and status, events and snapshot data are free.

Properties
----------

Register file
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - statement in the harness
   * - wait states
     - ``o_pready`` is high exactly in the second access cycle after reset, and in the third for a read of the snapshot window (words 0 to 599), and a reset inside the access phase starts the count again
   * - quiet outputs
     - out of reset, ``o_pslverr`` and ``o_prdata`` are zero while ``o_pready`` is low, and ``o_prdata`` is zero with an error
   * - decode
     - a read of ``ID`` returns 0x47440100 without an error, a write to ``ID`` or ``STATUS`` and every transfer above the snapshot window end with an error
   * - address flop
     - in every access phase the register file's address flop holds the word address on ``i_paddr``

The proof found that an address flop with a reset, loaded only in setup phases, took address zero when reset fell inside an access phase and served the transfer after reset at that address.
The flop now follows the bus outside access phases and has no reset.
A cover run of this harness did not finish its fourth step within 10 minutes on the shared machine, so no cover of the register file's transfers is run.

Sequencer
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - statement in the harness
   * - data mode only with both flags
     - ``o_data_mode`` rises only two cycles after an ``i_rx_valid`` at which ``i_echo_conv`` and ``i_margin_ok`` were both high, and it is high exactly in phase 4
   * - mode on ticks only
     - ``o_mode``, ``o_retrain_evt`` and ``o_data_up_evt`` change only two cycles after an ``i_rx_valid``
   * - retrain through quiet
     - the phase only moves forward by one (quiet, 1, 2, 3A, 3B, 4) or back to the quiet state, a retrain event always shows the quiet state with a cause other than none, and the quiet state is left only once its count has reached ``quiet_time``
   * - restarts
     - a master leaves the quiet state only after a tick with ``i_los`` high or once its count has reached ``quiet_time`` + ``p2_limit`` or saturated, a slave's phase 1 counts again from every tick that leaves its stage in WAIT (seen from the ports as no AGC field set), and a retrain from phase 2 with ``CAUSE_LOS`` comes only at a master with ``i_los`` high
   * - phase timers bound each stay
     - the count of ticks since the phase was entered, kept by the harness from the ports, equals the sequencer's ``cnt_r`` and never passes the phase's limit while the timer settings are unchanged since reset
   * - dither and step taps at a master
     - ``tloop_dither`` is set only in a master's phase 3A, and ``ec_step_en`` only at a master
   * - handover on a steady estimate
     - the receive-alone stage hands over only at a tick whose steady or limit compare was set, and the loop integrator is held wherever the stage has handed over
   * - missed marker only in 3B
     - a retrain with ``CAUSE_MISSED_MARKER`` follows a cycle in phase 3B without the far marker, and the absence count is zero outside phase 3B (the sequencer's own assertions)
   * - constellation apply drains in data mode
     - a constellation apply made with ``o_data_mode`` high and taken at a tick in phase 4 retrains with ``CAUSE_APPLY`` no earlier than the first tick that sees ``i_tx_drained`` high or the 65th, the end has retrained by that tick, and any other apply retrains at the tick that takes it

The bound is therefore T + 1 receive symbols in a phase with limit T, with T the setting in the table below, and it holds for every 20-bit setting.
Phase 4 has no timer and is left by a retrain only.

.. list-table::
   :header-rows: 1

   * - phase
     - T
   * - quiet
     - ``quiet_time`` + ``p2_limit``, which only a master that hears the slave reaches
   * - 1, master
     - ``p1_time``
   * - 1, slave
     - ``p1_limit``, counted from the last tick in WAIT
   * - 2
     - ``p2_limit``
   * - 3A
     - ``p3a_time``
   * - 3B
     - ``p3b_limit``

A master's 3A has two stages: ``p3a_time`` + 1 symbols on the canceller and then the dither stage, whose own count times out at ``p3b_limit``.
Its bound is therefore ``p3a_time`` + ``p3b_limit`` + 1, and the harness also states that in the dither stage the phase count is ``p3a_time`` + 1 more than the stage count, that ``tloop_dither`` is set only in the dither stage, and that the dither stage runs with ``ec_step_en``.
The proof was not run again after the dither stage got its lead and its new limit.
A retrain in the quiet state starts its count again, so software that keeps retraining holds the end quiet.

Two ready ends both switch
~~~~~~~~~~~~~~~~~~~~~~~~~~

The switch to data is a property of two ends, so ``seq_pair`` joins a master and a slave sequencer (``dv/formal/gdf_seq_pair.sv``) through a channel in each direction.

* Both ends take the same receive tick.
  Their symbol rates differ by at most 100 ppm, so over the bound their symbol counts differ by less than one.
* Each end's pattern detector is replaced by a stand-in whose reports the harness decides through the bit index.
  In the end's phase 3B it reports exactly what the far end sends: a word once the far end has sent it for D symbols since the end last cleared its detector, and the marker M symbols after the far end started it, unless the end cleared its detector in between.
  Before 3B it may miss anything and report the other words at will, but it never reports the ready word or the marker that the far end does not send.
* A transmitter raises ``i_tx_data_active`` M + 1 symbols after its marker starts.
* The configuration is fixed after reset, with no 3B time limit and ``ready_count`` (R) at most 2.
  No retrain command, apply, overrun or burst arrives, there is no loss of signal from 3A on, and an end's flags stay up once it is ready in 3B.
  The other inputs are free, which lets the ends reach 3B in any order and far apart.

Counted from the tick at which the later of the two ends is ready in 3B, both ends have sent their marker within D + max(R, M) + 3 symbols and taken the far end's marker (``o_slice_switch``) within M + 1 more, as the sequencer's specification states.
The check runs at D = M = 1, so the bounds are 6 and 8 symbols, to a depth of 48 cycles.
It covers every trace of that length, in which both ends are ready from cycle 18 at the earliest.
It is bounded, so a longer trace, or a larger D, M or R, is covered by the argument that the ready exchange only counts symbols and waits on the detector's reports, not by the proof.
A copy of ``gdf_seq`` with the marker taken out of far-end ready (the fault of design review R18) fails the check at cycle 36: the end that sees only the marker never sends its own.

The simulation twin is the test ``seq_pair``.
It runs the same module with the real pattern detector and a bit channel of one descrambled bit a symbol (the word most significant bit first, the marker, the idle gap, then noise), with D = 48, M = 33 and R = 10, and its concurrent assertions check both bounds.
Each end hears loss of signal while the far end is silent, and in 3B it becomes ready after a random delay of 2 or 60 to 200 symbols, so the ends become ready far apart in both orders.
In 24 sessions the ends became ready far apart 13 times, 10 with the master first and 3 with the slave first.
The worst cases were 66 symbols to both markers and 99 to both receiver switches, against bounds of 84 and 118.

Phase-step handshake
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - statement in the harness
   * - request withdrawn in reset
     - ``o_phase_req`` is low in every reset cycle, the first included
   * - request held
     - ``o_phase_req`` stays high, with ``o_phase_dir`` unchanged, until the cycle of ``i_phase_ack``
   * - one outstanding
     - requests raised minus acks taken is 0 or 1 and equals ``o_phase_req`` outside the ack cycle, and the request is low in the cycle after its ack
   * - one step per receive symbol
     - every new request has an ``i_rx_valid`` since the previous request was raised
   * - one step of 1/128 UI an ack
     - ``o_phase_count`` moves by exactly one, in the direction of the request, in the cycle after each ack taken with a request, and never otherwise, and ``o_step_done`` marks exactly those cycles
   * - realign on a step
     - ``o_realign`` comes only with ``o_step_done`` at a master

Streams
~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - FIFO order
     - every entry carries its push number, and each pop takes the entry whose number is the pop number, so nothing is lost, repeated or reordered
   * - FIFO occupancy
     - push count minus pop count equals the occupancy, which never exceeds the depth, and the pointer distance matches it
   * - beat held
     - an offered beat (``o_rx_tvalid`` high, ``i_rx_tready`` low) stays offered with ``o_rx_tdata`` and ``o_rx_tuser`` unchanged in the next cycle, through a soft reset, unless that cycle is in hard reset
   * - nothing new in soft reset
     - while the data path is in soft reset the output register takes no new beat, so it can only hold or hand over the beat it has
   * - quiet in hard reset
     - no beat is offered in any cycle of a hard reset, the first included, or in the first cycle after it
   * - unused bits
     - bits above the symbol width of an offered beat are zero
   * - no transmit transfer in reset
     - in every cycle of a hard or soft reset, the first included, ``o_tx_tready`` and ``o_txd_valid`` are low and neither the underrun nor the flush event fires
   * - transmit beats accounted for
     - beats accepted minus beats sent to the line minus beats dropped by a flush equals the transmit FIFO occupancy, and no cycle both sends and drops
   * - transmit ready
     - ``o_tx_tready`` only while the transmit direction is open (``i_tx_open``) and never while a drain is reported
   * - flush sends nothing
     - while the old constellation's beats are flushed nothing reaches the line and nothing is accepted
   * - old constellation flushed
     - after an apply outside data mode, and after a drain that data mode left before the FIFO was empty, the next cycle flushes or the FIFO is empty
   * - underrun
     - the underrun event exactly for a line pop of an open transmit direction that finds nothing to send

The FIFO proof at 4 entries stands for both FIFO sizes, and the receive stream proof runs the shipped 32-entry FIFO with its tag invariants proved again at that size.

Twins in the RTL
~~~~~~~~~~~~~~~~

Each property above is also a concurrent assertion in the RTL where the table names one.
The others are proved only here so far.

.. list-table::
   :header-rows: 1

   * - property
     - concurrent assertion in the RTL
   * - data mode only with both flags
     - ``gdf_seq``, data mode entered without the flags, and data mode outside phase 4
   * - mode on ticks only
     - ``gdf_seq``, mode changed without a receive tick (the event outputs have none)
   * - retrain through quiet
     - ``gdf_seq``, retrain that does not go quiet (the phase order, the cause and the quiet count have none)
   * - phase timers bound each stay
     - none
   * - dither and step taps at a master
     - ``gdf_seq``, dither outside a master's phase 3A, and step taps enabled at a slave
   * - missed marker only in 3B
     - ``gdf_seq``, missed-marker retrain outside 3B or after the far marker, and ``gdf_seq_ready``, word absence counted outside phase 3B
   * - constellation apply drains in data mode
     - ``gdf_seq``, drained constellation apply retrained before the drain ended, and drain outside phase 4
   * - two ready ends both switch
     - ``gdf_seq_pair``, both bounds, run by the test ``seq_pair`` with the real pattern detector
   * - request withdrawn in reset
     - ``gdf_tloop``, request high in reset
   * - request held, direction stable, request low after its ack
     - ``gdf_tloop``, the first three handshake assertions
   * - one step per receive symbol
     - ``gdf_tloop``, two requests in one receive symbol
   * - one step an ack
     - ``gdf_tloop``, step counted without a request (the count moving by one in the requested direction has none)
   * - realign on a step
     - ``gdf_tloop``, realign without a master step
   * - FIFO order and occupancy
     - ``gdf_stream_fifo``, ``a_fifo_order``, ``a_no_push_full``, ``a_no_pop_empty`` and the ``f_`` properties, which the simulator also runs
   * - beat held
     - ``gdf_stream_rx``, ``a_rx_hold``
   * - nothing new in soft reset
     - none
   * - quiet in hard reset
     - ``gdf_stream_rx``, ``a_rx_reset_quiet``
   * - unused bits
     - ``gdf_stream_rx``, ``a_unused_bits_zero``
   * - no transmit transfer in reset
     - ``gdf_stream``, ``a_tx_no_transfer_in_reset`` (the two events have none)
   * - transmit beats accounted for
     - ``gdf_stream``, ``a_tx_no_loss`` and ``a_tx_pop_one_source``
   * - transmit ready
     - ``gdf_stream``, ``a_tx_ready_open`` and ``a_tx_drain_closed``
   * - flush sends nothing
     - none
   * - old constellation flushed
     - none
   * - underrun
     - none

Checking the harnesses
~~~~~~~~~~~~~~~~~~~~~~

Each harness was run against copies of its unit with one planted fault, and every fault was found: data mode entered without the flags, a phase 2 timeout removed, a retrain into phase 1, the mode written outside ticks, a phase 3A exit that waits for the margin, a request raised while one is outstanding, a request raised without a receive tick, a step of two counts, a request dropped or turned around before its ack, an ack taken without a request, an output register that drops an unaccepted beat, one that loads during a soft reset, one cleared by the soft reset and one still offering its beat in the first cycle of a hard reset, a request still high in the first reset cycle, a transmit ready open in reset, a flush pop left out of the FIFO pop, a flush that goes unreported and a line that keeps sending during a flush.
Several of these were found by the induction step alone, because the base case does not reach phase 4 or a first output beat within its depth, and the target fails on them as undecided.
Phase 4 needs two 32-bit pattern runs and the marker, and the first received beat needs 64 decisions through the delay line, so the proof harnesses with their free configuration do not reach either within a depth that finishes.
The cover harnesses above reach both.

Coverage
--------

Every test is built with Verilator's line and branch coverage (``--coverage-line``, whose branch points Verilator 5 writes as a separate branch kind) and user coverage.
``make coverage`` runs ``make test`` and then ``make coverage-report``, which merges the coverage files of the tests that passed with ``verilator_coverage`` and writes the per-unit table, the merged file, an lcov file and annotated sources to ``build/coverage``.
A test that failed or did not run is left out and named.
``COVERAGE_EXTRA`` names tests outside ``make test``, such as those of ``make link-extended``, which are merged when the status of their own last run is pass.
A test that passed without a coverage file fails the target.

Each unit's lines and branches are counted over its folder in ``rtl/``, for every file of the shipped list and any other design file that a test ran.
Points are counted by source line and kind, so a module built with several parameter sets covers a line or branch when any of them does.
The points that no test reached are listed in ``build/coverage/uncovered.txt``.
A package with no coverage point holds only types and constants and is left out.
The target is 90% of the lines and 90% of the branches of every unit and of the whole design.
A unit that no passing test reaches counts as 0% and fails.

Exclusions are rows of ``dv/coverage/exclusions.tsv`` with the file, a line or line range, the kind (line, branch or both) and the reason.
A row without a reason stops the report, and a row that matches no point is named in the output.
The same file lists covergroup bins by name (``group.point.bin``) with the kind ``bin`` for a bin left out and ``waiting`` for a bin whose design logic is on another branch.
No line, branch or bin is excluded so far, and no bin waits.

Cover points
~~~~~~~~~~~~

The test plan's cover points are covergroups in ``dv/coverage``, one module a unit, which ``gdf_cover_bind.sv`` binds to ``gdf_seq``, ``gdf_tloop``, ``gdf_stream``, ``gdf_mon`` and ``gdf_ec``.
The build of every test adds these files when it holds the package, so the unit tests count as well as the replay and link tests.
A bind whose unit is not in a build is ignored.
The cover modules read the unit's ports and, for the FIFO levels, the stream's own nets, and change nothing in the design.

.. list-table::
   :header-rows: 1

   * - covergroup
     - point
     - bins and sampling
   * - ``cg_role_phase``
     - ``role_by_phase``
     - role (master, slave) crossed with the phase (quiet, 1, 2, 3A, 3B, 4), every cycle out of reset
   * - ``cg_retrain``
     - ``cause``
     - software, apply, timeout, loss of signal, margin, burst and realign, at ``o_retrain_evt``
   * - ``cg_data_mode``
     - ``constellation_by_rate``
     - rate step 0 to 7 crossed with PAM-4, 8, 16 and 32, at the entry to data mode
   * - ``cg_track_modes``
     - ``dither``, ``step_taps``, ``atten_from_g``
     - the phases in which ``mode.tloop_dither`` (3A), ``mode.ec_step_en`` (3A, 3B, 4) and ``mode.atten_from_g`` (1 to 4) are set
   * - ``cg_steps``
     - ``role_by_direction``, ``dither``, ``dither_done``
     - each acknowledged phase step by role and direction, and by direction while ``mode.tloop_dither`` is set, and ``o_dither_done`` high while ``mode.tloop_dither`` is set
   * - ``cg_realign``
     - ``direction``
     - up and down realigns
   * - ``cg_tx_fifo``, ``cg_rx_fifo``
     - ``level``, ``underrun``, ``overflow``
     - empty, partly filled and full in data mode, a transmit underrun and a receive overflow
   * - ``cg_burst``
     - ``burst``, ``limit``
     - the start and the end of a decision-error burst, and a burst past its limit
   * - ``cg_step_taps``
     - ``compensate``, ``learn``, ``direction``, ``next_step``, ``realign``, ``snapshot``, ``saturation``
     - a master step with ``mode.ec_step_en`` in 3A, 3B and 4, a receive symbol inside the learning window (``cfg.ec.step_learn_window`` symbols after a step), a step at the canceller's ``i_step_done`` in each direction of ``i_step_dir`` with ``mode.ec_step_en`` set, a step inside and one after the window of the last, a realign with the step taps on, a snapshot read of the step taps (addresses 240 to 479), and a step-tap saturation (``o_sat_step``)

Verilator runs covergroups with plain crosses, but its ``get_coverage()`` returns 0, so ``report.py`` reads the bins from the merged coverage file.
It prints one row a cover point and writes every bin with its count, and the missed and waiting bins, to ``build/coverage/cover_points.txt``.
The cover point check (``coverage-points``) passes only when every bin that is not excluded was hit.
A waiting bin counts as not hit, and a covergroup that no passing test reached fails both it and the line and branch check (``coverage``) by name.

Cover point results
~~~~~~~~~~~~~~~~~~~

On an earlier design, measured by ``make coverage-report`` with ``COVERAGE_EXTRA`` naming twelve tests that pass on the design with the step taps and the receive-alone handover (``tlm_tloop``, ``tlm_seq``, ``tlm_seq_ready``, ``tlm_stream``, ``tlm_mon``, ``ec_bounds``, ``ec_random``, ``ec_realign``, ``replay_slave``, ``replay_master``, ``replay_reset`` and ``link_rate_change``), not over the whole suite.
78 of the 119 bins were hit, and no bin waits.
``link_margin`` and ``link_pam8`` ran too but failed, so they were left out.
The cover runs of the other rates (below) came after this measurement, and ``make coverage-report`` was not run again with them.

.. list-table::
   :header-rows: 1

   * - cover point
     - bins hit
     - missed
   * - ``role_by_phase``
     - 12 of 12
     -
   * - retrain ``cause``
     - 6 of 7
     - margin, which ``link_margin`` reaches, but that test fails (see the known issues)
   * - ``rate``, ``constellation`` and ``constellation_by_rate`` at the entry to data mode
     - 2 of 8, 1 of 4 and 2 of 32
     - every bin but PAM-4 at 4 and 3 MBd (below)
   * - step directions by role, dither steps and dither done
     - 11 of 11
     -
   * - realign ``direction``
     - 1 of 2
     - down, which none of these twelve tests reaches
   * - FIFO levels, underrun and overflow
     - 8 of 8
     -
   * - burst start, end and limit
     - 3 of 3
     -
   * - tracking mode fields
     - 9 of 9
     -
   * - step taps
     - 15 of 15
     -

The step directions at the canceller come from ``ec_random`` and ``ec_bounds``, the step-tap saturation from ``ec_bounds``, which drives one tap to its limit with a learning shift of 0, and the dither done from ``tlm_tloop``.

Constellation by rate.
A bin counts only when the link entered data mode in that constellation at that rate, because the covergroup samples the active configuration at ``o_data_up_evt``.
Every other link test of CI enters data mode in PAM-4 at 4 MBd, and ``link_rate_change`` enters it in PAM-4 at 3 MBd after its apply.
The cover runs (``link_rate2_pam8`` to ``link_rate7_pam16``, see the link testbench notes) each start cold on loop 1 at one of the rate steps 2 to 7 and enter data mode in one constellation.
CI runs the four at rate steps 2 to 5, which reach four rate bins, the PAM-8 and PAM-16 bins and four more bins of constellation by rate.
``make link-extended`` runs the two at rate steps 6 and 7 and the constellation tests at 4 MBd, and ``make coverage-report COVERAGE_EXTRA="$(LINK_EXTENDED)"`` merges the ones that passed.

We chose loop 1 because at these rates it leaves the receiver 33 to 44 dB of slicer SNR in the model link, enough for PAM-16.
Loop 5 overloads the slave's ADC below 3 MBd (PGA code 0 and a slicer SNR near 20 dB at 0.5 MBd in the model link).
The test timers divide every activation timer by the same number, so the specification's rules between them still hold, and half of the reset values brings the cold start down to about 72,000 symbols.
The runs were chosen on the model link (``make model-link`` with ``+loop=loop1``, the run's ``+rate``, ``+const`` and the timers as ``+cfg`` overrides).
A quarter of the reset values timed out in the master's phase 2 at rate step 4, and at rate step 6 even half of them timed out there (slicer SNR 16.5 dB at 40,000 symbols).
A third of them passed in the model link at rate steps 2 to 5 (with PAM-4 at rate step 5, since PAM-8 there marked 621 of 4,000 beats suspect), but on the RTL at rate step 2 the slave's phase 3B timed out without its echo-converged flag, so the CI runs use half.
PAM-32 at rate step 4 on half of them reached data mode but marked 3,412 of 4,000 beats suspect at the master.

.. list-table::
   :header-rows: 1

   * - cover run
     - timers
     - where
     - data mode in the model link, symbols
     - cycles of both ends, model link
     - RTL (``make test-NAME``)
   * - ``link_rate2_pam8``
     - half
     - CI
     - 71,978
     - 6.2 million
     - pass, data mode at 71,819 symbols, 29 checks
   * - ``link_rate3_pam16``
     - half
     - CI
     - 74,479
     - 7.7 million
     - pass, data mode at 74,850 symbols, 29 checks
   * - ``link_rate4_pam4``
     - half
     - CI
     - 71,999
     - 10.0 million
     - pass, data mode at 72,875 symbols, 29 checks
   * - ``link_rate5_pam4``
     - half
     - CI
     - 72,592
     - 15.1 million
     - pass, data mode at 73,952 symbols, 29 checks
   * - ``link_rate6_pam8``
     - reset values
     - ``make link-extended``
     - 143,012
     - 37.9 million
     - not run
   * - ``link_rate7_pam16``
     - half
     - ``make link-extended``
     - 75,773
     - 31.4 million
     - not run

The table gives the model link on this design, with the equalizer's symmetric LMS rounding, except at rate step 6, which was run on the design before it.
In the model link every run held data mode over its window with no retrain and no beat marked suspect, and the four CI runs passed on the RTL of this design and of the one before it (data mode at 71,983, 74,641, 79,790 and 74,292 symbols there) with every beat in order and none marked suspect.
``make coverage-report`` over the four RTL runs of this design alone shows the rate bins 2 to 5, the PAM-4, PAM-8 and PAM-16 bins and the four bins of constellation by rate hit, so CI should reach 89 of the 119 bins.
The model run at rate step 6 kept the quiet time at 2,048 symbols, where the cover run keeps the reset 4,096, so the RTL run will not match the table there.
On this design the four CI runs took 39.4 million cycles of both ends on the RTL, 1,542 processor seconds at the 12,000 to 27,000 cycles a second of the loaded machine.
They start from reset and wait only for the harness build, and the longest of them is about two thirds of the longest chain of CI (the cold start and the master's soft reset, 22 million cycles), so they run in the slots that the chain leaves free.
Each of the two runs of ``make link-extended`` would alone outlast that chain.

These bins stay unreached in CI:

* PAM-32 at every rate (8 bins and the PAM-32 bin). No run holds PAM-32 data: ``link_pam32`` on loop 5 at 4 MBd retrains, and the model link at rate step 4 on loop 1 marked most beats suspect (above).
* The rate bins 6 and 7 and their crossed bins, which ``make link-extended`` reaches.
* 12 more bins of PAM-4, PAM-8 and PAM-16 at rate steps 0 to 5 where another constellation was run, each of which needs a cold start of its own.
* The realign bin ``down`` (``o_realign_dir`` low). It needs the master's acknowledged phase to move a whole UI earlier than at its last realign, and no passing test moves it that far.

Line and branch results
~~~~~~~~~~~~~~~~~~~~~~~

Measured in the CI run on the release RTL (``.ci/run``, commit 5463f85), over every test of ``make test`` that passed.
Every unit meets 90% of its lines and branches, so the check ``coverage`` passes, and 92 of the 120 cover point bins were hit in the same run (check ``coverage-points``, listed in the known issues).

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - line %
     - branches
     - branch %
     - result
   * - common
     - 22/22
     - 100.0
     - 30/32
     - 93.8
     - pass
   * - tx
     - 226/226
     - 100.0
     - 266/266
     - 100.0
     - pass
   * - rxfe
     - 288/291
     - 99.0
     - 331/335
     - 98.8
     - pass
   * - agc
     - 333/335
     - 99.4
     - 396/400
     - 99.0
     - pass
   * - dfe
     - 643/649
     - 99.1
     - 746/755
     - 98.8
     - pass
   * - ted
     - 131/131
     - 100.0
     - 164/164
     - 100.0
     - pass
   * - tloop
     - 141/141
     - 100.0
     - 177/178
     - 99.4
     - pass
   * - seq
     - 507/512
     - 99.0
     - 595/608
     - 97.9
     - pass
   * - stream
     - 158/158
     - 100.0
     - 189/189
     - 100.0
     - pass
   * - mon
     - 387/388
     - 99.7
     - 477/480
     - 99.4
     - pass
   * - regs
     - 260/260
     - 100.0
     - 287/287
     - 100.0
     - pass
   * - ec
     - 941/947
     - 99.4
     - 1165/1173
     - 99.3
     - pass
   * - top
     - 40/40
     - 100.0
     - 42/42
     - 100.0
     - pass
   * - total
     - 4077/4100
     - 99.4
     - 4865/4909
     - 99.1
     - pass
