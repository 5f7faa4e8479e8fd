#!/usr/bin/env python3
import argparse
import os
import sys
from dataclasses import dataclass

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

import respfile  # noqa: E402

# CABLE CONSTANTS
# Two-port RLGC model of PE-insulated (PIC) pairs, per km: 26 AWG (0.4 mm) and 24 AWG (0.5 mm).
CABLES = {
    "pe04": dict(
        roc=286.17578,
        ac=0.14769620,
        l0=675.36888e-6,
        linf=488.95186e-6,
        b=0.92930728,
        fm=806.33863e3,
        cinf=49e-9,
        g0=43e-9,
        ge=0.70,
    ),
    "pe05": dict(
        roc=174.55888,
        ac=0.053073481,
        l0=617.29539e-6,
        linf=478.97099e-6,
        b=1.1529766,
        fm=553.760e3,
        cinf=50e-9,
        g0=234.87476e-15,
        ge=1.38,
    ),
}
GAUGE_MM = {"pe04": 0.4, "pe05": 0.5}

# FRONT END
R_SOURCE = 100.0  # line driver output impedance
R_LOAD = 100.0  # receiver input impedance
Z_NOMINAL = 135.0  # hybrid balance, resistive
XFMR_CORNER_HZ = 20e3
L_MAG = (R_SOURCE * R_LOAD / (R_SOURCE + R_LOAD)) / (2.0 * np.pi * XFMR_CORNER_HZ)
LPF_CORNER = 0.6  # times the symbol rate, reconstruction and anti-alias
DAC_FULL_SCALE_LSB = 8192
DAC_FULL_SCALE_V = 1.0  # at the line into a matched load
ADC_FULL_SCALE_LSB = 2048
ADC_FULL_SCALE_V = 1.0  # at the PGA input at 0 dB
PGA_STEP_DB = 0.75
PGA_CODES = 64

# RATES AND GRID
SYMBOL_RATES = (4.0e6, 3.0e6, 2.4e6, 2.0e6, 1.5e6, 1.0e6, 0.75e6, 0.5e6)
DAC_PER_SYMBOL = 4
POINTS_PER_DAC = 128
POINTS_PER_SYMBOL = DAC_PER_SYMBOL * POINTS_PER_DAC
ECHO_SYMBOLS = 240
DECAY_DB = 70.0
TAIL_DB = -60.0  # far-end energy left past the end of the file
FFT_POINTS = 1 << 20


@dataclass(frozen=True)
class Loop:
    name: str
    cable: str
    length_m: float
    rate_step: int = 0  # the rate the loop is specified and modelled at


LOOPS = (
    Loop("loop1", "pe05", 750.0, 0),
    Loop("loop2", "pe04", 1500.0, 3),
    Loop("loop3", "pe05", 3000.0, 5),
    Loop("loop4", "pe05", 4000.0, 7),
    Loop("loop5", "pe05", 150.0, 0),
)


# LINE
def rlgc(freq, cable):
    p = CABLES[cable]
    f = np.asarray(freq, dtype=float)
    resistance = (p["roc"] ** 4 + p["ac"] * f**2) ** 0.25
    ratio = (f / p["fm"]) ** p["b"]
    inductance = (p["l0"] + p["linf"] * ratio) / (1.0 + ratio)
    conductance = p["g0"] * f ** p["ge"]
    capacitance = p["cinf"] * np.ones_like(f)
    return resistance / 1e3, inductance / 1e3, conductance / 1e3, capacitance / 1e3


def propagation(freq, cable):
    r, l, g, c = rlgc(freq, cable)
    w = 2.0 * np.pi * np.asarray(freq, dtype=float)
    series = r + 1j * w * l
    shunt = g + 1j * w * c
    return np.sqrt(series * shunt), np.sqrt(series / shunt)


def line_abcd(freq, cable, length):
    gamma, z0 = propagation(freq, cable)
    x = gamma * length
    return np.cosh(x), z0 * np.sinh(x), np.sinh(x) / z0, np.cosh(x)


def line_terminated(freq, cable, length, z_term):
    """Input impedance and voltage ratio V_out/V_in of a line ending in z_term."""
    gamma, z0 = propagation(freq, cable)
    x = gamma * length
    tanh = np.tanh(x)
    z_in = z0 * (z_term + z0 * tanh) / (z0 + z_term * tanh)
    decay = np.exp(-x)
    decay2 = decay * decay
    ratio = z_term * 2.0 * decay / (z_term * (1.0 + decay2) + z0 * (1.0 - decay2))
    return z_in, ratio


def attenuation_db(freq, cable, length):
    gamma, _ = propagation(freq, cable)
    return 20.0 / np.log(10.0) * np.real(gamma) * length


