#!/usr/bin/env python3
# =============================================================================
# fairness.py
# Service deviation from a fluid reference, per level
# =============================================================================
"""Compare the scheduler's decision log with a fluid GPS reference.

The reference serves each parent's decisions, byte for byte, to its backlogged
children in proportion to their weights. WF2Q+ children must stay within one
maximum frame plus one byte per frame served of the reference. DWRR children
must stay within one quantum plus one maximum frame over whole rounds, which
at an arbitrary decision allows twice that. Where every subscriber of a DWRR
group stays backlogged, runs of whole rounds are found in the log and the
bound is checked over them as it stands. With --wf2q-replay the WF2Q+
groups are also scheduled by the specified algorithm on the same arrivals, and
the deviation of that schedule is printed beside the design's.
"""

import argparse
import csv
import os
import sys

import numpy as np


# -----------------------------------------------------------------------------
# Input
# -----------------------------------------------------------------------------

def read_table(path):
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle))
    if not rows:
        return {}
    return {key: np.array([int(row[key]) for row in rows], dtype=np.int64) for key in rows[0]}


def read_config(path):
    config = {"sub": {}, "group": {}, "profile": {}, "test": {}}
    with open(path, newline="") as handle:
        for row in csv.DictReader(handle):
            entry = config[row["kind"]].setdefault(int(row["index"]), {})
            entry[row["field"]] = int(row["value"])
    return config


# -----------------------------------------------------------------------------
# Fluid reference
# -----------------------------------------------------------------------------

def fluid_deviation(children, weights, arrivals, services):
    """Largest lead and lag of each child against the fluid reference.

    arrivals: (cycle, child, length) sorted by cycle.
    services: (cycle, child, length) of the parent, in decision order.
    Returns per child: max lead, max lag, frames served.
    """
    index = {child: n for n, child in enumerate(children)}
    weight = np.array([weights[child] for child in children], dtype=np.float64)
    arrived = np.zeros(len(children))
    fluid = np.zeros(len(children))
    real = np.zeros(len(children))
    frames = np.zeros(len(children), dtype=np.int64)
    lead = np.zeros(len(children))
    lag = np.zeros(len(children))
    lag_frames = np.zeros(len(children), dtype=np.int64)
    next_arrival = 0

    for cycle, child, length in services:
        while next_arrival < len(arrivals) and arrivals[next_arrival][0] <= cycle:
            _, arriving, size = arrivals[next_arrival]
            arrived[index[arriving]] += size
            next_arrival += 1

        # water-filling of this decision's bytes over the fluid backlog
        remaining = float(length)
        while remaining > 1e-9:
            backlog = arrived - fluid
            active = backlog > 1e-9
            if not active.any():
                break
            share = np.where(active, weight, 0.0)
            share = share / share.sum() * remaining
            capped = np.minimum(share, np.where(active, backlog, 0.0))
            fluid += capped
            remaining -= capped.sum()
            if np.allclose(capped, share):
                break

        slot = index[child]
        real[slot] += length
        frames[slot] += 1
        deviation = real - fluid
        lead = np.maximum(lead, deviation)
        worse = -deviation > lag
        lag = np.where(worse, -deviation, lag)
        lag_frames = np.where(worse, frames, lag_frames)
    return lead, lag, frames, lag_frames


