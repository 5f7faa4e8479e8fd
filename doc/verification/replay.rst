Replay of one end against the model
===================================

The replay testbench runs one ``gdf_top`` in a link whose far end is the closed-loop transaction-level model (``InstanceModel(true)``), and steps a second closed-loop model, the twin, with exactly the inputs the design gets.
The twin is compared with the design in every cycle, so the first cycle in which the two disagree ends the test.
The design is the master in ``replay_master`` and the slave in the other tests.

Structure
---------

The harness in ``dv/replay`` reuses the loop, hybrid and noise model of the link testbench (``dv/link/link_channel.cpp``) and the response files that ``dv/model/channel.py`` and ``dv/model/noise.py`` write for the first reference loop.
Each end has its own crystal (+20 ppm and -30 ppm) and its own front end, which follows the front end section of the interface document:

- four ADC strobes a symbol on the rotated receive clock, with the PGA code applied from the eighth ADC sample after it changed,
- four DAC strobes a symbol from the crystal, or from the rotated receive clock while ``o_tx_loop_timed`` is high,
- a phase step acknowledged after 4 to 12 cycles, drawn from a fixed seed.

At each edge of the design the harness steps the twin with the inputs of the cycle that ends, compares, raises the clock and then drives the next cycle's inputs.
The inputs the twin gets are the hard reset, the ADC strobe and word, the DAC strobe, the acknowledge, the transmit beats and the receive ready, and the register commands.
A shadow of the register file (``replay_regs.cpp``) turns each APB write into the configuration and the command pulses from the cycle after the first access cycle, as the interface document states.
Its reset values come from ``sw/gdf_regs.h``, except the beta table, whose header entry gives one value for all entries, so its 16 reset values are taken from the register table of the interface document.
Both ends start from the reset defaults and set only ``CFG_COMMON.MASTER``.
The far-end model gets the same defaults with the other role, random transmit beats and random receive backpressure.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``replay.cpp``
     - the APB master, the design and its twin, the far-end model, the comparisons and the tests
   * - ``afe_model.h``, ``afe_model.cpp``
     - the analog front end of one end (strobes, PGA, rotator, DAC history and noise), shared with the model link
   * - ``replay_regs.h``, ``replay_regs.cpp``
     - the register shadow
   * - ``replay.vlt``
     - keeps the nets of the top level visible to the harness
   * - ``replay.mk``
     - build, model files and one ``test-NAME`` target a test

What is compared
----------------

The nets between the units of ``gdf_top`` carry the ports of the unit specifications, and the harness build keeps them visible (``replay.vlt``).
Every cycle outside reset:

.. list-table::
   :header-rows: 1

   * - group
     - compared
   * - ports
     - DAC word at each strobe, PGA code, phase request and its direction, transmit ready, receive valid with data and marks, ``o_link_up``, ``o_tx_loop_timed``, ``o_afe_rate``
   * - receive front end
     - receive sample valid and value
   * - echo canceller
     - residual valid and value
   * - equalizer
     - decision valid, and at each decision its level, index, error, large-error flag, z, x at the cursor, constellation, data flag, c[-1], g and its exponent
   * - gain control
     - normalization shift, beta index
   * - timing
     - timing error valid and value, step done, realign, phase count
   * - sequencer
     - slicer switch, the whole mode vector (packed as the package lays it out)
   * - registers
     - the whole ``cfg_t``, once a receive symbol
   * - resets
     - the datapath reset, hard or soft, in every cycle (the twin takes a soft reset in the 4 cycles after the first access cycle of the ``CTRL`` write)

Every 8,192 received symbols, and once more at the end, the harness requests a coefficient snapshot through ``CTRL.SNAP_REQ``, polls ``STATUS.SNAP_BUSY`` and reads all 360 words of the snapshot window.
Each word is compared with the twin's coefficients, read through ``ec().coef()`` and ``dfe().snap_word()`` while the twin's monitor holds the coefficients for its own capture.
That covers the 240 echo canceller taps, the FFE and FBF taps and g.

The receive port is compared only outside the datapath reset, because the model does not show the beat that a soft reset leaves offered.
The resets of ``replay_reset`` come before data mode, where no beat is offered.

