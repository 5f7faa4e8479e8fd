Link testbench
==============

The link testbench joins two instances of ``gdf_top``, a master and a slave, through the loop and hybrid model of the channel document.
It is a C++ harness around one verilated ``gdf_top`` class, built by Verilator or by the project simulator from the same sources in ``dv/link``.
Each instance is a model object of its own with its own clock, and both share one simulation context.

Structure
---------

Each end runs on its own crystal, so its ``i_clk`` period is 1 / (96 MHz (1 + ppm)).
The harness keeps time in seconds as a double and always advances the end whose next rising edge comes first.
Edge times are computed as the first edge plus the cycle count times the period, so no error accumulates.
At each edge of one end the harness:

1. samples that end's outputs for the cycle that ends (DAC word, phase request, APB, both streams),
2. raises ``i_clk`` and evaluates,
3. drives the inputs of the next cycle (reset, ADC and DAC strobes, phase acknowledge, APB, streams) and evaluates with ``i_clk`` low.

The ends meet only through the channel, so the order of evaluation cannot hide a combinational path between them.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``link_bench.h``, ``link_bench.cpp``
     - the two ends, the front end model, the APB master, the stream drivers, the scoreboard and the protocol checks
   * - ``link_channel.h``, ``link_channel.cpp``
     - response and noise file reader, DAC history, convolution, noise sources
   * - ``link_regs.h``
     - the register fields the tests use, taken from ``sw/gdf_regs.h``
   * - ``link_tests.cpp``
     - the tests and the main program
   * - ``link.mk``
     - build, model files and one ``test-NAME`` target a test

Front end model
---------------

The front end follows the front end section of the interface document.

.. list-table::
   :header-rows: 1

   * - item
     - model
   * - ADC strobes
     - four a symbol from the rotated receive clock: strobe n is at t0 + (32 n + p) T / 128, where p is the count of acknowledged steps (``o_phase_dir`` high adds one)
   * - DAC strobes
     - four a symbol from the crystal, or from the rotated receive clock while ``o_tx_loop_timed`` is high
   * - strobe timing
     - a strobe at instant t is presented in the cycle that starts at the first edge at or after t, so it is quantized to one clock
   * - DAC
     - ``o_dac_data`` is taken in the strobe cycle, and the analog sample starts 31.25 ns (three nominal clocks) after the strobe instant, which covers the capture cycle
   * - ADC
     - round(v G 2048), limited to -2048 and 2047, with v the voltage at the PGA input and G the PGA gain
   * - PGA
     - 0.75 dB a code, from the eighth ADC sample after the cycle in which ``o_pga_code`` changed
   * - rotator
     - ``i_phase_ack`` 4 to 12 cycles after the request is first seen (uniform, fixed seed), and the step applies to every later strobe. A test can hold the acknowledge off, and it then comes in the first cycle after the hold
   * - rate
     - a change of ``o_afe_rate`` restarts both strobe grids one strobe period later and loads the responses of the new rate, and the samples already on the line keep the responses of the rate they were sent at
   * - clock switch
     - a change of ``o_tx_loop_timed`` moves the DAC to the other clock at its first strobe at least 31/32 of a strobe period after the last one

The receive voltage at an ADC instant t is the sum over the far end's DAC samples of the word (in volts, 1/8192 V an LSB) times the far-end pulse response at t minus the sample's analog instant, plus the same sum over the end's own DAC samples with the echo response, plus noise.
Responses are read from the loop model's files and interpolated linearly on their grid of 512 points a symbol.
The far end is therefore seen at the receiving end's own sampling instants, which is the fractional resampling between the two crystals.
For a crossed pair the far-end sum is negated at both ends.

Noise is added once an ADC sample at each end: unit Gaussian noise through the white and NEXT filters of the noise model, and, with ``+impulse=1``, bursts from the model's schedule through its burst filter.
Every source has a fixed seed derived from ``+seed``.

A requested step always completes, even if the request is dropped by a reset before its acknowledge.
We chose this because a real rotator cannot take back a step, so a reset shorter than the acknowledge latency can leave an acknowledge for a request that no longer exists.

Drivers
-------

The APB master runs one transfer at a time, a setup cycle and then an access phase until ``o_pready``.
Tests use blocking reads and writes, and a status poll reads ``STATUS`` at both ends every 1,000 symbols and logs each change of phase or data mode.
A test that resets an end in the middle of a transfer drops that transfer and the queued ones, as a bus master reset with the block would.

The transmit source offers a new beat with probability 0.7 in each cycle after its last beat was taken, with all eight bits of ``tdata`` random.
The receive sink raises ``i_rx_tready`` with probability 0.8 in each cycle, or never while a test stalls it.

Scoreboard
----------

There is one scoreboard a direction.
It queues the low bits of every beat the transmit port accepts and compares them with the beats that leave the far end's receive port.
It follows the rule of the stream specification for the beats of a session: a transmit port takes beats only while its direction is open, the far receive direction opens exactly at its first data symbol, both close at retrain and reset, and the first-beat bit (``tuser[1]``) marks the first beat of each receive opening.

* A receive beat before the first beat marked first fails.
* Every receive opening must start at the oldest beat the sending end still holds.
  After a reset of the sending end (and at the first opening) that is the first beat accepted since the reset, with nothing skipped.
  Beats accepted before that reset are dropped from the queue and counted as lost to the reset.
* Otherwise the previous session may have lost beats at its end, and the opening may skip at most that many: every beat the sending end accepted after the receiving end closed, plus 192 for the sending FIFO (16), the symbols in the transmitter, the line and the equalizer, and, at a reset of the receiving end, its delay line (64), receive FIFO (32) and output register.
* Within an opening every beat must match in order.
  An all-ones beat may also be idle, which the far transmitter sends when its FIFO runs empty, so a run of all-ones beats matches as long as it is at least as long as the all-ones beats that were sent there.
* Once the sending end has closed its transmit direction (its ``o_link_up`` fell or it was reset), the first beat that does not match starts the beats decoded from the silent line.
  They are counted and not checked until the next opening, because the receiving end gives a beat for every decision until it closes too.
* The silent-line tests hold the stricter rule that every unmarked beat is the next beat sent.
  There every unmarked beat from the silent line, idle values included, counts as a beat that was not sent, and the symbol of the first and the last such beat is printed against the moment the sender fell silent.
  All-ones beats received just before the first wrong beat stay counted as idle, because the scoreboard cannot tell them from sent idle beats.
  Beats still waiting for an alignment when the test ends are matched against what the sender has left, and any that match nothing count as not sent.
* Beats marked suspect (``tuser[0]``) may be wrong, so they are left unchecked.
  Each of them stands for one sent symbol, so the next unmarked beat may skip at most as many sent beats as there were suspect beats.
* A wrong unmarked beat is counted, and the stream realigns after it so that the test goes on to its later checks.
  Any such beat fails the test at its end, and the first one is printed with the beats around it.
  A wrong beat within the first 24 beats of an opening shows instead as a failed alignment, with both streams printed.
* Unused upper bits of ``o_rx_tdata`` must be zero.
* In the backpressure test the scoreboard realigns after a mismatch and counts the beats it had to drop, which must equal ``RX_OVERFLOW_COUNT``.
* All-ones beats received just before an overflow gap or a suspect run are taken as the sent all-ones beats there, so they do not count against the skip.

Measurements
------------

Every link test prints the figures below for both ends, each beside its requirement.
``link_cold_start`` fails when the slicer SNR or the echo return loss enhancement misses, and the tracking run fails when a phase figure misses.
The window is the test's data traffic after 10,000 symbols of data mode, and an end measures only while its ``o_link_up`` is high.

.. list-table::
   :header-rows: 1

   * - figure
     - how it is measured
     - requirement
   * - link-up time
     - symbols from the end of reset to the first rise of ``o_link_up`` at that end
     - at most 300,000 symbols
   * - slicer SNR
     - the ``MSE.SNR`` readings, one every 1,000 symbols of the window, averaged as error power over symbol power and converted back to dB, against ``feasible_snr_dB`` of the receiver model for the same loop, rate and noise, its SNR at the MMSE-optimal phase
     - within 0.5 dB of the model
   * - echo return loss enhancement
     - echo power at the canceller input over the power of the echo left after the canceller's estimate
     - at least 50 dB
   * - sampling phase and RMS jitter
     - mean and standard deviation of each receive sample's phase against the model's optimum, in 1/128 UI
     - mean within 2/128 UI, jitter at most 1/128 UI, over 500,000 symbols with the crystals 100 ppm apart

