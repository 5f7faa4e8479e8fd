Known issues
============

This is the one list of what fails, misses a target or is not built.
A line that names a check in double back-quotes (for example ``test-link_cold_start``) lets that check fail without failing the run, and the run prints it as known.
Every other failure fails the run.

Failing checks
--------------

* ``test-link_cold_start`` fails. Both ends reach data mode in about 103,900 symbols. Over the data mode inside the 100,000-symbol window (about 15,000 symbols at the master and 18,000 at the slave), the master measures a slicer SNR of 24.4 dB, an echo return loss enhancement of 33.9 dB and an RMS jitter of 1.5/128 UI, and the slave 27.4 dB, 39.5 dB and 0.5/128 UI, against 33.9 dB within 0.5 dB and 50 dB. At about 130,000 symbols the master retrains on its margin (cause 5), and the slave delivers about 1,700 beats decoded from the silent line before its own loss of signal retrains it at about 132,000 symbols.
* ``test-link_reset_soft_slave`` fails. The soft reset of the slave at about 109,000 symbols is followed by a second session at about 209,000 (slave) and 211,000 symbols (master), but the master's first opening does not start at the first beat the slave accepted after its reset, as with ``test-link_pam8``.
* ``test-link_rate_change`` fails. The apply moves both front ends to 3 MBd while silent, but the link does not return to data mode within 300,000 symbols at 3 MBd. Every activation at 3 MBd reaches phase 3B with the master's echo-converged and margin flags low and ends in a retrain with the burst cause (6).
* ``test-link_crossed_pair`` fails for the same reason as the cold start. Both ends reach data mode at about 105,900 symbols with ``STATUS.RX_INVERT`` set, and the master retrains on its margin at about 130,000 symbols.
* ``test-link_crossed_pam8`` fails. Both ends reach data mode at about 106,500 symbols, then the master retrains on its margin (cause 5) at about 135,000 symbols, with a slicer SNR of 22.8 dB, an echo return loss enhancement of 30.3 dB and an RMS jitter of 1.8/128 UI at the master before it.
* ``test-link_crossed_pam16`` fails. Both ends reach data mode at about 106,500 symbols, and the master's first opening delivers 12 correct beats and then about 14 wrong beats without the suspect mark.
* ``test-link_ppm_plus`` fails for the same reason as the cold start. In the same setting the tracking run (``link_track`` of ``make link-targets``) reaches data mode at about 104,400 symbols and the master retrains on its margin at about 127,000 symbols, after a slicer SNR of 23.7 dB and an RMS jitter of 1.8/128 UI at the master.
* ``test-link_ppm_minus`` fails. Both ends reach data mode at about 104,200 symbols, and the master's first opening starts 96 beats after the first beat the slave accepted, as with ``test-link_pam8``.
* ``test-link_pam8`` fails. The first activation times out in phase 3B (cause 3) with the master's echo-converged and margin flags low, and the second reaches data mode at about 253,500 symbols. The master's receive port then opens 17 beats after the first beat the slave's transmit port accepted, so those 17 beats never arrive.
* ``test-link_pam16`` fails in the same way, with 37 beats of the slave lost at the master's first opening.
* ``test-link_pam32`` fails at once, because the loop model has no short loop (``loop5``) for PAM-32 at 4 MBd.
* ``test-link_crossed_pam32`` fails at once for the same reason.
* ``test-link_agc_step_master`` fails. The far-end signal at the master steps 3 dB up at about 114,000 symbols, and the master retrains about 2,000 symbols later with the burst cause (6). The larger signal gives slicer errors above the burst detector's threshold, and the freeze of every LMS during a burst keeps g from following the step.
* ``test-link_agc_step_slave`` fails in the same way, with the slave retraining on the burst cause at about 116,000 symbols.
* ``test-link_pam4`` fails for the same reason as the cold start, because the master retrains after about 26,000 of its 60,000 symbols of data.
* ``test-replay_retrain`` fails on its cycle watchdog. The design and the model agree at every cycle for 499,000 symbols, through the retrain, but the end under test does not reach data mode again against the model far end before the watchdog.
* ``test-regs_reset`` fails. ``SAT_COUNT[18]`` (SAT_EC_STEP) counts from the first cycles after a hard reset, in the quiet state with the ADC input at zero, although no unit uses the step taps yet. Its event is either undriven at the top level or driven by something other than a step tap saturation.
* ``coverage`` was last measured failing on the register file alone, at 76.9% of its lines and 83.0% of its branches. The register tests now reach 100% of both on their own (``make coverage-report`` after the five passing register tests), but a full ``make coverage`` has not been run since, so the line stays until one passes.
* ``mutant-m26`` survives (``gdf_dfe_ffe.sv``, reset value of ``rd_valid_r``). Its only reader is an accumulator that the first pass overwrites, so it looks equivalent, but no proof finished.
* ``mutant-m27`` survives (``gdf_dfe_fbf.sv``, reset value of the FBF saturation flag). The first residual clears the flag before any decision reads it, so it looks equivalent at the unit's ports, but no proof finished.
* ``coverage`` fails on the register file alone, at 76.9% of its lines and 83.0% of its branches, because only passing tests are merged and most of its registers are reached by the link tests alone. Every other unit is at 97% or more of its lines and branches (``make coverage``). It also fails on the cover points: no passing test retrains on margin or enters data mode at a rate step other than 0 or with a constellation other than PAM-4, and the 23 step-tap and dither bins wait for their design logic.

