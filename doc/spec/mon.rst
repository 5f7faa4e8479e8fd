gdf_mon
=======

gdf_mon watches the receiver and reports on it.
It averages the slicer error into an MSE and an SNR, averages the power before and after the echo canceller, decides loss of signal, detects a fast drop of the far-end signal, detects bursts of decision errors and takes coefficient snapshots.
It runs on the datapath reset, so a soft reset clears every average and aborts a snapshot, while the snapshot RAM keeps its words.

Averages
--------

The three averages share one form.
A sample v is squared exactly, and the average A is updated as

   A := A + ((v^2 - A) >>> s)

where the difference is a 33-bit signed word and >>> is an arithmetic shift, so it truncates toward minus infinity.
Every A is a 32-bit unsigned word and never exceeds the largest square (2^30), so none of them saturates.

.. list-table::
   :header-rows: 1

   * - average
     - sample v
     - updated on
     - shift s
     - reset value
   * - MSE
     - ``i_err`` (Q7.9), so v^2 is in units of 2^-18 level^2
     - ``i_dec_valid``
     - ``cfg.mon.mse_shift``
     - 2^24 - 1
   * - input power P_in
     - ``i_rx_sample`` >>> 4 (16 bits, units of 2^-4 ADC LSB), so v^2 is in units of 2^-8 ADC LSB^2
     - ``i_rx_valid``
     - ``cfg.mon.power_shift``
     - 0
   * - residual power P_res
     - ``i_residual`` >>> 4, as above
     - ``i_res_valid``
     - ``cfg.mon.power_shift``
     - 0
   * - canceller error power P_err
     - the slicer error referred to the line, as below
     - the cycle after ``i_dec_valid``
     - ``cfg.mon.power_shift``
     - 0

While ``o_g_release`` is high in the ``i_dec_valid`` cycle, the MSE average takes the shift min(``mse_shift``, MSE_RELEASE_SHIFT) with MSE_RELEASE_SHIFT = 5 (see Gain release below).
A new A is visible from the ninth cycle after its valid (valid in cycle c, new A in cycle c + 9).
The MSE average takes its shift in cycle c, and the power averages take ``power_shift`` from ``i_cfg`` in cycle c + 6, so a write of ``power_shift`` that reaches ``o_cfg`` in cycle W applies from the first valid in cycle W - 6 or later.
Samples arrive at most once a receive symbol, so an update never meets the next one.

The sample of P_err is the error that the echo canceller adapts on in full duplex, with the same power drop as the other two.
With e = ``i_err``, E = ``i_g_exp`` and s = ``i_norm_shift``, all taken in the ``i_dec_valid`` cycle, and k = 12 - E - s:

- v = (-e) * 2^k for k >= 0, and v = (-e) >>> -k for k < 0 (truncation toward minus infinity),
- the sample is v clamped to -32768 .. 32767 and registered, so its valid is the cycle after ``i_dec_valid``.

Outputs:

* ``o_mse`` is A_MSE >> 8 (units of 2^-10 level^2), saturated to 65535.
  ``o_sat_mon`` pulses in the cycle after each MSE update whose new A_MSE is 2^24 or more.
* The clamp of the P_err sample also pulses ``o_sat_mon``, in the cycle after ``i_dec_valid``, so SAT_MON counts both limits of the monitor's averages.
  The reset value gives 65535 without a pulse, so the margin flag starts low.
* ``o_input_power`` is P_in[31:16] and ``o_resid_power`` is P_res[31:16], both in ADC LSB^2 at PGA code 0.
  The flags below use the full 32-bit words.

SNR
---

``o_snr`` is the slicer SNR in 0.25 dB units, from the mean symbol power Ps of the active constellation over the MSE, with no divider.
The active constellation is ``cfg.common.data_const`` while ``i_mode.phase`` is PHASE_4, otherwise 2-PAM.
The computation works in units of 1/256 dB.

