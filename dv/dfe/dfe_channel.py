#!/usr/bin/env python3
import argparse
import dataclasses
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
GEAR_TIMES = (4000, 12000, 32000)  # the sequencer's reset gear times of a receive-alone stage
RESET_SHIFTS = ((1, 1, 2, 6), (4, 5, 6, 10), (4, 5, 6, 10))  # FFE, FBF and g shifts a gear
G_INIT = 2.0
SCRAMBLER_GUARD_RUN = 24
IDLE_WORD = 0xFFFF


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


def filter_sizes(duplex, rx):
    """MMSE SNR at the tracking optimum and the MMSE-optimal phase for other FFE and FBF sizes."""
    result = receiver.analyse(duplex, rx)
    phases = (result.tracking.phase, result.best_feasible.phase)
    for ffe, fbf in ((rx.ffe_taps, rx.fbf_taps), (48, rx.fbf_taps), (rx.ffe_taps, 160), (64, 200)):
        sized = dataclasses.replace(rx, ffe_taps=ffe, fbf_taps=fbf)
        snr = [receiver.solve(duplex, phase, sized).snr_db for phase in phases]
        print(f"ffe {ffe} fbf {fbf} tracking {phases[0]} snr_dB {snr[0]:.2f} optimum {phases[1]} snr_dB {snr[1]:.2f}")
    acf = duplex.noise_acf.copy()
    acf[0] -= duplex.residual_echo
    snr = [receiver.solve(duplex, phase, rx, acf).snr_db for phase in phases]
    print(f"no residual echo tracking {phases[0]} snr_dB {snr[0]:.2f} optimum {phases[1]} snr_dB {snr[1]:.2f}")


def scrambled_levels(count, word):
    """2-PAM levels of the transmitter's scrambler and guard fed with a repeated 16-bit input word."""
    taps = (2, 5, 8, 16, 21, 23)
    history = [0] * 24  # history[i] is h[i], the scrambled bit i symbols back
    run = 0
    previous = 0
    out = np.empty(count)
    for n in range(count):
        bit = (word >> (15 - n % 16)) & 1
        guard = int(run == SCRAMBLER_GUARD_RUN)
        scrambled = bit ^ guard
        for tap in taps:
            scrambled ^= history[tap]
        run = 1 if guard or scrambled != previous else run + 1
        previous = scrambled
        history = [0, scrambled] + history[1:23]
        out[n] = 16.0 if scrambled else -16.0
    return out


def pick_phase(setup, duplex, rx, name):
    """A phase by name (lock, tracking, optimum) or in 1/128 UI from the peak, solved on setup.

    The named phases are those of the receiver model's results, found on the full-duplex setup.
    """
    if name in ("lock", "tracking", "optimum"):
        result = receiver.analyse(duplex, rx)
        chosen = {"lock": result.at_lock, "tracking": result.tracking, "optimum": result.best_feasible}[name]
        phase = (chosen or result.tracking).phase
    else:
        phase = int(name)
    return receiver.solve(setup, phase, rx)


def gear_schedule(receive_alone, pam2_gear3=0, data_gear2=DATA_GEAR2_SYMBOLS):
    if receive_alone:
        return lambda n: 0 if n < GEAR_TIMES[0] else 1 if n < GEAR_TIMES[1] else 2 if n < GEAR_TIMES[2] else 3

    # 2-PAM at gear 3 before the switch, then data at gear 2 again
    pam2_end = PAM2_SYMBOLS + pam2_gear3
    return lambda n: (
        0 if n < 4000 else 1 if n < 8000 else 2 if n < PAM2_SYMBOLS else 3 if n < pam2_end else 2 if n < pam2_end + data_gear2 else 3
    )


def run_driver(driver, residuals, levels, driver_args):
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "residuals.bin")
        np.stack((residuals, levels.astype(np.int32)), axis=1).tofile(path)
        return subprocess.run([driver, path] + driver_args, capture_output=True, text=True)


def figure(text, key):
    for line in reversed(text.splitlines()):
        words = line.split()
        if key in words:
            return words[words.index(key) + 1]
    return "missing"