A mismatch prints what differs, both values, the cycle, the received symbol count, the last decision index and the phase, followed by the last model events (timing errors with the loop's mode fields, phase changes, requests and acknowledges).

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - run
   * - ``replay_slave``
     - the design as slave, from cold start into data mode, then 3,000 data decisions and a last snapshot
   * - ``replay_master``
     - the design as master for 130,000 received symbols, every one compared, from cold start through phases 1, 2 and 3A into phase 3B
   * - ``replay_retrain``
     - as ``replay_slave``, then a software retrain (``CTRL.RETRAIN``) and on until data mode returns
   * - ``replay_reset``
     - the design as slave for 60,000 received symbols, with a soft reset (``CTRL.SOFT_RESET``) at symbol 30,000 and a hard reset of 16 cycles at symbol 45,000, whose role write has its access phase in the first cycle after reset
   * - ``replay_master_loop5``
     - the design as master on loop5 in PAM-16 for 145,000 received symbols, through the switch to data mode. The slave sends its ready pattern from symbol 122,841, long before the master enters phase 3B, so the master's marker follows from the ready count alone
   * - ``replay_impulse_long``
     - as ``replay_slave``, with one burst of ten noise-model burst lengths (1,000 symbols) at the design's input after 10,000 data decisions, as in ``link_impulse_long``, and 16,000 data decisions in all
   * - ``replay_agc_step_slave``
     - as ``replay_slave``, with the far-end signal at the design raised by 3 dB after 10,000 data decisions and set back 20,000 decisions later, as in ``link_agc_step_slave``, and 50,000 data decisions in all
   * - ``replay_slave_loop5``
     - the design as slave on loop5 in PAM-16, from cold start into data mode, then 3,000 data decisions and a last snapshot
   * - ``replay_slave_rate2_third``, ``replay_master_rate2_third``
     - the design as slave or master on loop 1 at rate step 2 in PAM-8 with every activation timer at a third of its reset value, as ``link_rate2_third_pam8``, from cold start into data mode and 3,000 data decisions
   * - ``replay_master_crossed_pam8``, ``replay_slave_crossed_pam8``
     - the design as master or slave on loop 1 in PAM-8 on a crossed pair, from cold start into data mode, then 10,000 data decisions, over which the link test of the same pair once marked the slave's beats suspect

Up to its retrain command, ``replay_retrain`` runs exactly the cold start of ``replay_slave``: the same role, seed, loop, far end and snapshots.
``make test`` and ``make ci`` therefore have the retrain's run fork a copy of itself at that point (``+fork_slave`` with ``+out``), and the copy ends as ``replay_slave`` does, with its last snapshot, under its own folder with its own log, coverage and exit code.
Its log begins with the retrain's log up to the fork.
If the retrain's run fails or is stopped before the fork, ``replay_slave`` fails as well.
``make test-replay_slave`` alone still runs from reset.

With this loop, seed and far-end model the master does not reach data mode in a few hundred thousand symbols.
Its trainings time out in phase 2 or phase 3B and retrain, the same in the design and in the twin, so a run of the master into data mode would take far longer than a test should.
``replay_master`` is therefore bounded (``REPLAY_SYMBOLS_replay_master``), which keeps it to cold start, phases 1, 2 and 3A and the start of phase 3B.
``REPLAY_FULL=1`` runs it into data mode, with a larger watchdog.
Seeds are fixed (``REPLAY_SEED``, default 1), assertions are on, and the watchdog is ``+max_cycles`` (``REPLAY_CYCLES``).
``REPLAY_ARGS`` passes ``+loop=loopN`` for another reference loop at 4 MBd, ``+const=N`` for a data constellation code, which both ends take with their role and an apply before training, ``+crossed=1``, which negates the far-end path at both ends as on a crossed pair, ``+rate=N`` for a rate step, which both ends take with an apply before training, and ``+timers=N``, which divides every activation timer at both ends by N as the link tests' ``+timers`` does.
``+impulse_at=N`` starts the burst after N data decisions (``+impulse_lengths`` gives its length in burst lengths), and ``+level_step_at=N`` with ``+level_step_symbols=M`` steps the level, in any test.
The burst model is loaded without its schedule, so the noise before the burst is that of ``replay_slave`` and both tests replay its cold start.
These disturbances are not the link tests' realizations, because the replay's far end, crystals and noise seeds are its own.
Each front end takes a new rate with the loop and noise model of that rate, the design's when ``o_afe_rate`` changes and the far end's when its configuration does, so a run at another rate step needs the loop model of the link tests, which holds every rate step.
With ``+status_from=N`` the harness reads ``STATUS`` and ``MSE`` back to back from received symbol N on and compares the margin, echo-converged and loss-of-signal flags and the MSE with the twin's monitor, allowing the register file up to three cycles.
The log gives the twin's phase changes, the symbol at which the twin first counts the far end as ready, and every change of the pattern the far end sends.
``make test-replay_slave`` runs one test; each takes about 100 seconds of simulation on an idle machine.
The harness also builds with the project simulator's Verilator-compatible front end (``SIM`` in the Makefile), which counts no coverage and runs about half as fast, and a ``replay_reset`` run of 10,000 symbols matched there as well.

Result
------

With the receive-alone handover, the step taps and the held loop integrator, ``.ci/run`` on a fresh clone gave, with seed 1, the rows of ``replay_reset`` and ``replay_retrain`` below.
The rows of ``replay_slave`` and ``replay_master`` are from ``make test-replay_slave test-replay_master`` after the handover was made to wait for a steady frequency estimate and the estimate was bounded.

.. list-table::
   :header-rows: 1

   * - test
     - result
     - received symbols
     - checks
     - simulation time
   * - ``replay_slave``
     - pass, data mode at symbol 150,658
     - 153,785
     - 73,090,494
     - 654 s
   * - ``replay_master``
     - pass, through the handover in phase 2 and into the dither stage of phase 3A, where the canceller adapts on the equalizer's error
     - 130,000
     - 61,762,027
     - 233 s
   * - ``replay_reset``
     - pass
     - 60,000
     - 28,541,070
     - 89 s
   * - ``replay_retrain``
     - pass, data mode again at symbol 306,127 after the software retrain
     - 309,254
     - 146,979,652
     - 453 s

The simulation times were taken on a machine loaded by the rest of the run.
With the equalizer's acquisition of g at gear 2, ``make test-replay_slave test-replay_master`` passed again: the slave reached data mode at symbol 142,307 (145,434 received symbols, 69,123,314 checks, 277 s) and the master ran its 130,000 symbols (61,762,497 checks, 248 s).
``make test-replay_reset test-replay_retrain`` passed on it as well, with 28,541,706 checks over 60,000 symbols (103 s) and, for the retrain, data mode again at symbol 306,049 and 146,943,372 checks over 309,176 symbols (379 s).
With the restart rules of the sequencer (Sequencer specification, section Restarts) all five passed again, one at a time on a loaded machine.
``replay_slave`` reached data mode at symbol 142,148 (145,275 received symbols, 69,047,817 checks, 389 s), ``replay_master`` ran its 130,000 symbols (61,763,588 checks, 278 s), ``replay_reset`` gave 28,541,706 checks over 60,000 symbols (141 s), and ``replay_retrain`` reached data mode again at symbol 294,214 (297,341 received symbols, 141,321,109 checks, 877 s).
``replay_master_loop5`` passed as well, with data mode at symbol 140,067 (143,194 received symbols, 68,039,716 checks, 296 s).

On loop5 in PAM-16 at seed 1 the slave replays into data mode at symbol 139,623 with 67,842,135 checks (``make test-replay_slave REPLAY_ARGS="+loop=loop5 +const=3"``, 332 s). On the design before the sequencer was split into sub-modules, the master did not (``make test-replay_master_loop5``).
The twin enters phase 3B at symbol 139,317 and counts the slave as ready from symbol 139,364, 47 symbols later, once the ready word has run 32 bits again after the phase change clears the detector.
At symbol 139,574 (cycle 3,349,791) the design sends its marker (``tx_pattern`` 3) while the twin still sends the ready pattern (1) at a ready count of 210 of the 256 of ``CFG_READY_COUNT``.
Reads of ``STATUS`` and ``MSE`` from symbol 135,000 to the failure (30,486 reads) agreed with the twin, so the own flags agree and the difference lies in the far-end ready count of gdf_seq.
The design's marker comes 257 symbols after the entry to phase 3B, as if the ready word that was present in phase 3A still counted after the phase change.
The master on loop 1 in PAM-8 on a crossed pair (``make test-replay_master REPLAY_ARGS="+crossed=1 +const=2" REPLAY_SYMBOLS_replay_master=250000``) fails in the same way: the twin enters phase 3B at symbol 141,843 and counts the slave as ready at 141,888, and the design sends its marker at 142,100 (cycle 3,410,414), 257 symbols after the entry, at a ready count of 212 in the twin.

The fault was in gdf_seq, and the model follows the sequencer's specification (section Switch to data), which counts the far end as ready only once its ready word is present in this phase.
At the tick that enters 3B the design read the ready seen flag before the phase change cleared it, so the word found in 3A started the ready count at the entry.
The flag is now ignored at a phase entry.
The directed case is in ``tlm_seq_ready``, whose far end sends its ready word from the start of 3A in every fourth session. It failed before the change (the design sent the marker at cycle 149,810 where the model sent the ready pattern) and passes after it.

On the split sequencer, which holds the marker of PAM-8 and larger to the entry flag, ``make test-replay_master_loop5`` passed both before and after the change, with the same 67,949,709 checks and the twin in data mode at symbol 139,876.
The marker needs the own entry flag as well as the ready count, and the early count would have allowed it from symbol 139,574, 46 symbols before the twin's.
Since the design and the twin agreed in every cycle, the master's entry flag was low over those 46 symbols, so the early count never reached the line. The flag itself was not traced.
This test therefore no longer shows the fault, and ``tlm_seq_ready`` is the test that does.
The crossed PAM-8 replay above was not run again on this design.

The equalizer's data-mode settling reaches its last level only after 28,672 settling passes, past the 3,000 data decisions of ``replay_slave``.
``make test-replay_slave REPLAY_ARGS=+data_symbols=40000`` ran 40,128 decisions in data mode (183,154 received symbols) and passed with 87,136,956 checks, and ``make test-replay_master`` passed with 61,763,048 checks on the same design, which stops before data mode.

On the merged design of this round the five new cases pass at seed 1 (``make test-replay_slave_loop5 test-replay_master_crossed_pam8 test-replay_slave_crossed_pam8 test-replay_slave_rate2_third test-replay_master_rate2_third``).

.. list-table::
   :header-rows: 1

   * - test
     - twin in data mode
     - received symbols
     - checks
     - simulation time
   * - ``replay_slave_loop5``
     - symbol 140,274
     - 143,401
     - 68,151,392
     - 396 s
   * - ``replay_master_crossed_pam8``
     - symbol 142,533
     - 152,660
     - 72,553,496
     - 474 s
   * - ``replay_slave_crossed_pam8``
     - symbol 142,458
     - 152,585
     - 72,537,357
     - 270 s
   * - ``replay_slave_rate2_third``
     - symbol 51,439
     - 54,516
     - 42,429,317
     - 184 s
   * - ``replay_master_rate2_third``
     - symbol 51,861
     - 54,938
     - 42,752,470
     - 241 s

On the same design the RTL link and the model link now give the same run in both configurations where they had parted.
``make test-link_crossed_pam8`` and ``make model-link MODEL_LINK_ARGS="+crossed=1 +const=2 +traffic=20000"`` reach data mode at 148,201 and 148,147 symbols and print the same SNR, echo and phase figures to the last digit, 8,553,505 and 8,553,491 cycles in all.
``make test-link_pam16`` and ``make model-link MODEL_LINK_ARGS="+loop=loop5 +const=3 +traffic=50000"`` agree in the same way, with 9,599,627 cycles each.
Since every replay of one end passes, no difference between the RTL and the model is left to find in these runs.

At rate step 2 on a third of the timers the two do not give the same run.
``make test-link_rate2_third_pam8`` times out in the slave's phase 3B (cause 3) at 57,600 symbols and reaches data mode only at 205,966 symbols, while the model link with the same rate, constellation and timers (``+rate=2 +const=2`` and the divided timers as ``+cfg`` overrides) reaches data mode at 51,241 symbols in its first activation.
Both replays of the same configuration reach data mode in their first activation and equal the model in every cycle, the slave's at symbol 51,439 and the master's at 51,861.
So each RTL end follows the model in these runs as well, and ``make test-replay_reset`` still passes on the harness with its rate support (28,246,739 checks over 60,000 symbols). The difference between the link test and the model link was not traced further, and the two benches do not give the same inputs (the link test's front ends take the new rate at symbols 7 and 14, the model link's at symbol 1).

Model link
----------

The model link (``dv/replay/model_link.cpp``) joins two closed-loop models, a master and a slave, through the same front end, loop, hybrid and noise models, and runs no RTL.
It follows the link testbench's order of events at every edge, so that it reproduces ``link_cold_start`` cycle for cycle:

- the front end takes the DAC word and the phase request before the edge, and the PGA code, the clock source and ``o_link_up`` after it, which the model gives as its registered sequencer and AGC outputs,
- one random stream an end draws the acknowledge latency, the transmit beats and the receive ready in the testbench's order, from the testbench's seeds,
- the register bus runs the testbench's transfers (the ID read in the last reset cycle, the role write, its read back and the ``ACTIVE`` read) with one wait state, and a write reaches the model's configuration from the second access cycle,
- the status poll reads ``STATUS`` at both ends every 1,000 master symbols and, in the window, ``MSE.SNR``, whose value is the model monitor's in the first access cycle.

It measures what the link testbench measures, with the same definitions (Link testbench, section Measurements), and also counts the margin flag's falls in data mode with the monitor's SNR at each fall, decision-error bursts, suspect beats received and clipped ADC samples.
It also prints an SNR of its own from the decision words, the mean square of the decided value (z less the slicer error) over that of the slicer error, in power and not rounded, and every figure again for each tenth of the window.
For the canceller it prints the echo return loss enhancement in bins of 250 symbols after each own phase step, the echo at the ADC over its rounding to an ADC word (the bound of the measurement), and at each master step in the window how far the coefficients move over the next 10,000 symbols against what the step taps added (S / 16), both against the coefficients' energy.
It also gives the share of the echo left that falls in the first 8 residuals after an own phase step, the echo return loss enhancement without those residuals, and the realigns and clipped ADC samples in the window, because a slave with its crystal 100 ppm off steps about every 78 symbols.
Every phase change in the log gives the step taps' energy in the same way.
The front end rate follows the active rate once the end has sent eight zero DAC words, which stands in for ``o_afe_rate`` and is not checked against the design.

``make model-link`` builds it with the C++ compiler alone and runs the cold start on loop 1 at 4 MBd.
``MODEL_LINK_ARGS`` passes plusargs: ``+loop``, ``+rate`` (a rate step, written and applied before training), ``+seed``, ``+ppm_master``, ``+ppm_slave``, ``+budget``, ``+settle``, ``+traffic``, ``+noise=0``, ``+trace=N`` and register overrides.
An override names a register or a field of ``sw/gdf_regs.h`` with its value, for example ``+cfg=CFG_EC_MU.MU_SHIFT_3=7`` at both ends or ``+cfg_master=CFG_TLOOP.DEAD_BAND=0``, and several are separated by commas.
Each is written after the role, before the link leaves phase 1.
``+beta=VALUE`` writes every entry of the beta table at both ends, and ``+beta_file=PATH`` writes the 16 entries of a generated table such as ``sw/beta_table_rate7.txt``.
``+late_master=N`` (or ``+late_slave=N``) holds that end in reset for N more symbols of the run's rate, and each end is configured as soon as it leaves reset, so the other end starts early with its own configuration.
With ``+steer_free=1`` a gain steering request at either end in the window fails the run, for runs in which the far-end level does not change.
Every run prints the steering requests of each end in the window and how many came within 2,000 symbols of an own phase step.
``+level_step=master`` (or ``slave``) raises the far-end signal at that end by 3 dB for the first half of the window and sets it back for the second, as the AGC step tests do.
``+impulse=master`` (or ``slave``) starts one impulse burst of the noise model at that end's input at the start of the window, ten burst lengths long as in ``link_impulse_long``, or ``+impulse_lengths=N`` lengths.
The burst model is then loaded without its schedule, so it draws no sample before the burst.
``+agc_step=master`` (or ``slave``) does the same with the PGA code reads of ``agc_step`` before the rise and before the return, so that the steps fall in the same cycles as in the link test.
``+burst=master`` (or ``slave``) runs the burst of ``impulse_case`` at that end after the settling: the ``IRQ_STATUS`` clear and the ``MSE`` read at that end, one burst of ten burst lengths (``+burst_lengths=N`` for N), and 2,000 symbols before the window.
With ``+traffic=5000`` the window is the link test's 5,000 symbols after the burst, and the run prints the beats marked suspect at both ends from the burst on and the SNR register at the window's end.
The burst model is then loaded without its schedule, as in the link testbench's impulse cases.
``+crossed=1`` negates the far-end path at both ends, as the crossed-pair link tests do.
``+reset_end=master`` (or ``slave``) hard resets that end ``+reset_into=N`` symbols (40,000 unless given) into the master's first phase 1 and configures it again, as ``link_reset_phase1_master`` does, or sends it a retrain command with ``+reset_kind=retrain``. The link-up times are then counted from that event.
``+master_p2_shift=N`` moves the master's ADC strobes N/128 UI later at its first phase 2, an offset the design does not know of, to try other start phases of its receive-alone stage.
``+silence=master`` (or ``slave``) silences that end after the window by a hard reset, or by a soft reset or a retrain command with ``+silence_kind=soft`` or ``retrain``, and runs 6,000 more symbols.
The far-end symbol of every beat formed at the other end is found from the lag at which that end's decisions in the window match the levels the far end sent, and the run fails unless every beat decoded from a symbol that was not sent arrives with ``tuser[0]``.
It prints how many decisions after the first such beat the monitor's silence detector rose, and where the first marked beat lies against the far end's last real symbol.
In every run the window also gives the silence detector's lowest fast over reference power while the far end is in data mode, and a rise of the detector there fails the run.
Every beat of the window is also compared with the level the far end sent at that lag, and a wrong beat without ``tuser[0]`` fails the run, with the symbols since the last clipped ADC sample printed for each.
``+dump=PREFIX`` writes ``PREFIX_master.txt`` and ``PREFIX_slave.txt`` with one line for every equalizer input of the window (``r``, the canceller's residual, the canceller's input less its exact echo part and the normalization shift) and one for every decision (``d``, the level, g and c[-1]).
``make model-link-fit`` runs the model link with it and fits the equalizer to each end's window (Channel, noise and receiver models, section Data-mode loss on the long loops).

Four switches exist in the model link alone and are never set in a bit-exact run.
``+echo_scale`` scales the hybrid's echo at both ends.
``+ideal_canceller=1`` (or ``master`` or ``slave``) hands the equalizer the canceller's input less its exact echo part instead of the residual, through the instance model's ``equalizer_input`` hook, while the canceller, the AGC and the monitor go on with the real residual.
The echo part is the echo alone rounded to an ADC word and run through its own copy of the front end model, so the ideal canceller leaves that rounding.
``+slave_flywheel_3a=1`` keeps the slave's timing loop in flywheel through phase 3A, through the instance model's ``timing_mode`` hook, so that the slave pulls back the drift of its phase 2 only in 3B and the master's dither stage sees a still far end.
``+miss_marker=master`` (or ``slave``) inverts, at that end's sequencer input alone, the bit that would complete the far end's first marker in phase 3B, so the end misses it.

With seed 1 and the link testbench's settings, the model link and the fast link harness (``link-fast-build``, ``+test=link_cold_start``) gave the same figures to the last printed digit and the same count of clock cycles, 12,613,754:

.. list-table::
   :header-rows: 1

   * - figure
     - master
     - slave
   * - link-up time, symbols from reset
     - 152,792
     - 152,738
   * - slicer SNR, dB
     - 30.12
     - 32.51
   * - echo return loss enhancement, dB
     - 28.0
     - 44.0
   * - sampling phase from the model's optimum and RMS jitter, 1/128 UI
     - -6.56 and 1.21
     - -5.10 and 0.37
   * - net phase steps in the window
     - 5
     - -639
   * - received beats marked suspect
     - 8,610
     - 0

After the link testbench started its corner cases from a copy of the cold start's process (Continuous integration notes), the two no longer run the same clock count: on the design of that round the model link gave 32.76 and 33.09 dB and 43.9 and 50.2 dB over 12,194,436 cycles, and ``link_cold_start`` in ``.ci/run`` gave 32.74 and 33.07 dB and 44.2 and 49.7 dB over 12,193,716.
The difference was not traced, so the model link's figures are taken as close to the RTL's, not equal.

The model link ran at 142,000 to 221,000 clock cycles a second (both ends together), 57 to 89 s for the run, where the fast link harness ran at 33,000 and took 378 s, on the same loaded machine.

Disturbances of g
-----------------

On the merged design three runs showed a g that was moved off its value and then came back slowly: the slave's block at 28.45 dB in the 500,000-symbol run with the crystals 100 ppm apart, the slave's retrain in ``link_agc_step_slave`` and the slave at 27.29 dB after the burst of ``link_impulse_long``.
We bisected them on the model link with the bit-exact model, building a scratch copy of the model once for each variant with the equalizer's merged changes reverted one at a time and all together.
The beta table was set back to its previous entries through register overrides (``+cfg=CFG_BETA_4=0xF8E`` and so on).

.. list-table::
   :header-rows: 1

   * - model
     - ``+level_step=slave +traffic=40000``
     - ``+ppm_master=50 +ppm_slave=-50 +traffic=500000``
   * - merged design
     - slave retrains on its margin (cause 5) at symbol 177,523
     - slave block 6 at 28.45 dB, 2,850 suspect beats
   * - without the FBF fraction bits, the FFE settling and the acquisition of g at gear 2
     - slave retrains at symbol 177,360
     - not run
   * - merged design, beta table before its regeneration
     - no retrain, 5,741 beats marked suspect
     - no block below 33.63 dB
   * - all three reverted, beta table before its regeneration
     - no retrain, 4,971 beats marked suspect (the design before the merge gave 4,971 as well)
     - not run

So none of the equalizer's merged changes is needed for either failure, and the only merged change that moved the level step case is the beta table, whose index 4 went from 0x0F8E to 0x0F00 when it was generated again with the acquisition of g at gear 2.
That case is marginal on either table.
After the 3 dB drop the slave's MSE stays near 26,000 for about 2,500 symbols while the monitor's release moves g, because loop 1's postcursors are as large as the cursor and a wrong g leaves a share of them in z.
With the old table the margin returned at symbol 177,700, about 200 symbols before the retrain of the new table's run.

A status trace every 20 symbols of the crystal-offset run (``+trace=20``) shows what moved g there.
At symbol 474,740 the AGC's gain steering asked for a higher g with no level change, no burst, no release and no PGA step before it, and 52 steered decisions took the slave's g from 9,026 to 9,987 (0.88 dB).
At gear 3 the sign-error step R(u, 10) is about 2^-19 of g a decision, so g was still at 9,378 seven thousand symbols later and the block fell to 28.45 dB.
With the old table the steer did not fire in this realization.
The steer's false trigger belongs to the gain control, and the slow return of g to the equalizer.

We therefore gave gear 3 a relative step of g of 2^-14 of itself a decision (Decision feedback equalizer, section Coefficient update).
The model link on it gave:

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``make model-link MODEL_LINK_ARGS="+ppm_master=50 +ppm_slave=-50 +traffic=500000"``
     - pass, master 33.72 dB with an RMS jitter of 0.52/128 UI and 50.1 dB of echo return loss enhancement, slave 33.79 dB and 51.3 dB, no block below 33.31 dB, no suspect beat (merged design: master 33.57 dB and 1.04/128 UI, slave 32.74 dB)
   * - ``+level_step=slave +traffic=40000``
     - no retrain, 5,458 beats marked suspect, the four blocks after the drop at 31.8 to 33.9 dB
   * - ``+impulse=slave +traffic=10000``
     - no retrain, 2,088 beats marked suspect, as on the merged design (2,083)

The level step run was made on a scratch model with the step fixed at 2^-14, which is the reset value of the branch.
A shift of 4 (2^-13) retrained the slave in the same level step run, so that case stays marginal until the gain steering stops acting on a noisy level estimate.
The trace of this 500,000-symbol run was not taken, so whether the steer fired in it is not known.
At seed 2 (``+seed=2``) the same run failed on the master's echo return loss enhancement alone (49.8 dB), with every block between 33.12 and 33.90 dB at the master and between 33.68 and 33.97 dB at the slave and an RMS jitter of 0.54/128 UI at the master. The merged design was not run at seed 2.
The model link's impulse case does not reproduce the RTL's 2,695 suspect beats, so it does not show the change on that failure.

On the RTL with the change, ``make test-link_cold_start LINK_BRANCHES="link_agc_step_slave link_impulse_long"`` gave:

.. list-table::
   :header-rows: 1

   * - test
     - result
     - merged design
   * - ``link_impulse_long``
     - pass, recovered in data mode, 2,112 beats marked suspect, SNR 33.50 dB before the burst and 33.25 dB after
     - fail, 2,695 suspect, 4,235 of 5,000 beats in order after the burst, 27.29 dB
   * - ``link_agc_step_slave``
     - fail, no retrain at either end, 6,115 beats marked suspect, 17,746 and 16,139 of the two 20,000-symbol halves in order at the slave, slave 19.34 dB over the window
     - fail, the slave retrains on the burst cause (6) about 3,000 symbols after the rise

Before the merge ``link_agc_step_slave`` held data mode with 5,126 beats marked suspect, so it no longer retrains but marks about 1,000 beats more.

The cold start of the same run (``link_cold_start``) held data mode with no suspect or wrong beat, but the master's slicer SNR fell to 33.26 dB (merged design 33.54 dB), below the model's 33.93 dB less 0.5 dB, with 48.7 dB of echo return loss enhancement (48.6 dB) and an RMS jitter of 0.83/128 UI.
The slave gave 33.67 dB and 50.7 dB.
The model link's cold start gives the same figures, and with the gear-3 shift overridden the master gave 33.47 dB at shift 6 and 33.44 dB at shift 7 (``+cfg=CFG_G_MU.MU_SHIFT_3=N``), with 0.69 and 0.86/128 UI, against 33.54 dB and 0.63/128 UI on the merged design.
These differences are within what one seed shows, and the reset shift was not changed on them.
With the crystals 100 ppm apart shift 7 also kept every block between 33.21 and 33.89 dB at the master and between 33.57 and 33.85 dB at the slave, with the master's RMS jitter at 0.56/128 UI but its echo return loss enhancement at 49.0 dB.
In the equalizer alone the change leaves loop 1 at 33.87 dB (``make dfe-channel DFE_CHANNEL_ARGS="--symbols 1000000 -- window=200000"``, as before) and costs loop5 in PAM-16 0.04 dB (44.99 against 45.03 dB, ``DFE_CHANNEL_ARGS="--loop loop5 --constellation 16 --symbols 400000 --pam2-gear3 30000 --data-gear2 0 -- window=100000"``).

The replays on the change: ``make test-replay_reset`` passed with 28,541,706 checks over 60,000 symbols, and ``make test-replay_retrain test-replay_slave REPLAY_BRANCHES=replay_slave`` passed both, the slave in data mode at symbol 142,164 (145,291 received symbols, 69,055,407 checks) and the retrain in data mode again at symbol 291,004 (294,131 received symbols, 139,795,240 checks).
``make test-replay_master`` passed with 61,762,652 checks over its 130,000 symbols, and ``make test-replay_master_loop5`` passed with 68,120,389 checks, the twin in data mode at symbol 140,236.

``make test-link_ppm_plus`` on the change gave the master 33.55 dB with 48.4 dB of echo return loss enhancement and an RMS jitter of 0.63/128 UI, and the slave 33.68 dB and 50.1 dB (merged design: 33.59 dB and 49.2 dB at the master, 50.4 dB at the slave), and it fails on the master's echo return loss enhancement alone, as before.
``make test-link_ppm_minus`` gave the master 33.33 dB, 47.9 dB and 0.86/128 UI and the slave 33.71 dB and 50.1 dB (merged design: 33.22 and 47.5 dB at the master, 33.76 and 50.0 dB at the slave), and it fails on the master's slicer SNR and echo return loss enhancement, as before.

Disturbances in data mode
-------------------------

On the merged design ``link_impulse_long`` marked 2,695 beats suspect and left the slave at 27.29 dB, where the model link's first impulse run gave about 2,088.
That run started its burst at the start of the window, before the interrupt clear and the ``MSE`` read that ``impulse_case`` makes, and counted over another window.
The burst and the background noise draw from one random stream an end, so a burst that starts a few cycles earlier meets other noise samples and is another realization.
``+burst=slave`` runs the link test's order of events, and so does ``+agc_step=slave`` for the level step.
The model link's level step was 1.4125 and is now the link testbench's 10^(3/20), so runs of ``+level_step`` made before give other figures.

.. list-table::
   :header-rows: 1

   * - figure
     - ``make test-link_cold_start LINK_BRANCHES="link_impulse_long link_agc_step_slave"``
     - ``make model-link``
   * - burst, beats marked suspect from the burst on
     - 2,695
     - 2,695 (``+burst=slave +traffic=5000``)
   * - burst, master beats in order at the slave over the 5,000 symbols after it
     - 4,235
     - 4,235 (765 of 5,000 marked)
   * - burst, slicer SNR of master and slave in that window
     - 32.87 and 27.29 dB
     - 32.87 and 27.29 dB
   * - burst, clock cycles of both ends
     - 7,703,030
     - 7,703,022, which ends with one more register read
   * - level step, retrain of the slave
     - burst cause (6) between symbols 177,000 and 178,000, the master following on loss of signal (4)
     - burst cause (6) at symbol 177,526, the master on loss of signal at 180,191 (``+agc_step=slave +traffic=40000``)

Every other figure of the burst run (echo return loss enhancement, sampling phase and jitter, phase steps, 2,427 clipped ADC samples at the slave) agreed to the last digit, so the RTL link and the model link are the same run and the failure belongs to the design as specified.
In the slave's trace (``+trace=50``) the burst starts at about symbol 153,500, the AGC steps the PGA code from 5 to 4 at about 154,000 inside the burst, and the gain release begins 500 decisions into it.
While released, g moves between 8,557 and 9,249 on the burst's errors (9,037 before), and the monitor's MSE reaches 65,535.
The burst flag falls at about 155,400, but the MSE average takes until 156,200 to fall under the margin threshold, so the margin flag, and with it the suspect mark, stays low for about 2,700 symbols after the burst started.
The decisions are good well before that, at 33.9 dB from the decision words in the first 500 symbols of the window, so the 27.29 dB is the monitor's MSE still decaying (21.25 dB at one of the five readings).
The PGA code returns to 5 at about 159,100.

The level step run agreed in the same way: slicer SNR 25.00 and 15.81 dB, 43.9 and 41.9 dB of echo return loss enhancement, and 4,879 clipped ADC samples at the slave on both, and the model link's 2,568 beats marked suspect in the first 4,000 symbols of the rise match the 2,568 beats that the RTL link skipped at realignment (17,432 of 20,000 in order).
In its trace (``+agc_step=slave +traffic=40000 +trace=50``) the rise at about symbol 153,500 clips the slave's ADC at PGA code 5, the MSE saturates and the monitor counts a burst, so g is released 500 decisions in, and the PGA code falls to 1.
At the return, 20,000 symbols later, the monitor again counts a burst and releases g.
The PGA code climbs only from 1 to 3 in the first 1,000 symbols and holds there, g climbs slowly, and the MSE stays near 30,000 (about 10 dB) for the 4,000 decisions of the burst limit, so the slave retrains on the burst cause at symbol 177,526.
The RTL link's PGA code reads give 5 before the rise and 1 at the return, as the model.

The replay of the slave through the same disturbances agreed with the bit-exact model in every cycle:

.. list-table::
   :header-rows: 1

   * - test
     - result
     - received symbols
     - checks
   * - ``replay_impulse_long``
     - pass, data mode at symbol 142,148, burst at symbol 152,147, 2,099 beats marked suspect, monitor SNR back to 33.75 dB about 3,400 symbols after the burst started, g 9,033 before and 9,010 after
     - 158,275
     - 75,256,959
   * - ``replay_agc_step_slave``
     - pass, no retrain, level raised at symbol 152,147 and set back at 172,147
     - 192,275
     - 91,495,390

The replay's own burst marked 2,099 beats, close to the 2,062 of the design before the merge, so how many beats a burst leaves suspect depends on the realization.
Only seed 1 was run.

On the harness with these options ``make test-replay_slave`` passed with 69,047,817 checks (data mode at symbol 142,148) and ``make test-replay_reset`` with 28,541,706.
``make model-link`` gave the merged design's cold start figures again (master 33.54 dB, 48.6 dB of echo return loss enhancement and 0.63/128 UI of RMS jitter, slave 33.84 dB).

Cases of the design review
--------------------------

Four open rows of the design review concern the activation or the gain steering over a whole cold start, so we ran them on the model link at seed 1 on this round's merged design.
The model follows the specification, and the replays above show the RTL equal to it in the runs they cover.

.. list-table::
   :header-rows: 1

   * - case
     - run
     - result
   * - slave started early at 0.5 MBd (R50)
     - ``make model-link MODEL_LINK_ARGS="+loop=loop4 +rate=7 +beta_file=sw/beta_table_rate7.txt +cfg=CFG_SEQ.MASTER_LOOP_GEAR=1 +traffic=20000 +late_master=20000 +trace=1000"``
     - The slave waits at PGA code 63 until the master sends, descends to code 33 within 2,000 symbols of the master's first signal, shows its margin about 18,000 symbols into the master's 60,000-symbol phase 1 and enters phase 2 1,524 symbols after the master. Data mode comes 139,844 symbols after the master's reset, within the 300,000 of the requirement, against 139,967 without the early start. Over its 20,000-symbol window the master gives 28.09 dB against the model's 29.59 dB, with 1,277 beats marked suspect and 6 margin dips, where the run without the early start gives 29.22 dB over its first 100,000 symbols of data mode
   * - slave's pull-back in 3A (R55)
     - ``make model-link MODEL_LINK_ARGS="+trace=1000"`` against the same with ``+slave_flywheel_3a=1``
     - The slave steps from -699 to -801 over 3A in both runs, which is its crystal offset, so the pull-back is at most one step on loop 1. The master's step taps are still zero when it leaves 3A in both runs (no dither step learns within the learning hold), so the pull-back cannot reach them at the reset values. Both runs reach data mode at 143,482 symbols, and the master's window gives 33.54 and 33.57 dB and 48.6 dB of echo return loss enhancement in both
   * - residual echo after a master step read as a level change (R60)
     - ``make model-link MODEL_LINK_ARGS="+settle=0 +traffic=100000 +steer_free=1"``, and the same with ``+loop=loop4 +rate=7 +beta_file=sw/beta_table_rate7.txt +cfg=CFG_SEQ.MASTER_LOOP_GEAR=1``
     - No steering request at either end over the first 100,000 symbols of data mode. On loop 1 the master steps twice and its echo return loss enhancement falls to 41.9 dB in the 250 symbols after a step. On loop4 at 0.5 MBd, where the far end lies furthest below the echo, the master steps once (data mode at 139,967 symbols)
   * - slave's margin near the end of the master's phase 1 (R68)
     - ``make model-link MODEL_LINK_ARGS="+late_slave=N +trace=1000 +traffic=10000"`` with N from 10,000 to 38,000
     - see below

The slave leaves phase 1 only once its receive-alone stage has settled, about 2,002 + H + B + 12,001 symbols after the master's signal appears (sequencer specification, section Cold-start budget), and on loop 1 that bound, not the margin age, decides the late starts.
The slave's margin flag is first seen about 22,000 symbols into its phase 1, some 14,000 symbols before its stage can settle, so its age is past ``los_time`` long before the master goes silent.

.. list-table::
   :header-rows: 1

   * - N (symbols)
     - slave's phase 1 before the master's ends
     - result
   * - 10,000 to 22,000
     - 50,000 to 38,000 symbols
     - the slave enters phase 2 2,618 symbols after the master, data mode 143,750 to 146,612 symbols after the master's reset
   * - 24,000 to 38,000
     - 36,000 to 22,000 symbols
     - the stage has not settled when the master goes silent, so the slave returns to WAIT and times out in phase 1 (cause 3) 100,000 symbols after it began, the master times out in phase 2, and the second activation reaches data mode 287,851 to 287,905 symbols after the master's reset, 12,000 symbols inside the budget

So at the reset values the margin-age windows of the design review case are never reached by a late start on loop 1, and no run placed a margin that first rises on the silent line.
The impulse case needs a burst at the slave right after the master goes silent, which the model link cannot inject, and it rests on the same margin rise.

Dither stage at shortened timers
--------------------------------

An earlier dither stage of eight steps, with its lead on the equalizer's error taken out of ``p3a_time``, stopped ``link_rate5_pam4`` in phase 3B with the master's echo-converged and margin flags low.
That design is not in the repository and its RTL was not run again, so we looked for the cause in the model link at rate step 5 (``+rate=5 +traffic=4000``, the rate's beta table and the halved timers written with ``+cfg``, as the cover run wrote them).

At halved timers the slave's timing is still settling while the master's equalizer and loop stay frozen through its 3A.
Over a dither stage of 33,000 symbols the master's MSE rose from 2,100 to 17,000 (trace every 2,000 symbols), and its margin flag came back only 17,000 symbols into 3B.
The slave waits in its 3B for the whole dither stage and the master's 3B, so a longer dither stage eats the slave's 3B limit from both ends.
With the reset timers at rate step 5 the master's MSE fell to between 340 and 530 once the lead had converged its canceller, stayed there through the steps, and its 3B took 443 symbols.

.. list-table::
   :header-rows: 1

   * - design and timers at rate step 5
     - data mode, symbols
     - slave's wait in 3B
     - slave's 3B limit
   * - four dither steps, every timer halved
     - 77,294
     - 14,366
     - 20,000
   * - eight steps at shift 1 with the lead inside ``p3a_time`` (emulated), every timer halved
     - 96,180
     - 25,193
     - 28,350
   * - lead of the learning hold and eight steps, every timer halved
     - 112,819
     - 49,891
     - 60,000
   * - the same with the dither interval and ``p3b_limit`` at reset
     - 126,869
     - 63,995
     - 120,000
   * - the same, reset timers
     - 171,450
     - 49,975
     - 120,000

The earlier design left the slave about 3,000 symbols in hand in the model link, which a slower return of the master's flags on the RTL would use up, and we take that as the cause of the stop.
The cover runs now keep the dither interval and ``p3b_limit`` at their reset values, so the learning windows keep their length and the slave can wait out the stage.
At rate step 2 with the timers at a third and PAM-8 (``link_rate2_third_pam8``'s setting) the model link reached data mode at 94,348 symbols with the slave 50,954 symbols in 3B.

On the RTL, ``make test-link_rate5_pam4`` with this dither stage and the dither fields at their reset values did not reach data mode.
The master entered 3B at about symbol 113,250 and retrained on a decision-error burst (cause 6) 4,000 symbols later, and the slave followed on the missed marker (cause 9).
The model link at the same settings entered 3B at 112,368 with the master's MSE at 15,000 (12.5 dB of SNR), which then fell to 1,946 within 8,000 symbols without a burst retrain, so the two runs differ in the burst detector's decision on an eye that is still closing.
Both point to the same cause, the master's frozen equalizer and loop through a dither stage of 49,680 symbols while the slave's timing still settles at the shortened timers.
The run was stopped at the retrain and not repeated with other settings.

Master's equalizer in the dither stage
--------------------------------------

The master's FFE, FBF and g now adapt at gear 3 through the dither stage, and its loop stays off apart from the dither steps (Sequencer specification, section Phases).
We compared the two designs on the model link at rate step 5 with the cover run's settings (``+rate=5 +traffic=4000``, the rate's beta table as ``CFG_BETA_n`` overrides and the halved timers written with ``+cfg``).

The quiet time was kept at its reset value in these runs.
With the quiet time halved to 2,048 the master retrained on loss of signal (cause 4) 2,049 symbols into its phase 2, while the slave entered its phase 2 only 2,822 symbols after the master fell silent, and the two ends then took turns timing out and reached no data mode in 300,000 symbols.
The restart rule needs the master's stage to leave its wait within ``quiet_time`` (Sequencer specification, section Restarts), which a halved quiet time does not give, so the link harness now keeps the quiet time at its reset value for every ``+timers`` divisor.

.. list-table::
   :header-rows: 1

   * - master's equalizer in the dither stage
     - master's MSE in the stage
     - master's 3B, symbols
     - data mode, symbols
     - step taps, dB of the coefficients' energy
   * - frozen
     - 1,242 at its lowest (symbol 74,250), 9,619 at symbol 110,250
     - 9,234
     - 123,616
     - -33.7
   * - adapting at gear 3
     - 15,857 at the start, 8 to 26 from symbol 80,250 on
     - 409
     - 114,791
     - -40.3

In both runs the slave entered its 3B at symbol 64,859 and the master its 3B at 114,382, and the master's net phase steps stayed at 24 to 25 through the stage.

The model link's cold start at the reset settings (``make model-link``) gave:

.. list-table::
   :header-rows: 1

   * - master's equalizer in the dither stage
     - master's slicer SNR, dB
     - master's echo return loss enhancement, dB
     - master's sampling phase, 1/128 UI
     - data mode, symbols
   * - frozen
     - 33.58
     - 50.8
     - -1.39
     - 176,465
   * - adapting at gear 3
     - 33.75
     - 51.9
     - -1.38
     - 176,465

On the RTL of this design (``make test-link_rate5_pam4``, ``make test-link_cold_start``, ``make test-link_ppm_plus``, ``make test-link_ppm_minus``):

.. list-table::
   :header-rows: 1

   * - test
     - verdict
     - master's slicer SNR, dB
     - master's echo return loss enhancement, dB
     - slave's echo return loss enhancement, dB
     - master's link-up, symbols
   * - ``link_rate5_pam4``
     - pass
     - 44.81
     - 50.1
     - 50.7
     - 114,883
   * - ``link_cold_start``
     - pass
     - 33.75
     - 51.9
     - 51.5
     - 176,465
   * - ``link_ppm_plus``
     - fail
     - 33.67
     - 51.1
     - 49.9
     - 176,674
   * - ``link_ppm_minus``
     - pass
     - 33.71
     - 50.1
     - 51.6
     - 176,778

The cold start gave the model link's figures, with the master's sampling phase at -1.38/128 UI.
``link_ppm_minus`` passes, with the master's sampling phase at -1.46/128 UI and 0.87/128 UI of jitter, where the design with the frozen equalizer failed on the master's slicer SNR and echo return loss enhancement.
``link_ppm_plus`` now fails on the slave's echo return loss enhancement, which was 51.4 dB on the design with the frozen equalizer.
The master's equalizer does not act on what the slave receives, so the change reaches the slave only through the timing of the activation, and the cause of the 1.5 dB was not traced.