* If ``o_mse`` is 0, ``o_snr`` is 255.
* Otherwise let p be the position of the leading one of ``o_mse`` (0 to 15) and m the five bits below it, filled with zeros from the right where p is below 5.
* L = 771 p + TAB[m], where 771 is round(2560 log10 2) and TAB[m] = round(2560 log10(1 + m/32)).
* F = K - L, where K = round(2560 log10(1024 Ps)).
* ``o_snr`` = (F + 32) >> 6, which rounds half up and always lies in 0 to 221.

.. list-table::
   :header-rows: 1

   * - constellation
     - Ps (level^2)
     - K
   * - 2-PAM
     - 256
     - 13871
   * - PAM-4
     - 320
     - 14120
   * - PAM-8
     - 336
     - 14174
   * - PAM-16
     - 340
     - 14187
   * - PAM-32
     - 341
     - 14190

TAB[0..31] = 0, 34, 67, 100, 131, 161, 191, 220, 248, 276, 302, 328, 354, 379, 403, 427, 451, 474, 496, 518, 540, 561, 582, 602, 622, 642, 661, 680, 699, 717, 735, 753.

``o_snr`` follows ``o_mse`` four cycles later.
A reset puts every stage of that pipeline at the values of the reset MSE, so from the first cycle after a reset ``o_snr`` is 24, the SNR of ``o_mse`` = 65535 in 2-PAM, until the MSE moves.

Flags
-----

.. list-table::
   :header-rows: 1

   * - flag
     - rule
     - updated
   * - ``o_margin_ok``
     - ``o_mse`` < M, the margin threshold of the data constellation (below)
     - every cycle, one cycle behind ``o_mse``
   * - ``o_margin_entry``
     - ``o_mse`` < E, the entry threshold of the data constellation (below)
     - every cycle, one cycle behind ``o_mse``
   * - ``o_echo_conv``
     - P < T, with T = sum over i = 0 to 15 of ``echo_ratio[i]`` * (P_in >> (16 - i)).
       P is P_err while ``i_mode.ec_err_dfe`` is set in the compare cycle, and P_res otherwise
     - from 19 cycles after the new P_in is visible
   * - LOS below
     - P_res < ``cfg.mon.los_level`` * 16
     - from one cycle after the new P_res is visible
   * - ``o_los``
     - below, and the count of consecutive below updates (this one included) has reached ``cfg.mon.los_time``
     - with LOS below
   * - ``o_suspect``
     - LOS below, ``o_silent``, ``o_burst_active``, not ``o_margin_ok`` or the overload hold (an OR of the five registers)
     - every cycle

The margin flag asks whether the noise allows the data constellation, so M follows ``cfg.common.data_const`` in every phase, also while the slicer still decides 2-PAM.
``margin_mse`` is the threshold of PAM-4, and M scales it with the square of the level spacing, so every constellation keeps the same ratio of half spacing to RMS error.

.. list-table::
   :header-rows: 1

   * - ``data_const``
     - M
     - at the reset value 1300
   * - 2-PAM (0)
     - min(4 ``margin_mse``, 65535)
     - 5200
   * - PAM-4 (1)
     - ``margin_mse``
     - 1300 (24.0 dB)
   * - PAM-8 (2)
     - ``margin_mse`` >> 2
     - 325 (30.2 dB)
   * - PAM-16 (3)
     - ``margin_mse`` >> 4
     - 81 (36.3 dB)
   * - PAM-32 (4 to 7)
     - ``margin_mse`` >> 6
     - 20 (42.4 dB)

The SNR in parentheses is that of the active constellation at an MSE equal to M.

An end commits its transmit to the data constellation when it sends its marker, and for PAM-8 and larger it should do so only with a guard above M.
The entry flag ``o_margin_entry`` compares the same MSE with the entry threshold E, which ``cfg.mon.entry_guard`` sets below M.

