Interface
=========

This is what is seen at the ports of ``gdf_top`` and in its registers.
Every port is synchronous to ``i_clk`` (96 MHz), sampled and driven on its rising edge.
There is no clock crossing inside the block, so the integrator brings the front end's strobes and the bus into the ``i_clk`` domain.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - i_clk
     - in
     - 1
     - core clock, 96 MHz
   * - i_rst_n
     - in
     - 1
     - synchronous active-low hard reset, deasserted synchronously by the integrator
   * - i_psel, i_penable, i_pwrite
     - in
     - 1
     - APB4 control
   * - i_paddr
     - in
     - 13
     - APB4 byte address, word aligned
   * - i_pwdata, i_pstrb, i_pprot
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection (ignored)
   * - o_prdata, o_pready, o_pslverr
     - out
     - 32, 1, 1
     - APB4 read data, ready, error
   * - o_irq
     - out
     - 1
     - level interrupt, high while any enabled interrupt status bit is set
   * - i_tx_tvalid, o_tx_tready, i_tx_tdata
     - in, out, in
     - 1, 1, 8
     - AXI4-Stream transmit data, one symbol's bits a beat in the low bits
   * - o_rx_tvalid, i_rx_tready, o_rx_tdata, o_rx_tuser
     - out, in, out, out
     - 1, 1, 8, 2
     - AXI4-Stream receive data, one symbol's bits a beat, tuser flags
   * - i_adc_valid, i_adc_data
     - in
     - 1, 12
     - ADC sample strobe, four a symbol, and the signed sample
   * - i_dac_strobe
     - in
     - 1
     - the front end takes ``o_dac_data`` in this cycle, four a symbol
   * - o_dac_data
     - out
     - 14
     - signed DAC word
   * - o_tx_loop_timed
     - out
     - 1
     - the front end clocks the DAC from the rotated receive clock (slave) instead of the crystal
   * - o_afe_rate
     - out
     - 3
     - rate step for the front end's synthesizer
   * - o_pga_code
     - out
     - 6
     - PGA gain code
   * - o_phase_req, o_phase_dir
     - out
     - 1, 1
     - request one phase step of 1/128 UI, direction (1 moves the sampling instant later)
   * - i_phase_ack
     - in
     - 1
     - one-cycle acknowledge of a phase step
   * - o_link_up
     - out
     - 1
     - data mode, both directions switched to the data constellation

Front end
---------

The analog front end, the hybrid and the loop sit outside the block.
The block expects the following of them.

* ADC strobes come four a symbol from the rotated receive clock, each a one-cycle ``i_adc_valid`` with its sample.
  The decimator frames receive symbols by counting strobes modulo four from reset.
* DAC strobes come four a symbol, from the crystal in the master and from the rotated receive clock in the slave (``o_tx_loop_timed`` high).
  The block holds the next word on ``o_dac_data`` before each strobe.
* Symbols on both strobe streams are at least ceil(N(1 - 1e-4) - N/128 - 1) clocks apart.
  Strobes are at least floor(N(1 - 1e-4)/4 - N/128) clocks apart (5 at N = 24), because one phase step can fall between two of them.
* A new ``o_pga_code`` applies from the eighth ADC sample after the cycle in which it changed (PGA_LATENCY).
  The gain is 0.75 dB a code, from 0 dB at code 0 to 47.25 dB at code 63.
* ``o_phase_req`` is held with a stable ``o_phase_dir`` until a one-cycle ``i_phase_ack``.
  At most one request is outstanding, and at most one step is requested a receive symbol.
  The step moves every later ADC strobe, and every later DAC strobe when loop-timed, by 1/128 UI.
  The rotator is continuous, so a step never adds or drops a strobe.
* The front end changes its rate only while the block sends nothing.
  ``o_afe_rate`` follows the active rate only after eight receive symbols of the quiet state, when the shaping filter has stopped ringing.

Full scale is +-1.0 V at the line for the DAC (+-8192) and +-1.0 V at the PGA input times the PGA gain for the ADC (+-2048).

Resets
------

.. list-table::
   :header-rows: 1

   * - event
     - what is reset
     - what is kept
   * - hard reset (``i_rst_n`` low)
     - everything, then the quiet state
     - nothing
   * - soft reset (register bit)
     - datapath, sequencer, stream FIFOs, then the quiet state
     - configuration, counters, interrupt status, the offered receive beat

No port accepts a transfer while the logic behind it is in reset.
While ``i_rst_n`` is low, ``o_pready`` is low, ``o_tx_tready`` and ``o_rx_tvalid`` are low, and ``o_phase_req`` is low.
An ``i_phase_ack`` in a cycle with ``i_rst_n`` low is ignored.
In every cycle of a soft reset ``o_tx_tready`` and ``o_phase_req`` are low and the receive FIFO is emptied, but a beat that ``o_rx_tvalid`` already offers stays offered and unchanged until it is taken.

Streams
-------

A beat carries the bits of one symbol of the data constellation in the low bits of ``tdata`` (1 to 5 bits, bit 0 first in time), and the receive port drives the unused bits to zero.
Each direction of the link opens and closes on its own.

* The transmit port of an end is open from the symbol after its own switch marker (and the gap that follows it) until that end retrains or is reset.
  ``o_tx_tready`` is low while it is closed, and beats already accepted stay queued.
* The receive port of an end is open from the symbol after the far end's marker (and gap) until that end retrains or is reset.
  It gives one beat for every symbol received while it is open, and none otherwise.
  ``tuser[1]`` marks the first beat of each opening, and ``tuser[0]`` marks a beat decoded while loss of signal was pending, a burst was active, the margin was low, the far-end signal had dropped or the ADC had clipped.
