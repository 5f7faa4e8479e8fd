Known issues
============

This is the one list of what fails, misses a target or is not built.
A failing check of CI fails the run unless its line below excuses each check line that failed in its log.
Such a line begins with the check's name in double back-quotes and gives the excused check lines below it, word for word with their figures, one nested bullet each, and the run then prints the check as known (Continuous integration, section Known failures).
Every other failure fails the run.
The figures below name the make target that measured them.
The model link (``make model-link``) runs the bit-exact models of both ends in the link testbench's order of events, and on loop 1 its figures agreed with the RTL link test to within 0.03 dB and 0.5 dB of echo return loss enhancement where both were run.
The model link and the RTL link gave the same figures to the digit on the long impulse, the slave's level step, the crossed pair in PAM-8 and loop5 in PAM-8, PAM-16 and PAM-32, and every replay of one end against the model passes.

Failing checks

Entries of CI checks give the figures of the CI run on the release RTL (commit 5463f85), and entries of checks outside CI name their make target and the design they ran on.

* ``test-link_ppm_plus`` fails on the slave's echo return loss enhancement alone (49.9 dB against 50). With the crystals at +50 and -50 ppm both ends reach data mode at 176,674 and 176,612 symbols and hold it with no retrain and no suspect beat, the master gives 33.67 dB and 51.1 dB and the slave 33.72 dB. The model link gives the same figures to the digit (``make model-link MODEL_LINK_ARGS="+ppm_master=50 +ppm_slave=-50"``). There the slave's figure lies between 49.9 and 51.6 dB at seeds 1 to 3 in both crystal directions and with ``LEAK_INTERVAL`` at 253 or 254, against 51.4 to 52.0 dB with the crystals 50 ppm apart, so 49.9 dB is the low end of that spread. The window opens while the slave's canceller is still settling in data mode (its tenths rise from 47.2 to 52.6 dB, and a window that starts 61,440 symbols after data mode instead of 10,000 gives 52.3 to 53.2 dB in three runs), and with its crystal 100 ppm off the slave steps about every 78 symbols, so that the first 8 residuals after its own steps hold 22 to 25% of the echo left, against 13 to 14% at 50 ppm. The window holds no realign and no clipped ADC sample. A model with the master's equalizer held through the dither stage again brings the slave into data mode at the same symbol and gives 50.6 dB, so the master's adaptation there is not the cause.

  - ``slave: echo return loss enhancement 49.9 dB, at least 50 dB``

* ``test-ec_data_mode`` fails on two of its seven windows after a master step. The single step later gives 49.8 dB and the following step to phase 2 47.4 dB, while the other five windows give 50.7 to 52.9 dB and the settled figure is 51.1 dB. The step taps learned between phases 0 and 1 do not fit the step from phase 1 to 2, and the settled level leaves little margin.

  - ``single step later to phase 1: ERLE 49.8 dB, at least 50 dB``
  - ``single step later to phase 2: ERLE 47.4 dB, at least 50 dB``

* ``test-link_agc_step_master_pam16`` (``make link-extended``, outside CI, release RTL) fails 7 of its 27 checks. The master's PGA code is already 0 before the 3 dB rise of the far-end level in PAM-16 on loop5 (639 ADC samples clip), the master retrains on its margin (cause 5) at about 207,000 symbols and the slave follows (cause 4). 3,223 and 12,434 beats arrive marked suspect and none wrong without the mark (R151).
* ``test-link_agc_drop_master_pam16`` (``make link-extended``, outside CI, release RTL) fails 6 of its 27 checks. A 3 dB drop of the far-end level in PAM-16 on loop5 retrains the master on its margin (cause 5) at about 187,000 symbols and the slave follows (cause 4), with no wrong beat without the mark (R58).
* ``test-link_pam32`` and ``test-link_crossed_pam32`` (``make link-extended``, outside CI, release RTL) reach no data mode at the reset entry guard. The master's margin stays low in 3B, the slave times out (cause 3) at about 244,000 symbols and the master follows on the missed marker (cause 9) at about 245,000, as the entry guard's weakness below predicts.
* ``coverage-points`` fails on the test plan's cover points alone (92 of 120 bins in the CI run on the release RTL, ``.ci/run``). The check ``coverage`` passes there, with every unit at 93.8% or more of its lines and branches and 99.4% of lines and 99.1% of branches in all. The 28 bins left are 24 bins of constellation by rate, the rate bins 6 and 7, the PAM-32 bin and the realign bin ``down``, which no passing test of CI reaches.

  - ``cg_data_mode.rate: 6 of 8 bins hit``
  - ``cg_data_mode.constellation: 3 of 4 bins hit``
  - ``cg_data_mode.constellation_by_rate: 8 of 32 bins hit``
  - ``cg_realign.direction: 1 of 2 bins hit``

