#!/usr/bin/env python3
import argparse
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

import channel  # noqa: E402
import pkgconst  # noqa: E402
import respfile  # noqa: E402

# NOISE CONSTANTS
WHITE_DBM_PER_HZ = -140.0  # one-sided, into 100 ohm at the receiver input
R_REFERENCE = 100.0
NEXT_COUPLING = 8.818e-14  # 1 % worst case at 49 disturbers, f in Hz
NEXT_REFERENCE_DISTURBERS = 49
NEXT_EXPONENT = 1.5
NEXT_DISTURBERS = 1
IMPULSE_RMS_V = 0.05  # at the receiver input
IMPULSE_DURATION_S = 25e-6
IMPULSE_RATE_HZ = 40.0  # mean of a Poisson process
IMPULSE_SEED = 1
IMPULSE_SPAN_SYMBOLS = 1_000_000

# TRANSMITTER
# The word is round(S * G / 128) with S = sum of SHAPE_COEF times levels, so its RMS is
# G / 128 * sqrt(level power * sum(h^2) / 4). Disturbers send our own spectrum at our own level,
# with the reset values of cfg.tx.gain and the data constellation.
TX_GAIN_CODE = pkgconst.register_default("CFG_TX", "GAIN")
CONSTELLATION = pkgconst.register_default("CFG_COMMON", "DATA_CONST")


def level_power(constellation=CONSTELLATION):
    """Mean square of PAM-M on the level grid, (2i - M + 1) * 32 / M."""
    points = 2 ** (min(constellation, 4) + 1)
    levels = (2.0 * np.arange(points) - points + 1.0) * 32.0 / points
    return float(np.mean(levels**2))


LEVEL_POWER = level_power()

# FIR GRID
FIR_TAPS = 257
DESIGN_POINTS = 1 << 14
ALIAS_FOLDS = 16


def white_psd(freq):
    """One-sided voltage PSD of the background noise at the receiver input, V^2/Hz."""
    watts = 10.0 ** (WHITE_DBM_PER_HZ / 10.0) * 1e-3
    return np.full(np.shape(freq), watts * R_REFERENCE)


def next_coupling(freq, disturbers=NEXT_DISTURBERS):
    scale = (disturbers / NEXT_REFERENCE_DISTURBERS) ** 0.6
    return NEXT_COUPLING * scale * np.abs(freq) ** NEXT_EXPONENT


SHAPE_TAPS = np.array(pkgconst.require(["SHAPE_COEF"])["SHAPE_COEF"], dtype=float)


def fir_response(taps, freq, spacing):
    """Sum of taps[n] exp(-j 2 pi f n spacing), by Horner's rule."""
    delay = np.exp(-2j * np.pi * np.asarray(freq, dtype=float) * spacing)
    out = np.zeros(delay.shape, dtype=complex)
    for tap in taps[::-1]:
        out = out * delay + tap
    return out


def word_rms(gain_code=TX_GAIN_CODE, level_power=LEVEL_POWER):
    return gain_code / 128.0 * np.sqrt(level_power * np.sum(SHAPE_TAPS**2) / 4.0)


def shaping_response(freq, symbol_rate):
    spacing = 1.0 / (channel.DAC_PER_SYMBOL * symbol_rate)
    return fir_response(SHAPE_TAPS, freq, spacing), SHAPE_TAPS


def transmit_psd(freq, symbol_rate, rms=None):
    """One-sided PSD at a matched line of the transmitter sending white symbols, V^2/Hz."""
    rms = word_rms() if rms is None else rms
    shape, taps = shaping_response(freq, symbol_rate)
    # word variance is level variance * k^2 * sum(taps^2) / 4, so k^2 * level variance is:
    scaled = 4.0 * rms**2 / np.sum(taps**2)
    volts_per_lsb = channel.DAC_FULL_SCALE_V / channel.DAC_FULL_SCALE_LSB
    hold = channel.zero_order_hold(freq, 1.0 / (channel.DAC_PER_SYMBOL * symbol_rate))
    recon = channel.lowpass(freq, channel.LPF_CORNER * symbol_rate)
    two_sided = symbol_rate * scaled * np.abs(shape * volts_per_lsb * hold * recon) ** 2
    return 2.0 * two_sided


