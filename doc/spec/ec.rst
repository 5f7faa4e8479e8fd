gdf_ec
======

gdf_ec is the echo canceller.
It keeps a history of the symbols this end transmits, forms an echo estimate from 240 coefficients on that history for every receive symbol, and outputs the residual, which is the receive sample minus the estimate.
The coefficients adapt by sign-data LMS, on the unit's own residual while it converges alone and on the equalizer error in full duplex.
Beside every coefficient sits a step tap, the change of that coefficient per master phase step of +1/128 UI, which the unit adds to the coefficients when a master step reaches the receive samples and learns from what the coefficients still move after it.

Every receive symbol starts one pass.
Twelve lanes each take one coefficient a clock, update it and multiply it by its transmit symbol in the same read-modify-write step, so the 240 taps take 20 clocks.
The next symbol may arrive 22 clocks after the last one, and passes of successive symbols overlap in the adder pipeline but never in the lanes.
Products are a coefficient times a 6-bit level on the grid, so they are shifts and adds.

.. code-block:: text

   i_tx_level --> history (288 symbols) --> filter symbol  --.
                                        --> update sign  --. |
   error (own residual or DFE) --> clip --> step ---------> lane x12 --> sum --> estimate
   i_rx_sample ------------------------------------------------------------------> - --> o_residual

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
     - configuration (``cfg.ec``, ``cfg.common``) and mode vector
   * - i_tx_valid, i_tx_level, i_tx_idx
     - in
     - 1, level_t, idx_t
     - transmit symbol from the mapper with its transmit index
   * - i_rx_valid, i_rx_sample, i_rx_idx
     - in
     - 1, line_t, idx_t
     - receive sample k with its receive index
   * - i_dfe_err_valid, i_dfe_err, i_dfe_err_idx, i_dfe_err_large
     - in
     - 1, z_t, idx_t, 1
     - equalizer error e = a - z of receive index n, and its large flag
   * - i_g_exp, i_norm_shift
     - in
     - 4, 4
     - leading-one position of g, equalizer input normalization shift
   * - i_freeze, i_snap_hold
     - in
     - 1, 1
     - burst freeze and snapshot hold
   * - i_realign, i_realign_dir
     - in
     - 1, 1
     - realign pulse from gdf_tloop and its direction (high: the receive sampling moved one UI later)
   * - i_step_done, i_step_dir
     - in
     - 1, 1
     - pulse for every acknowledged phase step, and its direction (high: later), valid with the pulse
   * - o_res_valid, o_residual, o_res_idx
     - out
     - 1, line_t, idx_t
     - residual k with its receive index
   * - o_realign_count
     - out
     - signed 4
     - realign position, -4 to 4
   * - o_realign_overrun
     - out
     - 1
     - pulse for a realign beyond the range
   * - i_snap_rd, i_snap_addr, o_snap_data
     - in, in, out
     - 1, SNAP_ADDR_W, 32
     - coefficient and step tap read port
   * - o_sat_coef, o_sat_step, o_sat_resid, o_sat_err_clip
     - out
     - 1, 1, 1, 1
     - saturation pulses (SAT_EC_COEF, SAT_EC_STEP, SAT_EC_RESID, SAT_EC_ERR_CLIP)

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - quantity
     - width
     - LSB
     - range
   * - receive sample, estimate, residual
     - 20, signed
     - line LSB
     - saturating at the residual
   * - coefficient C
     - 36, signed
     - 2^-20 line LSB per level unit
     - -2^35 .. 2^35 - 1, saturating
   * - product coefficient P
     - 25, signed
     - 2^-8 line LSB per level unit
     - -2^23 .. 2^23, C rounded half up
   * - transmit level a
     - 6, signed
     - level unit
     - the grid, 0 for a silent symbol
   * - estimate accumulator
     - 37, signed
     - 2^-8 line LSB
     - exact, cannot overflow
   * - error e
     - 17, signed
     - line LSB
     - -65535 .. 65535, and -err_clip .. err_clip for the DFE error
   * - update step
     - 29, signed
     - C LSB
     - exact
   * - step tap S
     - 32, signed
     - C LSB per 1/128 UI
     - -2^31 .. 2^31 - 1, saturating
   * - compensation move M
     - 34, signed
     - C LSB
     - exact
   * - learning step q
     - 29, signed
     - C LSB
     - exact

We chose the product's coefficient format for 50 dB of echo return loss enhancement with room to spare.

- A transmit signal that fills the ADC at PGA code 0 has an RMS of about 2^10 ADC LSB. An echo 10 dB below it is about 2^16.3 line LSB, and 50 dB below that echo is about 2^8 line LSB (one ADC LSB).
- Rounding 240 coefficients to 2^-8 line LSB per level unit, with a level RMS of 16 to 18, leaves about 0.3 line LSB of noise. That is about 58 dB below the 50 dB residual.
- The integer part reaches 2^15 line LSB per level unit, so one tap can carry a full-scale echo of a 2-PAM symbol (16 * 2^15 = 2^19 line LSB).

The coefficient C carries F = 12 bits below the LSB that the product uses (EC_COEF_LOW), and the product takes P = floor((C + 2^11) / 2^12).
F is sized from the slowest gear's step and the residual that 50 dB leaves.

