gdf_agc
=======

The AGC sets the 6-bit PGA code from the ADC power, fixes the equalizer input normalization once a training, and estimates the loop attenuation that indexes the beta table.
Everything it computes is in the logarithmic domain, from a leading-one position and a 16-entry table, so the unit has no divider and no multiplier wider than the residual square.

.. code-block:: text

   o_adc_power --> log2 --> acquire / track --> pending code --(at o_sym_strobe)--> o_pga_code
        '--------> attenuation (receive alone, before atten_from_g)
   i_g, o_norm_shift --> log2 --> attenuation (atten_from_g) --> o_atten --> o_beta_index
   i_residual --> square --> average RP --> log2 --> (at norm_latch) --> o_norm_shift
                     '--> averages AC, AF --> log2 --(with i_g)--> watch --> o_g_steer, o_g_steer_up

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - i_cfg, i_mode
     - in
     - cfg_t, mode_t
     - ``agc.*``, and ``mode.phase``, ``tx_src``, ``agc_acquire``, ``agc_track``, ``atten_from_g``, ``norm_latch``
   * - i_rx_valid
     - in
     - 1
     - receive symbol tick from gdf_rxfe
   * - i_sym_strobe
     - in
     - 1
     - one clock after the ADC strobe of each symbol's selected sample, from gdf_rxfe
   * - i_adc_power
     - in
     - 16
     - ADC mean square in units of 128 ADC LSB^2
   * - i_res_valid, i_residual
     - in
     - 1, line_t
     - echo canceller output
   * - i_g
     - in
     - gain_t
     - equalizer gain g, unsigned Q4.12
   * - i_burst_active
     - in
     - 1
     - burst state from gdf_mon
   * - o_pga_code
     - out
     - 6
     - PGA gain code, 0.75 dB a code
   * - o_norm_shift
     - out
     - 4
     - equalizer input normalization s
   * - o_atten
     - out
     - 8
     - attenuation estimate, 0.5 dB units
   * - o_beta_index
     - out
     - 4
     - beta table index
   * - o_g_steer, o_g_steer_up
     - out
     - 1, 1
     - request to move g in data mode, and its direction (up when high)

Logarithm
---------

Every logarithm in the unit is the same function of an unsigned word v, in units of 1/16 octave:

.. code-block:: text

   L(v) = 16 e + T[m]      e = position of the leading one of v
                           m = the four bits below it (zero-filled when e < 4)
   L(0) = 0
   T    = 0, 1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 15   (round(16 log2(1 + m/16)))

For a power, one unit of L is 0.188 dB, and for an amplitude 0.376 dB.
The conversions below use 4 units for one PGA code (0.75 dB of power, exact within 0.4 percent), and whole sixteenths of a dB: 3 for a power unit and 6 for an amplitude unit.

Symbol tick
-----------

At every ``i_rx_valid`` the unit samples ``i_adc_power``, ``i_g``, the mode fields, ``o_pga_code``, ``o_norm_shift`` and every ``cfg.agc`` field except ``norm_target`` and the ``level_*`` fields as they stand in that cycle.
The PGA decision, the attenuation and the beta index of that symbol come from those samples only, so a setting written in any other cycle takes effect from the next tick.
``cfg.agc.norm_target`` is sampled with the residual that latches the shift (see below).

PGA code
~~~~~~~~

With Lp = L(``i_adc_power``) and Lt = L(``cfg.agc.power_target``), the power error is d = Lt - Lp (positive when the signal is too small).
A decision is taken every ``cfg.agc.interval`` ticks while ``agc_acquire`` or ``agc_track`` is set.
A counter n is 0 after reset and at every tick with both clear.
At a tick with either set, a decision is taken when n + 1 >= max(interval, 1), and n becomes 0, otherwise n becomes n + 1.

With both clear the ADC is still watched for overload, d < -W, where W = 4H + 2 is the tracking window and H is ``cfg.agc.hysteresis``.
A second counter m is 0 after reset and at every tick that is not both idle and overloaded.
At an idle tick with d < -W, a decision is taken when m + 1 >= 4 max(interval, 1), and m becomes 0, otherwise m becomes m + 1.

