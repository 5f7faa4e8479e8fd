gdf_seq
=======

gdf_seq runs the activation of one end, master or slave, and drives the mode vector that every other unit follows.
It leads the end from the quiet state through phases 1, 2, 3A, 3B and 4, watches the timers and the monitor's flags, retrains from any state, and reads the in-band patterns that the far end sends on the descrambled 2-PAM bits.

The RTL keeps the phases, the retrain causes and the mode vector in ``gdf_seq`` and places the rest in four sub-modules.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``gdf_seq_timers``
     - phase count c, stage count s, the margin and drain counts and every timer compare
   * - ``gdf_seq_stages``
     - receive-alone stages, handover, settling and the frequency band
   * - ``gdf_seq_ready``
     - seen flags, ready exchange, marker, receiver switch and ``rx_invert``
   * - ``gdf_seq_pattern``
     - pattern and marker detector, inside ``gdf_seq_ready``

Ticks and the mode vector
-------------------------

Everything the sequencer decides is decided at a receive tick.
Every input is registered first, so the tick is evaluated in the cycle after ``i_rx_valid``, from the values the inputs had in the ``i_rx_valid`` cycle.
``o_mode`` is a register written at ticks only, so it changes two cycles after ``i_rx_valid`` and holds until two cycles after the next one.
A unit that samples the mode with ``i_rx_valid`` therefore sees the new mode from the symbol after the deciding one.
Inputs that are levels (``i_echo_conv``, ``i_margin_ok``, ``i_margin_entry``, ``i_los``, ``i_tx_data_active``, ``i_tx_drained``, ``i_beta_settled``, ``i_dither_done``, ``i_freq``) are read in the ``i_rx_valid`` cycle.
The index of the newest decoded bits is the ``i_rx_bits_idx`` of the last ``i_rx_bits_valid`` up to and including that cycle (0 after reset).
Pulses (``i_retrain_cmd``, ``i_apply``, ``i_const_apply``, ``i_realign_overrun``, ``i_burst_limit``) are held until a tick consumes them, whether or not they apply to the phase.
A pulse up to and including the ``i_rx_valid`` cycle is taken by that tick, and one in the cycle after it by the next tick.
``o_retrain_evt``, ``o_data_up_evt`` and ``o_data_mode`` change with ``o_mode``.

Timers compare counters that were written at the previous tick.
The compare results are registered one cycle before use, so a tick right after reset sees every timer as not expired.

Counters
~~~~~~~~

Each phase has a symbol count c, which the tick that enters the phase sets to 0.
In a slave's phase 1, every tick that leaves the receive-alone stage in WAIT also sets c to 0.
Every later tick in the phase is evaluated with the current c and then adds one (saturating at 2^20 - 1).
A phase that ends on "c >= T" therefore lasts T + 1 symbols.
The receive-alone stages below have their own count s, kept the same way within each stage.
The master's dither stage in phase 3A reuses s, which restarts at its entry.

Gears follow a schedule on a count n:

.. code-block:: text

   sched(n) = 3 if n >= gear_time_3, else 2 if n >= gear_time_2,
              else 1 if n >= gear_time_1, else 0

At the tick that enters a phase or stage, every count-based mode field takes its value for a count of zero with no timer expired, which means gear 0, the master's phase-1 AGC acquiring, no handover and no attenuation from g.
At the later ticks a gear is sched(n) with n before that tick's increment.

Receive-alone acquisition
-------------------------

An end whose far end sends alone (a slave in the quiet state and phase 1, a master in phase 2) runs four stages, with count s.

.. list-table::
   :header-rows: 1

   * - stage
     - mode
     - next at a tick
   * - WAIT
     - AGC idle, equalizer and loop off
     - ACQUIRE when ``i_los`` is low
   * - ACQUIRE
     - ``agc_acquire``
     - WAIT when ``i_los`` is high, else LATCH when s >= ``agc_time`` outside the quiet state
   * - LATCH
     - ``norm_latch`` for exactly one symbol
     - WAIT when ``i_los`` is high, else ADAPT
   * - ADAPT
     - ``agc_track``, FFE, FBF and g adapt, loop on, ``dfe_gear`` and ``tloop_gear`` = sched(s).
       The detector is M&M on x until the handover below
     - see each phase

An end enters WAIT when it enters the quiet state (slave) or phase 2 (master).
The slave's stages run on from the quiet state into phase 1 without a restart, so a slave keeps listening while it is quiet and can follow a master that starts during that time.
In the quiet state the slave goes no further than ACQUIRE, because gdf_agc returns the normalization shift to its default and gdf_dfe makes no update there.
Its AGC acquires during the quiet state, and the tick that enters phase 1 restarts the count s of an ACQUIRE stage.
The latch therefore comes ``agc_time`` symbols into phase 1 at the earliest, on the master's signal and not on what the AGC heard while both ends were quiet.

Handover and settling
~~~~~~~~~~~~~~~~~~~~~

Each end hands over to the equalizer detector and travels to its tracking point within its ADAPT stage, while it alone receives.
In full duplex and in data mode the phase then moves only to track.

* From the ticks after the entry to ADAPT with s >= ``gear_time_2``, ``atten_from_g`` is set, because the equalizer has converged and g gives the attenuation.
* The stage hands over at the first tick in ADAPT (not its entry) with s >= ``handover_time`` at which the frequency estimate is steady (below), or with s >= ``handover_limit`` whether it is steady or not.
  It stays handed over until it leaves ADAPT.
* From the ticks after the handover, ``ted_sel`` is the tracking detector (``TED_EQ``, or ``TED_MM_Z`` with ``track_mm_z``).
  gdf_ted loads beta with -c[-1] at its first decision in that mode and ramps it to the table entry.
* A settle count q is 0 at the entry to ADAPT.
  At every later tick in ADAPT it is evaluated and then becomes q + 1 (saturating) when the stage has handed over (at this tick or before) and ``i_beta_settled`` is high, and 0 otherwise.
  With ``track_mm_z`` set, ``i_beta_settled`` counts as high, because there is no ramp.