* ``test-dfe_gear2_noise`` (``make test-dfe_gear2_noise``, outside CI) fails on its recovery checks (R169). At gear 2 on a silent line whose noise reaches the equalizer 13.6 dB below the far end's normalized level, g rises from 2.0 to 9.8 to 12.7 at seeds 1 to 3, with 27 to 31% of the decisions beyond the outer boundary. When the far end's 2-PAM arrives, 70 to 80% of the decisions lie beyond the boundary, so few updates of g are enabled, and g is still 5.1 to 7.9 against 1.25 at the end of gear 2, with 122 to 140 decision errors in the last 1,000 decisions. The RTL follows the model at every decision.

Missed targets

* Reference loops 2 to 4 at their own rates, on the release RTL with each rate's beta table (``make link-loop2``, ``link-loop3``, ``link-loop4``, seed 1). No long loop meets every target. Loop2 reaches data mode at 192,181 and 192,126 symbols and holds it with no wrong beat, but gives 24.66 and 25.92 dB against the model's 28.65 dB, marks 25,157 of the slave's beats and 261 of the master's suspect, and the master's RMS jitter is 2.55/128 UI. Its echo return loss enhancement meets the target (51.9 and 54.9 dB). Loop3 reaches data mode at 196,807 (master) and 196,747 symbols (slave) at 24.26 and 27.27 dB against the model's 28.47 dB (52.8 and 55.6 dB of echo return loss enhancement over the 28,000 and 30,000 symbols before the retrain, no wrong beat, 1,819 of the master's and 14,163 of the slave's beats marked suspect), and the master retrains on its margin (cause 5) at about 235,000 symbols, with no second data mode before the run's end. Loop4 reaches data mode at 173,068 and 173,021 symbols and holds it with no retrain and no suspect or wrong beat, with 63.2 and 57.5 dB of echo return loss enhancement and 0.76/128 UI of RMS jitter at both ends. The slave gives 29.98 dB against the model's 29.59 dB, and the master 30.26 dB, 0.67 dB above it, so the SNR check fails on the master. The receiver model adds residual echo at exactly the 50 dB target of echo return loss enhancement, which on this loop lies only 2.4 dB below the other noise at the slicer, while the cancellers reach 63.2 and 57.5 dB. At each end's measured figure the model gives 31.54 and 31.22 dB at its MMSE-optimal phase, so the link lies 1.2 to 1.3 dB below the model there, which the check does not show. A check against the model at each end's own echo return loss enhancement, with 50 dB as the floor only, is not built. The bisection with the models (Channel, noise and receiver models, section Data-mode loss on the long loops, ``make model-link-fit``) splits the loss into three parts: the tracking point, which lies 0.70 to 0.99 dB below the model's MMSE-optimal phase on loops 2 to 4 and for which no path to the MMSE-optimal phase is built; each end's equalizer, which leaves its receive-alone stage unconverged and converges in full duplex only at gear 3, so that c[-1] holds the phase 5 to 11 steps early (0.3 to 2.5 dB); and the master's own phase steps, each of which takes its echo return loss enhancement from about 58 to 47 dB on loop4. The front end, residual echo, clipping, jitter, word lengths, the FFE's length and the FBF's span cost at most 0.3 dB together. Re-acquiring at gear 2 at the start of full duplex was reviewed and withdrawn (R135 to R138). On the model link at seeds 1 to 3 (sequencer's restart rules, before the canceller's dither stage), loop2 at seed 3 reached no data mode, loop3 at seed 2 and loop4 at seed 3 only in the second activation.
* Data constellations past PAM-4 on the short loops (``make link-extended``, outside CI, release RTL). PAM-8 on loop 1 holds data mode straight and crossed with no beat suspect, at 33.69 and 33.88 dB (``test-link_pam8``) and 33.71 and 33.93 dB (``test-link_crossed_pam8``), but with 49.0 and 49.4 dB and 47.9 and 48.7 dB of echo return loss enhancement over their 50,000 and 20,000 symbols, below the 50 dB target, which these tests print and do not gate. PAM-16 on loop5 holds straight and crossed (``test-link_pam16``: 43.48 and 43.32 dB, ``test-link_crossed_pam16``: 43.60 and 43.11 dB), 1.1 to 1.5 dB below the model's 44.65 dB, with 40.3 to 41.1 dB of echo return loss enhancement, and the crossed run marks 103 of the master's beats suspect. PAM-32 reaches no data mode at the reset entry guard (see the failing checks). On loop5 in PAM-16 the model link gives 43.57 and 43.43 dB, 44.0 dB with an ideal canceller, and 45.4 to 45.6 dB from the decisions with the line noise off as well, against 44.99 dB for the equalizer alone (``make dfe-channel``), so about 1.1 dB lies outside the canceller (front end, x scale, timing or the +2.25/128 UI phase offset) and was not split further (model link on the design before the canceller's dither stage).
* The larger constellations' level steps (``test-link_agc_step_master_pam16`` and ``test-link_agc_drop_master_pam16``, see the failing checks).
* The half-hour aim for CI. On a fresh clone of commit 7d0d539 ``make ci`` took 2,477 s and 16,535 processor seconds (``.ci/run``), against 1,402 s and 9,379 processor seconds for the same checks but mutant rows m33 and m34 on commit a5d1a15 (Continuous integration, section Wall time).

Design weaknesses
-----------------

* The dither stage waits a lead of 256 times ``CFG_EC_STEP.HOLD`` stage counts (16,384 symbols by reset) before its first step, so that every step learns at the gear and error source of data mode, and takes 49,680 symbols at the reset values. The stage adds about 33,000 symbols to the cold start on loop 1 (176,465 symbols, ``make test-link_cold_start``). The lead counts sequencer ticks while the canceller's hold counts adapting passes, so a snapshot in the lead holds the canceller for about 27 passes and the first step then learns nothing (R143). ``burst_arm`` stays low in the stage while the master's equalizer adapts, so an impulse there reaches the equalizer without a freeze, and no impulse case covers the stage (R148). With the master's equalizer adapting, c[-1] follows 60 to 99% of each dither step within its interval, which the specification does not state (R146).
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
* The slave leaves phase 1 only on a margin flag that has been up for a loss-of-signal time, so a flag that rises on the silent line after the residual power has fallen does not end phase 1. A flag that rises within the residual power's averaging time after the master goes silent can still count, and between the master going silent and the slave's loss-of-signal flag the slave's equalizer still adapts on noise.
* The margin age starts at the first tick with the flag high and does not ask that it stay high, so a single high tick early in the stage counts at loss of signal. A continuous run was not taken, because the slave's flag flickers near its threshold on loop2. A real margin first reached in the master's last ``los_time`` symbols is refused, and the slave then times out in phase 1.
* A master that resets or retrains while the slave is settled in phase 1 still sends the slave into phase 2. The master holds its quiet state until the slave's phase 2 has timed out, so the return takes about 80,000 symbols more than a cold start (256,663 symbols after the reset in ``make test-link_reset_phase1_master`` and 256,804 after a retrain command in ``test-link_retrain_phase1_master`` on the release RTL, where the dither stage is longer), and with every stage at its limit it could take up to 368,198 symbols (84,097 to the master's new phase 1 and 284,101 for a cold start with every stage at its limit), above the 300,000-symbol target (sequencer specification, section Restarts). The master's wait for the slave in phase 2 ends at ``quiet_time`` (4,096 symbols), which leaves 968 symbols over the longest wait measured (3,128 symbols on loop5 at 4 MBd, model link), and a quiet time shortened with the other timers retrains the master before the slave sends (R150). The link tests on shortened timers keep it at its reset value.
* On loops 2 to 4 with NEXT the model's MMSE-optimal phase lies 105 to 108 steps before the tracking optimum next to the M&M lock, with 0.7 to 0.9 dB more SNR. The beta tables and the SNR gate of the loop runs use the tracking optimum, which is the MMSE-optimal phase on loop1 and loop5 alone. The sequencer has no walk for loops on which the sign-LMS equalizer cannot follow the phase to a farther tracking point.
* At 4 MBd the equalizer does not settle from its decision-directed start on any cable past 33 dB of loss at 2 MHz, so beta table indices 6 to 15 hold the entry of index 5. Tables for 2, 1 and 0.5 MBd are generated for software to write (``sw/beta_table_rate3.txt``, ``rate5`` and ``rate7``), and each copies its unmeasured indices from the nearest measured one. On loop2 the two ends settle at different indices.
* The equalizer's leakage truncates toward zero at shift 18, so c below 1/16 and b below 1/8 of a level per level never leak. A drift of the small taps is bounded only by that size.
* The equalizer's data-mode settling does not restart at the master's own phase steps, so after a step the FBF follows the new phase at the settled step.
* The canceller places a master step by the rule that the front end moves every ADC strobe after the cycle of ``i_phase_ack``. The interface's front end section says only that a step moves every later strobe, so a front end that also moves the strobe of the acknowledge cycle makes the compensation one symbol late in some cases. A snapshot hold defers a step's compensation to the first pass after the hold.
* Nothing compensates a slave's own steps. The loop model puts their echo error at about -52 dB on average at 100 ppm (R47).
* A far end that misses a transmit marker retrains with ``CAUSE_MISSED_MARKER`` (9) at most 547 symbols after the marker (model link ``+miss_marker=slave`` and ``master``: 488 and 486 symbols). The opening end follows on loss of signal about 2,700 symbols later, and what it sends in between reaches no receiver (3,086 symbols in those runs). A far end that goes quiet in phase 3B, or a burst of about 465 symbols there, also reports cause 9. Every beat decoded from a silent line arrives with the suspect mark, and so do the last 64 beats of every receive opening that a retrain ends (a reset discards them) and up to 64 real beats before a far end falls silent (stream specification).
* The check that two ready ends both switch (formal ``seq_pair``) is bounded to 48 cycles with a stand-in detector, and it assumes that no detector reports the ready word or the marker before phase 3B unless the far end sends it.
* The monitor's silence detector needs the silent line's floor at least 15 dB under the data-mode residual over the first 60 symbols of the silence. On loops 1, 2 and 5 it was 37.0 to 51.5 dB under, and the detector rose 17 to 31 decisions into its 64-decision budget (``make model-link MODEL_LINK_ARGS="+silence=master"``, ten runs on the design before this round's merge). Loop 4 held data mode too briefly in those runs to measure, loop3 reached none, and no distribution over many resets was taken. A drop of the far-end level by 12 dB within a few tens of symbols that is not a silence marks every beat until loss of signal 8,192 symbols later and a retrain (cause 4). No top-level impulse-train run was made.
* At the reset entry guard (``CFG_MON0.ENTRY_GUARD`` 3, 2.5 dB) PAM-32 on loop5 reaches no data mode, because its SNR before the switch (about 43 dB) stays below the entry threshold (model link, ``+loop=loop5 +const=4``). Software must write the guard to 0 for PAM-32 on a short loop, which gave data mode at 144,883 symbols with the margin dips of the PAM-32 line above (R88). PAM-8 on loop 1 with the guard still shows 9, 6 and 3 margin dips at the master at seeds 1 to 3 in its first 10,000 symbols of data, from an MSE rise of about 2.3 dB after the switch (``make model-link MODEL_LINK_ARGS="+const=2 +seed=N +settle=0"``).
* The specification's steady frequency band may begin on an estimate at the integrator's bound, and with ``freq_window`` 0 a pinned estimate hands over.
* Hold repair stops at the router's buffer limit in the whole block and in the larger units, and every layout keeps only 0.086 to 0.199 ns of hold slack at the fast corner (0.126 ns in the whole block on the release RTL), above zero but below the 0.2 ns margin that the layout settings ask for (Physical design).
* A harness build skips its whole run, the C++ compile included, when no Verilog input or option has changed, so a change to a testbench's or model's C++ file alone keeps the old binary. The harness's build folder must be removed after such a change.
* The equalizer's relative step of g at gear 2 leaves short cables at 0.5 MBd 5 to 11 dB below the model in the beta sweep (550 to 1,650 m do not settle, so beta table indices 0 to 4 at that rate copy index 5), and the 400 m cable at 1 MBd 5.4 dB below (R114). Its floor at ``g_init``/2 stops g collapsing, but from a start where most decisions are wrong the equalizer can still settle one symbol late, and the floor lifts a g that a release or steer took below it one decision later (R117).
* The FFE's data-mode settling was not run on loops 2 to 4 or with the crystals 100 ppm apart (R100, R101), and in PAM-8 on loop 1 the settled FFE costs the master 0.2 to 0.4 dB (``make test-link_pam8``, 32.36 against 32.59 dB, on the equalizer branch before this round's merge).
* The slave's ADC clips about 2,432 samples over the cold start on loop 1 (``make test-link_cold_start``), all before its receive direction opens, so the overload hold marks no beat there.
* Loop5 overloads the slave's ADC below 3 MBd. At 0.5 MBd the slave's PGA reaches code 0 and its slicer SNR stays near 20 dB in phase 1 (model link, ``+loop=loop5 +rate=7``), so a short loop at a low rate cannot carry the larger constellations.
* At rate step 6 on loop1 the master's equalizer opens the eye slowly in its receive-alone stage (slicer SNR 16.5 dB 40,000 symbols into phase 2 with the timers at half), so the stage needs most of the reset ``p2_limit`` at that rate.
* A full-scale ADC word marks up to 105 beats through the overload hold (40 decisions) and the stream's look-ahead, so steady clipping can mark most beats while the link stays up, and no register or saturation count shows the overload (R152). In the PAM-16 level step 7,607 of 40,000 beats were marked. The hold covers the matched filter and the FFE span but ends 9 to 11 decisions after the last decision that used the clipped sample, before the feedback filter forgets a wrong decision. No unmarked wrong beat has been seen (none of 242 at holds of 40 and 128), and no directed single-clip test exists (R153).
* Step-tap learning and the dither stage were run on loop 1 and, in the model link, at rate step 5 alone. The long loops were not run on the RTL with them.