.. list-table::
   :header-rows: 1

   * - ``entry_guard``
     - E for PAM-8 and larger
     - guard
     - E for PAM-8 at ``margin_mse`` 1300
   * - 0
     - M
     - none
     - 325 (30.2 dB)
   * - 1
     - M - (M >> 2)
     - 1.25 dB
     - 244 (31.5 dB)
   * - 2
     - M - (M >> 2) - (M >> 3)
     - 2.0 dB
     - 204 (32.3 dB)
   * - 3 (reset)
     - (M >> 1) + (M >> 4)
     - 2.5 dB
     - 182 (32.8 dB)

For 2-PAM and PAM-4, E is M, so the two flags are equal.
E never exceeds M, so ``o_margin_entry`` is high only while ``o_margin_ok`` is.
Only the sequencer reads the entry flag, for its ready pattern and its marker (Sequencer specification, section Switch to data).
The suspect mark, the margin retrain, the entry to phase 4 and the release of g read ``o_margin_ok``.

At the reset guard, about 1.2 dB covers the symbol power of the larger constellation, which raises the residual echo after the switch, and the rest covers the fluctuation of the MSE average near the threshold.
A noise-limited link with little residual echo needs less: PAM-32 on a short loop that runs less than 2.6 dB above its threshold needs a smaller guard, which software writes with the constellation.
PAM-4 keeps M alone, because the longer reference loops run only 1 to 1.5 dB above it.

In full duplex the residual still carries the far-end signal, so its power says nothing about the echo there.
The flag then uses the power of the canceller's own error source, which falls with the residual echo.

``echo_ratio`` is an unsigned Q0.16 fraction, and T is built by shifts and adds over 16 cycles, so there is no multiplier or divider.
The sum is exact, because every term is truncated before it is added.
T uses the P_in of the update that started it and ``echo_ratio`` as it stood in that cycle, and the compare uses P_res as it stands in the cycle of the compare.
The consecutive-below count saturates at 65535 and restarts at 0 on an update that is not below.
A ``los_time`` of 0 makes ``o_los`` equal to LOS below.

ADC overload
------------

A clipped ADC sample compresses the outer levels, and in PAM-16 it can move a decision one level inward with an ordinary slicer error.
Such a decision raises neither the MSE nor the burst detector, so the monitor marks every decision that may have used a clipped sample.

* An overload sample is an ``i_adc_valid`` cycle with ``i_adc_data`` at full scale, -2048 or +2047.
* An overload sample loads the hold counter with OVERLOAD_HOLD (40).
  Otherwise the counter counts down by one on every ``i_dec_valid`` until it reaches 0.
  A load in an ``i_dec_valid`` cycle wins, and that decision is not counted.
  A reset clears it.
* The overload hold is the counter being non-zero, registered, so it is high from the cycle after the overload sample.

A decision of symbol n is started by residual n + 23 and uses ADC samples back to the first sample of the matched filter window of residual n, 107 samples (26.75 symbols) before the selected sample of residual n + 23.
With the pipeline from the ADC to ``i_dec_valid`` every decision uses samples at most 29 symbols old, so the hold covers it with 11 decisions to spare.
The stream's OR over S(k) to S(k + 64) then marks the beat of every such decision, together with up to 64 beats decided before the overload sample.
An isolated overload sample therefore marks up to 105 beats.
A clip in the last 38 symbols before the receive direction opens still marks the first beats of the opening, because their decisions used it.

The model link's PAM-16 level step (``make model-link MODEL_LINK_ARGS="+loop=loop5 +const=3 +agc_step=master +traffic=40000"``) clipped 605 samples at the master's PGA code 0.
Without the hold, 11 beats of the window arrived wrong and unmarked, each 5 to 27 symbols after a clipped sample.
With it, none did, and 7,607 of the 40,000 beats were marked against 1,008 before.
The cold start on loop 1 (``make model-link``) clips 2,432 samples at the slave, all before data mode, and marked no beat of its 100,000-symbol window.

Silence detector
----------------

LOS below waits for the residual power average to fall under a fixed level, which takes hundreds of symbols, while the receive stream holds a beat for only 64 decisions.
The silence detector therefore compares a fast average of the same residual power with a slow reference of it, and it marks every beat of the receive opening from its first drop on.

