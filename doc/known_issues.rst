Known issues
============

This is the one list of what fails, misses a target or is not built.
A line that names a check in double back-quotes (for example ``test-link_cold_start``) lets that check fail without failing the run, and the run prints it as known.
Every other failure fails the run.
The figures below are from ``.ci/run`` on a fresh clone unless the line names another target.
The model link (``make model-link``) runs the bit-exact models of both ends in the link testbench's order of events, and its figures agreed with the RTL link test to within 0.03 dB and 0.5 dB of echo return loss enhancement where both were run on this design.

Failing checks
--------------

* ``test-link_cold_start`` fails on the master's targets alone. Both ends reach data mode at 143,445 (master) and 143,391 (slave) symbols and hold it for the whole window with no retrain, no wrong beat and no suspect beat (110,017 and 109,938 beats in order). Over 100,000 symbols the slave meets its targets (slicer SNR 33.63 dB against the model's 33.93 dB within 0.5 dB, echo return loss enhancement 50.5 dB), but the master gives 33.20 dB and 45.1 dB (``make test-link_cold_start`` on this branch after the merge of the regenerated beta table, not yet in ``.ci/run``).
* ``test-link_ppm_plus`` fails on its targets alone. With the crystals at +50 and -50 ppm both ends reach data mode at about 144,100 symbols and hold it with no retrain and no suspect beat, at a slicer SNR of 32.74 and 33.08 dB and an echo return loss enhancement of 44.1 and 50.2 dB.
* ``test-link_ppm_minus`` fails on its targets alone in the same way (data mode at about 144,250 symbols, 32.50 and 33.17 dB, 43.0 and 50.0 dB).
* ``test-link_agc_step_master`` fails on the 3 dB drop of the far-end level. The monitor releases g from the burst freeze, and the master follows the 3 dB rise (PGA code 5 to 1, g 2.25 to 1.60 within about 1,500 symbols), but after the drop most PAM-4 decisions are wrong while the FBF still cancels the postcursors at the old scale, so the released g moves the wrong way and the master retrains with the burst cause (6) at about 179,000 symbols.
* ``test-link_agc_step_slave`` fails in the same way at the slave.
* ``test-ec_data_mode`` fails on all seven of its windows after a master step. With settling on, the canceller reaches 50.8 dB on the DFE error of loop 1 at the reference noise, but every master step restarts the settling, and the 4,096 symbols after each step at gear 3 give 41.2 to 43.3 dB.
* ``test-link_rate2_third_pam8`` (``make link-extended``, outside CI) fails. With seed 1 on loop1 at rate step 2, PAM-8 and every activation timer at a third of its reset value, both ends reach phase 3B (the slave by symbol 43,600 and the master by 49,600, its margin flag up), but the slave's echo-converged flag stays low, so it never sends its ready pattern, and its phase 3B times out (cause 3) at about 57,600 symbols, followed by the master on loss of signal (cause 4). The model link at the same timers reached data mode at 50,104 and 50,061 symbols. The two runs write the configuration at different symbols (the front end took rate step 2 at symbol 7 on the RTL and 1 in the model link), so they are not the same run, and the case was not replayed against the model. The CI runs use half of the timers.
* ``coverage`` fails on the test plan's cover points alone. Every unit is at 93.8% or more of its lines and branches (99.4% and 99.1% in all over 57 passing tests), but 40 of 119 bins stayed unreached before the cover runs at rate steps 2 to 5 joined CI. Those runs pass on the RTL and enter data mode in PAM-8, PAM-16, PAM-4 and PAM-4 at rate steps 2 to 5, which leaves 30 bins unreached: 26 bins of constellation by rate (the 8 of PAM-32, which no run holds, the 6 of rate steps 6 and 7, which ``make link-extended`` reaches, and 12 more that need a cold start each), the rate bins 6 and 7, the PAM-32 bin and the realign bin ``down`` (``o_realign_dir`` low), which no passing test reaches. This count adds the bins that ``make coverage-report`` showed over the four cover runs alone to the 79 of the last CI run, and ``make ci`` was not run with them.

Missed targets
--------------