* The stage is settled at a tick in ADAPT (not its entry) at which it has handed over, ``i_beta_settled`` is high and q >= ``settle_time``, that is, once the ramp has ended and the loop has tracked ``settle_time`` more symbols on the final beta.
  "Settled" then holds until the stage leaves ADAPT, so a beta index that moves afterwards, or a far end that falls silent before the loss-of-signal flag, does not undo it.
* From the handover to the end of the stage, ``tloop_int_freeze`` is set, so only the proportional path moves the phase and the loop's frequency estimate keeps the value that M&M acquisition learned.

The frequency estimate is ``i_freq`` (``o_freq`` of gdf_tloop, 2^-32 UI a symbol).
The sequencer keeps a band, its lowest value L and highest value H, and a steady count f:

* At a tick that does not leave the stage in ADAPT, or that enters ADAPT, L and H take the estimate and f becomes 0.
* At every other tick, L and H are widened to include the estimate.
  If H - L then exceeds ``freq_band``, or the estimate is at or beyond the integrator's bound (|``i_freq``| >= ``cfg.tloop.freq_limit`` x 256), L and H take the estimate and f becomes 0.
  Otherwise f becomes f + 1 (saturating at 2^16 - 1).
* The estimate is steady at a tick when f >= ``freq_window``, with f as the previous tick left it.

So the estimate is steady once it has stayed within a band of width ``freq_band`` for ``freq_window`` symbols, away from its bound.
An estimate held at its bound comes from a detector biased by wrong decisions and is never steady.

The handover comes at gear 2 of the equalizer and the loop (``gear_time_2`` <= ``handover_time`` < ``gear_time_3``), after M&M has locked.
At gear 3 the sign-LMS FFE moves c[-1] about 16 times more slowly, and link runs with the handover at gear 3 showed c[-1] lagging the travel, the loop overshooting by 30 to 70 steps and the slicer SNR falling to 6 to 11 dB.
The travel is a phase ramp, which an integrating loop learns as a frequency.
With the integrator running, link runs ended the travel with the slave's estimate 9 ppm off, which took tens of thousands of symbols at gear 3 to unwind and made the slave's flywheel in phase 2 drift.
After the travel the FFE still converges at gear 3 and moves the zero of the equalizer detector, which the integrator would learn as a frequency as well (0.4 ppm over 20,000 symbols in a link run with crystals 100 ppm apart), so the integrator stays held until the stage ends.
A phase whose count s reaches its limit before the stage settles times out as before.

Frequency budget
~~~~~~~~~~~~~~~~

A slave's flywheel in phase 2 runs on the estimate held at the handover, and its integrator runs again (gear 3) from phase 3A.
An error of e in that estimate moves the slave's phase by e x T2 over a phase 2 of T2 symbols, and the slave pulls that back in 3A, which moves the master's received phase by the same amount while the master's loop is frozen.
The steady handover keeps the estimate from being taken while M&M is still pulling in, where it moves by several ppm a window, but it cannot make the estimate better than the wander of the M&M integrator at gear 2, which was about +-1.5 ppm over a few thousand symbols in link runs.
The default band of 4 ppm over 2,048 symbols passes that wander at ``handover_time`` and holds the handover back only while the estimate still moves by more, as it does during pull-in.
With the wander at the handover, e is up to about 1.5 ppm, so the drift is up to 1.5e-6 x T2: 0.06 UI (8 steps) for the 41,000 symbols of phase 2 seen on reference loop 1 and 0.12 UI (15 steps) at the phase 2 limit of 80,001 symbols.
The timers count symbols and M&M has acquired the crystal offset by gear 2 (gear 1 pulls in 100 ppm within its 8,000 symbols), so the budget is the same at every rate and at 100 ppm.
A handover forced by ``handover_limit`` gives no such bound.
Tighter bands were tried on reference loop 1 and never met: at 0.1 ppm over 4,096 symbols with a limit of 28,000, and at 1 ppm over 2,048 symbols with a limit of 24,000, every slave handed over at the limit.
Its travel then ran into gear 3 of the FFE, the slicer SNR fell to 12 to 20 dB, and the cold start failed in phase 3A or 3B.
``handover_limit`` + B must therefore stay below ``gear_time_3``, so that the travel ends at gear 2.

The master's loop has no integrator, so in phase 2 it follows the slave's flywheel with a standing error of e over its proportional gain.
On the equalizer detector at gear 3 (slope about 2^11.6 te LSB a UI after ``eq_shift``, ``kp_shift`` 9) that gain is about 2^-13.4 a symbol, and 1.5 ppm leaves 1.5e-6 x 10,800 = 0.016 UI (2 steps), just beyond the master's dead band of 1.5 steps.
The larger effect on the master is the slave's pull-back in 3A, which the master follows by stepping in full duplex.

Phases
------

The role is ``cfg.common.master`` as read at every tick after which the end is in the quiet state (a retrain included), and it is frozen from phase 1 on.
A change of role in the quiet state returns the receive-alone stages to WAIT.
``mode.master`` shows it, and ``mode.loop_timed`` is its inverse.

