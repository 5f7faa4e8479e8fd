# Gostyn-DFE

Gostyn-DFE is the receive and transmit signal processor of one end of a full-duplex, echo-cancelled, single-pair baseband PAM link.
It is written in SystemVerilog for IHP SG13G2 and runs on one 96 MHz clock.
The same block serves as master or slave, chosen by a register field.

```
 APB4 ---> gdf_regs ---> configuration, commands        status, counters <--- every unit
                          gdf_seq ---> mode vector to every unit
 AXIS tx --> gdf_stream --> gdf_tx (scramble, Gray map, 4x shape) --> DAC
                               | transmit symbols
 ADC --> gdf_rxfe --> gdf_ec --> gdf_dfe --> decisions --> gdf_stream --> AXIS rx
           ^ PGA        ^ realign     | e, g, c[-1], x
         gdf_agc        gdf_tloop <-- gdf_ted          gdf_mon (MSE, SNR, LOS, bursts, snapshot)
```

## Features

- Eight symbol rates from 0.5 to 4 MBd (24 to 192 clocks a symbol), 2-PAM for activation and PAM-4 to PAM-32 for data on one 6-bit level grid.
- Transmitter with a self-synchronizing scrambler and lock-up guard, Gray mapper, in-band patterns, 4x root raised cosine shaping and a 14-bit DAC word.
- Receive front end with PGA gain undo, DC removal and a decimating matched filter at the selected sample phase, and an AGC with equalizer input normalization and a loop attenuation estimate from log2 of the equalizer gain and the held normalization shift.
- 240-tap echo canceller: twelve lanes that update and sum every tap in 20 clocks, sign-data LMS with gears, leakage and an error clip, pairing by symbol index, a realign at UI wraps, and a step tap beside every coefficient that compensates each master phase step and learns in a window after it.
- 24-tap FFE with the cursor fixed at 1.0 on its oldest tap, a scalar gain on two pipelined 16x16 multipliers, a 96-tap FBF in which the newest decision enters last, a slicer for every constellation and sign-error LMS with gears, symmetric rounding, leakage, a relative step of g in the receive-alone acquisition, and slower FBF and FFE steps in data mode (c[-1] keeps its step for the timing loop).
- Mueller and Mueller and equalizer-based (c[-1] + beta) timing error detectors with a hitless handover in each end's receive-alone acquisition and a beta ramp, and a PI timing loop with an NCO of 32 fractional UI bits issuing 1/128 UI steps with one outstanding, a master dither for the step taps, and a master loop that runs proportional only.
- Four-phase activation for both roles with in-band ready, echo-converged and switch patterns, timers, retrain from any state through a quiet state, an entry margin for PAM-8 and larger, a retrain on a missed far-end marker, and crossed-pair detection.
- AXI4-Stream ports at one symbol's bits a beat, each direction opening on its own switch, with idle on underrun, overflow counting, and suspect marks that a fast silence detector extends over every beat decoded from a silent line, APB4 registers with shadowed rate and constellation, a generated beta table, saturation counters and interrupts, and a coefficient snapshot of 600 words (every coefficient and step tap).

The specification is in `doc/spec/` (one section a unit, every word length, rounding and saturation point), the ports and registers in `doc/interface.rst`, and the software header in `sw/gdf_regs.h`.

## Status

Both ends train from cold start to data mode over the loop model in about 143,500 symbols and hold it.
In `make test-link_cold_start` the link stays in data mode for the whole 110,000-symbol window with no retrain, no wrong beat and no suspect beat at either port, and both ends meet the slicer SNR target on loop 1.
Resets of either end, hard and soft, receive backpressure, an impulse burst, a margin retrain, a rate change, the crossed pair and PAM-4 traffic pass at the top level, and every beat decoded from a silent line after a far-end reset or a cut line arrives marked suspect.
Still missed: the master's echo return loss enhancement on loop 1 (47.1 to 49.2 dB against 50), the master's slicer SNR with the crystals at -50 and +50 ppm (0.21 dB short) and its RMS jitter over 500,000 symbols (1.04/128 UI), a disturbance of the slave's g once in that run, the 3 dB and 0.5 dB steps of the far-end level (suspect beats, and a retrain when the slave's level steps), a long impulse that leaves the slave low for several thousand symbols, PAM-32 on the short loop, which needs software to lower the entry guard and then holds data mode with beats marked suspect, and the long reference loops 2 to 4, which now reach data mode on the RTL in the first activation at seed 1 but miss their SNR targets, loop3 at other seeds too.
The whole block lays out in one piece and closed on the RTL before this round's merge, but on the merged RTL it misses the slow corner by 0.255 ns on the register read path from the APB address port.
These failures and every missed target are listed in `doc/known_issues.rst`, and the run prints them as known.

## Measured results

