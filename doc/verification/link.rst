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
     - ``i_phase_ack`` 4 to 12 cycles after the request is first seen (uniform, fixed seed), and the step applies to every later strobe
   * - rate
     - a change of ``o_afe_rate`` restarts both strobe grids one strobe period later and loads the responses of the new rate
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
     - mean of the ``MSE.SNR`` readings, one every 1,000 symbols of the window, against ``snr_dB`` of the receiver model for the same loop and noise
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
Its fraction of a UI, minus the fraction of the model's optimum (``opt_frac_steps``), is the phase error, wrapped to half a UI either side.
Whole UIs are left out, because they only say which symbol the equalizer takes as its cursor.
The model gives the SNR and the optimum of each loop at that loop's own rate alone, so a run at any other rate (the rate change test) prints neither.

The Mueller and Mueller drift is the phase figure of a run with ``CFG_SEQ.TRACK_MM_Z`` set (``+mm_z=1``), which keeps tracking on M&M on z.
It is printed beside the targets, with the change of the mean phase from the first to the last tenth of the window, and it is not gated.

Protocol checks
---------------

These run on every cycle of every test.

* From the second cycle of a hard reset, ``o_pready``, ``o_tx_tready``, ``o_rx_tvalid`` and ``o_phase_req`` are low, and nothing transfers at an edge that samples ``i_rst_n`` low.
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
PAM-32 runs on a short loop, named by ``LINK_SHORT_LOOP`` (``loop5``), which the loop model must provide.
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
   * - link_ppm_plus, link_ppm_minus
     - as link_cold_start with the crystals at +50 and -50 ppm, and the other way round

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

``make link-loops`` runs the cold start test on loops 2 to 4, each at the rate step that the loop model gives it, on the fast harness and outside CI.
``make link-loop2``, ``link-loop3`` and ``link-loop4`` run one loop.
Each run is gated as ``link_cold_start``: data mode within 300,000 symbols, and over 100,000 symbols of data the slicer SNR within 0.5 dB of the receiver model's figure for that loop and rate and the echo return loss enhancement at least 50 dB at both ends.
The sampling phase and jitter are printed against the model's optimum for the loop, with the crystals at +20 and -30 ppm, and they are not gated there.

A run at a loop's own rate starts as software would start a link at that rate:

1. After reset and the ID read, each end gets its role, the data constellation and the rate step in ``CFG_COMMON``, which go to the shadow.
2. All 16 ``CFG_BETA`` entries are written from ``sw/beta_table_rateN.txt`` and read back, because the reset values are measured at 4 MBd.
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
   * - ``make link-loop2``
     - 0.4 mm, 1,500 m, 2 MBd (48 clocks a symbol)
     - 9 minutes (540 s at 53,000 cycles a second, the whole 300,000-symbol budget)
   * - ``make link-loop3``
     - 0.5 mm, 3,000 m, 1 MBd (96 clocks a symbol)
     - about 18 minutes at the same speed, not run to its end
   * - ``make link-loop4``
     - 0.5 mm, 4,000 m, 0.5 MBd (192 clocks a symbol)
     - about 36 minutes at the same speed, not run to its end

``make link-loops`` therefore takes about an hour when no loop reaches data mode, and a little less when they do, because the budget then ends early.

Results on loops 2 to 4
~~~~~~~~~~~~~~~~~~~~~~~

We ran ``make link-loop2`` to its end, and loops 3 and 4 for their first 8,000 symbols with the same arguments and ``+trace=1000``.
No loop reaches data mode, so no SNR, echo or phase figure was measured at these rates.

.. list-table::
   :header-rows: 1

   * - run
     - cold start
     - what the trace shows
   * - loop2 at 2 MBd
     - no data mode in 300,000 symbols at either end
     - the slave's phase 1 times out twice (cause 3 at 104,500 and 208,500 symbols) and the master's phase 2 once
   * - loop3 at 1 MBd, loop4 at 0.5 MBd
     - not run to the end
     - the same state as loop2 at 8,000 symbols

In the quiet state the slave's AGC acquires on the background noise alone, which is lower at these rates, and it reaches the top PGA code (63) before loss of signal rises and stops it.
At code 63 the ADC's full scale is 8.9 LSB at code 0, so even a clipped far-end signal gives a line-referred power of at most about 79 LSB^2, which is within 1 dB of the reset threshold of ``CFG_LOS.LEVEL`` (1,024, that is 64 LSB^2).
The slave keeps seeing loss of signal with its ADC clipped (RMS 1,976), its receive-alone stages stay in WAIT, and the AGC never leaves code 63.
At 4 MBd the noise stops the AGC at code 58 on loop1, where the full scale is 2.4 dB higher, and the far end clears the threshold.

To look past this we ran loop2 once more with ``+los_level=256`` (16 LSB^2), a setting for diagnosis that the targets do not use:

* The slave acquires at code 20 and index 7, the index the generator gives 0.4 mm 1,500 m at 2 MBd, and ends phase 1 at 67,500 symbols with a 2-PAM slicer SNR of 26.75 dB, against the model's 27.84 dB for PAM-4 at the tracking optimum.
  Its flywheel in phase 2 steps at 6.4 steps a thousand symbols, which is the 50 ppm between the crystals.
* The master's phase 2 ends at 19.0 dB (MSE 3,360 against the PAM-4 margin threshold of 1,300), so its margin flag never rises and phase 2 times out at 144,500 symbols.
  Its receive phase moved 127 steps, a whole UI, in the travel, against 75 steps from the model's lock to its tracking optimum, and c[-1] settled at -0.143 against the entry of index 6 (0.153).
* In the second activation the master reaches 22.25 dB and phase 3A at 284,500 symbols, so data mode would come after the 300,000-symbol budget.

Running
-------

``make test-link_cold_start`` builds the harness and the model files under ``build/test/link`` and runs one test, and ``make test`` runs every link test but the PAM-8, PAM-16 and PAM-32 tests, straight and crossed, which ``make link-extended`` runs outside CI because each is a cold start of its own.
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
   * - ``+seed=N``
     - seed of every random source
   * - ``+ppm_master=X``, ``+ppm_slave=X``
     - crystal offsets
   * - ``+noise=0``, ``+impulse=1``
     - background noise off, impulse bursts on
   * - ``+mm_z=1``
     - set ``CFG_SEQ.TRACK_MM_Z`` at both ends, so tracking stays on M&M on z
   * - ``+budget=N``, ``+traffic=N``
     - symbols allowed to reach data mode, symbols of data after it
   * - ``+max_cycles=N``
     - cycle watchdog
   * - ``+trace=N``
     - a status dump of both ends every N symbols (AGC, gain, c[-1], MSE, SNR, powers, frequency, phase, and the RMS of the DAC words and ADC samples since the last dump)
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
