#!/usr/bin/env python3
"""Echo error that a slave's own phase step leaves in the canceller's residual.

A slave step moves its DAC and ADC strobes together, so the echo path does not
move, except that symbols sent before the step keep their old timing while the
receive samples after it move. The script prints, for each reference loop at
4 MBd, that error against the echo power for the receive symbols after a step,
over the sampling phases of one UI.
"""

import argparse
import sys

import numpy as np

import pkgconst
import respfile

STEP_POINTS = 4  # 1/128 UI on the response grid of 512 points a symbol


def symbol_echo(pulse, shape, points):
    """Echo response of one symbol through the shaping and matched filters, at the response's grid."""
    word = points // 4
    transmit = np.zeros(len(pulse) + len(shape) * word)
    for index, coefficient in enumerate(shape):
        transmit[index * word:index * word + len(pulse)] += coefficient * pulse
    received = np.zeros(len(transmit) + len(shape) * word)
    for index, coefficient in enumerate(shape):
        received[index * word:index * word + len(transmit)] += coefficient * transmit
    return received


def transient(response, points, offset, symbols):
    """Error power over echo power for each receive symbol after a step, at one sampling offset."""
    instants = np.arange(offset, len(response) - STEP_POINTS, points)
    sampled = response[instants]
    moved = response[instants + STEP_POINTS] - sampled
    energy = np.sum(sampled**2)
    return np.array([np.sum(moved[k + 1:]**2) / energy for k in range(symbols)])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--model", required=True, help="folder of the loop model's response files")
    parser.add_argument("--loops", default="loop1,loop5", help="reference loops at 4 MBd")
    parser.add_argument("--symbols", type=int, default=8)
    args = parser.parse_args()
    shape = np.array(pkgconst.require(["SHAPE_COEF"])["SHAPE_COEF"], dtype=float)
    for loop in args.loops.split(","):
        meta, pulse = respfile.read(f"{args.model}/{loop}_rate0_echo.f64")
        points = 512
        response = symbol_echo(np.asarray(pulse, dtype=float), shape, points)
        curves = np.array([transient(response, points, offset, args.symbols) for offset in range(0, points, 8)])
        for label, curve in (("median", np.median(curves, axis=0)), ("worst", np.max(curves, axis=0))):
            text = " ".join(f"{10 * np.log10(value):6.1f}" for value in curve)
            print(f"{loop} {label:6s} dB of the echo, symbols 0 to {args.symbols - 1} after the step: {text}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