Both averages take the sample of P_res (v = ``i_residual`` >>> 4, so v^2 is exact and below 2^30) on every ``i_res_valid``, with the form and word length of the other averages.

.. list-table::
   :header-rows: 1

   * - average
     - sample while armed
     - sample otherwise
     - shift
     - reset value
   * - fast power F
     - v^2
     - v^2
     - SILENT_FAST_SHIFT (4)
     - 0
   * - reference R
     - R while ``o_burst_active`` or LOS below is set, else min(v^2, 4R)
     - v^2
     - SILENT_REF_SHIFT (10)
     - 0

Armed, ``o_burst_active``, LOS below and the R of the limit are the values in the ``i_res_valid`` cycle.
The limit and the hold keep a disturbance from lifting the reference above the signal that follows it.
A disturbance strong enough to lift R by 12 dB leaves nearly every decision wrong, so the burst detector holds R through it after its first window.
In data mode the limit leaves R about 0.5 dB below the mean residual power.

* Armed is a register that takes ``i_dec_data_const`` at every ``i_dec_valid``, so it is high while the receive direction is open (Stream specification, open directions).
* F and R are visible and compared in the same cycles as P_res and LOS below.
  A drop is F < (R >> SILENT_RATIO_SHIFT), with SILENT_RATIO_SHIFT = 4, which is 12.0 dB.
* ``o_silent`` is set by a drop in a cycle with armed high and stays set while armed is high.
  It falls in the cycle after armed falls, that is after the first decision outside the receive direction (a retrain or a reset of this end), and at a soft or hard reset.
* While ``o_silent`` is set, every compare counts, and at the SILENT_LOS_TIME-th (8,192) ``o_los`` rises until ``o_silent`` falls.
  A real silence reaches the ordinary loss of signal long before that, so this only bounds a false drop to one retrain.
  SILENT_LOS_TIME is a parameter of the unit, and the unit test sets it to 64.

The flag holds for the rest of the receive opening, because a far end that restarts after its quiet state sends 2-PAM at about the same power, and those beats must stay marked as well.
Every retrain and reset of the far end goes through its quiet state for ``quiet_time`` symbols, far longer than the detector needs, so no restart escapes the drop.

Bound
~~~~~

F falls from the data-mode level to a sixteenth of it within about 43 residual samples once the far-end signal is gone, and the residual of a symbol reaches the monitor 23 decisions before the decision of that symbol (the cursor sits on the oldest FFE tap).
So ``o_silent`` rises about 17 to 31 decisions after the first decision whose symbol the far end did not send, and the stream's OR over the next 64 samples marks every beat from that decision on.
This needs the silent line's floor (residual echo, noise and the tail of the far end's last pulses) to stay at least 15 dB under the data-mode residual over the first 60 symbols of the silence, and the data-mode residual power to be at least 65,536 (units of 2^-8 ADC LSB^2), so that the truncation of R's update costs under 0.04 dB.
Loop 4 at 0.5 MBd gives about 118,000 before data mode and loop 2 at 2 MBd about 912,000, and LOS below ends at 16 ``los_level`` = 16,384 at the reset value.

The table gives the model link's figures (``make model-link`` with ``MODEL_LINK_ARGS`` holding the plusargs of the row), with the lowest F over R while the far end was in data mode over the measurement window, and the floor as the lowest F over the 400 symbols after the far end fell silent against R at that moment.