def insertion_loss_db(freq, cable, length):
    a, b, c, d = line_abcd(freq, cable, length)
    with_line = R_LOAD / (a * R_LOAD + b + R_SOURCE * (c * R_LOAD + d))
    direct = R_LOAD / (R_SOURCE + R_LOAD)
    return -20.0 * np.log10(np.abs(with_line / direct))


# FRONT END TRANSFERS
def parallel(*impedances):
    return 1.0 / sum(1.0 / z for z in impedances)


def magnetizing(freq):
    return 1j * 2.0 * np.pi * freq * L_MAG


def safe_freq(freq):
    f = np.asarray(freq, dtype=float).copy()
    f[f == 0.0] = 1e-3
    return f


def far_end_transfer(freq, cable, length):
    """Far-end voltage at the receiver input over half the source EMF."""
    f = safe_freq(freq)
    z_term = parallel(magnetizing(f), R_LOAD + 0j)
    z_line, ratio = line_terminated(f, cable, length, z_term)
    z_near = parallel(magnetizing(f), z_line)
    return 2.0 * z_near / (R_SOURCE + z_near) * ratio


def balance_impedance(freq):
    return parallel(magnetizing(safe_freq(freq)), Z_NOMINAL + 0j)


def echo_transfer(freq, cable, length):
    """Hybrid output over half the source EMF: line port voltage less the balance replica."""
    f = safe_freq(freq)
    z_term = parallel(magnetizing(f), R_LOAD + 0j)
    z_line, _ = line_terminated(f, cable, length, z_term)
    z_near = parallel(magnetizing(f), z_line)
    z_bal = balance_impedance(f)
    return 2.0 * (z_near / (R_SOURCE + z_near) - z_bal / (R_SOURCE + z_bal))


def transmit_reference_transfer(freq):
    """Own transmit signal at the line port of a loop matching the balance, the echo's 0 dB reference."""
    z_bal = balance_impedance(freq)
    return 2.0 * z_bal / (R_SOURCE + z_bal)


def lowpass(freq, corner):
    s = 1j * np.asarray(freq, dtype=float) / corner
    return 1.0 / (1.0 + np.sqrt(2.0) * s + s * s)


def zero_order_hold(freq, width):
    f = np.asarray(freq, dtype=float)
    w = 2.0 * np.pi * f
    out = np.empty(f.shape, dtype=complex)
    nonzero = f != 0.0
    out[nonzero] = (1.0 - np.exp(-1j * w[nonzero] * width)) / (1j * w[nonzero])
    out[~nonzero] = width
    return out


def front_end(freq, symbol_rate):
    """DAC hold, reconstruction low-pass and anti-alias low-pass."""
    corner = LPF_CORNER * symbol_rate
    hold = zero_order_hold(freq, 1.0 / (DAC_PER_SYMBOL * symbol_rate))
    return hold * lowpass(freq, corner) * lowpass(freq, corner)


# PULSE RESPONSES
def pulse_spectrum_grid(symbol_rate, points=FFT_POINTS):
    sample_rate = POINTS_PER_SYMBOL * symbol_rate
    freq = np.fft.rfftfreq(points, 1.0 / sample_rate)
    return freq, sample_rate


def to_time(spectrum, sample_rate, points=FFT_POINTS):
    return np.fft.irfft(spectrum, points) * sample_rate


def decay_length(pulse, decay_db=DECAY_DB):
    peak = np.max(np.abs(pulse))
    above = np.nonzero(np.abs(pulse) > peak * 10.0 ** (-decay_db / 20.0))[0]
    return int(above[-1]) + 1


def tail_length(pulse, tail_db=TAIL_DB):
    """Shortest length past which less than tail_db of the energy remains."""
    remaining = np.cumsum(np.square(pulse[::-1]))[::-1]
    return int(np.nonzero(remaining < remaining[0] * 10.0 ** (tail_db / 10.0))[0][0])