* ``STATUS.DATA_MODE``, its interrupt and ``o_link_up`` mean that both directions of the end are open.

Which beats arrive
~~~~~~~~~~~~~~~~~~

Take the transmit port of end A and the receive port of end B.
The receive port of B opens on the symbol that carries A's first data symbol, and every data symbol of A carries the oldest queued beat, or an idle beat (all bits of the constellation one) when none is queued.
So the beats that B gives from one ``tuser[1]`` mark to the next are, in order:

1. the beats still queued at A from its previous opening, then every beat accepted while the port is open, none missing, repeated or reordered, with idle beats wherever A ran out of beats,
2. then, after A's transmit port has closed, beats decoded from the silent line, until B's receive port closes.
   Every one of these beats carries ``tuser[0]``, and so does every later beat of that receive opening, also when A starts to send again (2-PAM after its quiet state).

The first marked beat is never later than the first beat decoded from the silent line, so no unmarked beat is decoded from it.
B's silence detector rises within 64 symbols of the first symbol that A did not send, and the marks reach back 64 beats from the rise, so up to 64 of the last beats that A sent also arrive marked.
The last 64 beats of every receive opening arrive marked, unless a reset of B ends the opening, because a close of B's receive direction marks the beats still in its delay line and a reset discards them.
The detector compares the residual power over about 16 symbols with its level over about 1,000, and a drop by 12 dB marks the rest of the opening.
A far-end level that falls by 12 dB or more within a few tens of symbols is taken as silence, and if B's receive port is still open 8,192 symbols after such a drop, B raises loss of signal and retrains.

Accepted beats that never arrive are exactly these:

* beats that A sent after B's receive port had closed (B retrained or was reset before A), which are the last beats A sent before its own port closed,
* beats discarded by a soft or hard reset of A (its transmit FIFO) or of B (its receive FIFO and delay line, and with a hard reset the offered beat),
* beats flushed by a constellation apply at A (``TX_FLUSH_COUNT``),
* beats dropped because B's receive FIFO was full (``RX_OVERFLOW_COUNT``), after which the ``tuser[1]`` mark, if it was on the dropped beat, moves to the next beat,
* every beat of a transmit opening whose marker B did not find, after which both ends retrain on their phase timers.

Beats queued at A when a retrain closes its transmit port are sent first when it opens again.
Every underrun of an open transmit port counts in ``TX_UNDERRUN_COUNT``, and a closed port counts none.
A beat marked ``tuser[0]`` may be wrong, and an unmarked beat is wrong only through a decision error that the monitor did not flag.
Every beat whose symbol B decided within 40 symbols after a full-scale ADC word (-2048 or +2047) at B arrives marked, and so do up to 64 beats decided before that word, because a clipped sample can move a decision by one level with no other sign.

Registers
---------

gdf_regs is an APB4 slave on ``i_clk`` with a 13-bit byte address.
Registers are 32 bits wide and word aligned, so ``i_paddr[1:0]`` is ignored, and ``i_pprot`` is ignored.
The register file runs on the hard reset only, so a soft reset keeps every register, counter and interrupt bit.
``sw/gdf_regs.h`` gives the same map for software.

Transfers
~~~~~~~~~

Every transfer takes exactly one wait state, except a read of the snapshot window, which takes two.
The register file takes the address in the setup phase, so ``i_paddr`` must hold it through the access phase, as APB4 requires.
In the first cycle of the access phase the register file acts (it writes, or captures the read data and clears what a read clears), and for a snapshot read it does so in the second.
In the next cycle ``o_pready`` is high with ``o_prdata`` and ``o_pslverr``.
A write takes effect on ``o_cfg`` and on the command outputs from that second cycle.
While ``i_rst_n`` is low ``o_pready`` stays low, so no transfer completes in reset, and a transfer whose access phase starts in the first cycle after reset is served normally.

``o_pslverr`` is high, the transfer has no effect and ``o_prdata`` is zero when the address holds no register (an offset missing from the register list, including snapshot words 600 and up), or when a write goes to a RO or RC register.
Reads of a W1P register return zero without an error.
Writes honour ``i_pstrb``: a byte whose strobe is low keeps its bits, and its ones neither clear nor start anything.

.. list-table::
   :header-rows: 1

   * - access
     - read
     - write
   * - RW
     - the stored value
     - stores the value, reserved bits ignored
   * - RO
     - the hardware value
     - error
   * - RC
     - the count, then the counter clears
     - error
   * - W1C
     - the status
     - a 1 clears the bit
   * - W1P
     - zero
     - a 1 starts the command

Rate and constellation
~~~~~~~~~~~~~~~~~~~~~~

Writes to ``CFG_COMMON.RATE`` and ``CFG_COMMON.DATA_CONST`` go to the shadow, and a write of a constellation code above 4 stores 4.
``CTRL.APPLY`` copies both shadow fields to the active set (the ``ACTIVE`` register and ``cfg.common``), pulses ``o_apply`` for one cycle and, when the active constellation changes, ``o_const_apply`` in the same cycle.
An apply that changes nothing still pulses ``o_apply``, so it retrains.
A constellation apply made in data mode retrains only after the transmit queue has drained. ``o_tx_tready`` is low from the next cycle, the queued beats go out at the old constellation, one a symbol, and the end retrains at the first sequencer tick after the queue is empty. Beats still queued when an apply is made outside data mode, or when another cause ends data mode first, are flushed and counted in ``TX_FLUSH_COUNT``.
Reset puts the same defaults in the shadow and the active set.

Commands
~~~~~~~~

