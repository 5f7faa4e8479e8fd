Block specification
===================

Gostyn-DFE is one end of a full-duplex, echo-cancelled, single-pair baseband PAM link.
The role (master or slave) is a register field, so the same block serves both ends.
Everything runs on one clock, ``i_clk`` at 96 MHz, with one synchronous active-low reset.
The unit sections that follow give every word length, rounding mode and saturation point.
This section gives what the units share.

Units
-----

.. code-block:: text

   APB4 --> gdf_regs --> cfg, commands           status, events <-- every unit
                          gdf_seq --> mode vector to every unit
   AXIS tx --> gdf_stream --> gdf_tx (scramble, map, 4x shape) --> DAC
                                 | transmit symbols
   ADC --> gdf_rxfe --> gdf_ec --> gdf_dfe --> decisions --> gdf_stream --> AXIS rx
             ^ PGA      ^ realign    | e, g, c[-1], x
           gdf_agc      gdf_tloop <-- gdf_ted           gdf_mon (MSE, SNR, LOS, burst, snapshot)

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - gdf_tx
     - scrambler, Gray mapper, in-band patterns, 4x shaping filter, transmit gain, 14-bit DAC word
   * - gdf_rxfe
     - 12-bit ADC input, PGA gain undo, DC removal, decimating matched filter, ADC power
   * - gdf_agc
     - PGA code, equalizer input normalization, attenuation estimate and beta table index
   * - gdf_ec
     - 240-tap symbol-rate echo canceller with sign-data LMS and realign
   * - gdf_dfe
     - 24-tap cursor-normalized FFE, scalar gain, 96-tap FBF, slicer, sign-error LMS
   * - gdf_ted
     - Mueller and Mueller and equalizer-based timing error detectors, handover, beta ramp
   * - gdf_tloop
     - PI loop filter, NCO, phase-step requests, UI wraps
   * - gdf_seq
     - four-phase activation, timers, retrain, mode vector
   * - gdf_stream
     - AXI4-Stream ports, FIFOs, demapper and descrambler
   * - gdf_mon
     - MSE, SNR, residual echo, loss of signal, burst detector, coefficient snapshot
   * - gdf_regs
     - APB4 register file, shadowed rate and constellation, counters, interrupts

Every unit's ``i_cfg`` is wired to the ``o_cfg`` of gdf_regs, so a unit sees a register write in the cycle in which it reaches ``o_cfg``.

Symbol rates
------------

Each rate step has a whole number of clocks per symbol (N), divisible by four.
The front end delivers four ADC strobes and takes four DAC words a symbol.

.. list-table::
   :header-rows: 1

   * - step
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - MBd
     - 4.0
     - 3.0
     - 2.4
     - 2.0
     - 1.5
     - 1.0
     - 0.75
     - 0.5
   * - N (clocks)
     - 24
     - 32
     - 40
     - 48
     - 64
     - 96
     - 128
     - 192

Strobes reach ``i_clk`` quantized to one clock, the crystals of the two ends differ by up to 100 ppm, and a phase step moves the strobes by N/128 clocks.
The shortest spacing of receive symbols is therefore ceil(N(1 - 1e-4) - N/128 - 1) clocks, which is N - 1 up to N = 96 and N - 2 above.
Every symbol-rate unit accepts a new symbol at that spacing, at every rate, indefinitely.

Level grid
----------

Every constellation sits on one integer grid.
PAM-M level i (0 to M - 1) is (2i - M + 1) * 32 / M, so 2-PAM is +-16 and PAM-32 is +-1 to +-31.
Every transmitted or decided symbol is a 6-bit signed integer (``level_t``), and a product of a coefficient with a symbol is a few shifts and adds.
The mean power of PAM-4 to PAM-32 stays within 0.3 dB across the set, so no coefficient is rescaled at the switch from 2-PAM to data.

.. list-table::
   :header-rows: 1

   * - constellation code
     - 0
     - 1
     - 2
     - 3
     - 4
   * - constellation
     - 2-PAM
     - PAM-4
     - PAM-8
     - PAM-16
     - PAM-32
   * - bits a symbol
     - 1
     - 2
     - 3
     - 4
     - 5

Number formats
--------------

Qm.n below means a two's complement word with m integer bits including the sign and n fractional bits, unless it says unsigned.

