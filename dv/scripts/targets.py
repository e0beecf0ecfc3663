#!/usr/bin/env python3
"""Compares the issue rate and the bank reads of the kernel mix against the requirement's targets."""

import re
import sys

ISSUE_RATE_MIN = 1.5
BANK_READ_CUT_MIN = 0.40
TARGET = "dv-top-targets"

COUNTERS = re.compile(r"^counters: (\d+) cycles, (\d+) issued, ([0-9.]+) warp-instructions per cycle, "
                      r"(\d+) bank reads, ([0-9.]+) per instruction")


def read_run(path):
    try:
        with open(path) as log:
            text = log.read()
    except OSError as err:
        return None, f"{path}: {err.strerror}"
    if not re.search(r"^PASS$", text, re.M):
        return None, f"{path}: the run did not pass"
    for line in text.splitlines():
        match = COUNTERS.match(line)
        if match:
            cycles, issued, bank_reads = int(match[1]), int(match[2]), int(match[4])
            if not cycles or not issued:
                return None, f"{path}: zero cycles or instructions"
            return {"rate": issued / cycles, "reads": bank_reads / issued}, None
    return None, f"{path}: no counter line"


def main():
    if len(sys.argv) != 3:
        print("usage: targets.py RFC_ON_LOG RFC_OFF_LOG")
        return 2
    on, error_on = read_run(sys.argv[1])
    off, error_off = read_run(sys.argv[2])
    missed = 0
    for error in (error_on, error_off):
        if error:
            print(f"{TARGET}: cannot measure: {error}")
            missed += 1
    if on:
        verdict = "met" if on["rate"] >= ISSUE_RATE_MIN else "MISSED"
        missed += verdict != "met"
        print(f"{TARGET}: issue rate {on['rate']:.3f} warp-instructions per cycle, target at least "
              f"{ISSUE_RATE_MIN}: {verdict}")
    if on and off:
        cut = 1.0 - on["reads"] / off["reads"] if off["reads"] else 0.0
        verdict = "met" if cut >= BANK_READ_CUT_MIN else "MISSED"
        missed += verdict != "met"
        print(f"{TARGET}: bank reads per instruction {on['reads']:.3f} with the RFC on, {off['reads']:.3f} off, "
              f"{100 * cut:.1f}% fewer, target at least {100 * BANK_READ_CUT_MIN:.0f}%: {verdict}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