A 1 in ``CTRL`` gives a one-cycle pulse on ``o_retrain_cmd``, ``o_apply`` or ``o_snap_req``, and a 1 in ``SOFT_RESET`` holds ``o_soft_reset`` high for 4 cycles from a flop.
A write with ``SOFT_RESET`` set ignores the other bits, and every ``CTRL`` write is ignored while ``o_soft_reset`` is high, because the units they address are in reset.

Counters
~~~~~~~~

``TX_UNDERRUN_COUNT``, ``RX_OVERFLOW_COUNT``, ``TX_FLUSH_COUNT`` and the 19 ``SAT_COUNT`` registers are 16-bit counters that count one a pulse of their event, stop at 65535 and clear when read.
Events in cycles with ``i_rst_n`` low are not counted.

Interrupts
~~~~~~~~~~

Each ``IRQ_STATUS`` bit is set by a pulse of its event in ``events_t`` and cleared by writing 1.
``o_irq`` is high while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``, from the cycle after the event.
Enabling a bit that is already set raises ``o_irq`` at once.

Snapshot window
~~~~~~~~~~~~~~~

Words 0 to 599 of the coefficient snapshot are read at ``SNAP[n]`` (byte offsets 0x800 to 0x115C), in the order of the snapshot word table in the block specification.
Words 0 to 359 hold the canceller's coefficients, the equalizer's coefficients and g, and words 360 to 599 the canceller's step taps s[0] to s[239], sign-extended to 32 bits.
A canceller coefficient reads as its upper 24 bits, in 2^-8 line LSB per level unit, and a step tap as the upper 24 bits of its 32, in 2^-12 line LSB per level unit and 1/128 UI.
The RAM is read at the address of the setup phase, so a read whose setup phase falls in a capture or in a soft reset returns zero.
A snapshot is requested by ``CTRL.SNAP_REQ``, ``STATUS.SNAP_BUSY`` is high while it runs, and ``IRQ_STATUS.SNAP_DONE`` is set when it ends.

Requests on one resource
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests in one cycle
     - outcome
   * - APB write and a hardware update of one field
     - cannot meet, because no configuration field has a hardware writer, ``ACTIVE`` changes only by an apply, and RO and RC registers refuse writes
   * - W1C of an ``IRQ_STATUS`` bit and a new event of that bit
     - the bit stays set
   * - read of a counter and an increment
     - the read returns the count without the increment, and the counter restarts at 1
   * - read of a saturated counter and an increment
     - the read returns 65535, and the counter restarts at 1
   * - shadow write and apply
     - cannot meet, because both are APB writes, and an apply copies the shadow left by every earlier write
   * - snapshot read and a running capture
     - the read returns zero without an error
   * - snapshot request and a running capture
     - the request is ignored
   * - ``CTRL`` write and a running soft reset
     - the write is ignored

.. register tables begin, generated by sw/gen_regmap.py