Echo return loss enhancement is measured from the design's own signals, with no file in between.
The harness already forms the echo voltage of each end apart from the far-end signal and the noise.
At every ADC strobe it also converts the echo alone to an ADC word, with the same PGA gain, rounding and limits as the whole sample.
Two copies of the bit-exact receive front end model of ``dv/tlm`` run in lockstep with each end, one on the whole ADC word and one on its echo part, with the PGA code of the strobe cycle, and both restart with the datapath reset.
The first copy must equal the design's canceller input (``rx_sample``) at every receive sample, which proves that the second copy is in step, and a mismatch fails every test.
The canceller's estimate is its input minus its residual (``rx_sample`` minus ``residual``, paired in order), and the echo left is the echo part minus that estimate.
These nets of ``gdf_top`` are made readable by ``dv/link/link.vlt``.
The echo part is rounded to an ADC word on its own, so the echo left also holds that rounding (1/12 LSB squared an ADC sample through the matched filter), which bounds the figures the method can show.

The sampling phase comes from the harness's own strobe instants.
The receiver model gives its optimum as t_s, the instant of the newest matched filter sample after the start of the DAC hold of the symbol's tap h[0], which the far transmitter sends on its DAC strobes of phase 0 counted from its datapath reset.
For every receive sample the harness takes the instant of the selected ADC strobe (the one at which the front end model gives an output) minus the analog start of the far end's last phase-0 strobe, in the far end's UI.
Its fraction of a UI, minus the fraction of the model's MMSE-optimal phase (``feasible_frac_steps``), is the phase error, wrapped to half a UI either side.
Whole UIs are left out, because they only say which symbol the equalizer takes as its cursor.
The model gives the SNR and the optimum of each loop at that loop's own rate alone, so a run at any other rate (the rate change test and the cover runs) prints neither.
Where the model's tracking optimum, the MMSE minimum downhill from the M&M lock, is not its MMSE-optimal phase (loops 2 to 4 under NEXT), the run prints its distance and SNR beside the figures, and neither is gated.

The Mueller and Mueller drift is the phase figure of a run with ``CFG_SEQ.TRACK_MM_Z`` set (``+mm_z=1``), which keeps tracking on M&M on z.
It is printed beside the targets, with the change of the mean phase from the first to the last tenth of the window, and it is not gated.

Protocol checks
---------------

These run on every cycle of every test.

* From the first cycle of a hard reset, ``o_pready``, ``o_tx_tready``, ``o_rx_tvalid`` and ``o_phase_req`` are low, and nothing transfers at an edge that samples ``i_rst_n`` low.
* In the first cycle of a soft reset, which is the cycle in which ``o_pready`` completes the ``CTRL.SOFT_RESET`` write, ``o_tx_tready`` and ``o_phase_req`` are low.
* A beat offered on the receive port stays valid and unchanged until it is taken, through soft resets and retrains.
* ``o_phase_req`` is held with a stable ``o_phase_dir`` until the acknowledge, and two requests start at least the shortest symbol spacing apart, ceil(N(1 - 1e-4) - N/128 - 1) clocks.
* ``o_afe_rate`` changes only after at least 8 zero DAC words in a row, which a transmitting end never gives.
* Assertions in the design are on, and a failed one ends the test.
* In data mode, a receive port that is not stalled delivers a beat at least every 1,000 symbols.
* ``+max_cycles`` bounds the master's clock cycles of the whole test.

Tests
-----

All tests run on loop 1 at 4 MBd with white and NEXT noise, crystals at +20 ppm (master) and -30 ppm (slave), the data constellation PAM-4 and the register defaults apart from the role, unless the table says otherwise.
A test whose name ends in ``_pam8``, ``_pam16`` or ``_pam32`` writes that constellation to ``CFG_COMMON.DATA_CONST`` and applies it before training.
PAM-16 and PAM-32 run on a short loop, named by ``LINK_SHORT_LOOP`` (``loop5``), which the loop model must provide, because loop 1 leaves the receiver model below the PAM-16 margin.
Every test starts with an ID read whose access phase falls in the first cycle after reset, and expects the reset value with ``o_pready`` in the second cycle.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - link_cold_start
     - both ends reach data mode within 300,000 symbols of reset, and after 10,000 symbols of data to settle, 100,000 symbols of data pass both ways in order with no beat marked suspect and no retrain, the slave's net phase steps follow the crystal offset within 24 steps and the master's stay within 24, one session with one first mark at each end, and at both ends the slicer SNR is within 0.5 dB of the model and the echo return loss enhancement is at least 50 dB over those 100,000 symbols
   * - link_reset_hard_master, link_reset_hard_slave
     - one end is held in hard reset for 24 cycles in mid-traffic, an ID read has its access phase in the first cycle after the reset and the configuration reads its reset value, the far end leaves data mode, both return to data mode within 300,000 symbols and data passes again in a second session that starts at the first beat sent after the reset
   * - link_reset_soft_master, link_reset_soft_slave
     - the same with ``CTRL.SOFT_RESET``, which must keep the configuration, and a status read with its access phase in the first cycle after the soft reset sees the quiet state
   * - link_rx_backpressure
     - the master's sink stalls for 2,000 symbols with ``IRQ_ENABLE.RX_OVERFLOW`` set, the beats missing at the sink are exactly ``RX_OVERFLOW_COUNT`` in one gap, ``IRQ_STATUS.RX_OVERFLOW`` is set and ``o_irq`` rises, the offered beat is held, delivery resumes in order, and neither end leaves data mode
   * - link_rate_change
     - the shadow rate is written at both ends (``ACTIVE`` unchanged), an apply moves both to 3 MBd, the front end changes rate only while its end is silent, and both return to data mode at 3 MBd within 300,000 symbols with data passing
   * - link_crossed_pair, link_crossed_pam8, link_crossed_pam16, link_crossed_pam32
     - the far-end path is negated at both ends, both reach data mode in PAM-4, 8, 16 or 32 with ``STATUS.RX_INVERT`` set, and 20,000 symbols of data pass with no retrain
   * - link_pam4, link_pam8, link_pam16, link_pam32
     - 50,000 symbols of data each way in that constellation with no retrain
   * - link_impulse_burst
     - one impulse burst of the noise model's length and level hits the slave's input in data mode, the link recovers or retrains and returns to data mode, every corrupted beat is marked suspect and no more beats are lost than were marked, ``IRQ_STATUS.BURST_START`` is set, and the slave's SNR afterwards is within 1 dB of its value before
   * - link_agc_step_master, link_agc_step_slave
     - the far-end signal at that end steps 3 dB up for 20,000 symbols of data and back down for 20,000 more, the PGA code moves down after the step, and neither end retrains or passes a wrong unmarked beat
   * - link_margin
     - in data mode the slave's ``CFG_MON1.MARGIN_MSE`` is set to half its slicer MSE, so its margin flag drops, the slave leaves data mode no earlier than ``CFG_MARGIN_TIME`` symbols later with ``STATUS.CAUSE`` 5 (margin) and ``IRQ_STATUS.RETRAIN`` set, the threshold is restored, the master leaves data mode, and both return to data mode within 300,000 symbols with data passing in a second session
   * - link_agc_step_small
     - as link_agc_step_master with a step of 0.5 dB, below the gain steering's fine window, where the PGA code need not move
   * - link_agc_step_master_pam16, link_agc_drop_master_pam16
     - as link_agc_step_master in PAM-16 on the short loop, from a cold start of its own, outside CI, with the level 3 dB up and back, or 3 dB down and back, where the PGA code must rise
   * - link_impulse_long
     - as link_impulse_burst with a burst of ten reference lengths (1,000 symbols), past the monitor's gain release at 500 decisions and short of its burst limit, 10,000 symbols into data mode so that the gain steering has its reference, and the link must recover without a retrain
   * - link_beta_ramp, link_beta_ramp_burst
     - 10,000 symbols into data mode software adds 400 to the slave's active beta table entry, so its beta ramps to the new target at ``CFG_TED.BETA_SLEW``. In link_beta_ramp_burst one impulse burst of the noise model's length hits the slave's input 100 symbols into the ramp and must end before it, so the burst holds c[-1] while beta moves. Beta must reach the new entry, no more beats may be lost than were marked suspect, and the slave's SNR 5,000 symbols after the ramp must be within 1 dB of its value before the write. The burst case must set ``IRQ_STATUS.BURST_START`` and mark beats, and the ramp alone must set neither flag nor retrain. Both print the slave's net phase steps before, during and after the burst and over the ramp
   * - link_const_apply_drain, link_const_apply_drain_rate
     - the master's transmit source offers a beat in every cycle, so its FIFO holds 15 or 16 beats, and software writes PAM-8 to the master's shadow constellation, with 3 MBd as the shadow rate in the second case, and applies it. The master must stay in data mode for at least 14 symbols after the apply pulse and leave it within 18, so at the first receive tick after its FIFO has emptied. ``o_tx_tready`` must stay low from the cycle after the pulse to the retrain, the last 16 beats accepted before the pulse must arrive at the slave in order and at PAM-4, ``TX_FLUSH_COUNT`` must read 0, ``STATUS.CAUSE`` the apply cause (2) and ``ACTIVE`` the applied fields. The cases end before the link trains again
   * - link_reset_first_cycle_hard, link_reset_first_cycle_soft
     - the slave's sink stalls so that a receive beat is offered, its transmit source stops so that ``o_tx_tready`` is high, and its front end holds off the acknowledge of a phase step. A hard reset of 24 cycles then starts in the second access cycle of a register read, or a soft reset by ``CTRL.SOFT_RESET``. In the first cycle of the hard reset ``o_pready``, ``o_tx_tready``, ``o_rx_tvalid`` and ``o_phase_req`` must be low, and in the first cycle of the soft reset ``o_tx_tready`` and ``o_phase_req`` must be low while the offered beat stays unchanged. An access in the first cycle after the reset must be served, and after the soft reset the kept beat must be taken as the next beat in order
   * - link_silent_reset_hard_master, link_silent_reset_hard_slave, link_silent_reset_soft_master, link_silent_reset_soft_slave
     - after 3,000 symbols of data the named end is reset, hard or soft, and the run goes on until both ends have left data mode and 1,000 more symbols have passed, and in both directions every unmarked beat is the next beat sent
   * - link_silent_cut_master, link_silent_cut_slave
     - the same with the named end's transmit signal cut from the line (``line_cut``), so the far end hears only its own echo and noise while the named end goes on sending
   * - link_silent_marker_burst
     - a software retrain of the master, then an impulse burst at the slave's input that starts 70 symbols before the master's transmit port opens, so its 100 symbols cover the master's switch marker and gap. The run goes on until the slave has retrained, and the master has left data mode, or until both ends carry data, and in both directions every unmarked beat from the burst on is the next beat sent
   * - link_reset_phase1_slave, link_reset_phase1_master, link_retrain_phase1_master
     - a cold start in which the slave is hard reset 5,000 symbols into the master's phase 1, or the master is hard reset or retrained by software 40,000 symbols into it while the slave adapts, and both ends reach data mode within 300,000 symbols of that event, outside CI
   * - link_ppm_plus, link_ppm_minus
     - as link_cold_start with the crystals at +50 and -50 ppm, and the other way round
   * - link_rate2_pam8, link_rate3_pam16, link_rate4_pam4, link_rate5_pam4, link_rate6_pam8, link_rate7_pam16, link_rate2_third_pam8
     - a cold start on loop 1 at that rate step and in that constellation, both ends in data mode within 300,000 symbols, and after 2,000 symbols of data, 4,000 symbols each way in order with no retrain and one session. The runs at rate steps 2 to 5 and 7 use the test timers at half (``+timers=2``), and rate step 6 the reset timers. ``link_rate2_third_pam8`` is the rate step 2 run on a third of the timers (``+timers=3``). Rate steps 3, 5 and 7 write their generated beta tables, and the others the reset table. The figures are printed and not gated