.. list-table::
   :header-rows: 1

   * - run
     - rise after the first silent decision
     - lowest F over R in data mode, master and slave
     - floor under R
   * - ``+silence=master``, loop 1, PAM-4
     - 21
     - -5.05 and -5.31 dB
     - 41.8 dB
   * - ``+silence=slave``
     - 21
     - -5.05 and -5.31 dB
     - 41.7 dB
   * - ``+silence=master +silence_kind=soft``
     - 21
     - -5.05 and -5.31 dB
     - 41.8 dB
   * - ``+silence=slave +silence_kind=soft``
     - 21
     - -5.05 and -5.31 dB
     - 41.7 dB
   * - ``+silence=master +silence_kind=retrain``
     - 19
     - -5.05 and -5.31 dB
     - 42.0 dB
   * - ``+silence=slave +silence_kind=retrain``
     - 28
     - -5.05 and -5.31 dB
     - 41.7 dB
   * - ``+silence=master +const=2 +seed=3 +traffic=50000``, PAM-8
     - 17
     - -5.26 and -5.58 dB
     - 42.8 dB
   * - ``+silence=master +loop=loop5 +const=3 +traffic=50000``, PAM-16
     - 23
     - -3.69 and -3.09 dB
     - 51.5 dB
   * - ``+silence=slave +loop=loop5 +const=4 +traffic=50000``, PAM-32
     - 18
     - -3.83 and -3.40 dB
     - 51.4 dB
   * - ``+silence=slave +loop=loop2 +rate=3 +traffic=20000`` with the rate's beta table and ``CFG_SEQ.MASTER_LOOP_GEAR`` at 1
     - 31
     - -4.89 and -6.19 dB
     - 37.0 dB

No run raised the detector while the far end was in data mode, so the false-alarm margin is at least 8.9 dB (PAM-16 on loop 5) against the 12.0 dB threshold, and every run marked every beat from the silent line.
Loop 4 at 0.5 MBd held no data mode long enough for a run, and loop 3 reaches none.
A level step of the far end by 3 dB moves F over R by 3 dB.

Burst detector
--------------

The detector keeps the large-error marks of the last BURST_WINDOW_MAX (64) decisions in a history word H, bit 0 the newest.
The large-error flag comes from gdf_dfe, whose threshold follows the spacing of the constellation each decision was sliced on, so the detector works the same way in every constellation.
Decision k arrives in cycle c (``i_dec_valid`` with ``i_err_large``).

* In cycle c the mark is shifted into H.
  If ``i_mode.burst_arm`` is low in cycle c, H is cleared instead.
* In cycle c + 1 the detector counts the marks in the newest W decisions, with W = min(``burst_window``, 64) as it stood in cycle c.
  The receive stream delays every beat by 64 decisions, so the suspect mark covers a burst at every window that can be programmed.
* In cycle c + 2 it updates its state from that count.

.. list-table::
   :header-rows: 1

   * - state
     - condition in cycle c + 2
     - result
   * - any
     - ``burst_arm`` was low at decision k
     - not active, duration 0
   * - not active
     - ``burst_count`` > 0 and count >= ``burst_count``
     - active, duration 0, ``o_burst_start`` pulses
   * - active
     - count = 0
     - not active
   * - active
     - count > 0
     - duration + 1, saturating at 2^20 - 1

``o_burst_active`` and ``o_burst_start`` come from registers, so they show decision k from cycle c + 3.
``o_burst_limit`` is high from cycle c + 3 while the burst is active and its duration is at least ``burst_limit``.
It stays high until the burst ends, and gdf_seq retrains on it.

Gain release
~~~~~~~~~~~~

A step of the far-end level in data mode also reads as a burst, because the outer levels miss the slicer by a fixed fraction.
Only the equalizer gain g has to follow such a step, and the burst freeze would hold it, so the burst would last until the limit.
The monitor therefore releases g when its decisions show a consistent gain error (the gain watch below), and also once a burst has lasted longer than any impulse.
``o_g_release`` is the OR of the gain watch and the burst release.
The burst release is a register that the same cycle c + 2 updates, after the rows above:

.. list-table::
   :header-rows: 1

   * - condition in cycle c + 2
     - ``o_g_release``
   * - ``burst_arm`` was low at decision k
     - low
   * - active before and after decision k, duration (before its increment) >= ``burst_limit`` >> 3, and the data constellation is PAM-4 or smaller or ``i_mode.phase`` is not PHASE_4
     - high
   * - not active after decision k (the burst has ended or did not start), and ``o_margin_ok`` high in cycle c + 2
     - low
   * - otherwise
     - unchanged