.. list-table::
   :header-rows: 1

   * - phase
     - role
     - transmits
     - receives and adapts
     - leaves at a tick when
   * - QUIET
     - master
     - silence
     - nothing
     - c >= ``quiet_time`` and ``i_los`` high, or c >= ``quiet_time`` + ``p2_limit``: phase 1
   * - QUIET
     - slave
     - silence
     - receive-alone stages
     - c >= ``quiet_time``: phase 1
   * - 1
     - master
     - scrambled idle (``TXSRC_IDLE``)
     - EC adapts on its own residual, ``ec_gear`` = sched(c), ``agc_acquire`` while c < ``agc_time``, then ``agc_track``
     - c >= ``p1_time``: phase 2
   * - 1
     - slave
     - silence
     - receive-alone stages
     - stage ADAPT, settled, margin counted in this ADAPT stage, and ``i_los`` high: phase 2.
       Timeout at c >= ``p1_limit``, so counted from the last tick in WAIT
   * - 2
     - master
     - silence
     - EC on, not adapting.
       Receive-alone stages from WAIT
     - stage ADAPT (as the tick finds it), settled, ``i_margin_ok`` high, and the echo-converged pattern seen in this phase: phase 3A.
       Timeout at c >= ``p2_limit``
   * - 2
     - slave
     - pattern: not-ready, then echo-converged once ``i_echo_conv`` has been high at a tick in this phase
     - EC adapts on its own residual, ``ec_gear`` = sched(c), loop as a flywheel, ``agc_track``
     - echo converged, and the master's not-ready or ready pattern seen after that: phase 3A.
       Timeout at c >= ``p2_limit``
   * - 3A
     - master
     - pattern: not-ready
     - EC adapts on its own residual, ``ec_gear`` = sched(c).
       Equalizer and loop frozen.
       From c >= ``p3a_time`` the dither stage: ``ec_step_en``, the EC on the DFE error at gear 3, FFE, FBF and g adapting at gear 3, and ``tloop_dither`` from s >= L
     - dither stage and ``i_dither_done`` high: phase 3B.
       Timeout at s >= ``p3b_limit`` in the dither stage
   * - 3A
     - slave
     - pattern: not-ready
     - full duplex: EC on the DFE error, everything adapts at gear 3, burst gating armed
     - c >= ``p3a_time``: phase 3B
   * - 3B
     - both
     - pattern: not-ready or ready, then the marker, then data
     - full duplex as the slave's 3A, the master with its step taps (``ec_step_en``)
     - both directions switched and both flags up: phase 4.
       Timeout at c >= ``p3b_limit``
   * - 4
     - both
     - data (``TXSRC_DATA``)
     - full duplex
     - retrain only

A master holds its timing loop in phase 2 until gear ``master_loop_gear`` of its ADAPT stage, and through phase 3A.
A master can wait, because the slave transmits on the clock it recovered and leaves the master no frequency to follow.
Mueller and Mueller on the decisions of an equalizer that the residual echo of phase 3A corrupts is biased toward later sampling, and a running loop there walks the phase through whole UIs until the realign range retrains.

In phase 2 the wait must stay short.
The equalizer adapts at whatever receive phase the round trip left, and on reference loop 2 at 2 MBd that phase can be one where gears 0 and 1 do not open the 2-PAM eye.
A loop that starts only at gear 2 then pulls on wrong decisions, the travel runs on an equalizer at about 11 dB, and phase 2 ends below the margin and times out.
From gear 1 the master pulls its phase while the equalizer opens the eye, as a slave does from the start of its stage, so software writes 1 at 2 MBd and below.
At the reset values gear 0 has no loop gain, so 0 and 1 behave alike.
A value of 0 starts the loop with the stage, and 3 acts as 2, because a loop that waited for gear 3 would start after the handover.
The reset value stays 2, because on reference loop 1 at 4 MBd the earlier start cost the master 0.2 to 0.3 dB of slicer SNR and about 1 dB of echo return loss enhancement in model link runs at two seeds.

"Margin seen" means ``i_margin_ok`` was high at a tick after the one that entered the ADAPT stage.
From the tick after the first such tick a margin age counts the ticks in ADAPT (saturating at 2^16 - 1).
The margin counts at a tick when it has been seen and the age, as the previous tick left it, is at least ``cfg.mon.los_time``.
Both are cleared when the stage leaves ADAPT.
A slave that loses the master (``i_los`` high) in ADAPT before its margin counts goes back to WAIT.
A master in phase 2 that loses the slave in any stage also goes back to WAIT, and one whose stage finds WAIT at a tick with s >= ``quiet_time`` and ``i_los`` high retrains (section Restarts).

The age closes a gap between the master going silent and the slave's loss of signal.
On the silent line the slave's equalizer still adapts, and the margin flag can rise before loss of signal does.
What raises it there has not been traced.
Loss of signal rises ``los_time`` residual updates after the residual power has fallen below its level, so a flag that first rose after that fall has not aged enough at that tick, and the slave stays in phase 1 until ``p1_limit`` retrains it.
Only a flag that rises within the residual power's averaging time after the master goes silent, before the average has fallen, can still count, and an impulse that restarts the loss-of-signal count widens that window by its distance from the fall.
A flag that first rose at least about ``los_time`` symbols before the master went silent counts as before.
A real margin first reached within the master's last ``los_time`` symbols is refused, and the slave then times out in phase 1.

The master's 3A has two stages.
For ``p3a_time`` + 1 symbols its canceller re-converges on its own residual at the receive phase it reached in phase 2.
The tick with c >= ``p3a_time`` starts the dither stage, which opens with a lead of L = 256 ``cfg.ec.step_learn_hold`` symbols on the equalizer's error at gear 3 with no step.
The lead is the canceller's own learning hold, so the step taps learn from the first dither step on, at the gear and error source at which 3B and data mode use them.
From the tick with s >= L, gdf_tloop sends ``cfg.tloop.dither_steps`` (rounded up to even) single steps of alternating sign, ``cfg.tloop.dither_interval`` receive symbols apart, and the canceller learns its step taps after each.
``tloop_dither`` stays low on the tick that starts the stage, whatever the compare of the old stage count shows.
The master leaves 3A at the first tick that sees ``i_dither_done`` high, which gdf_tloop raises after the last step and its interval.
The stage times out at s >= ``p3b_limit``.
The slave enters its 3B within a few hundred symbols of the start of the master's dither stage, because both ends spend ``p3a_time`` + 1 symbols in 3A before it, so the slave's own 3B limit already has to cover the lead, the steps and the master's 3B, and the same bound lets both ends time out together.
The lead and the steps must therefore fit with the master's ready exchange in that limit: L + ``dither_steps`` x (``dither_interval`` + 2) plus the master's 3B must stay below ``p3b_limit``.
In the dither stage the canceller adapts on the equalizer's error, not on its own residual.
The step taps learn from the canceller's increments after each step, and the own residual carries the slave's 2-PAM signal at about 5.7 dB above the echo on loop 1, so on the residual they learned mostly gradient noise (-16.5 dB of the coefficients' energy against a real step's change of -34 to -38 dB).
The master's equalizer converged on the slave in phase 2, so its error carries only the residual echo and the noise.