Register list
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - access
     - content
   * - 0x000
     - ID
     - RO
     - block identification
   * - 0x004
     - CTRL
     - W1P
     - commands, a 1 starts the command and every bit reads 0
   * - 0x008
     - STATUS
     - RO
     - link state
   * - 0x00C
     - ACTIVE
     - RO
     - active rate and constellation, copied from the shadow by an apply
   * - 0x010
     - AGC
     - RO
     - gain control state
   * - 0x014
     - GAIN
     - RO
     - equalizer gain and precursor tap
   * - 0x018
     - BETA_EFF
     - RO
     - effective beta
   * - 0x01C
     - MSE
     - RO
     - slicer MSE and SNR
   * - 0x020
     - POWER
     - RO
     - echo canceller output and input power
   * - 0x024
     - FREQ
     - RO
     - loop integrator
   * - 0x028
     - PHASE
     - RO
     - sampling phase
   * - 0x02C
     - SNAP_STATUS
     - RO
     - snapshot
   * - 0x030
     - IRQ_STATUS
     - W1C
     - interrupt status, set by its event, cleared by writing 1
   * - 0x034
     - IRQ_ENABLE
     - RW
     - interrupt enable, o_irq is high while any enabled status bit is set
   * - 0x040
     - TX_UNDERRUN_COUNT
     - RC
     - transmit underruns
   * - 0x044
     - RX_OVERFLOW_COUNT
     - RC
     - receive beats dropped
   * - 0x048
     - TX_FLUSH_COUNT
     - RC
     - transmit beats flushed by a constellation apply
   * - 0x080 to 0x0C8
     - SAT_COUNT[0..18]
     - RC
     - saturation counters, one a point of the saturation point table
   * - 0x100
     - CFG_COMMON
     - RW
     - role, shadow rate and shadow constellation
   * - 0x104
     - CFG_TX
     - RW
     - transmitter
   * - 0x108
     - CFG_RXFE
     - RW
     - receive front end
   * - 0x10C
     - CFG_AGC0
     - RW
     - gain control
   * - 0x110
     - CFG_AGC1
     - RW
     - equalizer input normalization and beta index
   * - 0x1B0
     - CFG_AGC2
     - RW
     - gain steering in data mode
   * - 0x114
     - CFG_EC_MU
     - RW
     - echo canceller step shifts
   * - 0x118
     - CFG_EC_LEAK
     - RW
     - echo canceller leakage and step boost
   * - 0x11C
     - CFG_EC_CLIP
     - RW
     - echo canceller error clip and data-mode settling
   * - 0x120
     - CFG_FFE_MU
     - RW
     - FFE step shifts
   * - 0x124
     - CFG_FBF_MU
     - RW
     - FBF step shifts
   * - 0x128
     - CFG_G_MU
     - RW
     - gain step shifts
   * - 0x12C
     - CFG_DFE_LEAK
     - RW
     - equalizer leakage and data-mode settling
   * - 0x130
     - CFG_DFE
     - RW
     - equalizer gain and large-error threshold
   * - 0x134
     - CFG_TED
     - RW
     - timing error detectors
   * - 0x138
     - CFG_KP
     - RW
     - loop proportional shifts
   * - 0x13C
     - CFG_KI
     - RW
     - loop integral shifts
   * - 0x140
     - CFG_TLOOP
     - RW
     - master loop step control
   * - 0x144
     - CFG_QUIET_TIME
     - RW
     - quiet time before activation
   * - 0x148
     - CFG_P1_TIME
     - RW
     - master phase 1 length
   * - 0x14C
     - CFG_P1_LIMIT
     - RW
     - phase 1 time limit
   * - 0x150
     - CFG_P2_LIMIT
     - RW
     - phase 2 time limit
   * - 0x154
     - CFG_P3A_TIME
     - RW
     - phase 3a canceller stage length before the dither stage
   * - 0x158
     - CFG_P3B_LIMIT
     - RW
     - phase 3b and dither stage time limit
   * - 0x15C
     - CFG_AGC_TIME
     - RW
     - receive-alone gain acquisition before the equalizer adapts
   * - 0x160
     - CFG_GEAR_TIME1
     - RW
     - symbols into a phase at which gear 1 starts
   * - 0x164
     - CFG_GEAR_TIME2
     - RW
     - symbols into a phase at which gear 2 starts
   * - 0x168
     - CFG_GEAR_TIME3
     - RW
     - symbols into a phase at which gear 3 starts
   * - 0x16C
     - CFG_HANDOVER_TIME
     - RW
     - receive-alone adapt symbols before the equalizer detector
   * - 0x170
     - CFG_READY_COUNT
     - RW
     - far-end ready symbols before the marker
   * - 0x174
     - CFG_MARGIN_TIME
     - RW
     - margin below threshold this long retrains
   * - 0x178
     - CFG_MON0
     - RW
     - monitor averages and burst window
   * - 0x17C
     - CFG_MON1
     - RW
     - monitor thresholds
   * - 0x180
     - CFG_LOS
     - RW
     - loss of signal
   * - 0x184
     - CFG_BURST_LIMIT
     - RW
     - decisions of one burst that make the sequencer retrain
   * - 0x188
     - CFG_SEQ
     - RW
     - sequencer options
   * - 0x18C
     - CFG_EC_STEP
     - RW
     - echo canceller step taps
   * - 0x190
     - CFG_EC_STEP_WINDOW
     - RW
     - step-tap learning window
   * - 0x194
     - CFG_DITHER
     - RW
     - master phase dither at the end of phase 3a
   * - 0x198
     - CFG_SETTLE_TIME
     - RW
     - receive-alone tracking after the beta ramp before the stage may end
   * - 0x1C0
     - CFG_FREQ_HOLD
     - RW
     - steady frequency estimate before the handover
   * - 0x1C4
     - CFG_HANDOVER_LIMIT
     - RW
     - receive-alone adapt symbols after which the handover comes without a steady estimate
   * - 0x200 to 0x23C
     - CFG_BETA[0..15]
     - RW
     - beta table, one entry a register
   * - 0x800 to 0x115C
     - SNAP[0..599]
     - RO
     - snapshot window, zero while a capture runs

Fields
~~~~~~

