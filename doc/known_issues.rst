Known issues
============

This is the one list of what fails, misses a target or is not built.
A line that names a check in double back-quotes (for example ``test-link_cold_start``) lets that check fail without failing the run, and the run prints it as known.
Every other failure fails the run.
The figures below are from ``.ci/run`` on a fresh clone unless the line names another target.

Failing checks
--------------

* ``test-link_cold_start`` fails on its targets alone. With this round's canceller both ends reach data mode at about 152,000 symbols and hold it with no retrain, no wrong beat and no suspect beat (110,640 and 110,563 beats), but the slicer SNR is 32.44 dB at the master and 32.73 dB at the slave against the model's 33.93 dB within 0.5 dB, and the echo return loss enhancement is 44.5 dB at the master and 50.0 dB at the slave, where the slave's figure rounds up to the target and the check fails. Before this round both ends reached data mode at about 152,800 symbols and held it for the whole window with no retrain and no wrong beat, but over 100,000 symbols the slicer SNR was 30.12 dB at the master and 32.51 dB at the slave against the model's 33.93 dB within 0.5 dB, the echo return loss enhancement was 28.0 dB at the master and 44.0 dB at the slave against 50 dB, and the master marked 8,610 of the slave's beats suspect in steady traffic, because its margin flag drops from time to time. In the two-end model with the canceller of this round and its reset values (residual one clock later, leakage rounded toward zero, settling in data mode, step tap learning off) both ends hold data mode on seeds 1, 2 and 3 with no margin dip and no suspect beat, at a slicer SNR of 32.44, 32.48 and 32.58 dB at the master and 32.73, 32.69 and 32.67 dB at the slave. With learning on and settling off, the master retrained on its margin at about 158,000 symbols on seed 1 and 164,000 on seed 3.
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
* ``test-link_margin`` fails on its traffic check after the retrain. The slave retrains with the margin cause (5) 4,000 symbols (``CFG_MARGIN_TIME``) after its margin threshold is set to half its MSE, the master follows on loss of signal, and both return to data mode 158,561 symbols after the threshold moved. The master's second training, however, ends with a slicer SNR of 22.95 dB and an echo return loss enhancement of 20.2 dB over the first 5,000 symbols of data, below the 24 dB that its margin threshold stands for, so it marks most of the slave's beats suspect and only 1,338 arrive unmarked and in order. Its first training in the same run reached data mode at symbol 152,792, as in ``test-link_cold_start``, and after the slave's hard reset in ``test-link_reset_hard_slave`` its second training gives 30.20 dB and 31.6 dB over the same window, so the loss belongs to this path and was not traced further. The coverage report leaves the failing test out, so the margin cause bin that it reaches still counts as missed.
* ``test-ec_data_mode`` fails on all seven of its windows after a master step. With settling on, the canceller reaches 50.8 dB on the DFE error of loop 1 at the reference noise, but every master step restarts the settling, and the 4,096 symbols after each step at gear 3 give 41.2 to 43.3 dB. Reaching 50 dB there needs step taps that carry the step and fraction bits below the coefficient LSB so that settling can run through steps.
* ``mutant-m31`` survives (``gdf_agc_norm.sv``, reset value of ``s1_valid_r``). The one spurious sample it makes after a reset carries a zero magnitude into a power average that is zero after reset, so it looks equivalent, but no proof was written.
* ``coverage`` fails on the test plan's cover points alone. Every unit is at 96.6% or more of its lines and branches (99.3% and 98.9% in all over 52 passing tests), but no passing CI test reaches 30 of the 32 bins of constellation by rate, with 6 of the 8 rate bins and 3 of the 4 constellation bins (see the item on constellations below), or the margin retrain cause, which only the failing ``link_margin`` reaches.
* ``test-link_agc_step_master`` fails on the 3 dB drop of the far-end level. The monitor now releases g from the burst freeze, and the master follows the 3 dB rise, but after the drop most PAM-4 decisions are wrong while the FBF still cancels the postcursors at the old scale, so the released g does not find its way back and the master retrains on its margin (cause 5). In the RTL run the rise moved the PGA code from 5 to 1 and g from 2.25 to 1.60 within about 1,500 symbols, and the MSE was back under the margin threshold about 3,500 symbols after the rise. After the drop g moved the wrong way (1.57 to 1.17 over 3,000 symbols) and the master retrained about 4,000 symbols after it. The model link (``make model-link`` with ``+traffic=40000 +far_gain_master=1.4125``) shows the same.
* ``test-link_agc_step_slave`` fails in the same way at the slave. The rise moved the PGA code from 4 to 2 and g from 2.20 to 1.57, with the MSE back under the margin threshold within about 2,000 symbols, and after the drop g fell from 1.56 to 1.05 and the slave retrained about 4,000 symbols later.
* ``mutant-m31`` survives (``gdf_agc_norm.sv``, reset value of ``s1_valid_r``). The one spurious sample it makes after a reset carries a zero magnitude into a power average that is zero after reset, so it is equivalent from every reset, but eqy has not proved it. The equivalence holds only in states reachable from a reset, while eqy's partitions give unmatched registers arbitrary start values, so every register of the unit has to sit in one partition started from zero, and abc pdr on that partition (about 1,100 flops with the partial squares) did not finish within 45 minutes on the shared machine. No test can kill it, because the ports never differ.
* ``coverage`` fails on the test plan's cover points alone. Every unit is at 96.6% or more of its lines and branches (99.3% and 98.9% in all over 52 passing tests), but the cover points miss bins that no passing test reaches (31 of the 32 bins of constellation by rate, because every CI test runs PAM-4 at 4 MBd, and the margin retrain cause), and four step-tap and dither bins wait in ``dv/coverage/exclusions.tsv`` for cover code on nets that now exist (``i_step_dir`` in both directions, ``o_dither_done`` and the step-tap saturation).

