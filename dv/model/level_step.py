#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import channel
import noise
import receiver

MARGIN_DB = {1: 24.0, 3: 36.3}  # the monitor's margin threshold at the reset value, PAM-4 and PAM-16
STEPS_DB = (3.0, -3.0, 0.5, -0.5)


def error_parts(setup, solution, rx):
    """Noise and the rest of the MMSE at the solution, both at unit symbol power."""
    lags = np.abs(np.arange(rx.ffe_taps)[:, None] - np.arange(rx.ffe_taps)[None, :])
    noise_part = float(solution.ffe @ setup.noise_acf[lags] @ solution.ffe)
    return noise_part, solution.mmse - noise_part


def main():
    parser = argparse.ArgumentParser(description="Slicer MSE across a step of the far-end level.")
    parser.add_argument("--cases", default="loop1:1,loop5:3", help="loop:constellation code pairs")
    args = parser.parse_args()
    rx = receiver.load_receiver()
    loops = {loop.name: loop for loop in channel.LOOPS}
    scenario = receiver.SCENARIOS[1]
    for case in args.cases.split(","):
        name, code = case.split(":")
        code = int(code)
        receiver.DATA_LEVEL_POWER = noise.level_power(code)
        receiver.TRANSMIT_WORD_RMS = float(noise.word_rms(noise.TX_GAIN_CODE, receiver.DATA_LEVEL_POWER))
        loop = loops[name]
        rate = channel.SYMBOL_RATES[loop.rate_step]
        setup = receiver.setup_loop(loop, rate, rx, scenario)
        best = receiver.analyse(setup, rx).tracking
        noise_part, rest = error_parts(setup, best, rx)
        feedback = 1.0 + float(np.sum(best.fbf**2))  # E[(a + F)^2] at unit symbol power
        margin = 10.0 ** (-MARGIN_DB[code] / 10.0)

        # Gain error that alone takes the MSE to the margin threshold
        room = max(margin - best.mmse, 0.0)
        tolerance = 20.0 * np.log10(1.0 + np.sqrt(room / feedback))
        print(
            f"{name} {scenario.name} code {code}: SNR {best.snr_db:.2f} dB, noise {10 * np.log10(noise_part):.2f} dB, "
            f"E[(a+F)^2] {feedback:.3f}, a gain error of {tolerance:.2f} dB reaches the margin threshold"
        )
        for step_db in STEPS_DB:
            k = 10.0 ** (step_db / 20.0)
            ideal = rest + noise_part / k**2
            scaled = receiver.LoopSetup(**{**setup.__dict__, "response": setup.response * k})
            again = receiver.solve(scaled, best.phase, rx)
            held = (k - 1.0) ** 2 * feedback + k**2 * rest + noise_part
            print(
                f"  step {step_db:+.1f} dB: g ideal {-10 * np.log10(ideal):.2f} dB, equalizer solved again "
                f"{again.snr_db:.2f} dB, g held {-10 * np.log10(held):.2f} dB"
            )
    return 0


if __name__ == "__main__":
    sys.exit(main())
