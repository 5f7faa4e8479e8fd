Known issues
============

This is the one list of what fails, misses a target or is not built.
A line that names a check in double back-quotes (for example ``test-link_cold_start``) lets that check fail without failing the run, and the run prints it as known.
Every other failure fails the run.
The figures below are from ``.ci/run`` on a fresh clone unless the line names another target.
The model link (``make model-link``) runs the bit-exact models of both ends in the link testbench's order of events, and its figures agreed with the RTL link test to within 0.03 dB and 0.5 dB of echo return loss enhancement where both were run on this design.

Failing checks
--------------

* ``test-link_cold_start`` fails on its targets alone. Both ends reach data mode at 144,041 (master) and 143,987 (slave) symbols and hold it for the whole window with no retrain, no wrong beat and no suspect beat (110,016 and 109,938 beats in order), but over 100,000 symbols the slicer SNR is 33.01 dB at the master and 33.09 dB at the slave against the model's 33.93 dB within 0.5 dB, and the echo return loss enhancement is 47.8 dB at the master and 49.8 dB at the slave against 50 dB.
* ``test-link_ppm_plus`` fails on its targets alone. With the crystals at +50 and -50 ppm both ends reach data mode at about 144,100 symbols and hold it with no retrain and no suspect beat, at a slicer SNR of 32.74 and 33.08 dB and an echo return loss enhancement of 44.1 and 50.2 dB.
* ``test-link_ppm_minus`` fails on its targets alone in the same way (data mode at about 144,250 symbols, 32.50 and 33.17 dB, 43.0 and 50.0 dB).
* ``test-link_agc_step_master`` fails on the 3 dB drop of the far-end level. The monitor releases g from the burst freeze, and the master follows the 3 dB rise (PGA code 5 to 1, g 2.25 to 1.60 within about 1,500 symbols), but after the drop most PAM-4 decisions are wrong while the FBF still cancels the postcursors at the old scale, so the released g moves the wrong way and the master retrains with the burst cause (6) at about 179,000 symbols.
* ``test-link_agc_step_slave`` fails in the same way at the slave.
* ``test-ec_step_truth`` fails on its targets alone (the unit and the model agree on every residual). It fits the loop 1 echo at two neighbouring phases by least squares, which puts a step's change at -39.9 dB of the echo response, and compares the learned step taps with it. With the dither stage as the sequencer runs it (four steps from the switch to the DFE error) no step is learned, because all four fall inside the learning hold. With the dither after the hold the step taps reach 0.85 of the true change with an error of -10.5 dB of it after four steps (-11.9 dB after the third), against the -12 dB that 50 dB after a compensated step needs.
* ``test-ec_data_mode`` fails on five of its seven windows after a master step. The canceller settles to 50.9 dB on the DFE error of loop 1 at the reference noise and keeps its settled shift across the steps, and the two steps back to the starting phase give 51.2 and 51.6 dB, but the five steps away from it give 39.6 to 45.4 dB. Its dither runs on the own residual without the far end, where a compensated step leaves errors below the coefficient LSB's rounding threshold, and with the hold only the last dither step learns, so the step taps enter data mode short of the true change, and at the settled shift each window adds little to them.
* ``mutant-m31`` survives (``gdf_agc_norm.sv``, reset value of ``s1_valid_r``). The one spurious sample it makes after a reset carries a zero magnitude into a power average that is zero after reset, so it is equivalent from every reset, but no proof has closed. The equivalence holds only in states reachable from a reset, while the equivalence tool's partitions give unmatched registers arbitrary start values, so every register of the unit has to sit in one partition started from zero, and that proof (about 1,100 flops) did not finish within 45 minutes. No test can kill it, because the ports never differ.
* ``coverage`` fails on the test plan's cover points alone. Every unit is at 93.8% or more of its lines and branches (99.4% and 99.1% in all over 57 passing tests), but 40 of 119 bins stay unreached: 30 of the 32 bins of constellation by rate with 6 of the 8 rate bins and 3 of the 4 constellation bins (CI enters data mode in PAM-4 at 4 and 3 MBd only), and the realign bin ``down`` (``o_realign_dir`` low), which no passing test reaches.

