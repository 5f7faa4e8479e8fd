#!/usr/bin/env python3
import argparse
import os
import sys
from dataclasses import dataclass

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import math  # noqa: E402

import numpy as np  # noqa: E402

import channel  # noqa: E402
import noise  # noqa: E402
import pkgconst  # noqa: E402

# RECEIVER CONSTANTS
TRANSMIT_WORD_RMS = float(noise.word_rms())  # DAC LSB, both ends, data constellation at the reset gain
ACTIVATION_WORD_RMS = float(noise.word_rms(noise.TX_GAIN_CODE, noise.level_power(0)))  # 2-PAM, receive-alone phases
FULL_SCALE_SINE_MS = channel.ADC_FULL_SCALE_V**2 / 2.0  # the AGC's attenuation reference at PGA code 0
POWER_TARGET = pkgconst.register_default("CFG_AGC0", "POWER_TARGET")  # ADC mean square, 128 LSB^2 units
ERLE_DB = 50.0  # echo left after the canceller, relative to the echo at its input
ACTIVATION_LEVEL_POWER = noise.level_power(0)
DATA_LEVEL_POWER = noise.LEVEL_POWER
NYQUIST_LOSS_STEP_DB = 4.0
TARGET_SER = 1e-7  # symbol error rate that sets the SNR a constellation needs
MARGIN_DB = 3.0  # 0.5 dB link window plus the margin monitor's 2.5 dB
DECISION_SER = 1e-4  # 2-PAM error rate still good enough for decision-directed adaptation
X_RMS_LOW = 2.0**12  # lowest equalizer input RMS the normalization shift leaves
G_LIMIT = 16.0  # unsigned Q4.12
B_LIMIT = 64.0  # 16-bit b in z LSB, 512 to the level unit
BETA_RATE_STEP = 0
SWEEP_STEP_M = 50.0
SWEEP_MAX_LOSS_DB = 68.0
CORRELATION_POINTS = 1 << 14
MONTE_CARLO_SYMBOLS = 400000
BOUND_LAGS = 512  # noise autocorrelation kept for the infinite-length bound
BOUND_POINTS = 4096

FINE_PER_STEP = channel.POINTS_PER_SYMBOL // 128


@dataclass
class Receiver:
    shape: np.ndarray  # transmit shaping taps
    matched: np.ndarray  # matched filter taps
    ffe_taps: int
    fbf_taps: int
    ec_taps: int
    steps_per_ui: int
    coef_frac: int
    coef_width: int
    beta_num: int


def load_receiver():
    values = pkgconst.require(
        ["SHAPE_COEF", "FFE_TAPS", "FBF_TAPS", "EC_TAPS", "PHASE_STEPS_PER_UI", "C_FRAC", "C_W", "BETA_NUM"]
    )
    shape = np.array(values["SHAPE_COEF"], dtype=float)
    # The decimating matched filter is the time reverse of the shaping filter.
    matched = shape[::-1].copy()
    return Receiver(
        shape=shape,
        matched=matched,
        ffe_taps=values["FFE_TAPS"],
        fbf_taps=values["FBF_TAPS"],
        ec_taps=values["EC_TAPS"],
        steps_per_ui=values["PHASE_STEPS_PER_UI"],
        coef_frac=values["C_FRAC"],
        coef_width=values["C_W"],
        beta_num=values["BETA_NUM"],
    )


# SIGNAL PATH
def symbol_gain(rx, word_rms=None):
    """Line volts of a DAC word of 1 LSB times the level scale k for unit-variance symbols."""
    word_rms = TRANSMIT_WORD_RMS if word_rms is None else word_rms
    k = 2.0 * word_rms / np.sqrt(np.sum(rx.shape**2))
    return k * channel.DAC_FULL_SCALE_V / channel.DAC_FULL_SCALE_LSB


def dac_rate_filter(pulse, taps):
    """Sum of taps[i] * pulse(t - i Td) on the fine grid."""
    out = np.zeros(pulse.size + (taps.size - 1) * channel.POINTS_PER_DAC)
    for i, tap in enumerate(taps):
        start = i * channel.POINTS_PER_DAC
        out[start : start + pulse.size] += tap * pulse
    return out


def mean_square_at_adc(pulse_fine, rx, word_rms=None):
    """ADC input variance of unit-variance symbols through shaping and this pulse, averaged over phase."""
    at_adc = dac_rate_filter(pulse_fine, rx.shape) * symbol_gain(rx, word_rms)
    return float(np.sum(at_adc**2)) / channel.POINTS_PER_SYMBOL


def symbol_response(pulse_fine, rx, word_rms=None):
    """Matched filter output for one unit symbol, fine grid, volts times filter gain."""
    combined = np.convolve(rx.shape, rx.matched)
    return dac_rate_filter(pulse_fine, combined) * symbol_gain(rx, word_rms)


# NOISE AT THE MATCHED FILTER OUTPUT
def adc_rate_autocorrelation(psd_one_sided, sample_rate, rx):
    freq = np.fft.rfftfreq(CORRELATION_POINTS, 1.0 / sample_rate)
    mf = noise.fir_response(rx.matched, freq, 1.0 / sample_rate)
    return np.fft.irfft(psd_one_sided(freq) * np.abs(mf) ** 2 / 2.0, CORRELATION_POINTS) * sample_rate


