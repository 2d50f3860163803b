#!/usr/bin/env python3
"""Writes dv/coverage_skip.tsv from a coverage run.

Tests are kept greedily by new points per second of run time under coverage (per simulated cycle where the run
was not timed) until the kept tests hit every design point and every test plan cover point that the run hits, and
a kept test whose points the other kept tests all hit is then let go, longest first. The others are written to the skip list. A run of every test (COVERAGE_SKIP=none) chooses afresh.
A run of the CI set, given the skip list it ran with, chooses within that set and keeps the list's other rows,
so the points hit stay those of that run.

    dv/coverage_select.py BUILD_FOLDER/coverage [dv/coverage_skip.tsv] > new_skip.tsv
"""
import os
import re
import sys


def points_of(dat):
    hit = set()
    with open(dat, errors="replace") as stream:
        for line in stream:
            if not line.startswith("C '"):
                continue
            body, count = line.rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if "\x02" in item)
            if fields.get("f", "").startswith("rtl/") and int(count) > 0:
                hit.add((fields["f"], fields["l"], fields.get("n", ""), fields["t"], fields.get("o", "")))
    return hit


def plan_points_and_cycles(log):
    hit, cycles = set(), 0
    with open(log, errors="replace") as stream:
        for line in stream:
            words = line.split()
            if len(words) == 4 and words[0] == "cover" and int(words[3]) > 0:
                hit.add(("cover", words[2]))
            match = re.match(r"TEST .* cycles (\d+)", line)
            if match:
                cycles = int(match.group(1))
    if cycles == 0:
        sys.exit(f"coverage_select: {log} has no closing TEST line")
    return hit, cycles


def main():
    out = sys.argv[1]
    earlier = []
    if len(sys.argv) > 2:
        for line in open(sys.argv[2]):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 4 or not fields[3]:
                sys.exit(f"coverage_select: {sys.argv[2]}: a row needs build, test, seed and reason: {line.strip()}")
            earlier.append(fields)
    tests = [line.split()[:3] for line in open(os.path.join(out, "tests.list")) if line.strip()]
    runs, cycles_of, seconds_of = {}, {}, {}
    for build, test, seed in tests:
        stem = os.path.join(out, "top", "logs", f"{build}.{test}.{seed}")
        plan, cycles = plan_points_and_cycles(stem + ".log")
        cycles_of[(build, test, seed)] = cycles
        if os.path.exists(stem + ".seconds"):
            seconds_of[(build, test, seed)] = max(1, int(open(stem + ".seconds").read().split()[0]))
        runs[(build, test, seed)] = (points_of(stem + ".dat") | plan, cycles)
    # A test's cost is its run time under coverage where every run was timed, since each run also pays a fixed
    # time to set up and write its coverage points, and its simulated cycles otherwise.
    if len(seconds_of) == len(runs):
        runs = {key: (points, seconds_of[key]) for key, (points, _) in runs.items()}
    for fields in earlier:
        if tuple(fields[:3]) in runs:
            sys.exit(f"coverage_select: {' '.join(fields[:3])} is in the skip list and in the run")

    # GREEDY CHOICE
    wanted = set().union(*(points for points, _ in runs.values()))
    kept, covered = [], set()
    while covered != wanted:
        key = max(runs, key=lambda k: len(runs[k][0] - covered) / runs[k][1])
        kept.append(key)
        covered |= runs[key][0]

    # PRUNING
    for key in sorted(kept, key=lambda k: -runs[k][1]):
        others = [k for k in kept if k != key]
        if set().union(*(runs[k][0] for k in others)) == wanted:
            kept = others

    print("# build\ttest\tseed\treason")
    print("# Written by dv/coverage_select.py from coverage runs")
    for fields in earlier:
        print("\t".join(fields))
    for key in tests:
        key = tuple(key)
        if key not in kept:
            print(f"{key[0]}\t{key[1]}\t{key[2]}\tHits no design or plan cover point that the kept tests miss "
                  f"({cycles_of[key]} cycles)")
    print(f"coverage_select: {len(kept)} of {len(tests)} tests of the run kept", file=sys.stderr)


if __name__ == "__main__":
    main()
