Design review
=============

The plan was reviewed before design work by reading it against the requirements and working concrete cases through it.
Each row gives the failing case that the review found, its severity, the fix now in the design, and the test or run that covers it.
A later review of the plan added the cases marked L.
The change that moved the handover into receive-alone acquisition and added the canceller's step taps was reviewed in the same way (R18 to R22), and so were the change that holds the loop integrator during the receive-alone travel and in a master (R23 to R31), the handover on a steady frequency estimate (R32 to R35), the gain release in long bursts (R36 to R41), the canceller's data-mode settling and leakage (R42 to R48), the idle AGC's overload descent, the finer FBF coefficients and the dither stage on the equalizer's error (R49 to R56), the decision-free gain steering (R57 to R63), the equalizer's rounding and FBF settling (R64 to R66), the master's loop gear and the slave's margin age (R67 to R74), the step taps' learning hold (R75 to R83), the monitor's silence detector (R84 to R87), the entry margin of the larger constellations and the retrain on a missed marker (R88 to R92), the canceller's fraction bits and the dither stage learned at the gear of data mode, neither of which is in the design (R94 to R99), the FFE's data-mode settling (R100 to R103), reference training in the receive-alone stages, which was withdrawn after its review (R104 to R112), and the relative step of g at gear 2 (R113 to R118).
R93 was found by replaying one end against the bit-exact model.
A fix that reads "not built" belongs to a change, or part of one, that did not go into the design, and the row stays as a record of the case.
"Open" in the last column means that no test covers the case yet, and the known-issues list names it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - The equalizer-based detector c[-1] + beta has the opposite slope sign to Mueller and Mueller. After the handover the loop steps further late and runs away.
     - high
     - Each detector has its own sign and gain shift, set from the double-precision S-curves. The tracking bandwidth stays below what the FFE follows at its final gear.
     - ``tlm_ted`` (both detectors, signs, handover and ramp, bit-exact), ``link_cold_start`` (tracking after the handover), detector slopes in the channel and receiver model notes
   * - R2
     - The master trains its canceller in phase 1 at an arbitrary receive phase. Locking to the slave in phase 2 moves that phase by up to half a UI, so the canceller is poor at the start of full duplex and the link retrains.
     - high
     - Phase 3A: the master re-converges its canceller on its own residual at a raised gear with its equalizer and loop integrator frozen, then switches to the equalizer error.
     - ``link_cold_start``, ``replay_master`` (phase 3A and full duplex reached)
   * - R3
     - Each master step moves the echo sampling phase by 1/128 UI, about -37 dB of the echo. Dither between two steps caps the echo return loss enhancement near 43 dB.
     - high
     - Master dead band and minimum step interval, canceller gear raised for a set count after each master step, step rate bound stated in the timing loop specification.
     - ``link_cold_start`` (echo target at both ends, missed at the master with 47.6 dB, known issues)
   * - R4
     - A UI wrap that only moves the history index makes every converged coefficient multiply the neighbouring symbol, and the residual jumps to the full echo.
     - high
     - Realign moves the pairing offset and the coefficient base together and zeroes the entering tap. It is counted from the last realign, which gives a UI of hysteresis.
     - ``ec_realign`` (realign both ways during adaptation, dither across the wrap, estimate continuous)
   * - R5
     - Taking the full-duplex canceller error as e = a - z gives the wrong sign and a scale of g, so the canceller diverges.
     - high
     - The canceller error is (z - a) shifted right by the exponent of g and by the equalizer input normalization.
     - ``ec_error_source`` (residual power continuous across the switch)
   * - R6
     - One end reset under traffic restarts phase 1 within the far end's loss-of-signal time. The far end stays in data mode on garbage, and the two ends can settle into offset retrain cycles.
     - high
     - Every reset starts in the quiet state, which lasts longer than the loss-of-signal time. A quiet slave keeps listening. tuser marks suspect beats and the first beat of a session.
     - ``link_reset_hard_master``, ``link_reset_hard_slave``, ``link_reset_soft_master``, ``link_reset_soft_slave`` (failing, known issues), ``replay_reset``, formal ``stream_rx``
   * - R7
     - The slave detects the master's return in phase 2 as power at its canceller output, where its own untrained echo shows, so it leaves phase 2 at once.
     - high
     - The slave sends an echo-converged pattern, the master leaves phase 2 only when locked and after that pattern, and the slave arms its return detection after its canceller converged.
     - ``tlm_seq``, ``tlm_seq_ready``, ``link_cold_start``
   * - R8
     - In full duplex the ADC power is mostly echo, so an attenuation estimate from PGA code and ADC power tracks hybrid balance and moves beta wrongly.
     - medium
     - The attenuation estimate uses the far-end signal only: receive-alone power, and the exponent of g in full duplex.
     - ``tlm_agc`` (attenuation from g in full duplex), ``link_agc_step_master`` and ``link_agc_step_slave`` (AGC step in tracking, fail on the stepped end's suspect beats, known issues)
   * - R9
     - Mueller and Mueller on z loses its restoring force as the FFE and FBF adapt, so the phase drifts during acquisition.
     - medium
     - Mueller and Mueller works on the FFE's cursor-position input with the decisions. A mode field selects z to measure the drift.
     - ``tlm_ted`` (Mueller and Mueller on the cursor-position input), ``link_track_mm`` (``make link-targets``, the drift on z printed and not gated)
   * - R10
     - An impulse saturates the equalizer error, and the canceller's update moves all 240 taps by many normal steps before the burst detector reacts.
     - medium
     - The canceller error is clipped at a programmable bound, large errors are discarded while the burst detector is armed, and the burst freezes every LMS.
     - ``ec_impulse``, ``ec_bounds``, ``link_impulse_burst`` (failing, known issues)
   * - R11
     - A phase register with a 1/128 UI LSB rounds a 100 ppm frequency word to zero, so the flywheel never steps.
     - medium
     - The NCO phase register has at least 24 fractional UI bits and steps when its 1/128 UI part differs from the acknowledged count.
     - ``tlm_tloop``, ``link_ppm_plus``, ``link_ppm_minus`` (failing after data mode, known issues)
   * - R12
     - 240 coefficients of 18 bits or more exceed 4,096 bits, and a macro with one or two ports cannot give 12 reads and 12 writes a clock.
     - medium
     - The canceller keeps its coefficients in per-lane flop banks. The wrapper rule is applied per array.
     - ``make synth`` and ``make pnr UNIT=gdf_ec``: no macro in the canceller
   * - R13
     - The target and corner-case runs add up to about 2.2 million symbols of two instances, far past a ten-minute CI.
     - medium
     - Long runs at 4 MBd, one activation per reference loop serving several targets, corner cases from a converged link.
     - CI time in the README
   * - R14
     - The spacing rule N - 1 is wrong at N = 128 and 192, where a step moves strobes by 1 and 1.5 clocks.
     - low
     - The rule is ceil(N(1 - 1e-4) - N/128 - 1).
     - ``ec_spacing``, ``dfe_spacing``, spacing assertions in every symbol-rate unit
   * - R15
     - The FFE latency is about 17 clocks, not 14, and the fixed LMS delays depend on it.
     - low
     - Delays are taken from the real pipeline and written in the equalizer specification.
     - ``dfe_random`` and the other equalizer tests (bit-exact with the 21-clock latency)
   * - R16
     - Ten canceller lanes need 24 clocks, and the shortest symbol at 4 MBd is 23 clocks.
     - deviation
     - Twelve merged lanes, 20 clocks.
     - ``ec_spacing`` (22-clock spacing)
   * - R17
     - A one-sample decimator slip at a UI wrap would corrupt a decimator that counts a continuous rotator's strobes.
     - deviation
     - No slip. The realign of R4 is kept.
     - ``ec_realign``
   * - R18
     - The master becomes ready long after the slave, whose ready count is complete, so the master sends its marker at once. The slave then sees only the marker and data, never the master's ready pattern, so it never sends its own marker and phase 3B times out on every attempt.
     - high
     - A far-end marker counts as far-end ready, so an end that sees the marker sends its own as soon as it is ready.
     - ``tlm_seq_ready`` (ends ready far apart in both orders), formal ``seq_pair`` and its simulation twin ``seq_pair``
   * - L1
     - A phase step leaves about -37 dB of the echo. At 40 dB loop loss the decisions then fail, the burst freeze stops the canceller that must remove the error, and the link retrains. A slave's echo path also moves for a few symbols after each step, because DAC samples sent before the step keep their old timing.
     - high
     - Not built. The master has a dead band and a minimum step interval and the canceller a raised gear after each step. Correction taps that learn the echo change per step would cost about 3,800 flops.
     - ``ec_step_taps`` (step taps built, see R19 and R20)
   * - L2
     - Idle ones on an all-ones scrambler state keep the state all ones, so the line sends one level, the far end loses timing and retrains.
     - medium
     - Lock-up guard: after a run of 24 equal scrambled bits the transmitter inverts the next input bit, and the descrambler inverts it back.
     - ``tlm_tx_guard``
   * - L3
     - With x referred to the line, timing and equalizer loop gains scale with the loop loss, so registers set for one cable may not train another.
     - medium
     - The equalizer input is normalized by a power-of-two shift chosen from the receive-alone power and held until retrain. The canceller error and the attenuation estimate take the shift into account.
     - ``dfe_norm``, ``tlm_agc``, ``make link-loops`` and the model link on loops 2 to 4 (SNR targets missed, no data mode on loop 3, known issues)
   * - L4
     - A constellation apply with beats queued in the transmit FIFO maps them at the new width, so user bits are lost or invented without a flag.
     - medium
     - In data mode the queued beats drain at the old constellation before the retrain. Outside data mode they are dropped and counted. The slicer and the demapper keep the constellation of the switch until the retrain.
     - ``tlm_stream``, formal ``stream_tx``
   * - L5
     - On a crossed pair every descrambled bit is complemented, the master never sees the slave's pattern and retrains for ever.
     - medium
     - The in-band patterns are not rotations or complements of each other. A complemented pattern sets the receive inversion until the retrain.
     - ``tlm_seq``, ``link_crossed_pair`` (failing after data mode, known issues)
   * - L6
     - A retrain or soft reset withdraws a receive beat that is already offered, against the AXI4-Stream rule.
     - medium
     - The offered beat sits in an output register that only the hard reset clears.
     - formal ``stream_rx``, ``tlm_stream``, the port checks of every link test
   * - L7
     - Both ends hand over to the equalizer detector in phase 3B and travel from the M&M lock to their tracking point in full duplex. Every master step on the way costs echo cancellation, and the slave's travel also moves the phase of the master's received signal.
     - high
     - Each end hands over, finishes the beta ramp and settles in its own receive-alone stage (slave phase 1, master phase 2), and keeps the equalizer detector from then on. The master dithers its phase at the end of 3A to learn its step taps.
     - ``tlm_seq``, ``tlm_ted``, ``tlm_tloop``, ``link_cold_start`` (both ends in data mode on loop 1 at about 143,100 symbols)
   * - R18
     - The master becomes ready long after the slave, so it sends its marker at once. The slave then sees only the marker and data, never the ready pattern for its count, so it never sends its own marker and phase 3B times out on every attempt.
     - high
     - A far-end marker counts as far-end ready. Two ready ends both switch within a stated number of symbols.
     - ``tlm_seq_ready`` (ends ready far apart, both orders), the two-sequencer proof ``seq_pair`` and its SVA twin
   * - R19
     - Step taps that leak like the coefficients decay between master steps, which can be a second apart in data mode, so the next step goes uncompensated and the link retrains.
     - high
     - The step taps have their own leak control, off by default, and saturate.
     - ``ec_step_taps`` (a step after 40,000 step-free symbols keeps the residual within 3 dB)
   * - R20
     - Step taps learned at the phase-1 receive phase are the echo slope at the wrong phase once phase 2 has moved the master by up to half a UI, and on a cosine lobe they compensate worse than none.
     - high
     - The master dithers at the end of 3A, after its canceller has re-converged at its tracking point, and learning goes on after every later master step.
     - ``ec_step_taps`` (echo sampled at moving phases), ``tlm_seq`` (dither stage), ``link_cold_start`` (echo return loss enhancement at the master)
   * - R21
     - Each direction opening on its own contradicts rows that keep the ports shut outside data mode, so beats accepted between the two entries are never delivered and the first-beat bit lands late.
     - medium
     - One definition of an open direction used by every unit, the first-beat bit on the first beat of each receive opening, underruns counted only while the transmit direction is open.
     - ``tlm_stream``, ``tlm_stream_session``, the link scoreboard's session rule
   * - R22
     - The attenuation estimate changes source at full duplex, so the beta index moves in 3A or 3B, both ends travel in full duplex, and the slave's travel moves the master's received signal.
     - medium
     - One estimate from log2 of g and the held normalization shift in every phase after the equalizer has converged.
     - ``tlm_agc`` (estimate and index unchanged across the entry to full duplex), the beta index in the ``link_cold_start`` trace
   * - R23
     - The slave's crystal is 100 ppm off on a low-rate loop and M&M has not finished pulling in at the handover count. The held integrator keeps a 2 ppm error, which the proportional path carries as a standing phase error, and the slave's flywheel in phase 2 drifts by about 8 steps over a 32,000-symbol phase 2. Its pull-back in 3A moves the master's received phase while the master's loop is frozen.
     - high
     - The handover waits until the frequency estimate has stayed within 4 ppm for 2,048 symbols, at most until 22,000 symbols into ADAPT, and the integrator is held from the handover to the end of the stage. The gate stops only an unfinished pull-in. The wander of the M&M integrator at gear 2 (about +-1.5 ppm) stays, so the flywheel can drift up to 8 steps in a 41,000-symbol phase 2 (sequencer specification, frequency budget).
     - ``tlm_seq`` (band, limit and hold rules), formal ``seq``, ``link_ppm_plus`` and ``link_ppm_minus`` (still failing, known issues)
   * - R24
     - The master's proportional-only loop ends its travel offset by the slave's flywheel error divided by the loop gain, about 4 steps at 16 ppm.
     - medium
     - Bounded, not removed. The offset is the slave's flywheel error over the master's proportional gain of about 2^-13.4 a symbol, 2 steps at 1.5 ppm, against a dead band of 1.5 steps. The master's integrator stays held at zero.
     - ``link_track`` (``make link-targets``, mean phase of each end within 2/128 UI of the optimum)
   * - R25
     - A settle condition on the band of c[-1] + beta with the integrator held can never be met when a standing error of 1 to 2 ppm remains, and activation repeats for ever.
     - medium
     - The settle condition is the end of the ramp and a fixed ``settle_time``, not a band.
     - ``tlm_seq`` (settle count)
   * - R26
     - The dither starts when the canceller has re-converged, and if the 3A timer ends the dither after an odd number of steps the master is left one step off its tracking point with step taps learned from part of the dither.
     - medium
     - The master leaves 3A only after ``i_dither_done``, and a dither stage that reaches ``p3a_time`` retrains. The defaults (4 steps of 4,160 symbols) fit the limit with 3,300 symbols to spare.
     - ``tlm_seq``, ``tlm_tloop`` (dither), sequencer proof of the dither stage
   * - R27
     - An AGC index move in tracking ramps beta with the slave's integrator running, which overshoots by about a quarter step and decays over about 8,000 symbols.
     - low
     - Not built. The ramp runs at one C LSB a symbol, and the overshoot is within the master's dead band.
     - none: not built, and the quarter-step overshoot stays inside the master's dead band, so no phase step or port shows it (known issues)
   * - R28
     - A retrain or reset during the slave's held travel leaves the integrator held if the hold is a latch.
     - low
     - The hold is derived from the stage and the settle state of the current mode, which the quiet state clears.
     - ``tlm_seq`` (mode vector against the model at every tick)
   * - R29
     - A decision-error burst during a beta ramp freezes c[-1] while beta keeps ramping, so the proportional path moves the phase without feedback, about 1.3 steps over 2,000 symbols.
     - low
     - Not built.
     - open: not built, and no test places a burst inside a beta ramp (known issues)
   * - R30
     - The beta index comes from log2 of g, which changes with the sampling phase during the travel, so the index can move and restart the ramp.
     - low
     - No change. In the double-precision model g moves by -0.69 to +0.17 dB between the M&M lock and the tracking point on the five reference loops, inside the index hysteresis of 2 dB (gain control specification).
     - receiver model figures, the beta index in the ``link_cold_start`` trace
   * - R31
     - Two master steps of opposite sign within one learning window add the second step's residual to the first step's taps with the wrong sign.
     - low
     - A step inside the window restarts the window with its own direction, and the master's minimum step interval equals the window (4,096 updates).
     - ``ec_random`` (steps of both directions against the model)
   * - R32
     - The handover's frequency gate (0.1 ppm over 4,096 symbols in the first draft) is tighter than the M&M estimate's own wander, whose correlation time is about five windows, so the gate is almost never met, the limit becomes the normal path and the flywheel budget of phase 2 does not hold.
     - medium
     - The gate is 4 ppm over 2,048 symbols, which stops only an unfinished pull-in. The wander of about +-1.5 ppm at gear 2 stays, so the flywheel can drift up to 8 steps in phase 2. A lower-noise estimate (a window mean loaded at the handover) is not built.
     - ``tlm_seq`` (band, limit and hold rules), ``link_ppm_plus`` and ``link_ppm_minus``. The lower-noise estimate is not built, so it has no test (known issues)
   * - R33
     - With the gate unmet, a handover at a limit of 28,000 symbols lets the beta ramp (up to 7,500 symbols) run past the start of gear 3 at 32,000, where c[-1] lags the phase.
     - medium
     - ``handover_limit`` is 22,000 at reset, and the specification requires ``handover_limit`` + B below ``gear_time_3``.
     - ``tlm_seq`` (handover at the limit)
   * - R34
     - A later handover shrinks the slave's slack inside the master's ``p1_time``, so a slave reset early in the master's phase 1 no longer settles in time.
     - low
     - The limit moved by 2,000 symbols, not 8,000, and the budget rule in the sequencer specification includes the limit.
     - ``link_reset_phase1_slave`` (``make link-extended``, the slave reset 5,000 symbols into the master's phase 1, data mode 134,308 symbols after the reset)
   * - R35
     - Rounding an odd ``CFG_DITHER.STEPS`` down to even turns a setting of 1 into no dither, so the step taps learn nothing.
     - low
     - Odd counts round up to the next even count.
     - ``tlm_tloop`` (dither count)
   * - R36
     - A 3 dB drop of the far-end level in PAM-4 still retrains: the released gain moves too slowly and in the wrong direction once most decisions are wrong while the FBF cancels at the old scale.
     - high
     - In phase 4 the AGC steers g from the far-end level alone: g^2 times a mean square of the residual is held at a reference taken after the entry to data mode, through a coarse and a fine average, and the equalizer moves g by 2^-9 of itself a decision in the direction asked, whatever the decisions.
     - ``tlm_agc`` (3 dB and small steps against the expected g), ``dfe_random`` (steered updates against the model), model link, ``link_agc_step_master`` and ``link_agc_step_slave`` (known issues)
   * - R37
     - In PAM-8 to PAM-32 a 3 dB level step makes most decisions wrong at the old gain, and a decision-directed release locks g at a wrong value.
     - medium
     - The release acts only up to PAM-4. The gain steering of R36 does not look at decisions and acts in every constellation.
     - ``tlm_mon`` (release against the model for random constellations), ``link_agc_step_master_pam16`` and ``link_agc_drop_master_pam16`` (``make link-extended``, 3 dB up and down in PAM-16 on loop5; each step retrains the link on the master's margin, known issues)
   * - R38
     - Level steps of about 0.4 to 1.5 dB raise no burst, so no release, while the margin flag is low for tens of thousands of symbols.
     - medium
     - The fine watch of the gain steering takes steps from 0.75 dB up. Smaller steps stay with the sign-error update of g.
     - ``tlm_agc`` (1.2 and 0.9 dB steps), ``link_agc_step_small`` (0.5 dB step at the master in data mode, fails with a margin retrain after the step back, known issues)
   * - R39
     - An impulse that lasts past the release point drives a released g to a false equilibrium, so a burst that would have recovered now retrains.
     - medium
     - A released g ignores decisions beyond the outer level plus half a spacing.
     - ``dfe_controls``, ``dfe_random``, ``link_impulse_burst``, ``link_impulse_long`` (an impulse of 1,000 symbols, past the release point, must end without a retrain)
   * - R40
     - A pure level step moves the attenuation estimate from log2 g past the index hysteresis, so beta is re-indexed although the optimal phase is unchanged.
     - low
     - The estimate and the index hold in phase 4 while the gain steering is enabled. A real change of the loss in data mode is then not re-indexed before the next retrain.
     - ``tlm_agc`` (estimate against the model with the hold)
   * - R41
     - The release could move g where the mode vector holds the equalizer frozen, such as the master's phase 3A.
     - low
     - The release is gated by ``mode.g_adapt``.
     - ``dfe_controls`` (random adapt bits against the model)
   * - R42
     - At a settled canceller shift of 12 and above most updates round to zero, because the coefficients carry no bits below the LSB that the product uses, so the settling cannot reach its stated time constant.
     - high
     - Not built. Twelve bits below the product's LSB were built and passed the canceller's unit tests and replay, but merged with this round's equalizer changes the crystal-offset run on loop 1 let the slave's g jump after a PGA step inside the test window and retrain the link (known issues), so they were taken back. The same jump of g appears later without them, so they are not its only trigger. On loop 1 the equalizer error keeps the updates moving (50.8 dB on the canceller's own testbench), but on long loops the error is far below the dead zone.
     - ``ec_data_mode``, model link on loop 4 (known issues). No unit case on a long loop, because the canceller's testbench carries the loop 1 echo alone
   * - R43
     - The step taps learn from increments of the canceller adapting on its own residual in the dither stage, which carries the slave's signal above the echo, so they hold mostly gradient noise.
     - high
     - The dither stage adapts on the equalizer's error. Learning is still off at reset, because in link runs the taps learned this way did not beat zero taps.
     - ``ec_step_truth`` (learned step taps against the least-squares change, fails on its targets), model link (known issues)
   * - R44
     - Data-mode settling slows the canceller's correction of what the step taps miss by a factor of 7 to 10.
     - medium
     - The settling restarts at every compensating pass.
     - ``ec_data_mode``
   * - R45
     - A step that takes effect on a pass whose update is held or discarded could lose its compensation.
     - medium
     - The compensation is merged into every pass but a clear pass, deferred only by a snapshot hold, and the realign is applied before it.
     - ``ec_random``, ``ec_step_burst`` (a step in a burst freeze and one in a snapshot hold)
   * - R46
     - Leakage rounded toward zero at shift 18 reaches only the largest taps and no step tap.
     - medium
     - Accepted and stated in the canceller specification. The step taps keep their own leak control, off at reset.
     - ``ec_data_mode`` (leakage at shift 18 against the model). The weakness itself is accepted (known issues)
   * - R47
     - The echo budget of 50 dB leaves out the slave's own uncompensated steps at 100 ppm.
     - medium
     - The canceller specification gives their share from the loop model (about -52 dB at 100 ppm).
     - ``link_ppm_plus`` and ``link_ppm_minus`` (slave 49.7 dB, fail on their targets, known issues)
   * - R48
     - The leak of a tap saturated at the most negative code would wrap if computed in the tap's own width.
     - low
     - No fault: the RTL computes the leak two bits wider and the model in 64 bits.
     - none: no fault. A tap reaches the most negative code only by adaptation, and no directed case drives one there. Every lockstep canceller test with leakage on compares the leak with the model's
   * - R49
     - The idle AGC's overload descent waits four tracking intervals (1,020 symbols), while the loss-of-signal clear on a clipped far end takes from a few hundred to over a thousand symbols at codes 58 to 62, so the descent can still fire during the averaging and move the whole activation, as a one-interval wait did on loop 1.
     - high
     - Not changed. Four intervals reproduce the unchanged design's figures on loop 1 at seed 1. Removing the race (loss of signal asserted at reset, a ceiling on the code that acquisition reaches on noise) is not built.
     - ``tlm_agc`` (descent at every rate step). No case of the race: it needs the loss-of-signal clear of a far end clipping at codes 58 to 62 inside the descent's four intervals, and no run has been set up to place it there (known issues)
   * - R50
     - The descent's budget was checked against the slave's phase-1 timer, but the master leaves phase 1 on its own timer, which must cover the descent, the clear, the acquisition, the handover, the ramp and the settle.
     - low
     - Not changed.
     - open: no link run at 0.5 MBd with the slave started early
   * - R51
     - With the finer FBF the equalizer alone still stays 0.88 dB below the double-precision model, so the SNR target is still missed.
     - medium
     - The rest is split by cause in the receiver model notes (leakage 0.24 dB, sign-error adaptation about 0.66 dB) and listed as a missed target.
     - ``dfe_channel`` (``make dfe-channel``, misses the target, known issues)
   * - R52
     - The snapshot returns the FBF coefficients in quarter z LSB now, which software must know.
     - low
     - The equalizer specification states the unit.
     - ``replay_slave`` (snapshot words against the model). The unit in the interface document's snapshot table is a documentation item
   * - R53
     - With step-tap learning off at reset each master step is uncompensated. On the plan's 40 dB loop the step's residual lands about 9 dB below the far end, which can start a burst that freezes the canceller and retrains the link. The dither stage still costs about 16,600 symbols of 3A.
     - high
     - Learning is on by reset. A learning window opens only after the canceller has spent ``CFG_EC_STEP.HOLD`` passes at one gear and error source, and only logical taps 0 to 15 learn. The reset dither falls inside that hold, so the master's first step in data mode is still uncompensated (R78).
     - ``ec_step_truth``, ``ec_data_mode``, model link. No long-loop case, for the reason of R42
   * - R54
     - The echo return loss enhancement is below 50 dB at the master with either setting, and learning that loses to zero taps shows that adapting on the equalizer's error alone does not make the taps right.
     - high
     - With learning on the master reaches 47.0 dB in the cold start (44.2 dB before). The target is still missed.
     - ``link_cold_start`` (echo target at the master, missed with 47.6 dB, known issues)
   * - R55
     - The master's equalizer and loop stay frozen through 3A while the slave pulls back its flywheel drift and restarts its integrator, so the equalizer error that the step taps learn from carries the slave's phase movement.
     - medium
     - Not built.
     - open: not built, and no test isolates the slave's pull-back from the rest of 3A (known issues)
   * - R56
     - A decision-error burst inside a learning window of the dither stage, where ``burst_arm`` is low, passes clipped errors into the step taps, whose leak is off by reset.
     - medium
     - Not built. The canceller's error clip bounds each update.
     - ``ec_step_learn_burst`` (an impulse at the echo's level inside a learning window on the own residual, after which the steps stay within 3 dB and at 54.6 dB or more). The same on the DFE error is open (known issues)
   * - R57
     - An impulse 10 to 30 dB above the far end for 100 symbols enters the residual power that steers g, so a decision-free steer pulls g down 4 to 14 dB and prolongs the burst, and PAM-32 stays off long enough to retrain.
     - high
     - Each square entering the averages is limited to four times the coarse average. No burst hold is built and no impulse run was made with steering on.
     - ``tlm_agc``, ``link_impulse_long`` (1,000 symbols of impulse at the slave 10,000 symbols into data mode, with the steering's reference taken)
   * - R58
     - Past PAM-4 the steer stops inside windows wider than the PAM-16 and PAM-32 margins (g left 0.25 to 0.37 dB off after a 3 dB step), and the decision-directed release, which would finish the job, runs in PAM-4 alone.
     - high
     - Not built. After a steer g returns to its sign-error update, and no run past PAM-4 was made with steering.
     - ``link_agc_step_master_pam16`` and ``link_agc_drop_master_pam16`` (``make link-extended``, 3 dB up and down in PAM-16 on loop5; each step retrains the link on the master's margin, known issues)
   * - R59
     - The steer windows sit inside the noise of the power measure, so a link without a level change can start steers, and the reference is taken before the canceller has settled.
     - medium
     - The windows were widened to 32 and 16 units (1.5 and 0.75 dB), about 5 to 6 sigma of what the model link showed on loop 1, and the reference is taken 8,192 residuals into phase 4. No long run on loop 4.
     - ``tlm_agc``, model link on loop 1. No loop 4 run of the steering (known issues)
   * - R60
     - Residual echo after an uncompensated master step raises the residual power on a loop with the far end far below the echo, so the steer lowers g although the level did not change.
     - medium
     - Not built. The step taps now learn by reset, which lowers the residual a step leaves.
     - open: not built, and no link case separates residual echo after a step from a level change (known issues)
   * - R61
     - The precision of log2 in the measure was unstated, and a coarse table makes the measure jump by more than the stop band.
     - medium
     - A 64-entry table with its interpolation is specified, and the RTL equals the model bit for bit. Its error bound is not stated.
     - ``tlm_agc``
   * - R62
     - A g held away from its LMS value makes the FFE re-solve and moves c[-1], so the sampling phase moves by 2 to 3 steps.
     - medium
     - The FFE and FBF hold while g is steered. The phase shift was not measured.
     - ``dfe_random``, ``dfe_controls`` (steer requests against the model)
   * - R63
     - Details unstated: the form of the averages, saturation of the steered g, writes to the settings while armed, soft reset, and the beta index frozen in data mode.
     - low
     - The gain control specification states the average form, when the settings are sampled and what a reset clears. The frozen beta index is listed as a weakness.
     - ``tlm_agc``, ``regs_map``
   * - R64
     - Settling the FFE to slower steps in data mode slows c[-1]'s response to the phase, which adds a pole to the timing loop. By the reviewer's linear model the slave's PI loop loses its phase margin when the FFE's time constant reaches twice the loop's.
     - high
     - The FFE and g stay out of the settling, and only the FBF settles. With the FFE settled the master fell to 31.7 to 32.5 dB and its jitter rose to 1.85/128 UI on the model link.
     - model link on loop 1 and over 500,000 symbols at +-50 ppm, no retrain; 0.5 MBd not run
   * - R65
     - Leakage at the settled shift with floor rounding does nothing to positive taps and pulls negative taps away from zero, so the taps could drift.
     - medium
     - Leakage truncates toward zero, does not rise with the settle shift, and its reset shift is 18. Taps below 1/16 (c) and 1/8 (b) of a level per level still never leak, which the known-issues list names.
     - ``dfe_controls``, ``dfe_random`` (RTL against the model), leakage rows of ``make dfe-channel``
   * - R66
     - Details unstated: the gain release step's wording, the extra bit of the rounding sum, a settle time of zero, and whether steered passes count as settling.
     - low
     - The equalizer specification states the release step, the width of the rounding sum and a settle time of zero. Steered passes advance the settle count while the FBF is held, the same in the model and the RTL.
     - ``dfe_random``, ``dfe_controls``
   * - R67
     - The master's start phase in phase 2 is set by the loop length, not by the seed or the crystals, because the slave transmits loop-timed. One UI of round trip is about 50 m of cable at 2 MBd, so each loop run tests one start phase. With the master's loop from gear 1, a one-sided M&M output on a closed eye can walk about 1.2 UI before the handover, against 0.2 to 0.35 UI from gear 2.
     - high
     - The reset value of ``CFG_SEQ.MASTER_LOOP_GEAR`` stays 2, which keeps loop 1 as it was, and software writes 1 at 2 MBd and below. No sweep of the start phase was run, because the model link has no added channel delay, and the retry that moves the start phase after a phase-2 timeout is not built.
     - model link on loops 1, 2 and 4 at both settings (Channel notes), ``make link-loop2``. No start-phase sweep: the loop model has no added channel delay to move the start phase (known issues)
   * - R68
     - The margin-age rule still passes a margin that rose on the silent line within the fall time of the averaged residual power (about 1,180 symbols for a far end 20 dB above the level), or one followed by an impulse that restarts the loss-of-signal count.
     - medium
     - The sequencer specification states both windows. An in-band end-of-phase-1 pattern is not built, and the cause of the margin rising on the silent line is not traced.
     - ``tlm_seq``, ``seq_tb`` (margin just before the master goes silent); the fall-time and impulse cases are open (known issues)
   * - R69
     - A master reset or retrain while the slave is in phase 1 looks to the slave like the end of phase 1, so the slave enters phase 2 and sends while the master starts again, which can cost 140,000 symbols of the 300,000 budget.
     - medium
     - Not changed. The case predates the margin-age rule.
     - ``link_reset_phase1_master`` (``make link-extended``, the master reset 40,000 symbols into its phase 1, fails with no data mode within 300,000 symbols, known issues)
   * - R70
     - ``CFG_SEQ.MASTER_LOOP_GEAR`` values 0 and 3 were undefined, and 3 would start the loop after the handover.
     - medium
     - 3 acts as 2, and 0 starts the loop with the stage. No assertion checks that the loop starts before the handover.
     - ``seq_tb`` (random values 0 to 3 against the model)
   * - R71
     - A real margin first reached in the master's last symbols before silence counts less than the loss-of-signal time, because the margin flag trails the received signal by about 26 ticks more than the residual power.
     - low
     - The sequencer specification states that such a margin is refused. The latencies are not stated.
     - none: the latencies are not stated, so no expected value exists
   * - R72
     - A single tick of the margin flag early in the slave's ADAPT stage starts the count and passes at loss of signal.
     - low
     - Not changed. The slave's flag flickers near its threshold on loop 2, so a continuous run would block normal exits.
     - none: the accepted behaviour is not changed, and a test would only record it (known issues)
   * - R73
     - The margin count saturates at 65,535, so a larger loss-of-signal time could never be met.
     - low
     - No fault. ``CFG_LOS.TIME`` is 16 bits.
     - reviewed against the register map
   * - R74
     - What a retrain or soft reset does to the master's phase state (NCO, step count, realign count, the canceller's pairing offset) is not stated, and a walk of one UI an attempt uses up the realign range.
     - low
     - Not changed.
     - none: the specification does not state the phase state after a retrain or soft reset, so no expected value exists
   * - R75
     - Master steps of alternating sign closer than about 8,000 symbols book the previous step's remainder to the next step, so the step taps diverge (reviewer's model, learning at the gear's shift while the coefficients settle).
     - high
     - The faster learning that the case assumes was not built. The master's data-mode steps are spaced at least 16,384 updates apart by reset. In the bit-exact model 60 alternating steps 4,160 and 8,192 symbols apart improved the step taps' error from -11.9 to -17.4 and -18.0 dB of the true change.
     - side run of the canceller model (not committed); ``ec_step_truth``, ``ec_data_mode``
   * - R76
     - Learning stops improving at about -48 dB of the echo response, while 50 dB right after a step needs about -57 dB.
     - high
     - Only logical taps 0 to 15 learn, which holds all but 28 to 30 dB of a step's change on loop 1 and lowers the noise the taps take in. A gear of their own for the step taps is not built, and the target after a step is still missed.
     - ``ec_step_truth`` (fails on its targets), ``ec_data_mode`` (fails on five of seven windows), known issues
   * - R77
     - A compensating pass that keeps the settled shift has no fallback for step taps that are wrong or unlearned: with zero taps a step leaves 39.8 dB for 90,000 passes, and on the longest loop an uncompensated step can start a burst.
     - high
     - A learned flag: until the step taps have learned, a step restarts the settling as before. A cap on the settle shift is not built, and no long-loop run was made.
     - ``ec_data_mode``, ``ec_random``. No long-loop case, for the reason of R42
   * - R78
     - The learning hold of 16,384 passes after the change of error source covers the whole dither stage (four steps 4,160 symbols apart), so no dither step learns and the master's first step in data mode goes uncompensated.
     - high
     - Confirmed. Eight dither steps with phase 3A's limit at 34,000 symbols learned before data mode but gave a lower master figure on the merged model link (45.8 against 46.6 dB) and a cold start 30,600 symbols longer, so the reset values stay and the case is listed.
     - ``ec_step_truth`` (fails on its targets, known issues)
   * - R79
     - Learning from a bad error: during gain steering after a level step the equalizer error is far above its settled level, and one window can add noise as large as a step's change.
     - medium
     - Learning happens only on passes that update the coefficients, so a burst freeze stops it. Gating during gain steering is not built.
     - ``ec_controls``. Gating during steering is not built, so it has no test
   * - R80
     - A step during a snapshot hold or a burst was undefined.
     - medium
     - The canceller specification states it: the compensation applies on holding passes and is deferred under a snapshot hold.
     - ``ec_controls``, ``ec_random``
   * - R81
     - What a retrain, soft reset or rate change does to the step taps, the settle shift, the window and the hold count was unstated.
     - medium
     - A clearing pass clears all of them and the learned flag.
     - ``ec_reset``, ``ec_random``
   * - R82
     - Step-tap leakage is counted in time, so minutes between steps can leak the taps away, and rounding toward zero leaks only the large taps.
     - low
     - Not changed. The step taps' leak stays off by reset.
     - none: the step taps' leak is off by reset, so no run at the reset values exercises it
   * - R83
     - The arithmetic of the learning increment, its rounding, the step taps' width and the order of compensation and realign were unstated.
     - low
     - The faster learning was not built, so the increment keeps its earlier form. Rounding and the order with the realign are in the canceller specification.
     - ``ec_step_taps`` (realign steps), ``replay_master``
   * - R84
     - A disturbance shorter than the burst limit, or a train of bursts, lifts the silence detector's reference by 12 dB, after which the fast average sits below a sixteenth of it, so a false silence latches and nothing clears it.
     - high
     - The reference holds while a burst is active or loss of signal is pending, and a latched silence that no receive close follows raises loss of signal after 8,192 residuals, so a false drop costs one retrain.
     - ``tlm_mon`` (a 3,200-symbol burst at +20 dB and six 1,000-symbol bursts, then a 40 dB drop). No top-level impulse-train run
   * - R85
     - The bound was stated from runs at a 4R sample limit while the plan said 2R, and it ignored the floor that residual echo and noise leave on the silent line, above which the detector rises later than 64 decisions.
     - medium
     - The limit stays at 4R, made safe by the hold of R84. The monitor specification states the floor condition (15 dB under the data-mode residual) and the measured floors.
     - model link ``+silence=master`` and ``slave`` on loops 1, 2 and 5 (floors 37.0 to 51.5 dB, rise 17 to 31 decisions), ``link_silent_*``
   * - R86
     - Without fraction bits the reference truncates toward zero at small residual powers and the detector switches itself off.
     - medium
     - The specification states the smallest data-mode residual power at which the recursion holds (65,536), against about 118,000 on loop 4.
     - ``tlm_mon`` (random residual scales). No case at the smallest level
   * - R87
     - An own receive close for another cause within the detector's latency leaves beats from the silent line in the delay line unmarked.
     - low
     - A decision outside the receive direction marks every beat still in the delay line, so the last 64 beats of every receive opening leave marked.
     - ``tlm_stream_session``. No link run with two applies 10 symbols apart
   * - R88
     - A fixed 2.5 dB entry guard keeps PAM-32 on loop5 (43.1 to 43.3 dB against the 42.4 dB threshold) out of data mode, so the 20 Mb/s case never switches.
     - high
     - The guard is the register field ``CFG_MON0.ENTRY_GUARD`` (none, 1.25, 2.0 or 2.5 dB), 2.5 dB by reset. Software writes 0 for PAM-32 on a noise-limited short loop.
     - model link on loop5 in PAM-32 at guard 3 (no data mode) and guard 0 (data mode at 144,883 symbols); open for a reset value that serves PAM-32
   * - R89
     - One margin flag whose threshold follows the mode would put the suspect marks and the margin retrain on the entry threshold while one direction is already open.
     - medium
     - The monitor gives a separate entry flag, which only the ready pattern and the marker read, and a sticky marker-sent bit ends its use.
     - ``tlm_mon``, ``tlm_seq``
   * - R90
     - A flag flickering at the entry threshold changes the ready words so often that the far end's word detector sees gaps adding up to the missed-marker limit, and a working cold start retrains.
     - medium
     - A ready pattern, once sent, is held for 64 ticks.
     - ``tlm_seq_missed``
   * - R91
     - A burst of about 465 symbols in phase 3B retrains with the missed-marker cause, which the plan did not say.
     - low
     - Stated in the sequencer specification. The burst cause keeps its place ahead of it.
     - ``tlm_seq_missed`` (word losses of 440 and 520 symbols)
   * - R92
     - The missed-marker limit of 512 ticks is out of reach of a proof at a useful depth.
     - low
     - The limit is a parameter of the sequencer, proved at 20 ticks.
     - ``formal-seq_cover_missed``
   * - R93
     - A far end whose ready word is already on the line in this end's phase 3A is counted as ready at the tick that enters 3B, because the seen flag is read before the phase change clears it, so the marker goes out ``ready_count`` + 1 symbols after the entry.
     - medium
     - The seen flag is ignored at a phase entry.
     - ``tlm_seq_ready`` (far ready word from 3A), ``mutant-m24``
   * - R94
     - A bound of -12 dB on the step taps against the true change allows at most 49 dB after a step, and four learning windows at shift 0 reach only -10.4 dB.
     - high
     - Not built. Eight dither steps at learning shift 1 after a lead on the equalizer's error passed ``ec_step_truth`` (-15.0 dB) but stopped ``link_rate5_pam4`` in phase 3B, so the dither stage keeps its reset values.
     - ``ec_step_truth`` (outside CI, fails), open (known issues)
   * - R95
     - Rounding a coefficient with fraction bits to the product's width wraps at positive saturation, so a saturated tap enters the product as full-scale negative.
     - medium
     - Not built (the fraction bits were taken back, R42).
     - none
   * - R96
     - Step taps left from an earlier activation would start the dither at a wrong value.
     - medium
     - None needed. Every retrain and every rate or constellation apply passes through the quiet state, whose first pass clears the step taps.
     - ``ec_reset``
   * - R97
     - With the dither on the equalizer's error from its first step, five steps go out uncompensated in full duplex, and on a loop of 44 dB or more each can start a decision-error burst.
     - medium
     - Not built (the lead of phase 3A on the equalizer's error belongs to the change of R94).
     - open
   * - R98
     - A longer dither stage lengthens the slave's wait in phase 3B past its limit.
     - medium
     - Not built with R94. The phase limits are unchanged.
     - none needed while the dither is unchanged
   * - R99
     - The canceller's coefficient and step-tap banks grow from 11,520 to 16,320 flops, past the plan's estimate.
     - low
     - Not built (the fraction bits were taken back, R42).
     - none
   * - R100
     - After a master step c[-1] first reaches its optimum with the slower taps held, and if that is a small share of its full move the master's loop overshoots.
     - high
     - The share was measured with the receiver model: 0.70 on loop 1, 0.85 on loop5 and 0.96 to 1.07 on loops 2 to 4. No hold window is built.
     - ``make dfe-channel DFE_CHANNEL_ARGS="--step-ratio"``, model link on loop 1 (jitter 0.93/128 UI, 3 steps). Long loops open
   * - R101
     - The slave's PI loop sees the detector through the slower taps, which lowers its phase margin.
     - medium
     - None beyond the share of R100. The slave's jitter on loop 1 was 0.33/128 UI.
     - ``link_cold_start``. 100 ppm on the long loops open
   * - R102
     - Leakage biases the settled taps further toward zero, and c[-1] takes up part of it and moves the detector's zero.
     - medium
     - Measured: c[-1] moved 4 LSB on loop 1 and 1 LSB on loop5, about 0.03 of a step, so the beta table stands.
     - ``make dfe-channel``
   * - R103
     - The reference of the 0.5 dB target was unclear, and the double-precision LMS lacked the settling schedule.
     - low
     - The target is against the receiver model, and the double-precision LMS carries the same schedule.
     - ``make dfe-channel``
   * - R104
     - Two decision errors 16 symbols apart in a reference load lock the generator on a word that is wrong once in 16 symbols, and it never unlocks.
     - high
     - Not built (reference training was withdrawn, because it changed nothing at the M&M lock).
     - none
   * - R105
     - On a silent line a trained FBF drives the decisions into a short cycle that the generator reproduces with no disagreement, so lock does not mean that the far end is present.
     - medium
     - Not built. Seen in the model link of the withdrawn change.
     - none
   * - R106
     - A far-end word change late in a verify window unlocks a window late, and up to 384 symbols train on a reference that is wrong half the time.
     - medium
     - Not built.
     - none
   * - R107
     - A start value of g read by the attenuation index at the clearing pass reads an index that the stage's equalizer has not set yet.
     - medium
     - Not built. This is why g is now acquired in the stage (R113 to R118).
     - none
   * - R108
     - A reference-trained equalizer settles c[-1] elsewhere, so the beta table must be generated again.
     - medium
     - Not built with the training. The tables were generated again for the relative step of g.
     - ``make beta-table``
   * - R109
     - The start-phase retries fit no phase timer, and a retrain restarts at the old phase.
     - medium
     - Not built. Nothing moves the master's start phase (known issues).
     - open
   * - R110
     - A loop held until the generator locks has no exit when it never locks.
     - medium
     - Not built.
     - none
   * - R111
     - The inverted lock does not serve a crossed pair, whose words arrive complemented.
     - low
     - Not built.
     - none
   * - R112
     - The 8-bit disagreement count wraps at 256.
     - low
     - Not built.
     - none
   * - R113
     - A relative step of g from the start of the receive-alone stage lets g collapse once the FBF has taken over the decisions (loop3 master, g from 2.0 to 0.004).
     - high
     - The relative step runs at gear 2 only, with a floor at ``g_init``/2.
     - ``make dfe-bisect``, model link on loop3
   * - R114
     - Short cables at 0.5 MBd (550 to 1,650 m) no longer settle in the beta sweep, so their table entries are copies.
     - high
     - Not fixed. The tables copy the nearest measured index, and the specification says so.
     - ``make beta-table BETA_RATE=7``, open (known issues)
   * - R115
     - The canceller's full-duplex error is shifted by the exponent of g, so a g that settles near a power of two (the loop3 slave at 4.03) enters full duplex at either scale, 6 dB apart in the canceller's step and error clip.
     - medium
     - Not fixed.
     - open (known issues)
   * - R116
     - The change's own runs miss the SNR and echo targets on loops 2 and 3 and the cold start on loop3 at two seeds of three.
     - medium
     - Each miss is in the known-issues list.
     - ``make link-loop2``, ``link-loop3``, model link
   * - R117
     - The floor lifts a g that a gain release or steer took below ``g_init``/2 one decision later, and it moves with ``g_init``.
     - low
     - Not fixed. The floor applies at gear 2 alone, and the specification ties it to ``g_init``.
     - open
   * - R118
     - g jitters by 0.6 to 1.4% RMS at gear 2, which moves the attenuation estimate by up to 0.37 dB.
     - low
     - Not fixed. The beta index has its hysteresis and is read after the stage.
     - open