def white_at_adc_autocorrelation(variance, rx):
    full = np.correlate(rx.matched, rx.matched, mode="full")[rx.matched.size - 1 :]
    out = np.zeros(CORRELATION_POINTS)
    out[: full.size] = variance * full
    return out


def decimate_autocorrelation(adc_rate, lags):
    return adc_rate[: lags * channel.DAC_PER_SYMBOL : channel.DAC_PER_SYMBOL].copy()


@dataclass
class Scenario:
    name: str
    next_disturbers: int


SCENARIOS = (Scenario("white", 0), Scenario("white+next", noise.NEXT_DISTURBERS))


@dataclass
class LoopSetup:
    response: np.ndarray  # far-end symbol response at the matched filter output, fine grid
    peak: int  # fine index of its peak
    noise_acf: np.ndarray  # symbol-rate noise autocorrelation
    pga_code: int
    agc_atten: float  # receive-alone power deficit against a full-scale sine, as gdf_agc estimates it
    echo_power: float
    residual_echo: float
    far_power: float
    symbol_power: float  # level power of the symbols the model's unit variance stands for
    norm_power: float  # receive-alone equalizer input power, which sets the normalization shift


def setup_loop(loop, symbol_rate, rx, scenario, pulses=None, receive_alone=False):
    """Full duplex in the data constellation, or receive alone in 2-PAM with no echo."""
    if pulses is None:
        pulses = channel.loop_pulses(loop, symbol_rate)
    sample_rate = channel.DAC_PER_SYMBOL * symbol_rate
    far = pulses["far"]
    echo = pulses["echo"]
    far_rms = ACTIVATION_WORD_RMS if receive_alone else TRANSMIT_WORD_RMS
    response = symbol_response(far, rx, far_rms)
    echo_response = symbol_response(echo, rx)

    # PGA code from the ADC input power, echo included in full duplex
    freq = np.linspace(0.0, sample_rate / 2.0, 4001)

    def line_noise(f):
        total = noise.white_psd(f)
        if scenario.next_disturbers:
            total = total + noise.next_psd(f, symbol_rate, scenario.next_disturbers, TRANSMIT_WORD_RMS)
        return total

    def sampled(f):
        return noise.sampled_psd(line_noise, symbol_rate, f)

    noise_var = float(np.trapezoid(sampled(freq), freq))
    far_var = mean_square_at_adc(far, rx, far_rms)
    echo_var = 0.0 if receive_alone else mean_square_at_adc(echo, rx)
    total_rms = np.sqrt(far_var + echo_var + noise_var)
    target = np.sqrt(POWER_TARGET * 128.0) / channel.ADC_FULL_SCALE_LSB * channel.ADC_FULL_SCALE_V
    ideal = 20.0 * np.log10(target / total_rms) / channel.PGA_STEP_DB
    code = int(np.clip(np.round(ideal), 0, channel.PGA_CODES - 1))
    gain = 10.0 ** (code * channel.PGA_STEP_DB / 20.0)
    lsb = channel.ADC_FULL_SCALE_V / (channel.ADC_FULL_SCALE_LSB * gain)

    lags = BOUND_LAGS
    acf = decimate_autocorrelation(adc_rate_autocorrelation(sampled, sample_rate, rx), lags)
    acf += decimate_autocorrelation(white_at_adc_autocorrelation(lsb**2 / 12.0, rx), lags)

    # residual echo: the tail past the canceller plus the ERLE floor, white at symbol rate
    per_phase = []
    tails = []
    span = rx.ec_taps * channel.POINTS_PER_SYMBOL
    for offset in range(0, channel.POINTS_PER_SYMBOL, FINE_PER_STEP * 8):
        samples = echo_response[offset :: channel.POINTS_PER_SYMBOL]
        per_phase.append(np.sum(samples**2))
        tails.append(np.sum(echo_response[offset + span :: channel.POINTS_PER_SYMBOL] ** 2))
    echo_power = float(np.mean(per_phase))
    residual = echo_power * 10.0 ** (-ERLE_DB / 10.0) + float(np.mean(tails))
    if not receive_alone:
        acf[0] += residual

    activation_scale = (ACTIVATION_WORD_RMS / far_rms) ** 2
    agc_atten = 10.0 * np.log10(FULL_SCALE_SINE_MS / (far_var * activation_scale + noise_var))

    # The shift is latched on the receive-alone 2-PAM power, so the echo is left out here in both cases.
    per_offset = [np.sum(response[o :: channel.POINTS_PER_SYMBOL] ** 2) for o in range(0, 512, 32)]
    far_power = float(np.max(per_offset))
    norm_power = float(np.mean(per_offset)) * activation_scale + float(acf[0]) - (0.0 if receive_alone else residual)
    return LoopSetup(
        response=response,
        peak=int(np.argmax(np.abs(response))),
        noise_acf=acf,
        pga_code=code,
        agc_atten=float(agc_atten),
        echo_power=echo_power,
        residual_echo=residual,
        far_power=far_power,
        symbol_power=ACTIVATION_LEVEL_POWER if receive_alone else DATA_LEVEL_POWER,
        norm_power=norm_power,
    )


