#!/usr/bin/env python3
import argparse
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

import channel  # noqa: E402
import noise  # noqa: E402
import receiver  # noqa: E402
import respfile  # noqa: E402

# SWEEP
SCENARIO = "white+next"
GAUGE_LENGTHS_M = {
    "pe04": range(100, 2001, 100),
    "pe05": range(100, 2601, 100),
}


# Cables for a lower rate. Loss at Nyquist grows about with the root of frequency, so the 4 MBd
# lengths stretch by the root of the rate ratio, at twice the spacing to keep a rate's sweep short.
def gauge_lengths(rate_step):
    if rate_step == 0:
        return GAUGE_LENGTHS_M
    stretch = np.sqrt(channel.SYMBOL_RATES[0] / channel.SYMBOL_RATES[rate_step])
    lengths = {}
    for cable, base in GAUGE_LENGTHS_M.items():
        spacing = 50 * int(round(2 * base.step * stretch / 50))
        lengths[cable] = range(spacing, int(base.stop * stretch), spacing)
    return lengths


def main(argv=None):
    parser = argparse.ArgumentParser(description="Far-end pulses, noise filters and tracking phases of the beta sweep.")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--rate", type=int, default=0, choices=range(8), help="rate step of the sweep")
    args = parser.parse_args(argv)
    rate_step = args.rate
    os.makedirs(args.out, exist_ok=True)

    checks = channel.Checks()
    rx = receiver.load_receiver()
    symbol_rate = channel.SYMBOL_RATES[rate_step]
    scenario = next(s for s in receiver.SCENARIOS if s.name == SCENARIO)

    # Noise filters of the reference noise, named as the link harness reads them
    firs = noise.noise_firs(symbol_rate, noise.NEXT_DISTURBERS, receiver.TRANSMIT_WORD_RMS)
    for label in ("white", "next"):
        respfile.write(
            os.path.join(args.out, f"noise_{label}_rate{rate_step}.f64"),
            respfile.KIND_NOISE_FIR,
            channel.DAC_PER_SYMBOL,
            symbol_rate,
            firs["sample_rate"],
            firs[label],
            rate_step=rate_step,
        )

    # One far-end pulse and one tracking phase a cable
    rows = []
    for cable, lengths in gauge_lengths(rate_step).items():
        for length in lengths:
            name = f"{cable}_{length:04d}m"
            loop = channel.Loop(name, cable, float(length))
            pulses = channel.loop_pulses(loop, symbol_rate)
            setup = receiver.setup_loop(loop, symbol_rate, rx, scenario, pulses)
            result = receiver.analyse(setup, rx)
            best = result.tracking
            t_s = receiver.absolute_phase(setup, best.phase)
            checks.expect(np.isfinite(result.lock), f"{name} has an M&M lock")
            checks.expect(t_s > 0.0, f"{name} samples after the first DAC word")
            respfile.write(
                os.path.join(args.out, f"{name}_rate{rate_step}_far.f64"),
                respfile.KIND_FAR,
                channel.POINTS_PER_SYMBOL,
                symbol_rate,
                pulses["sample_rate"],
                pulses["far"],
                rate_step=rate_step,
            )
            loss = float(channel.insertion_loss_db(symbol_rate / 2.0, cable, float(length)))
            rows.append(
                f"{name} {cable} {length} {loss:.2f} {result.lock:.1f} {best.phase} {t_s:.6f}"
                f" {best.c_m1:.5f} {best.snr_db:.2f}"
            )
            print(rows[-1], flush=True)

    with open(os.path.join(args.out, "sweep.txt"), "w") as handle:
        handle.write(f"# rate_step {rate_step}\n")
        handle.write("# name cable length_m loss_nyq_dB mm_lock opt_phase t_s_ui model_c_m1 model_snr_dB\n")
        handle.write("\n".join(rows) + "\n")
    return checks.finish("beta sweep")


if __name__ == "__main__":
    sys.exit(main())