The equalizer adapts through the dither stage at gear 3, c[-1] included, as in 3B.
The slave transmits on the clock it recovered, and at shortened timers its loop is still settling in its 3B, so the master's received signal keeps moving over a stage of L + ``dither_steps`` x (``dither_interval`` + 2) symbols (49,680 at the reset values).
With the equalizer frozen there, the master's MSE in a model link run at rate step 5 with halved timers fell to 1,242 while the lead converged the canceller and then rose to 9,619 by the end of the steps, and its 3B took 9,234 symbols.
With the equalizer adapting, the same run held the MSE between 8 and 26 from about 16,000 symbols into the stage on, and the master's 3B took 409 symbols.
The step taps then also learn with the equalizer in the state in which 3B and data mode use them.
The loop stays off apart from the dither's own steps, because a step of the loop inside a learning window would be learned as part of the dither step.
``burst_arm`` stays low in the dither stage: the loop is off, the sign-LMS updates at gear 3 move each equalizer tap by at most one gear-3 step a symbol, the canceller's error clip bounds every update, and a burst retrain there would add a path that the dither stage's limit does not cover.
A timer alone would not do for the first stage, because in full duplex the monitor's echo flag compares the residual with an input that also carries the far end, so it cannot show when the residual echo falls below the far-end level.

The slave switches from the not-ready to the echo-converged pattern at the tick at which it first sees ``i_echo_conv`` high in phase 2.
That tick also arms its detection of the master's return and clears the pattern detectors, so its own echo, decoded before its canceller converged, can never look like the master.
The master's return is recognized from the master's own patterns (not-ready or ready), not from power, so it is safe whatever the monitor's loss-of-signal input is.

The mode vector
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``phase``
     - the phase
   * - ``tx_src``, ``tx_pattern``
     - as the table, ``TXSRC_SILENT`` in the quiet state and the receive-only phases
   * - ``ec_enable``
     - master from phase 1, slave from phase 2
   * - ``ec_adapt``
     - master phases 1, 3A, 3B, 4; slave phases 2, 3A, 3B, 4
   * - ``ec_err_dfe``
     - master in the dither stage of 3A, 3B and 4; slave 3A, 3B and 4
   * - ``ec_gear``
     - sched(c) where the EC adapts on its own residual, 3 where it adapts on the DFE error, 0 elsewhere
   * - ``ffe_adapt``, ``fbf_adapt``, ``g_adapt``
     - stage ADAPT of the receive-alone stages, slave 3A, 3B and 4, master in the dither stage of 3A, 3B and 4
   * - ``ec_step_en``
     - master in the dither stage of 3A, and in 3B and 4
   * - ``dfe_gear``, ``tloop_gear``
     - sched(s) in stage ADAPT, 3 in phases 2 (slave), 3A, 3B and 4, 0 elsewhere
   * - ``burst_arm``
     - slave 3A, 3B and 4, master 3B and 4
   * - ``agc_acquire``, ``agc_track``, ``norm_latch``
     - as the stages and the table; ``agc_track`` in every phase from 2 (slave) and 3A (master) on
   * - ``atten_from_g``
     - stage ADAPT from s >= ``gear_time_2``, slave phase 2, phases 3A, 3B and 4
   * - ``ted_sel``
     - ``TED_EQ`` in stage ADAPT after the handover, in slave phase 2 and in phases 3A, 3B and 4, ``TED_MM_X`` elsewhere.
       With ``cfg.seq.track_mm_z`` set, ``TED_MM_Z`` replaces ``TED_EQ`` (M&M-only drift runs)
   * - ``tloop_enable``
     - stage ADAPT (for a master from ``tloop_gear`` >= ``master_loop_gear`` on), slave phase 2, slave phase 3A, phases 3B and 4
   * - ``tloop_flywheel``
     - slave phase 2
   * - ``tloop_int_freeze``
     - a master in every phase, and stage ADAPT after the handover
   * - ``tloop_dither``
     - master in the dither stage of 3A from s >= L, never on the tick that starts the stage
   * - ``rx_invert``
     - set by a complemented pattern, cleared at the next retrain

At reset the mode vector is all zero (quiet, silent, everything off) until the first tick.

In-band patterns
----------------

The patterns are read from bit 0 of ``i_rx_bits`` at each ``i_rx_bits_valid``, that is, the descrambled 2-PAM bit.
A 32-bit window w takes each new bit at its low end, so a word sent most significant bit first sits in w as written.

* A 16-bit pattern word W is present when the low 16 bits of w have equalled a rotation of W for 32 bits in a row.
  Each word and each complemented word has its own run count, cleared by any bit that breaks it.
  A run lasts as long as the far end repeats the word.
* The marker is found when all 32 bits of w equal ``MARKER_WORD``, or its complement.

None of the 96 rotations of the three words and their complements coincide, and no window that runs from a pattern into the marker equals the marker before its last bit.

The window, the run counts and the "seen" flags are cleared at every phase change and at the slave's arming tick.
A detection in such a tick is lost, so a pattern must run for 32 more bits.

A complemented word or marker means a crossed pair.
Where it counts (master phase 2, slave phase 2 once armed, and phase 3B), it sets ``mode.rx_invert`` at the next tick, and gdf_stream then negates the decisions before demapping.
``rx_invert`` stays set until the next retrain.
Either polarity counts as the pattern itself.

Switch to data
--------------

