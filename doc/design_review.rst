Design review
=============

The plan was reviewed before design work by reading it against the requirements and working concrete cases through it.
Each row gives the failing case that the review found, its severity, the fix now in the design, and the test or run that covers it.
A later review of the plan added the cases marked L.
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
     - open: echo return loss enhancement at the master is about 22 dB (known issues)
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
     - ``tlm_agc`` (attenuation from g in full duplex). The AGC step in tracking at the top level is open
   * - R9
     - Mueller and Mueller on z loses its restoring force as the FFE and FBF adapt, so the phase drifts during acquisition.
     - medium
     - Mueller and Mueller works on the FFE's cursor-position input with the decisions. A mode field selects z to measure the drift.
     - ``tlm_ted`` (Mueller and Mueller on the cursor-position input). The printed drift on z is open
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
     - open
   * - L2
     - Idle ones on an all-ones scrambler state keep the state all ones, so the line sends one level, the far end loses timing and retrains.
     - medium
     - Lock-up guard: after a run of 24 equal scrambled bits the transmitter inverts the next input bit, and the descrambler inverts it back.
     - ``tlm_tx_guard``
   * - L3
     - With x referred to the line, timing and equalizer loop gains scale with the loop loss, so registers set for one cable may not train another.
     - medium
     - The equalizer input is normalized by a power-of-two shift chosen from the receive-alone power and held until retrain. The canceller error and the attenuation estimate take the shift into account.
     - ``dfe_norm``, ``tlm_agc``. Training on other reference loops is open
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
     - ``tlm_seq``, ``tlm_ted``, ``tlm_tloop``. Cold start on the link is open (known issues)