def wf2q_schedule(children, recips, arrivals, services):
    """The decisions that WF2Q+ as specified makes in the same decision slots.

    Each frame of the log arrives at its enqueue cycle, and every slot of the
    parent's decisions serves the committed head, which is chosen after the
    decision before it or when the parent becomes backlogged. A child starts
    at max(last finish, V), the head is the smallest (finish, child) among
    children whose start has reached V, V jumps to the smallest start when
    none has, and a decision of L bytes advances V by L. Both schedules hold
    the same number of frames at every slot, so every slot has a frame.
    """
    queue = {child: [] for child in children}
    start = {child: 0 for child in children}
    finish = {child: 0 for child in children}
    last = {child: 0 for child in children}
    backlog = set()
    state = {"virtual": 0, "head": None}
    schedule = []

    def service(child, length):
        return (min(max(length, 64), 9216) * recips[child]) >> 8

    def choose():
        if not backlog:
            return None
        eligible = [c for c in backlog if start[c] <= state["virtual"]]
        if not eligible:
            state["virtual"] = min(start[c] for c in backlog)
            eligible = [c for c in backlog if start[c] <= state["virtual"]]
        return min(eligible, key=lambda c: (finish[c], c))

    next_arrival = 0
    for cycle, _, _ in services:
        while next_arrival < len(arrivals) and arrivals[next_arrival][0] <= cycle:
            _, child, length = arrivals[next_arrival]
            next_arrival += 1
            queue[child].append(length)
            if child in backlog:
                continue
            backlog.add(child)
            start[child] = max(last[child], state["virtual"])
            finish[child] = start[child] + service(child, length)
            if state["head"] is None:
                state["head"] = choose()
        if state["head"] is None:
            state["head"] = choose()
        child = state["head"]
        length = queue[child].pop(0)
        schedule.append((cycle, child, min(max(length, 64), 9216)))
        state["virtual"] += min(max(length, 64), 9216)
        start[child] = finish[child]
        if queue[child]:
            finish[child] = start[child] + service(child, queue[child][0])
        else:
            backlog.discard(child)
            last[child] = start[child]
        state["head"] = choose()
    return schedule


# -----------------------------------------------------------------------------
# Levels
# -----------------------------------------------------------------------------

def check_level(label, parents, max_frame, rounding, report):
    """parents: name -> (children, weights, arrivals, services, quantum per child)."""
    worst = 0.0
    failures = 0
    for name, (children, weights, arrivals, services, quanta) in sorted(parents.items()):
        if len(children) < 2 or len(services) == 0:
            continue
        lead, lag, frames, lag_frames = fluid_deviation(children, weights, arrivals, services)
        for n, child in enumerate(children):
            if rounding:
                bound_lead = max_frame + frames[n]
                bound_lag = max_frame + lag_frames[n]
            else:
                # Round edges are not visible in the log, so a partial round
                # at either end of the interval adds one more quantum and frame.
                bound_lead = 2 * (quanta[child] + max_frame)
                bound_lag = 2 * (quanta[child] + max_frame)
            ratio = max(lead[n] / bound_lead, lag[n] / bound_lag)
            worst = max(worst, ratio)
            if ratio > 1.0:
                failures += 1
                report.append(f"{label} {name} child {child}: lead {lead[n]:.0f} bytes "
                              f"(bound {bound_lead}), lag {lag[n]:.0f} bytes (bound {bound_lag})")
    return worst, failures


def largest_quantum(config, sub):
    """The bound across a commit takes the larger of the quanta before and after."""
    row = config["sub"][sub]
    return max(row["quantum"], row.get("quantum_max", 0))


def group_is_wf2q(config, group):
    return config["group"].get(group, {}).get("mode", 0) == 1