In phase 3B each end tells the far end whether it is ready, and each direction switches on its own.

1. Own flags.
   An end is ready to open at a tick when ``i_echo_conv`` and ``i_margin_entry`` are both high, and ready for data mode when ``i_echo_conv`` and ``i_margin_ok`` are both high.
   ``i_margin_entry`` compares the MSE with the entry threshold, which for PAM-8 and larger lies a guard below the margin threshold, and equals ``i_margin_ok`` otherwise (Monitor specification, section Flags).
   It sends the ready pattern while ready to open and the not-ready pattern otherwise, with one exception: once it sends the ready pattern, it keeps it for at least ``SEQ_READY_HOLD`` (64) ticks in a row, unless the marker, data or a phase change ends it first.
   At a tick in 3B that sends neither the marker nor data, the ready pattern is sent when the end is ready to open, or when the ready pattern went out at the previous h ticks in a row with 0 < h < ``SEQ_READY_HOLD``.
   The hold keeps a flag that flickers near its threshold from cutting the words into pieces shorter than the far end's detector needs (48 symbols), which the far end would otherwise count as absent words (section Missed marker).
2. Far-end ready.
   The far end counts as ready from the tick after its ready pattern is first present in this phase, or after its marker.
   A ready count r is 0 at the first tick at which the far end counts as ready, and every tick adds one after it is evaluated (saturating).
3. Marker.
   At a tick where the end is ready to open and either the far end's marker was seen, or the far end counts as ready with r >= ``ready_count``, the end sets ``tx_pattern`` to ``PAT_MARKER`` and holds it.
   gdf_tx sends the marker and ``DATA_SWITCH_GAP`` idle 2-PAM symbols, then switches to the data constellation and raises ``i_tx_data_active``.
   At the first tick that sees ``i_tx_data_active`` high the sequencer sets ``tx_src`` to ``TXSRC_DATA``.
   gdf_tx must stay switched through that change.
4. Receiver switch.
   The far end's marker, found in phase 3B for the first time in this session, makes ``o_slice_switch`` pulse for one cycle, 3 cycles after the ``i_rx_bits_valid`` of its last bit.
   ``o_slice_switch_idx`` is that bit's ``i_rx_bits_idx`` + 1 + ``DATA_SWITCH_GAP``, modulo 256, and holds until the next pulse.
   gdf_dfe slices 2-PAM up to the symbol before that index and the data constellation from it.
   The receive direction counts as switched from the first tick at which (index of the newest decoded bits - switch index) modulo 256 is below 128.
   The decisions trail the receive index of the tick by the 23 FFE symbols and the equalizer latency, so a switch judged on ``i_rx_idx`` would start data mode before the first data decision and hand the stream 2-PAM decisions as data beats.
5. Data mode.
   At a tick where the receive direction has switched (at an earlier tick), ``i_tx_data_active`` is high, and ``i_echo_conv`` and ``i_margin_ok`` are both high, the end enters phase 4.
   ``o_data_mode`` rises with the mode and ``o_data_up_evt`` pulses once.
   Data mode is never entered without both flags, and an end whose flags drop after its marker waits in 3B until they return or ``p3b_limit`` ends the phase.

A marker counts as the far end's ready.
So an end that becomes ready long after the far end, and whose ready count is then already complete, sends its marker at once, and the far end, which sees that marker but never the ready word, still sends its own.
It also lets an end whose flags dropped while the far end switched send its own marker once it is ready again.

For PAM-8 and larger no end sends its marker, which commits its transmit to that constellation, unless its MSE is below the entry threshold.
The receive direction switches on the far marker alone, and phase 4 and the margin retrain read ``i_margin_ok``, so an end whose MSE rises between the two thresholds after its marker still enters phase 4.
The hold can keep the ready pattern on the line for up to 63 ticks after the end stopped being ready to open, and the far end may answer with its marker meanwhile. The own marker still waits for the entry flag.

Two ends that are both ready in phase 3B, and stay so, both switch.
Let D be the latency of the pattern detector in symbols (48, since a 32-bit run of a 16-bit window needs 16 + 32 bits of the word), M that of the marker (33) and R = ``ready_count``.
Counted from the tick at which the later end is ready, both ends have sent their marker within D + max(R, M) + 3 symbols, and both have taken the far end's marker within M + 1 more.
The later end's ready word reaches the earlier end after D symbols, and its ready count or the far marker then decides.
At the defaults that is 307 and 341 symbols.

The switch reaches gdf_dfe in time when the bits of a symbol come to the sequencer less than ``DATA_SWITCH_GAP`` symbols, less 3 cycles, after gdf_dfe has sliced it.
gdf_stream gives the bits 2 cycles after the decision, so the budget holds by a wide margin.

Retrain
-------

A retrain takes the end to the quiet state from any state, latches the cause in ``o_cause`` and pulses ``o_retrain_evt`` once.
Every hard and soft reset also starts in the quiet state, with ``o_cause`` = ``CAUSE_RESET`` and no event pulse.
The quiet state clears every session flag, ``rx_invert``, the switch state and the pattern detectors, and re-reads the role.
The quiet time must be longer than the far end's loss-of-signal time (``cfg.mon.los_time``), so a retraining or reset end always makes the far end see loss of signal.

Causes are taken at a tick in this order, and the first that applies wins.

