Transaction-level model and unit tests
======================================

The transaction-level model is a bit-exact C++17 description of the block, written from the unit specifications and the package alone.
It uses only the standard library.
Each unit is one class that steps one event at a time: a receive pass for the echo canceller, a residual for the equalizer.
The echo canceller and the equalizer have unit testbenches that run the RTL and the model in lockstep and compare every output of every pass.

Model structure
---------------

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dv/tlm/gdf_tlm_pkg.h``, ``.cpp``
     - reader of the package text: constants, enum and typedef widths, packed struct layouts, and a packed value that fails when any field is left unset
   * - ``dv/tlm/gdf_tlm_types.h``, ``.cpp``
     - ``Cfg`` and ``Mode`` with the fields of ``cfg_t`` and ``mode_t``, their packing and unpacking, the constants the models use and the shift and saturation helpers
   * - ``dv/tlm/gdf_tlm_ec.h``, ``.cpp``
     - ``EcModel``, the echo canceller
   * - ``dv/tlm/gdf_tlm_dfe.h``, ``.cpp``
     - ``DfeModel``, the equalizer
   * - ``dv/tlm/gdf_tlm_front.h``, ``.cpp``
     - ``TxModel``, ``RxfeModel``, ``AgcModel`` and ``StreamRxModel`` (the stream unit's demapper and descrambler), with the scrambler shared by both directions
   * - ``dv/tlm/gdf_tlm_timing.h``, ``.cpp``
     - ``TedModel`` and ``TloopModel``
   * - ``dv/tlm/gdf_tlm_seq.h``, ``.cpp``
     - ``SeqModel``, the sequencer with its receive-alone stages, pattern detectors, switch to data and retrain causes
   * - ``dv/tlm/gdf_tlm_stream.h``, ``.cpp``
     - ``StreamModel``, the stream unit: transmit FIFO with drain and flush, receive bits, suspect delay line, receive FIFO and output register
   * - ``dv/tlm/gdf_tlm_mon.h``, ``.cpp``
     - ``MonModel``, the monitor's averages, SNR, flags, burst detector and coefficient snapshot
   * - ``dv/tlm/gdf_tlm_instance.h``, ``.cpp``
     - ``InstanceModel``, the datapath of one end composed from the unit models, one clock a call
   * - ``dv/tlm/gdf_tlm_check.h``
     - check counting, plusargs and the copy of packed bits into a verilated port

The testbenches drive ``i_cfg`` and ``i_mode`` as packed bit vectors.
The layout is read from ``rtl/pkg/gdf_pkg.sv`` when the test starts, in declaration order with the widths the package gives, so no layout is copied by hand.
A field that the package has and the harness does not set, or the reverse, stops the test with a failure.
A port whose width differs from the packed struct also stops it.

The models take their inputs in cycle order, and within one cycle in the order the unit gives events that share a cycle.
Timing enters a model only where the specification makes a result depend on it.

- ``EcModel`` takes ``step_done``, ``realign``, ``dfe_error``, ``residual_out``, ``receive`` and ``transmit`` calls with the clock count.
  A DFE error is used by pass k only when it arrived two or more cycles before that pass, and an error of either source is used only when ``i_freeze`` was low in the cycle it was formed.
- ``DfeModel`` takes ``residual`` and ``slice_switch`` calls with the clock count and slices a pass only when its decision is taken with ``take``, at its ``o_dec_valid`` cycle or at the next residual.
  A switch pulse then reaches exactly the decisions two or more cycles after it.
- ``TxModel`` takes one call a DAC strobe with the mode, configuration and FIFO head of the cycle after the strobe, where the unit takes them.
- ``RxfeModel`` takes one call an ADC strobe with the PGA code of that cycle, and ``AgcModel`` one call a receive tick, symbol strobe and residual.
- ``TloopModel``, ``MonModel``, ``SeqModel`` and ``StreamModel`` are stepped once a clock, because their outputs follow their inputs by fixed numbers of clocks.
  ``StreamModel`` also gives the levels that follow the same cycle's inputs (``levels``) and the event pulses of the cycle (``events``).

Both models keep the full transmit and decision history, so a pairing more than one symbol ahead of the newest transmit symbol shows up (``EcModel::read_ahead``) instead of returning a stale entry.

Testbench structure
-------------------

Each testbench is a C++ harness around the verilated unit, built once per build folder and run once per test with ``+test=NAME``.
A clock of the harness reads the outputs of the cycle, feeds the same cycle's inputs to the model in the unit's order, drives them into the unit and raises the clock.
Every output due in that cycle is compared with the model: the residual, its index and the saturation pulses for the echo canceller, and the level, index, data flag, constellation, z, error, large flag, x cursor, c[-1], g, its exponent and the saturation pulses for the equalizer.
An output that comes when none is due, or does not come when one is due, fails.
Coefficients are read through the snapshot port, either between passes (after the last update clock of one pass and before the next pass starts) or at any cycle under ``i_snap_hold``, and compared with the model.

The harness ignores the outputs until the first reset, since the unit starts from a random state.
After each reset it checks that no residual or decision comes out in the cycle after it and that the pass in flight is dropped.
The watchdog stops a test at ``+max_cycles``.
A test prints ``PASS: N checks`` and exits 0 only when every check held.

Figures such as the echo return loss enhancement or the slicer SNR are computed from the model's results.
The RTL must match the model bit for bit, so the figure holds for both, and the test also compares the figure computed from the unit's own residuals.
The model itself is checked against independent expectations: the converged echo coefficients against the echo path, and g, c[-1] and b[1] against the channel.

Echo canceller tests
--------------------

The stimulus is a transmit strobe followed by a receive strobe in every symbol slot, with the receive sample computed from a synthetic echo path against the newest transmit symbol written before it.
Taps 0 to 3 of the path are zero, as the shaping filter delays the echo, and the pairing puts the newest symbol on tap 0, so the converged coefficient j matches path tap j.
A smooth path evaluated at a fractional delay lets a test move the receive timing by fractions of a UI; crossing a transmit strobe leaves out one receive strobe (later) or one transmit strobe (earlier), and the echo stays continuous in time.
The DFE error, where a test uses it, is made from the model's residual of index m scaled by the exponent of g and the normalization shift, and arrives 53 to 56 clocks after receive symbol m + 23, as in the block.

The step tap test builds its receive samples in the testbench from the loop model's echo pulse (loop 1 at 4 MBd, 512 points a symbol), which ``ec-model`` writes with ``dv/model/channel.py``.
The transmit symbols go through the shaping filter and DAC word of the transmitter specification, and the pulse is sampled four times a symbol at the receive phase, with 0.5 ADC LSB of Gaussian noise, 12-bit quantization at PGA code 16, the gain undo and the 16-tap matched filter, all written in the testbench from the specifications.
A master step moves the phase by 4 points and applies to every strobe from its ``i_step_done`` cycle on, and each symbol's ``i_rx_valid`` comes 13 clocks after the strobe of its selected sample, so the windows that straddle a step are mixed as in the block.
The echo return loss enhancement is taken against the noiseless echo through the same filter.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``ec_rates``
     - every rate step (24 to 192 clocks), spacing from the block's shortest to N + 1, a reset between rates, coefficient reads between passes
   * - ``ec_spacing``
     - the block's shortest spacing at N = 24, 128 and 192 (23, 126, 190 from the spacing rule) and the unit's own 22, without gaps
   * - ``ec_converge``
     - a random 240-tap path on the own residual through gears 0 to 3; the model's echo return loss enhancement must reach the 50 dB target, the unit's must equal it, the coefficients must match the path, then all taps are read under hold
   * - ``ec_realign``
     - the timing moved one UI later and two earlier with a realign each once the canceller has settled, estimate continuous across every realign, a dither of four steps either way across the wrap point, realigns to both ends of the range and one overrun past each
   * - ``ec_error_source``
     - switch from the own residual to the DFE error and back with the residual power continuous, at five pairs of g exponent and normalization shift
   * - ``ec_impulse``
     - an impulse on the line with the DFE error clipped, with and without ``burst_arm`` discarding large errors; clip pulses and recovery of the echo return loss enhancement
   * - ``ec_controls``
     - freeze, snapshot hold, adapt off, enable off, leakage at four settings, step boost as master and as slave, the clear in the quiet phase and coefficient saturation
   * - ``ec_reset``
     - reset at clocks 1 to 32 of a pass, a receive symbol in the first cycle after reset (a clear pass, as no transmit symbol was counted) and a transmit symbol in the same cycle
   * - ``ec_random``
     - 60 blocks of random spacing, constellation, gear, error source, enables, leakage, clip, boost, step taps (enable, window, learning shift, leakage), phase, freeze and hold, with realigns, master steps of both directions, timing moves, resets and coefficient reads between passes; the stimulus keeps tap 0 within one symbol of the newest transmit symbol, as the specification requires; at the end every coefficient and step tap is read under hold, and compensating and learning passes and a nonzero step tap must have been seen
   * - ``ec_bounds``
     - own residuals of 65534, +-65535 and +-65536 from zero coefficients, and DFE errors with v of 999, +-1000 and +-1001 against an ``err_clip`` of 1000, each with its count of clip pulses; then every regressor at +16 and a step of -2^15, so a coefficient lands exactly on -2^23 with no saturation pulse before the one past it; then the same update learned by the step taps at a shift of 0 after one master step, so a step tap lands exactly on -2^23 after 16 updates, again with no pulse before the one past it
   * - ``ec_step_taps``
     - the loop model's echo at moving phases: 24,000 symbols of convergence, a window without a step for scale, the dither of 8 alternating steps 4,096 symbols apart (first one later), six single steps both ways, a step later and one earlier each with a realign in its step_done cycle, and a step after 40,000 step-free symbols with the coefficient leakage running; after every step past the dither the residual power over the 4,096 symbols after the step must be within 3 dB of that over the 4,096 before it, with an echo return loss enhancement of at least 50 dB; the learning window is 4,096 symbols, the other step tap settings are the register reset values, and gear 3 uses shift 7
   * - ``ec_step_burst``
     - as ``ec_step_taps`` to the end of the dither, then a step later with ``i_freeze`` high for the 4,096 symbols after it, whose residual must stay within 3 dB of the window before although no coefficient adapts, and a step earlier inside a 64-symbol snapshot hold, which must compensate nothing during the hold and compensate in the passes after it, with the residual from 80 symbols after the step within 3 dB of the window before
   * - ``ec_step_learn_burst``
     - as ``ec_step_taps``, with one more dither step whose learning window takes 100 symbols of Gaussian impulse at the echo's RMS 1,000 symbols in, with no freeze, then 20,000 step-free symbols for the coefficients to recover before the single steps, which must meet the same figures
   * - ``ec_data_mode``
     - the same echo at the register reset values with the far-end signal and the noise of loop 1 under the reference noise added to the receive samples: 40,000 symbols on the own residual alone, 16,000 symbols of phase 3A with the far end present and the dither of four steps, then 40,000 symbols on the DFE error through settling, four single steps, a step later and one earlier each with a realign, and a step after 20,000 step-free symbols; the echo return loss enhancement must be at least 50 dB at the end of the settling and over the 4,096 symbols after every step

In ``ec_data_mode`` the far-end signal is PAM-4 at the receiver model's far-end over echo power (+5.7 dB), and the noise is Gaussian at the model's slicer SNR bound (33.93 dB) on the cursor's share of the far-end energy (0.749), so the DFE error that the testbench forms from the residual carries the noise and the residual echo but not the far-end symbols.
The testbench forms z - a from the residual with g and the normalization shift as the equalizer would, and delivers it 54 to 57 clocks after receive symbol m + 23.

``ec_step_taps`` on seed 1 gave the figures below, each over the 4,096 symbols after the event against the 4,096 before it.
The first dither step meets step taps that are still zero, so it shows an uncompensated step.

.. list-table::
   :header-rows: 1

   * - event
     - residual change
     - echo return loss enhancement
   * - no step (end of convergence)
     - -0.1 dB
     - 54.8 dB
   * - dither step 1 (step taps still zero)
     - +9.6 dB
     - 45.2 dB
   * - dither steps 2 to 8
     - -2.9 to +0.4 dB
     - 48.2 to 54.0 dB
   * - six single steps, both ways
     - -1.0 to +2.4 dB
     - 52.9 to 55.2 dB
   * - step later with a realign, step earlier with a realign
     - -1.6 dB, +0.2 dB
     - 54.4 dB, 54.3 dB
   * - step after 40,000 step-free symbols
     - -0.7 dB
     - 54.9 dB

The unit and the model agreed on all 137,728 residuals and on every coefficient and step tap read at the end.

``ec_data_mode`` on seed 1 gave the figures below, the step windows again over the 4,096 symbols after the event against the 4,096 before it.
The unit and the model agreed on all 169,056 residuals.
The test fails on all seven of its step windows (known issues).

.. list-table::
   :header-rows: 1

   * - event
     - residual echo change
     - echo return loss enhancement
   * - own residual alone, end of gear 3
     -
     - 56.8 dB
   * - after the dither of four steps
     -
     - 49.3 dB
   * - DFE error, 16,000, 32,000 and 48,000 symbols in
     -
     - 46.8, 48.3 and 50.0 dB
   * - DFE error, end of the 64,000 symbols
     -
     - 50.8 dB
   * - two steps later, from phase 0 to 2
     - +7.9 dB, +1.7 dB
     - 42.8 dB, 41.2 dB
   * - two steps earlier, back to phase 0
     - -2.2 dB, +2.0 dB
     - 43.3 dB, 41.3 dB
   * - step later with a realign, step earlier with a realign
     - -1.7 dB, +0.5 dB
     - 43.1 dB, 42.6 dB
   * - step after 20,000 step-free symbols
     - +5.6 dB
     - 43.1 dB

Every master step restarts the settling, so each window after a step runs at gear 3, whose gradient noise alone holds the canceller near 43 dB on this error.
Without the restart the windows gave 38.3 to 50.6 dB, because a step away from the phase where the canceller settled leaves what the step taps miss for the settled shift to remove over about 65,000 symbols.

Equalizer tests
---------------

The channel is symbol spaced with its main tap at index 2, so decision n belongs to the symbol sent with residual n - 2.
The reference channel has taps 0.05, -0.15, 1.0, 0.4, 0.15, -0.08 and 0.04 at a gain of 0.8, with 512 x LSB a level unit at the cursor.
The slicer moves to the data constellation the way the sequencer moves it: the pulse names a decision index ahead of the residuals already sent, and the sender changes constellation at the matching symbol.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``dfe_converge``
     - 2-PAM training on the reference channel through three gears, no decision error, SNR above 30 dB, g, c[-1] and b[1] against the channel, then PAM-4 to PAM-32 from a given index, with the slicer changing exactly at that index, no decision error and all coefficients read under hold
   * - ``dfe_channels``
     - three random channels with precursor and postcursor ISI and a random gain, each trained and switched to another constellation, coefficients read between passes
   * - ``dfe_controls``
     - freeze, hold, large-error gating with an impulse with and without ``burst_arm``, each adapt bit and gear, leakage at four settings, the settle shift through its levels, a freeze, a lower gear and phase 3B, the clear to ``g_init`` in the quiet phase, and saturation of x, u, z, the FFE coefficients and g
   * - ``dfe_norm``
     - every normalization shift from 0 to 15 on a trained equalizer
   * - ``dfe_spacing``
     - the block's shortest spacing, 23 clocks, through training and a switch to PAM-8
   * - ``dfe_spacing_unit``
     - the unit's own shortest spacing, 21 clocks
   * - ``dfe_reset``
     - reset at clocks 1 to 21 of a pass with a residual in the first cycle after it
   * - ``dfe_random``
     - 40 blocks of random spacing, phase, gear, adapt bits, data constellation code (including the unused codes), large-error bound, leakage, settling, g_init, shift, freeze, hold, impulses, switch pulses at random indices and resets
   * - ``dfe_gear2_outside``
     - 2-PAM training on the reference channel, then gear 2 in phase 1 with the release and the steer low, the FFE and FBF at their gear-0 shifts, and twelve impulses of one residual (30,000 x LSB, alternating in sign) that put z beyond the outer boundary, then the same with a freeze and with every nonzero error large under ``burst_arm``, one impulse each. At gears 2 and 3 the release is then raised, first with the freeze and ``burst_arm`` low and six such impulses, then with the freeze high and z inside the boundaries. Checked from the unit's outputs against the specification's rule, besides the model: the pass after a decision beyond the outer boundary leaves g unchanged, also while the release is high and the ordinary enable is on, every other pass with a nonzero error moves g by the released step, also under the freeze, and c[-1] and b[1] (read between passes) take their sign-error steps on x[n] and a[n-2], or hold under the freeze and the large errors

Model checks of the other units
-------------------------------

Each of the smaller units runs alone in a harness under ``dv/tlm/tb`` with its model in lockstep, from random stimulus on a fixed seed, with resets in traffic.
Every output is compared in every cycle, except where the list says otherwise.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and checks
   * - ``tlm_ted``
     - decisions every 1 to 31 clocks with random levels, x, z, c[-1] and index, detector switches, random settings and tables, ``ted_sel`` code 3; te, its saturation, the effective beta and beta settled; it must see beta settle and a decision with code 3
   * - ``tlm_ted_bounds``
     - the same checks with decisions every 1 to 4 clocks, frequent detector switches, c[-1] of -32768, -32767, -32766, 0 or 32767, and a beta target of exactly the slew from beta or one LSB either side of it; it must reach at least one handover at c[-1] = -32767 and one ramp of exactly the slew
   * - ``tlm_tloop``
     - errors every 20 to 64 clocks, an acknowledging front end with random delays and stray acks, random gears, shifts, dead band, interval and mode, short random dither windows and every 40,000 cycles a whole dither of up to 8 steps; request, direction, step done, dither done, realign, count, saturation, and the frequency estimate at each error. In each whole dither the steps must alternate from positive, each must come at least ``dither_interval`` receive symbols after the previous ack, done must come with exactly ``dither_steps`` steps and no request, and P - A must be what it was at the start
   * - ``tlm_rxfe``
     - a tone with offset and noise at strobe spacings of 5 to 48 clocks, PGA codes changed after the symbol strobe, sample phase changes, shifts changed in a pause of the strobes; symbol strobe, sample, index and ADC power, saturation pulse counts
   * - ``tlm_rxfe_bounds``
     - ``dc_shift`` 0, so y is the difference of two line samples, and scripted pairs of ADC words and PGA codes that put y at 2^19 - 2, 2^19 - 1, 2^19, -2^19 and -2^19 - 1; the same checks, and the model must clamp only the pairs past a bound
   * - ``tlm_tx``
     - every source, pattern and phase, the marker sequence into data with a FIFO that underruns, random gain and constellation codes; the DAC word at each strobe, symbols, pops, data active, the open transmit direction at each strobe and every saturation pulse in its cycle, and the model's scrambler and pattern constants against the package
   * - ``tlm_tx_known``
     - a SystemVerilog testbench of gdf_tx from reset with random modes, constellation codes (5 to 7 included), gains, strobe spacings and FIFO heads; every output and every mapped level must be known in every cycle after reset. Only a four-state run in the project simulator can see an unknown (its make option is in the tools notes), and that run and the Verilator run both passed
   * - ``tlm_agc``
     - first a directed entry to full duplex (receive-alone acquisition and latch, the estimate from g, then this end transmits and its ADC power rises 12 dB with g held), then ticks, symbol strobes and residuals of random power, g and mode, with settings changed in any cycle; code, attenuation, beta index and shift, and in the directed part an attenuation and index that do not move after the entry and an attenuation within 1 dB of 20 log10(g 2^s 13549 / 2^25)
   * - ``tlm_stream``
     - transmit beats, pops at the symbol pace while the transmit direction is open, constellation applies in and out of data mode, decisions of random levels on the grid of the slicing constellation with data flag, codes, inversion and suspect marks, receive backpressure, hard and soft resets; ready, FIFO head, drained and the events before the edge, the bits, their index and the receive beat with its marks after it
   * - ``tlm_stream_session``
     - the unit looped onto itself over a line of five symbols, the testbench acting as transmitter and far slicer, about 130 sessions of random constellation that end with the receiver closing first, the transmitter closing first, a soft or a hard reset, slow sources that underrun and sink stalls that overflow; checked from the stream specification's rule alone, not from the model: transmit ready, FIFO head, underruns and overflows in their cycles, every receive beat with its first and suspect marks, and at the end that every accepted beat arrived once and in order or was lost for a cause the rule names
   * - ``tlm_seq``
     - a scripted far end that follows this end's phase with noise, idle, its patterns (sometimes complemented), the marker and data, flags that drop now and then, random retrain pulses and role changes, small timers, handover and settle times, beta settling a few ticks after the handover and dropping now and then, a dither that ends after a few ticks or never; the mode vector, slicer switch and index, data mode, cause and events in every cycle. It must see the tracking detector in phases 1 and 2 and a master leave its dither stage.
       Restarts are scripted as well: in a third of a master's quiet states the far end still sends for up to three quiet times, in a quarter of a slave's phase 1 sessions the master's signal comes in bursts of 80 ticks every 200, in a quarter of the rest it stays on for ``p1_limit`` + 100 ticks with the margin low, and in a quarter of a master's phase 2 sessions the slave never answers. The far end's polarity changes only outside 3A and 3B, because a change breaks a word's run and would delay the detection that the marker checks time. Checked from the specification besides the model: a master leaves the quiet state only on loss of signal or at its hold limit, a slave's phase 1 times out exactly ``p1_limit`` ticks after its stage left WAIT, and a master's phase 2 with a silent slave retrains on loss of signal ``quiet_time`` + 1 ticks in. Each of the three must occur in the run
   * - ``tlm_seq_ready``
     - the same with fewer retrain pulses, and in 3B in turn: the far end's marker held until tick 200, so the end sends its own on the ready count alone; this end ready at once and the far end sending not-ready for 110 to 210 ticks and then its marker without the ready word; the far end ready at once and this end ready after 110 to 210 ticks, the far end answering its marker. In every fourth session the far end sends its ready word from the start of 3A, as a slave that entered 3B first does, and this end is ready from tick 3 of 3B. Both far-apart orders must reach data mode, the first with this end's marker after the far marker and the second with it at once. In the sessions with the ready word from 3A, the own marker must come more than 32 + ``ready_count`` ticks into 3B, because the word has to be found again after the phase change clears the detector, and within 54 + ``ready_count`` ticks, the switch bound counted from tick 3. The phase 3A time is 100 ticks here, so the word is found in 3A
   * - ``tlm_seq_apply``
     - the same without random commands and with loss of signal low from phase 3A on. Applies are pulsed around data mode, one case for each phase 4 in turn. A rate and constellation apply, and then a constellation apply alone, go out in the cycle of the tick that enters phase 4, where ``o_data_mode`` is still low (a copy of the model finds that tick). A rate and constellation apply goes out in the cycle of a tick twelve ticks into phase 4 that loss of signal makes retrain. The other cases are pulsed between two ticks twelve ticks into phase 4: a rate and constellation apply in the same cycle with ``i_tx_drained`` high from tick 1, 9 or 64 after the tick that takes it, or never, a constellation apply alone drained from tick 5, and a rate apply alone. Checked from the sequencer's specification besides the model, with the phase read from ``o_mode``: a constellation apply made in data mode keeps the end in phase 4 until the first tick that sees the stream drained, or the 65th without it, and every other apply retrains at the tick that takes it, each with ``CAUSE_APPLY``. The apply at the entry therefore retrains at the next tick with no drain, and the one at the loss of signal retrains the quiet state again after the retrain with ``CAUSE_LOS``. Every case must occur in the run
   * - ``tlm_seq_missed``
     - the same over 2,400,000 cycles with 3B sessions of five kinds in turn at random: as in ``tlm_seq``, the far marker with one of its 32 bits inverted, the far words replaced by noise for 440 or for 520 symbols from tick 60 of 3B, and far words that change quickly (ready for 64 to 100 ticks, not-ready for 1 to 47) while this end's entry flag toggles at random. Checked from the sequencer's specification besides the model: a missed-marker retrain only in the broken and 520-symbol sessions, at least ``SEQ_OPEN_LIMIT`` ticks into 3B, at most ``SEQ_OPEN_LIMIT`` + 35 symbols after the broken marker's first bit or 16 after the loss started, and every ready word that gives way to the not-ready word held for ``SEQ_READY_HOLD`` ticks
   * - ``seq_pair``
     - two sequencers joined by a bit channel into the real pattern detectors (``dv/formal/gdf_seq_pair.sv``), ready in 3B after 2 or 60 to 200 symbols each, 24 sessions; the concurrent assertions of the two-end switch bounds and the sequencer's own, and the far-apart readiness must occur in both orders
   * - ``tlm_mon``
     - receive samples, residuals and decisions of random power, large marks, g exponents and shifts, random settings and mode; averages (the canceller error power included), SNR, flags and burst outputs, snapshot requests with random unit read data, the capture sequence of 600 words and the RAM read port over 1024 words (a RAM word is not compared before the first capture writes it); the SNR right after each reset against that of the reset MSE, and the margin flag seen both ways at every data constellation. The margin and entry flags are also checked against thresholds computed in the testbench from the monitor's specification, at every entry guard, wherever the MSE and settings have held for three cycles, and the MSE must fall between the two thresholds in some of those cycles

Replay of one end
-----------------

``InstanceModel`` wires the models as the unit specifications connect them and is stepped once a clock with ``InstanceIn``: the datapath reset, the ADC strobe and word, the DAC strobe, the phase acknowledge, the transmit FIFO head, the configuration and the mode vector, and the burst freeze, snapshot hold and slicer switch.
It returns ``InstanceOut`` with the DAC word, the PGA code, the FIFO pop, the phase request, each symbol, residual, decision and timing error in the cycle its port shows it, the step and realign pulses and the phase count.
The coefficients are read through ``ec()`` and ``dfe()``.
With the loop open, a replay takes the mode vector, the freeze, the hold and the switch from the recording of the end it follows.
With it closed (``InstanceModel(true)``), ``SeqModel``, ``MonModel`` and ``StreamModel`` drive them, the freeze is the monitor's burst state and the hold its snapshot hold, and the replay supplies the register commands, the snapshot RAM address, the transmit beats and the receive ready of the stream ports instead.
``InstanceOut`` then also carries the mode vector, the monitor's outputs, the transmit ready and the receive port.
``unpack_cfg`` and ``unpack_mode`` turn a packed ``cfg_t`` or ``mode_t`` read from the design (``sample`` reads a verilated net into bits) back into the model's structs, so a replay can take the configuration and mode the end really had.
The wiring between the units follows their specifications and has not yet been run against ``gdf_top``.

Limits
------

- The FBF coefficient limit is not reached.
  It lies at 32767 z LSB a level unit, beyond any z the unit can form, so its saturation pulse is compared but never seen high.
- The equalizer's error clamp cannot act (the specification shows why), so ``o_sat_err`` is compared but never seen high.
- The echo canceller testbench keeps tap 0 at most one symbol ahead of the newest transmit symbol, which is all the unit allows.

Running
-------

``make test-ec_converge`` builds the harness under ``build/test/ec`` and runs one test, and ``make test-tlm_ted`` one model check.
``EC_SEED`` and ``DFE_SEED`` change the seed, and ``EC_CYCLES`` and ``DFE_CYCLES`` the watchdog budget.
Every test runs in well under a minute, except ``ec_step_taps`` (3.3 million clocks, about 70 seconds), ``ec_step_burst`` (23 seconds on the loaded machine), ``ec_step_learn_burst`` (121 seconds on the loaded machine) and ``ec_data_mode`` (4.1 million clocks, about 5 minutes on a loaded machine).
The harnesses also build with the project simulator's Verilator-compatible front end (``SIM`` in the Makefile), which counts no coverage.
