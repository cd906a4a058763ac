#!/usr/bin/env python3
# =============================================================================
# shaping.py
# Shaped subscriber rates from the decision log
# =============================================================================
"""Measure each shaped subscriber's rate from the decision log.

The test writes shaping.csv beside the decision log, one row per subscriber
with the rate it must receive in bits per second. A row whose kind starts
with "group" names a group instead, whose rate is that of all its
subscribers. Every whole window between the start and end times is measured,
and each rate in every window must lie within the tolerance of its target.
"""

import argparse
import csv
import os
import sys

import numpy as np


# -----------------------------------------------------------------------------
# Input
# -----------------------------------------------------------------------------

def read_columns(path, names):
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle))
    return {name: np.array([int(row[name]) for row in rows], dtype=np.int64) for name in names}


def read_targets(path):
    targets = {}
    with open(path, newline="") as handle:
        for row in csv.DictReader(handle):
            targets[int(row["subscriber"])] = (int(row["rate_bps"]), row["kind"])
    return targets


# -----------------------------------------------------------------------------
# Rates
# -----------------------------------------------------------------------------

def window_rates(times, nodes, lengths, node, start_ns, window_ns, windows, overhead):
    """Rate of one subscriber or group in each window, in bits per second.

    A window's rate is the bits of its frames but the last over the time from
    its first frame to its last, so a frame that straddles an edge of the
    window costs nothing. A window with fewer than two frames has rate 0.
    """
    chosen = nodes == node
    sent = times[chosen]
    bits = 8.0 * (lengths[chosen] + overhead)
    rates = np.zeros(windows)
    for window in range(windows):
        begin = start_ns + window * window_ns
        inside = np.nonzero((sent >= begin) & (sent < begin + window_ns))[0]
        if len(inside) < 2 or sent[inside[-1]] == sent[inside[0]]:
            continue
        span_ns = sent[inside[-1]] - sent[inside[0]]
        rates[window] = bits[inside[:-1]].sum() / (span_ns * 1e-9)
    return rates


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("directory", help="test build folder with the decision log")
    parser.add_argument("--start-ns", type=int, required=True,
                        help="time of day at which the first window opens")
    parser.add_argument("--end-ns", type=int, default=None,
                        help="time of day after which no window may end")
    parser.add_argument("--window-us", type=float, default=200.0)
    parser.add_argument("--tolerance", type=float, default=0.01)
    parser.add_argument("--overhead", type=int, default=0,
                        help="bytes counted per frame beside its length")
    args = parser.parse_args()

    log = read_columns(os.path.join(args.directory, "decisions.csv"),
                       ["tod_ns", "subscriber", "group", "length"])
    targets = read_targets(os.path.join(args.directory, "shaping.csv"))
    if len(log["tod_ns"]) == 0 or not targets:
        print("shaping: empty decision log or no targets")
        return 1

    window_ns = int(round(args.window_us * 1000))
    end_ns = log["tod_ns"].max() if args.end_ns is None else min(args.end_ns,
                                                                  log["tod_ns"].max())
    windows = int((end_ns - args.start_ns) // window_ns)
    if windows < 1:
        print(f"shaping: the log ends before one {args.window_us} us window")
        return 1

    failures = 0
    worst = 0.0
    print(f"{'node':>6} {'kind':>10} {'target Gb/s':>12} {'lowest':>10} {'highest':>10} "
          f"{'error':>8}")
    for node in sorted(targets):
        rate, kind = targets[node]
        nodes = log["group"] if kind.startswith("group") else log["subscriber"]
        rates = window_rates(log["tod_ns"], nodes, log["length"], node,
                             args.start_ns, window_ns, windows, args.overhead)
        error = np.max(np.abs(rates - rate)) / rate
        worst = max(worst, error)
        verdict = "" if error <= args.tolerance else "  FAIL"
        print(f"{node:>6} {kind:>10} {rate / 1e9:>12.4f} {rates.min() / 1e9:>10.4f} "
              f"{rates.max() / 1e9:>10.4f} {100 * error:>7.3f}%{verdict}")
        if verdict:
            failures += 1
    print(f"MEASURE shaping worst_rate_error={100 * worst:.3f} % target <= "
          f"{100 * args.tolerance:.1f} % over {args.window_us} us")
    print(f"shaping: {len(targets)} subscribers, {windows} windows of {args.window_us} us, "
          f"{failures} outside {100 * args.tolerance:.1f}%")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
