gdf_tx
======

The transmitter turns one beat of the transmit stream into one symbol, scrambles and maps it onto the level grid, and shapes the symbols with a 4x interpolating filter into the 14-bit DAC word.
It also sends the in-band patterns of the activation, the switch marker, silence and idle, and it writes every mapped symbol to the echo canceller's history.
Everything is paced by the front end's DAC strobes, four a symbol, so a silent phase still counts symbols and the transmit index runs on without a gap.

.. code-block:: text

   beat --> source select --> scrambler + guard --> Gray map --> a[j] --> history to gdf_ec
                 ^ pattern, idle, silence                          |
                                                                   v
                          o_dac_data <-- round, saturate <-- x gain <-- polyphase 4 x 4 taps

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
     - ``common.data_const``, ``tx.gain``, ``mode.phase``, ``mode.tx_src``, ``mode.tx_pattern``
   * - i_dac_strobe
     - in
     - 1
     - the front end takes ``o_dac_data`` in this cycle
   * - o_dac_data
     - out
     - 14
     - signed DAC word, held between strobes
   * - i_txd_valid, i_txd_data
     - in
     - 1, 5
     - head of the transmit FIFO
   * - o_txd_pop
     - out
     - 1
     - requests the head beat, one-cycle pulse at every data symbol
   * - o_sym_valid, o_sym_level, o_sym_idx
     - out
     - 1, level_t, idx_t
     - one-cycle pulse for every mapped symbol, with its level and transmit index
   * - o_data_active
     - out
     - 1
     - the transmitter has switched to the data constellation and source
   * - o_tx_open
     - out
     - 1
     - the transmit direction is open, so the stream may accept beats
   * - o_sat_dac
     - out
     - 1
     - one-cycle pulse for every saturated DAC word

Symbol framing
--------------

We number the DAC strobes s = 0, 1, 2, ... from the end of reset, and a strobe's phase is s mod 4.
After every strobe of phase 2 the transmitter maps one symbol.
The j-th symbol mapped after reset (j from 0) carries transmit index j mod 256 on ``o_sym_idx``.
The shape h is ``SHAPE_COEF``, a root raised cosine of roll-off 0.5 in 16 taps:

.. code-block:: text

   h[0..15] = 9, -6, -29, -36, 0, 83, 185, 255, 255, 185, 83, 0, -36, -29, -6, 9

* ``o_sym_valid`` pulses four clocks after the phase-2 strobe (strobe in cycle t, pulse in cycle t + 4).
  Strobes are at least five clocks apart, so the pulse always comes before the next strobe.
* Symbol j is carried by strobes 4j + 4 to 4j + 19, tap h[i] on strobe 4j + 4 + i.
* Counted from ``o_sym_valid``, the first strobe after the pulse is strobe 4j + 3.
  Tap h[i] therefore goes out on the (i + 2)-th strobe after ``o_sym_valid``: h[0] on the 2nd, the centre taps h[7] and h[8] on the 9th and 10th, and h[15] on the 17th.
  The pulse's centre lies between h[7] and h[8], 9.5 strobes (2.375 symbols) after ``o_sym_valid``.

This timing does not depend on the rate or on the spacing of the strobes, as long as they are at least five clocks apart.

Sources
-------

The source of each symbol is chosen when it is mapped, from ``i_mode`` as it stands one clock after the phase-2 strobe, and from the transmitter's own switch state (below).

.. list-table::
   :header-rows: 1

   * - source
     - constellation
     - input bits
     - scrambler
     - pop
   * - ``TXSRC_SILENT``
     - none, level 0
     - none
     - holds
     - no
   * - ``TXSRC_IDLE``
     - 2-PAM
     - 1
     - runs
     - no
   * - ``TXSRC_PATTERN``, not the marker
     - 2-PAM
     - next pattern bit
     - runs
     - no
   * - ``TXSRC_PATTERN`` with ``PAT_MARKER``
     - 2-PAM
     - starts the switch sequence (below)
     - runs
     - no
   * - ``TXSRC_DATA`` before the switch
     - 2-PAM
     - 1 (idle)
     - runs
     - no
   * - switched (``o_data_active``)
     - data constellation
     - beat bits 0 to b - 1, or all ones on underrun
     - runs
     - if ``i_txd_valid``