Missed targets
--------------

* Slicer SNR on reference loop 1 at 4 MBd: 33.01 dB at the master and 33.09 dB at the slave over 100,000 symbols of data, against the model's 33.93 dB within 0.5 dB (``make test-link_cold_start``), and 33.00 and 33.06 dB over 500,000 symbols with the crystals 100 ppm apart (``make model-link MODEL_LINK_ARGS="+ppm_master=50 +ppm_slave=-50 +traffic=500000"``). With an ideal canceller the model link gives 33.02 and 33.12 dB, so the equalizer's own loss is about 0.9 dB: 0.24 dB from leakage and about 0.66 dB from sign-error adaptation (``make dfe-channel``, Channel, noise and receiver models, section Equalizer against the model). The master now comes within 0.01 dB of the ideal canceller's figure, so residual echo no longer costs it SNR on loop 1.
* Echo return loss enhancement after activation: 47.6 dB at the master and 50.1 dB at the slave over 100,000 symbols on the model link of loop 1 (``make model-link``, against 43.9 and 50.2 dB before the step taps learned by reset, and 47.8 and 49.8 dB in ``make test-link_cold_start``), and 49.3 and 51.1 dB over 500,000 symbols with the crystals 100 ppm apart (against 47.9 and 51.1 dB). The master's figure rises from 42.4 dB in the first 10,000 symbols of data mode to 50.2 to 51.7 dB after 50,000, for two reasons. The settling takes gear 3 from shift 8 to 12 over the first 61,000 symbols of data mode, and the dither stage learns nothing at the reset settings (its four steps fall inside the canceller's learning hold), so the master's first step in data mode goes uncompensated, and the step taps then converge over its next few steps (what the coefficients still move after a step falls from -44 to -54 dB of their energy over four steps).
* Mean sampling phase and jitter with all filters adapting and the crystals 100 ppm apart: -5.34/128 UI at the master and -4.91/128 UI at the slave from the model's MMSE-optimal phase over 500,000 symbols, against 2/128, with an RMS jitter of 1.26 (master, against 1/128) and 0.30/128 UI (``make model-link``, same run as above). The RTL run of ``make link-targets`` was not repeated on this design. The Mueller and Mueller drift of the same run with ``CFG_SEQ.TRACK_MM_Z`` (not gated) leaves the mean phase +29.2 and +27.9/128 UI from the optimum, with an RMS jitter of 1.11 and 6.19/128 UI.
* Reference loops 2 to 4 at their own rates (model link, each rate's beta table, 450,000 symbols): the slave now leaves the quiet state on every loop, but only loop4 reaches data mode, and no loop meets its targets. The RTL run of ``make link-loop2`` ends the same way (no data mode within 300,000 symbols), and ``make link-loop3`` and ``link-loop4`` were not run on the RTL of this design.

  .. list-table::
     :header-rows: 1

     * - loop, rate
       - data mode
       - slicer SNR, master and slave (model)
       - echo return loss enhancement
       - phase from the model's optimum
     * - loop2, 2 MBd
       - none (master's phase 2 times out at 144,099, slave's phase 3B at 318,178)
       - not measured (27.84 dB)
       - not measured
       - not measured
     * - loop3, 1 MBd
       - none (master's phase 2 times out in each of three activations)
       - not measured (27.55 dB)
       - not measured
       - not measured
     * - loop4, 0.5 MBd
       - 147,761 symbols, then a margin retrain of the master (cause 5) at 199,258
       - 23.96 and 27.11 dB before the retrain (28.89 dB)
       - 41.4 and 52.3 dB
       - -15.15 and -9.07/128 UI, RMS jitter 0.37 and 0.33/128 UI

* Data constellations past PAM-4 (model link on this design, ``+const=N``). PAM-8 on loop 1 holds data mode over 100,000 symbols with no retrain, but the master's margin flag falls 17 times and 2,000 beats arrive marked suspect. PAM-16 on loop5 holds data mode at 41.22 and 41.52 dB against the model's 44.65 dB, with echo return loss enhancement 40.8 and 40.2 dB, 158 suspect beats and 3 margin dips at the master and 155 suspect beats at the slave. PAM-32 on loop5 reaches data mode at 143,266 symbols and the master retrains on its margin (cause 5) at 164,389. The RTL tests of ``make link-extended`` were not run on this design.
* The CI run took 1,975 and 2,006 s for ``make ci`` in two runs on this 8-core machine against the half hour it aims at, with other work on the machine (``.ci/run``). The longest chain is the link build followed by the cold start and the cases forked from it (Continuous integration notes).
* Whole block synthesis (``make synth``): 185,741 cells, and the synthesis tool's layout estimate meets the 10.42 ns clock with only 0.06 ns to spare. By ideal clocks before repair the worst slack is -2.55 ns, on the first stage of the canceller's adder tree, followed by the equalizer's feedback filter and the front end near -2.27 ns.

Design weaknesses
-----------------

* The step taps learn only after the canceller has spent 16,384 passes at one gear and error source, and the dither stage switches to the DFE error at gear 3 when its first step is sent, so with four dither steps 4,160 symbols apart (the timing loop's reset values) no dither step learns. A master step in data mode is then uncompensated until the first one has been learned, and on a loop where the echo is far above the far-end signal such a step can start a decision-error burst (design review R53). Eight dither steps with phase 3A's limit at 34,000 symbols learn before data mode (master 45.3 dB in the first 10,000 symbols of data mode on the model link, cold start 174,700 symbols), but those settings belong to the timing loop and the sequencer and were not changed.
* Step taps learn only on logical taps 0 to 15. On loop 1 at 4 MBd the rest hold 28 to 30 dB less of a step's change, but a loop whose echo spreads further would leave more of the change uncompensated.
* The canceller carries no bits below the coefficient LSB that the product uses, so an error below 2^(mu - 1) line LSB moves no coefficient. At the settled shift 12 that is 2,048 line LSB, and on the long loops, where the DFE error lies about 60 dB below the echo, already gear 3 stops (R42). The same limit stops step tap learning on a clean own residual: at shift 8 the windows after the second and fourth dither steps on the loop 1 echo without a far end moved no step tap, because a compensated step leaves an error below 128 line LSB. On loop 1 the DFE error (about 1,200 line LSB RMS) dithers the rounding, so no fraction bits were added in this round.
* Leakage rounded toward zero at shift 18 reaches only the largest taps and no step tap (R46).
* The slave's flywheel in phase 2 runs on the frequency estimate held at the handover. The handover waits for the estimate to hold within 4 ppm over 2,048 symbols, which stops only an unfinished pull-in, and at gear 2 the M&M integrator wanders by about +-1.5 ppm, so the flywheel can drift up to 8 steps over a 41,000-symbol phase 2 (R23, R32). A lower-noise estimate is not built.
* The master's loop is proportional only, so the slave's flywheel error leaves it offset by that error over its gain, 2 steps at 1.5 ppm against a dead band of 1.5 steps (R24). The slave's integrator runs again at gear 3 from 3A and takes about 50,000 symbols to settle, which moves both received phases by about one step early in data mode.
* The master's equalizer and loop stay frozen through 3A while the slave pulls back its flywheel drift (R55), and a burst in a learning window of the dither stage passes clipped errors into the step taps (R56).
* The gain release is decision-directed. A level drop that leaves most decisions wrong (3 dB in PAM-4 on loop 1) is not followed, a step of 0.4 to 1.5 dB raises no burst and so no release while the margin can stay low, and past PAM-4 the release is off, so a level step there retrains at the burst limit (R36 to R38). A decision-free estimate of the gain error is not built. A pure level step also moves the attenuation estimate with g, so the beta index can move although the optimal phase did not change (R40). The burst limit is now 4,000 decisions, so a real burst that does not end retrains later than before.
* An AGC index move in tracking ramps beta with the slave's integrator running, which overshoots by about a quarter step (R27). A decision-error burst during a beta ramp lets the proportional path move the phase without feedback (R29).
* The idle AGC's overload descent waits four tracking intervals, which can still race the loss-of-signal clear at some codes and rates (R49).
* The master's loop waits for gear 2 in its receive-alone stage. On loop2 at 2 MBd the master starts where the unequalized eye is closed, its equalizer does not open it in gears 0 and 1, M&M then locks one UI over on wrong decisions, and the travel runs on an equalizer at about 11 dB, so phase 2 ends at 19.75 dB, below the margin, and times out. On loop3 at 1 MBd the slave's M&M acquisition in phase 1 does not open the eye and its phase runs away.
* The slave's margin flag can rise on the silent line between the master going silent and loss of signal, and the exit from phase 1 takes it as margin seen. Between the master going silent and the slave's loss-of-signal flag the slave's equalizer also adapts on noise.
* On loops 2 to 4 with NEXT the model's MMSE-optimal phase lies 105 to 108 steps before the tracking optimum next to the M&M lock, with 0.7 to 0.9 dB more SNR. The beta tables and the SNR gate of the loop runs use the tracking optimum, which is the MMSE-optimal phase on loop1 and loop5 alone. The sequencer has no walk for loops on which the sign-LMS equalizer cannot follow the phase to a farther tracking point.
* At 4 MBd the equalizer does not settle from its decision-directed start on any cable past 33 dB of loss at 2 MHz, so beta table indices 6 to 15 hold the entry of index 5. Tables for 2, 1 and 0.5 MBd are generated for software to write (``sw/beta_table_rate3.txt``, ``rate5`` and ``rate7``), and each copies its unmeasured indices from the nearest measured one. On loop2 the two ends settle at different indices.
* The equalizer converges slowly when the normalization leaves its input near half the target's mean square, because g must climb from 2.0 to about 2.9.
* The canceller places a master step by the rule that the front end moves every ADC strobe after the cycle of ``i_phase_ack``. The interface's front end section says only that a step moves every later strobe, so a front end that also moves the strobe of the acknowledge cycle makes the compensation one symbol late in some cases. A snapshot hold defers a step's compensation to the first pass after the hold.
* Nothing compensates a slave's own steps. The loop model puts their echo error at about -52 dB on average at 100 ppm (R47).
* A transmit opening whose marker the far end does not find opens no receive direction there, so its beats are lost until both ends retrain on their phase timers. The beats that one end sends after the far end's receive direction has closed are lost, and after the far end goes quiet the receiving end delivers beats decoded from the silent line without the suspect mark until its monitor sees the silence.
* The check that two ready ends both switch (formal ``seq_pair``) is bounded to 48 cycles with a stand-in detector, and it assumes that no detector reports the ready word or the marker before phase 3B unless the far end sends it.
* ``gdf_seq.sv`` is about 850 lines, past the size at which the house style splits a module.

Not built or not run
--------------------

* No layout of the whole block, no equivalence check of the whole block, no LVS and no full sign-off DRC (see the physical design notes). The monitor's layout was taken with one snapshot macro, and it now has two. The canceller and the equalizer were not laid out again after this round's changes.
* The netlist replay (``make gate-replay``) ran on the netlist before this round's changes to the canceller, the equalizer, the gain control and the sequencer.
* The 27 bins of constellation by rate at rate steps 2 to 7 and the PAM-8 to PAM-32 bins at 3 MBd have no CI test, because each needs a cold start of its own, about 0.17 N minutes for N clocks a symbol.
* ``make link-extended``, ``make link-targets`` and ``make link-loop3``, ``link-loop4`` were not run on the RTL of this design.