# MMSE DECISION FEEDBACK EQUALIZER
@dataclass
class Solution:
    phase: int  # 1/128 UI from the response peak, later is positive
    mmse: float
    snr_db: float
    snr_unbiased_db: float
    ffe: np.ndarray  # w[0] is the cursor (oldest sample), w[i] multiplies the sample i symbols newer
    fbf: np.ndarray
    c_m1: float
    gain: float
    h: dict
    cursor_share: float  # h[0] over the root energy of h, the cursor's part of the equalizer input RMS


def sampled_response(setup, phase, before, after):
    """h[j] for j = -before..after: the response sampled j symbols after the cursor instant."""
    instant = setup.peak + FINE_PER_STEP * phase
    index = instant + channel.POINTS_PER_SYMBOL * np.arange(-before, after + 1)
    valid = (index >= 0) & (index < setup.response.size)
    out = np.zeros(index.size)
    out[valid] = setup.response[index[valid]]
    return out


def solve(setup, phase, rx, noise_acf=None):
    acf = setup.noise_acf if noise_acf is None else noise_acf
    taps = rx.ffe_taps
    before = setup.peak // channel.POINTS_PER_SYMBOL + 2
    after = (setup.response.size - setup.peak) // channel.POINTS_PER_SYMBOL + 2
    h = sampled_response(setup, phase, before, after)

    # H[i, r] = h[i - r], the weight of symbol r (0 is the target, negative is past) in x[k - 23 + i]
    r_values = np.arange(-max(after, rx.fbf_taps), taps + before)
    i_values = np.arange(taps)
    j = i_values[:, None] - r_values[None, :]
    matrix = np.where((j >= -before) & (j <= after), h[np.clip(j + before, 0, h.size - 1)], 0.0)
    feedback = (r_values <= -1) & (r_values >= -rx.fbf_taps)
    kept = matrix[:, ~feedback]
    target = matrix[:, r_values == 0][:, 0]

    lags = np.abs(i_values[:, None] - i_values[None, :])
    covariance = kept @ kept.T + acf[lags]
    w = np.linalg.solve(covariance, target)
    mmse = 1.0 - float(target @ w)
    fbf = w @ matrix[:, feedback][:, ::-1]  # b[1]..b[96]
    return Solution(
        phase=phase,
        mmse=mmse,
        snr_db=-10.0 * np.log10(mmse),
        snr_unbiased_db=10.0 * np.log10(1.0 / mmse - 1.0),
        ffe=w,
        fbf=fbf,
        c_m1=float(w[1] / w[0]),
        gain=float(w[0]),
        h={-1: float(h[before - 1]), 0: float(h[before]), 1: float(h[before + 1])},
        cursor_share=float(h[before] / np.sqrt(np.sum(h**2))),
    )


SWEEP_FIRST = -1024  # 1/128 UI from the response peak
SWEEP_LAST = 128
COEF_LIMIT = 2.0  # Q2.14 range of the FFE coefficients


def block_gain(setup, solution):
    """g in the block's units at the lowest equalizer input RMS that the normalization leaves."""
    return 512.0 * np.sqrt(setup.symbol_power) * solution.gain * np.sqrt(setup.norm_power) / X_RMS_LOW


def feasible(setup, solution):
    """c inside Q2.14, g inside unsigned Q4.12 and b inside its 16 bits."""
    c_fits = np.max(np.abs(solution.ffe[1:] / solution.ffe[0])) < COEF_LIMIT
    g_fits = 0.0 < block_gain(setup, solution) < G_LIMIT
    b_fits = np.max(np.abs(solution.fbf)) < B_LIMIT
    return bool(c_fits and g_fits and b_fits)


def dfe_bound_db(setup, phase):
    """Infinite-length MMSE-DFE SNR (biased) at this phase, from the folded SNR spectrum."""
    before = setup.peak // channel.POINTS_PER_SYMBOL + 2
    after = (setup.response.size - setup.peak) // channel.POINTS_PER_SYMBOL + 2
    h = sampled_response(setup, phase, before, after)
    acf = setup.noise_acf
    padding = np.zeros(BOUND_POINTS - 2 * acf.size + 1)
    noise_spectrum = np.real(np.fft.fft(np.concatenate((acf, padding, acf[:0:-1]))))
    if np.min(noise_spectrum) <= 0.0:
        return float("nan")
    signal_spectrum = np.abs(np.fft.fft(h, BOUND_POINTS)) ** 2
    return float(10.0 * np.log10(np.exp(np.mean(np.log1p(signal_spectrum / noise_spectrum)))))


def sweep_phases(setup, rx, phases=None):
    if phases is None:
        phases = range(SWEEP_FIRST, SWEEP_LAST + 1)
    return [solve(setup, phase, rx) for phase in phases]


def mm_curve(solution):
    """Mueller and Mueller mean, h[-1] - h[1], over the cursor h[0]."""
    if solution.h[0] == 0.0:
        return float("nan")
    return (solution.h[-1] - solution.h[1]) / solution.h[0]


