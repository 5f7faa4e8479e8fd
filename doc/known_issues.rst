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
* ``test-regs_reset`` fails. ``SAT_COUNT[18]`` (SAT_EC_STEP) counts from the first cycles after a hard reset, in the quiet state with the ADC input at zero, although no unit uses the step taps yet. Its event is either undriven at the top level or driven by something other than a step tap saturation.
* ``coverage`` was last measured failing on the register file alone, at 76.9% of its lines and 83.0% of its branches. The register tests now reach 100% of both on their own (``make coverage-report`` after the five passing register tests), but a full ``make coverage`` has not been run since, so the line stays until one passes.

Missed targets
--------------

* Echo return loss enhancement at the master is about 22 dB at the start of data mode against the 50 dB target. This was estimated from residuals dumped in a build folder (the residual echo against the master's own transmit symbols), not by a make target. The canceller itself reaches 67 dB on the unit testbench (``make test-ec_converge``). A master phase step moves the echo sampling phase by 1/128 UI, about -37 dB of the echo, and the canceller needs 1,000 to 2,500 symbols to recover, while the 8-bit boost count covers 255.
* Steady-state slicer SNR on reference loop 1 is 24 to 29.5 dB against the double-precision model's 33.9 dB, so the 0.5 dB window is missed. The SNR on the other three reference loops was not measured.
* The mean sampling phase settled about 40 steps of 1/128 UI from the model's MMSE-optimal phase with crosstalk, against 2, with the earlier beta table made for background noise only. The link has not been run with the table of ``make beta-table``. RMS jitter over 500,000 symbols and the Mueller and Mueller drift were not measured, because the link does not hold data mode that long.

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

Not built or not run
--------------------

* The test plan has no cover points, so coverage reports lines and branches only.
* No formal cover reaches phase 4 or the first received beat.
* No layout of the whole block, no equivalence check of the whole block, no LVS and no full sign-off DRC (see the physical design notes).
* The synthesized netlist runs only the reset test, not a top-level functional test.
* The SNR, echo and phase targets on reference loops 2 to 4, the AGC step in tracking and the rate change between 4 and 3 MBd with a settled link were not reached, because the link does not hold data mode.