.. list-table::
   :header-rows: 1

   * - mode
     - new code
   * - ``agc_acquire`` (takes precedence)
     - clamp(c + floor((d + 2) / 4), 0, 63), the nearest whole number of codes
   * - ``agc_track``
     - c + 1 if d > W, c - 1 if d < -W, else c, clamped to 0 to 63
   * - neither, decision of the overload watch
     - as ``agc_acquire``, which always gives a lower code (or 0)

Here c is the sampled ``o_pga_code``.
With H = 0 the tracking moves when the error is more than half a code.

The new code does not reach ``o_pga_code`` at once.
It waits for the next ``i_sym_strobe`` and is loaded at the end of that cycle, two clocks after the ADC strobe of the next symbol's selected sample J'.
The front end sees it first at strobe J' + 1 and applies it from sample J' + 8, and gdf_rxfe undoes it from the same sample.
So the code changes at a fixed sample of the symbol frame, whatever the rate, and the bit-exact model can follow it sample by sample.

Quiet state and overload
~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer clears both mode bits whenever the receive-alone stage waits for the far end, which includes the time the loss-of-signal flag is high.
A slave acquires in the quiet state from reset until its loss-of-signal flag rises, so it acquires on background noise alone.
At 2 MBd and below that noise is low enough for the code to reach 63.
At code 63 the ADC full scale is 8.9 LSB referred to the ADC at code 0, so a far end that starts later clips and reads at most about 79 LSB^2 of line-referred power.
That is within 1 dB of the reset loss-of-signal threshold, so the flag would never clear and the stage would never leave its wait.

We therefore let an idle AGC move the code down, never up.
An overloaded ADC (d < -W) takes an acquisition step every four intervals until the power is within the window, and the monitor then measures the far end on a residual that is no longer clipped.
A clipped ADC reads at most a full-scale power, about 79 units of L above the target, so a decision can lower the code by up to 20 codes and the descent from 63 takes two or three decisions (about 2,000 to 3,000 symbols at the reset interval).

The watch waits four intervals because it is a fallback.
Where the clipped far end still clears the loss-of-signal threshold (loop1 at 4 MBd, where noise stops the code at 58), the flag falls within a few hundred symbols and the receive-alone stage acquires as before, with n starting from 0.
A shorter wait races that acquisition and moves the whole activation. With a wait of one interval the model link on loop1 retrained on the master's margin early in data mode at two of three seeds, where the design without the watch held data mode at all three.
Because the target is 12 dB below a full-scale sine, a 2-PAM or PAM-4 far end whose power is within the window does not clip.
Up moves stay with ``agc_acquire`` and ``agc_track``, because an idle up move could only follow noise.

Attenuation
~~~~~~~~~~~

The attenuation comes from the far-end signal only, and once the equalizer has converged it comes from one formula until the next retrain.
The sequencer sets ``mode.atten_from_g`` from that point, through the entry to full duplex and data mode.
The estimate then follows g and the held shift s, which together scale the far-end cursor to one level at the slicer.
Neither depends on our own echo, so the estimate and the beta index do not move when this end starts to transmit.

In 1/16 dB, with Lg = L(``i_g``) and s the sampled ``o_norm_shift``:

.. code-block:: text

   A_g     = 6 (Lg + 16 s) - 1082                 (mode.atten_from_g set)
   A_alone = 672 - 3 Lp + 12 c                    (receive-alone tick, c the sampled o_pga_code)

A_g is the loss of the far-end cursor against a lossless connection of two front ends.
At the slicer, g 2^s times the residual cursor is 2^25 residual LSB a level unit.
Without loss, at a far-end transmit gain of 1.0 (``cfg.tx.gain`` = 128) and with the filters and the transformer left out, the cursor is 13,549 residual LSB a level unit, and 96 log2(2^25 / 13549) = 1082.
At the reset transmit gain of 111 the estimate therefore reads 1.2 dB high.
An octave of g or one step of s is 6.02 dB, taken as 6.

A_alone is the power deficit against a full-scale sine at the ADC at PGA code 0 (``i_adc_power`` = 16384, Lp = 224), referred to the line by the code.
It serves the status register during acquisition only.
A tick is receive-alone when ``mode.atten_from_g`` is clear and ``mode.tx_src`` is ``TXSRC_SILENT``.
At any other tick with ``mode.atten_from_g`` clear, the ADC power is mostly our own echo, so no estimate is made and ``o_atten`` and ``o_beta_index`` hold.