Silent line
-----------

The silent-line tests ask that no beat decoded from a silent line leaves a receive port without the suspect mark.
Forked from the converged start at seed 1 on this design (``make test-NAME`` with the test's name), they gave the figures below.
The symbols count at the receiving end from the moment its sender fell silent, which for the second direction of a cut is the closing of the end whose line was cut.

.. list-table::
   :header-rows: 1

   * - test
     - direction
     - unmarked beats that were not sent
     - first and last, symbols after the silence
     - receiving end left data mode
   * - link_silent_reset_hard_master
     - master to slave
     - 917
     - 765 and 1,658
     - 2,658 symbols after the silence
   * - link_silent_reset_soft_master
     - master to slave
     - 919
     - 763 and 1,658
     - 2,658
   * - link_silent_reset_hard_slave, link_silent_reset_soft_slave
     - slave to master
     - 980
     - 759 and 1,715
     - 2,715
   * - link_silent_cut_master
     - master to slave
     - 262
     - 1,415 and 1,653
     - 2,653
   * - link_silent_cut_master
     - slave to master, after the slave closed
     - 766
     - 897 and 1,639
     - 2,638
   * - link_silent_cut_slave
     - slave to master
     - 1,196
     - 514 and 1,686
     - 2,686
   * - link_silent_cut_slave
     - master to slave, after the master closed
     - 173
     - 1,521 and 1,670
     - 2,670
   * - link_silent_marker_burst
     - both
     - none
     -
     - the slave did not find the master's marker, so it opened no receive port, and it retrained on the burst cause (6) within 4,105 symbols of the burst while the master waited in phase 3B

So the six reset and cut cases fail and the marker case passes.
In every failing case the beats decoded from the silent line in the first 510 to 1,520 symbols carry the mark, a run of unmarked beats follows, and the mark returns 1,000 symbols (``CFG_LOS.TIME``, within one symbol) before the receiving end leaves data mode, so loss of signal becomes pending 1,640 to 1,720 symbols after the silence.
Each reset or cut case took 7 to 14 processor seconds after the fork and the marker case 238, nearly all of it its second activation.

A status trace of the slave every 100 symbols in ``link_silent_reset_soft_master`` (``LINK_ARGS=+trace=100``) shows why the mark drops.
The master's soft reset falls at about symbol 146,150 of the run.

* Within 150 symbols the slave's MSE rises from about 170 to 3,991 (slicer SNR 19.25 dB) and its margin flag falls, so the beats are marked.
* The AGC then raises the PGA code from 5 to 12 in tracking, and the equalizer, which goes on adapting in data mode on its own decisions, brings the MSE down to 1,011 by symbol 146,900, when the margin flag is up again, and to 116 (34.5 dB, better than before the silence) by 148,000.
* The residual power falls from about 155 to 0 by symbol 147,500, and the slave leaves data mode on loss of signal only after its 1,000 symbols, at about 148,800.

Cases of the design review
--------------------------

The link cases written for open rows of the design review gave these results at seed 1 on this design, the two beta ramp cases on this round's merged design.

.. list-table::
   :header-rows: 1

   * - test
     - result
     - processor time
   * - link_impulse_long
     - pass, the 1,000-symbol burst ends in data mode with 2,062 beats marked suspect and as many skipped, slicer SNR 33.50 dB before and 33.75 dB after
     - 26 s after the fork
   * - link_agc_step_small
     - fail. The 0.5 dB rise moves the master's PGA code from 5 to 4, and 2,372 beats from the slave arrive marked suspect in the 20,000 symbols of the rise (17,628 in order). After the level returns the master's margin stays low, and the master retrains on its margin (cause 5) about 4,000 symbols later, the slave following on loss of signal
     - 76 s after the fork
   * - link_beta_ramp
     - pass. The slave's entry 4 moves from 3,840 to 4,240 and beta reaches it 400 symbols later. Over the ramp and the 5,000 symbols after it the slave steps -33 net against -34.6 from the crystals alone, so the new target moved its phase by about 1.6 steps, with no burst, no suspect beat and the SNR at 33.25 dB before and 33.50 dB after
     - 36 s after the fork
   * - link_beta_ramp_burst
     - fail. The impulse (400 ADC samples) starts 100 symbols into the same ramp and ends with beta at 4,041, inside it. The slave steps -1 during the burst and -33 net over the whole case, as without the burst, so the held c[-1] did not move the phase by a step. 858 beats are marked suspect and as many skipped, none wrong. The check that fails is the SNR register read once at the end, 31.75 dB against 33.25 dB before the write, while the mean of its five readings over the last 5,000 symbols is 33.75 dB
     - 44 s after the fork
   * - link_agc_step_master_pam16
     - fail. Both ends reach data mode at 139,608 and 139,566 symbols, but the master's PGA code is already 0, so the 3 dB rise clips its ADC (463 samples) and the master retrains on its margin (cause 5) about 4,400 symbols into the rise
     - 276 s
   * - link_agc_drop_master_pam16
     - fail in the same way. With the far end 3 dB quieter the master retrains on its margin about 4,400 symbols into the drop, from PGA code 0. ``make test-link_pam16`` on the same design holds PAM-16 on loop5 for 60,000 symbols with no retrain at 43.24 and 43.13 dB, so the step, not the constellation alone, ends data mode
     - 288 s
   * - link_reset_phase1_slave
     - pass, data mode at both ends 134,589 symbols after the slave's reset
     - 276 s
   * - link_retrain_phase1_master
     - pass, data mode at both ends 223,824 symbols after the master's software retrain, in the same way as after its reset below
     - 535 s
   * - link_reset_phase1_master
     - pass, data mode at both ends 223,631 symbols after the master's reset. The slave enters phase 2 on the master's silence as before, the master stays in its quiet state until the slave's phase 2 has timed out, and the two ends then train from the master's next phase 1. On the design before the restart rules of the sequencer (Sequencer specification, section Restarts) the two ends timed out in turn and reached no data mode
     - 567 s

Constellation apply and first reset cycle
-----------------------------------------

These four cases were forked from the converged start at seed 1, on the release RTL and on the release RTL with the sequencer's drain fix (commit 4124c6e) and the reset output fixes (commits c8ac128 and 735cdae) merged.
Each took 2 to 5 processor seconds after the fork.

.. list-table::
   :header-rows: 1

   * - test
     - release RTL
     - with the fixes
   * - link_const_apply_drain, link_const_apply_drain_rate
     - fail, 3 of 25 checks. The master leaves data mode with the apply cause 5 cycles after the apply pulse, ``TX_FLUSH_COUNT`` reads 16, and none of the 16 queued beats reaches the slave
     - pass, 25 checks each. The master leaves data mode 389 cycles (16.2 symbols) after the pulse, ``TX_FLUSH_COUNT`` reads 0, no underrun is counted, and the 16 queued beats reach the slave in order, every one marked suspect by the slave's silence detector
   * - link_reset_first_cycle_hard
     - fail. In the first reset cycle ``o_phase_req`` and ``o_rx_tvalid`` are high
     - pass, 23 checks
   * - link_reset_first_cycle_soft
     - fail. In the first cycle of the soft reset ``o_phase_req`` is high
     - pass, 24 checks, the offered beat kept through the soft reset and taken in order after it

Extended runs
-------------

The tests of ``make link-extended`` ran on the release RTL at seed 1, three at a time (``make test-NAME`` for each), with the results below.
The run at rate step 7 ran with the watchdog it has now, which allows the 300,000-symbol budget at 192 clocks a symbol; at 20,000,000 master cycles it had stopped in the master's phase 3A.

.. list-table::
   :header-rows: 1

   * - test
     - result
     - figures
   * - link_pam8
     - pass
     - data mode at 176,819 and 176,763 symbols, 33.69 and 33.88 dB, 49.0 and 49.4 dB of echo return loss enhancement over 50,000 symbols, 60,016 and 59,937 beats in order, none suspect
   * - link_crossed_pam8
     - pass
     - data mode at 176,741 and 176,687 symbols, 33.71 and 33.93 dB, 47.9 and 48.7 dB over 20,000 symbols, no beat suspect
   * - link_pam16
     - pass
     - data mode at 172,720 and 172,679 symbols, 43.48 and 43.32 dB against the model's 44.65 dB, 41.1 and 40.6 dB, no beat suspect
   * - link_crossed_pam16
     - pass
     - data mode at 172,635 and 172,593 symbols, 43.60 and 43.11 dB, 40.4 and 40.3 dB, 103 of the master's beats marked suspect
   * - link_pam32, link_crossed_pam32
     - fail
     - no data mode within 300,000 symbols. The master's margin stays low in 3B at the reset entry guard, the slave times out there (cause 3) at about 244,000 symbols and the master follows with cause 9, as the known issue of the entry guard expects
   * - link_agc_step_master_pam16
     - fail, 7 of 27 checks
     - data mode at 172,720 and 172,679 symbols. The master's PGA code is 0 before the 3 dB rise and stays 0 (639 ADC samples clipped), the master retrains on its margin (cause 5) at about symbol 207,000 and the slave follows (cause 4). 3,223 and 12,434 beats arrive marked suspect, none wrong without the mark
   * - link_agc_drop_master_pam16
     - fail, 6 of 27 checks
     - the master retrains on its margin (cause 5) at about symbol 187,000 in the 3 dB drop, from PGA code 0, and the slave follows (cause 4), with no wrong beat without the mark
   * - link_reset_phase1_slave
     - pass
     - data mode at both ends 167,534 symbols after the slave's reset
   * - link_reset_phase1_master, link_retrain_phase1_master
     - pass
     - data mode at both ends 256,663 symbols after the master's reset and 256,804 after its retrain command
   * - link_rate6_pam8
     - pass
     - data mode at 174,720 and 174,682 symbols, 41.86 and 45.45 dB, 50.0 and 50.2 dB over 4,000 symbols, no beat suspect
   * - link_rate7_pam16
     - pass
     - data mode at 116,040 and 116,004 symbols with the timers at half, 38.09 and 40.29 dB, 39.9 and 43.0 dB over 4,000 symbols, no beat suspect
   * - link_rate2_third_pam8
     - pass
     - data mode at 96,337 and 96,294 symbols with a third of the timers, 39.49 and 39.91 dB, 47.0 and 46.5 dB over 4,000 symbols, no beat suspect

Level steps on the model link
-----------------------------

The AGC step tests step the far-end level 3 dB up for 20,000 symbols of data and back, and they need at least 17,800 of each half's beats in order at the stepped end.
A double-precision receiver whose g follows the level exactly decides every symbol right and marks nothing (Channel, noise and receiver models, section Level step in tracking), so every mark comes from the time g takes to follow.
We ran ``make model-link MODEL_LINK_ARGS="+level_step=master +traffic=40000 +settle=N"`` on loop1 at seed 1 with the settle time N moved, so that the step meets the link at different noise.
The table gives the beats marked suspect at the master in the 4,000 symbols after the rise and after the drop, for three designs: the steering by the level alone with a coarse average of 1,024 symbols (the design before this change), the gain watch with the level steering gated by the burst and a coarse average of 256 symbols, and the same with 64 symbols (this design).

.. list-table::
   :header-rows: 1

   * - settle N
     - before, rise and drop
     - coarse 256, rise and drop
     - coarse 64, rise and drop
   * - 10,000
     - 2,132 and 3,672
     - 547 and 576
     - 290 and 432
   * - 10,500
     - not run
     - 439 and 3,960, retrain on the burst limit
     - 308 and 318
   * - 11,500
     - not run
     - 517 and 1,708
     - 294 and 385
   * - 12,500
     - not run
     - 754 and 1,856
     - 1,011 and 703
   * - 13,000
     - not run
     - 788 and 465
     - 309 and 279
   * - 14,000
     - not run
     - not run
     - 958 and 739

No beat was wrong without the mark in any run.
The drop is the harder half.
The outer PAM-4 levels fall onto the decision boundary, the FBF, which cancels the old tail in the old units, turns wrong decisions into more wrong decisions, and the gain watch then reads no consistent sign.
Only the level steering can move g there, and it waits for the coarse average to follow the drop.
At 256 symbols that took long enough for the errors to hold the burst until its limit in one run, and the run at N = 7,000, where the step comes before the steering has taken its reference, retrained in the same way.
At 64 symbols every drop ended within about 750 beats.

With the monitor's faster MSE average under a released g, the margin flag rises about 100 decisions after g has settled, where the average at the reset ``mse_shift`` took 800 to 900 decisions more.
In the steady window of ``make model-link`` (loop1, 100,000 symbols) the design gives the same figures as before the change to the last digit (33.54 and 33.84 dB, 48.6 and 50.6 dB, no suspect beat), so neither the watch nor the steering acts there.

The RTL link tests on this design gave these results at seed 1.

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - link_agc_step_master
     - pass, 19,710 and 19,333 of the slave's beats in order at the master over the rise and the drop, 956 marked suspect and none wrong, PGA code 4, 1 after the rise and 4 after the drop, master slicer SNR 27.23 dB over the 40,000 symbols
   * - link_agc_step_slave
     - pass, 19,641 and 19,144 of the master's beats in order at the slave, 1,214 marked suspect and none wrong, PGA code 5, 1 and 4, slave slicer SNR 27.26 dB
   * - link_agc_step_small
     - pass, 20,000 of the slave's beats in order in each half and none marked, PGA code 4, 3 and 4, master slicer SNR 33.47 dB
   * - link_impulse_burst
     - pass, 844 beats marked suspect, slave slicer SNR 34.00 dB before and 33.50 dB after
   * - link_impulse_long
     - pass, the 1,000-symbol burst ends in data mode with 2,011 beats marked suspect and as many skipped, slicer SNR 33.25 dB before and 33.75 dB after
   * - link_cold_start
     - fails on the master's echo return loss enhancement alone, with the figures of the design before this change (33.54 and 33.84 dB, 48.6 and 50.6 dB, no suspect beat)
   * - link_agc_step_master_pam16 (``make link-extended``)
     - fail. Data mode at 139,996 and 139,954 symbols on loop5, the master's PGA code is already 0, the rise clips its ADC (608 samples), 26 of the slave's beats arrive wrong without the mark about 3,250 symbols into the rise, and the master retrains on its margin (cause 5) at about 175,000 symbols. The known issues of the design before this change give the retrain and the clipping but no wrong beat, and that run was not repeated here

ADC overload mark
-----------------

The PAM-16 level step on loop5 clips the master's ADC at PGA code 0, and before the overload hold (Monitor specification, section ADC overload) beats of the slave arrived wrong at the master without the suspect mark.
The model link's per-beat check found 11 of them in its window, each an outer level decided one level inward 5 to 27 symbols after a clipped sample.
We ran the cases below on the design with the hold of 40 decisions, at seed 1, two or three at a time.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``make test-link_agc_step_master_pam16``
     - fail on two checks that the hold does not touch: 12,726 of the slave's beats in order over the 20,000 symbols of the rise (7,716 skipped at alignments) and the master's PGA code, 0 before and after the rise. Data mode at 139,727 and 139,685 symbols, 605 ADC samples clipped at the master, 7,607 beats marked suspect and none wrong without the mark, no retrain
   * - ``make model-link MODEL_LINK_ARGS="+loop=loop5 +const=3 +agc_step=master +traffic=40000"``
     - 605 clipped samples, 242 wrong beats in the window and none unmarked, 7,607 of 40,000 beats marked (1,008 without the hold). A hold of 128 decisions, built for the measurement alone, marked 11,244 with no wrong beat unmarked either
   * - ``make test-link_cold_start LINK_BRANCHES="link_agc_step_master link_impulse_burst"``
     - the cold start fails on the master's slicer SNR (33.26 dB) and echo return loss enhancement (48.7 dB) as on the design before the hold. The slave clips 2,432 samples, all before its receive direction opens, and no beat of either direction is marked. ``link_agc_step_master`` passes with 1,020 beats marked and none wrong, and ``link_impulse_burst`` passes with 706 marked
   * - ``make model-link``
     - the loop 1 cold start marks no beat in its 100,000-symbol window, with the same figures as the RTL run
   * - ``make test-link_pam16``
     - pass, data mode at 139,727 and 139,685 symbols, 43.40 and 43.28 dB, 60,005 and 59,938 beats in order and none marked. The master's 424 clipped samples all fall before its receive direction opens
   * - ``make test-replay_slave test-replay_master test-replay_retrain test-replay_reset test-replay_master_loop5``
     - pass, every replay equal to the model in every cycle. The retrain replay gives 6,068 receive beats with 64 marked, the beats in the delay line at the close

We did not run a case with a steady clip rate in data mode, nor one that clips a single sample on the cursor of an outer level to follow the feedback filter's error propagation past the hold.

Target runs
-----------

``make link-targets`` runs the requirement's tracking targets on the fast harness, outside CI.
One run takes about 30 million cycles of both ends, which took 8 minutes on the fast build on the loaded machine.

.. list-table::
   :header-rows: 1

   * - run
     - what it checks
   * - link_track
     - loop 1 at 4 MBd, crystals at +50 and -50 ppm, 500,000 symbols of data after 10,000 to settle: at both ends the mean sampling phase is within 2/128 UI of the model's optimum and the RMS jitter is at most 1/128 UI, with no retrain, and the SNR and echo figures are gated as in the cold start
   * - link_track_mm
     - the same run with ``CFG_SEQ.TRACK_MM_Z`` set, printing the Mueller and Mueller drift beside the targets, not gated

Reference loops at their own rates
----------------------------------

``make link-loops`` runs the cold start test on the four reference loops, each at the rate step that the loop model gives it, on the fast harness and outside CI.
``make link-loop1`` to ``link-loop4`` run one loop, and loop 1 repeats ``link_cold_start`` on the fast harness so that one target gives all four.
Each run is gated as ``link_cold_start``: data mode within 300,000 symbols, and over 100,000 symbols of data the slicer SNR within 0.5 dB of the receiver model's figure at its MMSE-optimal phase for that loop and rate and the echo return loss enhancement at least 50 dB at both ends.
The sampling phase and jitter are printed against the model's MMSE-optimal phase for the loop, with the crystals at +20 and -30 ppm, and they are not gated there.

A run at a loop's own rate starts as software would start a link at that rate:

1. After reset and the ID read, each end gets its role, the data constellation and the rate step in ``CFG_COMMON``, which go to the shadow.
2. All 16 ``CFG_BETA`` entries are written from ``sw/beta_table_rateN.txt`` and read back, because the reset values are measured at 4 MBd. Loop 1 keeps the reset values.
   At 2 MBd and below ``CFG_SEQ.MASTER_LOOP_GEAR`` is written with ``LINK_LOOP_MASTER_GEAR`` (1 by default), as software sets it at those rates.
3. ``CTRL.APPLY`` copies the shadow to the active set, and the block starts again from the quiet state.
4. The front end model follows ``o_afe_rate`` once the block is silent, and loads the responses and noise filters of that rate.

The harness keeps every interval it owns in symbols of the running rate (status polls, the receive progress watchdog, the traffic windows and the cold start budget), and so do the block's own timers.
The link-up time is counted from the end of reset in symbols of the new rate, which includes the quiet state after the apply.
The cycle watchdog of each run allows 450,000 symbols at its rate.
A symbol at 0.5 MBd takes eight times the clocks of one at 4 MBd.

.. list-table::
   :header-rows: 1

   * - target
     - loop, rate
     - run time on the loaded machine
   * - ``make link-loop1``
     - 0.5 mm, 750 m, 4 MBd (24 clocks a symbol)
     - not timed, 12.6 million cycles of both ends as ``link_cold_start``
   * - ``make link-loop2``
     - 0.4 mm, 1,500 m, 2 MBd (48 clocks a symbol)
     - 9 minutes (540 s at 53,000 cycles a second)
   * - ``make link-loop3``
     - 0.5 mm, 3,000 m, 1 MBd (96 clocks a symbol)
     - 12 minutes (747 s at 77,000 cycles a second)
   * - ``make link-loop4``
     - 0.5 mm, 4,000 m, 0.5 MBd (192 clocks a symbol)
     - 28 minutes (1,689 s at 68,000 cycles a second)

These are the times of runs that used the whole 300,000-symbol budget without reaching data mode, before the equalizer acquired g at gear 2.
A run that reaches data mode adds 110,000 symbols of data, so ``make link-loops`` takes from 45 minutes to a little over an hour, depending on the load.
With the acquisition every loop reached data mode, and ``make link-loop2``, ``link-loop3`` and ``link-loop4`` took 399, 671 and 1,216 s (66,000 to 79,000 cycles a second).

Results on loops 2 to 4
~~~~~~~~~~~~~~~~~~~~~~~

With the equalizer's acquisition of g at gear 2 and the beta tables generated again with it, ``make link-loop2``, ``make link-loop3`` and ``make link-loop4`` (seed 1, the table below) reach data mode in the first activation and hold it through the 110,000 symbols of data with no retrain and no beat wrong without the suspect mark.

.. list-table::
   :header-rows: 1

   * - run
     - data mode, master and slave (symbols)
     - slicer SNR, master and slave (model)
     - echo return loss enhancement
     - beats marked suspect in the window, master to slave and slave to master
     - checks failed
   * - loop2 at 2 MBd
     - 164,015 and 160,851
     - 25.54 and 25.44 dB (28.65 dB)
     - 46.2 and 52.9 dB
     - 1,378 and 4,944 (3,710 and 2,104 beats in order in the 10,000 symbols before)
     - 7 of 38
   * - loop3 at 1 MBd
     - 154,231 and 151,644
     - 25.95 and 27.17 dB (28.47 dB)
     - 50.6 and 54.8 dB
     - 0 and 1,331
     - 3 of 38
   * - loop4 at 0.5 MBd
     - 139,782 and 139,734
     - 29.22 and 29.48 dB (29.59 dB)
     - 53.2 and 55.3 dB
     - 0 and 1,095
     - 1 of 38

With ``LINK_SEED=2`` loop2 reached data mode at 174,300 and 169,659 symbols and held it with no retrain and no wrong beat, at 25.23 and 25.30 dB and 49.3 and 52.8 dB, with 693 and 3,886 beats marked suspect (7 of 38 checks failed).
With ``LINK_SEED=3`` loop2 reached data mode at 169,909 and 169,854 symbols, and the master retrained on its margin (cause 5) at about 174,500, the slave following on loss of signal, so no window was measured (15 of 38 checks failed).
Loop4 with ``LINK_SEED=2`` reached data mode at 140,053 and 140,005 symbols and held it with no retrain and no wrong beat, at 28.92 and 29.60 dB and 52.3 and 55.4 dB, with 535 beats from the slave marked suspect, so it missed the master's SNR by 0.17 dB and the suspect count (2 of 38 checks failed).
Loop3 with ``LINK_SEED=2`` reached no data mode in 300,000 symbols: the slave's phase 1 timed out at 104,250 and 208,250 symbols and the master's phase 2 at 144,250 and 288,250.

On loop4 every target is met but the suspect count of the beats from the slave, which the harness asks to be zero in steady traffic.
On loop3 the SNR of both ends misses its target, and on loop2 the SNR of both ends and the master's echo return loss enhancement.
The harness puts the sampling phase 27 to 30/128 UI before the model's MMSE-optimal phase at both ends of every loop, with an RMS jitter of 0.46 to 3.37/128 UI, and it does not gate the phase at these rates.
Over the same design ``make test-link_cold_start`` on loop1 gave data mode at 143,481 and 143,427 symbols, 33.58 and 33.61 dB and 48.9 and 50.3 dB, and failed on the master's echo return loss enhancement alone.

The rest of this section describes the runs of an earlier design, on which no loop reached data mode.

.. list-table::
   :header-rows: 1

   * - run
     - cold start
     - what the status log shows
   * - loop2 at 2 MBd
     - no data mode in 300,000 symbols at either end
     - the slave's phase 1 times out twice (cause 3 at 104,500 and 208,500 symbols), and so does the master's phase 2 (144,500 and 288,500 symbols)
   * - loop3 at 1 MBd
     - no data mode in 300,000 symbols at either end
     - the same timeouts as on loop2, at 104,250 and 208,250 symbols (slave) and 144,250 and 288,250 symbols (master)
   * - loop4 at 0.5 MBd
     - no data mode in 300,000 symbols at either end
     - the same timeouts, at 104,125 and 209,125 symbols (slave) and 144,125 and 289,125 symbols (master)

The state below comes from runs with the same arguments and ``+trace``, over the first 110,000 symbols of loop2 and the first 8,000 symbols of loops 3 and 4.
In the quiet state the slave's AGC acquires on the background noise alone, which is lower at these rates, and it reaches the top PGA code (63) before loss of signal rises and stops it.
At code 63 the ADC's full scale is 8.9 LSB at code 0, so even a clipped far-end signal gives a line-referred power of at most about 79 LSB^2, which is within 1 dB of the reset threshold of ``CFG_LOS.LEVEL`` (1,024, that is 64 LSB^2).
The slave keeps seeing loss of signal with its ADC clipped (RMS 1,976), its receive-alone stages stay in WAIT, and the AGC never leaves code 63.
At 4 MBd the noise stops the AGC at code 58 on loop1, where the full scale is 2.4 dB higher, and the far end clears the threshold.

To look past this we ran loop2 and loop4 to their ends and loop3 for 170,000 symbols with ``+los_level=256`` (16 LSB^2), a setting for diagnosis that the targets do not use.
On loop2:

* The slave acquires at code 20 and index 7, the index the generator gives 0.4 mm 1,500 m at 2 MBd, and ends phase 1 at 67,500 symbols with a 2-PAM slicer SNR of 26.75 dB, against the model's 27.84 dB for PAM-4 at the tracking optimum.
  Its flywheel in phase 2 steps at 6.4 steps a thousand symbols, which is the 50 ppm between the crystals.
* The master's phase 2 ends at 19.0 dB (MSE 3,360 against the PAM-4 margin threshold of 1,300), so its margin flag never rises and phase 2 times out at 144,500 symbols.
  Its receive phase moved 127 steps, a whole UI, in the travel, against 75 steps from the model's lock to its tracking optimum, and c[-1] settled at -0.143 against the entry of index 6 (0.153).
* In the second activation the master reaches 22.25 dB and phase 3A at 284,500 symbols, so data mode would come after the 300,000-symbol budget.

On loop3 the slave acquires at code 26 and index 7, but its Mueller and Mueller acquisition runs away between 10,000 and 15,000 symbols of phase 1.
The frequency estimate reaches its limit (``FREQ`` 8,388,607, about 1,950 ppm, against the 50 ppm between the crystals), the phase slips by thousands of steps, and the slicer MSE stays near 65,535.
The slave still leaves phase 1 at 66,250 symbols on a brief margin, sends loop-timed on that frequency, and the master's phase 2 times out, as does the second activation.

On loop4 the slave acquires at code 32 and index 8 with its frequency estimate at the crystals' 50 ppm, and ends phase 1 at 66,125 symbols with a 2-PAM slicer SNR of 28.50 dB, against the model's 28.89 dB.
The master's phase 2 again lags, but it reaches the margin, and both ends are in phase 3A at 130,125 symbols.
In full duplex the SNR falls to 22.25 to 23.25 dB at the slave and 16.5 to 21.75 dB at the master, below the PAM-4 margin (24 dB) at both, so the slave's phase 3B times out at 190,125 symbols.
The echo return loss enhancement was not measured there, because the harness measures it in data mode alone.
The echo on loop4 is 12.4 dB above the far-end signal (receiver results of the channel document), so the master's 28 dB of enhancement at 4 MBd would alone hold its SNR near 16 dB, and the full-duplex SNR on the long loops rests on the canceller.
In the second activation the slave's frequency estimate runs to its limit, as on loop3, and the run ends at 300,000 symbols without data mode.

Data constellations
-------------------

``make link-extended`` runs each data constellation past PAM-4 from cold start, straight and on a crossed pair, and we ran the model link (Replay of one end against the model, section Model link) at the same settings for each: ``+const=N``, ``+loop=loop5`` for PAM-16 and PAM-32, ``+crossed=1`` for the crossed pair, and ``+traffic`` of the test's window.
The table gives the model link on this design, with the equalizer's symmetric LMS rounding and FBF settling.
The model link counts retrains and suspect beats over the window alone, and the test also over the 10,000 symbols of data before it.

.. list-table::
   :header-rows: 1

   * - test
     - data mode, master and slave (symbols)
     - window
     - slicer SNR, master and slave (dB)
     - echo return loss enhancement (dB)
     - model link
   * - link_pam8 (loop1)
     - 143,642 and 143,588
     - 50,000
     - 32.90 and 33.70 (model 33.93)
     - 44.2 and 47.7
     - no retrain, no suspect beat
   * - link_pam16 (loop5)
     - 139,623 and 139,581
     - 50,000
     - 42.97 and 43.09 (model 44.65)
     - 40.7 and 40.5
     - no retrain, no suspect beat
   * - link_pam32 (loop5)
     - 143,146 and 143,104
     - 50,000
     - not measured
     - not measured
     - the master retrains on its margin (cause 5) at 147,230 and the slave on loss of signal (cause 4) at 150,423, before the window
   * - link_crossed_pam8 (loop1)
     - 143,430 and 143,376
     - 20,000
     - 32.71 and 33.75
     - 45.2 and 48.4
     - no retrain, no suspect beat
   * - link_crossed_pam16 (loop5)
     - 139,618 and 139,576
     - 20,000
     - 43.02 and 42.80
     - 39.5 and 40.3
     - no retrain, no suspect beat
   * - link_crossed_pam32 (loop5)
     - 143,563 and 142,970
     - 20,000
     - 43.15 and 43.08
     - 40.5 and 40.1
     - no retrain, but 6,827 and 5,985 of the 20,000 beats marked suspect (57 and 65 margin dips)

The margin flag's threshold lies near 24 dB for PAM-4 and 6 dB higher for each step of the constellation, so near 30, 36 and 42 dB for PAM-8, 16 and 32.
On loop 5 the block reaches about 43 dB against the model's 44.65 dB, so PAM-16 holds, and PAM-32 retrains straight and marks a third of its beats suspect crossed. A block within 0.5 dB of the model would clear the PAM-32 threshold by about 2 dB.

On this design ``link_crossed_pam8`` failed on the RTL: only 6,973 of the first 10,000 beats from the slave arrived unmarked, and it reached data mode about 40 symbols before the model link, with 32.52 and 33.74 dB and 44.5 and 48.6 dB over the window.
The other RTL tests ran on the design before the equalizer's rounding change.
There ``link_pam8`` failed, because the master's margin flag fell at the dips after its own phase steps and only 1,219 of the first 10,000 beats from the slave arrived unmarked, while ``link_pam16`` and ``link_crossed_pam16`` passed (41.12 and 41.22 dB, 41.17 and 41.05 dB).
On loop 1 the RTL and the model link of that design gave the same cycle count and every printed figure to its last digit.

With the entry flag of PAM-8 and larger (Monitor specification, section Flags), ``make test-link_pam8`` passed on the RTL.
It reached data mode at 148,895 and 148,841 symbols, with 33.15 and 33.87 dB of slicer SNR and 45.6 and 49.1 dB of echo return loss enhancement over its 50,000-symbol window, and 9,456 of the first 10,000 beats from the slave arrived unmarked (482 marked suspect, none wrong).
The model link at seed 1 gave the same link-up symbols and the same 482 suspect beats.
``make test-link_crossed_pam8`` passed on the same RTL: data mode at 152,014 and 151,960 symbols with ``STATUS.RX_INVERT`` set at both ends, 33.01 and 33.50 dB and 44.4 and 47.1 dB over its 20,000-symbol window, and no beat marked suspect or wrong.
At the reset entry guard PAM-32 on loop 5 reaches no data mode: in the model link (``+loop=loop5 +const=4``) the slave timed out in 3B at symbol 166,060, and the master followed with the missed-marker cause.
With ``+cfg=CFG_MON0.ENTRY_GUARD=0`` it reached data mode at 144,883 and 144,797 symbols and marked beats suspect at its margin dips as before, and ``link_pam32`` was not run on the RTL.
On loop 5 the RTL reached data mode 15 symbols before the model link at both ends, straight and crossed, and its figures differed by up to 0.6 dB of SNR and 0.9 dB of echo return loss enhancement (see the known issues).

Running
-------

``make test-link_cold_start`` builds the harness and the model files under ``build/test/link`` and runs one test, and ``make test`` runs every link test but the PAM-8, PAM-16 and PAM-32 tests, straight and crossed, the cover runs at rate steps 6 and 7 and on a third of the timers, the 3 dB level steps in PAM-16 and the two resets in the master's phase 1, which ``make link-extended`` runs outside CI because each is a long cold start of its own.
The loop model files cover every rate step, which the cover runs need, and take about 40 processor seconds more than the two rate steps they held before.
Twenty of the tests start from the state in which both ends first reach data mode from cold start, which the run of ``link_cold_start`` hands to each of them by forking a process at that cycle (see the CI notes).
A test of those twenty run alone forks from a cold start of its own.
The marker case runs a copy of its own process ahead from the master's phase 3B to find the cycle in which the master's transmit port opens, and then places the burst before it.
``SIM`` picks the simulator as for every test (see ``tools/``).
``make link-fast-build`` builds the fast harness under ``build/test/link-fast-tN``, where N is ``LINK_THREADS`` (default 1), and ``make link-targets`` and ``make link-speed`` use it.
The binary takes these plusargs besides the simulator's own.

.. list-table::
   :header-rows: 1

   * - plusarg
     - meaning
   * - ``+test=NAME``
     - the test
   * - ``+channel=DIR``, ``+model=DIR``
     - folders of the loop and noise model files and of the receiver model results
   * - ``+loop=loopN``
     - reference loop, default loop1
   * - ``+rate=N``
     - rate step of both ends, by default the loop's own in the receiver model's results
   * - ``+beta=FILE``
     - beta table to write before the start, in the generator's format. A run at a rate other than 4 MBd fails without one
   * - ``+los_level=N``
     - ``CFG_LOS.LEVEL`` at both ends before the start, for diagnosis
   * - ``+timers=N``
     - test timers: every activation timer but the quiet time, the gear schedule, the handover times, the settling time and the frequency window written as their reset values over N before the start, so the specification's rules between them still hold. The quiet time, the dither interval and ``p3b_limit`` keep their reset values, because the master's phase-2 stage must leave its wait within the quiet time and the canceller's learning hold is not a timer
   * - ``+seed=N``
     - seed of every random source
   * - ``+ppm_master=X``, ``+ppm_slave=X``
     - crystal offsets
   * - ``+noise=0``, ``+impulse=1``
     - background noise off, impulse bursts on
   * - ``+mm_z=1``
     - set ``CFG_SEQ.TRACK_MM_Z`` at both ends, so tracking stays on M&M on z
   * - ``+master_loop_gear=N``
     - write ``CFG_SEQ.MASTER_LOOP_GEAR`` at both ends before the start and read it back
   * - ``+budget=N``, ``+traffic=N``
     - symbols allowed to reach data mode, symbols of data after it
   * - ``+max_cycles=N``
     - cycle watchdog
   * - ``+trace=N``
     - a status dump of both ends every N symbols (AGC, gain, c[-1], MSE, SNR, powers, frequency, phase, and the RMS of the DAC words and ADC samples since the last dump)
   * - ``+branches=NAME,...``, ``+out=DIR``
     - with ``+test=link_cold_start``, fork each named test at the cycle in which both ends first reach data mode, into ``DIR/NAME``
   * - ``+branch_only=1``
     - end once the forked tests have ended, without the cold start's own traffic
   * - ``+branches_serial=1``
     - fork each named test only after the one before has ended, so that the tests take one processor between them
   * - ``+snapshot=N``
     - a coefficient snapshot of both ends at symbol N, printed as the EC's energy and largest tap with its first taps, the FFE's last taps, the first FBF taps and g

Throughput
----------

The CI tests run the harness with line and branch coverage, which the coverage report needs.
The target runs use a second build of the same sources without coverage (``make link-fast-build``).
``make link-speed`` runs both builds one after the other on the same 20,000 symbols from reset on loop 1 at 4 MBd and prints the clock cycles a second of both instances together.
Every link test prints the same figure at its end.

The channel convolution took about a fifth of the time of the fast build, so it now runs on a contiguous history without branches.
The rest is the design's own evaluation, with about 6% spent in the checks of the assertion switches.

.. list-table::
   :header-rows: 1

   * - build
     - cycles a second, both instances
   * - CI build (coverage, -O2), one thread
     - 13,900 to 22,000
   * - fast build, -O2, one thread
     - 37,000 to 43,000
   * - fast build, -O3, one thread
     - 28,000 to 54,000
   * - fast build, -O3, two threads (``LINK_THREADS=2``)
     - 7,800 to 9,600
   * - the project simulator's Verilator-compatible build, before these changes
     - about 5,000

We took these on the shared 8-core machine with a load of 11 to 20 from other jobs, so the spread is wide. Builds were compared on runs taken one after the other.
The fast build is two to three times the CI build, and -O2 beat -O3 in every back-to-back pair.
Verilator's threads cost far more than they gave, because each instance's evaluation is short and the two instances are evaluated in turn, so the fast build uses one thread.
On an idle machine the CI build reached about 90,000 cycles a second before these changes.
A test that never reaches data mode runs to its 300,000-symbol budget, so the reset tests, which need two activations, are the longest.

Loss budget of the slicer SNR
-----------------------------

The model link (Replay of one end against the model, section Model link) reproduced ``link_cold_start`` to the last printed digit when the budget was taken, so we took the loss budget on it, on loop 1 at 4 MBd with seed 1 and the test's crystals.
Each row removes one cause, through a register setting, the crystals or the model link's ideal canceller (``+ideal_canceller=1``, where the equalizer takes the canceller's input less its exact echo part while the canceller runs on as before), and gives what the monitor's SNR gained over the 100,000-symbol window.
The model's figure is 33.93 dB, and the design reads 30.12 dB at the master and 32.51 dB at the slave, so the master loses 3.81 dB and the slave 1.42 dB.