The burst release thus starts during a burst and lasts until the burst has ended and the MSE is back under the margin threshold, so g finishes a level step at its release step.
A burst that starts again while g is released keeps it released.
Past PAM-4 a level step of 3 dB leaves most decisions wrong at the old gain, and a decision-directed g would settle at a wrong value, so there the burst is left to its limit as before.
At the reset value of ``burst_limit`` (4,000 decisions) the release comes 500 decisions into a burst.
The reference impulse lasts 25 us (100 symbols at 4 MBd), far less than the release time.
The equalizer specification gives what a released g does.

While g is released, the MSE average runs at MSE_RELEASE_SHIFT (32 decisions) instead of ``mse_shift``.
A 3 dB step drives the MSE to about 50 times the PAM-4 margin threshold, and at the reset shift of 8 the average would need about 1,000 decisions to forget that once g has settled.
The margin flag and the suspect mark would then stay up for beats that were decided at the settled gain.
The faster average still follows the error of every decision, so a beat decided while g is off keeps its mark.

A window of 0 counts nothing, so no burst starts and an active burst ends at the next decision.
The stream's suspect mark samples ``o_suspect`` three cycles after ``i_dec_valid``, which includes the burst state after decision k and the margin flag after decision k - 1.

Gain watch
~~~~~~~~~~

A gain error scales the equalizer output u, so it shows as a slicer error whose sign follows the sign of u at nearly every decision.
Noise, an impulse, and the wrong decisions of a large step in PAM-8 and above give no such agreement.
The monitor takes the sign of the equalizer input at the cursor (``i_x_cursor``), which is the largest term of u, in place of u.

At every ``i_dec_valid``, with e = ``i_err`` and x = ``i_x_cursor``:

* If ``i_mode.phase`` is PHASE_4 and ``i_dec_data_const`` is high, s = sign(e) sign(x), where sign(0) is 0 for e and +1 for x, and
  D becomes D + ((4096 s - D) >>> GAIN_WATCH_SHIFT) with GAIN_WATCH_SHIFT = 6 (64 decisions).
  The watch is set when abs(D) >= 2048 and cleared when abs(D) < 512, and otherwise holds.
* Otherwise D becomes 0 and the watch is cleared.

D is a 14-bit signed register that stays within -4096 to 4096, and it and the watch are 0 after reset.
``o_gain_watch`` is the watch register, so it shows decision k from the cycle after its ``i_dec_valid``, and it enters ``o_g_release`` in the same cycle.
D is positive when g is too small.

In steady data mode on reference loop 1 D stays between about -1,100 and +1,000, because sign(x) is not exactly sign(u).
After a 3 dB step the AGC's steering moves g first (AGC specification, gain steering), and the watch finishes the step once the decisions agree again.
A step of 0.5 dB starts no burst, and the watch alone moves g.

An impulse that drives z beyond the outer decision boundary also gives s = -1, because the decision is then the outer level on the side of z and the error points back toward the grid, whatever the sign of the impulse.
A strong impulse therefore sets the watch about 45 decisions after it starts and releases g (a symbol-level model of the slicer put it at decisions 43 to 55 for a 100-symbol impulse 20 to 30 dB above the far end).
The released update skips every decision beyond the grid, and the decisions inside it give no consistent sign, so g only wanders by its released step.
In the same model g held within 0.4 dB through a 1,000-symbol impulse 10 dB above the far end.
The watch falls about 150 decisions after the impulse.

Coefficient snapshot
--------------------

A snapshot copies every EC, FFE and FBF coefficient, g and every EC step tap, all from one symbol index, into a 1024 x 32 two-port RAM that software reads through gdf_regs.
The RAM wrapper builds it from two 512-word macros.

1. ``i_snap_req`` starts a capture when none runs, and ``o_snap_busy`` rises in the next cycle.
   A request during a capture is ignored.