def build_parents(decisions, enqueues, config, level):
    sub_group = {sub: row["group"] for sub, row in config["sub"].items()}
    parents = {}

    def parent_of(queue):
        sub = queue // 8
        cls = queue % 8
        if sub not in sub_group:
            return None, None
        group = sub_group[sub]
        if level == "port":
            return f"port{group // 16}", group
        if level == "class":
            return (f"sub{sub}", cls) if cls >= 2 else (None, None)
        if group_is_wf2q(config, group) != (level == "sub"):
            return None, None
        return f"group{group}", sub

    def weight_of(child, parent):
        if level == "port":
            return 256.0 / config["group"][child]["recip"]
        if level == "class":
            sub = int(parent[3:])
            profile = config["sub"][sub]["profile"]
            return 256.0 / config["profile"][profile][f"class{child}"]
        if level == "sub":
            return 256.0 / config["sub"][child]["recip"]
        return float(config["sub"][child]["quantum"])

    for n in range(len(enqueues.get("cycle", []))):
        parent, child = parent_of(int(enqueues["queue"][n]))
        if parent is None:
            continue
        entry = parents.setdefault(parent, ({}, [], []))
        entry[0][child] = True
        entry[1].append((int(enqueues["cycle"][n]), child, int(enqueues["length"][n])))
    for n in range(len(decisions.get("cycle", []))):
        parent, child = parent_of(int(decisions["queue"][n]))
        if parent is None:
            continue
        entry = parents.setdefault(parent, ({}, [], []))
        entry[0][child] = True
        entry[2].append((int(decisions["cycle"][n]), child, int(decisions["sched_length"][n])))

    result = {}
    for parent, (children, arrivals, services) in parents.items():
        names = sorted(children)
        try:
            weights = {child: weight_of(child, parent) for child in names}
        except (KeyError, ZeroDivisionError):
            continue
        quanta = {child: (largest_quantum(config, child) if level == "dwrr" else 0)
                  for child in names}
        result[parent] = (names, weights, sorted(arrivals), services, quanta)
    return result


# -----------------------------------------------------------------------------
# Whole rounds
# -----------------------------------------------------------------------------

def round_deviation(subs, quanta, arrivals, services):
    """Worst |sent - rounds x quantum| over windows of whole rounds.

    services: (cycle, sub, length) of one DWRR group in decision order. A visit
    is a run of decisions of one subscriber. Where every subscriber stays
    backlogged the visits follow the ring, so any run of k x n visits in which
    each of the n subscribers has exactly k visits spans k whole rounds, and
    each subscriber was credited k quanta in it. A visit after which its
    subscriber held no frame ended because it went idle, which clears the
    deficit, so windows holding one are left out. Returns per subscriber the
    worst deviation and the number of windows checked.
    """
    index = {sub: n for n, sub in enumerate(subs)}
    count = len(subs)
    stored = np.zeros(count, dtype=np.int64)
    taken = np.zeros(count, dtype=np.int64)
    next_arrival = 0
    visits = []
    for cycle, sub, length in services:
        while next_arrival < len(arrivals) and arrivals[next_arrival][0] <= cycle:
            stored[index[arrivals[next_arrival][1]]] += 1
            next_arrival += 1
        slot = index[sub]
        taken[slot] += 1
        if visits and visits[-1][0] == slot:
            visits[-1][1] += length
        else:
            visits.append([slot, length, False])
        visits[-1][2] = stored[slot] <= taken[slot]
    total = len(visits)
    if total < count:
        return np.zeros(count), 0
    seen = np.zeros((total + 1, count), dtype=np.int64)
    sent = np.zeros((total + 1, count), dtype=np.int64)
    idle = np.zeros(total + 1, dtype=np.int64)
    for n, (slot, length, emptied) in enumerate(visits):
        seen[n + 1] = seen[n]
        sent[n + 1] = sent[n]
        seen[n + 1, slot] += 1
        sent[n + 1, slot] += length
        idle[n + 1] = idle[n] + int(emptied)
    quantum = np.array([quanta[sub] for sub in subs], dtype=np.int64)
    worst = np.zeros(count)
    windows = 0
    rounds = 1
    while rounds * count <= total:
        span = rounds * count
        visits_in = seen[span:] - seen[:-span]
        whole = np.all(visits_in == rounds, axis=1) & (idle[span:] == idle[:-span])
        if whole.any():
            deviation = np.abs((sent[span:] - sent[:-span])[whole] - rounds * quantum)
            worst = np.maximum(worst, deviation.max(axis=0))
            windows += int(whole.sum())
        rounds += 1
    return worst, windows