The figures give the design they were measured on: the merged design of the latest CI run, or a branch before the merge where the row says so.

| figure | target | measured | make target |
|---|---|---|---|
| cold start to data mode, reference loop 1, 4 MBd | at most 300,000 symbols | 143,482 (master) and 143,428 (slave) symbols, PAM-4 | `make test-link_cold_start` |
| data after data mode, 110,000 symbols both ways | error free | 100,000 beats each way in order over the window, none wrong, none marked suspect, no retrain | `make test-link_cold_start` |
| slicer SNR in data mode, loop 1, 100,000 symbols | within 0.5 dB of the model (33.93 dB) | master 33.54 dB, slave 33.84 dB | `make test-link_cold_start` |
| slicer SNR, loop 1, crystals 100 ppm apart, 100,000 symbols | within 0.5 dB of the model (33.93 dB) | master 33.59 and 33.22 dB, slave 33.69 and 33.76 dB | `make test-link_ppm_plus`, `test-link_ppm_minus` |
| slicer SNR, loop 1, 500,000 symbols, crystals 100 ppm apart | within 0.5 dB of the model (33.93 dB) | master 33.57 dB, slave 32.74 dB (the slave's g was disturbed in one block of 50,000 symbols, 28.45 dB with a burst and 3 margin dips, 33.6 to 33.8 dB in the others) | `make model-link MODEL_LINK_ARGS="+ppm_master=50 +ppm_slave=-50 +traffic=500000"` |
| equalizer alone on the receiver model's loop 1 | within 0.5 dB of the model (34.01 dB at that phase) | 33.87 dB | `make dfe-channel DFE_CHANNEL_ARGS="--symbols 1000000 -- window=200000"` |
| equalizer alone on loop5, PAM-16 and PAM-32 | within 0.5 dB of the model (45.12 dB) | 45.03 and 45.02 dB, on the equalizer's branch | `make dfe-channel DFE_CHANNEL_ARGS="--loop loop5 --constellation 16 --symbols 400000 --pam2-gear3 30000 --data-gear2 0 -- window=100000"` (and `--constellation 32`) |
| echo return loss enhancement in the link, loop 1, 100,000 symbols | at least 50 dB | master 48.6 dB, slave 50.6 dB; with the crystals 100 ppm apart master 49.2 and 47.5 dB, slave 50.4 and 50.0 dB | `make test-link_cold_start`, `test-link_ppm_plus`, `test-link_ppm_minus` |
| echo return loss enhancement, loop 1, 500,000 symbols, crystals 100 ppm apart | at least 50 dB | master 47.1 dB, slave 50.8 dB | `make model-link`, as above |
| echo return loss enhancement, canceller unit on the DFE error with the loop 1 far end and reference noise | at least 50 dB | 51.2 and 51.6 dB after the steps back to the starting phase, 39.6 to 45.4 dB after the five steps away from it | `make test-ec_data_mode` |
| mean sampling phase against the model's optimum, loop 1, 500,000 symbols, crystals 100 ppm apart | within 2/128 UI, RMS jitter at most 1/128 UI | master -0.88/128 UI (jitter 1.04), slave -1.18/128 UI (jitter 0.91) | `make model-link`, as above; `make link-targets` for the RTL run |
| beats from a silent line after a far-end reset or a cut line | every one marked suspect | none unmarked in the six cases, and the marker hit by an impulse is found and retrained | `make test-link_silent_reset_hard_master` and the six other `link_silent_*` tests |
| far-end marker missed | found within the bound of the sequencer specification (547 symbols) | 488 and 486 symbols, on the sequencer's branch | `make model-link MODEL_LINK_ARGS="+miss_marker=slave"` (and `master`) |
| long loops at their own rates, RTL, seed 1 | data mode within 300,000 symbols, SNR within 0.5 dB of the model | loop2 164,015 symbols, 25.54 and 25.44 dB (28.65); loop3 154,231 symbols, 25.95 and 27.17 dB (28.47); loop4 139,782 symbols, 29.22 and 29.48 dB (29.59), on the long-loop branch | `make link-loop2`, `link-loop3`, `link-loop4` |
| RTL against the bit-exact model, one end against a model far end | symbol for symbol | equal into data mode for both roles, through a retrain and a reset, and for the master on loop5 in PAM-16 | `make test-replay_slave test-replay_master test-replay_retrain test-replay_reset test-replay_master_loop5` |
| synthesized netlist against the bit-exact model, slave end | equal at every port | equal at every cycle from cold start through data mode (symbol 142,118) and 3,065 received beats, 25,026,671 checks, on the netlist before this round's merge | `make gate-replay` |
| netlist leaving reset from unknown values | every control output known | 1,830 cycles checked, on the merged design's netlist | `make gate-reset` |
| whole block synthesis, slow corner | 96 MHz | 202,380 cells; the layout estimate meets the clock with 0.02 ns to spare (-2.57 ns by ideal clocks before repair) | `make synth` |
| whole block layout, slow and fast corners | no negative slack, every net routed, no DRC | merged design: setup -0.255 ns (slow) and 2.480 ns (fast), hold 0.693 and 0.134 ns, no router DRC, 272,207 cells; before the merge: setup 0.637 and 2.766 ns, hold 0.443 and 0.106 ns | `make pnr UNIT=gdf_top` |
| unit layouts and their equivalence, slow and fast corners | no negative slack, no DRC, equal to the RTL | all 11 units pass and are proved equal, on the RTL before this round's merge; the whole block's routed netlist gave no answer in 3,600 s | `make pnr UNIT=...`, `make equiv UNIT=...` |
| line and branch coverage, every unit, the passing tests of `make ci` | 90% | 96.5% or more a unit, 99.3% and 98.9% in all; 91 of 120 cover point bins | `make coverage-report` |
| mutants | every one killed or proved equivalent | 28 killed, 2 proved equivalent and waived | `make mutants` |
| CI run on this 8-core machine, fresh clone | half an hour | 1,311 s for `make ci` (116 checks pass, 0 fail, and 9 failing checks are known issues; 1,465 s in an earlier run on the same RTL with other work on the machine) | `.ci/run` |

The schedule and timing of the CI run are in `doc/verification/ci.rst`. The layout, equivalence and gate-level figures are in `doc/physical.rst`, the proofs and coverage in `doc/verification/formal.rst`, the register tests in `doc/verification/registers.rst`, the mutant table in `doc/verification/mutants.rst`, and the loop model and the double-precision bounds in `doc/verification/channel.rst`.

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what it needs.
It runs lint, elaboration, every unit and link test, the formal proofs, the coverage report and the mutants, and ends with a line `N passed, N failed`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/gdf.f`, waivers with reasons in `rtl/lint/` and the Makefile |
| `make elab` | the synthesis tool's check for latches, loops, undriven and multiply driven nets |
| `make test` | every test of `dv/tests.mk`, with assertions on, a cycle watchdog and a random initial state |
| `make formal` | SymbiYosys proofs of the sequencer, the phase-step handshake and the streams |
| `make link-targets` | the 500,000-symbol tracking run and its Mueller and Mueller twin, outside CI |
| `make link-speed` | cycles a second of the link harness with and without coverage |
| `make link-extended` | the link with PAM-8, PAM-16 and PAM-32, straight and on a crossed pair, the cover runs at rate steps 6 and 7 and the rate step 2 run on a third of the timers, outside CI |
| `make model-link` | both ends as bit-exact models through the loop model, about a minute a cold start, with register overrides, crystals, loop, rate and constellation as plusargs (see `doc/verification/replay.rst`) |
| `make dfe-channel` | the bit-exact equalizer alone on the receiver model's sampled loop 1 against the MMSE solution at the same phase |
| `make link-loops` | cold start and data on the four reference loops, each at its own rate with its beta table, outside CI (about an hour) |
| `make coverage` | line and branch coverage of the passing tests, by unit, against 90%, and the bins of the test plan's cover points |
| `make mutants` | the one-line fault table of `dv/mutants/`, each fault on a copy of the RTL against its catching test |
| `make synth`, `make synth-unit UNIT=gdf_ec` | synthesis at the slow corner |
| `make beta-table` | the beta table's reset values from the bit-exact front end, AGC and equalizer over a cable sweep, outside CI (about 15 minutes), and with `BETA_RATE=N` the table that software writes at rate step N |
| `make pnr UNIT=gdf_ec`, `make equiv UNIT=gdf_ec`, `make gate-reset` | layout of one unit, its equivalence proof, and the netlist leaving reset from unknown values |
| `make gate-replay` | the netlist of `make synth` as one end against the model far end, into data mode (about 20 minutes on a loaded machine, outside `make ci`) |

The whole block is past 40,000 cells, so layout runs unit by unit from the one configuration in `syn/config.mk` and the one constraint file `syn/gdf.sdc`.
The tools behind each step, their versions and their commands are in `tools/README.rst`.
The loop model needs NumPy and SciPy, which `.ci/run` installs from the Python package index.

## Layout of the repository

| folder | contents |
|---|---|
| `rtl/` | the RTL, one folder a unit, `rtl/gdf.f` the file list of the shipped build |
| `dv/` | the link harness, the unit testbenches of the echo canceller and equalizer, the bit-exact model, the loop and receiver models, proofs, coverage and mutants |
| `doc/` | specification, interface, design review, physical design, verification notes and the known issues |
| `sw/` | the register header and the register map it is generated from |
| `syn/` | constraints, layout settings and the reader of the layout reports |
| `tools/` | the commands of the synthesis, layout, simulation and equivalence tools |