2. At the first ``i_dec_valid`` in a cycle with ``o_snap_busy`` high, ``o_snap_hold`` rises in the following cycle and ``o_snap_idx`` takes ``i_dec_idx``.
   The units make no coefficient write while ``o_snap_hold`` is high, starting at their own receive symbol boundary.
3. Reading starts in the cycle after the second ``i_rx_valid`` that follows the rise of ``o_snap_hold``, so every pass that began before the hold has finished.
4. Words 0 to 599 are read one a cycle.
   ``o_snap_rd`` is high for each, with ``o_snap_addr`` equal to the word for words 0 to 239 (EC), to the word minus 240 for words 240 to 359 (DFE) and to the word minus 120 for words 360 to 599 (EC step taps, at the canceller's addresses 240 to 479).
   Both units see every read, and the monitor takes the data SNAP_READ_LATENCY (3) cycles later from ``i_ec_snap_data`` or ``i_dfe_snap_data`` by the range of the word.
   It writes the data to RAM word w one cycle after that.
5. In the cycle after the last write, ``o_snap_hold`` and ``o_snap_busy`` fall and ``o_snap_done`` pulses.

.. list-table::
   :header-rows: 1

   * - RAM words
     - content
   * - 0 to 239
     - EC taps 0 to 239
   * - 240 to 262
     - FFE c[-23] to c[-1]
   * - 263 to 358
     - FBF b[1] to b[96]
   * - 359
     - g
   * - 360 to 599
     - EC step taps s[0] to s[239], sign-extended
   * - 600 to 1023
     - not written

Each word is taken as the unit drives it, in 32 bits.

Software reads the RAM through ``i_snap_raddr`` and ``o_snap_rdata`` with two cycles of latency, because the macro's read data comes late in the cycle and is registered before it leaves the unit.
While ``o_snap_busy`` is high, and while the unit is in reset, a read returns zero.
A soft reset during a capture drops ``o_snap_hold`` and ``o_snap_busy`` without ``o_snap_done``, and leaves the words written so far.

Resets
------

A soft or hard reset puts every average at its reset value (MSE 2^24 - 1, powers 0), the history, burst state, gain release, gain watch, D, armed flag and ``o_silent`` clear and the snapshot idle.
Every flag starts low except LOS below and ``o_suspect``, which start high.
``o_margin_ok`` and ``o_echo_conv`` are low after reset, and ``o_los`` rises once ``los_time`` updates have passed, so a reset end sees loss of signal until the far end is heard.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``mse_shift``
     - time constant of the MSE average, 2^s decisions
   * - ``power_shift``
     - time constant of the three power averages, 2^s symbols
   * - ``entry_guard``
     - guard of the entry flag below the margin threshold for PAM-8 and larger, as above
   * - ``margin_mse``
     - MSE threshold of PAM-4, units of ``o_mse``, scaled for the other constellations as above.
       The reset value 1300 (1.27 level^2) is a slicer SNR of 24 dB in PAM-4, the reset constellation, which is about 2.5 dB above the SNR at which PAM-4 reaches a symbol error rate of 1e-7.
       The reference loops give 27 to 31 dB, which is too little for PAM-16 (about 34 dB), so PAM-4 is the reset constellation
   * - ``echo_ratio``
     - echo convergence ratio, unsigned Q0.16
   * - ``los_level``
     - LOS threshold, units of 2^-4 ADC LSB^2 at PGA code 0.
       The reset value 1024 sits about 11 dB above the background and NEXT noise at 4 MBd (about 85) and 12 dB below the far-end signal of the longest reference loop (about 17,600)
   * - ``los_time``
     - P_res updates below the threshold before LOS
   * - ``burst_window``
     - decisions in the burst window, values above BURST_WINDOW_MAX (64) taken as 64
   * - ``burst_count``
     - large errors in the window that start a burst, 0 turns detection off
   * - ``burst_limit``
     - decisions after the start of a burst at which ``o_burst_limit`` rises, and eight times the duration at which g is released