def main(argv=None):
    parser = argparse.ArgumentParser(description="Equalizer model alone on the receiver model's sampled loop.")
    parser.add_argument("--driver", required=True, help="dfe_channel binary")
    parser.add_argument("--loop", default="loop1")
    parser.add_argument("--scenario", default="white+next")
    parser.add_argument("--phase", default=None, help="lock, tracking, optimum or 1/128 UI from the peak")
    parser.add_argument("--symbols", type=int, default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--noise-scale", type=float, default=1.0, help="amplitude factor on the line noise")
    parser.add_argument("--norm-scale", type=float, default=1.0, help="mean-square factor on the normalized input")
    parser.add_argument("--white", action="store_true", help="white noise of the same power instead")
    parser.add_argument("--constellation", type=int, choices=(4, 8, 16, 32), default=4, help="data constellation")
    parser.add_argument("--pam2-gear3", type=int, default=0, help="2-PAM symbols at gear 3 before the switch")
    parser.add_argument("--data-gear2", type=int, default=DATA_GEAR2_SYMBOLS, help="data symbols at gear 2")
    parser.add_argument("--step-ratio", action="store_true", help="c[-1]'s share of a step's move with slow taps held")
    parser.add_argument("--sizes", action="store_true", help="the model's SNR with other filter sizes and no residual echo")
    parser.add_argument("--receive-alone", action="store_true", help="2-PAM with no echo at the stage's gear times")
    parser.add_argument(
        "--silence", help="FROM,TO[,NOISE]: the far end sends nothing over these symbols, with the line noise scaled by NOISE"
    )
    parser.add_argument("--lms", choices=("sign", "full"), help="the double-precision LMS instead of the model")
    parser.add_argument("--train", type=int, default=0, help="decisions replaced by the sent levels, -1 for all")
    parser.add_argument("--idle", action="store_true", help="scrambled idle in place of random 2-PAM")
    parser.add_argument("--word", type=lambda text: int(text, 0), default=IDLE_WORD, help="input word of --idle")
    parser.add_argument("--bisect", action="store_true", help="every stage of the bisection at the lock, the tracking optimum and the MMSE-optimal phase")
    parser.add_argument("driver_args", nargs="*")
    args = parser.parse_args(argv)
    alone = args.receive_alone or args.bisect
    count = args.symbols or (60000 if alone else 160000)
    pam2_symbols = PAM2_SYMBOLS + args.pam2_gear3
    points = 2 if alone else args.constellation
    data_levels = (2.0 * np.arange(points) - points + 1.0) * 32.0 / points

    # SAMPLED LOOP AND PHASES
    rx = receiver.load_receiver()
    loop = next(item for item in channel.LOOPS if item.name == args.loop)
    scenario = next(item for item in receiver.SCENARIOS if item.name == args.scenario)
    rate = channel.SYMBOL_RATES[loop.rate_step]
    pulses = channel.loop_pulses(loop, rate)
    setup = receiver.setup_loop(loop, rate, rx, scenario, pulses, receive_alone=alone)
    duplex = receiver.setup_loop(loop, rate, rx, scenario, pulses)
    if args.sizes:
        filter_sizes(duplex, rx)
        return 0
    if not alone:
        setup.noise_acf[0] -= setup.residual_echo
    setup.noise_acf *= args.noise_scale**2
    if args.white:
        setup.noise_acf[1:] = 0.0
    if args.bisect:
        names = ("lock", "tracking", "optimum")
    elif args.phase is None:
        names = ("optimum",) if alone else (None,)
    else:
        names = (args.phase,)

    failed = 0
    for name in names:
        if name is None:
            best = min(receiver.sweep_phases(setup, rx, range(-64, 33)), key=lambda s: s.mmse)
        else:
            best = pick_phase(setup, duplex, rx, name)
        if args.step_ratio:
            full, fbf_held, ffe_held = step_ratio(setup, rx, best.phase)
            print(f"loop {args.loop} phase {best.phase} mmse_snr_dB {best.snr_db:.3f} c_m1 {best.c_m1:.5f} step {full:.5f}")
            print(f"ratio_fbf_held {fbf_held:.3f} ratio_fbf_and_ffe_held {ffe_held:.3f}")
            continue
        before = setup.peak // channel.POINTS_PER_SYMBOL + 2
        after = (setup.response.size - setup.peak) // channel.POINTS_PER_SYMBOL + 2
        h = receiver.sampled_response(setup, best.phase, before, after)

        # FAR-END SYMBOLS AND LINE SAMPLES
        rng = np.random.default_rng(args.seed)
        if alone and (args.idle or args.bisect):
            levels = scrambled_levels(count, args.word)
            rng.choice(PAM2_LEVELS, count)  # the draw keeps the noise of the random-symbol runs
        elif alone:
            levels = rng.choice(PAM2_LEVELS, count)
        if alone:
            per_level = h / np.sqrt(noise.level_power(0))
        else:
            levels = np.where(
                np.arange(count) < pam2_symbols, rng.choice(PAM2_LEVELS, count), rng.choice(data_levels, count)
            )
            per_level = h / np.sqrt(noise.level_power(1))
        line_noise = colored_noise(setup.noise_acf, count, rng)
        samples = np.convolve(levels, per_level)[before : before + count] + line_noise

        # The AGC sets the normalization on the 2-PAM power, so we scale on the first symbols.
        training = samples[1000:PAM2_SYMBOLS]
        scale = np.sqrt(NORM_MEAN_SQUARE * args.norm_scale / np.mean(training**2))

        # A silent far end keeps the normalization it was latched with, and the tails of its last pulses.
        if args.silence:
            fields = args.silence.split(",")
            first, last = int(fields[0]), int(fields[1])
            silent = (np.arange(count) >= first) & (np.arange(count) < last)
            line_noise[silent] *= float(fields[2]) if len(fields) > 2 else 1.0
            samples = np.convolve(np.where(silent, 0.0, levels), per_level)[before : before + count] + line_noise
            print(f"x_rms_silence {np.sqrt(np.mean((line_noise[silent] * scale) ** 2)):.1f}")
        residuals = np.round(samples * scale).astype(np.int32)
        print(
            f"loop {args.loop} {args.scenario} phase {name or 'best'} {best.phase} mmse_snr_dB {best.snr_db:.3f}"
            f" c_m1 {best.c_m1:.5f}"
        )
        if alone:
            print(f"x_rms {np.sqrt(np.mean(residuals.astype(float) ** 2)):.0f}")
        else:
            print(f"x_rms_data {np.sqrt(np.mean(residuals[pam2_symbols:].astype(float) ** 2)):.0f}")

        # STAGES
        window = 20000 if alone else 100000
        if alone:
            base = list(args.driver_args) + ["alone=1", f"window={window}"]
        else:
            code = int(np.log2(points)) - 1
            base = [f"const={code}", f"pam2_gear3={args.pam2_gear3}", f"data_gear2={args.data_gear2}"]
            base += list(args.driver_args)
        if args.bisect:
            stages = [
                ("lms sign", "sign", 0, []),
                ("lms full", "full", 0, []),
                ("lms sign, sent levels", "sign", -1, []),
                ("model", None, 0, []),
                ("model, sent levels", None, -1, []),
                ("model, unbounded", None, 0, ["unbounded=1"]),
                ("model, unbounded, sent levels", None, -1, ["unbounded=1"]),
                ("model, regenerated reference", None, 0, ["reference=1"]),
            ]
        else:
            stages = [("run", args.lms, args.train, [])]
        for label, lms, train, extra in stages:
            if lms:
                gear_of = gear_schedule(alone, args.pam2_gear3, args.data_gear2)
                run = receiver.lms_equalize(
                    residuals.astype(float), levels, gear_of, RESET_SHIFTS, G_INIT, lms == "full", train, window, points
                )
                for last, snr, wrong in run.blocks:
                    print(f"  to {last} snr_dB {snr:.2f} wrong {wrong}")
                print(
                    f"stage {label}: snr_sent_dB {run.snr_db:.3f} snr_decided_dB {run.decided_db:.3f} wrong {run.wrong}"
                    f" c_m1 {run.c_m1:.5f} g {run.gain:.4f}"
                )
                continue
            command = base + extra + ([f"train={train}"] if train else [])
            result = run_driver(args.driver, residuals, levels, command)
            if not args.bisect:
                print(result.stdout.strip())
            if result.returncode not in (0, 3):
                print(result.stderr.strip())
                failed = 1
            print(
                f"stage {label}: snr_sent_dB {figure(result.stdout, 'snr_sent_dB')}"
                f" snr_decided_dB {figure(result.stdout, 'snr_nominal_dB')}"
                f" wrong {figure(result.stdout, 'wrong')} clamp_hits {figure(result.stdout, 'clamp_hits')}"
                f" cm1 {figure(result.stdout, 'cm1')}"
            )
            if not args.bisect and result.returncode != 0:
                failed = result.returncode
    return failed


if __name__ == "__main__":
    sys.exit(main())