.. list-table::
   :header-rows: 1

   * - cause
     - master, dB
     - slave, dB
     - run (``make model-link MODEL_LINK_ARGS=...``)
   * - step taps that hold the wrong change, applied at each of the master's 5 phase steps
     - 2.31
     - 0.04
     - ``+cfg=CFG_EC_STEP_WINDOW.VALUE=0``
   * - residual echo with the step taps at zero (master steps uncompensated, 43 to 44 dB between them)
     - 0.31
     - 0.32
     - ``+ideal_canceller=1``, against the row above
   * - the slave's own step transients
     - none
     - below 0.05
     - ``+ppm_master=0 +ppm_slave=0``
   * - the canceller's dead zone at gear 3 shift 8
     - none
     - none
     - ``+cfg=CFG_EC_STEP_WINDOW.VALUE=0,CFG_EC_MU.MU_SHIFT_3=7``
   * - the equalizer's gear-3 steps
     - none
     - none
     - ``+ideal_canceller=1 +cfg=CFG_FFE_MU.MU_SHIFT_3=7,CFG_FBF_MU.MU_SHIFT_3=11,CFG_G_MU.MU_SHIFT_3=11``
   * - sampling phase from the optimum (-6.6 and -5.1/128 UI), beta table included
     - 0.03
     - 0.02
     - the receiver model's S-curve (``scurve_loop1_white_next.txt``) at the measured phase
   * - the AGC's normalization shift
     - none
     - none
     - ``+ideal_canceller=1 +cfg=CFG_AGC1.NORM_TARGET=1024`` (same shift) and ``=4096`` (next shift, 1.2 and 1.4 dB worse)
   * - word lengths, sign-error adaptation and filter lengths
     - 1.16
     - 1.04
     - the remainder of ``+ideal_canceller=1`` against the model

