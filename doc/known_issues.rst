Known issues
============

This is the one list of what fails, misses a target or is not built.
A line that names a check in double back-quotes (for example ``test-link_cold_start``) lets that check fail without failing the run, and the run prints it as known.
Every other failure fails the run.
The figures below name the make target that measured them.
The model link (``make model-link``) runs the bit-exact models of both ends in the link testbench's order of events, and on loop 1 its figures agreed with the RTL link test to within 0.03 dB and 0.5 dB of echo return loss enhancement where both were run.
The model link and the RTL link gave the same figures to the digit on the long impulse, the slave's level step, the crossed pair in PAM-8 and loop5 in PAM-8, PAM-16 and PAM-32, and every replay of one end against the model passes.

Failing checks

The CI lines below give the figures of the runs on the merged design that are named in each line. Checks outside CI are run by the make target the line names.

* ``test-link_ppm_plus`` fails on the slave's echo return loss enhancement alone (49.9 dB against 50). With the crystals at +50 and -50 ppm both ends reach data mode at about 176,700 symbols and hold it with no retrain and no suspect beat, and the master gives 33.67 dB and 51.1 dB. The slave gave 51.4 dB before the master's equalizer adapted through the dither stage, which acts on the slave only through the timing of the activation. The cause was not traced.
* ``test-ec_data_mode`` fails on two of its seven windows after a master step. The single step later gives 49.8 dB and the following step to phase 2 47.4 dB, while the other five windows give 50.7 to 52.9 dB and the settled figure is 51.1 dB. The step taps learned between phases 0 and 1 do not fit the step from phase 1 to 2, and the settled level leaves little margin.
* ``test-link_beta_ramp_burst`` fails on its one SNR read after the burst. Software adds 400 to the slave's beta entry 10,000 symbols into data mode and an impulse starts 100 symbols into the ramp. The phase moves one step during the burst and 33 in all, as in the control ``link_beta_ramp``, 858 beats are marked suspect and none is wrong, but the SNR register read once at the end gives 31.75 dB against 33.25 dB before the write (the mean of the last 5,000 symbols is 33.75 dB). This was run on the design before the canceller's dither stage was merged.
* ``test-link_agc_step_master_pam16`` (``make link-extended``, outside CI) fails on the beats in order during the 3 dB rise (12,726 of 20,000, every skipped beat marked suspect) and on the master's PGA code, which is already 0 before the rise (605 ADC samples clip). No beat arrives wrong without the suspect mark since the ADC overload hold (R151), where 26 to 29 did before, and the link holds data mode.
* ``test-link_agc_drop_master_pam16`` (``make link-extended``, outside CI) fails. A 3 dB drop of the far-end level in PAM-16 on loop5 retrains the link on the master's margin (cause 5) at about 155,000 symbols, with no wrong beat (R58).
* ``test-link_pam32`` and ``test-link_crossed_pam32`` (``make link-extended``, outside CI) reach no data mode at the reset entry guard. The master's margin stays low in 3B, the slave times out (cause 3) at about 164,000 symbols and the master follows on the missed marker (cause 9), as the entry guard's weakness below predicts.
* ``test-link_rate7_pam16`` (``make link-extended``, outside CI) fails on the RTL. With the timers at half the slave's phase 1 times out (cause 3) at 52,125 symbols and the master's phase 2 at 72,125, while the model link at the same settings reaches data mode at 82,074 symbols and both ends replay equal to the model over 40,000 symbols at that rate. The cause of the difference between the two link benches was not traced, and the run was stopped at about symbol 75,000.
* ``coverage`` fails on the test plan's cover points alone, as in the last run (91 of 120 bins). The 29 bins left are 25 bins of constellation by rate, the rate bins 6 and 7, the PAM-32 bin and the realign bin ``down``, which no passing test of CI reaches.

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

