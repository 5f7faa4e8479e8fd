Known issues
============

This is the one list of what fails, misses a target or is not built.
A line that names a check in double back-quotes (for example ``test-link_cold_start``) lets that check fail without failing the run, and the run prints it as known.
Every other failure fails the run.
The figures below are from ``.ci/run`` on a fresh clone unless the line names another target.
The model link (``make model-link``) runs the bit-exact models of both ends in the link testbench's order of events, and on loop 1 its figures agreed with the RTL link test to within 0.03 dB and 0.5 dB of echo return loss enhancement where both were run. On loop5 and on the crossed pair the two are not equal (see below).

Failing checks
--------------

* ``test-link_cold_start`` fails on the master's echo return loss enhancement alone. Both ends reach data mode at 143,482 (master) and 143,428 (slave) symbols and hold it for the whole window with no retrain, no wrong beat and no suspect beat (100,000 beats in order each way over the window). Over 100,000 symbols both ends meet the slicer SNR target (33.54 and 33.84 dB against the model's 33.93 dB within 0.5 dB) and the slave meets the echo target (50.6 dB), but the master gives 48.6 dB against 50.
* ``test-link_ppm_plus`` fails on the master's echo return loss enhancement alone. With the crystals at +50 and -50 ppm both ends reach data mode at 143,651 and 143,590 symbols and hold it with no retrain and no suspect beat, at a slicer SNR of 33.59 (master) and 33.69 dB (slave) and an echo return loss enhancement of 49.2 and 50.4 dB.
* ``test-link_ppm_minus`` fails on the master's targets alone (data mode at 143,831 and 143,799 symbols, no retrain, no suspect beat, slicer SNR 33.22 and 33.76 dB, echo return loss enhancement 47.5 and 50.0 dB).
* ``test-link_agc_step_master`` fails on the beats of the stepped end alone. With the gain steering neither end retrains across the 3 dB rise and drop of the far-end level, and no beat arrives wrong without the suspect mark, but of the slave's beats at the master only 17,866 and 16,201 of the two 20,000-symbol halves arrive in order, the rest marked suspect, and the master's slicer SNR over the 40,000 symbols is 19.94 dB. On the model link (``make model-link MODEL_LINK_ARGS="+level_step=master"``) the status trace shows that nothing moves g for 500 to 650 symbols after the step, that on a rise the monitor's release moves g correctly and the AGC's coarse trigger then fires with the wrong sign and pulls g back to its lagging average, that the fine period holds g 0.1 to 0.3 dB off, and that the MSE average takes 800 to 900 decisions more. A steer limited to the level's direction, a faster coarse average and a decision-directed finish cut the marks to about 2,000 a step on the model link, still too many for the test, and it is not built.
* ``test-link_agc_step_slave`` fails, and on this round's design it retrains: about 3,000 symbols after the 3 dB rise at the slave the slave retrains on the burst cause (6) at 178,000 symbols and the master follows on loss of signal, where the design before this round held data mode and only marked 5,126 beats suspect. The run was not bisected between the equalizer's changes and the relative step of g, which both touch g.
* ``test-link_agc_step_small`` fails. A rise of the far-end level by 0.5 dB at the master, below the 0.75 dB at which the gain steering acts, leaves only 14,731 of the slave's beats of one 20,000-symbol half in order at the master, the rest marked suspect, and the master's slicer SNR over the window is 26.95 dB. No beat arrives wrong without the mark.
* ``test-link_agc_step_master_pam16`` and ``test-link_agc_drop_master_pam16`` (``make link-extended``, outside CI) fail. A 3 dB rise or drop of the far-end level in PAM-16 on loop5 retrains the link on the master's margin about 4,400 symbols into the step, and the rise also clips the master's ADC (463 samples) at PGA code 0. ``test-link_pam16`` on the same design holds data mode with no retrain, so the step causes it. Both were run on the design before this round's merge.
* ``test-link_reset_phase1_master`` (``make link-extended``, outside CI) fails. A master reset 40,000 symbols into its phase 1 leaves no data mode within 300,000 symbols of the reset, because the phase timers keep timing out. ``test-link_reset_phase1_slave`` passes (data mode 134,308 symbols after the reset). Both were run on the design before this round's merge.
* ``test-ec_step_truth`` (``make test-ec_step_truth``, outside CI) fails on its targets alone (the unit and the model agree on every residual). It fits the loop 1 echo at two neighbouring phases by least squares, which puts a step's change at -39.9 dB of the echo response, and compares the learned step taps with it. With the dither stage as the sequencer runs it (four steps from the switch to the DFE error) no step is learned, because all four fall inside the learning hold. With the dither after the hold the step taps reach 0.85 of the true change with an error of -10.5 dB of it after four steps (-11.9 dB after the third), against the -12 dB that 50 dB after a compensated step needs.
* ``test-ec_data_mode`` fails on five of its seven windows after a master step (single steps later and earlier, a step with a realign and a step after 20,000 step-free symbols). The canceller settles on the DFE error of loop 1 at the reference noise and keeps its settled shift across the steps, but the steps away from the starting phase stay below 50 dB. Its dither runs on the own residual without the far end, where a compensated step leaves errors below the coefficient LSB's rounding threshold, and with the hold only the last dither step learns, so the step taps enter data mode short of the true change.
* ``test-link_rate2_third_pam8`` (``make link-extended``, outside CI) fails. With seed 1 on loop1 at rate step 2, PAM-8 and every activation timer at a third of its reset value, both ends reach phase 3B (the slave by symbol 43,600 and the master by 49,600, its margin flag up), but the slave's echo-converged flag stays low, so it never sends its ready pattern, and its phase 3B times out (cause 3) at about 57,600 symbols, followed by the master on loss of signal (cause 4). The model link at the same timers reached data mode at 50,104 and 50,061 symbols. The two runs write the configuration at different symbols (the front end took rate step 2 at symbol 7 on the RTL and 1 in the model link), so they are not the same run, and the case was not replayed against the model. The CI runs use half of the timers.
* ``test-link_crossed_pam8`` (``make link-extended``, outside CI) fails on the RTL of this design (seed 1, loop1, crossed pair, PAM-8). Both ends reach data mode at 143,392 and 143,330 symbols with ``STATUS.RX_INVERT`` set, but in the 10,000 symbols of data before the window only 6,973 beats from the slave arrive unmarked at the master (2,973 marked suspect, none wrong), against at least 8,800. Over the window the slicer SNR is 32.52 and 33.74 dB and the echo return loss enhancement 44.5 and 48.6 dB. The model link at the same settings reaches data mode at 143,430 and 143,376 symbols, 38 and 46 symbols later, with 32.71 and 33.75 dB and 45.2 and 48.4 dB, so the RTL and the model link are not equal on this run either.
* On loop5 the RTL link and the model link were not equal on the design before this round (data mode 15 symbols apart). The replay of the master on loop5 in PAM-16 (``make test-replay_master_loop5``) found the cause in the sequencer: the RTL counted a far-end ready word seen in phase 3A as ready at the tick that entered 3B, so it sent its marker up to 46 symbols early (design review R93). The fix is in, and ``tlm_seq_ready`` holds the directed case. On this design the replay passes with and without the fix, because the entry margin of PAM-8 and larger holds the marker back, so the fault is covered by the unit test alone. The RTL link and the model link on loop5 were not compared again.
* ``test-link_impulse_long`` fails on this round's merged design, where it passed on the design before the merge (a 1,000-symbol burst at the slave, 2,062 beats marked suspect, SNR back to 33.75 dB). Now the burst recovers in data mode without a retrain and no beat arrives wrong, but 2,695 beats are marked suspect and in the 5,000 symbols after it only 4,235 of the master's beats arrive at the slave in order, at a slave slicer SNR of 27.29 dB. Like the retrain of ``test-link_agc_step_slave`` it touches g after a disturbance, and the run was not bisected between the equalizer's changes and the relative step of g.
* ``coverage`` fails on the test plan's cover points alone. Every unit is at 96.5% or more of its lines and branches (99.3% and 98.9% in all over the passing tests of ``make ci``), and 91 of 120 bins are reached. The 29 bins left are 25 bins of constellation by rate (the 8 of PAM-32, which no CI run holds, the 6 of rate steps 6 and 7, which ``make link-extended`` reaches, and 11 more that need a cold start each), the rate bins 6 and 7, the PAM-32 bin and the realign bin ``down`` (``o_realign_dir`` low), which no passing test reaches.