* ``o_txd_pop`` is high for one cycle, one clock after the phase-2 strobe, for every switched symbol.
  No other symbol takes a beat, so beats leave the FIFO only while the transmit direction is open.
  The beat is taken in the same cycle if ``i_txd_valid`` is high.
  With ``i_txd_valid`` low the symbol is idle (underrun), and gdf_stream counts the pop as an underrun.
* Upper beat bits beyond the constellation's b bits are ignored.
* A silent symbol still gives ``o_sym_valid`` with level 0 and its own index, so the echo canceller's history stays continuous.

Patterns
~~~~~~~~

The pattern words are ``PAT_WORD_NOT_READY`` (0x52E6), ``PAT_WORD_READY`` (0x269E) and ``PAT_WORD_ECHO_CONV`` (0xA6A3), 16 bits each, sent most significant bit first, one bit a 2-PAM symbol, as the scrambler's input.
A position counter p (0 to 15) picks bit 15 - p of the word.

* The transmitter keeps the selection (``tx_src``, ``tx_pattern``) of the previous mapped symbol.
  When a pattern symbol's selection differs from it, or after reset, the symbol sends bit 15 and p becomes 1.
  Otherwise it sends bit 15 - p and p advances modulo 16.
* The selection is recorded for every mapped symbol, whatever its source, so any other symbol in between restarts the word at bit 15.

Switch to data
~~~~~~~~~~~~~~

The switch runs only in the phases that can lead to data mode (``PHASE_3A``, ``PHASE_3B`` and ``PHASE_4``, the switch phases) and only while the source is the marker pattern or data (``TXSRC_PATTERN`` with ``PAT_MARKER``, or ``TXSRC_DATA``).

1. A symbol mapped with ``TXSRC_PATTERN`` and ``PAT_MARKER`` in a switch phase starts the sequence.
   Outside the switch phases that selection sends idle.
2. The 32 symbols m to m + 31 send ``MARKER_WORD`` (0x20699FB5) bits 31 down to 0, where m is the index of the first.
3. The next ``DATA_SWITCH_GAP`` (8) symbols, m + 32 to m + 39, send idle 2-PAM (input bit 1).
4. From symbol m + 40 the transmitter is switched.
   It sends the data source in the data constellation, and ``o_data_active`` rises in the cycle of that symbol's ``o_sym_valid``.

``o_tx_open`` is high from the cycle after symbol m + 39 is mapped while the transmitter stays switched, and it falls in the first cycle in which ``i_mode`` leaves the switch phases or the marker and data sources, before the next symbol is mapped.
So it covers the pop of every switched symbol, and the stream can queue a beat for symbol m + 40.

Once started, the sequence runs on whether the source is the marker or data, so the sequencer can move ``tx_src`` from the marker to ``TXSRC_DATA`` when it sees ``o_data_active``.
The first symbol mapped outside the switch phases, or with any other source, ends it (a retrain goes through ``PHASE_QUIET``, so it always ends it).
That symbol already follows the ordinary source rules, and ``o_data_active`` falls in the cycle of its ``o_sym_valid``.
So ``o_data_active`` always describes the symbol on ``o_sym_level``.

The data constellation is read from ``cfg.common.data_const`` when the last gap symbol (m + 39) is mapped and held until the switch ends.
A constellation apply in data mode therefore leaves the queued beats at their own width while the stream drains them.
Codes 5 to 7 are taken as PAM-32.

Scrambler and lock-up guard
---------------------------

The scrambler is self-synchronizing on ``SCR_TAPS`` (x^23 + x^21 + x^16 + x^8 + x^5 + x^2 + 1).
It keeps the last 23 scrambled bits h[1] to h[23] (h[1] is the previous bit), a run counter r (0 to 24) and the previous scrambled bit q.
All three are 0 after reset.
The bits of a symbol go through it in time order, beat bit 0 first and bit b - 1 last.

For each input bit d:

* the guard fires when r equals ``SCR_GUARD_RUN`` (24),
* the scrambled bit is s = d xor g xor h[2] xor h[5] xor h[8] xor h[16] xor h[21] xor h[23], where g is 1 when the guard fires,
* r becomes 1 when the guard fires or s differs from q, otherwise r + 1,
* q becomes s and s shifts into h[1].

