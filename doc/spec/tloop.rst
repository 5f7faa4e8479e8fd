gdf_tloop
=========

gdf_tloop is the timing loop.
A proportional-integral filter turns each timing error from gdf_ted into a phase increment, an NCO phase register accumulates it, and the register's 1/128 UI part is turned into step requests to the front end's clock synthesizer.
The integrator is the frequency estimate.
The count of acknowledged steps is the sampling phase, and for a master it also drives the echo canceller's realign at each UI wrap.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - quantity
     - width
     - LSB
     - range
   * - timing error te
     - 16, signed
     - te LSB
     - -32768 to 32767
   * - proportional term p
     - 32, signed
     - 2^-32 UI
     - exact, no clamp needed
   * - integrator F (frequency estimate)
     - 32, signed
     - 2^-40 UI a symbol
     - +-B, where B = ``freq_limit`` x 2^16 (at most about 1950 ppm)
   * - loop output v
     - 32, signed
     - 2^-32 UI
     - +-0.5 UI a symbol
   * - phase register P
     - 41, modulo 2^41
     - 2^-32 UI
     - P[40:25] counts 1/128 UI steps modulo 2^16
   * - acknowledged count A (``o_phase_count``)
     - 16, modulo 2^16
     - 1/128 UI
     - read as signed
   * - ``o_freq``
     - 24, signed
     - 2^-32 UI a symbol
     - F[31:8]

P has 32 fractional UI bits.
A 100 ppm offset is 1e-4 UI a symbol, about 429,500 LSB of P and 1.1e8 LSB of F, so the flywheel keeps it to well under 0.01 ppm.
100 ppm shows as about 429,500 in ``o_freq``.

Loop update
-----------

The loop runs one update for each ``i_te_valid`` while ``mode.tloop_enable`` is high and ``mode.tloop_dither`` is low.
gdf_dfe gives one decision per receive symbol in every phase and gdf_ted one error per decision, so there is one update per receive symbol at a fixed latency.
The mode fields, ``i_freeze`` and the gear's shifts are taken in the ``i_te_valid`` cycle.
Otherwise the error is dropped and F and P hold, apart from the dither steps below.
A request already outstanding still completes.

The gear g (``mode.tloop_gear``) selects kp = ``kp_shift_g`` and ki = ``ki_shift_g``.
An update works in this order:

.. code-block:: text

   p      = (te * 2^16) >>> kp                    exact in 32 bits
   i      = (te * 2^16) >>> ki                    exact in 32 bits
   v      = flywheel ? F >>> 8
                     : sat32(p + (F >>> 8))       F before this update
   F      = clamp(F + i)    unless hold, to [-B, B]
   P      = P + v           modulo 2^41, v sign-extended

``>>>`` is an arithmetic right shift (truncation toward minus infinity), and sat32 clamps to [-2^31, 2^31 - 1].
F + i is computed in 33 bits before the clamp.
The integrator holds when ``i_freeze`` (a burst in progress), ``mode.tloop_int_freeze`` or ``mode.tloop_flywheel`` is high.
In flywheel the error is ignored and the phase advances on the frequency estimate alone.

So the phase register moves by p + F/256 a symbol in 2^-32 UI, and the integrator by te 2^(16 - ki) in 2^-40 UI.
With a detector slope of S te LSB per UI, the proportional gain is S 2^(-16 - kp) per symbol and the integral gain S 2^(-24 - ki).

Step requests
-------------

A positive step (``o_phase_dir`` high) moves every later ADC strobe, and DAC strobe when loop-timed, later by 1/128 UI.
A negative step moves them earlier.

In the compare cycle, 4 cycles after the ``i_te_valid`` of an update, the unit compares P with A.
A is the count of acks that came up to the cycle before.
Let e be the signed 22-bit value {P[40:25] - A, P[24:19]}, which is P - A in 1/64 step units, truncated.
The dead band D is ``cfg.tloop.dead_band`` for a master (``mode.master``) in full duplex (``mode.phase`` 3A, 3B or 4), and zero otherwise, with the mode taken in the compare cycle.
A master acquiring in phase 2 therefore steps freely, because its echo canceller is not adapting then.

* e >= 64 + D asks for a positive step.
* e < -D asks for a negative step.
* Otherwise no step is asked.

With D = 0 a step is asked whenever the 1/128 UI part of P (P[40:25]) differs from A.
A request is raised only when all of these hold in the compare cycle:

* a step is asked,
* no request is outstanding (``o_phase_req`` low, so an ack in the compare cycle is too late),
* at least one ``i_rx_valid`` has come since the previous request was raised (or since reset), not counting one in the raise cycle itself,
* for a master in full duplex, at least 128 ``cfg.tloop.min_step_interval`` updates have been made since the previous request was raised (or since reset), counting this one.
  The count saturates at 2^15 - 1, and an interval of 0 allows every update.
* ``mode.tloop_dither`` is low.

A step that is asked but not raised is not queued.
The next update asks again from the new P.
P may therefore run ahead of A when the loop output exceeds one step a symbol, and the gains must keep it below that.

``o_phase_req`` rises in the cycle after the compare, 5 cycles after the ``i_te_valid`` of the update, and stays high until the cycle after ``i_phase_ack``.
``o_phase_dir`` is set with the rise and holds until the next rise.
An ``i_phase_ack`` while ``o_phase_req`` is low is ignored.

Dither
------

While ``mode.tloop_dither`` is high (a master at the end of phase 3A) the loop ignores its timing errors and steps the phase itself, so that the echo canceller can learn its step taps.
It sends K single steps of alternating sign, the first one positive, and each step also moves P by one step (2^25 LSB) in its direction.
K is ``cfg.tloop.dither_steps`` rounded up to even (9 bits, so 255 gives 256), and the dither always ends on the phase it started from.
Rounding up keeps a setting of 1 from turning the dither off, which would leave the step taps at zero and the first master step uncompensated.
P - A is therefore the same after the dither as before it, and the loop does not step back when it runs again.

The unit keeps a count n of dither steps raised (8 bits) and a count w of receive symbols (16 bits, saturating).
While ``tloop_dither`` is low, n is 0 and w is 2^16 - 1.
While it is high, every cycle works on the values at its start:

* A dither step is raised when n < K (n counts in 9 bits), w >= ``dither_interval``, no request is outstanding, and a receive tick has come since the previous request was raised (as for loop steps).
  Its direction is positive when n is even.
  The raise adds one to n and moves P[40:25] by one, and ``o_phase_req`` rises in the next cycle as for a loop step.
* An ack taken with a request sets w to 0, and otherwise every ``i_rx_valid`` adds one to w.
* ``o_dither_done`` is registered from ``tloop_dither`` high, n >= K, no request outstanding and w >= ``dither_interval``.
  It falls in the cycle after ``tloop_dither`` drops.

So the first step is raised at once, each later one ``dither_interval`` receive symbols after the ack of the one before, and ``o_dither_done`` rises ``dither_interval`` symbols after the last ack.
With ``dither_steps`` at zero it rises one cycle after ``tloop_dither``.
Dead band and minimum interval do not apply to dither steps, but a dither step resets the count of updates since the last request.
A request that is outstanding when the dither starts completes first, and its ack restarts w.

Acknowledged steps
------------------

An ack moves A by one in the requested direction.
In the next cycle ``o_step_done`` pulses for one cycle and ``o_phase_count`` shows the new A.

UI wraps
--------

The unit keeps R, the value of A at the last realign.
For a master, when A - R (16-bit, signed) reaches +128, ``o_realign`` pulses with ``o_realign_dir`` high, and R moves up by 128.
At -128, ``o_realign`` pulses with ``o_realign_dir`` low, and R moves down by 128.
The pulse comes in the same cycle as the ``o_step_done`` of the step that completed the UI, and ``o_realign_dir`` holds until the next realign.
Counting from the last realign gives a full UI of hysteresis, so a dither across the wrap point causes no second realign.
While ``mode.phase`` is ``PHASE_QUIET``, R follows A, so every session starts centred.

A slave never pulses ``o_realign``, but R moves at its wraps in the same way, so A - R stays within one UI in both roles.
A slave's wraps are only counted, in the upper 9 bits of ``o_phase_count``.

Master step rate
----------------

Every master step moves the echo sampling instant by 1/128 UI, which is about -37 dB of the echo.
The residual jumps to that level at each step and falls back at the echo canceller's power time constant tau (symbols) at its boost gear.
At a mean rate of R steps a symbol the residual grows by about 10^-3.7 R tau of the echo power, for R tau well below one.
For 50 dB echo return loss enhancement with 3 dB left for the canceller's own misadjustment, that part must stay below -53 dB:

.. code-block:: text

   R tau <= 0.025,  that is, at most one master step every 40 tau symbols

