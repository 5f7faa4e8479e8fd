Design review
=============

The plan was reviewed before design work by reading it against the requirements and working concrete cases through it.
Each row gives the failing case that the review found, its severity, the fix now in the design, and the test or run that covers it.
A later review of the plan added the cases marked L.
The change that moved the handover into receive-alone acquisition and added the canceller's step taps was reviewed in the same way (R18 to R22), and so were the change that holds the loop integrator during the receive-alone travel and in a master (R23 to R31), the handover on a steady frequency estimate (R32 to R35), the gain release in long bursts (R36 to R41), the canceller's data-mode settling and leakage (R42 to R48), the idle AGC's overload descent, the finer FBF coefficients and the dither stage on the equalizer's error (R49 to R56), the decision-free gain steering (R57 to R63), the equalizer's rounding and FBF settling (R64 to R66), the master's loop gear and the slave's margin age (R67 to R74), the step taps' learning hold (R75 to R83), the monitor's silence detector (R84 to R87), the entry margin of the larger constellations and the retrain on a missed marker (R88 to R92), the canceller's fraction bits and the dither stage learned at the gear of data mode, neither of which is in the design (R94 to R99), the FFE's data-mode settling (R100 to R103), reference training in the receive-alone stages, which was withdrawn after its review (R104 to R112), the relative step of g at gear 2 (R113 to R118), the monitor's gain watch and the level steering in a burst (R119 to R121), the relative step of g at gear 3 (R122, R123 and R125), the start-phase retry of the master's phase 2, which was not built (R129 to R134), gear 2 of the equalizer at the start of full duplex, which was withdrawn (R135 to R138), the canceller's fraction bits and the dither stage after the learning hold (R141 to R144), the master's equalizer adapting through the dither stage (R145 to R149), the ADC overload hold of the suspect mark (R151 to R156), and the constellation apply in data mode, the outputs in the first reset cycle and the update of g on the released enable alone (R157 to R170).
R93 was found by replaying one end against the bit-exact model, R124 by making the model link run the link test's order of events, R126 to R128 by a reset in the master's phase 1 on the model link, R139 and R140 by the whole-block layout and the register file's APB proof, and R150 by the shortened-timer cover run.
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
     - ``link_beta_ramp_burst`` (an impulse 100 symbols into a ramp of the slave's beta in data mode, with ``link_beta_ramp`` as the control): the phase moved one step during the burst and 33 in all, as in the control, and the test passes on the release RTL, where on the design before the canceller's dither stage it failed its single SNR read after the burst A burst inside the ramp of the handover cannot occur, because ``burst_arm`` is low in that stage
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
     - Built. The coefficients and step taps carry 12 bits below the product's LSB, sized in the canceller specification from the settled shift and the residual that 50 dB leaves.
     - ``ec_*`` unit tests, the replays, ``link_cold_start`` (master 51.9 dB), model link over 500,000 symbols (master 53.2 dB). No long-loop run on the RTL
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
     - model link ``+loop=loop4 +rate=7 +late_master=20000``: the slave descends from PGA code 63 to 33 within 2,000 symbols and data mode comes 139,844 symbols after the master's reset. No RTL link run at 0.5 MBd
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
     - The master's equalizer adapts at gear 3 through the dither stage (R145). The loop stays off but for the dither steps.
     - ``link_rate5_pam4``, model link ``+slave_flywheel_3a=1`` (no effect at the reset values on loop 1)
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
     - ``link_agc_step_master_pam16`` and ``link_agc_drop_master_pam16`` (``make link-extended``): no wrong beat without the mark since R151, but both still fail (known issues)
   * - R59
     - The steer windows sit inside the noise of the power measure, so a link without a level change can start steers, and the reference is taken before the canceller has settled.
     - medium
     - The windows were widened to 32 and 16 units (1.5 and 0.75 dB), about 5 to 6 sigma of what the model link showed on loop 1, and the reference is taken 8,192 residuals into phase 4. No long run on loop 4.
     - ``tlm_agc``, model link on loop 1. No loop 4 run of the steering (known issues)
   * - R60
     - Residual echo after an uncompensated master step raises the residual power on a loop with the far end far below the echo, so the steer lowers g although the level did not change.
     - medium
     - Not built. The step taps now learn by reset, which lowers the residual a step leaves.
     - model link ``+settle=0 +traffic=100000 +steer_free=1`` on loop 1 and on loop4 at 0.5 MBd: no steering request with 2 and 1 master steps. The level steering now acts only in a burst (R121)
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
     - ``tlm_seq``, ``seq_tb``, model link ``+late_slave=N`` for N from 10,000 to 38,000 (the stage's settle bound decides every run). The fall-time and impulse cases are open (known issues)
   * - R69
     - A master reset or retrain while the slave is in phase 1 looks to the slave like the end of phase 1, so the slave enters phase 2 and sends while the master starts again, which can cost 140,000 symbols of the 300,000 budget.
     - medium
     - Fixed by the restart rules (R126 to R128).
     - ``link_reset_phase1_master``, ``link_retrain_phase1_master``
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
     - Fixed. The dither stage waits the learning hold before its first step, so every step learns at the gear and error source of data mode.
     - ``ec_step_truth`` (-14.8 dB at seed 1), ``link_cold_start``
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
     - Built, with the dither fields kept at their reset values in the shortened-timer runs (R141) and the master's equalizer adapting in the stage (R145), which let ``link_rate5_pam4`` pass again.
     - ``ec_step_truth``, ``link_rate5_pam4``, ``link_cold_start``
   * - R95
     - Rounding a coefficient with fraction bits to the product's width wraps at positive saturation, so a saturated tap enters the product as full-scale negative.
     - medium
     - No fault: P has 25 bits, so a saturated positive tap enters the product as +2^23.
     - ``ec_bounds``
   * - R96
     - Step taps left from an earlier activation would start the dither at a wrong value.
     - medium
     - None needed. Every retrain and every rate or constellation apply passes through the quiet state, whose first pass clears the step taps.
     - ``ec_reset``
   * - R97
     - With the dither on the equalizer's error from its first step, five steps go out uncompensated in full duplex, and on a loop of 44 dB or more each can start a decision-error burst.
     - medium
     - No step is sent during the lead, so none goes out uncompensated.
     - ``ec_step_truth`` (no learning in the lead)
   * - R98
     - A longer dither stage lengthens the slave's wait in phase 3B past its limit.
     - medium
     - ``CFG_P3B_LIMIT`` is 120,000 by reset and the dither stage is bounded by it, so the slave's 3B limit covers the stage. The worst cold start is 284,101 symbols.
     - model link tables in the replay notes
   * - R99
     - The canceller's coefficient and step-tap banks grow from 11,520 to 16,320 flops, past the plan's estimate.
     - low
     - Built. The lane rings hold 16,320 flops.
     - ``make synth``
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
   * - R119
     - Gain watch: a clipped impulse gives sign(e) sign(x) of -1 at every decision, so the watch releases g about 45 decisions into a strong impulse instead of 500.
     - low
     - Accepted and stated in the monitor specification (Gain watch). The released update skips decisions beyond the grid, so g holds through the impulse.
     - ``tlm_mon`` (forced-agreement segments against the model), ``link_impulse_burst``, ``link_impulse_long``
   * - R120
     - A 1,000-symbol impulse 2 to 3 dB above the far end keeps the watch off and the burst on, so the level steering gated by the burst lowers g by 2 to 2.5 dB, and in PAM-32 a symbol-level model retrained on the margin at 3 of 3 seeds.
     - medium
     - Not fixed for PAM-8 and larger. Leaving PAM-4 without steering was tried, but with the watch alone the 3 dB drop on loop 1 retrained, because FBF error propagation made the watch read the wrong sign. The gate is the burst alone.
     - ``link_impulse_long`` (PAM-4), open for PAM-32 (known issues)
   * - R121
     - A 3 dB drop of the far-end level on loop 1 retrained on the burst limit with a coarse level average of 1,024 symbols, because the average lagged and the steer fired late or with the wrong sign.
     - medium
     - The coarse average is 32 times faster than the fine one (64 symbols by reset) and the steering acts only in a burst.
     - ``link_agc_step_master``, ``link_agc_step_slave``, ``link_agc_step_small``, model link ``+level_step=master`` at six settling lengths
   * - R122
     - Relative gear-3 step of g: while the gain steering's timers run (12,288 residuals after a trigger) the steer holds g within one or two bins, so a false coarse trigger is not undone by the new step.
     - medium
     - Accepted. The equalizer specification says that a steer overrides the step, and the level steering now acts only in a burst (R121), which removes the false trigger on a quiet line.
     - model link ``+ppm_master=50 +ppm_slave=-50 +traffic=500000`` at seeds 1 and 2
   * - R123
     - In PAM-16 and PAM-32 a level step of 0.2 to 0.7 dB starts a burst within 9 to 613 decisions, the freeze holds g, neither steer nor release acts, and the burst limit retrains the link.
     - medium
     - Not built. Letting the gear-3 step of g run through the freeze above PAM-4 is a new rule that was not checked.
     - open (known issues)
   * - R124
     - A model link run of the long impulse gave 2,088 suspect beats against the RTL's 2,695, so it could not show a fix.
     - medium
     - The model link's burst started before the link test's register accesses and drew other noise. With the link test's order of events (``+burst=slave``) the two give the same figures to the digit.
     - ``replay_impulse_long``, model link ``+burst=slave +traffic=5000``, ``link_impulse_long``
   * - R125
     - ``CFG_G_MU.MU_SHIFT_3`` changes meaning, and a value of 13 at g = 1.3 gives a zero step, so g never moves at gear 3.
     - low
     - The field is the relative step 2^-(9 + ``MU_SHIFT_3``) of g with a useful range of 0 to 8, in the interface and the equalizer specification.
     - ``dfe_gain_release`` (follow at shift 5, stop at shift 13)
   * - R126
     - A master that resets or retrains while the slave is settled in phase 1 falls silent as at the end of phase 1, the slave enters phase 2, and the two ends time out in turn with no data mode.
     - high
     - A master leaves its quiet state only with loss of signal, or at ``quiet_time`` + ``p2_limit``. The return to data mode is bounded in the sequencer specification (section Restarts).
     - ``link_reset_phase1_master``, ``link_retrain_phase1_master``, ``tlm_seq`` restart checks, model link ``+reset_end=master``
   * - R127
     - The slave's ``p1_limit`` counts from its own phase-1 entry, so it cuts short a master phase 1 that starts late.
     - high
     - A slave's phase-1 count restarts at every tick that leaves its stage in WAIT.
     - ``tlm_seq`` (phase 1 times out exactly ``p1_limit`` ticks after WAIT), ``formal-seq``
   * - R128
     - A master whose slave missed phase 1 or timed out waits out ``p2_limit`` in phase 2.
     - medium
     - A master whose phase-2 stage is in WAIT after ``quiet_time`` ticks with loss of signal retrains with ``CAUSE_LOS``.
     - ``tlm_seq``, model link ``+reset_end=slave +reset_into=30000``
   * - R129
     - Start-phase retry in phase 2: ``p2_limit`` of 100,000 does not cover a second attempt at the slowest stage (100,072 symbols, 112,065 at the specification's longest phase 2, and the scaled timers need more).
     - high
     - Not built. A retry on 2,048 low-margin ticks that re-enters LATCH with ``p2_limit`` at 95,000 was planned.
     - open (known issues)
   * - R130
     - The half-UI move of the retry is measured from where the failed attempt ended, so it can start the second attempt at the first one's sampling phase.
     - high
     - Not built. The move was to start from the phase at the first ACQUIRE.
     - open
   * - R131
     - The retry does not clear the equalizer, so the wrong solution and the old g carry into gear 0.
     - medium
     - Not built.
     - open
   * - R132
     - 64 steps in about 770 cycles break the rule of one phase step a symbol.
     - medium
     - Not built. One step a receive tick, as the dither does, was planned.
     - open
   * - R133
     - A failed retry pushes the next activation past 300,000 symbols (about 303,851 on loop4 at seed 3).
     - medium
     - Not built.
     - open
   * - R134
     - A longer phase 2 lets the slave's flywheel drift 19.2 steps instead of 15.4, which the master's frozen loop must absorb later.
     - medium
     - Not built.
     - open
   * - R135
     - Gear 2 of the equalizer at the start of full duplex: the converged equalizer moves the detector's zero away from beta, the master's loop walks 2 to 3 steps a block and its echo return loss enhancement falls from 50 to 43 dB on loop2.
     - high
     - Withdrawn. The long loops' loss is listed with its three parts (tracking point, unconverged equalizer, master's own steps).
     - model link on loops 2 to 4, seeds 1 to 3 (channel notes, section Data-mode loss on the long loops)
   * - R136
     - Gear 2 in the slave's 3A lets its integrator learn the detector's moving zero as 2.2 to 5.9 ppm.
     - medium
     - Withdrawn with R135.
     - none
   * - R137
     - The gear-2 update of g ignores the burst freeze in full duplex, and one level of RMS impulse noise moved g by 3.8 dB.
     - low
     - Withdrawn with R135. A burst retrain in loop3's 3A seen with gear 2 through the receive-alone stage may share the cause.
     - model link on loop3 with ``CFG_GEAR_TIME3=48000``
   * - R138
     - The two sequencer changes together (the retry and gear 2 in full duplex) put up to 28 master steps into data mode and a failed retry at about 313,700 symbols.
     - medium
     - Neither is built.
     - none
   * - R139
     - The whole block misses setup at the slow corner by 0.255 ns on ``i_paddr[4]`` to ``u_regs.read_word_r[5]``, the read decode behind the 30% input delay.
     - high
     - The decode and the read mux work from an address flop that follows the bus outside access phases. No wait state is added.
     - ``make pnr UNIT=gdf_top``, ``make synth``, the register tests and replays
   * - R140
     - An address flop with a reset, loaded in setup phases only, serves a transfer whose access phase runs through a reset at address 0.
     - medium
     - The flop has no reset and follows the bus in every cycle outside an access phase.
     - ``formal-regs_apb``
   * - R141
     - Canceller fraction bits with the dither stage: at a third of the timers the unscaled lead leaves the slave about 5,746 symbols of 3B after a 27,488-symbol dither stage, less than the setting that already failed.
     - medium
     - The shortened-timer link runs keep the dither interval, ``p3b_limit`` and the quiet time at their reset values, so the learning windows keep their length and the slave can wait out the stage.
     - ``link_rate5_pam4``, ``link_rate2_third_pam8``, model link at rate step 2 on a third of the timers (data mode at 94,348 symbols)
   * - R142
     - A dither interval scaled to 2,082 or 1,388 symbols at learning shift 1 leaves the step taps at -10.0 or -7.2 dB of the true change.
     - medium
     - The same: the shortened-timer runs keep the dither interval at its reset value.
     - ``ec_step_truth`` (-14.8, -14.8 and -14.7 dB at seeds 1 to 3)
   * - R143
     - The lead counts sequencer ticks and the learning hold counts adapting passes, so a snapshot in the lead (about 27 held passes) leaves the first dither step outside a learning window.
     - low
     - Not built. Seven windows still reach about -13.9 dB in the review's model.
     - open (known issues)
   * - R144
     - A 36-bit coefficient does not fit the 32-bit snapshot word, and the plan gave no widths, rounding or leak meaning for the wider words.
     - medium
     - The canceller specification gives C 36 bits, P 25, the step 29, S 32, M 34 and q 29, the leak on the 36-bit word, and a snapshot of C >> 12 and S >> 8.
     - ``ec_*`` unit tests against the model, the replays (which now compare the step taps of the snapshot too)
   * - R145
     - The master's equalizer and loop frozen through a 49,680-symbol dither stage: at rate step 5 on halved timers the master's MSE rose from 1,242 to 9,619 and ``link_rate5_pam4`` retrained on a burst in 3B.
     - high
     - The master's FFE, FBF and g adapt at gear 3 through the dither stage, with its loop still off but for the dither steps (R55).
     - ``link_rate5_pam4``, ``link_cold_start``, ``link_ppm_minus``, ``formal-seq``, model link at rate step 5
   * - R146
     - With the master's equalizer adapting, c[-1] follows 60 to 99% of each dither step within one interval.
     - low
     - Accepted. The last step leaves at most 0.4 step on the detector's zero at 3B entry, and the step taps take about 1% of the change.
     - ``link_cold_start`` (51.9 dB), ``link_rate5_pam4`` (step taps -40.3 dB on the model link)
   * - R147
     - The lead starts at about 9 dB of echo return loss enhancement, not at the residual echo level of the slave's 3A.
     - low
     - The plan's reason was dropped. A start of the adaptation half-way through the lead was not taken, because the adapting equalizer's MSE fell at least as fast as the frozen one's over the lead.
     - model link at rate step 5, trace every 2,000 symbols
   * - R148
     - With ``burst_arm`` low in the dither stage an impulse reaches the adapting equalizer with no freeze.
     - medium
     - Not built.
     - open (known issues)
   * - R149
     - The master's proportional path could run ahead of the rate-limited step after 3B entry.
     - medium
     - No change. The master's net steps after 3B entry match the frozen design's, and its 3B took 409 symbols.
     - model link at rate step 5, ``link_rate5_pam4``
   * - R150
     - A quiet time halved with the other timers makes the master retrain on loss of signal 2,049 symbols into phase 2, before the slave, which enters phase 2 about 2,822 symbols after the master goes silent, starts to send.
     - high
     - The shortened-timer link runs keep the quiet time at its reset value. The master's wait for the slave still uses ``quiet_time``, which is listed as a weakness.
     - ``link_rate5_pam4``, model link at rate step 5
   * - R151
     - ADC overload: a clipped sample on an outer level's cursor compresses it by one level with an ordinary slicer error, so neither the MSE nor the burst detector marks the wrong beat (``link_agc_step_master_pam16``: 26 to 29 wrong beats without the mark).
     - high
     - A full-scale ADC word reloads a hold of 40 decisions in the monitor, and the suspect output is high while it runs.
     - ``link_agc_step_master_pam16`` (no wrong beat unmarked), model link per-beat check, ``tlm_mon``
   * - R152
     - Steady clipping marks most beats (one clip marks up to 105), and no register tells software why.
     - high
     - Not built. No saturation count or hold field was added. The cost was measured: 7,607 of 40,000 beats in the PAM-16 level step, none in the loop 1 and loop5 cold starts.
     - model link PAM-16 step, ``link_cold_start``, ``link_pam16``; open for a count (known issues)
   * - R153
     - The feedback filter can carry a clip-driven wrong decision beyond the hold, which ends 9 to 11 decisions after the last decision that used the sample.
     - medium
     - Kept at 40 on measurement: holds of 40 and 128 both left none of 242 wrong beats unmarked, and 128 marks 11,244 beats against 7,607. No directed single-clip test.
     - model link PAM-16 step at both holds, ``link_agc_step_master_pam16``
   * - R154
     - A clip in the last samples before a receive opening marks its first beats, against the plan's statement that clips outside the opening cost nothing.
     - low
     - The monitor specification gives the window (a clip in the last 38 symbols before the opening).
     - ``link_cold_start`` (no beat marked), ``make model-link``
   * - R155
     - A reload and a countdown of the hold in the same cycle were not ordered.
     - low
     - The reload wins and that decision is not counted.
     - ``tlm_mon`` (63 reloads in a decision's cycle)
   * - R156
     - The interface did not list ADC overload as a cause of the suspect mark.
     - low
     - The stream rules list it, with the 40-decision and 64-beat bound.
     - model link per-beat check
   * - R157
     - A constellation apply in phase 4 also pulses ``o_apply``, and the sequencer took the pending apply as a rate apply. The end retrained at the next tick and the stream flushed its queued beats (``TX_FLUSH_COUNT`` 15 and 16).
     - high
     - The sequencer holds applies apart by kind. A constellation apply made in data mode and taken in phase 4 drains, also when the same apply changes the rate.
     - ``link_const_apply_drain``, ``link_const_apply_drain_rate``, ``tlm_seq_apply``, formal ``seq``
   * - R158
     - The active constellation and rate change at the apply, while the drain still runs at the old ones.
     - low
     - No change. The equalizer slices and the transmitter maps with the constellation taken at the switch, and the front end takes a new rate only in the quiet state. The monitor's margin threshold follows the active constellation at once, so beats received during the drain can be marked, and a margin retrain needs ``margin_time`` + 1 ticks, more than the 16-symbol drain.
     - ``link_const_apply_drain`` (beats from master to slave); the beats the applying end receives during the drain are not checked
   * - R159
     - An apply in the cycle of the tick that enters phase 4 was flushed by the stream, which saw data mode low, and drained by the sequencer, which waited for the 65th tick with the transmit port ready while later beats went out at the old width.
     - high
     - The sequencer drains only a constellation apply made in data mode, the sample the stream takes. Such an apply is flushed and retrains at the next tick. A beat written after the flush can still go out at the old width before that tick (listed as a weakness).
     - ``tlm_seq_apply`` (applies in the ticks that enter and leave phase 4), formal ``seq``
   * - R160
     - The stream reports drained when its FIFO is empty, while the last beat is still in the transmitter.
     - low
     - No change. The quiet state lets the shaping filter ring out, and the far end decodes the last beat.
     - ``link_const_apply_drain`` (all 16 beats arrive in order)
   * - R161
     - A second apply that keeps the constellation, made during a drain, retrains at once and flushes the beats still queued.
     - low
     - No change. The cause table retrains on it in every phase, and ``TX_FLUSH_COUNT`` counts the beats. Software applies once before the retrain.
     - ``tlm_seq_apply``, formal ``seq``
   * - R162
     - A flush under a source that offers a beat in every cycle might never empty the FIFO.
     - low
     - No case. ``o_tx_tready`` is low through a flush, so it ends on the beats queued at its start.
     - ``tlm_stream``
   * - R163
     - ``o_rx_tvalid`` and ``o_phase_req`` came from synchronous-reset flops and were high in the first reset cycle, ``o_phase_req`` also in the first cycle of a soft reset.
     - medium
     - Both are gated with the reset that applies to them. The unit assertions, the proofs and the link harness's port checks start at the first reset cycle.
     - ``link_reset_first_cycle_hard``, ``link_reset_first_cycle_soft``, ``gate-reset``, formal ``stream_rx``, ``stream_tx`` and ``tloop``
   * - R164
     - An APB access held across a reset by a requester that is not reset never completes.
     - low
     - No change. ``i_rst_n`` is the bus reset, and an APB requester returns to IDLE in it.
     - ``regs`` tests (an access in the first cycle after each reset)
   * - R165
     - A phase acknowledge delayed across a reset could be taken for a new request.
     - low
     - No change. After any reset the loop issues no request before the sequencer leaves the quiet state, ``quiet_time`` symbols later. The interface gives no bound on the acknowledge delay (listed).
     - open
   * - R166
     - The gated outputs have combinational paths from the reset port.
     - low
     - The paths are timed with the port budgets, and every layout meets them (Physical design, section Reset paths to outputs).
     - ``make pnr UNIT=gdf_top``, ``make pnr UNIT=gdf_stream``, ``make pnr UNIT=gdf_tloop``
   * - R167
     - At gear 2 the base enable also updated g after a decision beyond the outer boundary, so a clipped impulse sample moved g.
     - medium
     - The acquisition update of g takes the released enable alone.
     - ``dfe_gear2_outside``, the assertion in ``gdf_dfe_ctrl``
   * - R168
     - The same held for a release with the freeze low, which the monitor keeps after a burst and raises from its gain watch.
     - medium
     - Every relative update of g but a steer takes the released enable alone.
     - ``dfe_gear2_outside`` (gears 2 and 3), ``link_agc_step_master``, ``link_agc_step_slave``, ``link_agc_step_small``, ``link_impulse_burst``, ``link_impulse_long``
   * - R169
     - With the freeze ignored at gear 2, g can rise on noise before the far end's signal arrives, and from a g so large that every decision lies beyond the boundary nothing brings it down.
     - high
     - No change, partly shown. The release RTL already updated g through the freeze on decisions inside the boundary, and the change removes only those beyond it. The model link on loop 1 and on loop 2 at rate step 3 (seed 1) gave the same figures to the digit before and after. At the reference noise g falls to its floor on a silent line. Noise within about 14 dB of the far end's normalized level raises g, with some decisions always inside the boundary, and after the far end arrives g is still 4 to 6 times too large at the end of gear 2 (listed).
     - model link loops 1 and 2, ``link_cold_start``, ``dfe_gear2_noise`` (fails, outside CI); open
   * - R170
     - The floor of g at gear 2 could undo a steer of g below it.
     - low
     - Cannot meet. The gain control steers g only in data mode, at gear 3, and the floor applies only at gear 2.
     - none needed