def mm_lock(setup):
    """Zero of h[-1] - h[1] nearest the response peak, where M&M acquisition settles."""
    step = FINE_PER_STEP
    size = channel.POINTS_PER_SYMBOL
    best = None
    for phase in range(-96, 97):
        values = []
        for p in (phase, phase + 1):
            t = setup.peak + step * p
            early = setup.response[t - size] if t - size >= 0 else 0.0
            late = setup.response[t + size] if t + size < setup.response.size else 0.0
            values.append(early - late)
        if values[0] == 0.0 or values[0] * values[1] < 0.0:
            crossing = phase + values[0] / (values[0] - values[1])
            if best is None or abs(crossing) < abs(best):
                best = crossing
    return float("nan") if best is None else best


def descend(solutions, start):
    """Walk downhill in MMSE from the phase nearest start, one step at a time."""
    by_phase = {s.phase: s for s in solutions}
    phase = int(round(start))
    while True:
        here = by_phase[phase].mmse
        left = by_phase.get(phase - 1)
        right = by_phase.get(phase + 1)
        moves = [(n.mmse, n.phase) for n in (left, right) if n is not None and n.mmse < here]
        if not moves:
            return by_phase[phase]
        phase = min(moves)[1]


def slope(solutions, best, key):
    """Central difference at the optimum over +-2 steps, per 1/128 UI."""
    by_phase = {s.phase: s for s in solutions}
    low, high = by_phase.get(best.phase - 2), by_phase.get(best.phase + 2)
    if low is None or high is None:
        return float("nan")
    return (key(high) - key(low)) / 4.0


@dataclass
class Analysis:
    solutions: list
    lock: float  # M&M acquisition point, 1/128 UI from the peak
    at_lock: Solution  # the sweep phase nearest the lock
    tracking: Solution  # MMSE minimum reached downhill from the lock point
    best_feasible: Solution  # MMSE-optimal phase, the least MMSE of the sweep whose coefficients fit
    mm_slope: float
    eq_slope: float
    feasible_mm_slope: float
    feasible_eq_slope: float


def analyse(setup, rx, phases=None):
    solutions = sweep_phases(setup, rx, phases)
    lock = mm_lock(setup)
    by_phase = {s.phase: s for s in solutions}
    tracking = descend(solutions, lock)
    candidates = [s for s in solutions if feasible(setup, s)]
    best_feasible = min(candidates, key=lambda s: s.mmse) if candidates else None
    optimum = tracking if best_feasible is None else best_feasible
    return Analysis(
        solutions=solutions,
        lock=lock,
        at_lock=by_phase[int(round(lock))],
        tracking=tracking,
        best_feasible=best_feasible,
        mm_slope=slope(solutions, tracking, mm_curve),
        eq_slope=slope(solutions, tracking, lambda s: s.c_m1),
        feasible_mm_slope=slope(solutions, optimum, mm_curve),
        feasible_eq_slope=slope(solutions, optimum, lambda s: s.c_m1),
    )


# PATH FROM THE LOCK TO THE OPTIMUM
def required_snr_db(points, ser):
    """SNR (symbol variance over noise) at which PAM-M on the grid reaches this symbol error rate."""
    low, high = 0.0, 80.0
    for _ in range(100):
        middle = 0.5 * (low + high)
        spacing = math.sqrt(3.0 * 10.0 ** (middle / 10.0) / (points * points - 1))
        rate = 2.0 * (1.0 - 1.0 / points) * 0.5 * math.erfc(spacing / math.sqrt(2.0))
        low, high = (middle, high) if rate > ser else (low, middle)
    return high


CONSTELLATIONS = (2, 4, 8, 16, 32)


def largest_constellation(snr_db):
    """Largest PAM-M whose SNR at the target error rate, plus the margin, is below snr_db (0 for none)."""
    fitting = [m for m in CONSTELLATIONS if snr_db >= required_snr_db(m, TARGET_SER) + MARGIN_DB]
    return max(fitting, default=0)


@dataclass
class Path:
    solutions: list  # receive-alone 2-PAM solutions from the lock to the optimum, in travel order
    monotonic: bool
    reversal: float  # largest c[-1] step against the overall direction
    weakest: Solution  # least unbiased SNR on the way
    all_feasible: bool


def travel_path(alone, rx, start, end):
    """Receive-alone equalizer along the phase travel from the M&M lock to the optimum."""
    direction = 1 if end >= start else -1
    solutions = [solve(alone, phase, rx) for phase in range(start, end + direction, direction)]
    values = np.array([s.c_m1 for s in solutions])
    steps = np.diff(values)
    trend = np.sign(values[-1] - values[0]) if values.size > 1 else 0.0
    against = -trend * steps if trend != 0.0 else np.abs(steps)
    reversal = float(np.max(against, initial=0.0))
    return Path(
        solutions=solutions,
        monotonic=reversal <= 2.0**-rx.coef_frac,
        reversal=reversal,
        weakest=min(solutions, key=lambda s: s.snr_unbiased_db),
        all_feasible=all(feasible(alone, s) for s in solutions),
    )