The last row is a steady loss, since 100,000 symbols of settling instead of 10,000 (``+settle=100000``) gave 32.70 / 32.71 dB with the ideal canceller and 32.53 / 32.40 dB with the step taps' learning off.
The equalizer run alone on the receiver model's loop loses the same, and Channel, noise and receiver models (section Equalizer against the model) splits it by cause.
With the ideal canceller a normalization target of 512 gave no data mode at all, so together with the loss at 4096 the equalizer's words leave little room either way.

Step taps.
In the default run every master step leaves the echo return loss enhancement at 18.7 dB, and it climbs back by about 0.5 dB every 250 symbols, so it is still 37.6 dB 10,000 symbols later.
Over the 10,000 symbols after each step the coefficients end up moving by only -34 to -38 dB of their energy, while the step taps add -16 dB at the step (S / 16 as the compensation rounds it).
The step taps therefore hold about 18 dB more than the step's real change, which the coefficients must then unlearn.
The taps are still zero when the master enters phase 3A and hold -16.5 dB when it enters phase 3B, so they learned it in the windows of the dither at the end of phase 3A.
We read this as the coefficients' own movement in those windows, with the far end on the line, being far larger than a step's real change, and the taps take a quarter of it.
S shrank by about 1.5 dB a step over the five steps of the window, so the learning does converge, but far too slowly.
With learning off (``CFG_EC_STEP_WINDOW.VALUE`` = 0) the taps stay at zero, a master step leaves 38.9 dB and the canceller is back above 43 dB within about 4,000 symbols.