In words, the transmitter inverts the input bit that follows 24 equal scrambled bits, and that bit starts a new count.
The feedback of a run of equal bits is 0 (six equal taps), so a stuck all-ones or all-zeros state is broken by the inverted bit.
The receive descrambler sees the same 24 line bits, keeps the same counter on the received bits and inverts the bit back.

Silent symbols send no bits, so the scrambler, r and q hold through silence.

Gray map
--------

The b scrambled bits of a symbol form the word w, with the first bit in time at w[0].
The grid index i is the Gray decode of w (i[b-1] = w[b-1], i[n] = i[n+1] xor w[n]), so w = i xor (i >> 1).
The level is (2i + 1 - 2^b) * 2^(5-b).

.. list-table::
   :header-rows: 1

   * - constellation
     - b
     - levels (i = 0 up)
   * - 2-PAM
     - 1
     - -16, +16
   * - PAM-4
     - 2
     - -24, -8, 8, 24
   * - PAM-8
     - 3
     - -28 to 28 in steps of 8
   * - PAM-16
     - 4
     - -30 to 30 in steps of 4
   * - PAM-32
     - 5
     - -31 to 31 in steps of 2

2-PAM bit 1 is +16.

Shaping filter and DAC word
---------------------------

The 16 taps of ``SHAPE_COEF`` form four polyphase branches of four taps.
The word on strobe s = 4k + p (p = s mod 4) is

.. code-block:: text

   S[s]    = h[p] a[k-1] + h[p+4] a[k-2] + h[p+8] a[k-3] + h[p+12] a[k-4]
   w[s]    = floor((S[s] * G + 64) / 128)
   DAC[s]  = clamp(w[s], -8192, 8191)

where a[j] is the level of symbol j (0 for j < 0) and G is ``cfg.tx.gain`` (unsigned Q1.7, 0 to 255/128).

* S needs 15 bits signed (at most 31 * 303 = 9393), and S * G needs 23 bits. Nothing is dropped before the rounding.
* The rounding is half up (toward plus infinity at exactly one half).
* The clamp is the only saturation point.
  ``o_sat_dac`` is high for one cycle, the first in which the clamped word stands on ``o_dac_data``.
  For the word computed after the strobe in cycle t that is cycle t + 4 (see the pipeline below), at least one cycle before the strobe that takes the word.
* At G = 1.0 a PAM-32 signal can reach 9393 and saturates, a 2-PAM signal peaks at 4848. The gain is set with that headroom in mind.

Pipeline
~~~~~~~~

The word for strobe s + 1 is computed after strobe s.
With strobe s in cycle t, the branch coefficients are selected at the end of t, the products and their sum are registered at the end of t + 1, the gain product at the end of t + 2, and the rounded, clamped word is loaded into ``o_dac_data`` at the end of t + 3.
The next strobe comes at t + 5 at the earliest, so the word is stable one clock before it is taken.
The gain product uses ``cfg.tx.gain`` as it stood in cycle t + 1.

The filter keeps its own copy of the last four levels.
It shifts in the newest mapped symbol when it starts the word of phase 0, which is after a phase-3 strobe, so the history write and the filter read never meet.

The word on strobes 0 to 3 after reset is 0, and so is ``o_dac_data`` from the second reset cycle on.

Settings
--------

* ``gain`` = 111 (0.867) is the largest gain at which no constellation can saturate the DAC (9393 * 111 / 128 = 8145).
  The RMS word of PAM-32 is then about 3,700 and of 2-PAM about 3,200.
* A larger gain buys signal power at the cost of counted clipping on the rare PAM-32 peaks.

Reset
-----

The transmitter has one reset, ``i_rst_n`` (the datapath reset, hard or soft).
It clears the strobe counter, the symbol index, the filter history, the scrambler, the pattern position, the switch state and ``o_dac_data``.
During reset ``o_txd_pop`` and ``o_sym_valid`` are low and strobes are ignored.
The first strobe after reset is strobe 0 and takes the word 0.
The first symbol after reset is mapped after strobe 2 and has index 0.

Assertions
----------

* ``o_dac_data`` is loaded and stable at every strobe (a ready flag set when the word is loaded and cleared by the strobe).
* DAC strobes are at least five clocks apart.
* ``o_txd_pop`` at most once between two phase-2 strobes.
* ``o_sym_valid`` exactly once every four strobes, with ``o_sym_idx`` one above the previous index.
* Every mapped level lies on the grid of its constellation, and silent symbols are 0.
