#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import tempfile

import numpy as np

FFE_TAPS = 24
FBF_TAPS = 96
BLOCK = 10000


def read_dump(path):
    residuals, shifts, levels, cm1 = [], [], [], []
    with open(path) as lines:
        for line in lines:
            words = line.split()
            if words[0] == "r":
                residuals.append(int(words[1]))
                shifts.append(int(words[3]))
            elif words[0] == "d":
                levels.append(int(words[1]))
                cm1.append(int(words[3]))
    residuals = np.array(residuals, dtype=np.int64)
    shifts = np.array(shifts, dtype=np.int64)
    x = (residuals * (np.int64(1) << shifts) + 8) >> 4  # x as the equalizer forms it
    return x, np.array(levels, dtype=np.int64), np.array(cm1, dtype=float) / 2.0**14


def regressors(x, levels, rows, offset):
    """FFE taps x[n + offset .. n + offset + 23], cursor on the oldest, and the FBF's 96 past levels."""
    columns = [x[rows + offset + i] for i in range(FFE_TAPS)]
    columns += [levels[rows - j] for j in range(1, FBF_TAPS + 1)]
    return np.stack(columns, axis=1).astype(float)


def least_squares(x, levels, rows, offset):
    a = regressors(x, levels, rows, offset)
    y = levels[rows].astype(float)
    w = np.linalg.solve(a.T @ a, a.T @ y)
    error = y - a @ w
    return w, 10.0 * np.log10(np.mean(y**2) / np.mean(error**2))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Least-squares equalizer on a model link's dumped window.")
    parser.add_argument("dump", help="one end's file of the model link's +dump")
    parser.add_argument("--driver", help="dfe_channel binary, to run the bit-exact equalizer on the same input")
    parser.add_argument("--repeat", type=int, default=3, help="copies of the window the driver runs")
    args = parser.parse_args(argv)

    x, levels, cm1 = read_dump(args.dump)
    if x.size < 3 * BLOCK or levels.size < 3 * BLOCK:
        print(f"FAIL: {args.dump} holds {x.size} inputs and {levels.size} decisions")
        return 1

    # The cursor of decision n is the alignment whose c[-1] lies nearest the link's own, among those
    # that open the eye with the largest FFE tap on the cursor.
    first = FBF_TAPS + 64
    last = min(levels.size, x.size - 64) - 64
    rows = np.arange(first, last)
    fits = []
    for offset in range(-32, -14):
        w, snr = least_squares(x, levels, rows[: BLOCK * 2], offset)
        if snr > 10.0 and np.argmax(np.abs(w[:FFE_TAPS])) == 0:
            fits.append((abs(w[1] / w[0] - np.mean(cm1)), offset))
    if not fits:
        print("FAIL: no alignment opens the eye")
        return 1
    offset = min(fits)[1]

    w, whole = least_squares(x, levels, rows, offset)
    blocks = [least_squares(x, levels, rows[i : i + BLOCK], offset)[1] for i in range(0, rows.size - BLOCK + 1, BLOCK)]
    print(f"alignment {offset}, link c[-1] {np.mean(cm1):.4f}, fitted c[-1] {w[1] / w[0]:.4f}")
    print(f"least squares over {rows.size} symbols {whole:.2f} dB, per {BLOCK} symbols {np.mean(blocks):.2f} dB")

    if not args.driver:
        return 0

    # Each input word is paired with the level whose cursor it is. The driver's shift of 4 passes x through.
    cursor = np.arange(levels.size) + offset
    kept = (cursor >= 0) & (cursor < x.size)
    paired = np.zeros(x.size, dtype=np.int64)
    paired[cursor[kept]] = levels[kept]
    span = slice(max(offset, 0) + 64, min(x.size, levels.size + offset) - 64)
    words = np.tile(x[span], args.repeat)
    paired = np.tile(paired[span], args.repeat)
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "residuals.bin")
        np.stack((words, paired), axis=1).astype(np.int32).tofile(path)
        result = subprocess.run(
            [args.driver, path, "const=1", "train=-1", "window=100000"], capture_output=True, text=True
        )
    if result.returncode not in (0, 3):
        print(result.stdout + result.stderr)
        print("FAIL: the driver did not run")
        return 1
    for line in result.stdout.splitlines():
        if line.startswith(("snr_nominal_dB", "g ")):
            print(f"bit-exact equalizer from reset on this input: {line}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