Bits not listed are reserved, read as zero and ignore writes.
The configuration path names the field of ``cfg_t`` that the register drives.

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - reset
     - meaning
   * - ID
     - 15:0
     - VERSION
     - 0x100
     - register map version 1.0
   * - ID
     - 31:16
     - BLOCK
     - 0x4744
     - block code
   * - CTRL
     - 0
     - SOFT_RESET
     - 0
     - pulse the datapath reset for 4 cycles, configuration kept
   * - CTRL
     - 1
     - RETRAIN
     - 0
     - retrain
   * - CTRL
     - 2
     - APPLY
     - 0
     - copy the shadow rate and constellation to the active set and retrain, after the transmit queue has drained when the constellation changes in data mode
   * - CTRL
     - 3
     - SNAP_REQ
     - 0
     - take a coefficient snapshot
   * - STATUS
     - 2:0
     - PHASE
     - hardware
     - activation phase (0 quiet, 1, 2, 3 for 3a, 4 for 3b, 5 for 4)
   * - STATUS
     - 7:4
     - CAUSE
     - hardware
     - last retrain cause, codes as the sequencer specification gives them (9 a missed far marker)
   * - STATUS
     - 8
     - DATA_MODE
     - hardware
     - both directions in data mode
   * - STATUS
     - 9
     - TX_DATA_ACTIVE
     - hardware
     - own transmitter on the data constellation
   * - STATUS
     - 10
     - RX_DATA_ACTIVE
     - hardware
     - own slicer on the data constellation
   * - STATUS
     - 11
     - RX_INVERT
     - hardware
     - crossed pair, decisions negated
   * - STATUS
     - 12
     - ECHO_CONV
     - hardware
     - echo canceller converged
   * - STATUS
     - 13
     - MARGIN_OK
     - hardware
     - MSE below the margin threshold
   * - STATUS
     - 14
     - LOS
     - hardware
     - loss of signal
   * - STATUS
     - 15
     - BURST_ACTIVE
     - hardware
     - decision-error burst active
   * - STATUS
     - 16
     - SNAP_BUSY
     - hardware
     - snapshot capture running
   * - ACTIVE
     - 2:0
     - RATE
     - 0
     - active rate step
   * - ACTIVE
     - 6:4
     - DATA_CONST
     - 1
     - active data constellation code
   * - AGC
     - 5:0
     - PGA_CODE
     - hardware
     - PGA gain code
   * - AGC
     - 11:8
     - NORM_SHIFT
     - hardware
     - equalizer input normalization shift
   * - AGC
     - 15:12
     - BETA_INDEX
     - hardware
     - beta table index
   * - AGC
     - 23:16
     - ATTEN
     - hardware
     - loop attenuation estimate, 0.5 dB units
   * - GAIN
     - 15:0
     - G
     - hardware
     - g of the newest decision, 0 from a reset until the first decision, unsigned Q4.12
   * - GAIN
     - 31:16
     - CM1
     - hardware
     - c[-1] of the newest decision, 0 from a reset until the first decision, Q2.14
   * - BETA_EFF
     - 15:0
     - VALUE
     - hardware
     - effective beta, Q2.14
   * - MSE
     - 15:0
     - MSE
     - hardware
     - slicer MSE, 2^-10 level^2
   * - MSE
     - 23:16
     - SNR
     - hardware
     - slicer SNR, 0.25 dB
   * - POWER
     - 15:0
     - RESID
     - hardware
     - residual mean square, ADC LSB^2
   * - POWER
     - 31:16
     - INPUT
     - hardware
     - input mean square, ADC LSB^2
   * - FREQ
     - 23:0
     - VALUE
     - hardware
     - frequency estimate
   * - PHASE
     - 15:0
     - COUNT
     - hardware
     - acknowledged phase steps, 1/128 UI, signed
   * - PHASE
     - 19:16
     - REALIGN
     - hardware
     - echo canceller realign position, signed, -4 to 4
   * - SNAP_STATUS
     - 7:0
     - IDX
     - hardware
     - decision index of the last snapshot
   * - IRQ_STATUS
     - 0
     - RETRAIN
     - 0
     - a retrain started, cause in STATUS
   * - IRQ_STATUS
     - 1
     - DATA_UP
     - 0
     - data mode entered
   * - IRQ_STATUS
     - 2
     - RX_OVERFLOW
     - 0
     - a receive beat was dropped
   * - IRQ_STATUS
     - 3
     - TX_UNDERRUN
     - 0
     - a data symbol found the transmit FIFO empty
   * - IRQ_STATUS
     - 4
     - BURST_START
     - 0
     - a decision-error burst started
   * - IRQ_STATUS
     - 5
     - SNAP_DONE
     - 0
     - a coefficient snapshot finished
   * - IRQ_ENABLE
     - 0
     - RETRAIN
     - 0
     - a retrain started, cause in STATUS
   * - IRQ_ENABLE
     - 1
     - DATA_UP
     - 0
     - data mode entered
   * - IRQ_ENABLE
     - 2
     - RX_OVERFLOW
     - 0
     - a receive beat was dropped
   * - IRQ_ENABLE
     - 3
     - TX_UNDERRUN
     - 0
     - a data symbol found the transmit FIFO empty
   * - IRQ_ENABLE
     - 4
     - BURST_START
     - 0
     - a decision-error burst started
   * - IRQ_ENABLE
     - 5
     - SNAP_DONE
     - 0
     - a coefficient snapshot finished
   * - TX_UNDERRUN_COUNT
     - 15:0
     - COUNT
     - 0
     - saturating count
   * - RX_OVERFLOW_COUNT
     - 15:0
     - COUNT
     - 0
     - saturating count
   * - TX_FLUSH_COUNT
     - 15:0
     - COUNT
     - 0
     - saturating count
   * - SAT_COUNT
     - 15:0
     - COUNT
     - 0
     - saturating count
   * - CFG_COMMON
     - 0
     - MASTER
     - 0
     - 1 master, 0 slave (``cfg.common.master``)
   * - CFG_COMMON
     - 6:4
     - RATE
     - 0
     - shadow rate step
   * - CFG_COMMON
     - 10:8
     - DATA_CONST
     - 1
     - shadow data constellation code, writes above 4 store 4
   * - CFG_TX
     - 7:0
     - GAIN
     - 0x6F
     - transmit gain, unsigned Q1.7 (``cfg.tx.gain``)
   * - CFG_RXFE
     - 1:0
     - SAMPLE_PHASE
     - 0
     - matched filter output phase (``cfg.rxfe.sample_phase``)
   * - CFG_RXFE
     - 12:8
     - DC_SHIFT
     - 0xE
     - DC estimate time constant (``cfg.rxfe.dc_shift``)
   * - CFG_RXFE
     - 20:16
     - POWER_SHIFT
     - 8
     - ADC power average time constant (``cfg.rxfe.power_shift``)
   * - CFG_AGC0
     - 15:0
     - POWER_TARGET
     - 0x400
     - ADC mean square target, upper bits (``cfg.agc.power_target``)
   * - CFG_AGC0
     - 19:16
     - HYSTERESIS
     - 2
     - codes of hysteresis in tracking (``cfg.agc.hysteresis``)
   * - CFG_AGC0
     - 31:24
     - INTERVAL
     - 0xFF
     - symbols between code moves (``cfg.agc.interval``)
   * - CFG_AGC1
     - 15:0
     - NORM_TARGET
     - 0x800
     - far-end mean square target at the equalizer input (``cfg.agc.norm_target``)
   * - CFG_AGC1
     - 19:16
     - INDEX_HYSTERESIS
     - 2
     - attenuation index hysteresis, quarter steps (``cfg.agc.index_hysteresis``)
   * - CFG_AGC2
     - 0
     - LEVEL_ENABLE
     - 1
     - steer g from the far-end level in phase 4 (``cfg.agc.level_enable``)
   * - CFG_AGC2
     - 7:4
     - LEVEL_SHIFT
     - 0xB
     - fine level average time constant, 2^s symbols (``cfg.agc.level_shift``)
   * - CFG_AGC2
     - 17:12
     - LEVEL_WINDOW
     - 0x10
     - fine window, 1/64 octave (``cfg.agc.level_window``)
   * - CFG_AGC2
     - 25:20
     - LEVEL_COARSE
     - 0x20
     - coarse window, 1/64 octave (``cfg.agc.level_coarse``)
   * - CFG_AGC2
     - 31:26
     - LEVEL_SETTLE
     - 8
     - phase 4 symbols before the reference, units of 1024 (``cfg.agc.level_settle``)
   * - CFG_EC_MU
     - 4:0
     - MU_SHIFT_0
     - 6
     - step shift, gear 0 (``cfg.ec.mu_shift_0``)
   * - CFG_EC_MU
     - 12:8
     - MU_SHIFT_1
     - 7
     - step shift, gear 1 (``cfg.ec.mu_shift_1``)
   * - CFG_EC_MU
     - 20:16
     - MU_SHIFT_2
     - 8
     - step shift, gear 2 (``cfg.ec.mu_shift_2``)
   * - CFG_EC_MU
     - 28:24
     - MU_SHIFT_3
     - 8
     - step shift, gear 3 (``cfg.ec.mu_shift_3``)
   * - CFG_EC_LEAK
     - 4:0
     - LEAK_SHIFT
     - 0x12
     - leakage shift (``cfg.ec.leak_shift``)
   * - CFG_EC_LEAK
     - 15:8
     - LEAK_INTERVAL
     - 0xFF
     - symbols between leakage steps, 0 off (``cfg.ec.leak_interval``)
   * - CFG_EC_LEAK
     - 23:16
     - BOOST_COUNT
     - 0
     - symbols at the boost gear after a master phase step (``cfg.ec.step_boost_count``)
   * - CFG_EC_LEAK
     - 25:24
     - BOOST_GEAR
     - 1
     - boost gear (``cfg.ec.step_boost_gear``)
   * - CFG_EC_CLIP
     - 15:0
     - ERR_CLIP
     - 0x8000
     - error magnitude bound, line LSB (``cfg.ec.err_clip``)
   * - CFG_EC_CLIP
     - 18:16
     - SETTLE_MAX
     - 4
     - shift added to gear 3 on the DFE error in data mode at most, 0 off (``cfg.ec.settle_max``)
   * - CFG_EC_CLIP
     - 31:24
     - SETTLE_TIME
     - 0x10
     - passes at the first settle shift, in 256s, doubling at each (``cfg.ec.settle_time``)
   * - CFG_FFE_MU
     - 4:0
     - MU_SHIFT_0
     - 1
     - step shift, gear 0 (``cfg.dfe.ffe_mu_shift_0``)
   * - CFG_FFE_MU
     - 12:8
     - MU_SHIFT_1
     - 1
     - step shift, gear 1 (``cfg.dfe.ffe_mu_shift_1``)
   * - CFG_FFE_MU
     - 20:16
     - MU_SHIFT_2
     - 2
     - step shift, gear 2 (``cfg.dfe.ffe_mu_shift_2``)
   * - CFG_FFE_MU
     - 28:24
     - MU_SHIFT_3
     - 6
     - step shift, gear 3 (``cfg.dfe.ffe_mu_shift_3``)
   * - CFG_FBF_MU
     - 4:0
     - MU_SHIFT_0
     - 4
     - step shift, gear 0 (``cfg.dfe.fbf_mu_shift_0``)
   * - CFG_FBF_MU
     - 12:8
     - MU_SHIFT_1
     - 5
     - step shift, gear 1 (``cfg.dfe.fbf_mu_shift_1``)
   * - CFG_FBF_MU
     - 20:16
     - MU_SHIFT_2
     - 6
     - step shift, gear 2 (``cfg.dfe.fbf_mu_shift_2``)
   * - CFG_FBF_MU
     - 28:24
     - MU_SHIFT_3
     - 0xA
     - step shift, gear 3 (``cfg.dfe.fbf_mu_shift_3``)
   * - CFG_G_MU
     - 4:0
     - MU_SHIFT_0
     - 4
     - step shift, gear 0 (``cfg.dfe.g_mu_shift_0``)
   * - CFG_G_MU
     - 12:8
     - MU_SHIFT_1
     - 5
     - step shift, gear 1 (``cfg.dfe.g_mu_shift_1``)
   * - CFG_G_MU
     - 20:16
     - MU_SHIFT_2
     - 6
     - unused, gear 2 acquires g by the relative step (``cfg.dfe.g_mu_shift_2``)
   * - CFG_G_MU
     - 28:24
     - MU_SHIFT_3
     - 5
     - shift of the relative step of gear 3, 2^-(9 + shift) of g a decision (``cfg.dfe.g_mu_shift_3``)
   * - CFG_DFE_LEAK
     - 4:0
     - LEAK_SHIFT
     - 0x12
     - leakage shift (``cfg.dfe.leak_shift``)
   * - CFG_DFE_LEAK
     - 15:8
     - LEAK_INTERVAL
     - 0x40
     - symbols between leakage steps, 0 off (``cfg.dfe.leak_interval``)
   * - CFG_DFE_LEAK
     - 18:16
     - SETTLE_MAX
     - 3
     - shift added to the FBF and FFE gear 3 steps (c[-1] aside) in data mode at most, 0 off (``cfg.dfe.settle_max``)
   * - CFG_DFE_LEAK
     - 31:24
     - SETTLE_TIME
     - 0x10
     - passes at the first settle shift, in 256s, doubling at each (``cfg.dfe.settle_time``)
   * - CFG_DFE
     - 15:0
     - G_INIT
     - 0x2000
     - initial g, unsigned Q4.12 (``cfg.dfe.g_init``)
   * - CFG_DFE
     - 31:16
     - ERR_LARGE
     - 0x1000
     - error magnitude above which an error is large, Q7.9 at the 2-PAM spacing, halved for each finer constellation (``cfg.dfe.err_large``)
   * - CFG_TED
     - 0
     - MM_NEGATE
     - 1
     - negate the M&M error (``cfg.ted.mm_negate``)
   * - CFG_TED
     - 7:4
     - MM_SHIFT
     - 5
     - M&M right shift (``cfg.ted.mm_shift``)
   * - CFG_TED
     - 8
     - EQ_NEGATE
     - 0
     - negate the equalizer detector error (``cfg.ted.eq_negate``)
   * - CFG_TED
     - 15:12
     - EQ_SHIFT
     - 3
     - equalizer detector right shift (``cfg.ted.eq_shift``)
   * - CFG_TED
     - 23:16
     - BETA_SLEW
     - 1
     - beta ramp, C LSB a symbol, 0 no ramp (``cfg.ted.beta_slew``)
   * - CFG_KP
     - 4:0
     - SHIFT_0
     - 0x1F
     - proportional shift, gear 0 (``cfg.tloop.kp_shift_0``)
   * - CFG_KP
     - 12:8
     - SHIFT_1
     - 4
     - proportional shift, gear 1 (``cfg.tloop.kp_shift_1``)
   * - CFG_KP
     - 20:16
     - SHIFT_2
     - 6
     - proportional shift, gear 2 (``cfg.tloop.kp_shift_2``)
   * - CFG_KP
     - 28:24
     - SHIFT_3
     - 9
     - proportional shift, gear 3 (``cfg.tloop.kp_shift_3``)
   * - CFG_KI
     - 4:0
     - SHIFT_0
     - 0x1F
     - integral shift, gear 0 (``cfg.tloop.ki_shift_0``)
   * - CFG_KI
     - 12:8
     - SHIFT_1
     - 6
     - integral shift, gear 1 (``cfg.tloop.ki_shift_1``)
   * - CFG_KI
     - 20:16
     - SHIFT_2
     - 0xA
     - integral shift, gear 2 (``cfg.tloop.ki_shift_2``)
   * - CFG_KI
     - 28:24
     - SHIFT_3
     - 0x10
     - integral shift, gear 3 (``cfg.tloop.ki_shift_3``)
   * - CFG_TLOOP
     - 7:0
     - DEAD_BAND
     - 0x60
     - master phase error below this sends no step in full duplex, 1/64 step (``cfg.tloop.dead_band``)
   * - CFG_TLOOP
     - 15:8
     - MIN_STEP_INTERVAL
     - 0x20
     - master minimum spacing of step requests in full duplex, 128 updates (``cfg.tloop.min_step_interval``)
   * - CFG_TLOOP
     - 30:16
     - FREQ_LIMIT
     - 0xD1B
     - frequency estimate bound either side of zero, 2^-24 UI a symbol (3355 is 200 ppm) (``cfg.tloop.freq_limit``)
   * - CFG_QUIET_TIME
     - 19:0
     - VALUE
     - 0x1000
     - symbols (``cfg.seq.quiet_time``)
   * - CFG_P1_TIME
     - 19:0
     - VALUE
     - 0xEA60
     - symbols (``cfg.seq.p1_time``)
   * - CFG_P1_LIMIT
     - 19:0
     - VALUE
     - 0x186A0
     - symbols (``cfg.seq.p1_limit``)
   * - CFG_P2_LIMIT
     - 19:0
     - VALUE
     - 0x13880
     - symbols (``cfg.seq.p2_limit``)
   * - CFG_P3A_TIME
     - 19:0
     - VALUE
     - 0x4E20
     - symbols (``cfg.seq.p3a_time``)
   * - CFG_P3B_LIMIT
     - 19:0
     - VALUE
     - 0x1D4C0
     - symbols (``cfg.seq.p3b_limit``)
   * - CFG_AGC_TIME
     - 19:0
     - VALUE
     - 0x7D0
     - symbols (``cfg.seq.agc_time``)
   * - CFG_GEAR_TIME1
     - 19:0
     - VALUE
     - 0xFA0
     - symbols (``cfg.seq.gear_time_1``)
   * - CFG_GEAR_TIME2
     - 19:0
     - VALUE
     - 0x2EE0
     - symbols (``cfg.seq.gear_time_2``)
   * - CFG_GEAR_TIME3
     - 19:0
     - VALUE
     - 0x7D00
     - symbols (``cfg.seq.gear_time_3``)
   * - CFG_HANDOVER_TIME
     - 19:0
     - VALUE
     - 0x4E20
     - symbols (``cfg.seq.handover_time``)
   * - CFG_READY_COUNT
     - 15:0
     - VALUE
     - 0x100
     - symbols (``cfg.seq.ready_count``)
   * - CFG_MARGIN_TIME
     - 19:0
     - VALUE
     - 0xFA0
     - symbols (``cfg.seq.margin_time``)
   * - CFG_MON0
     - 4:0
     - MSE_SHIFT
     - 8
     - MSE average time constant (``cfg.mon.mse_shift``)
   * - CFG_MON0
     - 6:5
     - ENTRY_GUARD
     - 3
     - guard of the entry flag below the margin threshold, PAM-8 and larger: 0 none, 1 1.25 dB, 2 2.0 dB, 3 2.5 dB (``cfg.mon.entry_guard``)
   * - CFG_MON0
     - 12:8
     - POWER_SHIFT
     - 8
     - power average time constant (``cfg.mon.power_shift``)
   * - CFG_MON0
     - 23:16
     - BURST_WINDOW
     - 0x20
     - burst window, decisions, values above 64 taken as 64 (``cfg.mon.burst_window``)
   * - CFG_MON0
     - 31:24
     - BURST_COUNT
     - 8
     - large errors in the window that start a burst, 0 off (``cfg.mon.burst_count``)
   * - CFG_MON1
     - 15:0
     - MARGIN_MSE
     - 0x514
     - MSE at or above this clears the margin flag in PAM-4, units of MSE, scaled with the square of the data constellation's spacing (``cfg.mon.margin_mse``)
   * - CFG_MON1
     - 31:16
     - ECHO_RATIO
     - 0x42
     - residual over input power for echo convergence, Q0.16 (``cfg.mon.echo_ratio``)
   * - CFG_LOS
     - 15:0
     - LEVEL
     - 0x400
     - residual mean square threshold, 2^-4 ADC LSB^2 (``cfg.mon.los_level``)
   * - CFG_LOS
     - 31:16
     - TIME
     - 0x3E8
     - symbols below the threshold (``cfg.mon.los_time``)
   * - CFG_BURST_LIMIT
     - 19:0
     - VALUE
     - 0xFA0
     - symbols (``cfg.mon.burst_limit``)
   * - CFG_SEQ
     - 0
     - TRACK_MM_Z
     - 0
     - tracking stays on M&M on z instead of the equalizer detector (``cfg.seq.track_mm_z``)
   * - CFG_SEQ
     - 2:1
     - MASTER_LOOP_GEAR
     - 2
     - gear of the master's receive-alone stage from which its timing loop runs, 1 at 2 MBd and below, 3 acts as 2 (``cfg.seq.master_loop_gear``)
   * - CFG_EC_STEP
     - 4:0
     - LEARN_SHIFT
     - 1
     - coefficient increments reach the step taps this far down (``cfg.ec.step_learn_shift``)
   * - CFG_EC_STEP
     - 12:8
     - LEAK_SHIFT
     - 0x10
     - step-tap leakage shift (``cfg.ec.step_leak_shift``)
   * - CFG_EC_STEP
     - 23:16
     - LEAK_INTERVAL
     - 0
     - symbols between step-tap leakage steps, 0 off (``cfg.ec.step_leak_interval``)
   * - CFG_EC_STEP
     - 31:24
     - HOLD
     - 0x40
     - passes at one gear and error source before a learning window opens, in 256s (``cfg.ec.step_learn_hold``)
   * - CFG_EC_STEP_WINDOW
     - 15:0
     - VALUE
     - 0x1000
     - receive symbols after a master step in which the step taps learn, 0 off (``cfg.ec.step_learn_window``)
   * - CFG_DITHER
     - 7:0
     - STEPS
     - 8
     - alternating single steps, an odd count rounded up to even, 0 off (``cfg.tloop.dither_steps``)
   * - CFG_DITHER
     - 31:16
     - INTERVAL
     - 0x1040
     - receive symbols from the ack of a dither step to the next (``cfg.tloop.dither_interval``)
   * - CFG_SETTLE_TIME
     - 19:0
     - VALUE
     - 0x2EE0
     - symbols (``cfg.seq.settle_time``)
   * - CFG_FREQ_HOLD
     - 15:0
     - WINDOW
     - 0x800
     - receive symbols the estimate must stay within the band (``cfg.seq.freq_window``)
   * - CFG_FREQ_HOLD
     - 31:16
     - BAND
     - 0x431C
     - band width, 2^-32 UI a symbol (17180 is 4 ppm) (``cfg.seq.freq_band``)
   * - CFG_HANDOVER_LIMIT
     - 19:0
     - VALUE
     - 0x55F0
     - symbols (``cfg.seq.handover_limit``)
   * - CFG_BETA
     - 15:0
     - VALUE
     - 0
     - beta, Q2.14, reset of entries 0 to 15: 0x0DD6 0x0DD6 0x1273 0x1208 0x0F00 0x1085 0x139F 0x139F 0x139F 0x139F 0x139F 0x139F 0x139F 0x139F 0x139F 0x139F (``cfg.ted.beta_table``)
   * - SNAP
     - 31:0
     - WORD
     - hardware
     - snapshot word

