#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import numpy as np  # noqa: E402

import channel  # noqa: E402
import noise  # noqa: E402
import receiver  # noqa: E402

# SCHEDULE OF THE DRIVER
PAM2_SYMBOLS = 20000
DATA_GEAR2_SYMBOLS = 10000
PAM2_LEVELS = np.array([-16.0, 16.0])
NORM_MEAN_SQUARE = 2048.0 * 2.0**14  # the AGC's reset normalization target


def colored_noise(acf, count, rng):
    """Gaussian samples whose autocorrelation is acf, through the root of its spectrum."""
    points = receiver.BOUND_POINTS
    padding = np.zeros(points - 2 * acf.size + 1)
    spectrum = np.real(np.fft.fft(np.concatenate((acf, padding, acf[:0:-1]))))
    root = np.fft.fftshift(np.real(np.fft.ifft(np.sqrt(np.maximum(spectrum, 0.0)))))
    white = rng.standard_normal(count + root.size - 1)
    return np.convolve(white, root, mode="valid")


def conditional_cm1(setup, rx, phase, old, ffe_free):
    """c[-1] that minimizes the MSE at phase with the FBF, and unless ffe_free c[-2] .. c[-23], held at old."""
    taps = rx.ffe_taps
    before = setup.peak // channel.POINTS_PER_SYMBOL + 2
    after = (setup.response.size - setup.peak) // channel.POINTS_PER_SYMBOL + 2
    h = receiver.sampled_response(setup, phase, before, after)
    symbols = np.arange(-max(after, rx.fbf_taps), taps + before)
    lag = np.arange(taps)[:, None] - symbols[None, :]
    matrix = np.where((lag >= -before) & (lag <= after), h[np.clip(lag + before, 0, h.size - 1)], 0.0)
    distance = np.abs(np.arange(taps)[:, None] - np.arange(taps)[None, :])
    covariance = matrix @ matrix.T + setup.noise_acf[distance]

    # The target is a[n] plus the held FBF's output, so the free taps make up what the old FBF misses.
    target = (symbols == 0).astype(float)
    for j in range(1, rx.fbf_taps + 1):
        target[symbols == -j] += old.fbf[j - 1]
    cross = matrix @ target
    if ffe_free:
        w = np.linalg.solve(covariance, cross)
        return w[1] / w[0]

    # g scales the held taps and the cursor together, and g c[-1] is free.
    rows = np.zeros((2, taps))
    rows[0] = old.ffe / old.ffe[0]
    rows[0, 1] = 0.0
    rows[1, 1] = 1.0
    gain, scaled = np.linalg.solve(rows @ covariance @ rows.T, rows @ cross)
    return scaled / gain


def step_ratio(setup, rx, phase):
    """Part of the full move of c[-1] for one later step that c[-1] makes while the slow taps hold."""
    old = receiver.solve(setup, phase, rx)
    new = receiver.solve(setup, phase + 1, rx)
    full = new.c_m1 - old.c_m1
    fbf_held = (conditional_cm1(setup, rx, phase + 1, old, True) - old.c_m1) / full
    ffe_held = (conditional_cm1(setup, rx, phase + 1, old, False) - old.c_m1) / full
    return full, fbf_held, ffe_held


