Known issues
============

This is the one list of what fails, misses a target or is not built.
A line that names a check in double back-quotes (for example ``test-link_cold_start``) lets that check fail without failing the run, and the run prints it as known.
Every other failure fails the run.

Failing checks
--------------

* ``test-link_cold_start`` fails. Both ends reach data mode in about 104,000 symbols and pass data without unmarked errors for about 26,000 symbols, then the master's slicer SNR falls from 28 to 24 dB and its margin monitor retrains the link. The master's timing loop keeps stepping in tracking, because the beta table entry and the c[-1] the equalizer reaches at that phase differ, and each step costs echo cancellation (see the echo item below).
* ``test-link_reset_hard_master`` fails for the same reason, before the reset under traffic is reached with a settled link.
* ``test-link_reset_hard_slave`` fails for the same reason.
* ``test-link_reset_soft_master`` fails for the same reason.
* ``test-link_reset_soft_slave`` fails for the same reason.
* ``test-link_rx_backpressure`` fails. Besides the retrain above, both ends retrained during the 2,000-symbol sink stall in an earlier run, so the line did not keep running under receive backpressure.
* ``test-link_rate_change`` fails for the same reason as the cold start, before the apply.
* ``test-link_crossed_pair`` fails. With PAM-16 it delivered 9 wrong beats without the suspect mark and then a constant value. Not run again with PAM-4.
* ``test-link_impulse_burst`` fails for the same reason as the cold start.
* ``test-link_ppm_plus`` fails for the same reason as the cold start, after reaching data mode at about 111,700 symbols.
* ``test-link_ppm_minus`` fails for the same reason as the cold start.
* ``test-replay_retrain`` fails on its cycle watchdog. The design and the model agree at every cycle for 499,000 symbols, through the retrain, but the end under test does not reach data mode again against the model far end before the watchdog.
* ``mutant-m26`` survives (``gdf_dfe_ffe.sv``, reset value of ``rd_valid_r``). Its only reader is an accumulator that the first pass overwrites, so it looks equivalent, but no proof finished.
* ``mutant-m27`` survives (``gdf_dfe_fbf.sv``, reset value of the FBF saturation flag). The first residual clears the flag before any decision reads it, so it looks equivalent at the unit's ports, but no proof finished.
* ``coverage`` fails on the register file alone, at 76.9% of its lines and 83.0% of its branches, because only passing tests are merged and most of its registers are reached by the link tests alone. Every other unit is at 97% or more of its lines and branches (``make coverage``). It also fails on the cover points: no passing test retrains on margin or enters data mode at a rate step other than 0 or with a constellation other than PAM-4, and the 23 step-tap and dither bins wait for their design logic.

Missed targets
--------------

* Echo return loss enhancement at the master is about 22 dB at the start of data mode against the 50 dB target. This was estimated from residuals dumped in a build folder (the residual echo against the master's own transmit symbols), not by a make target. The canceller itself reaches 67 dB on the unit testbench (``make test-ec_converge``). A master phase step moves the echo sampling phase by 1/128 UI, about -37 dB of the echo, and the canceller needs 1,000 to 2,500 symbols to recover, while the 8-bit boost count covers 255.
* Steady-state slicer SNR on reference loop 1 is 24 to 29.5 dB against the double-precision model's 33.9 dB, so the 0.5 dB window is missed. The SNR on the other three reference loops was not measured.
* The mean sampling phase settles about 40 steps of 1/128 UI from the model's MMSE-optimal phase with crosstalk, against 2, because the beta table was made for background noise only. RMS jitter over 500,000 symbols and the Mueller and Mueller drift were not measured, because the link does not hold data mode that long.
* The mutant table has 28 rows against 30, because the register file has no test of its own and its rows were not drawn.

Design weaknesses
-----------------

* A master phase step spoils echo cancellation for thousands of symbols, and a slave's echo path moves for a few symbols after each of its steps. Correction taps that learn the echo change per step are not built.
* Beats that one end's transmit port accepts before the far end enters data mode are never delivered. In one run the slave entered data mode 5,100 symbols before the master and lost the beats it accepted in that gap. The specification does not yet say which beats of a session start arrive, and the link scoreboard skips any number of sent beats at a session start.
* ``margin_mse`` is one threshold for every constellation, so software must change it with the constellation.
* The burst detector's large-error threshold (8 levels) cannot fire in PAM-16, whose half spacing is 2 levels.
* The receive stream delays beats by 64 decisions, so a burst window above 64 is marked for its last 64 decisions only.
* Synthesis reports that an unknown value can reach ``o_sym_level`` of ``gdf_tx`` and from there the echo canceller's lanes. Inside ``gdf_tx`` the equivalence check covers it, and the path between units is not checked.
* The monitor's SNR reads 217 for a few cycles after a reset before it settles, and the specification does not define it there.
* Several cycle-level details are not yet in the specifications: the cycle at which ``cfg.agc`` fields are read, the leak counter of the canceller at a zero interval, ``ted_sel`` code 3, and the cycle of ``o_sat_dac``.
* The model's package reader cannot read typed constants such as ``SCR_TAPS``, so the scrambler test takes the taps from the specification.

Not built or not run
--------------------

* The step-tap and dither cover points wait for their design logic: the sequencer does not set ``mode.ec_step_en`` or ``mode.tloop_dither``, and sets ``mode.atten_from_g`` from phase 3A only, the canceller has no ``i_step_dir`` input or step-tap saturation output, the timing loop has no ``o_dither_done`` output, and the monitor's snapshot does not read the step taps. Their 23 bins are listed as waiting in ``dv/coverage/exclusions.tsv`` and count as missed.
* No layout of the whole block, no equivalence check of the whole block, no LVS and no full sign-off DRC (see the physical design notes).
* The SNR, echo and phase targets on reference loops 2 to 4, the AGC step in tracking and the rate change between 4 and 3 MBd with a settled link were not reached, because the link does not hold data mode.