``o_atten`` = clamp(floor((A + 4) / 8), 0, 255), rounded half up to 0.5 dB.

Beta index
~~~~~~~~~~

The index is the attenuation in 4 dB steps (8 units of ``o_atten``), limited to 0 to 15, with a hysteresis of ``cfg.agc.index_hysteresis`` quarter steps (1 dB, 2 units each).
With i the current index, a the new ``o_atten`` and Q = 2 ``index_hysteresis``, at every tick that makes an estimate:

* if the estimate comes from a different formula than the previous estimate, the index becomes min(floor(a / 8), 15),
* else if a < 8i - Q or a >= 8i + 8 + Q, the index becomes min(floor(a / 8), 15),
* otherwise it holds.

The first rule makes the index at the switch to A_g a function of A_g alone, whatever the receive-alone estimate left.
After reset the previous formula counts as A_alone.

Index during the travel
~~~~~~~~~~~~~~~~~~~~~~~

g changes with the sampling phase, so the travel from the M&M lock to the tracking point also moves A_g.
The double-precision receiver model puts the change of g between the two phases at -0.69 to +0.17 dB on the five reference loops, with background and NEXT noise.
The index is set from A_g at ``gear_time_2``, before the handover, and its hysteresis is 2 dB on each side of a 4 dB bin, so the travel cannot move it.
The index therefore has no hold during the travel.
In the traced cold start of reference loop 1 the slave's estimate stayed between 16.5 and 19 dB through phase 1 and its index stayed at 4.

Level step in tracking
~~~~~~~~~~~~~~~~~~~~~~

A step of the far-end level in data mode reaches this unit twice.
The ADC power moves, so tracking moves the PGA code one code at a time, and gdf_rxfe undoes each move at the sample where it takes effect, so the residual does not see the PGA.
The residual does carry the step itself, and only g has to follow it, because the FFE is normalized to its cursor and the FBF works on decisions at the slicer's scale.
Where the decisions still tell the gain, the monitor's gain watch releases g, and where they do not, this unit steers g to the new level from the residual power (see gain steering below).
While the steering may act (``cfg.agc.level_enable`` set and ``mode.phase`` = ``PHASE_4`` at the tick), no estimate is made, so ``o_atten`` and ``o_beta_index`` hold through phase 4.
A pure level step therefore never moves beta.
The estimate cannot tell a level step from a flat change of the loss, so a real change of the cable in data mode is not re-indexed before the next retrain.

Equalizer input normalization
-----------------------------

The residual is referred to the line, so its far-end level depends on the cable.
If it went to the equalizer as it is, the loop gains of the timing recovery and of the equalizer's adaptation would depend on the cable too.
We therefore pick a shift s once a training, from the receive-alone power of the residual, so that the far-end mean square at the equalizer input is close to ``cfg.agc.norm_target``, and hold it until the next retrain.
The equalizer input is x = sat16((r 2^s + 8) >> 4) (the equalizer specification gives its rounding).

Residual power
~~~~~~~~~~~~~~

At every ``i_res_valid``, with r = ``i_residual``:

.. code-block:: text

   q       = floor(r / 16)                          (16 bits signed)
   RP[k+1] = RP[k] + floor((q^2 - RP[k] + 128) / 256)

RP is 32 bits unsigned and 0 after reset, and the update rounds half up, so RP has no bias and stays between 0 and 2^30.
Its time constant is 256 symbols.
In the receive-alone phase the residual is the far-end signal, because the own transmitter is silent.
RP runs in every phase, so the latch should come at least 1,000 symbols (four time constants) after the far-end signal alone reaches the residual, which bounds the sequencer's receive-alone AGC time from below.

Shift
~~~~~

The mean square of x is about RP 4^s, and the target is ``norm_target`` times 2^14 (``norm_target`` is the upper 16 bits of a 30-bit mean square).
With Lr = L(RP) and Ln = L(``cfg.agc.norm_target``):

.. code-block:: text

   s = clamp(floor((Ln + 240 - Lr) / 32), 0, 15)

which is the s that brings log2(RP 4^s) nearest to log2(norm_target 2^14), ties going to the larger s, within the resolution of L.

