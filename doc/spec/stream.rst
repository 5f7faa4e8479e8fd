gdf_stream
==========

gdf_stream joins the two AXI4-Stream ports to the line.
On the transmit side it queues beats for gdf_tx.
On the receive side it turns decisions back into bits, descrambles them, hands them to gdf_seq, delays them so the monitor's suspect mark can catch up, and queues them for the receive port.
The unit has two resets: ``i_rst_n`` (hard) and ``i_dp_rst_n`` (hard or soft).
Only the receive output register runs on ``i_rst_n``, and everything else runs on ``i_dp_rst_n``.

A beat carries one symbol's bits in the low bits of ``tdata``.
The number of bits is the constellation code plus one (1 for 2-PAM, 5 for PAM-32).
Bit 0 is the first bit of the symbol in time, for the scrambler as well as for the port.
On the receive port the unused upper bits of ``tdata`` are zero.
On the transmit port the upper bits are stored with the beat, and gdf_tx uses only the low bits of its own constellation.

Open directions
---------------

Each direction of a port opens and closes on its own, and every unit uses the same definition.

* The transmit direction is open while gdf_tx is switched to data (``i_tx_open``, driven by gdf_tx).
  It opens after gdf_tx has mapped the last gap symbol of its switch sequence, so the first symbol sent while it is open is the symbol after the own marker and gap (symbol m + 40 in the transmitter specification).
  It closes when the mode vector leaves the switch phases or the marker and data sources, which every retrain does, and at a soft or hard reset.
* The receive direction is open for every decision that the slicer made in the data constellation (``i_dec_data_const``).
  It opens at the decision of the symbol after the far end's marker and gap, which is the far end's symbol m + 40, and closes at the first decision taken outside ``PHASE_3B`` and ``PHASE_4`` (a retrain) and at a soft or hard reset.

