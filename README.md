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
- Receive front end with PGA gain undo, DC removal and a decimating matched filter at the selected sample phase, and an AGC with equalizer input normalization, a loop attenuation estimate from log2 of the equalizer gain and the held normalization shift, and level steering in tracking beside the monitor's decision-directed gain watch.
- 240-tap echo canceller: twelve lanes that update and sum every tap in 20 clocks, sign-data LMS with gears, leakage and an error clip, 12 coefficient bits below the product's LSB, pairing by symbol index, a realign at UI wraps, and a step tap beside every coefficient that compensates each master phase step and learns in a window after it, before data mode in the master's dither stage.
- 24-tap FFE with the cursor fixed at 1.0 on its oldest tap, a scalar gain on two pipelined 16x16 multipliers, a 96-tap FBF in which the newest decision enters last, a slicer for every constellation and sign-error LMS with gears, symmetric rounding, leakage, a relative step of g in the receive-alone acquisition and at the last gear, and slower FBF and FFE steps in data mode (c[-1] keeps its step for the timing loop).
- Mueller and Mueller and equalizer-based (c[-1] + beta) timing error detectors with a hitless handover in each end's receive-alone acquisition and a beta ramp, and a PI timing loop with an NCO of 32 fractional UI bits issuing 1/128 UI steps with one outstanding, a master dither for the step taps, and a master loop that runs proportional only.
- Four-phase activation for both roles with in-band ready, echo-converged and switch patterns, timers, retrain from any state through a quiet state, restart rules that bring both ends back after a reset or retrain of either end in any phase, an entry margin for PAM-8 and larger, a retrain on a missed far-end marker, and crossed-pair detection.
- AXI4-Stream ports at one symbol's bits a beat, each direction opening on its own switch, with idle on underrun, overflow counting, and suspect marks that a fast silence detector extends over every beat decoded from a silent line and an ADC overload over every beat that used a clipped sample, APB4 registers with shadowed rate and constellation, a generated beta table, saturation counters and interrupts, and a coefficient snapshot of 600 words (every coefficient and step tap).

The specification is in `doc/spec/` (one section a unit, every word length, rounding and saturation point), the ports and registers in `doc/interface.rst`, and the software header in `sw/gdf_regs.h`.

## Status

This is release 1.0 of the RTL (commit 876658a and later, whose RTL is the same).
Both ends train from cold start to data mode over the loop model on reference loop 1 in about 176,500 symbols and hold it, and in `make test-link_cold_start` on this RTL both meet every target of that loop: slicer SNR, echo return loss enhancement, no retrain, no wrong beat and no suspect beat.
On this RTL the master's reset and retrain in its phase 1, the 500,000-symbol tracking run with the crystals 100 ppm apart, the crossed pair and the cover runs at rate steps 2 to 5 pass as well.
Resets of either end, hard and soft, receive backpressure, impulse bursts, 3 dB and 0.5 dB steps of the far-end level, a margin retrain, a rate change and the silent-line cases pass at the top level on this RTL.
Every beat whose decision used a clipped ADC sample arrives marked suspect (PAM-16 level step on this RTL).
Synthesis meets 96 MHz, the whole block lays out in one piece with positive setup and hold slack at both corners and no router DRC, the synthesized netlist replays into data mode against the bit-exact model, and it holds every output that a reset rule names low from the first cycle of a hard and of a soft reset.
The whole block and the four units that the release changes were laid out again on this RTL by the unchanged flow, with no ECO or metal change, and the tree holds no ECO script.

Still missed:

- the long reference loops 2 and 3, whose slicer SNR stays 1.2 to 4.2 dB below the model (the tracking point, an equalizer that leaves its receive-alone stage unconverged, and the master's own phase steps, with no path to the model's MMSE-optimal phase);
- loop 4, where the master reads 0.67 dB above the model's figure, which assumes 50 dB of echo return loss enhancement where the cancellers reach 57 to 63 dB, and 1.2 to 1.3 dB below the model at the measured enhancement;
- echo return loss enhancement below 50 dB for the slave with the crystals at +50 and -50 ppm (49.9 dB, with its canceller still settling), in PAM-8 (47.9 to 49.4 dB) and in PAM-16 on loop5 (40.3 to 41.1 dB);
- PAM-32 on the short loop, which needs software to lower the entry guard, and the larger constellations' level steps;
- the equivalence proof of the monitor's routed netlist, which gave no answer;
- the half-hour CI run, which took 2,477 s in the last run on a fresh clone.

These failures and every missed target are listed in `doc/known_issues.rst`, and the CI run prints its three failing checks among them as known.

## Measured results

Every figure below was measured on the RTL of this release (commit 876658a) unless the row names another design.

| figure | target | measured | make target |
|---|---|---|---|
| cold start to data mode, reference loop 1, 4 MBd | at most 300,000 symbols | 176,465 (master) and 176,411 (slave) symbols, PAM-4 | `make test-link_cold_start` (CI run on this RTL) |
| data after data mode, loop 1, 110,000 symbols both ways | error free | 109,983 and 109,938 beats in order, none wrong, none marked suspect, no retrain | `make test-link_cold_start` |
| slicer SNR in data mode, loop 1, 100,000 symbols | within 0.5 dB of the model (33.93 dB) | master 33.75 dB, slave 33.80 dB | `make test-link_cold_start` |
| echo return loss enhancement, loop 1, 100,000 symbols | at least 50 dB | master 51.9 dB, slave 51.5 dB | `make test-link_cold_start` |
| loop 1, crystals 100 ppm apart, 100,000 symbols | SNR within 0.5 dB of the model, at least 50 dB | +50/-50 ppm: master 33.67 dB and 51.1 dB, slave 33.72 dB and 49.9 dB; -50/+50 ppm: master 33.71 dB and 50.1 dB, slave 33.71 dB and 51.6 dB; no retrain, no suspect beat | `make test-link_ppm_plus`, `test-link_ppm_minus` (CI run on this RTL) |
| tracking over 500,000 symbols, loop 1, crystals 100 ppm apart, all filters adapting | mean phase within 2/128 UI of the model's MMSE-optimal phase, RMS jitter at most 1/128 UI | master -0.96/128 UI and 0.54/128 UI, slave -0.96/128 UI and 0.31/128 UI; slicer SNR 33.78 and 33.77 dB, echo return loss enhancement 53.3 and 52.2 dB, 509,983 and 509,938 beats, none wrong or suspect | `make link-targets` (`link_track`) |
| long loops at their own rates, RTL, seed 1 | data mode within 300,000 symbols, SNR within 0.5 dB of the model, at least 50 dB | loop2: data mode at 192,181 symbols, 24.66 and 25.92 dB (model 28.65 dB), 51.9 and 54.9 dB; loop3: data mode at 196,807 symbols, 24.26 and 27.27 dB (model 28.47 dB), 52.8 and 55.6 dB, then a margin retrain at about 235,000; loop4: data mode at 173,068 symbols, 30.26 and 29.98 dB (model 29.59 dB), 63.2 and 57.5 dB, no retrain, no suspect beat | `make link-loop2`, `link-loop3`, `link-loop4` |
| data constellations at 4 MBd, seed 1 | data mode held, SNR within 0.5 dB of the model, at least 50 dB | PAM-8 on loop 1: 33.69 and 33.88 dB (model 33.93 dB), 49.0 and 49.4 dB, no suspect beat; PAM-16 on loop5: 43.48 and 43.32 dB (model 44.65 dB), 41.1 and 40.6 dB, no suspect beat; PAM-32 on loop5: no data mode at the reset entry guard | `make test-link_pam8`, `test-link_pam16`, `test-link_pam32` |
| step taps against the true change of a master step, loop 1 echo | within -12 dB | -14.8, -14.8 and -14.7 dB at seeds 1 to 3 | `make test-ec_step_truth` |
| echo return loss enhancement, canceller unit on the DFE error after each master step | at least 50 dB in every window | 50.7 to 52.9 dB in five windows, 49.8 and 47.4 dB in two | `make test-ec_data_mode` |
| equalizer alone on the receiver model's loop 1 | within 0.5 dB of the model (34.01 dB at that phase) | 33.87 dB on the bit-exact model of this release | `make dfe-channel DFE_CHANNEL_ARGS="--symbols 1000000 -- window=200000"` |
| equalizer alone on loop5, PAM-16 | within 0.5 dB of the model (45.12 dB) | 44.99 dB on the bit-exact model of this release | `make dfe-channel DFE_CHANNEL_ARGS="--loop loop5 --constellation 16 --symbols 400000 --pam2-gear3 30000 --data-gear2 0 -- window=100000"` |
| 3 dB and 0.5 dB steps of the far-end level in tracking, loop 1 | no retrain, no wrong beat without the mark | pass, no retrain and no wrong beat (CI run on this RTL) | `make test-link_agc_step_master`, `test-link_agc_step_slave`, `test-link_agc_step_small` |
| reset or retrain of the master 40,000 symbols into its phase 1 | data mode again, no hang | data mode at both ends 256,663 and 256,804 symbols after the event | `make test-link_reset_phase1_master`, `test-link_retrain_phase1_master` |
| beats from a silent line after a far-end reset or a cut line | every one marked suspect | none unmarked in the seven cases (CI run on this RTL) | `make test-link_silent_reset_hard_master` and the six other `link_silent_*` tests |
| beats whose decision used a clipped ADC sample, PAM-16 level step | every one marked suspect | none unmarked (639 clipped samples at the master, 3,223 and 12,434 beats marked, the link retrains on the master's margin) | `make test-link_agc_step_master_pam16` |
| RTL against the bit-exact model, one end against a model far end | symbol for symbol | equal in all 12 replay tests of CI: `replay_master`, `replay_slave`, `replay_retrain`, `replay_reset`, `replay_master_loop5`, `replay_slave_loop5`, `replay_impulse_long`, `replay_agc_step_slave`, both crossed PAM-8 cases and both rate step 2 cases on a third of the timers (CI run on this RTL) | `make test-replay_slave` and the other `replay_*` tests of `dv/tests.mk` |
| synthesized netlist against the bit-exact model, slave end | equal at every port | equal at every cycle from cold start through data mode (symbol 175,189) and 3,065 received beats, 30,620,602 checks | `make gate-replay` |
| netlist leaving reset from unknown values | every control output known, and the outputs that a reset holds low already low in its first cycle | pass: every output known and every output that a reset rule holds low already low in the first cycle of a hard and of a soft reset, 6,640 cycles | `make gate-reset` |
| whole block synthesis, slow corner | 96 MHz | 228,515 cells and 35,850 registers; the layout estimate meets the clock with 0.27 ns to spare | `make synth` |
| whole block layout, slow and fast corners | no negative slack, every net routed, no DRC | setup 0.450 and 2.544 ns, hold 0.366 and 0.126 ns, every net routed, no router DRC, 308,381 cells | `make pnr UNIT=gdf_top` |
| unit layouts and their equivalence, slow and fast corners | no negative slack, no DRC, equal to the RTL | every unit lays out with positive slack at both corners and no router DRC, and every routed netlist but that of `gdf_mon` is proved equal to its RTL; the four units that the release changes (`gdf_seq`, `gdf_dfe`, `gdf_stream`, `gdf_tloop`) were laid out and proved again on it, the others are unchanged since the runs that the physical notes name; `gdf_mon`'s proof gave no answer in 1,800 s (2 compare points undecided), so it fails (`doc/physical.rst`, section Release sign-off) | `make pnr UNIT=...`, `make equiv UNIT=...` |
| line and branch coverage, every unit, the passing tests of `make ci` | 90% | 93.8% or more a unit, 99.4% of lines and 99.1% of branches in all (check `coverage` passes); 92 of 120 cover point bins (check `coverage-points` fails, listed) | `.ci/run` (`make coverage-report`) |
| mutants | every one killed or proved equivalent | 30 of the 32 killed, and m08 and m31 proved equivalent and waived | `.ci/run` (goals `mutant-m01` to `mutant-m34` of `make ci`) |
| CI run on this 8-core machine, fresh clone | half an hour | missed in the last run: `make ci` took 2,477 s on commit 7d0d539, 142 passed, 0 failed, 3 failing checks known; the run before, on commit a5d1a15, took 1,402 s (`doc/verification/ci.rst`) | `.ci/run` |

The schedule and timing of the CI run are in `doc/verification/ci.rst`. The layout, equivalence and gate-level figures are in `doc/physical.rst`, the proofs and coverage in `doc/verification/formal.rst`, the register tests in `doc/verification/registers.rst`, the mutant table in `doc/verification/mutants.rst`, and the loop model and the double-precision bounds in `doc/verification/channel.rst`.

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what it needs.
It runs lint, elaboration, every unit and link test, the formal proofs, the coverage report and the mutants, and ends with a line `N passed, N failed`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/gdf.f`, waivers with reasons in `rtl/lint/` and the Makefile, and a check that the register map package, header and interface tables match their generator |
| `make elab` | the synthesis tool's check for latches, loops, undriven and multiply driven nets |
| `make test` | every test of `dv/tests.mk`, with assertions on, a cycle watchdog and a random initial state |
| `make formal` | SymbiYosys proofs of the sequencer, the phase-step handshake, the streams and the register file's APB handshake |
| `make link-targets` | the 500,000-symbol tracking run and its Mueller and Mueller twin, outside CI |
| `make link-speed` | cycles a second of the link harness with and without coverage |
| `make link-extended` | the link with PAM-8, PAM-16 and PAM-32, straight and on a crossed pair, the cover runs at rate steps 6 and 7, the rate step 2 run on a third of the timers, the PAM-16 level steps and the resets in the master's phase 1, outside CI |
| `make model-link` | both ends as bit-exact models through the loop model, about a minute a cold start, with register overrides, crystals, loop, rate and constellation as plusargs (see `doc/verification/replay.rst`) |
| `make dfe-channel` | the bit-exact equalizer alone on the receiver model's sampled loop 1 against the MMSE solution at the same phase |
| `make link-loops` | cold start and data on the four reference loops, each at its own rate with its beta table, outside CI (about an hour) |
| `make coverage` | line and branch coverage of the passing tests, by unit, against 90% (check `coverage`), and the bins of the test plan's cover points (check `coverage-points`) |
| `make mutants` | the one-line fault table of `dv/mutants/`, each fault on a copy of the RTL against its catching test |
| `make synth`, `make synth-unit UNIT=gdf_ec` | synthesis at the slow corner |
| `make beta-table` | the beta table's reset values from the bit-exact front end, AGC and equalizer over a cable sweep, outside CI (about 15 minutes), and with `BETA_RATE=N` the table that software writes at rate step N |
| `make pnr UNIT=gdf_ec`, `make equiv UNIT=gdf_ec`, `make gate-reset` | layout of one unit, its equivalence proof, and the netlist leaving reset from unknown values |
| `make gate-replay` | the netlist of `make synth` as one end against the model far end, into data mode (about 20 minutes on a loaded machine, outside `make ci`) |

The whole block is past 40,000 cells, so layout runs unit by unit from the one configuration in `syn/config.mk` and the one constraint file `syn/gdf.sdc`, and once more for the whole block in one piece from the same files.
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