.. list-table::
   :header-rows: 1

   * - cause
     - code
     - applies
   * - software command (``i_retrain_cmd``)
     - ``CAUSE_SOFTWARE`` (1)
     - every phase, the quiet state included
   * - apply that leaves the constellation unchanged (``i_apply`` without ``i_const_apply``), or constellation apply (``i_const_apply``) made outside data mode or taken outside phase 4
     - ``CAUSE_APPLY`` (2)
     - every phase
   * - constellation apply made in data mode and taken in phase 4, once drained
     - ``CAUSE_APPLY`` (2)
     - see below
   * - realign overrun (``i_realign_overrun``)
     - ``CAUSE_REALIGN`` (7)
     - every phase but the quiet state
   * - burst that does not end (``i_burst_limit``)
     - ``CAUSE_BURST`` (6)
     - where ``burst_arm`` is set in the current mode
   * - loss of signal (``i_los`` high)
     - ``CAUSE_LOS`` (4)
     - phases 3A, 3B and 4, and a master's phase 2 whose stage is in WAIT with s >= ``quiet_time``
   * - margin low (``i_margin_ok`` low) for ``margin_time`` + 1 ticks in a row
     - ``CAUSE_MARGIN`` (5)
     - phase 4
   * - far-end words absent for ``OPEN_LIMIT`` ticks without the far marker (below)
     - ``CAUSE_MISSED_MARKER`` (9)
     - phase 3B
   * - phase time limit
     - ``CAUSE_TIMEOUT`` (3)
     - slave phase 1, phase 2, the master's dither stage and phase 3B, as the table

A constellation apply made in data mode (``o_data_mode`` high in the apply cycle, the same sample gdf_stream takes) and taken at a tick in phase 4 starts a drain instead, also when the same apply changes the rate.
gdf_stream sends the queued beats at the old constellation and raises ``i_tx_drained``.
The first tick that sees ``i_tx_drained`` high retrains with ``CAUSE_APPLY``.
If the stream has not drained after 64 ticks, the 65th retrains anyway.
An apply in the cycle of the tick that enters phase 4 is therefore flushed by the stream and retrains at the next tick.
Any other apply taken at the tick that starts the drain, or during it, still retrains at once.

For the margin cause, the count of ticks with ``i_margin_ok`` low starts at 0 on entry to phase 4 and returns to 0 at every tick with the flag high.
A tick with the flag low retrains when the count has already reached ``margin_time``, and adds one otherwise.
A reset reports ``CAUSE_RESET`` (8), and ``CAUSE_NONE`` (0) is never reported.

Missed marker
~~~~~~~~~~~~~

A far end in phase 3A or 3B sends a pattern word until its marker, so in phase 3B the words stop without a marker being found only when the far end has switched its transmit and the marker was missed (a bit error in its 32 bits), or when the far end has gone quiet.
The end then retrains at once instead of waiting for ``p3b_limit``, because every beat the far end sends meanwhile is lost.

* A word is present in a cycle when ``o_present`` or ``o_present_inv`` of the pattern detector (section In-band patterns) has any bit set.
* In phase 3B the sequencer keeps an absence count a. The tick that enters 3B sets a to 0.
  At every later tick that leaves the end in 3B, a becomes 0 if a word was present in any cycle from the previous tick's cycle up to the cycle before this tick, or if the far marker has been found in this session, and a + 1 (saturating at 1023) otherwise.
* At a tick in phase 3B at which the far marker has not been found and a, as the previous tick left it, is at least ``OPEN_LIMIT``, the end retrains with ``CAUSE_MISSED_MARKER``.
  ``OPEN_LIMIT`` is a parameter of gdf_seq whose default, and the shipped value, is ``SEQ_OPEN_LIMIT`` (512). The reachability proof sets it lower.

Bound: the run of the last word breaks within the marker's 32 bits, so an end that misses the far marker retrains at most ``OPEN_LIMIT`` + 35 symbols after the decision of the marker's first bit.
It retrains earlier when no word was present since it entered 3B, because the count then runs from the entry, but never before ``OPEN_LIMIT`` ticks in 3B.
Before, such an end waited for ``p3b_limit``.
At 4 MBd the bound is about 137 us, and at 0.5 MBd about 1.1 ms.
The far end then hears the quiet line and retrains on loss of signal as after any retrain.
In ``make model-link MODEL_LINK_ARGS="+miss_marker=slave"`` on loop 1 with PAM-4 (seed 1), the slave missed the master's marker at symbol 143,107, retrained with this cause 488 symbols later, and the master, in data mode since 143,164, retrained on loss of signal 2,655 symbols after that, so the master sent data for 3,086 symbols that no receiver took.
With ``+miss_marker=master`` the figures were 486 and 2,723 symbols.
Both ends then trained again, and the end that missed the marker reached data mode at 295,084 and 298,634 symbols from reset.

In an exchange that works, the gaps between present words last at most 48 symbols where the far end changes its word or the detector is cleared at a phase change, and at most 47 + 48 where a not-ready word shorter than a detection sits between two ready words, which the ready hold limits to one such gap per 64 ticks.
A burst in 3B that hides the words for about ``OPEN_LIMIT`` - 48 symbols (464) also retrains with this cause, because the words return only 48 symbols after it ends.
That is deliberate: the far marker may have fallen into the burst, and ``burst_limit`` (4,000 decisions at reset) would retrain only later, with ``CAUSE_BURST``.
A far end that goes quiet in 3B is reported with this cause too when the own loss of signal comes later than the limit, as it does at the reset values (1,000 updates).

Restarts
~~~~~~~~

The two ends meet again after a reset or retrain of either end only through a master's phase 1 that the slave hears from its start.
Three rules make sure that such a phase 1 always comes:

* A master leaves the quiet state only once ``i_los`` is high, that is, once the slave has stopped sending.
  A master that resets or retrains while the slave is settled in phase 1 falls silent just as at the end of phase 1, so the slave enters phase 2 and sends.
  The master then waits in the quiet state until the slave's ``p2_limit`` ends that phase, instead of starting a phase 1 that the sending slave cannot hear.
  It leaves at c >= ``quiet_time`` + ``p2_limit`` in any case, and at a saturated c, so a line that never falls quiet cannot hold it for good.
  The slave stops sending at most L + ``p2_limit`` + 1 symbols after the master fell silent (L below), and L is below ``quiet_time``, so this limit never ends the hold while the slave still sends.
* A slave's phase 1 count restarts at every tick in WAIT, so ``p1_limit`` counts from the master's signal.
  A slave that hears no master waits in phase 1 without a timeout, and a master's phase 1 that starts late is never cut short.
