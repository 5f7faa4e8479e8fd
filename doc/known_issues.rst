Known issues
============

This is the one list of what fails, misses a target or is not built.
A line that names a check in double back-quotes (for example ``test-link_cold_start``) lets that check fail without failing the run, and the run prints it as known.
Every other failure fails the run.
The figures below are from ``.ci/run`` on a fresh clone unless the line names another target.
The model link (``make model-link``) runs the bit-exact models of both ends in the link testbench's order of events, and its figures agreed with the RTL link test to within 0.03 dB and 0.5 dB of echo return loss enhancement where both were run on this design.

Failing checks
--------------

* ``test-link_cold_start`` fails on its targets alone. Both ends reach data mode at 144,041 (master) and 143,987 (slave) symbols and hold it for the whole window with no retrain, no wrong beat and no suspect beat (110,017 and 109,938 beats in order), but over 100,000 symbols the slicer SNR is 32.74 dB at the master and 33.07 dB at the slave against the model's 33.93 dB within 0.5 dB, and the echo return loss enhancement is 44.2 dB at the master and 49.7 dB at the slave against 50 dB.
* ``test-link_ppm_plus`` fails on its targets alone. With the crystals at +50 and -50 ppm both ends reach data mode at about 144,100 symbols and hold it with no retrain and no suspect beat, at a slicer SNR of 32.74 and 33.08 dB and an echo return loss enhancement of 44.1 and 50.2 dB.
* ``test-link_ppm_minus`` fails on its targets alone in the same way (data mode at about 144,250 symbols, 32.50 and 33.17 dB, 43.0 and 50.0 dB).
* ``test-link_agc_step_master`` fails on the 3 dB drop of the far-end level. The monitor releases g from the burst freeze, and the master follows the 3 dB rise (PGA code 5 to 1, g 2.25 to 1.60 within about 1,500 symbols), but after the drop most PAM-4 decisions are wrong while the FBF still cancels the postcursors at the old scale, so the released g moves the wrong way and the master retrains with the burst cause (6) at about 179,000 symbols.
* ``test-link_agc_step_slave`` fails in the same way at the slave.
* ``test-ec_data_mode`` fails on all seven of its windows after a master step. With settling on, the canceller reaches 50.8 dB on the DFE error of loop 1 at the reference noise, but every master step restarts the settling, and the 4,096 symbols after each step at gear 3 give 41.2 to 43.3 dB.
* ``mutant-m31`` survives (``gdf_agc_norm.sv``, reset value of ``s1_valid_r``). The one spurious sample it makes after a reset carries a zero magnitude into a power average that is zero after reset, so it is equivalent from every reset, but no proof has closed. The equivalence holds only in states reachable from a reset, while the equivalence tool's partitions give unmatched registers arbitrary start values, so every register of the unit has to sit in one partition started from zero, and that proof (about 1,100 flops) did not finish within 45 minutes. No test can kill it, because the ports never differ.
* ``coverage`` fails on the test plan's cover points alone. Every unit is at 93.8% or more of its lines and branches (99.4% and 99.1% in all over 57 passing tests), but 40 of 119 bins stay unreached: 30 of the 32 bins of constellation by rate with 6 of the 8 rate bins and 3 of the 4 constellation bins (CI enters data mode in PAM-4 at 4 and 3 MBd only), and the realign bin ``down`` (``o_realign_dir`` low), which no passing test reaches.

Missed targets
--------------

* Slicer SNR on reference loop 1 at 4 MBd: 32.74 dB at the master and 33.07 dB at the slave over 100,000 symbols of data, against the model's 33.93 dB within 0.5 dB (``make test-link_cold_start``), and 32.95 and 33.03 dB over 500,000 symbols with the crystals 100 ppm apart (``make model-link MODEL_LINK_ARGS="+ppm_master=50 +ppm_slave=-50 +traffic=500000"``). With an ideal canceller the model link gives 33.02 and 33.12 dB, so the equalizer's own loss is about 0.9 dB: 0.24 dB from leakage and about 0.66 dB from sign-error adaptation (``make dfe-channel``, Channel, noise and receiver models, section Equalizer against the model). The rest at the master is residual echo.
* Echo return loss enhancement after activation: 44.2 dB at the master and 49.7 dB at the slave over 100,000 symbols (``make test-link_cold_start``), and 47.9 and 51.1 dB over 500,000 symbols as the canceller's data-mode settling proceeds (``make model-link``, same run as above). The master loses most at its own steps: a master step leaves about 38 dB, and the canceller settles again from gear 3 after each. Step-tap learning is off by reset, because the taps learned in the dither stage, now on the equalizer's error, still miss a step's real change (master 40.8 dB with learning against 43.9 dB without on the model link).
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