def round_up_symbols(count):
    return -(-count // POINTS_PER_SYMBOL) * POINTS_PER_SYMBOL


def loop_pulses(loop, symbol_rate):
    freq, sample_rate = pulse_spectrum_grid(symbol_rate)
    shaping = front_end(freq, symbol_rate)
    far_full = to_time(shaping * far_end_transfer(freq, loop.cable, loop.length_m), sample_rate)
    echo_full = to_time(shaping * echo_transfer(freq, loop.cable, loop.length_m), sample_rate)
    reference = to_time(shaping * transmit_reference_transfer(freq), sample_rate)

    # Negative time wraps to the end of the buffer, so only the first half is searched.
    half = FFT_POINTS // 2
    far_count = round_up_symbols(max(decay_length(far_full[:half]), tail_length(far_full[:half])))
    echo_count = max(ECHO_SYMBOLS * POINTS_PER_SYMBOL, round_up_symbols(decay_length(echo_full[:half])))
    return {
        "sample_rate": sample_rate,
        "far": far_full[:far_count],
        "echo": echo_full[:echo_count],
        "far_full": far_full,
        "echo_full": echo_full,
        "reference": reference,
    }


def spectrum_at(pulse, sample_rate, freq):
    n = np.arange(pulse.size)
    return np.sum(pulse * np.exp(-2j * np.pi * freq * n / sample_rate)) / sample_rate


def energy(x):
    return float(np.sum(np.square(x)))


def db(x):
    return 10.0 * np.log10(x)


def echo_level_db(pulses):
    """Echo energy over that of the own transmit pulse at the line port of a matched loop."""
    half = FFT_POINTS // 2
    return db(energy(pulses["echo_full"][:half]) / energy(pulses["reference"][:half]))


# CHECKS
class Checks:
    def __init__(self):
        self.failed = []
        self.count = 0

    def expect(self, condition, message):
        self.count += 1
        if not condition:
            self.failed.append(message)
            print(f"FAIL {message}")

    def finish(self, name):
        passed = self.count - len(self.failed)
        print(f"{name}: {passed} passed, {len(self.failed)} failed")
        return 0 if not self.failed else 1


def check_line(checks):
    freq = np.array([1e4, 1e5, 5e5, 1e6, 2e6, 1e7])
    for loop in LOOPS:
        a, b, c, d = line_abcd(freq, loop.cable, loop.length_m)
        product = a * d
        checks.expect(np.all(np.abs(product - b * c - 1.0) < 1e-9 * np.abs(product)), f"{loop.name} reciprocity AD - BC = 1")
        checks.expect(np.allclose(a, d), f"{loop.name} symmetry A = D")
        _, ratio = line_terminated(freq, loop.cable, loop.length_m, R_LOAD + 0j)
        direct = 1.0 / (a * R_LOAD + b) * R_LOAD
        checks.expect(np.allclose(ratio, direct, rtol=1e-9), f"{loop.name} stable form matches ABCD")
        loss = insertion_loss_db(1e6, loop.cable, loop.length_m)
        alpha = attenuation_db(1e6, loop.cable, loop.length_m)
        checks.expect(abs(loss - alpha) < 0.5, f"{loop.name} insertion loss {loss:.2f} dB near attenuation {alpha:.2f} dB")


def check_pulses(checks, loop, rate_step, symbol_rate, pulses):
    tag = f"{loop.name} rate {rate_step}"
    fs = pulses["sample_rate"]
    far = pulses["far"]
    echo = pulses["echo"]
    far_full = pulses["far_full"]
    echo_full = pulses["echo_full"]
    tail = FFT_POINTS // 16

    # causality, negative time sits at the end of the buffer
    # The RLGC model is not exactly causal. What falls before t = 0 is dropped, and it is bounded here.
    # The far-end bound is -55 dB because the 150 m loop puts -59.5 dB there.
    for label, full, bound_db in (("far", far_full, -55.0), ("echo", echo_full, -40.0)):
        wrapped = energy(full[-tail:]) / energy(full)
        checks.expect(db(wrapped) < bound_db, f"{tag} {label} energy before t = 0 is {db(wrapped):.1f} dB")
    delay = loop.length_m / 2.0e8
    early = far_full[: int(0.5 * delay * fs)]
    early_db = db(energy(early) / energy(far_full))
    checks.expect(early_db < -50.0, f"{tag} far-end energy before half the propagation delay is {early_db:.1f} dB")

    # energy kept by the truncation
    lost_db = db(1.0 - energy(far) / energy(far_full[: FFT_POINTS // 2]))
    checks.expect(lost_db < -50.0, f"{tag} far-end truncation loses {lost_db:.1f} dB of the energy")
    checks.expect(echo.size >= ECHO_SYMBOLS * POINTS_PER_SYMBOL, f"{tag} echo covers {ECHO_SYMBOLS} symbols")

    # DC, the transformer blocks it
    checks.expect(abs(np.sum(far_full)) / fs < 1e-6 / symbol_rate, f"{tag} far-end response has no DC")

    # pulse spectrum against the transfer, at 1 MHz or a quarter of a lower symbol rate
    f1 = min(1e6, symbol_rate / 4.0)
    measured = spectrum_at(far, fs, f1) / front_end(np.array([f1]), symbol_rate)[0]
    expected = far_end_transfer(np.array([f1]), loop.cable, loop.length_m)[0]
    error = abs(20.0 * np.log10(abs(measured) / abs(expected)))
    loss = insertion_loss_db(f1, loop.cable, loop.length_m)

    # Past 50 dB of loss the part cut off at the decay limit shows in the spectrum, so the tolerance widens.
    deep = loss > DECAY_DB - 20.0
    tolerance = 0.1 if deep else 0.01
    checks.expect(
        error < tolerance,
        f"{tag} pulse spectrum at {f1 / 1e3:.0f} kHz within {tolerance} dB of the transfer ({error:.4f} dB)",
    )

    # The transformers take more than 0.05 dB below about 500 kHz, so the loss is compared at 1 MHz only.
    if f1 == 1e6:
        with_xfmr = -20.0 * np.log10(abs(measured))
        tolerance = 0.1 if deep else 0.05
        checks.expect(
            abs(with_xfmr - loss) < tolerance, f"{tag} loss at 1 MHz {with_xfmr:.2f} dB vs formula {loss:.2f} dB"
        )

    # echo level against the transmitted signal
    ratio = echo_level_db(pulses)
    checks.expect(-20.5 <= ratio <= -9.5, f"{tag} echo {ratio:.1f} dB relative to transmit")
    return ratio


def loop_table():
    rows = []
    for loop in LOOPS:
        symbol_rate = SYMBOL_RATES[loop.rate_step]
        rows.append(
            (
                loop.name,
                GAUGE_MM[loop.cable],
                loop.length_m,
                loop.rate_step,
                symbol_rate / 1e6,
                float(insertion_loss_db(500e3, loop.cable, loop.length_m)),
                float(insertion_loss_db(1e6, loop.cable, loop.length_m)),
                float(insertion_loss_db(2e6, loop.cable, loop.length_m)),
                float(insertion_loss_db(symbol_rate / 2.0, loop.cable, loop.length_m)),
            )
        )
    return rows


def write_manifest(path, entries):
    with open(path, "w") as handle:
        handle.write("# file kind loop rate_step symbol_rate_hz sample_rate_hz count\n")
        for entry in entries:
            handle.write(" ".join(str(x) for x in entry) + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Loop, hybrid and front-end pulse responses.")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--rates", default="0-7", help="rate steps besides each loop's own, e.g. 0-7 or 0,3")
    args = parser.parse_args(argv)

    if "-" in args.rates:
        first, last = (int(x) for x in args.rates.split("-"))
        rate_steps = list(range(first, last + 1))
    else:
        rate_steps = [int(x) for x in args.rates.split(",")]

    os.makedirs(args.out, exist_ok=True)
    checks = Checks()
    check_line(checks)

    print("loop   gauge_mm length_m rate MBd  loss_500k_dB loss_1M_dB loss_2M_dB loss_nyq_dB")
    for row in loop_table():
        print(
            f"{row[0]:6s} {row[1]:8.1f} {row[2]:8.0f} {row[3]:4d} {row[4]:4.2f} {row[5]:12.2f}"
            f" {row[6]:10.2f} {row[7]:10.2f} {row[8]:11.2f}"
        )

    # Every loop is also written at its own rate, which the receiver model and the link tests use.
    entries = []
    print("loop   rate far_symbols echo_symbols echo_dB")
    for loop_index, loop in enumerate(LOOPS):
        for rate_step in sorted(set(rate_steps) | {loop.rate_step}):
            symbol_rate = SYMBOL_RATES[rate_step]
            pulses = loop_pulses(loop, symbol_rate)
            ratio = check_pulses(checks, loop, rate_step, symbol_rate, pulses)
            for kind, label in ((respfile.KIND_FAR, "far"), (respfile.KIND_ECHO, "echo")):
                name = f"{loop.name}_rate{rate_step}_{label}.f64"
                data = pulses[label]
                respfile.write(
                    os.path.join(args.out, name),
                    kind,
                    POINTS_PER_SYMBOL,
                    symbol_rate,
                    pulses["sample_rate"],
                    data,
                    loop=loop_index,
                    rate_step=rate_step,
                )
                entries.append((name, label, loop_index, rate_step, symbol_rate, pulses["sample_rate"], data.size))
            print(
                f"{loop.name:6s} {rate_step:4d} {pulses['far'].size // POINTS_PER_SYMBOL:11d}"
                f" {pulses['echo'].size // POINTS_PER_SYMBOL:12d} {ratio:7.1f}"
            )
    write_manifest(os.path.join(args.out, "channel_manifest.txt"), entries)

    # round trip of one file through the reader
    info, data = respfile.read(os.path.join(args.out, entries[0][0]))
    checks.expect(info["count"] == entries[0][6] and data.size == entries[0][6], "file round trip")
    return checks.finish("channel")


if __name__ == "__main__":
    sys.exit(main())