* A master whose phase-2 stage waits in WAIT for ``quiet_time`` symbols with ``i_los`` high retrains with ``CAUSE_LOS``.
  The slave starts to send L symbols after the master falls silent, where L is the fall of the slave's residual average plus ``los_time``.
  A longer silence means the slave did not leave phase 1, or has timed out in phase 2, and is now listening.

The master's stage left WAIT 1,560 to 3,128 symbols into phase 2 in model link runs on loops 1 to 5 (the most on loop5 at 4 MBd, 2,642 on loop 1), so ``quiet_time`` leaves 968 symbols of margin at the reset values.
``quiet_time`` must stay above 2L for the same reason that it must stay above the far end's loss-of-signal time.

Bound: after any reset or retrain of either end, and with every stage that follows succeeding at its first full attempt, the master starts a phase 1 that the slave hears from its start within the longest of these cases:

.. list-table::
   :header-rows: 1

   * - case
     - master's phase 1 starts within
     - at the reset values, with L = 3,100
   * - the master restarts while the slave is settled in phase 1 or sends in phase 2
     - the shorter of L + ``p2_limit`` + 1 + L and ``quiet_time`` + ``p2_limit`` + 1
     - 84,097
   * - the slave restarts in the master's phase 1 and cannot settle before it ends
     - ``p1_time`` + 1 + 2 (``quiet_time`` + 1)
     - 68,195
   * - the slave restarts in the master's phase 2, 3A, 3B or 4
     - L + 2 (``quiet_time`` + 1)
     - 11,294
   * - the master restarts while the slave is quiet, in phase 1 without its exit, or in 3A, 3B or 4
     - the longer of ``quiet_time`` + 1 and 2L
     - 6,200

The link then trains as in a cold start counted from the master's phase 1, which took 139,385 symbols on loop 1 in the model link (data mode at 143,482 symbols from reset) and takes at most 220,005 symbols with every stage at its limit.
At the reset values both ends are therefore back in data mode within about 84,100 + 139,400 = 223,500 symbols of the event.
With every stage at its limit the same sum reaches 304,102 symbols, above the 300,000-symbol cold-start target.
A stage that fails repeats the cycle, so these figures bound the return only when the line allows the activation to succeed.

With the master reset 40,000 symbols into its phase 1 and the slave settled, ``make model-link MODEL_LINK_ARGS="+reset_end=master"`` gave data mode at both ends 223,932 and 223,874 symbols after the reset.
There the hold ended at its limit, 84,096 symbols after the reset and 1,497 after the slave's phase 2 timed out, before the master's own loss of signal.
The RTL link test ``make test-link_reset_phase1_master`` gave 223,631 symbols, and ``make test-link_retrain_phase1_master``, a software retrain at the same point, 223,824.
With the slave reset 30,000 symbols into the master's phase 1, too late to settle before that phase ends, ``make model-link MODEL_LINK_ARGS="+reset_end=slave +reset_into=30000"`` showed the master retrain 4,097 symbols into its phase 2 and both ends in data mode 177,798 and 177,743 symbols after the reset.
Before these rules the slave's phase 2 and the master's phase 1 overlapped, the slave timed out in phase 2 at symbol 126,697 of the run and the master in phase 2 at symbol 188,196, and the two ends then timed out in turn with no data mode.

Timers and defaults
-------------------

All timers are in symbols.
The defaults below are the reset values of the registers.

.. list-table::
   :header-rows: 1

   * - field
     - default
     - use
   * - ``quiet_time``
     - 4,096
     - quiet state, longer than the far end's loss-of-signal time, and the master's wait for the slave in phase 2
   * - ``p1_time``
     - 60,000
     - master phase 1, the master's echo canceller and the slave's whole receive-alone acquisition
   * - ``p1_limit``
     - 100,000
     - slave phase 1 from the master's signal, covers the master's phase 1 with a margin for a late start
   * - ``p2_limit``
     - 80,000
     - phase 2 at both ends, slave echo canceller and master receive-alone acquisition
   * - ``p3a_time``
     - 20,000
     - master's echo canceller at its new receive phase
   * - ``p3b_limit``
     - 120,000
     - phase 3B up to data mode, and the limit of the master's dither stage, which the slave waits out in its 3B
   * - ``agc_time``
     - 2,000
     - AGC acquisition before the equalizer adapts
   * - ``gear_time_1``, ``gear_time_2``, ``gear_time_3``
     - 4,000, 12,000, 32,000
     - gear schedule, with 4,000 symbols of gear 0 for the equalizer to open the eye while the timing loop is held
   * - ``handover_time``
     - 20,000
     - stage ADAPT before the equalizer detector, 8,000 symbols into gear 2, where M&M has locked
   * - ``settle_time``
     - 12,000
     - tracking on the final beta before the stage may end, which covers the proportional travel of about 40 steps at gear 2 seen on reference loop 1
   * - ``ready_count``
     - 256
     - far-end ready before the marker
   * - ``margin_time``
     - 4,000
     - margin low in data mode before a retrain
   * - ``track_mm_z``
     - 0
     - tracking stays on M&M on z instead of the equalizer detector
   * - ``freq_window``
     - 2,048
     - symbols the frequency estimate must stay in its band before the handover, about one time constant of the loop at gear 2
   * - ``freq_band``
     - 17,180 (4 ppm)
     - width of that band, 2^-32 UI a symbol
   * - ``handover_limit``
     - 22,000
     - latest handover, 2,000 symbols after ``handover_time``
   * - ``master_loop_gear``
     - 2
     - gear of the master's receive-alone stage from which its timing loop runs, 1 at 2 MBd and below

Cold-start budget
~~~~~~~~~~~~~~~~~