Data mode (``i_data_mode``, both directions open in gdf_seq's view) stays the status bit, the interrupt and ``o_link_up``.
The stream uses it only to choose between a drain and a flush at a constellation apply.

Beats of a session
~~~~~~~~~~~~~~~~~~

For one direction, from the transmit port of end A to the receive port of end B, these rules give every beat that arrives.
A transmit opening of A and the receive opening of B that began on A's marker form a session of that direction.

1. A's transmit port accepts beats only while A's transmit direction is open.
   gdf_tx sends one FIFO beat on every data symbol, in the order of acceptance.
   A data symbol that finds the FIFO empty sends an idle beat (all b bits one) and counts an underrun.
2. B's receive port gives one beat for every decision of an open receive direction, in decision order, and nothing for other decisions.
   The first beat of each receive opening carries ``tuser[1]``.
3. B's receive direction opens exactly at A's first data symbol.
   So within one session B delivers A's data symbols in order from the first on: every beat that A accepted, none missing or repeated, with an idle beat wherever A underran.
4. Beats are lost only at the end of a session, and only in these cases:

   * A's data symbols that reach B after B's receive direction has closed (B retrained or was reset first) are lost.
     They are the last beats that A sent before its own transmit direction closed.
   * A soft or hard reset of B discards the beats in B's delay line and receive FIFO, and a hard reset also the offered beat.
   * A soft or hard reset of A discards A's transmit FIFO, and a constellation apply drains or flushes it (below).
   * A beat that finds B's receive FIFO full is dropped, counted and flagged (``o_rx_overflow_evt``).

5. Beats still queued when A's transmit direction closes by a retrain stay queued.
   They are the first beats sent in A's next transmit opening.
6. After A's transmit direction closes, B keeps giving a beat for every decision until its own receive direction closes.
   These beats are decoded from a silent line, and every one of them carries ``tuser[0]``.
   The monitor's silence detector rises within 64 decisions of the first decision whose symbol A did not send (Monitor specification, silence detector), and the OR over S(k) to S(k + 64) below then marks every beat from that decision on, together with up to 64 of the last beats that A did send.
   If B's receive direction closes first, the close marks the beats still in the delay line.

A decision error makes a beat wrong without adding or removing one.
A transmit opening whose marker B does not find opens no receive direction at B, so its beats are lost until both ends retrain on their phase timers.

Transmit path
-------------

The transmit FIFO is a flop FIFO of 16 beats of 5 bits (``tdata[4:0]``).

.. list-table::
   :header-rows: 1

   * - signal
     - rule
   * - ``o_tx_tready``
     - ``i_dp_rst_n`` and ``i_tx_open`` high, FIFO not full, no drain and no flush pending
   * - ``o_txd_valid``
     - ``i_dp_rst_n`` high, FIFO not empty, no flush pending
   * - ``o_txd_data``
     - oldest beat in the FIFO
   * - ``i_txd_pop``
     - gdf_tx takes ``o_txd_data`` at its data symbol, one pop a symbol
   * - ``o_tx_underrun_evt``
     - one-cycle pulse for a pop while ``o_txd_valid`` is low and ``i_tx_open`` is high
   * - ``o_tx_drained``
     - drain pending and FIFO empty (a level)
   * - ``o_tx_flush_drop_evt``
     - one-cycle pulse for each beat discarded by a flush

While the transmit direction is closed ``o_tx_tready`` is low and the FIFO keeps its beats.
gdf_tx pops only while the direction is open, so a pop that finds the FIFO empty is always an underrun.
A pop while ``o_txd_valid`` is low removes nothing, and gdf_tx then sends scrambled idle.

Constellation apply
~~~~~~~~~~~~~~~~~~~

Beats already queued were written for the old constellation, so an apply (``i_const_apply``) must never send them at the new width.

* In data mode (``i_data_mode`` high in the apply cycle) a drain starts.
  ``o_tx_tready`` goes low from the next cycle, and the queued beats keep going to gdf_tx at one a symbol.
  When the FIFO is empty, ``o_tx_drained`` goes high and stays high until the drain ends.
  gdf_seq retrains after it, and gdf_tx keeps its old constellation until then.
  The drain ends in the first cycle in which ``i_data_mode`` is low.
  If beats are still queued in that cycle (a retrain for another cause cut the drain short), a flush of them starts in the next cycle.
* Outside data mode a flush starts if the FIFO holds a beat.
  The flush discards one beat a cycle from the head, pulsing ``o_tx_flush_drop_evt`` for each.
  It ends in the cycle that discards the last beat, so ``o_tx_tready`` can rise in the next one.
  A pop by gdf_tx in a flush cycle is served by neither (``o_txd_valid`` is low, and an open direction counts an underrun), and no beat is discarded in that cycle.
* An apply during a drain or a flush changes nothing.

Receive path
------------

Every decision (``i_dec_valid``) goes through the following steps, in every phase.

1. Invert.
   The level L is ``i_dec_level``, negated when ``i_mode.rx_invert`` is high.
   Negation is exact because no constellation uses level -32.
2. Demap.
   The width b is 1 while ``i_dec_data_const`` is low, otherwise ``i_data_const`` + 1, with codes 5 to 7 taken as PAM-32. At the top ``i_data_const`` is the constellation gdf_dfe sliced the decision on, not the configuration field, so an apply in data mode leaves received beats at their own width.
   The grid index is i = (L + 32 - 2^(5-b)) >> (6-b), taken over b bits, and the bits are its Gray code g = i xor (i >> 1).
   This is the inverse of the transmitter's map, so 2-PAM +16 is bit 1 and -16 is bit 0.
3. Descramble.
   The bits g[0] to g[b-1] go through the descrambler in that order (below).
4. ``o_rx_bits``, ``o_rx_bits_idx`` (= ``i_dec_idx``) and ``o_rx_bits_valid`` are driven to gdf_seq two cycles after ``i_dec_valid``.
   Bits above b are zero.

Descrambler
~~~~~~~~~~~

The descrambler is the self-synchronizing inverse of the transmitter's scrambler on SCR_TAPS (delays 2, 5, 8, 16, 21 and 23), with the mirror of the transmitter's lock-up guard.
It keeps the last 23 received scrambled bits h (h[1] is the previous bit), a run counter r and the previous bit p.
For each received scrambled bit s:

* the guard fires when r equals SCR_GUARD_RUN (24),
* the output is d = s xor h[2] xor h[5] xor h[8] xor h[16] xor h[21] xor h[23], inverted when the guard fires,
* r becomes 1 when the guard fires or s differs from p, otherwise r + 1 (it cannot pass 24),
* p becomes s and s is shifted into h.

Reset clears h, r and p.
A line stuck at one value therefore gives 24 bits of the descrambled stream and then one inverted bit, matching a transmitter that inverts the input bit that would extend a run of 24 equal scrambled bits.

Delay and suspect mark
~~~~~~~~~~~~~~~~~~~~~~

The burst detector decides a burst only after its window is full, so every beat waits in a delay line for BURST_WINDOW_MAX (64) decisions.
The monitor takes a ``burst_window`` above BURST_WINDOW_MAX as BURST_WINDOW_MAX, so the delay covers every window that can be programmed.
The delay does not follow ``cfg.mon.burst_window``, so changing the window never loses or repeats a beat.

The delay line has 64 slots.
Each decision k writes its slot three cycles after its ``i_dec_valid``, and in that cycle the slot's previous content, the beat of decision k - 64, leaves.
In that write cycle the unit samples ``i_suspect`` as S(k).
O(k) is ``i_dec_data_const`` of decision k, taken with its ``i_dec_valid``.

* Decision k forms a beat only if O(k) is high (the receive direction is open).
  Other decisions fill their slot with no beat.
* ``tuser[0]`` (suspect) of the beat of k is the OR of S(k) to S(k + 64), where S(j) is taken as high for a decision j with O(j) low.
  So every beat still in the line when the receive direction closes leaves marked, because the silence detector may not have risen before a close for another cause.
  gdf_mon drives ``o_suspect`` so that S(k) includes the burst state after decision k.
  A burst that the detector finds at decision k had its first large error at decision k - 63 or later, so the mark covers it.
  A full-scale ADC word raises ``o_suspect`` from the next cycle for the next 40 decisions (Monitor specification, section ADC overload), so every decision that used the clipped sample leaves marked.
* ``tuser[1]`` (first) is set on the first beat formed after a decision with O low, or after a reset.
  If that beat is dropped for overflow, the mark moves to the next beat that enters the receive FIFO.

The delay line advances on decisions only, and decisions continue in every phase, so beats formed at the end of a receive opening leave 64 decisions later, after the retrain.
A soft reset empties it.

Receive FIFO and output register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A leaving beat is written to the receive FIFO, a flop FIFO of 32 entries of 7 bits (5 data bits and the two tuser bits).
If the FIFO is full the beat is dropped and ``o_rx_overflow_evt`` pulses in that cycle.
A read from the FIFO in the same cycle does not make room for it.
The line never waits.

The output register holds ``o_rx_tvalid``, ``o_rx_tdata`` and ``o_rx_tuser``.
It loads the FIFO head when it is empty or when its beat is taken (``o_rx_tvalid`` and ``i_rx_tready``), so the port can pass one beat a cycle.
An offered beat stays valid and unchanged until it is taken.
Only ``i_rst_n`` clears the output register, so a retrain or a soft reset never withdraws an offered beat, while the FIFO behind it is emptied by the soft reset.

Resets
------

.. list-table::
   :header-rows: 1

   * - reset
     - effect
   * - hard (``i_rst_n`` low)
     - everything cleared, ``o_tx_tready`` and ``o_rx_tvalid`` low
   * - soft (``i_dp_rst_n`` low, ``i_rst_n`` high)
     - both FIFOs, the delay line, the descrambler, the drain and flush state and the first mark cleared, ``o_tx_tready`` and ``o_txd_valid`` low, the offered receive beat kept
   * - after either
     - the first receive beat carries the first mark, and ``o_tx_tready`` stays low until the transmit direction opens

Both resets also reset gdf_tx and gdf_dfe, so both directions are closed in the first cycle after a reset ends.
The transmit port accepts nothing in that cycle, and the output register can take a beat only once one has come through the delay line.

Events and assertions
---------------------

The unit has no saturation point.
Its events are ``o_tx_underrun_evt``, ``o_rx_overflow_evt`` and ``o_tx_flush_drop_evt``, one pulse a beat, which gdf_regs counts.

The FIFOs carry sequence tags in simulation: every pushed beat gets the push count, and every popped beat must carry the pop count, so a lost, repeated or reordered beat fails at once.
Both ports have the AXI4-Stream rules as concurrent assertions (valid held until ready, data stable while held), and no transfer happens while the logic behind a port is in reset.
The transmit port accepts only while ``i_tx_open`` is high, and the receive path forms a beat only from a decision with ``i_dec_data_const`` high.
The FIFO occupancy rules are also written as clocked one-expression properties for the formal proof.