* The dither stage waits a lead of 256 times ``CFG_EC_STEP.HOLD`` stage counts (16,384 symbols by reset) before its first step, so that every step learns at the gear and error source of data mode, and takes 49,680 symbols at the reset values. The cold start on loop 1 moves from about 143,500 to 176,465 symbols (``make test-link_cold_start``). The lead counts sequencer ticks while the canceller's hold counts adapting passes, so a snapshot in the lead holds the canceller for about 27 passes and the first step then learns nothing (R143). ``burst_arm`` stays low in the stage while the master's equalizer adapts, so an impulse there reaches the equalizer without a freeze, and no impulse case covers the stage (R148). With the master's equalizer adapting, c[-1] follows 60 to 99% of each dither step within its interval, which the specification does not state (R146).
* Step taps learn only on logical taps 0 to 15. On loop 1 at 4 MBd the rest hold 28 to 30 dB less of a step's change, but a loop whose echo spreads further would leave more of the change uncompensated.
* The canceller's coefficients and step taps carry 12 bits below the product's LSB (R42), but the snapshot returns the coefficient without them and the step tap without its 8 lowest bits, and no long-loop run was made on the RTL with them.
* The canceller's full-duplex error is shifted by the exponent of g, so its scale is g over the power of two below it. With the relative step of g at gear 2 the loop3 slave's g settles near 4.03, and a g that falls just below 4.0 at the end of the stage enters full duplex with the canceller's step and error clip 6 dB apart from one that does not (R115). No run has shown the effect, and nothing latches the shift.
* Leakage rounded toward zero at shift 18 reaches only the largest taps and no step tap (R46).
* The slave's flywheel in phase 2 runs on the frequency estimate held at the handover. The handover waits for the estimate to hold within 4 ppm over 2,048 symbols, which stops only an unfinished pull-in, and at gear 2 the M&M integrator wanders by about +-1.5 ppm, so the flywheel can drift up to 8 steps over a 41,000-symbol phase 2 (R23, R32). A lower-noise estimate is not built.
* The master's loop is proportional only, so the slave's flywheel error leaves it offset by that error over its gain, 2 steps at 1.5 ppm against a dead band of 1.5 steps (R24). The slave's integrator runs again at gear 3 from 3A and takes about 50,000 symbols to settle, which moves the master's received phase about two steps later. The master's loop is off through 3A, and c[-1] still lags its phase 2 travel, so it enters data mode 3 to 4 steps early and steps later about 4 times in its first 80,000 symbols, which leaves about 3 dB less echo return loss enhancement in each 50,000 symbols with a step (model link). After that it steps about once in 100,000 symbols between the two step values either side of the detector's zero. A wider dead band, a longer step interval or a lower gear 3 gain does not cut these steps without missing the jitter target (Timing loop, section Starting values).
* The master's loop stays off through 3A but for the dither steps while the slave pulls back its flywheel drift, and a burst in a learning window of the dither stage passes clipped errors into the step taps (R56).
* The level steering in data mode (gain control specification, gain steering) acts only while the monitor's burst detector is active, and the gain watch releases g on a consistent sign of the error against the cursor. A 1,000-symbol impulse 2 to 3 dB above the far end keeps the watch off and the burst on, so the steering can lower g by about 2.5 dB, and in PAM-32 a symbol-level model retrained on the margin at 3 of 3 seeds, which no link run has checked (R120). In PAM-16 and PAM-32 a level step of 0.2 to 0.7 dB, below the steering's window, starts a burst whose freeze holds g until the burst limit retrains the link (R123). The attenuation estimate and the beta index hold through phase 4, so a real change of the loss in data mode is not re-indexed before a retrain.
* An AGC index move in tracking ramps beta with the slave's integrator running, which overshoots by about a quarter step (R27). A decision-error burst during a beta ramp lets the proportional path move the phase without feedback (R29).
* The idle AGC's overload descent waits four tracking intervals, which can still race the loss-of-signal clear at some codes and rates (R49).
* The master's receive-alone loop starts at ``CFG_SEQ.MASTER_LOOP_GEAR``, which is 2 by reset and which software sets to 1 at 2 MBd and below. At 2 the master on loop2 starts where its equalizer does not open the 2-PAM eye in gears 0 and 1, M&M then pulls on wrong decisions, and phase 2 ends below the margin and times out (model link, seeds 1 to 3, every first activation). At 1 the first activation reached data mode at seeds 2 and 3 and timed out at seed 1, where M&M walked the phase 3.5 UI in gear 1 before the eye opened and phase 2 ended at 21.5 dB. The start phase of the master in phase 2 is set by the round trip, so these runs test one start phase of loop2, and no sweep of the start phase over a UI has been run. Nothing moves the master's start phase between attempts.
* The receive-alone stall on loops 2 and 3 has two causes, found by bisection with the models (``make dfe-bisect DFE_BISECT_LOOP=loopN``, Channel, noise and receiver models, section Receive-alone bisection on the long loops). Word lengths and saturation play no part (the unbounded model gives the same figures, and the bit-exact model is within 0.2 dB of a double-precision sign LMS). A decision-directed start away from the M&M lock settles on a wrong solution at 12 to 15 dB, and g's sign-error step, which scales with the input, needs hundreds of thousands of symbols to climb from 2.0 to the 2.9 to 4.2 these loops need. The second is fixed by the relative step of g at gear 2. The first remains: nothing moves the master's start phase, and its phase 2 on loops 2 and 3 ends at 20 to 22.75 dB against the 23 dB margin at some seeds (model link: loop2 seed 3 and loop3 seeds 1 and 3 time out in phase 2). Training on a regenerated far-end reference was modelled and withdrawn, because at the M&M lock it changed nothing and on the silent line it relocked through the receiver's own FBF (R104 to R112).
* The slave leaves phase 1 only on a margin flag that has been up for a loss-of-signal time, so a flag that rises on the silent line after the residual power has fallen no longer ends phase 1. A flag that rises within the residual power's averaging time after the master goes silent can still count, and between the master going silent and the slave's loss-of-signal flag the slave's equalizer still adapts on noise.
* The margin age starts at the first tick with the flag high and does not ask that it stay high, so a single high tick early in the stage counts at loss of signal. A continuous run was not taken, because the slave's flag flickers near its threshold on loop2. A real margin first reached in the master's last ``los_time`` symbols is refused, and the slave then times out in phase 1.
* A master that resets or retrains while the slave is settled in phase 1 still sends the slave into phase 2. The master now holds its quiet state until the slave's phase 2 has timed out, so the return takes about 80,000 symbols more than a cold start (223,631 symbols after the reset in ``make test-link_reset_phase1_master``), and with every stage at its limit it could take 304,102 symbols, above the 300,000-symbol target (sequencer specification, section Restarts). The master's wait for the slave in phase 2 ends at ``quiet_time`` (4,096 symbols), which leaves 968 symbols over the longest wait measured (3,128 symbols on loop5 at 4 MBd, model link), and a quiet time shortened with the other timers retrains the master before the slave sends (R150). The link tests on shortened timers keep it at its reset value.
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
* The slave's ADC clips about 2,432 samples over the cold start on loop 1 (``make test-link_cold_start``), all before its receive direction opens, so the overload hold marks no beat there.
* Loop5 overloads the slave's ADC below 3 MBd. At 0.5 MBd the slave's PGA reaches code 0 and its slicer SNR stays near 20 dB in phase 1 (model link, ``+loop=loop5 +rate=7``), so a short loop at a low rate cannot carry the larger constellations.
* At rate step 6 on loop1 the master's equalizer opens the eye slowly in its receive-alone stage (slicer SNR 16.5 dB 40,000 symbols into phase 2 with the timers at half), so the stage needs most of the reset ``p2_limit`` at that rate.
* A full-scale ADC word marks up to 105 beats through the overload hold (40 decisions) and the stream's look-ahead, so steady clipping can mark most beats while the link stays up, and no register or saturation count shows the overload (R152). In the PAM-16 level step 7,607 of 40,000 beats were marked. The hold covers the matched filter and the FFE span but ends 9 to 11 decisions after the last decision that used the clipped sample, before the feedback filter forgets a wrong decision. No unmarked wrong beat has been seen (none of 242 at holds of 40 and 128), and no directed single-clip test exists (R153).
* Step-tap learning and the dither stage were run on loop 1 and, in the model link, at rate step 5 alone. The long loops were not run on the RTL with them.

