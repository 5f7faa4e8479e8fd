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
- Receive front end with PGA gain undo, DC removal and a decimating matched filter at the selected sample phase, and an AGC with equalizer input normalization and a loop attenuation estimate.
- 240-tap echo canceller: twelve lanes that update and sum every tap in 20 clocks, sign-data LMS with gears, leakage and an error clip, pairing by symbol index and a realign at UI wraps.
- 24-tap FFE with the cursor fixed at 1.0 on its oldest tap, a scalar gain on two pipelined 16x16 multipliers, a 96-tap FBF in which the newest decision enters last, a slicer for every constellation and sign-error LMS with gears and leakage.
- Mueller and Mueller and equalizer-based (c[-1] + beta) timing error detectors with a hitless handover and beta ramp, and a PI timing loop with an NCO of 32 fractional UI bits issuing 1/128 UI steps with one outstanding.
- Four-phase activation for both roles with in-band ready, echo-converged and switch patterns, timers, retrain from any state through a quiet state, and crossed-pair detection.
- AXI4-Stream ports at one symbol's bits a beat with idle on underrun, overflow counting and suspect marks, APB4 registers with shadowed rate and constellation, a beta table, saturation counters and interrupts, and a coefficient snapshot of all 360 coefficients.

The specification is in `doc/spec/` (one section a unit, every word length, rounding and saturation point), the ports and registers in `doc/interface.rst`, and the software header in `sw/gdf_regs.h`.

## Status

Both ends train from cold start to data mode over the loop model and pass data, but the link does not yet hold data mode for the length of the target runs.
The master's timing loop keeps stepping in tracking, and each step costs echo cancellation, so its slicer SNR falls until the margin monitor retrains the link.
Most link tests therefore fail after data mode is reached, and the tests that end within the first 26,000 symbols of data (receive backpressure, the impulse burst, both hard resets and the soft reset of the master) pass.
These failures and every missed target are listed in `doc/known_issues.rst`, and the run prints them as known.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| cold start to data mode, reference loop 1, 4 MBd | at most 300,000 symbols | 103,900 symbols (PAM-4), both ends | `make test-link_cold_start` |
| data after data mode | error free | 9,889 and 9,935 beats in order with no unmarked error in the first 10,000 symbols, then a margin retrain | `make test-link_cold_start` |
| slicer SNR in data mode, loop 1 | within 0.5 dB of the model (33.9 dB) | slave 27.0 to 29.5 dB, master 24.0 to 28.0 dB | `make test-link_cold_start LINK_ARGS=+trace=2000` |
| echo return loss enhancement, canceller unit on a synthetic echo | at least 50 dB after activation | 67 dB, equal to the model | `make test-ec_converge` |
| echo return loss enhancement in the link, loop 1, first 3,000 symbols of data | at least 50 dB | master 34.3 dB, slave 41.5 dB | `make test-link_cold_start LINK_ARGS=+traffic=3000` |
| mean sampling phase against the model's optimum, loop 1 | within 2/128 UI | master +40.9/128 UI, slave +43.1/128 UI, jitter 0.5 and 0.3/128 UI over 3,000 symbols | `make link-targets` for the 500,000-symbol run |
| Mueller and Mueller tracking drift, loop 1, 500,000 symbols, crystals 100 ppm apart | printed beside the phase target | master -23.0/128 UI, slave -17.2/128 UI from the first to the last tenth, data held throughout at 31.7 dB SNR | `make link-targets` |
| RTL against the bit-exact model, one end against a model far end | symbol for symbol | equal at every cycle: slave through data mode (114,000 symbols), master through phase 3B (130,000 symbols) | `make test-replay_slave test-replay_master` |
| synthesized netlist against the bit-exact model, slave end | equal at every port | equal at every cycle from cold start through data mode (symbol 214,573) and 3,013 received beats, in 500 to 750 s | `make gate-replay` |
| whole block synthesis, slow corner | 96 MHz | 143,562 cells, met by the layout estimate with 0.04 ns to spare | `make synth` |
| unit layouts, slow and fast corners | no negative slack, no DRC | every unit met (see `doc/physical.rst`) | `make pnr UNIT=...` |
| link harness throughput, two ends | | 50,000 to 90,000 cycles a second in Verilator | `make test-link_cold_start` |
| register file line and branch coverage, register tests alone | 90% | 100% of 241 lines and 53 branches | `make coverage-report` after the `regs_*` tests |
| link harness throughput, two ends, on a loaded machine | | 14,000 to 22,000 cycles a second with coverage, 37,000 to 43,000 without (see `doc/verification/link.rst`) | `make link-speed` |
| CI run on this 8-core machine, fresh clone | half an hour | 770 s for `make ci` | `.ci/run` |

The layout, equivalence and gate-level figures are in `doc/physical.rst`, the proofs and coverage in `doc/verification/formal.rst`, the register tests in `doc/verification/registers.rst`, the mutant table in `doc/verification/mutants.rst`, and the loop model and the double-precision bounds in `doc/verification/channel.rst`.

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what it needs.
It runs lint, elaboration, every unit and link test, the formal proofs, the coverage report and the mutants, and ends with a line `N passed, N failed`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/gdf.f`, waivers with reasons in `rtl/lint/` and the Makefile |
| `make elab` | the synthesis tool's check for latches, loops, undriven and multiply driven nets |
| `make test` | every test of `dv/tests.mk`, with assertions on, a cycle watchdog and a random initial state |
| `make formal` | SymbiYosys proofs of the sequencer, the phase-step handshake and the streams |
| `make coverage` | line and branch coverage of the passing tests, by unit, against 90% |
| `make link-targets` | the 500,000-symbol tracking run and its Mueller and Mueller twin, outside CI |
| `make link-speed` | cycles a second of the link harness with and without coverage |
| `make coverage` | line and branch coverage of the passing tests, by unit, against 90%, and the bins of the test plan's cover points |
| `make mutants` | the one-line fault table of `dv/mutants/`, each fault on a copy of the RTL against its catching test |
| `make synth`, `make synth-unit UNIT=gdf_ec` | synthesis at the slow corner |
| `make beta-table` | the beta table's reset values from the bit-exact front end, AGC and equalizer over a cable sweep, outside CI (about 15 minutes) |
| `make pnr UNIT=gdf_ec`, `make equiv UNIT=gdf_ec`, `make gate-reset` | layout of one unit, its equivalence proof, and the netlist leaving reset from unknown values |
| `make gate-replay` | the netlist of `make synth` as one end against the model far end, into data mode (about 15 minutes, outside `make ci`) |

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