.. list-table::
   :header-rows: 1

   * - quantity
     - width
     - format
     - where
   * - ADC sample
     - 12
     - integer
     - front end to gdf_rxfe
   * - DAC word
     - 14
     - integer, +-8192 is full scale
     - gdf_tx to front end
   * - symbol level
     - 6
     - integer on the level grid
     - gdf_tx, decisions
   * - line-referred sample, residual
     - 20
     - 1 LSB is 2^-8 ADC LSB at PGA code 0
     - gdf_rxfe, gdf_ec
   * - equalizer input x and FFE output u
     - 16
     - integer
     - gdf_dfe
   * - FFE coefficient c
     - 16
     - Q2.14, cursor fixed at 1.0
     - gdf_dfe, gdf_ted
   * - gain g
     - 16
     - unsigned Q4.12
     - gdf_dfe, gdf_agc
   * - equalizer output z, error e
     - 16
     - Q7.9 level units
     - gdf_dfe
   * - FBF coefficient b
     - 16
     - z LSB per level unit
     - gdf_dfe
   * - beta and effective beta
     - 16
     - Q2.14, as c
     - gdf_ted
   * - timing error
     - 16
     - integer
     - gdf_ted to gdf_tloop

Symbol indices
--------------

gdf_rxfe numbers receive symbols with an 8-bit index that counts from reset and wraps.
gdf_tx numbers transmit symbols the same way.
Every LMS update carries the index of its error and of its regressor, and an assertion checks that they match.
The decision of receive index k is the one whose cursor sample is the residual of index k.
Because the cursor is the oldest FFE tap, that decision is made when residual k + 23 enters the FFE.

Mode vector
-----------

gdf_seq drives ``mode_t`` to every unit.
It changes only in the cycle of a receive symbol tick (``o_rx_valid`` of gdf_rxfe), so every unit sees one mode for the whole of each receive symbol.
Units that are not symbol-aligned to the receiver (the transmitter) take a mode change at their next own symbol boundary.

Open directions
---------------

Each direction of the link opens on its own, and every unit uses this one definition.

* The transmit direction is open while gdf_tx is switched to data (its ``o_tx_open``), from the symbol after the own marker and gap.
* The receive direction is open for every decision that gdf_dfe slices in the data constellation (its ``o_dec_data_const``), from the symbol after the far end's marker and gap.
* Both close at a retrain, a soft reset and a hard reset.

The stream takes transmit beats and gives receive beats only while their direction is open, the first-beat tuser bit marks the first beat of each receive opening, and underruns count only while the transmit direction is open.
Data mode is the state in which both directions are open, and it drives ``STATUS.DATA_MODE``, its interrupt and ``o_link_up``.
The stream section of this specification gives the rule of which beats of a session arrive.

Saturation points
-----------------

Every saturation point saturates to the most positive or most negative value of its word and pulses its own event.
gdf_regs counts each event in its own counter.

.. list-table::
   :header-rows: 1

   * - event
     - point
   * - SAT_TX_DAC
     - DAC word
   * - SAT_RX_UNDO
     - PGA gain undo
   * - SAT_RX_DC
     - DC removal output
   * - SAT_RX_MF
     - matched filter output
   * - SAT_EC_COEF
     - echo canceller coefficient
   * - SAT_EC_RESID
     - residual
   * - SAT_EC_ERR_CLIP
     - echo canceller error clip
   * - SAT_DFE_X
     - equalizer input normalization
   * - SAT_DFE_U
     - FFE output
   * - SAT_DFE_Z
     - equalizer output
   * - SAT_DFE_ERR
     - slicer error
   * - SAT_FFE_COEF
     - FFE coefficient
   * - SAT_FBF_COEF
     - FBF coefficient
   * - SAT_DFE_G
     - gain g
   * - SAT_TED
     - timing error
   * - SAT_TLOOP_INT
     - loop integrator
   * - SAT_TLOOP_OUT
     - loop filter output
   * - SAT_MON
     - monitor averages
   * - SAT_EC_STEP
     - echo canceller step tap

Resets
------

``i_rst_n`` is the hard reset.
It resets every flop that holds control state, and the register file keeps ``o_pready`` low while it is asserted.
The soft reset is a register bit that pulses a datapath reset for a few cycles.
It resets the datapath, the sequencer and the stream FIFOs and keeps the configuration and the counters.
Both resets leave the sequencer in the quiet state, so the far end always sees loss of signal.
The receive stream's output register is cleared only by the hard reset, so an offered beat is never withdrawn by a soft reset.