Not built or not run
--------------------

* The whole block's layout on the merged RTL (``make pnr UNIT=gdf_top``, one attempt) misses setup at the slow corner by 0.255 ns, on the register read path from the input port ``i_paddr[4]`` to ``u_regs.read_word_r[5]`` behind the 30% input delay (fast corner 2.480 ns, hold 0.693 and 0.134 ns, no router DRC, 272,207 cells). On the RTL before this round's merge the same flow closed at 0.637 ns, and a merge that still held the canceller's fraction bits closed at 0.375 ns, so the read decode sits near the limit and moves with placement. The fix belongs in the register file's read path and is not built. The unit layouts and their equivalence proofs passed on the RTL before the merge and were not run again. The routed netlist of the whole block is not proved equal to its RTL (``make equiv UNIT=gdf_top`` gave no answer in 3,600 s, exit 2, and again in 2,034 s with the reset named), there is no LVS, and the KLayout DRC deck ran on ``gdf_mon`` alone (pass).
* The cover runs at rate steps 6 and 7 (``make link-extended``) were checked on the model link alone and not run on the RTL. The four of CI passed on the RTL of this design.
* The netlist replay (``make gate-replay``) passed on the netlist of the RTL before this round's merge (data mode at symbol 142,118, 25,026,671 checks, about 40 minutes on a loaded machine) and was not run on the merged netlist. The gate-level reset passes on the merged netlist.
* ``make link-loops``, ``make link-extended`` and ``make link-targets`` were not run on the merged RTL. The long-loop figures above come from the long-loop branch, the constellation figures from the equalizer's and the sequencer's branches, and ``link_track`` last ran to its end on the design before the equalizer's symmetric rounding.