Saturation counter n counts the point below.

.. list-table::
   :header-rows: 1

   * - n
     - point
   * - 0 (SAT_TX_DAC)
     - DAC word
   * - 1 (SAT_RX_UNDO)
     - PGA gain undo
   * - 2 (SAT_RX_DC)
     - DC removal output
   * - 3 (SAT_RX_MF)
     - matched filter output
   * - 4 (SAT_EC_COEF)
     - echo canceller coefficient
   * - 5 (SAT_EC_RESID)
     - residual
   * - 6 (SAT_EC_ERR_CLIP)
     - echo canceller error clip
   * - 7 (SAT_DFE_X)
     - equalizer input normalization
   * - 8 (SAT_DFE_U)
     - FFE output
   * - 9 (SAT_DFE_Z)
     - equalizer output
   * - 10 (SAT_DFE_ERR)
     - slicer error
   * - 11 (SAT_FFE_COEF)
     - FFE coefficient
   * - 12 (SAT_FBF_COEF)
     - FBF coefficient
   * - 13 (SAT_DFE_G)
     - gain g
   * - 14 (SAT_TED)
     - timing error
   * - 15 (SAT_TLOOP_INT)
     - loop integrator
   * - 16 (SAT_TLOOP_OUT)
     - loop filter output
   * - 17 (SAT_MON)
     - monitor MSE output
   * - 18 (SAT_EC_STEP)
     - echo canceller step tap

.. register tables end