- The slowest shift that the reset values reach is gear 3 with the full settle shift, mu = 8 + 4 = 12.
- 50 dB below the echo leaves about 2^8 line LSB of residual (first list above). In data mode the DFE error referred to the residual is about 2^10.2 line LSB on loop 1 (1,200 line LSB RMS), and on the long loops it lies near 2^8.
- An update moves a coefficient by e 2^-mu product LSB. At mu = 12 an error of 2^8 line LSB therefore asks for 2^-4 product LSB. Rounded to the product's LSB every error below 2^(mu - 1) = 2^11 line LSB gives no update, which is 18 dB above the residual that the settled gear is meant to reach, so the settling stops there.
- With F low bits the update is e 2^(F - mu) C LSB, exact for mu <= F, and it rounds to zero only below 2^(mu - F - 1) line LSB. That bound must lie below one line LSB at mu = 12, so F >= 12. With F = 12 every error of one line LSB or more moves C at every shift up to 12, and the smallest one lies 48 dB below the 50 dB residual. F = 12 is also the least F for which the update is not rounded at all at any shift that the reset values reach, so the step taps, which share the LSB of C, take exactly what C moves.
- Rounding P half up keeps the estimate free of the half-LSB bias that truncation would give every tap.
- P reaches 2^23 when C rounds up from its largest value, so P has 25 bits, and the products and the estimate accumulator keep their widths. A saturated positive tap therefore enters the product as +2^23 and never wraps.
- The low bits cost 12 flops a tap, 2,880 in the 240 taps.

The step tap format follows from the slope of the echo.

- The echo path is band-limited by the front end's low-pass filters (corner 0.6 times the symbol rate), so one 1/128 UI step changes a tap by at most 2 pi 0.6 / 128 (about 2^-5.1) of the largest tap value. A coefficient at full scale (2^23 product LSB) can therefore need up to about 2^17.9 product LSB a step.
- Nineteen bits above the product's LSB cover that with a factor of two to spare. On reference loop 1 at 4 MBd the largest step tap is about 4,200 product LSB (2^12), so a real echo sits far inside the range.
- S has the LSB of C, 12 bits below the product's LSB, so with a learning shift of 0 every update that moves C moves S by the same amount, and the slow gears of data mode still teach it.
- The compensation adds n S to C exactly. A step and its reverse cancel exactly in the coefficients when S did not change between them.
- S costs 32 flops a tap, 8 more than a format with 4 bits below the product's LSB, 1,920 in the 240 taps. With the low bits of C the rings hold 68 bits a tap, 16,320 in all, against 11,520 before.

Transmit history
----------------

Every ``i_tx_valid`` writes ``i_tx_level`` into the history, which holds the last 288 transmit symbols.
We write a[t] for the level of the t-th transmit symbol after reset (t from 0), with a[t] = 0 for t < 0.
Reset fills the history with zeros, so a symbol that was never sent reads as a silent one.
The transmit index ``i_tx_idx`` is checked by assertions only, and the unit pairs by counting.

The 288 entries cover the 240 taps, the update delay of 26 symbols and the realign range, with more than 10 symbols to spare.

Pairing
-------

Pass k pairs receive symbol k with transmit symbol k + O, where O is the pairing offset in transmit symbols.
Logical tap j (0 to 239) of pass k multiplies a[k + O_k - j], so tap 0 is the newest symbol of the window.

The pairing is set at the first pass after reset or after the quiet state, once at least one transmit symbol has been written.
Let t0 be the number t of the last transmit symbol whose ``i_tx_valid`` came before the cycle of that pass's ``i_rx_valid`` (a transmit symbol in the same cycle is not counted).
The pass pairs with t0, so k0 + O = t0, and tap 0 is the newest symbol that can be in the sample.
The shaping filter and the matched filter together put -52 to -68 dB of their energy on the first symbol period of the response and -34 to -44 dB on the second, depending on the sampling phase, so the window must start at the newest symbol to reach 50 dB of echo return loss enhancement.
The mapper leads the DAC by the shaping filter, so the echo peak lies a few taps in.

From then on O changes only at a realign.
Each receive symbol advances the pairing by one, so the receive indices must count up by one per symbol, which an assertion checks.

Newest tap.
Between realigns the receive phase wanders by up to one UI, so tap 0 of a later pass can pair with the symbol after the newest one written, which had not been sent when the sample was taken.
This is the case when k + O_k is above t0 taken for pass k in the same way as above.
Tap 0 of pass k then takes a = 0, both in the filter of pass k and as the regressor of the update that uses the error of symbol k.
The excess never exceeds one symbol, which an assertion checks.

Pass order
----------

A pass of symbol k takes these steps, in this order.

1. Mode and controls are sampled (next section).
2. The pairing is set or advanced, and a pending realign is applied, which shifts the logical taps and zeroes the entering one.
3. Every coefficient is updated with the selected error and its own regressor sign, with leakage on a leakage pass, and with the compensation of master steps on a compensating pass. Every step tap is updated in the same clock from the same regressor sign.
4. The estimate is formed from the updated coefficients, so the filter of pass k already carries the update with the error of k - D.
5. The residual is formed and saturated.

Sampled controls
----------------