Margin dips.
The master's margin flag fell 18 times in the window, at a monitor SNR of 24.0 to 24.25 dB, which is where the flag's threshold lies for PAM-4 with the reset ``CFG_MON1.MARGIN_MSE``.
Every fall came in a tenth of the window that held a master step, and the flag stayed low for 8,112 symbols in all, which accounts for the 8,610 suspect beats.
So the dips are the step taps' wrong compensation and nothing else.
With learning off there is no dip and no suspect beat, and with the ideal canceller there is none either, although the master still steps five times.
The same holds with the crystals 100 ppm apart (+50 and -50 ppm, as ``link_ppm_plus``).
With the reset values the master retrains on its margin (cause 5) at symbol 159,123, as the link test does at about 160,000, and with learning off the link holds data mode through the window with 32.56 / 32.58 dB, 43.2 / 43.8 dB and no suspect beat, the slave stepping -1,280 times as the crystals predict.
With the crystals the other way round (-50 and +50 ppm, as ``link_ppm_minus``) the reset values retrain the master on its margin at symbol 165,445 (the test's 166,000), and learning off holds data mode with 32.43 / 32.66 dB, 43.2 / 44.3 dB and no suspect beat.
So both retrains come from the step taps, and the slave's held frequency estimate (design review R23) did not cost the link its data mode in these runs.
The 3 dB step of the far-end level at the master (``+level_step=master +traffic=40000``, as ``link_agc_step_master``) retrains the master on the burst cause (6) at symbol 164,833 with the reset values and at 164,913 with learning off, so that failure does not come from the step taps.
Once the SNR meets its target (33.4 dB or more) the flag has about 9 dB of margin, and a step that leaves 38.9 dB of echo return loss enhancement costs the master about 0.3 dB for a few thousand symbols, so we expect no dip.

The master's five steps are all later, and they remain with equal crystals (6) and with the ideal canceller (5).
They come from the slow drift of the master's equalizer-based detector in data mode, not from the slave's crystal or from echo.

Echo return loss enhancement between steps stays at 41 to 44.5 dB whatever the step size (gear 3 shift 7, 8 or 9) or the leakage (shift 16 or 20), so neither the dead zone nor the leakage sets it.
The run also prints the echo at the ADC over its rounding to an ADC word, which bounds what the measurement can show, and that is 55.5 dB at the master and 55.7 to 55.9 dB at the slave.
The echo response holds less than -190 dB of its energy past 30 symbols, so the span of 240 taps does not set it either, and the cause of this floor is still open.

Register settings
~~~~~~~~~~~~~~~~~

We tried the settings a user can make, each at both ends unless the table says otherwise, on the same run (``make model-link MODEL_LINK_ARGS=+cfg=...``).
The targets are an SNR of at least 33.43 dB and an echo return loss enhancement of at least 50 dB at both ends, and no setting meets either.

.. list-table::
   :header-rows: 1

   * - setting
     - SNR master / slave, dB
     - echo return loss enhancement master / slave, dB
     - suspect beats at the master
   * - reset values
     - 30.12 / 32.51
     - 28.0 / 44.0
     - 8,610
   * - ``CFG_EC_MU.MU_SHIFT_3=7``
     - 31.06 / 32.32
     - 30.8 / 41.0
     - 4,987
   * - ``CFG_EC_MU.MU_SHIFT_3=7`` at the master only
     - 31.05 / 32.60
     - 30.4 / 43.6
     - 5,593
   * - ``CFG_TLOOP.DEAD_BAND=160,CFG_TLOOP.MIN_STEP_INTERVAL=157`` at the master
     - 30.16 / 32.50
     - 28.3 / 44.0
     - 7,877
   * - ``CFG_EC_LEAK.LEAK_INTERVAL=0`` or ``CFG_EC_LEAK.LEAK_SHIFT=20``
     - the master retrains on its margin about 8,500 symbols into data mode
     -
     -
   * - ``CFG_EC_STEP.LEARN_SHIFT=1``, alone or with gear 3 at shift 7
     - both ends retrain within the window
     -
     -
   * - ``CFG_EC_STEP.LEARN_SHIFT=5`` (step taps at -33 dB, a step leaves 32.2 dB)
     - 32.20 / 32.48
     - 40.0 / 43.8
     - 0
   * - ``CFG_EC_STEP.LEARN_SHIFT=8`` (step taps at -51 dB, a step leaves 38.4 dB)
     - 32.44 / 32.53
     - 43.1 / 43.8
     - 0
   * - ``CFG_DITHER.STEPS=32`` at the master
     - no data mode within 300,000 symbols
     -
     -
   * - ``CFG_EC_STEP_WINDOW.VALUE=0``
     - 32.43 / 32.55
     - 43.3 / 43.7
     - 0
   * - the same with ``CFG_EC_MU.MU_SHIFT_3=7``
     - 32.23 / 32.33
     - 41.0 / 41.0
     - 0
   * - the same with ``CFG_EC_MU.MU_SHIFT_3=9``
     - 32.48 / 32.50
     - 42.4 / 44.5
     - 0
   * - the same with ``CFG_EC_LEAK.LEAK_SHIFT=20``
     - 32.29 / 32.58
     - 43.2 / 44.0
     - 0
   * - the same with ``CFG_DITHER.STEPS=0`` at the master (data mode at 136,039 symbols)
     - 32.48 / 32.60
     - 43.0 / 43.7
     - 0

Turning the step taps' learning off is the one setting that pays: it removes the margin dips and the suspect beats and brings the master to within 0.1 dB of the slave.
A larger learning shift only scales the wrong taps down, and no shift makes a step leave more than the 38.9 dB of taps at zero, so what the taps learn in the link does not match a step's change at all.
With seed 2 the reset values gave 30.18 / 32.63 dB, 28.1 / 44.1 dB and 9,377 suspect beats, and learning off gave 32.51 / 32.50 dB, 43.0 / 43.9 dB and none.
What is left, about 1.4 dB at each end and 6 dB of echo return loss enhancement, no register reaches.

Other reference loops
~~~~~~~~~~~~~~~~~~~~~

Loops 2, 3 and 4 were run at their own rates (``+loop=loop2 +rate=3``, ``+loop=loop3 +rate=5``, ``+loop=loop4 +rate=7``) with the reset beta table.
The beta table generator (``make beta-table``) sweeps 4 MBd only and has no rate option, so no table was made for these rates.
The table's entries for the attenuation indices of these loops (index 5 and up, 0.21977) are close to the receiver model's -c[-1] at its optimum (0.19 to 0.22).

.. list-table::
   :header-rows: 1

   * - loop, rate
     - model SNR, dB
     - model link
   * - loop 2, 2 MBd
     - 27.84
     - no data mode: the slave stays in phase 1 and phase 1 times out (cause 3) at both ends, again and again
   * - loop 3, 1 MBd
     - 27.55
     - the same
   * - loop 4, 0.5 MBd
     - 28.89
     - the same

On these loops the noise in the band of the lower rate is so small that the slave's PGA climbs to code 63 in the quiet state.
When the master starts in phase 1 the slave's ADC clips at full scale, the receive power after the gain undo reads 0, loss of signal stays set, and the slave never acquires.
Loop 1 at 4 MBd with the noise off (``+noise=0``) fails in exactly this way, and so does the fast link harness with ``+noise=0`` (PGA code 63, ADC RMS 2,024 LSB, loss of signal set through phase 1), so the design has this fault and not only the model.
With ``CFG_LOS.LEVEL=0`` on loop 2 the slave does acquire in phase 1 (monitor SNR 23.75 dB at symbol 60,500), but its PGA is back at code 63 in phase 2 and the link does not train either.