* Slicer SNR on reference loop 1 at 4 MBd: 33.20 dB at the master and 33.63 dB at the slave over 100,000 symbols of data, against the model's 33.93 dB within 0.5 dB (``make test-link_cold_start``; the model link gives 32.98 and 33.64 dB). Over 500,000 symbols with the crystals 100 ppm apart both ends meet it, at 33.58 and 33.71 dB (``make model-link MODEL_LINK_ARGS="+ppm_master=50 +ppm_slave=-50 +traffic=500000"``). The master misses it over the first 100,000 symbols of data. Before the merge of the regenerated beta table the model link with an ideal canceller gave 33.20 and 33.72 dB, so the master lost about 0.2 dB to residual echo and 0.5 dB more than the slave around its own phase steps. The equalizer alone is 0.28 dB below the model, nearly all of it from the sign-error steps of the FFE and g at gear 3 (``make dfe-channel``, Channel, noise and receiver models, section Equalizer against the model).
* Echo return loss enhancement after activation: 45.1 dB at the master and 50.5 dB at the slave over 100,000 symbols (``make test-link_cold_start``), and 48.5 and 51.3 dB over 500,000 symbols as the canceller's data-mode settling proceeds (``make model-link``, same run as above). The master loses most at its own steps: a master step leaves about 38 dB, and the canceller settles again from gear 3 after each. Step-tap learning is off by reset, because the taps learned in the dither stage, now on the equalizer's error, still miss a step's real change (master 40.8 dB with learning against 43.9 dB without on the model link).
* Mean sampling phase and jitter with all filters adapting and the crystals 100 ppm apart: -0.04/128 UI at the master and +0.12/128 UI at the slave from the model's MMSE-optimal phase over 500,000 symbols, within 2/128, with an RMS jitter of 0.92 and 0.31/128 UI, within 1/128 (``make model-link``, same run as above). Over the 100,000 symbols of ``make test-link_cold_start`` the master's RMS jitter is 1.23/128 UI. The equalizer's rounded steps and leakage moved its settled c[-1] at the tracking phase by about -41 Q2.14 LSB on loop 1 (``make dfe-channel``), and the beta table was not generated again for it. The RTL run of ``make link-targets`` was not repeated on this design, so the item stays until it is. The Mueller and Mueller drift of the same run with ``CFG_SEQ.TRACK_MM_Z`` (not gated) leaves the mean phase +29.2 and +27.9/128 UI from the optimum, with an RMS jitter of 1.11 and 6.19/128 UI.
* Reference loops 2 to 4 at their own rates (model link, each rate's beta table and ``CFG_SEQ.MASTER_LOOP_GEAR`` at 1, 100,000 symbols of data): loops 2 and 4 now reach data mode in most first activations, but no loop meets its SNR target, and loop3 reaches no data mode. The rows give every run. Two runs at seed 1 differ only in the few cycles that the register write takes at the start, and they show how much the outcome on these loops depends on small differences. With the reset value 2 the first activation on loop2 timed out in phase 2 at seeds 1, 2 and 3, and loop4 at seed 2 reached data mode at 165,199 symbols. ``make link-loop3`` and ``link-loop4`` were not run on the RTL of this design.

  .. list-table::
     :header-rows: 1

     * - loop, rate, seed
       - data mode (master)
       - slicer SNR, master and slave (model)
       - echo return loss enhancement
       - phase from the model's optimum
     * - loop2, 2 MBd, 1
       - 185,266 symbols, no retrain over 120,000 symbols, 23,399 master beats marked suspect
       - 25.19 and 25.12 dB (27.84 dB)
       - 44.5 and 51.3 dB
       - +0.58 and +1.31/128 UI
     * - loop2, 2 MBd, 1 (register written)
       - none in 300,000 symbols (phase 2 timed out at 144,096 after M&M walked the phase 3.5 UI in gear 1, then phase 3A at 281,811)
       - not measured
       - not measured
       - not measured
     * - loop2, 2 MBd, 2
       - 185,587 symbols, no retrain, 21,389 master beats marked suspect
       - 24.80 and 25.31 dB
       - 45.2 and 51.7 dB
       - +2.09 and +1.01/128 UI
     * - loop2, 2 MBd, 3
       - 174,463 symbols, no retrain, 18,731 master beats marked suspect
       - 24.97 and 25.77 dB
       - 45.9 and 52.2 dB
       - +1.32 and -0.59/128 UI
     * - loop3, 1 MBd, 1
       - none (phase timeouts in every activation, see the design weaknesses)
       - not measured (27.55 dB)
       - not measured
       - not measured
     * - loop4, 0.5 MBd, 1
       - 141,851 symbols, no retrain, 15,466 master beats marked suspect
       - 25.93 and 27.15 dB (28.89 dB)
       - 46.8 and 54.5 dB
       - -9.24 and -9.87/128 UI
     * - loop4, 0.5 MBd, 1 (register written)
       - none (the slave's phase 3B timed out at 163,278 with its 2-PAM SNR at 19.5 to 22.5 dB)
       - not measured
       - not measured
       - not measured
     * - loop4, 0.5 MBd, 2
       - 141,294 symbols, then the slave retrained on its margin (cause 5) at 147,458 with its slicer SNR at 22.5 to 24 dB, and the run ended in phase 2
       - not measured
       - not measured
       - not measured

  Before this change loop4 reached data mode at 147,761 symbols and the master retrained on its margin at 199,258, at 23.96 dB against the model's 28.89 dB and 15.15 steps early. Its loop started at gear 2 on an equalizer that had adapted for 12,000 symbols at an unlocked phase, and it ended its travel 15 steps from the optimum. From gear 1 it ended about 9 steps early and held data mode at seed 1, but the SNR of both ends stays 1.7 to 3 dB under the model on loops 2 and 4, and at seed 2 the slave's margin retrained the link soon after data mode.

* Data constellations past PAM-4 with the equalizer's rounded steps and FBF settling (model link, ``+const=N`` with the constellation code N, 2 for PAM-8, 3 for PAM-16 and 4 for PAM-32). PAM-16 on loop5 holds data mode with no suspect beat and no margin dip at 43.09 and 42.95 dB against the model's 44.65 dB, with echo return loss enhancement 40.7 and 40.8 dB. With the ideal canceller it gives 43.49 and 43.20 dB, so about 1.3 dB of the gap is the equalizer's own and 0.3 dB the canceller's. In the ideal-canceller run neither more FBF settling (up to 5, 43.38 and 43.25 dB) nor a slower g at gear 3 (shift 11, 43.25 and 43.29 dB) gains anything, and a settled FFE gained up to 0.35 dB in an earlier trial but disturbs the master's loop (Channel, noise and receiver models, section Equalizer against the model). PAM-32 on loop5 holds data mode with no retrain at 43.31 and 43.29 dB, but that is within 1 dB of the PAM-32 margin threshold (42.4 dB), so the margin flag falls 259 and 239 times and a quarter of the beats arrive marked suspect. PAM-8 on loop 1 retrains on the master's margin 4,013 symbols after data mode at seed 1 and holds at seed 3 with 146 margin dips at the master (31.93 and 33.85 dB). In both the master enters PAM-8 at 27 to 29 dB, below the PAM-8 threshold of 30.2 dB, while its canceller is still settling, and the same run with settling off or leakage shift 16 retrains in the same way. These runs were taken before the merge of the regenerated beta table, and ``make link-extended`` was not run on the RTL with this change.
* Data constellations past PAM-4 before the equalizer's change (``make link-extended`` and the model link at the same settings, Link testbench, section Data constellations). Every constellation reaches data mode straight and crossed, but PAM-32 does not hold it on loop5 either way: straight, the slave retrains on its margin (cause 5) at 149,033 symbols, 6,800 symbols into data mode, and crossed, the master does so at 170,368 with 16,470 of 17,744 beats marked suspect. The block reaches about 41.2 dB on loop5 against the model's 44.65 dB and the PAM-32 threshold near 42 dB. PAM-16 on loop5 holds, at 41.10 and 41.41 dB (crossed 41.23 and 41.65 dB), with echo return loss enhancement near 40 dB and 155 suspect beats at the slave. ``test-link_pam8`` fails on the RTL (seed 1, loop1, data mode at 149,980 and 149,926 symbols): in the 10,000 symbols of data before its window only 1,219 beats from the slave arrive unmarked, because the master's margin flag falls at every dip after its own phase steps (its SNR is 1 to 3 dB above the PAM-8 threshold near 30 dB), and 10,676 beats are marked suspect in all. No beat is wrong, and the model link gives the same cycle count and figures.
* The CI run took 1,975 and 2,006 s for ``make ci`` in two runs on this 8-core machine against the half hour it aims at, with other work on the machine (``.ci/run``). The longest chain is the link build followed by the cold start and the cases forked from it (Continuous integration notes).
* Whole block synthesis (``make synth``): 188,182 cells, and the synthesis tool's layout estimate meets the 10.42 ns clock with only 0.04 ns to spare. By ideal clocks before repair the worst slack is -2.92 ns, on the first stage of the canceller's adder tree, followed by the front end near -2.28 ns.

Design weaknesses
-----------------

* The step taps are built and tested on the canceller's own testbench, but their learning is off by reset (see the echo item above), so a master step in data mode is not compensated. On a loop where the echo is far above the far-end signal an uncompensated step can start a decision-error burst (design review R53).
* The canceller carries no bits below the coefficient LSB that the product uses, so an error below 2^(mu - 1) line LSB moves no coefficient. At the settled shift 12 that is 2,048 line LSB, and on the long loops, where the DFE error lies about 60 dB below the echo, already gear 3 stops (R42).
* Leakage rounded toward zero at shift 18 reaches only the largest taps and no step tap (R46).
* The slave's flywheel in phase 2 runs on the frequency estimate held at the handover. The handover waits for the estimate to hold within 4 ppm over 2,048 symbols, which stops only an unfinished pull-in, and at gear 2 the M&M integrator wanders by about +-1.5 ppm, so the flywheel can drift up to 8 steps over a 41,000-symbol phase 2 (R23, R32). A lower-noise estimate is not built.
* The master's loop is proportional only, so the slave's flywheel error leaves it offset by that error over its gain, 2 steps at 1.5 ppm against a dead band of 1.5 steps (R24). The slave's integrator runs again at gear 3 from 3A and takes about 50,000 symbols to settle, which moves both received phases by about one step early in data mode.
* The master's equalizer and loop stay frozen through 3A while the slave pulls back its flywheel drift (R55), and a burst in a learning window of the dither stage passes clipped errors into the step taps (R56).
* The gain release is decision-directed. A level drop that leaves most decisions wrong (3 dB in PAM-4 on loop 1) is not followed, a step of 0.4 to 1.5 dB raises no burst and so no release while the margin can stay low, and past PAM-4 the release is off, so a level step there retrains at the burst limit (R36 to R38). A decision-free estimate of the gain error is not built. A pure level step also moves the attenuation estimate with g, so the beta index can move although the optimal phase did not change (R40). The burst limit is now 4,000 decisions, so a real burst that does not end retrains later than before.
* An AGC index move in tracking ramps beta with the slave's integrator running, which overshoots by about a quarter step (R27). A decision-error burst during a beta ramp lets the proportional path move the phase without feedback (R29).
* The idle AGC's overload descent waits four tracking intervals, which can still race the loss-of-signal clear at some codes and rates (R49).
* The master's receive-alone loop starts at ``CFG_SEQ.MASTER_LOOP_GEAR``, which is 2 by reset and which software sets to 1 at 2 MBd and below. At 2 the master on loop2 starts where its equalizer does not open the 2-PAM eye in gears 0 and 1, M&M then pulls on wrong decisions, and phase 2 ends below the margin and times out (model link, seeds 1 to 3, every first activation). At 1 the first activation reached data mode at seeds 2 and 3 and timed out at seed 1, where M&M walked the phase 3.5 UI in gear 1 before the eye opened and phase 2 ended at 21.5 dB. The start phase of the master in phase 2 is set by the round trip, so these runs test one start phase of loop2, and no sweep of the start phase over a UI has been run. Nothing moves the master's start phase between attempts.
* On loop3 at 1 MBd the equalizers of both ends do not open the 2-PAM eye from their decision-directed start. At the reset loop gains the slave's M&M in phase 1 then integrates wrong decisions to the frequency bound and its phase runs away (1,223 steps in 60,000 symbols). With slower gear-1 shifts (proportional 5 to 7, integral 8 to 12) the phase follows the crystals, but both receive-alone equalizers stall at a slicer SNR of 12 to 13 dB against the model's 27.55 dB, also with the equalizer's gear 0 and 1 steps two shifts slower or with leakage off. A search of the phase in quarter-UI jumps with the loop held at gear 0 found no phase where the eye opened, and on loop2 it let g collapse at the slave. The cause lies in the equalizer's convergence at this loop and is not found.
* The slave leaves phase 1 only on a margin flag that has been up for a loss-of-signal time, so a flag that rises on the silent line after the residual power has fallen no longer ends phase 1. A flag that rises within the residual power's averaging time after the master goes silent can still count, and between the master going silent and the slave's loss-of-signal flag the slave's equalizer still adapts on noise.
* The margin age starts at the first tick with the flag high and does not ask that it stay high, so a single high tick early in the stage counts at loss of signal. A continuous run was not taken, because the slave's flag flickers near its threshold on loop2. A real margin first reached in the master's last ``los_time`` symbols is refused, and the slave then times out in phase 1.
* A master that resets or retrains while the slave is in its ADAPT stage falls silent as at the end of phase 1, so a slave with margin counted enters phase 2 and sends while the master starts again, and the link loses both ends' phase timers before it trains. The rule is as before the margin age.
* On loops 2 to 4 with NEXT the model's MMSE-optimal phase lies 105 to 108 steps before the tracking optimum next to the M&M lock, with 0.7 to 0.9 dB more SNR. The beta tables and the SNR gate of the loop runs use the tracking optimum, which is the MMSE-optimal phase on loop1 and loop5 alone. The sequencer has no walk for loops on which the sign-LMS equalizer cannot follow the phase to a farther tracking point.
* At 4 MBd the equalizer does not settle from its decision-directed start on any cable past 33 dB of loss at 2 MHz, so beta table indices 6 to 15 hold the entry of index 5. Tables for 2, 1 and 0.5 MBd are generated for software to write (``sw/beta_table_rate3.txt``, ``rate5`` and ``rate7``), and each copies its unmeasured indices from the nearest measured one. On loop2 the two ends settle at different indices.
* The equalizer converges slowly when the normalization leaves its input near half the target's mean square, because g must climb from 2.0 to about 3.1 and the FFE follows it. On loop 1 the equalizer alone gives 25.9 dB 70,000 symbols into gear 3 and reaches its final 33.7 dB only after about 400,000 (``make dfe-channel DFE_CHANNEL_ARGS="--norm-scale 0.5 --symbols 1000000"``).
* The equalizer's leakage truncates toward zero at shift 18, so c below 1/16 and b below 1/8 of a level per level never leak. A drift of the small taps is bounded only by that size.
* The equalizer's data-mode settling does not restart at the master's own phase steps, so after a step the FBF follows the new phase at the settled step.
* The canceller places a master step by the rule that the front end moves every ADC strobe after the cycle of ``i_phase_ack``. The interface's front end section says only that a step moves every later strobe, so a front end that also moves the strobe of the acknowledge cycle makes the compensation one symbol late in some cases. A snapshot hold defers a step's compensation to the first pass after the hold.
* Nothing compensates a slave's own steps. The loop model puts their echo error at about -52 dB on average at 100 ppm (R47).
* A transmit opening whose marker the far end does not find opens no receive direction there, so its beats are lost until both ends retrain on their phase timers. The beats that one end sends after the far end's receive direction has closed are lost, and after the far end goes quiet the receiving end delivers beats decoded from the silent line without the suspect mark until its monitor sees the silence.
* The check that two ready ends both switch (formal ``seq_pair``) is bounded to 48 cycles with a stand-in detector, and it assumes that no detector reports the ready word or the marker before phase 3B unless the far end sends it.
* ``gdf_seq.sv`` is about 850 lines, past the size at which the house style splits a module.
* Loop5 overloads the slave's ADC below 3 MBd. At 0.5 MBd the slave's PGA reaches code 0 and its slicer SNR stays near 20 dB in phase 1 (model link, ``+loop=loop5 +rate=7``), so a short loop at a low rate cannot carry the larger constellations.
* At rate step 6 on loop1 the master's equalizer opens the eye slowly in its receive-alone stage (slicer SNR 16.5 dB 40,000 symbols into phase 2 with the timers at half), so the stage needs most of the reset ``p2_limit`` at that rate.

Not built or not run
--------------------

* No layout of the whole block, no equivalence check of the whole block, no LVS and no full sign-off DRC (see the physical design notes). The monitor's layout was taken with one snapshot macro, and it now has two. The canceller and the equalizer were not laid out again after this round's changes.
* The cover runs at rate steps 6 and 7 (``make link-extended``) were checked on the model link alone and not run on the RTL.
* ``make link-targets`` and ``make link-loops`` were not run on the RTL of this design. Of ``make link-extended`` only ``link_pam8`` ran to its end on the RTL.