The pass of symbol k uses ``i_mode``, ``i_freeze``, ``i_snap_hold`` and ``i_cfg`` as they stand in the cycle of its ``i_rx_valid``.
A pulse on ``i_realign`` in that cycle or earlier belongs to pass k, and a later one to pass k + 1.
The same holds for ``i_step_done`` as it loads the boost counter, while its compensation follows the rule of the step taps section.

A pass is one of three kinds.

.. list-table::
   :header-rows: 1

   * - kind
     - when
     - effect
   * - clear
     - ``mode.phase`` is PHASE_QUIET, or no pairing exists and no transmit symbol has been written since reset
     - every coefficient and step tap becomes 0, the pairing is dropped, the realign position goes to 0, both leak counters, the settle shift and its count, the hold count and the learned flag to 0, a pending realign, every step not yet compensated and the learning window are dropped
   * - adapting
     - not clear, and ``ec_enable``, ``ec_adapt`` high, ``i_freeze`` and ``i_snap_hold`` low
     - update and leakage as below
   * - holding
     - any other
     - coefficients unchanged

So a retrain clears the coefficients and step taps, because every retrain passes through the quiet state and the first pass there clears them.
Reset clears them too.
Nothing else clears them, and a change of ``ec_enable`` or of the error source keeps them.

With ``ec_enable`` low the residual is the receive sample itself and there is no update.
The pass still runs, the pairing still advances and a realign is still applied.

Realign
-------

gdf_tloop pulses ``i_realign`` when the master's receive phase has moved a full UI from where the last realign left it.
One realign can be pending.
The next pass applies it if that pass runs under a pairing that already existed, and otherwise drops it (a clear pass, or the pass that sets the pairing).

With d = +1 for ``i_realign_dir`` high and d = -1 for low, and R the realign position (reset and clear set R = 0):

- If R + d lies in -4 .. 4, then R becomes R + d, O becomes O + d, and the logical coefficients shift by one.
  For d = +1, C[j] takes C[j - 1] for j = 239 down to 1, and C[0] becomes 0.
  For d = -1, C[j] takes C[j + 1] for j = 0 to 238, and C[239] becomes 0.
  The step taps S[j] move in the same way, and the entering one becomes 0.
- Otherwise nothing changes and ``o_realign_overrun`` pulses in the cycle after that ``i_rx_valid``. gdf_seq retrains on it.

Each coefficient keeps multiplying the same transmit symbol, so the estimate loses only the tap that leaves the window, which sits in the echo tail.
A realign that only moved the pairing would make every converged coefficient multiply the neighbouring symbol, and the residual would jump to the full echo.

``o_realign_count`` shows R from the cycle after the ``i_rx_valid`` of the pass that changed it.

Error
-----

The error source is ``mode.ec_err_dfe`` of the pass.
The pass of symbol k uses the error of symbol m = k - D.

.. list-table::
   :header-rows: 1

   * - ec_err_dfe
     - D
     - error before the clip
   * - 0
     - 2
     - the unit's own residual r[m]
   * - 1
     - 26
     - v = (z - a) scaled back to the residual, from ``i_dfe_err`` of index m

Both delays are the shortest that the pipelines allow at the shortest spacing.
Residual m leaves 33 clocks after its receive symbol, and its error is ready a clock later, which is after pass m + 1 has started but before pass m + 2.
The decision of index m leaves gdf_dfe 21 clocks after residual m + 23 enters it, so its error arrives 54 clocks after receive symbol m + 23 and is stored 3 clocks later.
At the 22-clock spacing pass m + 25 can start 44 clocks after m + 23, which is too early, and pass m + 26 66 clocks after, which leaves 9 clocks in hand.

DFE error scaling.
gdf_dfe gives e = a - z in z LSB, with x = sat16((r 2^s + 8) >> 4) and z = g u / 2^12 in the x LSB.
The residual error is about (z - a) / g in x units and (z - a) 2^(4 - s) / g in line LSB.
We replace g by 2^(E - 12), with E its leading-one position, so the division is a shift and the sign is right:

- d = -e, exact in 17 bits.
- h = 16 - E - s, with E = ``i_g_exp`` and s = ``i_norm_shift`` as they stand in the cycle of ``i_dfe_err_valid``. h lies in -14 .. 16.
- v = d * 2^h for h >= 0, and v = floor(d / 2^-h) (arithmetic shift, rounding toward minus infinity) for h < 0.

The error in the equalizer's own sign and scale would have the wrong sign and a gain of g, so the canceller would diverge from full duplex on and its step would depend on the loop.
Ignoring the mantissa of g changes the step by less than a factor of two, which the gears absorb.

Clip.
The DFE error is e = v clamped to -B .. B with B = ``cfg.ec.err_clip`` (unsigned line LSB, taken in the ``i_dfe_err_valid`` cycle).
The own error is e = r[m] clamped to -65535 .. 65535, the range of the error word.
An error is marked clipped when abs(v) > B (abs(r[m]) > 65535 for the own error).

The clip keeps one impulse from throwing all 240 taps before the burst detector freezes the updates.
It sits near the slicer's half spacing referred to the residual, which is far below the echo that the own residual carries until the canceller has converged.
One bound for both sources would stall the acquisition on the own residual, so ``err_clip`` applies to the DFE error only.

Error use.
An adapting pass k makes an update when all of these hold, and otherwise updates nothing (leakage still runs):

