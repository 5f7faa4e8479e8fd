Known issues
============

This is the one list of what fails, misses a target or is not built.
A line that names a check in double back-quotes (for example ``test-link_cold_start``) lets that check fail without failing the run, and the run prints it as known.
Every other failure fails the run.
The figures below are from ``.ci/run`` on a fresh clone unless the line names another target.

Failing checks
--------------

The link figures below were taken before the master's canceller was set to adapt on the equalizer's error in the dither stage of 3A.
On the model link (``make model-link``, seed 1) that change takes the cold start to data mode at 144,218 symbols, the master's slicer SNR to 32.20 dB and its echo return loss enhancement to 41.4 dB with no suspect beat and no margin dip, and with the crystals at +50 and -50 ppm data mode holds for the whole window with no retrain (master 32.23 dB and 40.5 dB, slave 32.51 dB and 44.0 dB).
The link tests of the design were not run again after it.

* ``test-link_cold_start`` fails on its targets alone (harness without coverage, after the dither stage moved to the equalizer's error). Both ends reach data mode at about 144,200 symbols and hold it for the whole window with no retrain, no suspect beat and no wrong beat, but over 100,000 symbols the slicer SNR is 32.27 dB at the master and 32.65 dB at the slave against the model's 33.93 dB within 0.5 dB, and the echo return loss enhancement is 41.3 dB at the master and 43.8 dB at the slave against 50 dB. Before that change the master marked 12,702 of the slave's beats suspect.
* ``test-link_pam4`` fails because the master marks beats suspect in the same way: 41,390 of the slave's beats arrive unmarked over 50,000 symbols.
* ``test-link_crossed_pair`` fails in the same way: 16,188 of the slave's beats arrive unmarked over 20,000 symbols. The crossed pair itself trains, with ``STATUS.RX_INVERT`` set at both ends.
* ``test-link_ppm_plus`` fails on its targets alone (harness without coverage, after the dither stage moved to the equalizer's error). With the crystals at +50 and -50 ppm both ends reach data mode at about 144,150 symbols and hold it for the whole window with no retrain, no suspect beat and no wrong beat, but the slicer SNR is 32.09 dB at the master and 32.65 dB at the slave, and the echo return loss enhancement 40.6 dB and 43.8 dB. Before that change the master stepped about 3,000 symbols into data mode, its slicer SNR fell from 29 to 17.5 dB for longer than the margin time, and it retrained on its margin at about 160,000 symbols.
* ``test-link_ppm_minus`` fails on its targets alone in the same way. Both ends reach data mode at about 144,250 symbols and hold it with no retrain, no suspect beat and no wrong beat, and the slicer SNR is 32.03 dB at the master and 32.56 dB at the slave, the echo return loss enhancement 40.5 dB and 43.5 dB. Before the change the master retrained on its margin at about 162,000 symbols.
* ``test-link_reset_soft_master`` fails. After the soft reset of the master in data mode both ends retrain and return to data mode 151,909 symbols after the reset. The run then fails because the scoreboard finds no alignment of the slave-to-master stream with the sent beats within a skip of 3,010 beats after the return. Before the reset the master's step in data mode leaves only 3,909 of the slave's 5,000 beats in order. The second phase 2 no longer times out: the slave's second acquisition starts where its eye does not open, and its frequency estimate now stops at the 200 ppm bound and comes back when the eye opens, where before it ran to 1,950 ppm and the master could not follow the slave's phase 2 pattern.
* ``test-link_agc_step_master`` fails. The 3 dB step of the far-end level in data mode retrains the master with the burst cause (6) at about 165,000 symbols, because the larger slicer errors read as a decision-error burst and the burst freeze holds g at its old value.
* ``test-link_agc_step_slave`` fails in the same way at the slave.
* ``mutant-m31`` survives (``gdf_agc_norm.sv``, reset value of ``s1_valid_r``). The one spurious sample it makes after a reset carries a zero magnitude into a power average that is zero after reset, so it looks equivalent, but no proof was written.
* ``coverage`` fails on the test plan's cover points alone. Every unit is at 96.6% or more of its lines and branches (99.3% and 98.9% in all over 52 passing tests), but the cover points miss bins that no passing test reaches (31 of the 32 bins of constellation by rate, because every CI test runs PAM-4 at 4 MBd, and the margin retrain cause), and four step-tap and dither bins wait in ``dv/coverage/exclusions.tsv`` for cover code on nets that now exist (``i_step_dir`` in both directions, ``o_dither_done`` and the step-tap saturation).

Missed targets
--------------

* Slicer SNR on reference loop 1 at 4 MBd: master 30.27 dB and slave 32.52 dB over 100,000 symbols of data against the model's 33.93 dB within 0.5 dB (``make test-link_cold_start``). An earlier run of the same design with the harness of the previous link tests measured 32.0 and 32.5 dB. The SNR on loops 2 to 5 was not measured, because the link harness cannot yet set a loop's own rate.
* Echo return loss enhancement in the link: 28.1 dB at the master and 43.9 dB at the slave against 50 dB (``make test-link_cold_start``). On the canceller's own testbench the step taps hold 52.9 to 55.2 dB after every master step, but only with gear 3 at shift 7 (``make test-ec_step_taps``). At the reset shift of 8 the canceller's rounding makes no update for errors below 128 line LSB.
* Mean sampling phase against the model's MMSE-optimal phase on loop 1: -6.88/128 UI at the master and -5.00/128 UI at the slave over 100,000 symbols, against 2/128 over 500,000 symbols, with an RMS jitter of 1.52 and 0.31/128 UI. The 500,000-symbol run of ``make link-targets`` was not run on this design.
* The Mueller and Mueller drift printed by ``make link-targets`` was last measured before the receive-alone handover (-23.0 and -17.2/128 UI over 500,000 symbols).
* Whole block synthesis with the step taps (``make synth``): 183,715 cells, and the synthesis tool's estimate of the layout misses the 10.42 ns clock by 1.19 ns (worst slack -2.86 ns by ideal clocks) on the path from the last coefficient slot of a canceller lane through its shift-add product to ``o_product``. The layout of ``gdf_ec`` alone met both corners with 1.137 ns of setup slack at the slow corner after the flow's repair, so the product stage was not split in this round. Splitting it moves the canceller's residual by a clock, which the specification, the model and the sum stage must follow.
* The CI run takes 2,520 s for ``make ci`` on this 8-core machine against the half hour it aims at.

Design weaknesses
-----------------

* The slave's flywheel in phase 2 runs on the frequency estimate held at the handover. The handover waits for the estimate to hold within 4 ppm over 2,048 symbols, which stops only an unfinished pull-in, and at gear 2 the M&M integrator wanders by about +-1.5 ppm, so the flywheel can drift up to 8 steps over a 41,000-symbol phase 2, and the slave's pull-back in 3A moves the master's received phase by as much (design review R23). Tighter bands were never met on loop 1 and pushed the travel into gear 3. A lower-noise estimate (the mean of the integrator over a window, loaded at the handover) is not built.
* The master's loop is proportional only, so the slave's flywheel error leaves it offset by that error over its gain, 2 steps at 1.5 ppm against a dead band of 1.5 steps (design review R24).
* The slave's integrator runs again at gear 3 from 3A and takes about 50,000 symbols to settle, so the slave's phase, and with it the master's received phase, moves by about one step in 3A, 3B and early data mode.
* An AGC index move in tracking ramps beta with the slave's integrator running, which overshoots by about a quarter step (R27). A decision-error burst during a beta ramp lets the proportional path move the phase without feedback (R29). The beta index can move during the travel, because g changes with the sampling phase (R30).
* A step of the far-end level in data mode reads as a decision-error burst, and the burst freeze holds g at its old value, so the burst does not end and the link retrains.
* The canceller places a master step by the rule that the front end moves every ADC strobe after the cycle of ``i_phase_ack``. The interface's front end section says only that a step moves every later strobe, so a front end that also moves the strobe of the acknowledge cycle makes the compensation one symbol late in some cases.
* A snapshot hold defers a master step's compensation to the first pass after the hold.
* Nothing compensates a slave's own steps. The loop model puts their echo error at -37 to -39 dB of the echo for four symbols after each step, about -52 dB on average at 100 ppm (canceller specification, step taps).
* A transmit opening whose marker the far end does not find opens no receive direction there, so its beats are lost until both ends retrain on their phase timers. The far end takes the marker only in ``PHASE_3B``.
* The beats that one end sends after the far end's receive direction has closed are lost, because nothing tells the sender that the far end closed first, and after the far end goes quiet the receiving end delivers beats decoded from the silent line without the suspect mark until its monitor sees the silence.
* At 4 MBd the equalizer does not settle from its decision-directed start on any cable past 33 dB of loss at 2 MHz (0.4 mm past 900 m, 0.5 mm past 1,100 m), so beta table indices 6 to 15 hold the entry of index 5 and no measured value. The table holds for 4 MBd only, and loops 2 to 4 run at lower rates.
* The sequencer has no walk for loops on which the sign-LMS equalizer cannot follow the phase to the tracking point, and it does not bound the beta ramp, so a slave whose ramp runs more than about 10,000 symbols past the budget returns to WAIT and phase 1 times out.
* Between the master going silent and the slave's loss-of-signal flag the slave's equalizer adapts on noise.
* The check that two ready ends both switch (formal ``seq_pair``) is bounded to 48 cycles with a stand-in detector, and it assumes that no detector reports the ready word or the marker before phase 3B unless the far end sends it.
* The netlist replay (``make gate-replay``) took a different path from the RTL replay, because the harness's front end model reads the block's outputs before the first reset edge.

Not built or not run
--------------------

* The netlist replay ran on the netlist before the step taps and the receive-alone handover.
* No layout of the whole block, no equivalence check of the whole block, no LVS and no full sign-off DRC (see the physical design notes). The monitor's layout was taken with one snapshot macro, and it now has two.
* The reference loops 2 to 4 at their own rates, their SNR, echo and phase targets, and the constellation tests of ``make link-extended`` were not run on this design.
