#!/usr/bin/env python3
# =============================================================================
# wf2q_check.py
# WF2Q+ eligibility replay of the decision log
# =============================================================================
"""Replay the port, subscriber and class WF2Q+ rules over the decision log.

Every decision must serve a child whose start has reached the virtual time and
whose finish is the smallest among the eligible children, after the virtual
time has jumped to the smallest start when no child was eligible. Stamps are
kept unbounded, so the design's wrapped 32-bit arithmetic must agree with them.
Committed heads are taken from the log itself: a group's or a subscriber's
head length is the length of its next decision, and a class's head is its
queue's next frame. Subscribers are replayed only in groups whose mode is
WF2Q+. With --tiers, a table of subscribers that stay in one tier, every
excess decision must find no committed rival, and a choice is compared only
with rivals of its own tier.
"""

import argparse
import os
import sys

import numpy as np

from fairness import read_config, read_table

# A group is locked by its update pass for a few cycles after a decision, and
# a child activated close to a decision may have been stamped on either side of
# it, so stamps and virtual times are kept as ranges.
LOCK_CYCLES = 32
ACTIVATION_CYCLES = 16

# A head is visible within 8 cycles of its enqueue and a command shows 3 or 4
# cycles after its decision, so a child enqueued up to 12 cycles before a
# logged command may be missed by that decision's virtual-time update, and a
# frame enqueued that close behind the last frame of its child may be read
# after the decision and start a new backlog.
UNSEEN_CYCLES = 12


class Node:
    """One WF2Q+ parent with unbounded stamps, each a (low, high) range."""

    def __init__(self, recips):
        self.recip = dict(recips)
        zero = {child: 0 for child in recips}
        self.start_lo, self.start_hi = dict(zero), dict(zero)
        self.finish_lo, self.finish_hi = dict(zero), dict(zero)
        self.last_lo, self.last_hi = dict(zero), dict(zero)
        self.count = dict(zero)
        self.arrivals = {child: [] for child in recips}
        self.activated = {child: -10**9 for child in recips}
        self.served_at = {child: -10**9 for child in recips}
        self.busy_since = None
        self.virtual_lo = 0
        self.virtual_hi = 0
        self.before_lo = 0
        self.decided_at = -10**9
        self.width = []

    def weight_of(self, child, length):
        return length * self.recip[child] >> 8

    def backlogged(self):
        return [child for child, n in self.count.items() if n > 0]

    def jump(self):
        backlog = self.backlogged()
        if not backlog:
            return
        if not any(self.start_lo[c] <= self.virtual_lo for c in backlog):
            self.virtual_lo = max(self.virtual_lo, min(self.start_lo[c] for c in backlog))
        if not any(self.start_hi[c] <= self.virtual_hi for c in backlog):
            self.virtual_hi = max(self.virtual_hi, min(self.start_hi[c] for c in backlog))
        self.virtual_hi = max(self.virtual_hi, self.virtual_lo)

    def restamp(self, child, head_length, low, high):
        self.start_lo[child] = max(self.last_lo[child], low)
        self.start_hi[child] = max(self.last_hi[child], high)
        self.finish_lo[child] = self.start_lo[child] + self.weight_of(child, head_length)
        self.finish_hi[child] = self.start_hi[child] + self.weight_of(child, head_length)

    def activate(self, child, head_length, cycle):
        if not self.backlogged():
            self.busy_since = cycle
        self.count[child] += 1
        self.arrivals[child].append(cycle)
        if self.count[child] != 1:
            return
        low = self.virtual_lo
        if cycle - self.decided_at <= ACTIVATION_CYCLES:
            low = min(low, self.before_lo)
        self.restamp(child, head_length, low, self.virtual_hi)
        self.activated[child] = cycle
        self.jump()

    def legal(self, child, required):
        pool = set(required) | {child}
        v_min = self.virtual_lo
        v_max = self.virtual_hi
        if not any(self.start_lo[c] <= v_max for c in pool):
            v_max = min(self.start_hi[c] for c in pool)
        if self.start_lo[child] > v_max:
            return False, v_min, v_max
        rivals = [self.finish_hi[c] for c in required if self.start_hi[c] <= v_min]
        if rivals and self.finish_lo[child] > min(rivals):
            return False, v_min, v_max
        return True, v_min, v_max

    def serve(self, child, length, next_length, v_min, v_max, cycle):
        self.before_lo = self.virtual_lo
        self.width.append(v_max - v_min)
        self.start_lo[child], self.start_hi[child] = self.finish_lo[child], self.finish_hi[child]
        self.last_lo[child], self.last_hi[child] = self.finish_lo[child], self.finish_hi[child]
        self.count[child] -= 1
        if self.arrivals[child]:
            self.arrivals[child].pop(0)
        if self.count[child] > 0 and next_length:
            self.finish_lo[child] = self.start_lo[child] + self.weight_of(child, next_length)
            self.finish_hi[child] = self.start_hi[child] + self.weight_of(child, next_length)
        self.served_at[child] = cycle
        # the child goes on from its last finish or starts a new backlog at
        # max(last finish, V) when all its frames left came this late
        renewed = (self.count[child] > 0 and next_length and
                   self.arrivals[child][0] >= cycle - UNSEEN_CYCLES)
        backlog = self.backlogged()
        low = min((self.start_lo[c] for c in backlog), default=0)
        # V may jump past a child the decision did not yet see, which then
        # starts at the new V
        settled = [c for c in backlog if cycle - self.activated[c] > UNSEEN_CYCLES
                   and not (renewed and c == child)]
        high = min((self.start_hi[c] for c in settled), default=0)
        self.virtual_lo = max(v_min + length, low)
        self.virtual_hi = max(v_max + length, high, self.virtual_lo)
        if renewed:
            self.restamp(child, next_length, self.start_lo[child],
                         max(self.start_hi[child], self.virtual_hi))
            self.activated[child] = cycle
        # children activated just before this decision may be stamped after it
        for c in backlog:
            if c != child and cycle - self.activated[c] <= ACTIVATION_CYCLES:
                self.restamp(c, (self.finish_hi[c] - self.start_hi[c]) * 256 // self.recip[c],
                             self.start_lo[c], max(self.start_hi[c], self.virtual_hi))
        self.decided_at = cycle


