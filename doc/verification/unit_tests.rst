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
     - 60 blocks of random spacing, constellation, gear, error source, enables, leakage, clip, boost, phase, freeze and hold, with realigns, timing moves and resets; the stimulus keeps tap 0 within one symbol of the newest transmit symbol, as the specification requires
   * - ``ec_bounds``
     - own residuals of 65534, +-65535 and +-65536 from zero coefficients, and DFE errors with v of 999, +-1000 and +-1001 against an ``err_clip`` of 1000, each with its count of clip pulses; then every regressor at +16 and a step of -2^15, so a coefficient lands exactly on -2^23 with no saturation pulse before the one past it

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
     - freeze, hold, large-error gating with an impulse with and without ``burst_arm``, each adapt bit and gear, leakage at four settings, the clear to ``g_init`` in the quiet phase, and saturation of x, u, z, the FFE coefficients and g
   * - ``dfe_norm``
     - every normalization shift from 0 to 15 on a trained equalizer
   * - ``dfe_spacing``
     - the block's shortest spacing, 23 clocks, through training and a switch to PAM-8
   * - ``dfe_spacing_unit``
     - the unit's own shortest spacing, 21 clocks
   * - ``dfe_reset``
     - reset at clocks 1 to 21 of a pass with a residual in the first cycle after it
   * - ``dfe_random``
     - 40 blocks of random spacing, phase, gear, adapt bits, data constellation code (including the unused codes), large-error bound, leakage, g_init, shift, freeze, hold, impulses, switch pulses at random indices and resets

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
     - every source, pattern and phase, the marker sequence into data with a FIFO that underruns, random gain and constellation codes; the DAC word at each strobe, symbols, pops and data active, saturation pulse count
   * - ``tlm_agc``
     - ticks, symbol strobes and residuals of random power, g and mode, settings changed between symbol pipelines; code, attenuation, beta index and shift
   * - ``tlm_stream``
     - transmit beats, pops at the symbol pace, constellation applies in and out of data mode, decisions of random levels on the grid of the slicing constellation with data flag, codes, inversion and suspect marks, receive backpressure, hard and soft resets; ready, FIFO head, drained and the events before the edge, the bits, their index and the receive beat with its marks after it
   * - ``tlm_seq``
     - a scripted far end that follows this end's phase with noise, idle, its patterns (sometimes complemented), the marker and data, flags that drop now and then, random retrain pulses and role changes, small timers, handover and settle times, beta settling a few ticks after the handover and dropping now and then, a dither that ends after a few ticks or never; the mode vector, slicer switch and index, data mode, cause and events in every cycle. It must see the tracking detector in phases 1 and 2 and a master leave its dither stage
   * - ``tlm_seq_ready``
     - the same with fewer retrain pulses, and in 3B in turn: the far end's marker held until tick 200, so the end sends its own on the ready count alone; this end ready at once and the far end sending not-ready for 110 to 210 ticks and then its marker without the ready word; the far end ready at once and this end ready after 110 to 210 ticks, the far end answering its marker. Both far-apart orders must reach data mode, the first with this end's marker after the far marker and the second with it at once
   * - ``seq_pair``
     - two sequencers joined by a bit channel into the real pattern detectors (``dv/formal/gdf_seq_pair.sv``), ready in 3B after 2 or 60 to 200 symbols each, 24 sessions; the concurrent assertions of the two-end switch bounds and the sequencer's own, and the far-apart readiness must occur in both orders
   * - ``tlm_mon``
     - receive samples, residuals and decisions of random power, large marks, g exponents and shifts, random settings and mode; averages (the canceller error power included), SNR, flags and burst outputs, snapshot requests with random unit read data, the capture sequence and the RAM read port (the SNR is not compared in the first seven cycles after reset, nor a RAM word before the first capture writes it)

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
Every test runs in well under a minute.
The harnesses also build with the project simulator's Verilator-compatible front end (``SIM`` in the Makefile), which counts no coverage.
