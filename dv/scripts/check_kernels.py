#!/usr/bin/env python3
"""Checks the kernel outputs dumped by the model or the harness against SciPy and NumPy."""

import argparse
import sys

import numpy as np
from scipy.fft import dct

Q15 = 2.0**15
Q30 = 2.0**30


def dct2(block):
    return dct(dct(block, axis=1, norm="ortho"), axis=0, norm="ortho")


def decompose(theta, eps, table):
    """Integer replay of the kernel's micro-rotation choice, for the trip count."""
    z, count = theta, 0
    while abs(z) > eps:
        a = abs(z)
        k = 21 - ((a >> 8).bit_length() - 1)
        mid = (table[k] + table[k + 1]) >> 1
        i = k if a >= mid else k + 1
        z = z + table[i] if z < 0 else z - table[i]
        count += 1
    return count, z


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    args = parser.parse_args()

    failures, counts = [], {"dct": 0, "cordic": 0, "angle": 0, "table": 0, "cta": 0}
    tables = {}
    cta = ""
    reference_table = [int(np.floor(np.arctan(2.0**-i) * Q30 + 0.5)) for i in range(32)]
    with open(args.dump, encoding="utf-8") as dump:
        for line in dump:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "cta":
                cta = f"cta {int(fields[1]):04x} "
                counts["cta"] += 1
                continue
            kind, warp = fields[0], int(fields[1])
            values = [int(item) for item in fields[2:]]
            if kind == "table":
                tables[warp] = values
                counts[kind] += 1
                if values != reference_table:
                    failures.append(f"{cta}warp {warp}: arctangent table differs from NumPy")
                continue
            lane = values[0]
            counts[kind] += 1
            where = f"{cta}{kind} warp {warp} lane {lane}"
            if kind == "dct":
                block = np.array(values[1:65], dtype=float).reshape(8, 8)
                result = np.array(values[65:129], dtype=float).reshape(8, 8)
                error = np.abs(result - dct2(block)).max()
                if error > 1.0:
                    failures.append(f"{where}: largest error {error:.3f} LSB")
            elif kind == "cordic":
                theta, x, y = values[1:4]
                expected = np.array([np.cos(theta / Q30), np.sin(theta / Q30)]) * Q15
                error = np.abs(np.array([x, y]) - expected).max()
                if error > 1.0:
                    failures.append(f"{where}: angle {theta / Q30:.6f}, error {error:.3f} LSB")
            elif kind == "angle":
                theta, eps, x, y, count, residual = values[1:7]
                expected_count, expected_residual = decompose(theta, eps, tables[warp])
                angle = (theta - residual) / Q30
                expected = np.array([np.cos(angle), np.sin(angle)]) * Q15
                error = np.abs(np.array([x, y]) - expected).max()
                if error > 1.0:
                    failures.append(f"{where}: angle {angle:.6f}, error {error:.3f} LSB")
                if abs(residual) > eps:
                    failures.append(f"{where}: residual {residual} exceeds precision {eps}")
                if (count, residual) != (expected_count, expected_residual):
                    failures.append(
                        f"{where}: {count} steps to residual {residual}, expected {expected_count} to {expected_residual}"
                    )
            else:
                failures.append(f"unknown record '{kind}'")

    if not counts["dct"] or not counts["cordic"] or not counts["angle"]:
        failures.append(f"dump is missing a kernel: {counts}")
    ctas = f" of {counts['cta']} CTAs" if counts["cta"] else ""
    print(f"checked {counts['dct']} DCT blocks, {counts['cordic']} CORDIC lanes, {counts['angle']} decomposition lanes{ctas}")
    for failure in failures[:20]:
        print(failure)
    if failures:
        print(f"FAIL: {len(failures)} mismatches")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