* A constellation apply made in the cycle of the receive tick that enters phase 4 is flushed and retrains at the next tick (R159). Between the end of the flush and that tick the transmit port is open, so a beat written after the apply can go out at the old constellation's width, at most one symbol's beat. The window is one cycle an activation, and no test writes a beat into it.
* During the drain of a constellation apply the monitor already judges the margin against the new constellation, so the beats that the applying end receives in those 16 or so symbols can arrive marked suspect. No test checks those beats (R158).
* The interface gives no bound on the delay of ``i_phase_ack``. After a reset the loop issues no request for at least ``quiet_time`` symbols, so only an acknowledge delayed longer than that could be taken for a new request (R165).
* With the freeze ignored by the gear-2 acquisition of g, g can rise on noise in a receive-alone stage before the far end's signal arrives (R169). On the bit-exact equalizer alone at gear 2 over 20,000 silent symbols on loop 1 (``make dfe-channel`` with ``--receive-alone --silence``), noise at the reference levels (16 to 1,130 RMS at the equalizer's input) lets the FBF take over the decisions and g falls to its floor of 1.0, while noise of 1,190 to 8,170 RMS raises g to 2.3 to 13.2, with 13 to 24% of the decisions beyond the outer boundary and never all of them. When the far end then arrives with 12,000 symbols of gear 2 left, g came back within about 10,000 decisions in 13 of 15 runs (32.5 to 33.2 dB against 32.8 dB), and in 2 runs (seed 2 at 1,116 and 1,240 RMS) c[-1] was driven to -10,900 against -3,960 and the SNR stayed at 5.1 and 13.7 dB 30,000 symbols after the arrival. In the same driver a far end silent from symbol 12,000 to 32,000 at the reference noise, returning at gear 3, found g near its floor and gave 4 to 5 dB 28,000 symbols later. Whether the activation can bring a far end back at gear 3 after such a silence was not settled.
* The model link (``make model-link``) sends every DAC sample through the loop response of the current rate, so across a rate change the far end sees the samples sent before it through the wrong response. The link harness keeps each sample's own rate.