The master needs few steps, because the slave transmits on the clock it recovers from the master.
The master's receive phase therefore has no frequency to follow, only the slave's tracking steps (a one-step sawtooth) and wander.
The dead band must cover the slave's step and the master loop's own jitter, so the master steps only when its phase really moves.
Where that still gives steps faster than the bound, the minimum interval enforces it, and it must then be at least 40 tau.
With tau of 500 symbols, that is one step every 20,000 symbols at most (``min_step_interval`` = 157) for a step that the canceller does not compensate.
The ``cfg.ec.step_boost_count`` should cover about 3 tau, the recovery of one step to below -50 dB.

The canceller's step taps add the expected change of every coefficient at each master step, so only the error of that prediction is left, and the bound above scales up by the ratio of the echo change to that error.
The step taps learn in a window of ``cfg.ec.step_learn_window`` receive symbols after each step, and a second step inside the window would be learned as part of the first.
The minimum interval is therefore at least that window.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - field
     - format
     - use
   * - ``kp_shift_0`` to ``kp_shift_3``
     - 5-bit unsigned
     - proportional right shift for gears 0 to 3
   * - ``ki_shift_0`` to ``ki_shift_3``
     - 5-bit unsigned
     - integral right shift for gears 0 to 3
   * - ``dead_band``
     - 8-bit unsigned, 1/64 step (2^-13 UI)
     - master dead band D in full duplex, up to about 4 steps
   * - ``min_step_interval``
     - 8-bit unsigned, 128 updates
     - master minimum spacing of requests in full duplex, up to 32,640 updates
   * - ``dither_steps``
     - 8-bit unsigned
     - dither steps at the end of the master's phase 3A, an odd value rounded up, 0 for none
   * - ``dither_interval``
     - 16-bit unsigned, receive symbols
     - spacing of dither steps, from the ack of one to the raise of the next
   * - ``freq_limit``
     - 15-bit unsigned, 2^-24 UI a symbol
     - bound B of the frequency estimate either side of zero, in units of 2^16 LSB of F

Starting values
---------------

With M&M on x the detector slope is about 2^17 te LSB per UI before the shift on loop1, so ``mm_shift`` = 5 gives S of about 2^12 per UI.
The proportional gain is then 2^(-4 - kp) and the integral gain 2^(-12 - ki) per symbol.
Critical damping needs ki close to 2 kp - 2.

.. list-table::
   :header-rows: 1

   * - gear
     - kp_shift
     - ki_shift
     - use
   * - 0
     - 31
     - 31
     - loop held while the equalizer opens the eye
   * - 1
     - 4
     - 6
     - pull-in, bandwidth about 4e-3 of the symbol rate
   * - 2
     - 6
     - 10
     -
   * - 3
     - 9
     - 16
     - tracking, bandwidth about 1.2e-4 of the symbol rate

Gear 0 holds the loop, because M&M on the decisions of an equalizer that has not opened the eye is biased, and at the gains of gear 1 the bias walks the phase through whole UIs.
The sequencer's gear 1 starts after 4,000 symbols, by which a 100 ppm offset has moved the phase by 0.4 UI, within the pull-in range of gear 1.
The tracking gear keeps the loop slower than the FFE's last gear, which the equalizer detector needs (c[-1] follows a phase change only at the FFE's step rate).
For the master in full duplex we start with ``dead_band`` = 96 (1.5 steps), which covers the slave's one-step sawtooth, and ``min_step_interval`` = 32 (4,096 updates).
In the steady state the master's steps then come 65,000 symbols or more apart, and only the catch-up after phase 3A brings steps within 16,384 symbols of each other.
The master travels to its tracking point in phase 2, but it still enters data mode 3 to 4 steps early.
At the end of phase 2 c[-1] lags the travel, so the detector shows about 1.7 steps of error where the phase is 5 steps early.
In phase 3A the master's loop is off while the slave's integrator settles again at gear 3 and moves the slave's transmit phase about 2 steps later.
The master then steps later about 4 times in its first 80,000 symbols of data mode.
With both crystals at 0 ppm it steps 5 times in its first 50,000, so the slave's steps against the crystal offset do not cause them.
After that it steps about once in 100,000 symbols.
The detector's zero lies between two step values, and the proportional path integrates the error into P, so A moves between those two values each time P has crossed the dead band.
The sequencer holds a master's integrator in every phase (``mode.tloop_int_freeze``), so the master's loop is proportional only.
Its received signal has no frequency to follow, and an integrator would only learn the transient of M&M pull-in and the slave's flywheel error in phase 2 (15 to 17 ppm in link runs) and then unlearn it in full duplex by stepping.