* Data constellations past PAM-4 (model link on this design, ``+const=N``). PAM-8 on loop 1 holds data mode over 100,000 symbols with no retrain, but the master's margin flag falls 17 times and 2,000 beats arrive marked suspect. PAM-16 on loop5 holds data mode at 41.23 and 41.52 dB against the model's 44.65 dB, with echo return loss enhancement 40.9 and 40.2 dB and 155 suspect beats at the slave. PAM-32 on loop5 reaches data mode at 142,266 symbols and the slave retrains on its margin at 149,033. The RTL tests of ``make link-extended`` were not run on this design.
* The CI run took 1,975 and 2,006 s for ``make ci`` in two runs on this 8-core machine against the half hour it aims at, with other work on the machine (``.ci/run``). The longest chain is the link build followed by the cold start and the cases forked from it (Continuous integration notes).
* Whole block synthesis (``make synth``): 185,741 cells, and the synthesis tool's layout estimate meets the 10.42 ns clock with only 0.06 ns to spare. By ideal clocks before repair the worst slack is -2.55 ns, on the first stage of the canceller's adder tree, followed by the equalizer's feedback filter and the front end near -2.27 ns.

Design weaknesses
-----------------

* The step taps are built and tested on the canceller's own testbench, but their learning is off by reset (see the echo item above), so a master step in data mode is not compensated. On a loop where the echo is far above the far-end signal an uncompensated step can start a decision-error burst (design review R53).
* The canceller carries no bits below the coefficient LSB that the product uses, so an error below 2^(mu - 1) line LSB moves no coefficient. At the settled shift 12 that is 2,048 line LSB, and on the long loops, where the DFE error lies about 60 dB below the echo, already gear 3 stops (R42).
* Leakage rounded toward zero at shift 18 reaches only the largest taps and no step tap (R46).
* The slave's flywheel in phase 2 runs on the frequency estimate held at the handover. The handover waits for the estimate to hold within 4 ppm over 2,048 symbols, which stops only an unfinished pull-in, and at gear 2 the M&M integrator wanders by about +-1.5 ppm, so the flywheel can drift up to 8 steps over a 41,000-symbol phase 2 (R23, R32). A lower-noise estimate is not built.
* The master's loop is proportional only, so the slave's flywheel error leaves it offset by that error over its gain, 2 steps at 1.5 ppm against a dead band of 1.5 steps (R24). The slave's integrator runs again at gear 3 from 3A and takes about 50,000 symbols to settle, which moves both received phases by about one step early in data mode.
* The master's equalizer and loop stay frozen through 3A while the slave pulls back its flywheel drift (R55), and a burst in a learning window of the dither stage passes clipped errors into the step taps (R56).
* The gain steering in data mode (gain control specification, gain steering) follows a level step from the residual power alone, but its estimate is noisy on loop 1, where the residual is strongly correlated from symbol to symbol (about 5 units, 0.25 dB, RMS on the coarse average), and g off by 0.1 dB already costs about 1 dB of slicer SNR. A trigger on that noise leaves g a few tenths of a dB off until the sign-error update of g returns it, which takes tens of thousands of symbols (model link: the master at 27 to 28 dB for three blocks after a trigger with no step). Steps below 0.75 dB are not steered. An impulse enters both averages and can start a steer, residual echo after an uncompensated master step raises the residual power like a level rise, the FFE and FBF keep adapting while g is steered, and the attenuation estimate and the beta index hold through phase 4, so a real change of the loss in data mode is not re-indexed before a retrain (R36 to R38, R40).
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