Not built or not run

* A path to the model's MMSE-optimal phase on loops 2 to 4 (loss listed above), the master's start-phase retry in phase 2 (R129 to R134), a saturation count and a hold field for the ADC overload (R152), ``burst_arm`` in the master's dither stage (R148), the gear-3 step of g through a burst freeze above PAM-4 (R123), and beta tables generated from the release equalizer (the tables in ``sw/`` are from the equalizer before its gear-3 step of g and the master's adapting dither stage).
* ``make equiv UNIT=gdf_mon`` gives no answer on the monitor's routed netlist since the silence detector. On commit abc5968, whose monitor and package the release keeps, the checker used up its 1,800 s with 2 compare points undecided and 393 registers without a partner (exit 2), so the monitor's layout is not proved equal to its RTL, while its layout passes at both corners. The whole block's routed netlist is not proved equal to its RTL either (no answer within 3,600 s on an earlier RTL), and equivalence is taken unit by unit. There is no LVS, and the KLayout DRC deck ran on ``gdf_mon`` alone, on an earlier layout.
* ``make link-extended``, ``make link-targets`` and ``make link-loops`` ran once each on the release RTL, at seed 1.
* The model link was not run at seeds 2 and 3 on the release design, and no RTL run of the long loops at seeds 2 and 3 was made.