def check_rounds(parents, max_frame, report):
    """DWRR bound over whole rounds: one quantum plus one maximum frame."""
    worst_ratio = 0.0
    failures = 0
    checked = 0
    for name, (children, _, arrivals, services, quanta) in sorted(parents.items()):
        if len(children) < 2 or len(services) == 0:
            continue
        # a quantum below the largest frame leaves rounds without a visit
        if min(quanta[child] for child in children) < max_frame:
            continue
        worst, windows = round_deviation(children, quanta, arrivals, services)
        if windows == 0:
            continue
        checked += 1
        for n, child in enumerate(children):
            bound = quanta[child] + max_frame
            worst_ratio = max(worst_ratio, worst[n] / bound)
            if worst[n] > bound:
                failures += 1
                report.append(f"rounds {name} child {child}: {worst[n]:.0f} bytes from its "
                              f"quanta over whole rounds (bound {bound})")
    return worst_ratio, failures, checked


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("directory", help="test build folder with the decision log")
    parser.add_argument("--dwrr", action="store_true", help="subscribers in each group")
    parser.add_argument("--wf2q-ports", action="store_true", help="groups on each port")
    parser.add_argument("--wf2q-classes", action="store_true", help="classes 2 to 7")
    parser.add_argument("--wf2q-subs", action="store_true",
                        help="subscribers in each WF2Q+ group")
    parser.add_argument("--dwrr-rounds", action="store_true",
                        help="subscribers in each DWRR group over whole rounds")
    parser.add_argument("--wf2q-replay", action="store_true",
                        help="the GPS deviation of the specified WF2Q+ schedule of each "
                             "WF2Q+ group, as a measure")
    parser.add_argument("--report-only", action="store_true",
                        help="print the measures without failing on the bounds")
    args = parser.parse_args()

    decisions = read_table(os.path.join(args.directory, "decisions.csv"))
    enqueues = read_table(os.path.join(args.directory, "enqueues.csv"))
    config = read_config(os.path.join(args.directory, "config.csv"))
    if not decisions:
        print("fairness: the decision log is empty")
        return 1
    max_frame = int(decisions["sched_length"].max())

    test = os.path.basename(os.path.normpath(args.directory))
    report = []
    failures = 0
    levels = [("dwrr", args.dwrr, False), ("port", args.wf2q_ports, True),
              ("class", args.wf2q_classes, True), ("sub", args.wf2q_subs, True)]
    for level, wanted, rounding in levels:
        if not wanted:
            continue
        parents = build_parents(decisions, enqueues, config, level)
        worst, failed = check_level(level, parents, max_frame, rounding, report)
        failures += failed
        print(f"MEASURE {test} {level}_worst_deviation={worst:.3f} of bound "
              f"({len(parents)} parents, max frame {max_frame})")
    if args.wf2q_replay:
        # The same bound applied to the specified algorithm's own schedule
        # tells a fault of the design from a backlog that WF2Q+ does not
        # follow within one frame of GPS. It is a measure, never a pass rule.
        parents = build_parents(decisions, enqueues, config, "sub")
        replayed = {}
        for name, (children, weights, arrivals, services, quanta) in parents.items():
            recips = {child: config["sub"][child]["recip"] for child in children}
            schedule = wf2q_schedule(children, recips, arrivals, services)
            replayed[name] = (children, weights, arrivals, schedule, quanta)
        worst, _ = check_level("replay", replayed, max_frame, True, [])
        print(f"MEASURE {test} sub_replay_worst_deviation={worst:.3f} of bound "
              f"({len(replayed)} parents, specified WF2Q+ on the same arrivals, not a pass rule)")
    if args.dwrr_rounds:
        parents = build_parents(decisions, enqueues, config, "dwrr")
        worst, failed, checked = check_rounds(parents, max_frame, report)
        failures += failed
        print(f"MEASURE {test} dwrr_round_worst_deviation={worst:.3f} of bound "
              f"({checked} groups with whole rounds, max frame {max_frame})")
        if checked == 0:
            report.append("rounds: no group had a window of whole rounds")
            failures += 1
    for line in report[:40]:
        print("FAIRNESS VIOLATION " + line)
    if args.report_only:
        return 0
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