* At every ``i_res_valid`` with ``mode.norm_latch`` set in that cycle, RP is first updated with that residual, s is computed from the new RP and the ``norm_target`` of that cycle, and ``o_norm_shift`` takes s seven clocks after the ``i_res_valid``.
  The next residual is the first to see it.
* At every tick with ``mode.phase`` = ``PHASE_QUIET``, ``o_norm_shift`` returns to 4, which passes the residual unscaled, two clocks after the tick's ``i_rx_valid``.
  A retrain always goes through the quiet state.
* Otherwise it holds.

Gain steering
-------------

In data mode we steer g from the far-end level where the decisions cannot tell the gain.
The residual carries the far-end signal referred to the line, well above the residual echo and the noise, so its mean square follows the far-end level and ignores the PGA.
A matched g scales the far-end cursor to one level at the slicer, so g^2 times that mean square stays constant while g is right, whatever the decisions are.
After a level step the product moves, and g is pushed back until it returns to its reference.

Two averages of the residual's square serve as level estimates.
Both take the same q as RP, and with F the fine shift ``cfg.agc.level_shift`` and C = max(F - 5, 0):

.. code-block:: text

   p      = min(q^2, 4 AC[k])
   A[k+1] = A[k] + floor((p - A[k] + h) / 2^S)      h = 2^(S - 1), or 0 for S = 0

with S = C for the coarse average AC and S = F for the fine average AF.
The limit p keeps an impulse from moving the averages by its energy, and an impulse starts a burst, so the averages it moves cannot steer g while decisions agree.
At a residual where the watch is off (``cfg.agc.level_enable`` clear or ``mode.phase`` other than ``PHASE_4``), AC takes the new RP instead, so both averages start from RP at the entry to phase 4.
At a residual where the watch is off or the coarse timer is not zero, AF takes the new AC.
Both are 32 bits and, like RP, stay between 0 and 2^30.

The logarithms here use a finer table, in 1/64 octave (0.047 dB of power):

.. code-block:: text

   L64(v) = 64 e + T64[m]      m = the six bits below the leading one (zero-filled when e < 6)
   L64(0) = 0
   T64[m] = round(64 log2(1 + m/64))

With Lg = 2 L64(``i_g``), the two errors are EC = Lg + L64(AC) - R and EF = Lg + L64(AF) - R, where R is the reference.
Each residual is handled as follows, in this order, with the mode and settings sampled with it.

* Watch off: the settle count, the armed flag and both timers go to 0.
* Watch on, not armed: the settle count counts residuals.
  At the residual where it would reach 1024 ``cfg.agc.level_settle``, R takes Lg + L64(AF), the watch is armed and the count returns to 0.
* Armed: a coarse trigger is abs(EC) > Wc (``cfg.agc.level_coarse``), a fine trigger is abs(EF) > Wf (``cfg.agc.level_window``) while both timers are 0.
  A trigger sets the coarse timer to 4 2^C and clears the fine timer.
  Otherwise a coarse timer above 0 counts down, and when it reaches 0 the fine timer is set to 4 2^F.
  Otherwise a fine timer above 0 counts down.

The request ``o_g_steer`` then follows from the new state.
With the coarse timer above 0 it is abs(EC) > Wc >> 4, with the fine timer above 0 it is abs(EF) > Wf >> 4, and otherwise it is low.
It is also low unless ``i_burst_active`` was high in the cycle of the residual.
Outside a burst the decisions are right, and the monitor's gain watch follows the gain from them better than the lagging averages can.
It is also low while abs(EC) > 4 Wc, because a level that has fallen that far has gone rather than stepped, and loss of signal or the margin will retrain.
``o_g_steer_up`` is high when a request is made and the error it was made on is negative.
Both change nine clocks after ``i_res_valid`` and hold until the next residual, so the equalizer's pass of residual k + 1 uses the request from residual k.
The equalizer specification gives what a steered g does.

The coarse average takes a large step within a few of its time constants, and the fine one, loaded from it while it steers, then removes part of the noise that the coarse average leaves in g.
The monitor's gain watch then finishes the step from the decisions, and a small step that leaves the decisions right needs no steering at all.