- pass m = k - D ran under the current pairing, that is the pairing was set no later than pass m,
- pass m had ``ec_enable`` high, so its residual carried the estimate,
- the error of index m is stored: the own error always is, and the DFE error when its ``i_dfe_err_valid`` came at least two cycles before the ``i_rx_valid`` of pass k,
- ``i_freeze`` was low when the error was formed (the residual's output cycle, or the ``i_dfe_err_valid`` cycle),
- for the DFE error, not (``i_dfe_err_large`` and ``mode.burst_arm`` of pass k).

A DFE error that comes later than two cycles before its pass is never used, and an assertion flags it.

The freeze therefore acts twice.
A pass during the burst changes no coefficient, and an error that was formed during the burst is never used, even by a pass after the burst has ended.
The DFE error is used 26 symbols after its symbol, so without the second rule the burst's errors would land after the freeze.

``o_sat_err_clip`` pulses with ``o_res_valid`` of a pass that makes an update with a clipped error.

Update
------

The gear is n = ``mode.ec_gear``, or min(``mode.ec_gear``, ``cfg.ec.step_boost_gear``) on a boosted pass.
Gears count toward smaller steps, so the boost can only make the step larger.
The shift is mu = ``cfg.ec.mu_shift_<n>``, plus the settle shift x on a settling pass (next paragraphs).

- step = e 2^(12 - mu) for mu <= 12, and step = floor((e + 2^(mu - 13)) / 2^(mu - 12)) for mu > 12 (round half up). step is 0 for mu >= 29.
- For each logical tap j the regressor is the transmit symbol that the same coefficient multiplied in pass m: a[m + O_m - j'] with j' = (j - R_k + R_m) mod 240, where R_k and R_m are the realign positions of passes k and m. Without a realign between m and k, j' = j.
- sgn(a) is +1, 0 or -1.

On an adapting pass every coefficient becomes

.. code-block:: text

   L  = sign(C) * (|C| >> leak_shift)          on a leakage pass, else 0
   U  = sgn(a) * step          on a pass with an update, else 0
   M  = n * S                  on a compensating pass with n steps, else 0
   C' = sat36(C - L + U + M)

   Ls = sign(S) * (|S| >> step_leak_shift)     on a step leakage pass, else 0
   Q  = sgn(a) * d_m * q       on a learning pass, else 0
   S' = sat32(S - Ls + Q)

M and Q are defined in the step taps section. Both C' and S' use the values of C and S before the pass, so the compensation uses the step tap as it stood before this pass's learning.
A holding pass that compensates makes C' = sat36(C + M) and leaves S unchanged.

Leakage.
A leak counter counts adapting passes.
With ``cfg.ec.leak_interval`` = 0 there is no leakage, and the counter holds its value, so a later nonzero interval continues from it.
Otherwise an adapting pass is a leakage pass when the counter is at or above ``leak_interval`` - 1, and the counter then returns to 0, else it counts up by one.
So one adapting pass in every ``leak_interval`` leaks.
The step taps have a counter of their own that works the same way on ``cfg.ec.step_leak_interval`` and ``step_leak_shift``.
``leak_shift`` = 0 makes L = C, which clears every coefficient on each leakage pass, and the normal range is 10 and above.
Leakage does not depend on whether an error was available.

L rounds toward zero, so a coefficient smaller than 2^leak_shift is not leaked at all.
An arithmetic shift would round toward minus infinity and pull every small negative coefficient up by one LSB at each leakage pass while the positive ones stay, and the LMS holds such a drift only at a standing error that grows with 2^mu.
With that rounding, leakage at 16 every 64 passes and the DFE error at the reference noise of loop 1, the canceller's testbench measured 42.5, 44.4 and 39.1 dB of echo return loss enhancement at mu = 8, 10 and 12, because the drift grows with mu while the gradient noise falls.

``o_sat_coef`` pulses with ``o_res_valid`` of a pass in which at least one coefficient saturated, and ``o_sat_step`` of a pass in which at least one step tap saturated.

Step size.
A step shift mu moves a coefficient by 2^-(mu + 8) line LSB per level unit for each line LSB of error, so with 2-PAM (level 16) the mean of every tap converges with a time constant of about 2^(mu + 4) symbols while the error is not clipped.
Each increase of mu by one doubles that time constant and halves the excess error that the updates leave.
As a guide, mu = 6, 8, 10 and 12 give 1,000, 4,000, 16,000 and 65,000 symbols.
A clipped error slows the first part of the acquisition, because the step no longer grows with the error.

Settling.
In full duplex the DFE error carries the far-end noise, and the updates leave an excess error of about 240 E[a^2] / E|a| 2^-(mu + 9) of the error power, which is -14.4 dB at mu = 8 for PAM-4.
On reference loop 1 under the reference noise that error is about 29.5 dB below the echo, so mu = 8 stops near 43 dB of echo return loss enhancement, and 50 dB needs mu = 12.
A pass is a settling pass when it is adapting, not boosted and not restarting (below), ``mode.phase`` is PHASE_4 (data mode), ``mode.ec_err_dfe`` is high and ``mode.ec_gear`` is 3.
Phase 3B is left out because a master meets it with the canceller that phase 3A left on a residual full of the far-end signal, and a smaller step there delays the ready flags until the phase times out.
It uses mu = ``cfg.ec.mu_shift_3`` + x, where x is the settle shift (reset and clear set x = 0 and its count to 0).
While x is below ``cfg.ec.settle_max`` the pass then counts up by one, and when the count reaches T 2^x with T = 256 ``cfg.ec.settle_time``, x goes up by one and the count returns to 0.
Each level therefore lasts twice as long as the one before, in step with the doubling time constant.
Any other adapting pass that is not boosted sets x and its count to 0, so the shift starts again from gear 3 whenever the sequencer leaves data mode or the DFE error or lowers the gear.
A compensating pass is restarting when no pass has learned since the last clear (the learned flag, below).
It sets x and its count to 0, whatever its kind, so that the canceller follows an uncompensated step at the gear 3 shift.
Once the step taps have learned, a compensating pass is a settling pass like any other and keeps x.
Restarting at every step would cost more than the step itself, because the gradient noise of gear 3 alone leaves about 43 dB on loop 1, while step taps within 12 dB of a step's change leave about 52 dB.
Other holding and boosted passes leave both unchanged.
A shift of 32 or more is taken as 31, which makes no update.

Step boost.
A boost counter B is loaded with ``cfg.ec.step_boost_count`` by every ``i_step_done`` while ``mode.master`` is high.
A pass is boosted when B is not 0, and it then counts B down by one.
A step_done in the cycle of the pass's ``i_rx_valid`` loads B first, so that pass is already boosted.
Reset clears B.
Each master step moves the echo sampling instant by 1/128 UI, about -37 dB of the echo.
The step taps remove most of that, and the boost lets the canceller follow the rest at a larger step and makes the learning window more effective.

Step taps
---------

Each coefficient C[j] has a step tap S[j], an estimate of the change of C[j] when the master's receive phase moves by +1/128 UI.
A master step changes the echo by about -37 dB, and the canceller alone needs thousands of symbols to follow it.
So the unit adds the step taps to the coefficients in the pass where the step reaches the receive samples, and it learns S from what the coefficients still move in a window after each step.
Compensation and learning act only while ``mode.ec_step_en`` is high, which the sequencer sets for a master from its phase 3A dither onward.
The slave never sets it, because its steps move its DAC and ADC together.

Slave steps.
Only the echo of symbols sent before a slave step is off after it, because those symbols keep their old timing while the receive samples move.
The loop model puts that error at -37 to -39 dB of the echo power for the first four receive symbols after the step, and below -49 dB from the sixth on, on reference loops 1 and 5 at 4 MBd over every sampling phase (``dv/model/slave_step.py``).
A slave whose crystal is 100 ppm off steps about every 78 symbols, so the transient averages to about -52 dB of the echo, inside the 50 dB target but using most of its margin, and at 50 ppm to about -55 dB.
Nothing compensates it.

Step timing.
The front end moves every ADC strobe after the cycle of ``i_phase_ack``, and gdf_tloop pulses ``o_step_done`` one cycle after the ack.
So with ``i_step_done`` in cycle s, the ADC strobes from cycle s on are at the new phase.
gdf_rxfe gives a symbol 13 cycles after the strobe of its selected sample (EC_STEP_RX_DELAY), and gdf_top wires that pulse straight to ``i_rx_valid``.

- The first pass whose ``i_rx_valid`` comes in cycle s + 13 or later (pass k1) is the first symbol whose selected sample is at the new phase. Its matched-filter window of 16 samples holds 1 to 4 samples at the new phase, depending on where the step fell among the four strobes of a symbol.
- Pass k1 + 1 holds 5 to 8 new samples, and pass k1 + 2 holds 9 to 12.
- The shaping filter is symmetric, so the matched filter output is the sample at the centre of its window, between taps h[7] and h[8]. Pass k1 + 2 is the first whose two centre taps are both at the new phase, for every position of the step.

The compensation rule is therefore: a step with ``i_step_done`` in cycle s is compensated in pass k1 + 2 (EC_STEP_PASS_DELAY after k1), where k1 is the first pass with its ``i_rx_valid`` in cycle s + 13 or later.

On loop 1 at 4 MBd the window with 5 to 8 new samples leaves up to about a third of the step's error power for one symbol, and the one with 9 to 12 up to about a fifth after the compensation.
That is one or two symbols at -42 dB of the echo or less, which vanishes in the residual averaged over the symbols after a step.

Compensation.
Let n be the net count of steps (+1 later, -1 earlier) that this rule assigns to pass k, clamped to -3 .. 3.
Pass k is a compensating pass when it is not a clear pass, ``mode.ec_step_en`` is high, ``i_snap_hold`` is low and n is not 0.
It then adds M = n * S[j] to every C[j], merged into its update. This happens on holding passes too, because the echo moved whether or not the canceller adapts.

- Under ``i_snap_hold`` no coefficient may change, so the count is held and added to the count of the next pass.
- With ``mode.ec_step_en`` low the count is dropped, and so is it on a clear pass.
- Steps come at most one a receive symbol, so two steps can share one pass only when their acknowledges fall into one symbol gap. The clamp at 3 never acts in normal operation, and an assertion checks it.

Learning.
A compensating pass opens a learning window of W = ``cfg.ec.step_learn_window`` receive symbols with direction d = sign(n), starting with its own symbol, when the hold count (next paragraph) has reached 256 ``cfg.ec.step_learn_hold``.
Every receive symbol m inside the window is marked with d.
A later compensation restarts the window with its own direction, or closes it when the hold count is short, and a clear pass closes it.
W = 0 turns learning off.

Hold count.
The count starts at 0 on a clear pass and on every pass whose ``mode.ec_gear`` or ``mode.ec_err_dfe`` differs from that of the pass before, and otherwise counts adapting passes up to 65,535, where it stays.
Reset sets it, and the gear and error source it compares with, to 0.
The dither stage of phase 3A switches the canceller from its own residual, which still holds the far-end signal (about 9 dB of echo return loss enhancement at gear 2 on loop 1), to the DFE error at gear 3.
A window opened during the convergence that follows takes in the coefficients' own movement, which is far larger than a step's change.
On loop 1 the learned step taps then came to -23 to -29 dB of the echo response against a true change of -40 dB, worse than no step taps.
The sequencer therefore holds the dither steps back for the same 256 ``step_learn_hold`` symbols after the switch, so that every dither step learns, at the gear and error source at which 3B and data mode use the taps.

Learned flag.
The flag is set by every pass that learns and cleared by reset and by a clear pass.
It tells the settling whether the step taps can carry a step.

An adapting pass that makes an update with the error of symbol m learns when ``mode.ec_step_en`` is high in that pass and symbol m is marked.
It adds Q = sgn(a) * d_m * q to S[j] for the logical taps j below EC_LEARN_TAPS = 16 and leaves the other step taps as they are.
Here sgn(a) is the regressor sign of the same coefficient's update and q is the update step scaled by v = ``cfg.ec.step_learn_shift``:

.. code-block:: text

   q = step                                                      for v = 0
   q = sign(step) * floor((|step| + 2^(v - 1)) / 2^v)            for v > 0, half away from zero

So S takes every LMS increment of C in the window, times d, at 2^-v of its size.
Rounding half away from zero keeps increments of both signs symmetric, so the rounding adds no drift.
Because the window marks symbols by their index, the learning follows the error of each symbol, 2 passes later for the own error and 26 for the DFE error.

S converges on the true step change without bias.
If S is off by e on a tap, each step leaves d e on that tap for the LMS to remove, and a fraction f of that is removed within the window.
S then moves by f e 2^-v, so its error shrinks by a factor 1 - f 2^-v a step.
Noise in the coefficients reaches S at 2^-v of its size.

The noise, not the bias, sets how far S gets, because a step's change lies about 10 dB below the noise that the DFE error carries.
The noise that S takes in grows with the number of taps that learn, which is why only the first 16 learn.
A least squares fit of the loop model's echo at neighbouring phases gives the true change, and on loop 1 at 4 MBd the taps from 16 on hold 28 to 30 dB less of it than the whole, at every phase of the UI.
Realigns move the step taps with the coefficients by up to 4 taps, and taps 3 to 11 carry most of the change, so the 16 learning taps still hold it after 4 realigns.
With the loop 1 echo, the far-end signal and the reference noise, four dither steps at v = 0 after the hold leave S within 10.5 to 12.9 dB of the true change with 16 learning taps, depending on the seed, against 2.5 to 3.7 dB with all 240 at shifts 1 and 2.
Eight steps at v = 1 average the noise of twice as many windows at half size and leave S within 14.7 to 14.8 dB of the true change (``ec_step_truth``, seeds 1 to 3).
Sixty master steps of alternating sign 4,160 or 8,192 symbols apart then bring S within 17 to 18 dB of the true change, and the 4,096 symbols after each step average 50.8 and 51.2 dB of echo return loss enhancement.
Learning does not run away under alternating steps, because a window takes in only what the coefficients move within it, which at the settled shift is a small part of the previous step's remainder.
``ec_step_truth`` measures the learned step taps against the true change on the unit.

Leakage.
S gets input only after master steps, and minutes can pass between them in data mode.
So S has its own leak (``step_leak_shift``, ``step_leak_interval``), off by default, and is bounded by its saturation.
A leak tied to that of the coefficients would empty S between steps, and the next step would go uncompensated.

Estimate and residual
---------------------

.. code-block:: text

   P  = floor((C'[j] + 2^11) / 2^12)                            (25 bits)
   S  = 128 + sum over j = 0..239 of P[j] * a[k + O_k - j]      (exact, 37 bits)
   y  = floor(S / 2^8)                                          (round half up to the line LSB)
   r  = sat20(x - y)       with ec_enable high, x the receive sample
   r  = x                  with ec_enable low

``o_sat_resid`` pulses with ``o_res_valid`` when the clamp acts.
A clear pass has every C' = 0, so y = 0.
P[j] is at most 2^23 in magnitude and a level at most 32, so 240 products stay below 2^36.

Timing
------

Clocks are counted from the cycle of ``i_rx_valid`` (T).

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - T
     - controls sampled, pairing and realign, counters
   * - T + 1
     - error and regressor position looked up
   * - T + 2
     - step formed, regressor pairing computed
   * - T + 3
     - history row and bank of every lane computed
   * - T + 4 .. T + 23
     - history read for taps 12 t .. 12 t + 11 (t = 0..19)
   * - T + 5
     - compensation move of slot 0 formed
   * - T + 6 .. T + 25
     - lanes update the coefficients and step taps, one slot a clock, and form the move of the next slot
   * - T + 7 .. T + 26
     - radix-4 digits selected and registered
   * - T + 8 .. T + 27
     - products
   * - T + 9 .. T + 30
     - adder tree and accumulator
   * - T + 31, T + 32
     - carry, rounding, subtraction and saturation
   * - T + 33
     - ``o_res_valid`` with the residual, its index and the pass's saturation pulses

The latency from ``i_rx_valid`` to ``o_res_valid`` is exactly 33 clocks (``EC_RES_LATENCY``).
The selected copies of the coefficient are registered before they are added, because the select and the three-operand add do not fit one 10.42 ns clock at the slow corner.
The unit takes a new receive symbol every 22 clocks or more, for ever, and the block's shortest spacing is 23.

Lanes
-----

Physical coefficient p (0 to 239) sits in lane p mod 12, slot p div 12.
Each lane keeps its 20 coefficients and their 20 step taps in two rings of flops that turn together once a clock during the update clocks, so slot t reaches the lane's update logic at T + 6 + t and the rings are back in place after the pass.
A ring has no read mux and no write decoder, and it needs a read and a write every clock, so it stays in flops (1,360 bits a lane, 16,320 in all, against the 4,096-bit limit for a macro).
The compensation move of a slot is multiplied by n in the clock before the slot reaches the update logic, from the step tap at the next ring position, so the update clock adds one more registered operand and no carry chain in series.
The rounding of C to P is a carry-in of bit 11 of C into the selected copy, in the clock that selects the radix-4 digits.

Logical tap j is physical p = (j + b) mod 240, with the base b = -R mod 240.
A realign moves the base and the pairing together, so a coefficient never moves between lanes, and the entering tap is the physical coefficient whose logical index wraps.

The history is kept in 12 banks of 24 rows, and the 12 symbols a clock that the lanes need always fall in 12 different banks, because 240 and 288 are multiples of 12.
Each lane reads one bank for the whole pass, and the row steps down by one a clock with a single wrap.

Twelve lanes of 20 clocks fit the 22-clock spacing.
Ten lanes would need 24 clocks, which does not fit the 23-clock spacing at 4 MBd.

Snapshot read port
------------------

Address j from 0 to 239 reads coefficient C[j], and address 240 + j reads step tap S[j], both by logical tap.
A read in cycle t returns in cycle t + 3 (SNAP_READ_LATENCY) the value held in cycle t + 1, sign-extended to 32 bits.
A coefficient is returned as floor(C / 2^12), in the product's LSB, and a step tap as floor(S / 2^8), in 2^-4 product LSB, each a 24-bit word.
Every other address returns zero.
``o_snap_data`` changes only in the return cycle of a read and holds its value otherwise.
A read may be issued every cycle, and the port has its own muxes, so it never delays or changes a pass.
A read during the update clocks of a pass may see a coefficient before or after that pass's update, so the monitor holds the updates with ``i_snap_hold`` while it reads.
A compensation waits for the end of the hold, but a realign or a clear still acts during it, and ``o_realign_count`` tells whether one did.

Reset
-----

The unit has one synchronous reset, the datapath reset of the block (hard or soft).
Reset clears every coefficient and step tap, the history, the pairing, R, the pending realign, both leak counters, the settle shift and its count, the hold count with its gear and error source, the learned flag, the boost counter, every step not yet compensated, the learning window and its marks, the stored errors, the snapshot output and every output.
While reset is asserted, ``i_rx_valid``, ``i_tx_valid``, ``i_dfe_err_valid``, ``i_realign``, ``i_step_done`` and ``i_snap_rd`` are ignored and a pass in flight is dropped without ``o_res_valid``.
A receive symbol in the first cycle after reset starts a pass, a clear one if no transmit symbol has come yet.
A transmit symbol in the first cycle after reset is written as t = 0.

Assertions
----------

- Every update pairs an error of index m with the regressor of pass m: both indices are carried to the lanes and compared.
- Every history symbol a lane reads carries the transmit index the pairing expects (k + O_k - j for the filter, m + O_m - j' for the update).
- Passes never overlap in the lanes: a pass starts its history reads only when the previous pass has issued its last tap.
- The pass parameters change only between passes: the pass context is loaded only while no tap of the previous pass is in the read stages.
- A receive symbol never arrives while a pass has not issued its first tap of the previous symbol, and receive symbols are at least 22 clocks apart.
- Receive indices count up by one, and transmit indices count up by one.
- Tap 0 is never more than one symbol ahead of the newest transmit symbol written.
- At most one realign is pending.
- A DFE error arrives in time for its pass.
- The net step count of a pass stays within -3 .. 3, and the count is constant over the update clocks of a pass.
- A pass learns only when it makes an update, so the step taps pair errors and regressors as the coefficients do.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - ``cfg.ec.mu_shift_0`` .. ``mu_shift_3``
     - step shift of each gear, 0 to 31
   * - ``cfg.ec.leak_shift``
     - leakage shift, 0 to 31
   * - ``cfg.ec.leak_interval``
     - adapting passes per leakage pass, 0 turns leakage off
   * - ``cfg.ec.err_clip``
     - DFE error clip in line LSB, 0 to 65535 (0 makes every DFE error 0)
   * - ``cfg.ec.step_boost_count``
     - boosted passes after each master phase step, 0 turns the boost off
   * - ``cfg.ec.step_boost_gear``
     - gear used during the boost when it is lower than ``mode.ec_gear``
   * - ``cfg.ec.step_learn_window``
     - receive symbols of a learning window, 0 turns learning off
   * - ``cfg.ec.step_learn_shift``
     - learning shift v, 0 to 31
   * - ``cfg.ec.step_learn_hold``
     - passes at one gear and error source before a learning window may open, in units of 256, 0 turns the hold off
   * - ``cfg.ec.step_leak_shift``, ``step_leak_interval``
     - step tap leakage, interval 0 turns it off
   * - ``cfg.ec.settle_max``
     - settle shift x at most, 0 to 7, 0 turns settling off
   * - ``cfg.ec.settle_time``
     - settling passes at x = 0 in units of 256, doubling at each level

The reset values of the steps follow from the update's time constant, about 2^(mu + 4) symbols, and its misadjustment, about 240 2^-(mu + 5) of the error power.

* ``mu_shift`` = 6, 7, 8, 8 converge the own-residual phases (master phase 1, slave phase 2) to the noise floor within the phase timers.
  In phase 3A the master's residual still holds the far-end signal, and gear 2 leaves the residual echo about 15 dB below it by the end of the phase.
  Gear 3 then converges on the DFE error within phase 3B.
* ``settle_max`` = 4 and ``settle_time`` = 16 take gear 3 from mu = 8 to 12 in data mode, in levels of 4,096, 8,192, 16,384 and 32,768 passes, about one time constant of each shift. The canceller's own testbench reaches 50.8 dB on the DFE error of loop 1 at the reference noise (``ec_data_mode``), where gear 3 alone stops near 43 dB, and in the two-end model of loop 1 the slave reached 50.0 and 49.0 dB on seeds 1 and 3 against 44.0 and 44.3 dB without settling. With the step taps learning and the settling kept across learned steps, the master of the two-end model of loop 1 reaches 46.6 dB over its first 100,000 symbols of data mode and 46.0 to 47.4 dB in its last 50,000, with no retrain.
* ``leak_shift`` = 18 and ``leak_interval`` = 255 leak every coefficient above 2^18 C LSB (a quarter line LSB per level unit), which is nearly every tap of an echo, by about 2^-26 of its value a symbol. The LMS holds that at a bias of 2^(mu - 22) of the tap, about -60 dB at mu = 12, while the leak of 16 every 64 passes would bias every tap by 2^(mu - 18), -36 dB at mu = 12.
* ``step_boost_count`` = 0 turns the boost off. Boosted passes at mu = 7 add gradient noise to the coefficients and, through the learning window, to the step taps, which the step taps no longer need once they carry the step.
* ``err_clip`` = 32768 bounds impulse errors at half the line word. A clip near the slicer's half spacing would turn the update into a sign-sign update with a far smaller step while the DFE error is still large.
* ``step_learn_window`` = 4096 turns learning on. The window covers about one time constant of gear 3 at mu = 8 (2^(8 + 4) symbols), so one window after an uncompensated step takes in most of the step. In data mode the settled shift moves the coefficients far less within a window, so there S learns slowly but with little noise. ``cfg.tloop.dither_interval`` must be at least this window, so that every dither step's window closes before the next step.
* ``step_learn_hold`` = 64 waits 16,384 passes, four time constants of gear 3 at mu = 8, so that the convergence after the switch to the DFE error has died down to the level of the gradient noise before a window opens.
* ``step_learn_shift`` = 1 passes half of each window's movement to S. With 16 learning taps and the eight dither steps the noise that this lets in stays 12 dB or more below a step's change, where shift 0 swung between 12.0 and 15.3 dB from step to step on seed 1 because each window's noise enters at full size.
* ``step_leak_interval`` = 0 keeps S without leakage, and ``step_leak_shift`` = 16 is there for a loop that needs it.

Mode fields read: ``phase`` (PHASE_QUIET clears, PHASE_4 settles), ``master`` (boost), ``ec_enable``, ``ec_adapt``, ``ec_err_dfe``, ``ec_gear``, ``ec_step_en`` and ``burst_arm``.

Design review cases
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - how the unit holds it
     - covered by
   * - a UI wrap that only moves the history index
     - offset and base move together, the entering tap is zeroed
     - realign assertion on the regressor index, UI wrap test with the estimate compared across the realign
   * - the full-duplex error taken as e = a - z
     - v = (z - a) shifted by 16 - E - s
     - bit-exact model across the switch to the DFE error
   * - an impulse that saturates the DFE error
     - error clip, large-error discard under ``burst_arm``, freeze of the passes and of the errors formed in the burst
     - impulse burst corner case
   * - 240 coefficients over 4,096 bits
     - twelve flop rings of 720 bits beside twelve of 640 bits for the step taps
     - synthesis report, no macro in the unit
   * - ten lanes need 24 clocks
     - twelve lanes, 20 clocks, 22-clock spacing
     - shortest-spacing test at 4 MBd
   * - a master step after a long step-free interval, with step taps that leaked away (R19)
     - the step taps have their own leak, off by reset, and saturate
     - ``ec_step_taps``, a step after 40,000 step-free symbols with the coefficient leak running
   * - step taps learned at a stale receive phase (R20)
     - learning after every master step, the dither at the tracking point
     - ``ec_step_taps``, the loop model's echo sampled at moving phases