def next_psd(freq, symbol_rate, disturbers=NEXT_DISTURBERS, rms=None):
    return transmit_psd(freq, symbol_rate, rms) * next_coupling(freq, disturbers)


def sampled_psd(line_psd, symbol_rate, freq):
    """One-sided PSD after the anti-alias low-pass, folded at the ADC rate."""
    sample_rate = channel.DAC_PER_SYMBOL * symbol_rate
    total = np.zeros_like(freq)
    for fold in range(-ALIAS_FOLDS, ALIAS_FOLDS + 1):
        shifted = np.abs(freq + fold * sample_rate)
        total += line_psd(shifted) * np.abs(channel.lowpass(shifted, channel.LPF_CORNER * symbol_rate)) ** 2
    return total


def design_fir(target_psd, sample_rate, taps=FIR_TAPS):
    """Linear-phase FIR whose output, driven by unit-variance white samples, has the target one-sided PSD."""
    freq = np.fft.rfftfreq(DESIGN_POINTS, 1.0 / sample_rate)
    amplitude = np.sqrt(np.maximum(target_psd(freq), 0.0) * sample_rate / 2.0)
    impulse = np.fft.irfft(amplitude, DESIGN_POINTS)
    half = taps // 2
    centred = np.concatenate((impulse[-half:], impulse[: half + 1]))
    return centred * np.kaiser(taps, 8.0)


def fir_psd(fir, sample_rate, freq):
    response = fir_response(fir, freq, 1.0 / sample_rate)
    return 2.0 / sample_rate * np.abs(response) ** 2


def noise_firs(symbol_rate, disturbers=NEXT_DISTURBERS, rms=None):
    sample_rate = channel.DAC_PER_SYMBOL * symbol_rate

    def white(freq):
        return sampled_psd(white_psd, symbol_rate, freq)

    def crosstalk(freq):
        return sampled_psd(lambda f: next_psd(f, symbol_rate, disturbers, rms), symbol_rate, freq)

    white_fir = design_fir(white, sample_rate)
    next_fir = design_fir(crosstalk, sample_rate)
    burst_fir = white_fir / np.sqrt(np.sum(white_fir**2))
    return {
        "sample_rate": sample_rate,
        "white": white_fir,
        "next": next_fir,
        "burst": burst_fir,
        "white_psd": white,
        "next_psd": crosstalk,
    }


def impulse_schedule(symbol_rate, span_symbols=IMPULSE_SPAN_SYMBOLS, seed=IMPULSE_SEED):
    """Burst start and length in ADC samples, Poisson arrivals."""
    rng = np.random.default_rng(seed)
    sample_rate = channel.DAC_PER_SYMBOL * symbol_rate
    span = span_symbols * channel.DAC_PER_SYMBOL
    length = int(round(IMPULSE_DURATION_S * sample_rate))
    starts = []
    time = 0.0
    while True:
        time += rng.exponential(1.0 / IMPULSE_RATE_HZ)
        start = int(time * sample_rate)
        if start + length > span:
            break
        starts.append(start)
    return starts, length