def replay(events, node, lengths, committed, label, report, tiers=None):
    """events: (cycle, order, kind, child, length); kind 'd' decision, 'e' enqueue.

    lengths[child] is the list of head lengths in service order. committed
    selects the class rule, where the head was fixed at the previous decision.
    """
    position = {child: 0 for child in node.recip}
    violations = 0
    snapshot = None
    previous = None

    def head(child, offset=0):
        index = position[child] + offset
        return lengths[child][index] if index < len(lengths[child]) else 0

    for cycle, _, kind, child, length in events:
        if kind == "e":
            node.activate(child, head(child), cycle)
            continue

        backlog = node.backlogged()
        if committed and not snapshot:
            # head committed when the parent became backlogged
            early = [c for c in backlog if node.activated[c] - node.busy_since < ACTIVATION_CYCLES]
            required = [] if child in early else early
        elif committed:
            required = [c for c in snapshot if c in backlog
                        and previous - node.activated[c] >= ACTIVATION_CYCLES]
        else:
            required = [c for c in backlog
                        if cycle - node.activated[c] >= ACTIVATION_CYCLES
                        and cycle - node.served_at[c] >= LOCK_CYCLES]
        tier_ok = True
        if tiers is not None:
            own = tiers.get(child, 0)
            if own and any(tiers.get(c, 0) == 0 for c in required if c != child):
                tier_ok = False
            required = [c for c in required if tiers.get(c, 0) == own]
        ok, v_min, v_max = node.legal(child, required)
        if node.count[child] <= 0:
            ok = False
        if not tier_ok:
            ok = False
            report.append(f"{label} cycle {cycle}: excess child {child} served while a "
                          f"committed child was backlogged")
        if not ok:
            violations += 1
            if violations <= 10:
                state = ", ".join(f"{c}:S={node.start_lo[c]}..{node.start_hi[c]} "
                                  f"F={node.finish_lo[c]}..{node.finish_hi[c]}" for c in backlog)
                report.append(f"{label} cycle {cycle}: served {child} with V={v_min}..{v_max} "
                              f"({state})")
        node.serve(child, length, head(child, 1), v_min, v_max, cycle)
        position[child] += 1
        snapshot = node.backlogged()
        previous = cycle
    return violations


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("directory")
    parser.add_argument("--ports", action="store_true", help="groups on each port")
    parser.add_argument("--classes", action="store_true", help="classes 2 to 7")
    parser.add_argument("--subs", action="store_true", help="subscribers in WF2Q+ groups")
    parser.add_argument("--tiers", help="CSV of subscriber and tier (0 committed, 1 excess) "
                                        "for the subscriber replay")
    args = parser.parse_args()
    tiers = None
    if args.tiers:
        table = read_table(args.tiers)
        if not table:
            print(f"wf2q_check: no tiers in {args.tiers}")
            return 1
        tiers = {int(s): int(t) for s, t in zip(table["subscriber"], table["tier"])}

    decisions = read_table(os.path.join(args.directory, "decisions.csv"))
    enqueues = read_table(os.path.join(args.directory, "enqueues.csv"))
    config = read_config(os.path.join(args.directory, "config.csv"))
    if not decisions:
        print("wf2q_check: the decision log is empty")
        return 1
    test = os.path.basename(os.path.normpath(args.directory))
    sub_group = {sub: row["group"] for sub, row in config["sub"].items()}
    report = []
    total = 0

    queue_d = decisions["queue"]
    length_d = decisions["sched_length"]
    cycle_d = decisions["cycle"]
    queue_e = enqueues.get("queue", np.zeros(0, dtype=np.int64))
    cycle_e = enqueues.get("cycle", np.zeros(0, dtype=np.int64))
    length_e = enqueues.get("length", np.zeros(0, dtype=np.int64))

    widths = []
    if args.ports:
        ports = sorted({group // 16 for group in sub_group.values()})
        checked = 0
        for port in ports:
            groups = sorted({g for g in sub_group.values() if g // 16 == port})
            if len(groups) < 2 or any(g not in config["group"] for g in groups):
                continue
            node = Node({g: config["group"][g]["recip"] for g in groups})
            lengths = {g: [] for g in groups}
            events = []
            for n in range(len(queue_d)):
                sub = int(queue_d[n]) // 8
                if sub in sub_group and sub_group[sub] in lengths:
                    g = sub_group[sub]
                    lengths[g].append(int(length_d[n]))
                    events.append((int(cycle_d[n]), 0, "d", g, int(length_d[n])))
            for n in range(len(queue_e)):
                sub = int(queue_e[n]) // 8
                if sub in sub_group and sub_group[sub] in lengths:
                    events.append((int(cycle_e[n]), 1, "e", sub_group[sub], 0))
            events.sort(key=lambda e: (e[0], e[1]))
            total += replay(events, node, lengths, False, f"port {port}", report)
            widths.extend(node.width)
            checked += 1
        print(f"MEASURE {test} wf2q_port_violations={total} ({checked} ports, "
              f"virtual-time range {np.mean(widths) if widths else 0:.0f} on average)")

    if args.subs:
        sub_total = 0
        heap_groups = sorted(g for g, row in config["group"].items() if row.get("mode", 0) == 1)
        checked = 0
        for group in heap_groups:
            members = sorted(s for s, g in sub_group.items() if g == group)
            if not members:
                continue
            node = Node({s: config["sub"][s]["recip"] for s in members})
            lengths = {s: [] for s in members}
            events = []
            for n in range(len(queue_d)):
                sub = int(queue_d[n]) // 8
                if sub in lengths:
                    lengths[sub].append(int(length_d[n]))
                    events.append((int(cycle_d[n]), 0, "d", sub, int(length_d[n])))
            for n in range(len(queue_e)):
                sub = int(queue_e[n]) // 8
                if sub in lengths:
                    events.append((int(cycle_e[n]), 1, "e", sub, 0))
            events.sort(key=lambda e: (e[0], e[1]))
            sub_total += replay(events, node, lengths, True, f"group {group}", report, tiers)
            widths.extend(node.width)
            checked += 1
        print(f"MEASURE {test} wf2q_sub_violations={sub_total} ({checked} groups, "
              f"virtual-time range {np.mean(widths) if widths else 0:.0f} on average)")
        if checked == 0:
            print("wf2q_check: no WF2Q+ group in the configuration")
            sub_total += 1
        total += sub_total

    if args.classes:
        class_total = 0
        subs = sorted(sub_group)
        checked = 0
        for sub in subs:
            profile = config["sub"][sub]["profile"]
            if profile not in config["profile"]:
                continue
            recips = {c: config["profile"][profile][f"class{c}"] for c in range(2, 8)}
            node = Node(recips)
            lengths = {c: [] for c in range(2, 8)}
            events = []
            mask_e = (queue_e // 8 == sub) & (queue_e % 8 >= 2)
            mask_d = (queue_d // 8 == sub) & (queue_d % 8 >= 2)
            if not mask_d.any():
                continue
            for n in np.nonzero(mask_e)[0]:
                c = int(queue_e[n]) % 8
                lengths[c].append(int(min(max(length_e[n], 64), 9216)))
                events.append((int(cycle_e[n]), 1, "e", c, 0))
            for n in np.nonzero(mask_d)[0]:
                c = int(queue_d[n]) % 8
                events.append((int(cycle_d[n]), 0, "d", c, int(length_d[n])))
            events.sort(key=lambda e: (e[0], e[1]))
            class_total += replay(events, node, lengths, True, f"subscriber {sub}", report)
            widths.extend(node.width)
            checked += 1
        print(f"MEASURE {test} wf2q_class_violations={class_total} ({checked} subscribers, "
              f"virtual-time range {np.mean(widths) if widths else 0:.0f} on average)")
        total += class_total

    for line in report[:30]:
        print("WF2Q+ VIOLATION " + line)
    return 1 if total else 0


if __name__ == "__main__":
    sys.exit(main())