Missed targets
--------------

* Slicer SNR on reference loop 1 at 4 MBd with the crystals at -50 and +50 ppm: the master gives 33.22 dB over 100,000 symbols against the model's 33.93 dB within 0.5 dB (``make test-link_ppm_minus``, the slave 33.76 dB). With equal crystal offsets the other way (``test-link_ppm_plus``, 33.59 dB) and in the cold start (``test-link_cold_start``, 33.54 dB) the master meets it. The equalizer alone on loop 1 is 0.14 dB below the double-precision model (``make dfe-channel``, 33.87 against 34.01 dB, measured on the equalizer's branch before the merge with the relative step of g). Over 500,000 symbols with the crystals 100 ppm apart the model link gives 33.57 dB at the master and 32.74 dB at the slave, whose g was disturbed in one block (see the canceller's fraction bits below), and the master's RMS jitter is 1.04/128 UI against at most 1/128 UI (mean phase -0.88/128 UI, the slave -1.18/128 UI with 0.91).
* Echo return loss enhancement after activation: 48.6 dB at the master over 100,000 symbols (``make test-link_cold_start``, the slave 50.6 dB), and 49.2 and 47.5 dB at the master with the crystals 100 ppm apart (``test-link_ppm_plus``, ``test-link_ppm_minus``, the slave 50.4 and 50.0 dB). The master's first step in data mode goes out with step taps that have not learned (the dither stage's four steps fall inside the learning hold, R78), and its settling takes gear 3 from shift 8 to 12 over the first 61,000 symbols of data mode. Eight dither steps at learning shift 1 after a lead on the equalizer's error learned the step taps to -15.0 dB of the true change (``ec_step_truth`` passed on the canceller's branch) and gave the master 48.1 dB in the cold start, but the cold start took 175,900 symbols and the rate step 5 cover run (``test-link_rate5_pam4``) no longer reached data mode (the master's echo-converged and margin flags stayed low in 3B), for a cause not found, so that change was not merged (R94). Over 500,000 symbols with the crystals 100 ppm apart the model link gives 47.1 dB at the master and 50.8 dB at the slave (``make model-link MODEL_LINK_ARGS="+ppm_master=50 +ppm_slave=-50 +traffic=500000"``).
* Reference loops 2 to 4 at their own rates, on the RTL with each rate's beta table (``make link-loop2``, ``link-loop3``, ``link-loop4``, seed 1 unless the row names ``LINK_SEED``), measured on the long-loop branch before this round's merge: every loop reached data mode in its first activation at seed 1 for the first time, but no loop meets all its targets. Loops 2 and 3 stay 1.3 to 3.9 dB below the model, and loops 3 and 4 mark 535 to 1,331 of the slave's beats suspect in steady traffic. Staying at the tracking optimum instead of the model's MMSE-optimal phase costs 0.81 dB on loop2, 0.92 dB on loop3 and 0.70 dB on loop4 (receiver model with NEXT), and no path to the MMSE-optimal phase is built. On the model link at seeds 1 to 3 loop4 holds data mode at every seed (master 28.15 to 29.23 dB, slave 29.74 to 29.87 dB), loop2 at seeds 1 and 2 (about 26 dB) with the master's phase 2 timing out at seed 3, and loop3 reaches data mode at seed 2 alone and the master retrains on its margin 72,500 symbols later.

  .. list-table::
     :header-rows: 1

     * - run
       - data mode (master, slave)
       - slicer SNR, master and slave (model)
       - echo return loss enhancement
       - outcome
     * - loop2, seed 1
       - 164,015 and 160,851 symbols
       - 25.54 and 25.44 dB (28.65 dB)
       - 46.2 and 52.9 dB
       - no retrain, no wrong beat, 7 of 38 checks fail
     * - loop2, ``LINK_SEED=2``
       - 174,300 and 169,659 symbols
       - 25.23 and 25.30 dB
       - 49.3 and 52.8 dB
       - 7 of 38 checks fail
     * - loop2, ``LINK_SEED=3``
       - 169,909 and 169,854 symbols
       - not measured
       - not measured
       - the master retrained on its margin about 4,600 symbols later
     * - loop3, seed 1
       - 154,231 and 151,644 symbols
       - 25.95 and 27.17 dB (28.47 dB)
       - 50.6 and 54.8 dB
       - 3 of 38 checks fail
     * - loop3, ``LINK_SEED=2``
       - none (phase timeouts)
       - not measured
       - not measured
       - not measured
     * - loop4, seed 1
       - 139,782 and 139,734 symbols
       - 29.22 and 29.48 dB (29.59 dB)
       - 53.2 and 55.3 dB
       - 1,095 of the slave's beats marked suspect, the only failing check
     * - loop4, ``LINK_SEED=2``
       - 140,053 and 140,005 symbols
       - 28.92 and 29.60 dB
       - 52.3 and 55.4 dB
       - 2 of 38 checks fail

* Data constellations past PAM-4 (``make link-extended``, outside CI, run on the equalizer's branch before this round's merge with its finer FBF word and FFE settling). PAM-16 on loop5 passes straight and crossed (``test-link_pam16``: 60,005 and 59,938 beats, none suspect or wrong, 43.73 and 43.59 dB; ``test-link_crossed_pam16``: 43.30 and 43.44 dB). PAM-32 on loop5 holds data mode with no retrain and no wrong beat, but marks 17,535 and 17,664 beats suspect straight (``test-link_pam32``, 43.73 and 43.38 dB against the 42.4 dB margin threshold) and 11,284 and 14,292 crossed (``test-link_crossed_pam32``). The equalizer alone gives 45.03 and 45.02 dB on loop5 in PAM-16 and PAM-32 against the model's 45.12 dB (``make dfe-channel DFE_CHANNEL_ARGS="--loop loop5 --constellation 16 --symbols 400000 --pam2-gear3 30000 --data-gear2 0 -- window=100000"``), so the link stays about 1.4 dB below the equalizer alone, also with an ideal canceller, and with the line noise off it floors at about 45.3 dB for a reason not found (both ends at PGA code 0 and normalization shift 0, x at 1.33 times its target). PAM-8 on loop 1 (``test-link_pam8``, ``test-link_crossed_pam8``) failed with and without the FFE settling on that branch, with about 5,700 of the slave's beats marked suspect in the first 10,000 symbols of data, and passed on the sequencer's branch with the entry margin (data mode at 148,895 and 148,841 symbols). None of these was run on the merged design, which has both the entry margin and the FFE settling, and the entry margin keeps PAM-32 out of data mode at its reset guard (see the design weaknesses).

Design weaknesses
-----------------

* The step taps learn only after the canceller has spent 16,384 passes at one gear and error source, and the dither stage switches to the DFE error at gear 3 when its first step is sent, so with four dither steps 4,160 symbols apart (the timing loop's reset values) no dither step learns. A master step in data mode is then uncompensated until the first one has been learned, and on a loop where the echo is far above the far-end signal such a step can start a decision-error burst (design review R53). Eight dither steps with phase 3A's limit at 34,000 symbols learn before data mode, but on the model link of loop 1 with this round's step interval they gave the master 45.8 dB and 32.98 dB of SNR over 100,000 symbols against 46.6 and 33.16 dB with four, for a cold start 30,600 symbols longer, so the reset values stay at four steps and 20,000.
* Step taps learn only on logical taps 0 to 15. On loop 1 at 4 MBd the rest hold 28 to 30 dB less of a step's change, but a loop whose echo spreads further would leave more of the change uncompensated.
* The canceller carries no bits below the coefficient LSB that the product uses, so an error below 2^(mu - 1) line LSB moves no coefficient. At the settled shift 12 that is 2,048 line LSB, and on the long loops, where the DFE error lies about 60 dB below the echo, already gear 3 stops (R42). The same limit stops step tap learning on a clean own residual: at shift 8 the windows after the second and fourth dither steps on the loop 1 echo without a far end moved no step tap, because a compensated step leaves an error below 128 line LSB. On loop 1 the DFE error (about 1,200 line LSB RMS) dithers the rounding, so no fraction bits were added in this round. Twelve fraction bits were built this round and passed the canceller's unit tests and both replays, but together with the equalizer's FBF word, its FFE settling and the relative step of g at gear 2, the run with the crystals 100 ppm apart (``make model-link MODEL_LINK_ARGS="+ppm_master=50 +ppm_slave=-50 +traffic=100000"``, and ``test-link_ppm_plus`` on the RTL, which gave the same figures) saw the slave's g jump from 9,023 to 9,827 within 1,000 symbols, about 36,000 symbols into data mode and after PGA steps between codes 4 and 5, with no burst, release or steer in the status trace. The slave retrained on its margin (cause 5) at 183,628 symbols. The canceller's branch alone and the equalizer's two changes without the fraction bits hold data mode in the same run, and the canceller's branch with its dither change showed a jump of g after PGA steps near 631,000 symbols as well. The cause was not found. The fraction bits were taken back because with them the event fell inside the 100,000-symbol window of the crystal-offset tests and retrained the link. They are not its only trigger: without them the same 500,000-symbol run disturbed the slave's g once, about 450,000 symbols in (one block of 50,000 symbols at 28.45 dB with a burst, 3 margin dips and 2,850 beats marked suspect), and ``test-link_agc_step_slave`` and ``test-link_impulse_long`` show a slow recovery of g after a disturbance on the merged design, so the event belongs to the equalizer's gain path as merged this round (its finer FBF word, FFE settling and relative step of g at gear 2).
* The canceller's full-duplex error is shifted by the exponent of g, so its scale is g over the power of two below it. With the relative step of g at gear 2 the loop3 slave's g settles near 4.03, and a g that falls just below 4.0 at the end of the stage enters full duplex with the canceller's step and error clip 6 dB apart from one that does not (R115). No run has shown the effect, and nothing latches the shift.
* Leakage rounded toward zero at shift 18 reaches only the largest taps and no step tap (R46).
* The slave's flywheel in phase 2 runs on the frequency estimate held at the handover. The handover waits for the estimate to hold within 4 ppm over 2,048 symbols, which stops only an unfinished pull-in, and at gear 2 the M&M integrator wanders by about +-1.5 ppm, so the flywheel can drift up to 8 steps over a 41,000-symbol phase 2 (R23, R32). A lower-noise estimate is not built.
* The master's loop is proportional only, so the slave's flywheel error leaves it offset by that error over its gain, 2 steps at 1.5 ppm against a dead band of 1.5 steps (R24). The slave's integrator runs again at gear 3 from 3A and takes about 50,000 symbols to settle, which moves the master's received phase about two steps later. The master's loop is off through 3A, and c[-1] still lags its phase 2 travel, so it enters data mode 3 to 4 steps early and steps later about 4 times in its first 80,000 symbols, which leaves about 3 dB less echo return loss enhancement in each 50,000 symbols with a step (model link). After that it steps about once in 100,000 symbols between the two step values either side of the detector's zero. A wider dead band, a longer step interval or a lower gear 3 gain does not cut these steps without missing the jitter target (Timing loop, section Starting values).
* The master's equalizer and loop stay frozen through 3A while the slave pulls back its flywheel drift (R55), and a burst in a learning window of the dither stage passes clipped errors into the step taps (R56).
* The gain steering in data mode (gain control specification, gain steering) follows a level step from the residual power alone, but its estimate is noisy on loop 1, where the residual is strongly correlated from symbol to symbol (about 5 units, 0.25 dB, RMS on the coarse average), and g off by 0.1 dB already costs about 1 dB of slicer SNR. A trigger on that noise leaves g a few tenths of a dB off until the sign-error update of g returns it, which takes tens of thousands of symbols (model link before the impulse limit: the master at 27 to 28 dB for two blocks after a trigger with no step). The same slow return follows every real step. Steps below 0.75 dB are not steered, and a 1 dB step is (model link, ``+far_gain_slave=1.122``: no retrain, where the same run without the steering retrains the slave on its margin). An impulse is limited to four times the coarse average in both averages but can still start a steer, residual echo after an uncompensated master step raises the residual power like a level rise, no run past PAM-4 or on the longer loops was made, and the attenuation estimate and the beta index hold through phase 4, so a real change of the loss in data mode is not re-indexed before a retrain (R36 to R38, R40).
* An AGC index move in tracking ramps beta with the slave's integrator running, which overshoots by about a quarter step (R27). A decision-error burst during a beta ramp lets the proportional path move the phase without feedback (R29).
* The idle AGC's overload descent waits four tracking intervals, which can still race the loss-of-signal clear at some codes and rates (R49).
* The master's receive-alone loop starts at ``CFG_SEQ.MASTER_LOOP_GEAR``, which is 2 by reset and which software sets to 1 at 2 MBd and below. At 2 the master on loop2 starts where its equalizer does not open the 2-PAM eye in gears 0 and 1, M&M then pulls on wrong decisions, and phase 2 ends below the margin and times out (model link, seeds 1 to 3, every first activation). At 1 the first activation reached data mode at seeds 2 and 3 and timed out at seed 1, where M&M walked the phase 3.5 UI in gear 1 before the eye opened and phase 2 ended at 21.5 dB. The start phase of the master in phase 2 is set by the round trip, so these runs test one start phase of loop2, and no sweep of the start phase over a UI has been run. Nothing moves the master's start phase between attempts.
* The receive-alone stall on loops 2 and 3 has two causes, found by bisection with the models (``make dfe-bisect DFE_BISECT_LOOP=loopN``, Channel, noise and receiver models, section Receive-alone bisection on the long loops). Word lengths and saturation play no part (the unbounded model gives the same figures, and the bit-exact model is within 0.2 dB of a double-precision sign LMS). A decision-directed start away from the M&M lock settles on a wrong solution at 12 to 15 dB, and g's sign-error step, which scales with the input, needs hundreds of thousands of symbols to climb from 2.0 to the 2.9 to 4.2 these loops need. The second is fixed by the relative step of g at gear 2. The first remains: nothing moves the master's start phase, and its phase 2 on loops 2 and 3 ends at 20 to 22.75 dB against the 23 dB margin at some seeds (model link: loop2 seed 3 and loop3 seeds 1 and 3 time out in phase 2). Training on a regenerated far-end reference was modelled and withdrawn, because at the M&M lock it changed nothing and on the silent line it relocked through the receiver's own FBF (R104 to R112).
* The slave leaves phase 1 only on a margin flag that has been up for a loss-of-signal time, so a flag that rises on the silent line after the residual power has fallen no longer ends phase 1. A flag that rises within the residual power's averaging time after the master goes silent can still count, and between the master going silent and the slave's loss-of-signal flag the slave's equalizer still adapts on noise.
* The margin age starts at the first tick with the flag high and does not ask that it stay high, so a single high tick early in the stage counts at loss of signal. A continuous run was not taken, because the slave's flag flickers near its threshold on loop2. A real margin first reached in the master's last ``los_time`` symbols is refused, and the slave then times out in phase 1.
* A master that resets or retrains while the slave is in its ADAPT stage falls silent as at the end of phase 1, so a slave with margin counted enters phase 2 and sends while the master starts again, and the link loses both ends' phase timers before it trains. The rule is as before the margin age.
* On loops 2 to 4 with NEXT the model's MMSE-optimal phase lies 105 to 108 steps before the tracking optimum next to the M&M lock, with 0.7 to 0.9 dB more SNR. The beta tables and the SNR gate of the loop runs use the tracking optimum, which is the MMSE-optimal phase on loop1 and loop5 alone. The sequencer has no walk for loops on which the sign-LMS equalizer cannot follow the phase to a farther tracking point.
* At 4 MBd the equalizer does not settle from its decision-directed start on any cable past 33 dB of loss at 2 MHz, so beta table indices 6 to 15 hold the entry of index 5. Tables for 2, 1 and 0.5 MBd are generated for software to write (``sw/beta_table_rate3.txt``, ``rate5`` and ``rate7``), and each copies its unmeasured indices from the nearest measured one. On loop2 the two ends settle at different indices.
* The equalizer's leakage truncates toward zero at shift 18, so c below 1/16 and b below 1/8 of a level per level never leak. A drift of the small taps is bounded only by that size.
* The equalizer's data-mode settling does not restart at the master's own phase steps, so after a step the FBF follows the new phase at the settled step.
* The canceller places a master step by the rule that the front end moves every ADC strobe after the cycle of ``i_phase_ack``. The interface's front end section says only that a step moves every later strobe, so a front end that also moves the strobe of the acknowledge cycle makes the compensation one symbol late in some cases. A snapshot hold defers a step's compensation to the first pass after the hold.
* Nothing compensates a slave's own steps. The loop model puts their echo error at about -52 dB on average at 100 ppm (R47).
* A far end that misses a transmit marker retrains with ``CAUSE_MISSED_MARKER`` (9) at most 547 symbols after the marker (model link ``+miss_marker=slave`` and ``master``: 488 and 486 symbols). The opening end follows on loss of signal about 2,700 symbols later, and what it sends in between reaches no receiver (3,086 symbols in those runs). A far end that goes quiet in phase 3B, or a burst of about 465 symbols there, also reports cause 9. Every beat decoded from a silent line arrives with the suspect mark, and so do the last 64 beats of every receive opening and up to 64 real beats before a far end falls silent (stream specification).
* The check that two ready ends both switch (formal ``seq_pair``) is bounded to 48 cycles with a stand-in detector, and it assumes that no detector reports the ready word or the marker before phase 3B unless the far end sends it.
* The monitor's silence detector needs the silent line's floor at least 15 dB under the data-mode residual over the first 60 symbols of the silence. On loops 1, 2 and 5 it was 37.0 to 51.5 dB under, and the detector rose 17 to 31 decisions into its 64-decision budget (``make model-link MODEL_LINK_ARGS="+silence=master"``, ten runs on the design before this round's merge). Loop 4 held data mode too briefly in those runs to measure, loop3 reached none, and no distribution over many resets was taken. A drop of the far-end level by 12 dB within a few tens of symbols that is not a silence marks every beat until loss of signal 8,192 symbols later and a retrain (cause 4). No top-level impulse-train run was made.
* At the reset entry guard (``CFG_MON0.ENTRY_GUARD`` 3, 2.5 dB) PAM-32 on loop5 reaches no data mode, because its SNR before the switch (about 43 dB) stays below the entry threshold (model link, ``+loop=loop5 +const=4``). Software must write the guard to 0 for PAM-32 on a short loop, which gave data mode at 144,883 symbols with the margin dips of the PAM-32 line above (R88). PAM-8 on loop 1 with the guard still shows 9, 6 and 3 margin dips at the master at seeds 1 to 3 in its first 10,000 symbols of data, from an MSE rise of about 2.3 dB after the switch (``make model-link MODEL_LINK_ARGS="+const=2 +seed=N +settle=0"``).
* The specification's steady frequency band may begin on an estimate at the integrator's bound, and with ``freq_window`` 0 a pinned estimate hands over.
* Hold repair stops at the router's buffer limit in the whole block and in ``gdf_ec``, ``gdf_dfe``, ``gdf_mon``, ``gdf_regs`` and ``gdf_stream``, and every layout keeps only 0.106 to 0.197 ns of hold slack at the fast corner, above zero but below the 0.2 ns margin that the layout settings ask for (Physical design).
* A harness build skips its whole run, the C++ compile included, when no Verilog input or option has changed, so a change to a testbench's or model's C++ file alone keeps the old binary. The harness's build folder must be removed after such a change.
* The equalizer's relative step of g at gear 2 leaves short cables at 0.5 MBd 5 to 11 dB below the model in the beta sweep (550 to 1,650 m no longer settle, so beta table indices 0 to 4 at that rate copy index 5), and the 400 m cable at 1 MBd 5.4 dB below (R114). Its floor at ``g_init``/2 stops g collapsing, but from a start where most decisions are wrong the equalizer can still settle one symbol late, and the floor lifts a g that a release or steer took below it one decision later (R117).
* The FFE's data-mode settling was not run on loops 2 to 4 or with the crystals 100 ppm apart (R100, R101), and in PAM-8 on loop 1 the settled FFE costs the master 0.2 to 0.4 dB (``make test-link_pam8``, 32.36 against 32.59 dB, on the equalizer branch before this round's merge).
* The slave's ADC clips 2,446 samples over the cold start on loop 1 (``make test-link_cold_start``), and the model link shows about the same count. When in the activation they fall was not traced.
* Loop5 overloads the slave's ADC below 3 MBd. At 0.5 MBd the slave's PGA reaches code 0 and its slicer SNR stays near 20 dB in phase 1 (model link, ``+loop=loop5 +rate=7``), so a short loop at a low rate cannot carry the larger constellations.
* At rate step 6 on loop1 the master's equalizer opens the eye slowly in its receive-alone stage (slicer SNR 16.5 dB 40,000 symbols into phase 2 with the timers at half), so the stage needs most of the reset ``p2_limit`` at that rate.

Not built or not run
--------------------

* The whole block's layout on the merged RTL (``make pnr UNIT=gdf_top``, one attempt) misses setup at the slow corner by 0.255 ns, on the register read path from the input port ``i_paddr[4]`` to ``u_regs.read_word_r[5]`` behind the 30% input delay (fast corner 2.480 ns, hold 0.693 and 0.134 ns, no router DRC, 272,207 cells). On the RTL before this round's merge the same flow closed at 0.637 ns, and a merge that still held the canceller's fraction bits closed at 0.375 ns, so the read decode sits near the limit and moves with placement. The fix belongs in the register file's read path and is not built. The unit layouts and their equivalence proofs passed on the RTL before the merge and were not run again. The routed netlist of the whole block is not proved equal to its RTL (``make equiv UNIT=gdf_top`` gave no answer in 3,600 s, exit 2, and again in 2,034 s with the reset named), there is no LVS, and the KLayout DRC deck ran on ``gdf_mon`` alone (pass).
* The cover runs at rate steps 6 and 7 (``make link-extended``) were checked on the model link alone and not run on the RTL. The four of CI passed on the RTL of this design.
* The netlist replay (``make gate-replay``) passed on the netlist of the RTL before this round's merge (data mode at symbol 142,118, 25,026,671 checks, about 40 minutes on a loaded machine) and was not run on the merged netlist. The gate-level reset passes on the merged netlist.
* ``make link-loops``, ``make link-extended`` and ``make link-targets`` were not run on the merged RTL. The long-loop figures above come from the long-loop branch, the constellation figures from the equalizer's and the sequencer's branches, and ``link_track`` last ran to its end on the design before the equalizer's symmetric rounding.