# CHECKS
def check_firs(checks, rate_step, symbol_rate, firs):
    tag = f"rate {rate_step}"
    fs = firs["sample_rate"]
    freq = np.linspace(0.02, 0.98, 200) * fs / 2.0
    for label in ("white", "next"):
        fir = firs[label]
        checks.expect(np.allclose(fir, fir[::-1]), f"{tag} {label} FIR is symmetric")
        target = firs[f"{label}_psd"](freq)
        achieved = fir_psd(fir, fs, freq)
        band = target >= 1e-3 * np.max(target)
        error = np.max(np.abs(10.0 * np.log10(achieved[band] / target[band])))
        checks.expect(error < 0.5, f"{tag} {label} PSD within 0.5 dB of the target down to -30 dB ({error:.2f} dB)")
        floor = np.max(np.abs(achieved[~band] - target[~band]), initial=0.0) / np.max(target)
        checks.expect(floor < 1e-4, f"{tag} {label} PSD error below -40 dB of the peak elsewhere")
        fine = np.linspace(0.0, fs / 2.0, 20001)
        power_target = np.trapezoid(firs[f"{label}_psd"](fine), fine)
        power_fir = np.sum(fir**2)
        ratio = 10.0 * np.log10(power_fir / power_target)
        checks.expect(abs(ratio) < 0.2, f"{tag} {label} variance within 0.2 dB of the PSD integral ({ratio:.3f} dB)")
    checks.expect(abs(np.sum(firs["burst"] ** 2) - 1.0) < 1e-12, f"{tag} burst FIR has unit gain")

    # white level, anti-alias noise bandwidth of a second-order Butterworth is pi/(2 sqrt(2)) times its corner
    expected = white_psd(0.0) * np.pi / (2.0 * np.sqrt(2.0)) * channel.LPF_CORNER * symbol_rate
    ratio = 10.0 * np.log10(np.sum(firs["white"] ** 2) / expected)
    checks.expect(abs(ratio) < 0.3, f"{tag} white variance matches the anti-alias noise bandwidth ({ratio:.3f} dB)")

    # NEXT slope between 100 kHz and 200 kHz, where the filters are flat, is close to f^1.5
    if symbol_rate >= 2e6:
        f = np.array([100e3, 200e3])
        shape, _ = shaping_response(f, symbol_rate)
        slope = 10.0 * np.log10(next_psd(f[1:], symbol_rate) / next_psd(f[:1], symbol_rate))[0]
        flat = 20.0 * np.log10(abs(shape[1] / shape[0]))
        checks.expect(abs(slope - flat - 15.0 * np.log10(2.0)) < 0.1, f"{tag} NEXT rises 4.5 dB an octave")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Noise shaping filters and impulse bursts.")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--disturbers", type=int, default=NEXT_DISTURBERS)
    parser.add_argument("--tx-gain", type=int, default=TX_GAIN_CODE, help="disturber cfg.tx.gain, Q1.7 code")
    parser.add_argument("--constellation", type=int, default=CONSTELLATION, help="disturber constellation code")
    args = parser.parse_args(argv)

    os.makedirs(args.out, exist_ok=True)
    checks = channel.Checks()
    entries = []
    print("rate white_uV_rms next_uV_rms bursts burst_samples")
    for rate_step, symbol_rate in enumerate(channel.SYMBOL_RATES):
        firs = noise_firs(symbol_rate, args.disturbers, float(word_rms(args.tx_gain, level_power(args.constellation))))
        check_firs(checks, rate_step, symbol_rate, firs)
        for label in ("white", "next", "burst"):
            name = f"noise_{label}_rate{rate_step}.f64"
            respfile.write(
                os.path.join(args.out, name),
                respfile.KIND_NOISE_FIR,
                channel.DAC_PER_SYMBOL,
                symbol_rate,
                firs["sample_rate"],
                firs[label],
                rate_step=rate_step,
            )
            entries.append((name, label, 0, rate_step, symbol_rate, firs["sample_rate"], firs[label].size))
        starts, length = impulse_schedule(symbol_rate)
        name = f"impulse_rate{rate_step}.txt"
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write(f"# rms_v {IMPULSE_RMS_V} length_samples {length} rate_hz {IMPULSE_RATE_HZ} seed {IMPULSE_SEED}\n")
            handle.write("# start_adc_sample\n")
            for start in starts:
                handle.write(f"{start}\n")
        checks.expect(len(starts) > 0, f"rate {rate_step} schedule holds bursts")
        print(
            f"{rate_step:4d} {1e6 * np.sqrt(np.sum(firs['white'] ** 2)):12.2f}"
            f" {1e6 * np.sqrt(np.sum(firs['next'] ** 2)):11.2f} {len(starts):6d} {length:13d}"
        )
    channel.write_manifest(os.path.join(args.out, "noise_manifest.txt"), entries)
    return checks.finish("noise")


if __name__ == "__main__":
    sys.exit(main())