A receive-alone stage settles about 2,002 + H + B + 12,001 symbols after the far end's signal appears, where H is the stage count at the handover (20,001 to 22,001) and B is the length of the beta ramp.
At a ``beta_slew`` of 1, B is the distance in C LSB from -c[-1] at the M&M lock to the table entry, which is at most about 7,500 on the reference loops (38 steps of 190 LSB on loop2 without NEXT).
The stage therefore settles within about 41,500 symbols when the estimate is steady at ``handover_time``, and within about 43,500 symbols at the latest.

* The slave settles within the master's phase 1 of 60,001 symbols, with about 10,000 symbols to spare at best and 8,000 at worst, less the master's late start.
  A master's estimate is held at zero, so it is steady from one window into its stage and hands over at ``handover_time``.
* The master's phase 2 adds the slave's loss-of-signal time (1,000 symbols) before its own stage starts, so it ends after about 50,500 symbols, within ``p2_limit``.
* The master's 3A takes 20,001 symbols and then the dither stage, a lead of 16,384 symbols and 8 steps of 4,162 (49,680 in all).
  The slave waits that out in its 3B, and with the master's ready exchange it must stay below ``p3b_limit``.
  The exchange takes about 450 symbols at 4 MBd and at rate step 5 with the reset timers, but with every activation timer halved the slave's timing still settles during the master's frozen 3A, and at rate step 5 the master's MSE rose from 2,100 to 17,000 over the dither stage and its 3B took 17,000 symbols (model link), so the slave waited 49,900 symbols.
  ``p3b_limit`` = 120,000 keeps 10,000 symbols in hand in that case.
* Phase 3B is the ready exchange, a few hundred symbols plus ``ready_count``.

At the defaults a cold start therefore takes about 4,097 + 60,001 + 42,500 + 69,700 + 1,000 = 177,300 symbols of the master.
The master's dither stage and 3B both end within the slave's 3B limit, because a slave that times out there goes quiet and the master follows on loss of signal.
Even with phase 2 at its limit and the dither stage and 3B using the whole of the slave's 3B, a cold start takes at most 4,097 + 60,001 + 80,001 + 20,001 + 120,001 = 284,101 symbols, which stays under the 300,000-symbol target.
With PAM-8 or larger the end that finishes its canceller last waits in 3B until its MSE is below the entry threshold, which on reference loop 1 with PAM-8 made the cold start 148,895 and 154,112 symbols at seeds 1 and 3 in ``make model-link MODEL_LINK_ARGS="+const=2 +seed=N +settle=0"``, against 143,343 and 148,102 with no guard.
The dither stage must fit in its limit (L + ``dither_steps`` x (``dither_interval`` + 2) plus the master's 3B below ``p3b_limit``), and ``handover_limit`` + B + ``settle_time`` must stay below ``p1_time`` less ``agc_time`` and a margin for the master's late start.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``i_rx_valid``, ``i_rx_idx``
     - in
     - receive tick from gdf_rxfe, and its index, which the unit does not use
   * - ``i_rx_bits_valid``, ``i_rx_bits``, ``i_rx_bits_idx``
     - in
     - descrambled bits of one decision and its index, from gdf_stream
   * - ``i_echo_conv``, ``i_margin_ok``, ``i_los``
     - in
     - monitor flags.
       ``i_margin_ok`` also stands for timing lock
   * - ``i_margin_entry``
     - in
     - monitor's entry flag, read by the ready pattern and the marker
   * - ``i_burst_limit``, ``i_realign_overrun``
     - in
     - retrain causes from gdf_mon and gdf_ec
   * - ``i_tx_data_active``, ``i_tx_drained``
     - in
     - gdf_tx has switched to data, gdf_stream has drained
   * - ``i_beta_settled``
     - in
     - gdf_ted's beta ramp has ended on the equalizer detector
   * - ``i_dither_done``
     - in
     - gdf_tloop has sent its dither steps
   * - ``i_freq``
     - in
     - gdf_tloop's frequency estimate
   * - ``i_retrain_cmd``, ``i_apply``, ``i_const_apply``
     - in
     - register commands
   * - ``o_mode``
     - out
     - mode vector
   * - ``o_slice_switch``, ``o_slice_switch_idx``
     - out
     - receiver switch to the data constellation
   * - ``o_data_mode``
     - out
     - phase 4
   * - ``o_cause``, ``o_retrain_evt``, ``o_data_up_evt``
     - out
     - last retrain cause, one-cycle events

Other units
-----------

The sequencer relies on these behaviours of its neighbours:

* gdf_dfe gives one decision per receive symbol in every phase and returns its slicer to 2-PAM while ``mode.phase`` is ``PHASE_QUIET``.
* gdf_tx leaves the data constellation and drops ``o_data_active`` while ``mode.tx_src`` is neither ``TXSRC_DATA`` nor the marker pattern.
* gdf_mon's ``o_los`` means the far end's signal is absent.

Invariants
----------

These are asserted in the RTL, each as concurrent SVA and again as a one-expression clocked assertion on small helper registers for the formal proofs.

* Data mode is never entered without ``i_echo_conv`` and ``i_margin_ok`` high at the deciding tick.
* ``o_data_mode`` is high exactly in phase 4.
* The mode vector changes only in the cycle after a tick is evaluated.
* ``o_slice_switch`` pulses at most once per session, and only in phase 3B.
* After ``o_retrain_evt`` the phase is the quiet state.
* The transmitter is sent to data only after the marker, and phase 4 only with ``tx_src`` at data.
* A retrain with ``CAUSE_MISSED_MARKER`` comes only from phase 3B without the far marker, and the absence count is zero outside phase 3B.
* A constellation apply that drains retrains with ``CAUSE_APPLY`` only at a tick that sees ``i_tx_drained`` high or at the drain limit, and a drain runs only in phase 4.

Reset
-----

Reset puts the sequencer in the quiet state with c = 0, the receive-alone stage at WAIT, every flag, counter and pending event cleared, the role at slave until the first tick and ``o_cause`` at ``CAUSE_RESET``.
A tick in the first cycle after reset is taken normally, with the timer rule above.
