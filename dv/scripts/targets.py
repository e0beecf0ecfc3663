#!/usr/bin/env python3
"""Compares the issue rate and the bank reads of the kernel mix against the requirement's targets."""

import re
import sys

ISSUE_RATE_MIN = 1.5
BANK_READ_CUT_MIN = 0.40
WINDOW_CYCLES_MIN = 50000
TARGET = "dv-top-targets"

COUNTERS = re.compile(r"^counters: (\d+) cycles, (\d+) issued, ([0-9.]+) warp-instructions per cycle, "
                      r"(\d+) bank reads, ([0-9.]+) per instruction")
WINDOW = re.compile(r"^window: cycles (\d+) to (\d+), (\d+) cycles, (\d+) issued, ([0-9.]+) warp-instructions per cycle")
WINDOW_COUNTERS = re.compile(r"^window: counters (\d+) cycles, (\d+) issued, (\d+) bank reads, ([0-9.]+) per instruction")
ISSUED = re.compile(r"^window: partition (\d), issued in (\d+) cycles \(([0-9.]+)%\)")
IDLE = re.compile(r"^window: partition (\d), idle, ([^:]+): (\d+) \(([0-9.]+)%\)")
STALLS = re.compile(r"^window: scoreboard stalls, partition (\d): (\d+) cycles")
BLOCKER = re.compile(r"^window: scoreboard stalls, partition (\d), ([^:]+): (\d+) \(([0-9.]+)%\)")
SUSTAINED = re.compile(r"^sustained: (\d+) CTAs launched, (\d+) checked")


def read_log(path):
    try:
        with open(path) as log:
            text = log.read()
    except OSError as err:
        return None, f"{path}: {err.strerror}"
    if not re.search(r"^PASS$", text, re.M):
        return None, f"{path}: the run did not pass"
    return text.splitlines(), None


def read_one_shot(path):
    lines, error = read_log(path)
    if error:
        return None, error
    for line in lines:
        match = COUNTERS.match(line)
        if match:
            cycles, issued = int(match[1]), int(match[2])
            if not cycles or not issued:
                return None, f"{path}: zero cycles or instructions"
            return {"rate": issued / cycles, "cycles": cycles}, None
    return None, f"{path}: no counter line"


def read_window(path):
    lines, error = read_log(path)
    if error:
        return None, error
    run = {"partitions": {}, "blockers": {}, "stalls": {}}
    for line in lines:
        if match := WINDOW.match(line):
            run.update(start=int(match[1]), end=int(match[2]), cycles=int(match[3]), issued=int(match[4]))
        elif match := WINDOW_COUNTERS.match(line):
            run.update(counted=int(match[2]), bank_reads=int(match[3]))
        elif match := ISSUED.match(line):
            run["partitions"].setdefault(int(match[1]), []).append(("issued", float(match[3])))
        elif match := IDLE.match(line):
            run["partitions"].setdefault(int(match[1]), []).append((match[2], float(match[4])))
        elif match := STALLS.match(line):
            run["stalls"][int(match[1])] = int(match[2])
        elif match := BLOCKER.match(line):
            run["blockers"].setdefault(int(match[1]), []).append((match[2], int(match[3]), float(match[4])))
        elif match := SUSTAINED.match(line):
            run.update(ctas=int(match[2]))
    for key in ("cycles", "issued", "counted", "bank_reads", "ctas"):
        if key not in run:
            return None, f"{path}: no window figure '{key}'"
    if run["cycles"] < WINDOW_CYCLES_MIN:
        return None, f"{path}: the window is {run['cycles']} cycles, shorter than {WINDOW_CYCLES_MIN}"
    if not run["issued"] or not run["counted"]:
        return None, f"{path}: no instruction issued in the window"
    if len(run["partitions"]) != 2 or len(run["blockers"]) != 2 or len(run["stalls"]) != 2:
        return None, f"{path}: the window breakdown is incomplete"
    run["rate"] = run["issued"] / run["cycles"]
    run["reads"] = run["bank_reads"] / run["counted"]
    return run, None


def print_breakdown(run):
    for partition in sorted(run["partitions"]):
        shares = ", ".join(f"{name} {share:.1f}%" for name, share in run["partitions"][partition])
        print(f"{TARGET}: partition {partition} over the window: {shares}")
        classes = ", ".join(f"{name} {share:.1f}%" for name, _, share in run["blockers"][partition])
        print(f"{TARGET}: partition {partition}, {run['stalls'][partition]} scoreboard stall cycles by the oldest "
              f"blocking entry: {classes}")


def main():
    if len(sys.argv) != 4:
        print("usage: targets.py ONE_SHOT_LOG RFC_ON_LOG RFC_OFF_LOG")
        return 2
    one_shot, error_shot = read_one_shot(sys.argv[1])
    on, error_on = read_window(sys.argv[2])
    off, error_off = read_window(sys.argv[3])
    missed = 0
    for error in (error_shot, error_on, error_off):
        if error:
            print(f"{TARGET}: cannot measure: {error}")
            missed += 1
    if on:
        verdict = "met" if on["rate"] >= ISSUE_RATE_MIN else "MISSED"
        missed += verdict != "met"
        beside = f"; one launch of the 48 warps gives {one_shot['rate']:.3f} up to its last exit" if one_shot else ""
        print(f"{TARGET}: issue rate {on['rate']:.3f} warp-instructions per cycle over the steady-state window "
              f"(cycles {on['start']} to {on['end']}, {on['cycles']}), target at least {ISSUE_RATE_MIN}: "
              f"{verdict}{beside}")
    if on and off:
        cut = 1.0 - on["reads"] / off["reads"] if off["reads"] else 0.0
        verdict = "met" if cut >= BANK_READ_CUT_MIN else "MISSED"
        missed += verdict != "met"
        print(f"{TARGET}: bank reads per instruction over the window {on['reads']:.3f} with the RFC on, "
              f"{off['reads']:.3f} off, {100 * cut:.1f}% fewer, target at least {100 * BANK_READ_CUT_MIN:.0f}%: "
              f"{verdict}")
    if on:
        print(f"{TARGET}: {on['ctas']} CTAs with the RFC on and {off['ctas'] if off else 'no'} with it off checked "
              f"against the model")
        print_breakdown(on)
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