We chose ``dead_band`` and ``min_step_interval`` from the runs below.
Each is a model link on loop1 with the crystals at +50 and -50 ppm and 500,000 symbols of data mode after 10,000 of settling.
The first two rows are the reset configuration and ``min_step_interval`` = 128 on the design with the equalizer's symmetric rounding and the step taps learning by reset, and the third row the reset configuration on the design before them.
Each row below those changes one master field or both ends' gear 3 shifts of the third row, with every beta entry at the index 4 value (3,952).
The phase figures are the master's, from the model's MMSE-optimal phase.

.. list-table::
   :header-rows: 1

   * - configuration
     - master steps, first 100,000 symbols
     - master steps, 500,000 symbols
     - mean phase (1/128 UI)
     - RMS jitter (1/128 UI)
     - master echo return loss enhancement (dB)
   * - reset values
     - 4
     - 6
     - +0.18
     - 0.79
     - 49.1
   * - ``min_step_interval`` = 128
     - 6
     - 9
     - +0.21
     - 1.14
     - 47.4
   * - reset values, design before
     - 4
     - 6
     - +0.36
     - 0.85
     - 48.4
   * - ``dead_band`` = 192
     - 4
     - 6
     - +0.42
     - 1.05
     - 48.5
   * - ``dead_band`` = 255
     - 4
     - 5
     - +0.47
     - 1.15
     - 48.8
   * - ``min_step_interval`` = 255
     - 3
     - 12
     - +0.29
     - 1.74
     - 47.0
   * - ``kp_shift_3`` = 10, ``ki_shift_3`` = 18
     - 5 in the first 50,000
     - not run further
     - -3.78 over the first 50,000
     - 1.62 over the first 50,000
     - 42.9 over the first 50,000

A wider dead band saves at most one step and leaves A longer away from the detector's zero, which costs more jitter than the steps are worth.
An interval of 32,640 updates lets P run ahead of A, so A overshoots and the master steps back and forth.
At 16,384 updates the catch-up steps come exactly 16,384 symbols apart, but P runs ahead of A in each wait, so the master takes 6 steps where 4 suffice and misses the jitter target.
A lower gear 3 gain leaves the master further from its tracking point at the end of phase 2.
The steps that remain are the catch-up after phase 3A, so fewer master steps need the master aligned before data mode rather than a slower loop.

The integrator is bounded at ``freq_limit`` = 3,355 (200 ppm), twice the largest crystal offset, which leaves room for the overshoot of pull-in at gear 1.
M&M on the decisions of an equalizer that started at a phase where the eye does not open (a reset or retrain can leave the phase anywhere in the UI) has a bias of its own, which without the bound wound the slave's integrator up to its 32-bit limit (1,950 ppm) in a link run after the master's soft reset.
The slave then sent its phase 2 pattern 1,950 ppm off, which the master's loop, having no integrator, could not follow, and phase 2 timed out at every attempt.
At the bound the phase moves at no more than about 200 ppm against the far end, and the sequencer never takes an estimate at its bound as steady.

For the dither we use ``dither_steps`` = 8 and ``dither_interval`` = 4,160, which is the learning window and 64 symbols for the step to reach the canceller's error.
The 8 steps take about 33,300 symbols after the sequencer's lead, within the sequencer's ``p3b_limit`` limit of the dither stage.

Saturation
----------

.. list-table::
   :header-rows: 1

   * - point
     - pulse
     - when
   * - integrator
     - ``o_sat_int`` (SAT_TLOOP_INT)
     - F + i lies outside [-B, B]
   * - loop output
     - ``o_sat_out`` (SAT_TLOOP_OUT)
     - sat32 clamps p + F/256

Each pulse lasts one cycle, 2 cycles after ``i_te_valid``.

Reset
-----

Reset clears F, P, A, R, the request, the realign direction, ``o_dither_done`` and every counter, and sets w to 2^16 - 1.
An ack that arrives in a reset cycle is ignored.
A request outstanding at reset is withdrawn: ``o_phase_req`` is low from the first reset cycle.
The front end may still apply the step it was about to take, and an ack for it after reset finds no request and is ignored.
A is then off by that one step, which only moves the reference of ``o_phase_count``.
Reset always starts the sequencer in the quiet state, and the loop reacquires from there.
An update in the first cycle after reset is taken normally.