The gate keeps the averages from fighting the decisions once g has followed.
After a rise AC still lags the new level when g is already right, so EC then reads a gain that is too small, and an ungated coarse trigger fired there and pulled g back toward its lagging average (model link, 3 dB rise at the master of reference loop 1).
The gate also lets the coarse average be 32 times faster than the fine one, because a trigger on its noise steers nothing outside a burst.
After a drop of 3 dB the outer PAM-4 levels fall onto the decision boundary, and the FBF, which cancels the old tail in the old units, turns the wrong decisions into more wrong decisions.
The decisions then cannot tell the gain, and the time that the coarse average takes to follow the drop sets how long the burst lasts.
With the coarse average at 256 symbols the model link retrained after two of seven drops, and at 128 and 64 symbols it held data mode in every run (Link testbench, section Level steps on the model link).

Timing
------

With ``i_rx_valid`` in cycle t, the pending PGA code is ready at the end of t + 3, ``o_atten`` changes at the end of t + 4 and ``o_beta_index`` at the end of t + 5.
The next ``i_sym_strobe`` comes at least 11 clocks after the tick, so a decision is always pending in time for it.

Every sampled value is held until the next tick or latching residual, which comes at least 23 clocks later, after the last stage has used it.

The clamps of the code, the shift, the attenuation and the index are range limits of control values, not saturations of a signal, so they have no saturation counters.

Settings
--------

* ``power_target`` = 1024 puts the ADC mean square 12 dB below a full-scale sine, which leaves room for the crest of PAM-32 plus echo.
* ``interval`` should exceed the PGA latency plus a few power time constants (``rxfe.power_shift``), or acquisition overshoots. With ``power_shift`` = 8, an interval of 255 symbols is safe.
* ``hysteresis`` = 2 codes (1.5 dB) keeps tracking from dithering on the power estimate's noise.
* ``norm_target`` = 2048 aims at an RMS of about 2^12.5 at the equalizer input, which leaves 15 dB of headroom in 16 bits.
  The shift rounds the RMS to within 3 dB of that, so with the cursor shares of the reference loops (0.38 to 0.77) the equalizer gain g settles between about 1.3 and 5.3, and ``cfg.dfe.g_init`` = 2.0 starts near the short loops' values.
  A smaller input puts g far above its start, and the decision-directed start then stalls, because the sign-error update of g is weak while the eye is closed.
* ``index_hysteresis`` = 2 (2 dB) keeps the beta index from toggling on the estimate's noise.
* ``level_shift`` = 11 gives the fine average 2,048 symbols and the coarse one 64.
  On reference loop 1 the residual is strongly correlated from symbol to symbol, and the coarse error wandered by about 5 units (0.25 dB) RMS with a settled g at a coarse average of 1,024 symbols, so at 64 symbols it wanders about four times as far.
  Outside a burst that wander steers nothing.
* ``level_coarse`` = 32 (1.5 dB) and ``level_window`` = 16 (0.75 dB) set the triggers.
* ``level_settle`` = 8 arms the watch 8,192 residuals into phase 4, four fine time constants after both averages started from RP.
* ``level_enable`` = 0 restores the unit without steering, with the attenuation estimate running in phase 4.

Reset
-----

The unit has one reset, ``i_rst_n`` (the datapath reset, hard or soft).
After it ``o_pga_code`` is 0, ``o_norm_shift`` 4, ``o_atten`` 0, ``o_beta_index`` 0, the counter, RP and the pending code are clear, and the previous formula is A_alone.
The level averages, R, the settle count, the timers and the steering request are 0, and the watch is not armed.
Inputs are ignored during reset, and a tick or residual in the first cycle after it is taken as usual.
A decision still in the pipeline when the reset comes is dropped.

Assertions
----------

* A tracking decision moves the code by at most one.
* A decision taken with both mode bits clear lowers the code, unless it is 0.
* ``i_sym_strobe`` never meets a decision still in the pipeline, and no decision overwrites a pending code that was not loaded.
* ``o_norm_shift`` changes only at a latch or in the quiet state.
* ``o_pga_code`` changes only in the cycle after ``i_sym_strobe``.
* ``o_g_steer`` is high only while the watch is armed, ``o_g_steer_up`` only with it, and both change only at the steering update of a residual.
* ``o_g_steer`` is high only if the burst was active at the residual that set it.