def settling_shift(solutions, target, value):
    """Steps from the target phase to the nearest phase whose c[-1] crosses value."""
    phases = np.array([s.phase for s in solutions])
    offset = np.array([s.c_m1 for s in solutions]) - value
    crossings = np.nonzero(np.sign(offset[:-1]) != np.sign(offset[1:]))[0]
    if crossings.size == 0:
        return float("nan")
    where = phases[crossings] + offset[crossings] / (offset[crossings] - offset[crossings + 1])
    return round(float(where[np.argmin(np.abs(where - target))] - target), 1) + 0.0


def absolute_phase(setup, phase):
    """Sampling instant of the newest matched filter sample after the symbol's first DAC word, in UI."""
    return (setup.peak + FINE_PER_STEP * phase) / channel.POINTS_PER_SYMBOL


# DOUBLE-PRECISION LMS
@dataclass
class LmsRun:
    blocks: list  # (last symbol, slicer SNR in dB, wrong decisions) a block
    snr_db: float  # over the window at the end, error against the sent level
    decided_db: float  # the same against the decided level
    wrong: int
    c_m1: float
    gain: float


LMS_BLOCK = 10000
LMS_ERROR_SCALE = 8.0 * 512.0  # a full error of 8 levels steps as far as a sign error


def lms_equalize(x, sent, gear_of, shifts, g_init, full_error=False, train=0, window=20000, points=2):
    """The block's equalizer structure in doubles: sign-error or full-error LMS on its step sizes.

    x is the equalizer input in x LSB, sent the far-end levels on the level grid, gear_of(n) the gear
    of the pass that decides n and shifts the FFE, FBF and g shifts a gear. Steps are those of the
    stored words (c Q2.22, g Q4.20, b 2^-12 z LSB) without rounding, clamps or leakage.
    """
    taps = 24
    feedback = 96
    c = np.zeros(taps - 1)
    b = np.zeros(feedback)
    g = float(g_init)
    history = np.zeros(feedback)  # a[n-1], a[n-2], ...
    half = 32 // points
    blocks = []
    block_error = 0.0
    block_wrong = 0
    tail_error = 0.0
    tail_decided = 0.0
    tail_wrong = 0
    previous = None
    count = x.size - taps + 1
    for n in range(count):
        gear = gear_of(n)
        if previous is not None:
            error, u_before, window_before, history_before = previous
            step = error / LMS_ERROR_SCALE if full_error else float(np.sign(error))
            c += step * window_before[1:] * 2.0 ** -(shifts[0][gear] + 22)
            g += step * u_before * 2.0 ** -(shifts[2][gear] + 20)
            b -= step * history_before * 2.0 ** -shifts[1][gear]
        span = x[n : n + taps]
        u = span[0] + float(c @ span[1:])
        z = g * u - float(b @ history)
        level = min(max(np.floor(z / (512.0 * 2 * half)), -points // 2), points // 2 - 1)
        decided = (2.0 * level + 1.0) * half
        target = float(sent[n]) if train < 0 or n < train else decided
        error = target * 512.0 - z
        wrong = int(decided != sent[n])
        previous = (error, u, span, history.copy())
        history = np.roll(history, 1)
        history[0] = target
        truth = float(sent[n]) * 512.0 - z
        block_error += truth * truth
        block_wrong += wrong
        if n >= count - window:
            tail_error += truth * truth
            tail_decided += (decided * 512.0 - z) ** 2
            tail_wrong += wrong
        if (n + 1) % LMS_BLOCK == 0:
            power = noise.level_power(int(np.log2(points)) - 1) * 512.0**2
            blocks.append((n, 10.0 * np.log10(power * LMS_BLOCK / block_error), block_wrong))
            block_error = 0.0
            block_wrong = 0
    power = noise.level_power(int(np.log2(points)) - 1) * 512.0**2
    return LmsRun(
        blocks=blocks,
        snr_db=10.0 * np.log10(power * window / tail_error),
        decided_db=10.0 * np.log10(power * window / tail_decided),
        wrong=tail_wrong,
        c_m1=float(c[0]),
        gain=g,
    )


# BETA TABLE
def to_coef(value, rx):
    scaled = int(np.round(value * (1 << rx.coef_frac)))
    limit = 1 << (rx.coef_width - 1)
    return max(-limit, min(limit - 1, scaled))


def beta_sweep(rx, symbol_rate, scenario):
    nyquist = symbol_rate / 2.0
    rows = []
    for cable in ("pe04", "pe05"):
        length = SWEEP_STEP_M
        while True:
            loss = float(channel.insertion_loss_db(nyquist, cable, length))
            if loss > SWEEP_MAX_LOSS_DB:
                break
            loop = channel.Loop(f"{cable}_{int(length)}", cable, length)
            setup = setup_loop(loop, symbol_rate, rx, scenario)
            result = analyse(setup, rx)
            best = result.best_feasible or result.tracking
            rows.append((cable, length, loss, result.lock, best.phase, best.c_m1, best.snr_db, setup.agc_atten))
            length += SWEEP_STEP_M
    return rows


SWEEP_NYQUIST = 2  # columns of a sweep row that can index the table
SWEEP_AGC = 7


def beta_table(rows, rx, column):
    """Beta at the centre of each 4 dB bin of the chosen attenuation, past the sweep the end value holds."""
    table = []
    for index in range(rx.beta_num):
        centre = NYQUIST_LOSS_STEP_DB * (index + 0.5)
        values = []
        for cable in ("pe04", "pe05"):
            points = sorted((r[column], -r[5]) for r in rows if r[0] == cable)
            losses = np.array([p[0] for p in points])
            betas = np.array([p[1] for p in points])
            values.append(float(np.interp(centre, losses, betas)))
        table.append((index, centre, float(np.mean(values)), values))
    return table


# CHECKS
def monte_carlo_mse(setup, solution, rx, seed=7):
    """Simulated MSE of the solution on 2-PAM with correct past decisions and white noise."""
    rng = np.random.default_rng(seed)
    taps = rx.ffe_taps
    before = setup.peak // channel.POINTS_PER_SYMBOL + 2
    after = (setup.response.size - setup.peak) // channel.POINTS_PER_SYMBOL + 2
    h = sampled_response(setup, solution.phase, before, after)
    symbols = rng.choice([-1.0, 1.0], size=MONTE_CARLO_SYMBOLS)
    noise_std = np.sqrt(setup.noise_acf[0])
    # x[n] = sum_j h[j] a[n - j], j from -before
    x = np.convolve(symbols, h)[before : before + symbols.size] + noise_std * rng.standard_normal(symbols.size)
    # z[d] = sum_i ffe[i] x[d + i] - sum_j b[j] a[d - j], cursor on the oldest sample x[d]
    forward = np.correlate(x, solution.ffe, mode="valid")
    feedback = np.convolve(symbols, np.concatenate(([0.0], solution.fbf)))
    first = rx.fbf_taps + after + 1
    last = symbols.size - before - taps
    errors = symbols[first:last] - (forward[first:last] - feedback[first:last])
    return float(np.mean(np.square(errors)))


def check_receiver(checks, rx):
    checks.expect(np.allclose(rx.shape, rx.shape[::-1]), "shaping filter is symmetric")
    checks.expect(np.allclose(rx.matched, rx.shape[::-1]), "matched filter is the time-reversed shaping filter")
    checks.expect(rx.ffe_taps == 24 and rx.fbf_taps == 96, "FFE and FBF sizes are 24 and 96")


def check_noise_paths(checks, rx, symbol_rate, seed=11):
    """The noise FIRs of noise.py, run through the matched filter, against the autocorrelation used here."""
    rng = np.random.default_rng(seed)
    sample_rate = channel.DAC_PER_SYMBOL * symbol_rate
    firs = noise.noise_firs(symbol_rate, noise.NEXT_DISTURBERS, TRANSMIT_WORD_RMS)
    for label in ("white", "next"):
        expected = decimate_autocorrelation(adc_rate_autocorrelation(firs[f"{label}_psd"], sample_rate, rx), 4)
        shaped = np.convolve(rng.standard_normal(1 << 21), firs[label], mode="valid")
        symbols = np.convolve(shaped, rx.matched, mode="valid")[:: channel.DAC_PER_SYMBOL]
        measured = np.array([np.mean(symbols[: symbols.size - lag] * symbols[lag:]) for lag in range(4)])
        power_error = abs(10.0 * np.log10(measured[0] / expected[0]))
        shape_error = np.max(np.abs(measured[1:] / measured[0] - expected[1:] / expected[0]))
        checks.expect(power_error < 0.1, f"{label} noise FIR power at the matched filter within 0.1 dB ({power_error:.3f} dB)")
        checks.expect(shape_error < 0.01, f"{label} noise FIR correlation at the matched filter within 0.01 ({shape_error:.4f})")


def check_analysis(checks, tag, setup, result, rx):
    solutions = result.solutions
    best = result.tracking
    ends = (solutions[0].phase, solutions[-1].phase)
    checks.expect(all(0.0 < s.mmse < 1.0 for s in solutions), f"{tag} MMSE between 0 and the symbol variance")
    checks.expect(np.isfinite(result.lock), f"{tag} M&M has a zero near the peak")
    checks.expect(best.phase not in ends, f"{tag} tracking optimum inside the phase sweep")
    checks.expect(result.best_feasible is not None, f"{tag} some phase has coefficients that fit their formats")
    if result.best_feasible is None:
        return
    checks.expect(result.best_feasible.phase not in ends, f"{tag} MMSE-optimal phase inside the phase sweep")
    checks.expect(np.isfinite(result.mm_slope) and result.mm_slope != 0.0, f"{tag} M&M slope at the optimum")
    checks.expect(np.isfinite(result.eq_slope) and result.eq_slope != 0.0, f"{tag} c[-1] slope at the optimum")
    checks.expect(
        np.isfinite(result.feasible_eq_slope) and result.feasible_eq_slope != 0.0,
        f"{tag} c[-1] slope at the MMSE-optimal phase",
    )
    for candidate in (best, result.best_feasible):
        bound = dfe_bound_db(setup, candidate.phase)
        checks.expect(np.isfinite(bound), f"{tag} phase {candidate.phase} noise spectrum is positive")
        checks.expect(candidate.snr_db <= bound + 0.05, f"{tag} phase {candidate.phase} finite equalizer below the bound")
        white = np.zeros_like(setup.noise_acf)
        white[0] = setup.noise_acf[0]
        reference = solve(setup, candidate.phase, rx, white)
        simulated = monte_carlo_mse(setup, reference, rx)
        error = abs(10.0 * np.log10(simulated / reference.mmse))
        checks.expect(
            error < 0.3, f"{tag} phase {candidate.phase} simulated MSE within 0.3 dB of the formula ({error:.3f} dB)"
        )


def write_curves(path, setup, result):
    optimum = result.best_feasible.phase if result.best_feasible else "none"
    with open(path, "w") as handle:
        handle.write(f"# peak_ui {setup.peak / channel.POINTS_PER_SYMBOL:.6f} mm_lock {result.lock:.2f}")
        handle.write(f" tracking {result.tracking.phase} best_feasible {optimum}\n")
        handle.write("# phase_steps mmse snr_db snr_unbiased_db mm_over_h0 c_m1 gain max_abs_c g_block max_abs_b feasible\n")
        for s in result.solutions:
            largest = np.max(np.abs(s.ffe[1:] / s.ffe[0]))
            handle.write(
                f"{s.phase} {s.mmse:.9e} {s.snr_db:.4f} {s.snr_unbiased_db:.4f} {mm_curve(s):.6e}"
                f" {s.c_m1:.6e} {s.gain:.6e} {largest:.4f}"
                f" {block_gain(setup, s):.4f} {np.max(np.abs(s.fbf)):.4f} {int(feasible(setup, s))}\n"
            )


def write_path(path, alone, path_result):
    with open(path, "w") as handle:
        handle.write("# receive alone, 2-PAM, from the M&M lock to the MMSE-optimal phase\n")
        handle.write("# phase_steps snr_db snr_unbiased_db c_m1 feasible\n")
        for s in path_result.solutions:
            handle.write(f"{s.phase} {s.snr_db:.4f} {s.snr_unbiased_db:.4f} {s.c_m1:.6e} {int(feasible(alone, s))}\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Double-precision MMSE-DFE receiver model.")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--skip-beta", action="store_true", help="leave out the beta sweep over the cable family")
    parser.add_argument("--tx-gain", type=int, default=noise.TX_GAIN_CODE, help="cfg.tx.gain of both ends, Q1.7 code")
    parser.add_argument("--constellation", type=int, default=noise.CONSTELLATION, help="data constellation code")
    parser.add_argument(
        "--beta-noise", choices=[s.name for s in SCENARIOS], default=SCENARIOS[0].name, help="noise of the beta sweep"
    )
    args = parser.parse_args(argv)
    global TRANSMIT_WORD_RMS, ACTIVATION_WORD_RMS, DATA_LEVEL_POWER
    DATA_LEVEL_POWER = noise.level_power(args.constellation)
    TRANSMIT_WORD_RMS = float(noise.word_rms(args.tx_gain, DATA_LEVEL_POWER))
    ACTIVATION_WORD_RMS = float(noise.word_rms(args.tx_gain, noise.level_power(0)))
    os.makedirs(args.out, exist_ok=True)

    checks = channel.Checks()
    rx = load_receiver()
    check_receiver(checks, rx)
    symbol_rate = channel.SYMBOL_RATES[BETA_RATE_STEP]
    for rate_step in sorted({BETA_RATE_STEP} | {loop.rate_step for loop in channel.LOOPS}):
        check_noise_paths(checks, rx, channel.SYMBOL_RATES[rate_step])
    decision_db = required_snr_db(2, DECISION_SER)
    lines = [
        "loop scenario loss_1M_dB loss_nyq_dB index agc_atten_dB agc_index pga echo_over_far_dB mm_lock opt_phase opt_abs_ui opt_frac_steps"
        " snr_dB snr_unb_dB c_m1 mm_slope eq_slope cursor_share feasible_phase feasible_snr_dB feasible_c_m1 dfe_bound_dB"
        " rate_step symbol_rate_MBd echo_dB lock_phase lock_snr_dB lock_c_m1 feasible_abs_ui feasible_frac_steps"
        " feasible_snr_unb_dB feasible_mm_slope feasible_eq_slope feasible_g feasible_dfe_bound_dB"
        " path_steps path_monotonic path_reversal path_min_snr_dB path_min_phase path_feasible path_decisions"
        " pam4_margin_dB pam32_margin_dB largest_pam alone_c_m1 duplex_shift_steps"
    ]
    for loop in channel.LOOPS:
        loop_rate = channel.SYMBOL_RATES[loop.rate_step]
        pulses = channel.loop_pulses(loop, loop_rate)
        echo_db = channel.echo_level_db(pulses)
        for scenario in SCENARIOS:
            tag = f"{loop.name} {scenario.name}"
            setup = setup_loop(loop, loop_rate, rx, scenario, pulses)
            result = analyse(setup, rx)
            check_analysis(checks, tag, setup, result, rx)
            if result.best_feasible is None:
                continue
            best = result.tracking
            other = result.best_feasible
            absolute = absolute_phase(setup, best.phase)
            other_absolute = absolute_phase(setup, other.phase)
            bound = dfe_bound_db(setup, best.phase)
            other_bound = dfe_bound_db(setup, other.phase)
            loss = float(channel.insertion_loss_db(loop_rate / 2.0, loop.cable, loop.length_m))
            index = int(min(rx.beta_num - 1, max(0, np.floor(loss / NYQUIST_LOSS_STEP_DB))))
            agc_index = int(min(rx.beta_num - 1, max(0, np.floor(setup.agc_atten / NYQUIST_LOSS_STEP_DB))))

            # travel in the receive-alone stage, where the equalizer follows the phase on 2-PAM decisions
            alone = setup_loop(loop, loop_rate, rx, scenario, pulses, receive_alone=True)
            path = travel_path(alone, rx, result.at_lock.phase, other.phase)
            decisions = path.weakest.snr_unbiased_db >= decision_db
            pam4 = other.snr_db - required_snr_db(4, TARGET_SER)
            pam32 = other.snr_db - required_snr_db(32, TARGET_SER)
            lock = result.at_lock
            alone_c_m1 = path.solutions[-1].c_m1
            shift = settling_shift(result.solutions, other.phase, alone_c_m1)
            lines.append(
                f"{loop.name} {scenario.name} {float(channel.insertion_loss_db(1e6, loop.cable, loop.length_m)):.2f}"
                f" {loss:.2f} {index} {setup.agc_atten:.2f} {agc_index} {setup.pga_code}"
                f" {10.0 * np.log10(setup.echo_power / setup.far_power):.1f}"
                f" {result.lock:.1f} {best.phase} {absolute:.4f} {rx.steps_per_ui * (absolute % 1.0):.2f}"
                f" {best.snr_db:.2f} {best.snr_unbiased_db:.2f} {best.c_m1:.5f}"
                f" {result.mm_slope:.4e} {result.eq_slope:.4e} {best.cursor_share:.4f}"
                f" {other.phase} {other.snr_db:.2f} {other.c_m1:.5f} {bound:.2f}"
                f" {loop.rate_step} {loop_rate / 1e6:.2f} {echo_db:.1f} {lock.phase} {lock.snr_db:.2f} {lock.c_m1:.5f}"
                f" {other_absolute:.4f} {rx.steps_per_ui * (other_absolute % 1.0):.2f} {other.snr_unbiased_db:.2f}"
                f" {result.feasible_mm_slope:.4e} {result.feasible_eq_slope:.4e} {block_gain(setup, other):.3f}"
                f" {other_bound:.2f} {abs(other.phase - lock.phase)} {int(path.monotonic)} {path.reversal:.5f}"
                f" {path.weakest.snr_unbiased_db:.2f} {path.weakest.phase} {int(path.all_feasible)} {int(decisions)}"
                f" {pam4:.2f} {pam32:.2f} {largest_constellation(other.snr_db)} {alone_c_m1:.5f} {shift:.1f}"
            )
            name = f"{loop.name}_{scenario.name.replace('+', '_')}.txt"
            write_curves(os.path.join(args.out, f"scurve_{name}"), setup, result)
            write_path(os.path.join(args.out, f"path_{name}"), alone, path)
    print("\n".join(lines))
    with open(os.path.join(args.out, "receiver_results.txt"), "w") as handle:
        handle.write("# " + "\n".join(lines) + "\n")

    if not args.skip_beta:
        scenario = next(s for s in SCENARIOS if s.name == args.beta_noise)
        rows = beta_sweep(rx, symbol_rate, scenario)
        with open(os.path.join(args.out, "beta_sweep.txt"), "w") as handle:
            handle.write("# cable length_m loss_nyq_dB mm_lock opt_phase c_m1 snr_dB agc_atten_dB\n")
            for row in rows:
                handle.write(
                    f"{row[0]} {row[1]:.0f} {row[2]:.2f} {row[3]:.1f} {row[4]} {row[5]:.6f} {row[6]:.2f} {row[7]:.2f}\n"
                )
        for name, column, label in (
            ("beta_table.txt", SWEEP_NYQUIST, "loss at Nyquist"),
            ("beta_table_agc.txt", SWEEP_AGC, "AGC attenuation"),
        ):
            table = beta_table(rows, rx, column)
            print(f"{label}: index centre_dB beta beta_pe04 beta_pe05 coef hex")
            with open(os.path.join(args.out, name), "w") as handle:
                handle.write(f"# index by {label}, noise {scenario.name}")
                handle.write(f" tx_gain {args.tx_gain} constellation {args.constellation}\n")
                handle.write(f"# index centre_dB beta coef_Q2.{rx.coef_frac} hex\n")
                for index, centre, beta, parts in table:
                    coef = to_coef(beta, rx)
                    checks.expect(abs(beta) < COEF_LIMIT, f"{name} beta {index} fits Q2.{rx.coef_frac}")
                    word = coef & ((1 << rx.coef_width) - 1)
                    handle.write(f"{index} {centre:.1f} {beta:.6f} {coef} 0x{word:04x}\n")
                    print(f"{index:5d} {centre:9.1f} {beta:8.5f} {parts[0]:9.5f} {parts[1]:9.5f} {coef:6d} 0x{word:04x}")
    return checks.finish("receiver")


if __name__ == "__main__":
    sys.exit(main())
