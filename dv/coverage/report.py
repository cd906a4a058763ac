#!/usr/bin/env python3
# =============================================================================
# report.py
# Line and branch coverage of rtl/ against the target
# =============================================================================

import argparse
import fnmatch
import os
import sys


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: needs a file, lines and a reason")
            pattern, lines, _reason = fields
            if lines == "all":
                span = None
            else:
                first, _, last = lines.partition("-")
                span = (int(first), int(last or first))
            rules.append((pattern, span))
    return rules


def excluded(rules, name, line):
    for pattern, span in rules:
        if fnmatch.fnmatch(name, pattern):
            if span is None or span[0] <= line <= span[1]:
                return True
    return False


def read_info(path, root):
    files = {}
    current = None
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                name = os.path.relpath(os.path.realpath(text[3:]), root)
                current = files.setdefault(name, {"lines": {}, "branches": {}})
            elif text.startswith("DA:") and current is not None:
                line, count = text[3:].split(",")[:2]
                line = int(line)
                current["lines"][line] = current["lines"].get(line, 0) + int(count)
            elif text.startswith("BRDA:") and current is not None:
                line, block, branch, count = text[5:].split(",")
                key = (int(line), block, branch)
                taken = 0 if count == "-" else int(count)
                current["branches"][key] = current["branches"].get(key, 0) + taken
            elif text == "end_of_record":
                current = None
    return files


def percent(hit, count):
    return 100.0 * hit / count if count else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--scope", default="rtl/")
    parser.add_argument("--uncovered")
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    files = read_info(args.info, os.getcwd())
    scoped = {name: data for name, data in files.items() if name.startswith(args.scope)}
    if not scoped:
        sys.exit(f"coverage: no file of {args.scope} in {args.info}")

    # Per file figures
    totals = [0, 0, 0, 0]
    rows = []
    missed = []
    for name in sorted(scoped):
        lines = {line: count for line, count in scoped[name]["lines"].items()
                 if not excluded(rules, name, line)}
        branches = {key: count for key, count in scoped[name]["branches"].items()
                    if not excluded(rules, name, key[0])}
        if not lines and not branches:
            continue
        figures = [sum(1 for c in lines.values() if c > 0), len(lines),
                   sum(1 for c in branches.values() if c > 0), len(branches)]
        totals = [t + f for t, f in zip(totals, figures)]
        rows.append((name, figures))
        missed += [f"{name}:{line} line" for line, c in sorted(lines.items()) if c == 0]
        missed += [f"{name}:{key[0]} branch {key[1]}.{key[2]}"
                   for key, c in sorted(branches.items()) if c == 0]

    # Table and totals
    print(f"{'File':40s} {'Lines':>19s} {'Branches':>19s}")
    for name, (line_hit, line_count, branch_hit, branch_count) in rows:
        print(f"{name:40s} {line_hit:6d}/{line_count:<6d} {percent(line_hit, line_count):5.1f}"
              f" {branch_hit:6d}/{branch_count:<6d} {percent(branch_hit, branch_count):5.1f}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"MEASURE coverage line {line_total:.1f} % ({totals[0]}/{totals[1]})")
    print(f"MEASURE coverage branch {branch_total:.1f} % ({totals[2]}/{totals[3]})")
    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            handle.write("\n".join(missed) + "\n")
    if totals[1] == 0 or totals[3] == 0:
        sys.exit("coverage: no line or no branch point in scope")
    if line_total < args.target or branch_total < args.target:
        print(f"coverage: below the target of {args.target:.0f} %")
        sys.exit(1)


if __name__ == "__main__":
    main()