def main(argv=None):
    parser = argparse.ArgumentParser(description="Equalizer model alone on the receiver model's sampled loop.")
    parser.add_argument("--driver", required=True, help="dfe_channel binary")
    parser.add_argument("--loop", default="loop1")
    parser.add_argument("--scenario", default="white+next")
    parser.add_argument("--phase", type=int, default=None, help="1/128 UI from the peak, the MMSE optimum if left out")
    parser.add_argument("--symbols", type=int, default=160000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--noise-scale", type=float, default=1.0, help="amplitude factor on the line noise")
    parser.add_argument("--norm-scale", type=float, default=1.0, help="mean-square factor on the normalized input")
    parser.add_argument("--white", action="store_true", help="white noise of the same power instead")
    parser.add_argument("--constellation", type=int, choices=(4, 8, 16, 32), default=4, help="data constellation")
    parser.add_argument("--pam2-gear3", type=int, default=0, help="2-PAM symbols at gear 3 before the switch")
    parser.add_argument("--data-gear2", type=int, default=DATA_GEAR2_SYMBOLS, help="data symbols at gear 2")
    parser.add_argument("--step-ratio", action="store_true", help="c[-1]'s share of a step's move with slow taps held")
    parser.add_argument("driver_args", nargs="*")
    args = parser.parse_args(argv)

    # SAMPLED LOOP AND MMSE SOLUTION
    rx = receiver.load_receiver()
    loop = next(item for item in channel.LOOPS if item.name == args.loop)
    scenario = next(item for item in receiver.SCENARIOS if item.name == args.scenario)
    rate = channel.SYMBOL_RATES[loop.rate_step]
    pulses = channel.loop_pulses(loop, rate)
    setup = receiver.setup_loop(loop, rate, rx, scenario, pulses)
    setup.noise_acf[0] -= setup.residual_echo
    setup.noise_acf *= args.noise_scale**2
    if args.white:
        setup.noise_acf[1:] = 0.0
    if args.phase is None:
        phases = range(-64, 33)
        best = min(receiver.sweep_phases(setup, rx, phases), key=lambda s: s.mmse)
    else:
        best = receiver.solve(setup, args.phase, rx)
    if args.step_ratio:
        full, fbf_held, ffe_held = step_ratio(setup, rx, best.phase)
        print(f"loop {args.loop} phase {best.phase} mmse_snr_dB {best.snr_db:.3f} c_m1 {best.c_m1:.5f} step {full:.5f}")
        print(f"ratio_fbf_held {fbf_held:.3f} ratio_fbf_and_ffe_held {ffe_held:.3f}")
        return 0
    before = setup.peak // channel.POINTS_PER_SYMBOL + 2
    after = (setup.response.size - setup.peak) // channel.POINTS_PER_SYMBOL + 2
    h = receiver.sampled_response(setup, best.phase, before, after)

    # FAR-END SYMBOLS AND LINE SAMPLES
    rng = np.random.default_rng(args.seed)
    count = args.symbols
    pam2_symbols = PAM2_SYMBOLS + args.pam2_gear3
    points = args.constellation
    data_levels = (2.0 * np.arange(points) - points + 1.0) * 32.0 / points
    levels = np.where(
        np.arange(count) < pam2_symbols, rng.choice(PAM2_LEVELS, count), rng.choice(data_levels, count)
    )
    per_level = h / np.sqrt(noise.level_power(1))
    samples = np.convolve(levels, per_level)[before : before + count]
    samples += colored_noise(setup.noise_acf, count, rng)

    # The AGC sets the normalization on the 2-PAM power, so we scale on the first symbols.
    training = samples[1000:PAM2_SYMBOLS]
    scale = np.sqrt(NORM_MEAN_SQUARE * args.norm_scale / np.mean(training**2))
    residuals = np.round(samples * scale).astype(np.int32)

    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "residuals.bin")
        np.stack((residuals, levels.astype(np.int32)), axis=1).tofile(path)
        code = int(np.log2(points)) - 1
        schedule = [f"const={code}", f"pam2_gear3={args.pam2_gear3}", f"data_gear2={args.data_gear2}"]
        run = subprocess.run([args.driver, path] + schedule + args.driver_args, capture_output=True, text=True)
    print(f"loop {args.loop} {args.scenario} phase {best.phase} mmse_snr_dB {best.snr_db:.3f} c_m1 {best.c_m1:.5f}")
    print(f"x_rms_data {np.sqrt(np.mean(residuals[pam2_symbols:].astype(float) ** 2)):.0f}")
    print(run.stdout.strip())
    if run.returncode != 0:
        print(run.stderr.strip())
    return run.returncode


if __name__ == "__main__":
    sys.exit(main())