Missed targets
--------------

* Slicer SNR on reference loop 1 at 4 MBd: master 30.12 dB and slave 32.51 dB over 100,000 symbols of data against the model's 33.93 dB within 0.5 dB (``make test-link_cold_start``). An earlier run of the same design with the harness of the previous link tests measured 32.0 and 32.5 dB.
* Cold start on loops 2 to 4 at their own rates, run on the model link (``make model-link``) with each rate's beta table and a budget of 450,000 symbols. The slave now leaves the quiet state on every loop, but only loop4 reaches data mode, and no loop meets its SNR and echo targets.

  .. list-table::
     :header-rows: 1

     * - loop, rate
       - data mode
       - slicer SNR, master and slave (model)
       - echo return loss enhancement
       - phase from the model's optimum
     * - loop2, 2 MBd
       - none in 450,000 symbols (master's phase 2 times out at 144,099, slave's phase 3B at 318,178)
       - not measured (27.84 dB)
       - not measured
       - not measured
     * - loop3, 1 MBd
       - none in 450,000 symbols (master's phase 2 times out in each of three activations)
       - not measured
       - not measured
       - not measured
     * - loop4, 0.5 MBd
       - 147,761 symbols, then a margin retrain of the master (cause 5) at 199,258
       - 23.96 and 27.11 dB over the 42 and 43 readings before the retrain (28.89 dB)
       - 41.4 and 52.3 dB
       - -15.15 and -9.07/128 UI, RMS jitter 0.37 and 0.33/128 UI
* Cold start on loops 2 to 4 at their own rates (``make link-loops``): no end reaches data mode within 300,000 symbols on loop2 at 2 MBd or loop3 at 1 MBd, and the first 150,000 symbols of loop4 at 0.5 MBd show the same timeouts, so the cold start, SNR and echo targets of these loops are missed with no figure. The slave's AGC stops at PGA code 63 in the quiet state and loss of signal never clears (see the loss-of-signal item of the design weaknesses). The gated run of loop4 was not run to its end. With the loss-of-signal level lowered for diagnosis, loop4 reaches phase 3B at both ends, where the full-duplex 2-PAM SNR is 22.25 to 23.25 dB at the slave and 16.5 to 21.75 dB at the master against the model's 28.89 dB, and the slave's phase 3B times out.
* Cold start on loops 2 to 4 at their own rates (``make link-loops``): no end reaches data mode within 300,000 symbols on loop2 at 2 MBd, loop3 at 1 MBd or loop4 at 0.5 MBd, so the cold start, SNR and echo targets of these loops are missed with no figure. The slave's AGC stops at PGA code 63 in the quiet state and loss of signal never clears (see the loss-of-signal item of the design weaknesses). With the loss-of-signal level lowered for diagnosis, loop4 reaches phase 3B at both ends, where the full-duplex 2-PAM SNR is 22.25 to 23.25 dB at the slave and 16.5 to 21.75 dB at the master against the model's 28.89 dB, and the slave's phase 3B times out.
* Slicer SNR on reference loop 1 at 4 MBd: master 30.12 dB and slave 32.51 dB over 100,000 symbols of data against the model's 33.93 dB within 0.5 dB (``make test-link_cold_start``). An earlier run of the same design with the harness of the previous link tests measured 32.0 and 32.5 dB. With the FBF coefficients in quarter z LSB the model link, which reproduces that test cycle for cycle, gives 30.45 and 32.88 dB (``make model-link``). The equalizer alone on the receiver model's loop stays 0.90 dB below the model, 0.24 dB from leakage and 0.66 dB from sign-error adaptation (Channel, noise and receiver models, section Equalizer against the model).
* Cold start on loops 2 to 4 at their own rates (``make link-loops``): no end reaches data mode within 300,000 symbols on loop2 at 2 MBd, and the first 8,000 symbols of loop3 at 1 MBd and loop4 at 0.5 MBd show the same state, so the SNR and echo targets of these loops are missed with no figure. The slave's AGC stops at PGA code 63 in the quiet state and loss of signal never clears (see the loss-of-signal item of the design weaknesses). Loops 3 and 4 were not run to their ends.
* Echo return loss enhancement in the link: 28.0 dB at the master and 44.0 dB at the slave against 50 dB (``make test-link_cold_start``). On the canceller's own testbench the step taps hold 52.9 to 55.2 dB after every master step, but only with gear 3 at shift 7 (``make test-ec_step_taps``). At the reset shift of 8 the canceller's rounding makes no update for errors below 128 line LSB.
* Mean sampling phase against the model's MMSE-optimal phase on loop 1: -6.6/128 UI at the master and -5.1/128 UI at the slave over 100,000 symbols, against 2/128 over 500,000 symbols, with an RMS jitter of 1.2 and 0.4/128 UI. In ``make link-targets`` (crystals at +50 and -50 ppm) both ends reach data mode at 152,000 symbols, the master retrains on its margin (cause 5) at 160,000 symbols as in ``link_ppm_plus``, and after the second activation the scoreboard finds no alignment of the slave's beats at the master within the allowed skip (2,990 beats), which ends the run at about 314,000 symbols with 190 symbols of phase measured (master +4.28/128 UI, slave -6.34/128 UI, jitter 0.29/128 UI). We have not found whether that alignment failure is lost data or a limit of the scoreboard after a margin retrain.
* The Mueller and Mueller drift printed by ``make link-targets`` (``link_track_mm``, not gated) is -3.05/128 UI at the master and -19.66/128 UI at the slave from the first to the last tenth of 500,000 symbols, with mean phases of +28.43 and +26.88/128 UI from the model's optimum and RMS jitter of 1.10 and 6.25/128 UI. That run holds data mode for the whole window with no retrain (SNR 31.26 and 31.97 dB, echo return loss enhancement 32.7 and 43.3 dB), but it fails one check, because 6,423 of the slave's beats are marked suspect at the master and one 50,000-symbol block delivers 43,577 in order.
* Whole block synthesis with the step taps (``make synth``): 183,715 cells, and the synthesis tool's estimate of the layout misses the 10.42 ns clock by 1.19 ns (worst slack -2.86 ns by ideal clocks) on the path from the last coefficient slot of a canceller lane through its shift-add product to ``o_product``. The layout of ``gdf_ec`` alone met both corners with 1.137 ns of setup slack at the slow corner after the flow's repair, so the product stage was not split in this round. Splitting it moves the canceller's residual by a clock, which the specification, the model and the sum stage must follow.
* The CI run took 2,520 s for ``make ci`` on this 8-core machine against the half hour it aims at, before ten link cases were forked from the cold start. It has not been timed to its end since, because the machine was loaded to between 25 and 42 by other work, and under that load checks with wall-clock limits time out (the CI notes give the figures).
* Echo return loss enhancement in the link: 28.0 dB at the master and 44.0 dB at the slave against 50 dB before this round (``make test-link_cold_start``), and 44.5, 44.3 and 44.3 dB at the master and 50.0, 50.0 and 49.0 dB at the slave in the two-end model on seeds 1, 2 and 3 with this round's reset values. Gear 3 alone holds the canceller near 44 dB through its gradient noise on a DFE error about 29.5 dB below the echo, and the settling in data mode lifts the slave to about 50 dB. The master falls to about 39 dB at each of its steps and settles again from gear 3 after each, which the step taps would avoid once the phase 3A dither learns them on the equalizer error instead of its own residual, which holds the far-end signal. With learning on, the master's taps from the dither miss most of each step, and it retrained on its margin on every seed tried with settling on, so learning stays off by reset.
* The canceller's coefficient LSB gives no update for errors below 2^(mu - 1) line LSB, which at the settled shift 12 is 2,048 line LSB, and on the long loops, where the DFE error lies about 60 dB below the echo, already at gear 3. Fraction bits below the coefficient LSB are not built.
* Mean sampling phase against the model's MMSE-optimal phase on loop 1: -6.6/128 UI at the master and -5.1/128 UI at the slave over 100,000 symbols, against 2/128 over 500,000 symbols, with an RMS jitter of 1.2 and 0.4/128 UI. The 500,000-symbol run of ``make link-targets`` was not run on this design.
* Slicer SNR on reference loop 1 at 4 MBd: master 30.27 dB and slave 32.52 dB over 100,000 symbols of data against the model's 33.93 dB within 0.5 dB (``make test-link_cold_start``). An earlier run of the same design with the harness of the previous link tests measured 32.0 and 32.5 dB. The SNR on loops 2 to 5 was not measured, because the link harness cannot yet set a loop's own rate.
* Echo return loss enhancement in the link: 28.1 dB at the master and 43.9 dB at the slave against 50 dB (``make test-link_cold_start``). On the canceller's own testbench the step taps hold 52.9 to 55.2 dB after every master step, but only with gear 3 at shift 7 (``make test-ec_step_taps``). At the reset shift of 8 the canceller's rounding makes no update for errors below 128 line LSB.
* Mean sampling phase against the model's MMSE-optimal phase on loop 1: -6.88/128 UI at the master and -5.00/128 UI at the slave over 100,000 symbols, against 2/128 over 500,000 symbols, with an RMS jitter of 1.52 and 0.31/128 UI. The 500,000-symbol run of ``make link-targets`` was not run on this design.
* The Mueller and Mueller drift printed by ``make link-targets`` was last measured before the receive-alone handover (-23.0 and -17.2/128 UI over 500,000 symbols).
* Whole block synthesis (``make synth``): 185,741 cells, and the synthesis tool's estimate of the layout meets the 10.42 ns clock with 0.06 ns to spare after the canceller lane's product was split by a register. By ideal clocks before repair the worst slack is -2.55 ns, on the first stage of the canceller's adder tree (four lane products to a group sum), followed by paths in the equalizer's feedback filter and the front end near -2.27 ns. Splitting the adder tree would move the residual by one more clock.
* The CI run takes 2,520 s for ``make ci`` on this 8-core machine against the half hour it aims at.

Design weaknesses
-----------------

* The slave's frequency estimate is held during its receive-alone travel at the value M&M acquisition reached by the handover. If acquisition has not finished (a low rate, or a crystal 100 ppm off), the slave carries the error as a standing phase error, its flywheel in phase 2 drifts, and its pull-back in full duplex moves the master's received phase (design review R23, open). The 100 ppm runs above retrain this way or nearly so.
* The master's loop is proportional only, so the slave's flywheel error in phase 2 leaves it offset by that error over the loop gain (design review R24).
* An AGC index move in tracking ramps beta with the slave's integrator running, which overshoots by about a quarter step (R27). A decision-error burst during a beta ramp lets the proportional path move the phase without feedback (R29). A level step in data mode now moves the index once g has followed it, and on the model link the index moved from 4 to 3 within 600 symbols of a 3 dB drop, during the burst.
* The gain release is decision-directed. A level drop that leaves most decisions wrong (3 dB in PAM-4 on reference loop 1) is not followed, a step of 0.4 to 1.5 dB raises no burst and so no release while the margin can stay low, and past PAM-4 the release is off, so a level step there retrains at the burst limit. A decision-free estimate of the gain error (the average of abs(g u) before the FBF against its value at the start of the burst) would cover all three and is not built.
* A pure level step moves the attenuation estimate with g, so the beta index can move although c[-1] and the optimal phase did not change.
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
* At 4 MBd the equalizer does not settle from its decision-directed start on any cable past 33 dB of loss at 2 MHz (0.4 mm past 900 m, 0.5 mm past 1,100 m), so beta table indices 6 to 15 hold the entry of index 5 and no measured value. The reset values hold for 4 MBd only. Tables for 2, 1 and 0.5 MBd are generated for software to write (``sw/beta_table_rate3.txt``, ``rate5`` and ``rate7``), and each copies its unmeasured indices from the nearest measured one.
* The master's loop waits for gear 2 in its receive-alone stage. On loop2 at 2 MBd the master starts 2 steps from the MMSE-optimal phase, 75 steps before the M&M lock, where the unequalized eye is closed, and its equalizer does not open it in gears 0 and 1 (MSE 65,535 for 14,000 symbols, g falling from 2.0 to 1.48). M&M acquisition then reaches the lock one UI over at about 88,000 symbols, the handover and the travel follow on an equalizer at 11 dB, and gear 3 starts before it converges. The equalizer-based detector settles where that c[-1] meets -beta (-0.135 against the entry of 0.153), 7 steps after the optimum, at 19.75 dB (MSE 2,772 against the margin threshold of 1,300), and phase 2 times out. With the master's gears 1 and 2 moved to 300 and 600 symbols for diagnosis it reaches the slave's point (5.5 steps before the optimum, 22.75 dB) and phase 3A at 123,942 symbols.
* On loop3 at 1 MBd the slave's M&M acquisition in phase 1 does not open the eye (MSE 45,000 to 65,535) and its phase runs at about 97 steps a thousand symbols. It leaves phase 1 on a margin flag raised after the master has gone silent, and its flywheel in phase 2 then holds almost none of the 50 ppm between the crystals, so the master's phase 2 times out (design review R23).
* The slave's margin flag can rise on the silent line between the master going silent and loss of signal. On loop2 the slave's last reading with the master sending is 22.25 dB of 2-PAM SNR, and the 26.75 dB read at its exit from phase 1 comes after the master went silent. The exit from phase 1 takes that flag as margin seen.
* A slave whose AGC reaches PGA code 63 on noise in the quiet state never sees the far end. At that code a clipped far-end signal gives at most about 79 LSB^2 at code 0, within 1 dB of the reset loss-of-signal threshold (64 LSB^2), so loss of signal stays high, the receive-alone stages stay in WAIT and the AGC does not move. The background noise at 2 MBd and below takes the AGC to code 63, so this stops every run on loops 2 to 4.
* With loss of signal lowered to 16 LSB^2 for diagnosis, the master's receive-alone acquisition on loop2 at 2 MBd ends at 19.0 dB of 2-PAM slicer SNR, below the PAM-4 margin, where the slave's ends at 26.75 dB on the same loop, and the master's receive phase travels a whole UI against the model's 75 steps. Its phase 2 times out, and the second activation reaches phase 3A only at 284,500 symbols. On loop3 at 1 MBd the slave's Mueller and Mueller acquisition runs away in phase 1 instead, with its frequency estimate at its limit (about 1,950 ppm) before the equalizer opens the eye.
* On loops 2 to 4 with NEXT the model's MMSE-optimal phase lies 105 to 108 steps before its tracking optimum (the MMSE minimum downhill from the M&M lock) with 0.7 to 0.9 dB more SNR. The beta tables and the SNR gate of the link runs use the tracking optimum, which is the MMSE-optimal phase on loop1 and loop5 alone.
* The sequencer has no walk for loops on which the sign-LMS equalizer cannot follow the phase to the tracking point, and it does not bound the beta ramp, so a slave whose ramp runs more than about 10,000 symbols past the budget returns to WAIT and phase 1 times out.
* Between the master going silent and the slave's loss-of-signal flag the slave's equalizer adapts on noise.
* The check that two ready ends both switch (formal ``seq_pair``) is bounded to 48 cycles with a stand-in detector, and it assumes that no detector reports the ready word or the marker before phase 3B unless the far end sends it.

Not built or not run
--------------------

* No layout of the whole block, no equivalence check of the whole block, no LVS and no full sign-off DRC (see the physical design notes). The monitor's layout was taken with one snapshot macro, and it now has two.
* ``make link-loop3`` and ``make link-loop4`` were not run on the RTL on this design. Their figures above come from the model link, which the replay tests hold equal to the RTL. The constellation tests of ``make link-extended`` were not run on this design.
* Constellation by rate: CI enters data mode in PAM-4 at 4 and 3 MBd only. ``make link-extended`` reaches PAM-8, PAM-16 and PAM-32 at 4 MBd outside CI, and of its tests only ``link_pam8`` was run on this design. It reached data mode in PAM-8 at symbol 155,738, but the master's margin flag was low there and the link retrained on the burst cause (6) about 20,000 symbols later, so the test failed and its bin is not merged. The 27 bins of rate steps 2 to 7 and of PAM-8 to PAM-32 at 3 MBd have no test, because the link build makes loop model files for rate steps 0 and 1 only, the harness starts every test at 4 MBd, and each bin needs a cold start of its own, about 0.17 N minutes for N clocks a symbol, or six and a half hours for rate steps 2 to 7.
* ``make link-loop4`` was not run to its end, and the constellation tests of ``make link-extended`` were not run on this design.
* The constellation tests of ``make link-extended`` were not run on this design.