Missed targets
--------------

* Echo return loss enhancement at the master is about 22 dB at the start of data mode against the 50 dB target. This was estimated from residuals dumped in a build folder (the residual echo against the master's own transmit symbols), not by a make target. The canceller itself reaches 67 dB on the unit testbench (``make test-ec_converge``). A master phase step moves the echo sampling phase by 1/128 UI, about -37 dB of the echo, and the canceller needs 1,000 to 2,500 symbols to recover, while the 8-bit boost count covers 255.
* Steady-state slicer SNR on reference loop 1 is 24 to 29.5 dB against the double-precision model's 33.9 dB, so the 0.5 dB window is missed. The SNR on the other three reference loops was not measured.
* The mean sampling phase settled about 40 steps of 1/128 UI from the model's MMSE-optimal phase with crosstalk, against 2, with the earlier beta table made for background noise only. The link has not been run with the table of ``make beta-table``. RMS jitter over 500,000 symbols and the Mueller and Mueller drift were not measured, because the link does not hold data mode that long.
* Echo return loss enhancement over the first 3,000 symbols of data is 34.3 dB at the master and 41.5 dB at the slave against 50 dB, measured by the link harness from the canceller's input and residual (``make test-link_cold_start LINK_ARGS=+traffic=3000``). The canceller itself reaches 67 dB on the unit testbench (``make test-ec_converge``).
* The slicer SNR on reference loop 1 is 23.7 to 27.2 dB at the master and 25.6 to 28.9 dB at the slave over the first 2,000 to 19,000 symbols of data in the link tests, against the double-precision model's 33.9 dB, so the 0.5 dB window is missed. The SNR on the other three reference loops was not measured.
* The mean sampling phase is +40.9/128 UI (master) and +43.1/128 UI (slave) from the model's MMSE-optimal phase with crosstalk over the first 3,000 symbols of data, against 2, with an RMS jitter of 0.5 and 0.3/128 UI. The 500,000-symbol run (``make link-targets``) does not reach its window with equalizer-based tracking, because the link does not hold data mode that long.
* The Mueller and Mueller run of ``make link-targets`` (``link_track_mm``, crystals at +50 and -50 ppm) holds data mode for all 500,000 symbols with every beat in order, at a slicer SNR of 31.7 dB at both ends and an echo return loss enhancement of 40.9 dB (master) and 43.2 dB (slave). Its phase drifts toward the optimum without settling, from +35.4 to +12.4/128 UI at the master and from +39.6 to +22.4/128 UI at the slave between the first and the last tenth of the window (RMS about the mean 7.1 and 5.5/128 UI, drift included).
* The mutant table has 28 rows against 30, because the register file has no test of its own and its rows were not drawn.

Design weaknesses
-----------------

* A master phase step spoils echo cancellation for thousands of symbols unless the canceller's step taps compensate it, which they do only while ``mode.ec_step_en`` is set. A slave's echo path moves for a few symbols after each of its steps, and nothing compensates that.
* At the reset step shift of gear 3 (``mu_shift_3`` = 8) the canceller's rounding makes no update for residual errors below 128 line LSB. On the echo of reference loop 1 at 4 MBd that holds the echo return loss enhancement near 49 to 50 dB in the canceller testbench, and ``test-ec_step_taps`` therefore runs gear 3 at shift 7 (54.8 dB).
* The canceller places a master step by the rule that the front end moves every ADC strobe after the cycle of ``i_phase_ack``. The interface's front end section says only that a step moves every later strobe, so a front end that also moves the strobe of the acknowledge cycle makes the compensation one symbol late in some cases.
* A snapshot hold defers a master step's compensation to the first pass after the hold, so the echo error of the step stays in the residual for the length of the hold.
* Several cycle-level details are not yet in the specifications: ``ted_sel`` code 3.
* A transmit opening whose marker the far end does not find opens no receive direction there, so its beats are lost until both ends retrain on their phase timers. The far end takes the marker only in ``PHASE_3B``.
* The beats that one end sends after the far end's receive direction has closed are lost, because nothing tells the sender that the far end closed before its own loss-of-signal or retrain.
* The monitor's snapshot RAM now tiles two 512-word macros, and the layout and timing of ``gdf_mon`` in the physical design notes were taken with one.
* At 4 MBd the equalizer does not settle from its decision-directed start on any cable past 33 dB of loss at 2 MHz (0.4 mm past 900 m, 0.5 mm past 1,100 m), at the tracking phase or from the M&M lock, so beta table indices 6 to 15 hold the entry of index 5 and no measured value (see the beta table in the channel notes).
* A master phase step spoils echo cancellation for thousands of symbols, and a slave's echo path moves for a few symbols after each of its steps. Correction taps that learn the echo change per step are not built.
* Beats that one end's transmit port accepts before the far end's receive port opens are never delivered (``test-link_pam8``, ``test-link_pam16``), against the stream specification's rule that a receive opening starts at the far end's first data symbol. The specification gives no bound for the beats a session loses at its end, so the link scoreboard uses its own (192 beats besides those accepted after the receiving end closed).
* After the far end retrains and goes quiet, the receiving end delivers beats decoded from the silent line without the suspect mark until its monitor sees the silence (a PAM-4 stream of alternating 1 and 0 at the slave after the master's retrain in ``test-link_cold_start`` and ``test-link_agc_step_master``). The stream specification allows this, and the scoreboard counts these beats without checking them, but software receives them as data.
* A step of the far-end level in data mode reads as a decision-error burst, and the burst freeze holds g at its old value, so the burst does not end and the link retrains (``test-link_agc_step_master``).
* ``margin_mse`` is one threshold for every constellation, so software must change it with the constellation.
* The burst detector's large-error threshold (8 levels) cannot fire in PAM-16, whose half spacing is 2 levels.
* The receive stream delays beats by 64 decisions, so a burst window above 64 is marked for its last 64 decisions only.
* Synthesis reports that an unknown value can reach ``o_sym_level`` of ``gdf_tx`` and from there the echo canceller's lanes. Inside ``gdf_tx`` the equivalence check covers it, and the path between units is not checked.
* The monitor's SNR reads 217 for a few cycles after a reset before it settles, and the specification does not define it there.
* Several cycle-level details are not yet in the specifications: the cycle at which ``cfg.agc`` fields are read, the leak counter of the canceller at a zero interval, and the cycle of ``o_sat_dac``.
* The model's package reader cannot read typed constants such as ``SCR_TAPS``, so the scrambler test takes the taps from the specification.
* The check that two ready ends both switch (formal ``seq_pair``) is bounded, to 48 cycles, and runs with a stand-in detector at one symbol of latency and a ready count of at most 2. The bounds for the real detector follow from the argument in the sequencer specification, and the test ``seq_pair`` measured them in one run.
* The same check assumes that no detector reports the ready word or the marker before phase 3B unless the far end sends it. If noise completed a 32-bit run of the ready word while an end was still in 3A, that end could send its marker before the far end reaches 3B, the far end would miss it, and 3B would time out.
* A slave must settle in phase 1 before the master goes silent, or its stage returns to WAIT and phase 1 times out. The sequencer does not bound the beta ramp, so a ramp more than about 10,000 symbols longer than the budget in the sequencer specification retrains.
* The sequencer has no path for loops on which the sign-LMS equalizer cannot follow the phase to the tracking point (on loop3 and loop4 the optimum lies 0.8 and 1.2 UI before the M&M lock). The walk of a tabled number of steps that the plan names is neither specified nor built.
* An odd ``CFG_DITHER.STEPS`` leaves the master one step from where the dither started. Nothing enforces an even count.
* Between the master going silent and the slave's loss-of-signal flag (``los_time`` symbols) the slave's equalizer adapts on noise and its tracking loop follows c[-1] + beta.

Not built or not run
--------------------

* The test plan has no cover points, so coverage reports lines and branches only.
* After the receive-alone handover only ``test-link_cold_start`` was run on the link. The other link tests, the replays and ``make coverage`` and ``make mutants`` were not run again.
* No formal cover run reaches the end of the ready exchange in ``seq_pair``. That the check can fail is shown by the planted fault of design review R18 instead.
* No formal cover reaches phase 4 or the first received beat.
* No layout of the whole block, no equivalence check of the whole block, no LVS and no full sign-off DRC (see the physical design notes).
* The synthesized netlist runs only the reset test, not a top-level functional test.
* The SNR, echo and phase targets on reference loops 2 to 4 and the rate change between 4 and 3 MBd with a settled link were not reached, because the link does not hold data mode.
* The step-tap and dither cover points wait for their design logic: the sequencer does not set ``mode.ec_step_en`` or ``mode.tloop_dither``, and sets ``mode.atten_from_g`` from phase 3A only, the canceller has no ``i_step_dir`` input or step-tap saturation output, the timing loop has no ``o_dither_done`` output, and the monitor's snapshot does not read the step taps. Their 23 bins are listed as waiting in ``dv/coverage/exclusions.tsv`` and count as missed.
* No layout of the whole block, no equivalence check of the whole block, no LVS and no full sign-off DRC (see the physical design notes).
* The SNR, echo and phase targets on reference loops 2 to 4, the AGC step in tracking and the rate change between 4 and 3 MBd with a settled link were not reached, because the link does not hold data mode.
