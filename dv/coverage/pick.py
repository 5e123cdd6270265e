#!/usr/bin/env python3
"""Picks the tests of a full coverage run that reach every point the whole run reached, at the least processor time."""

import argparse
import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run as coverage  # noqa: E402


def points_of(path, plan, regions):
    """Keys of the RTL points and plan cover bins that one coverage file hit."""
    keys = set()
    points = list(coverage.read_points(path))
    for fields, count in points:
        if not count:
            continue
        kind = fields.get("t")
        if kind in ("line", "branch") and fields["f"].startswith("rtl/"):
            if int(fields.get("l", 0)) not in regions.get(fields["f"], ()):
                keys.add(("rtl", fields["f"], fields.get("l"), fields.get("n"), fields.get("o")))
    for name, hits in coverage.cover_points(points).items():
        if hits and any(name == bin_name or name.startswith(bin_name + ".") for bin_name, _ in plan):
            keys.add(("cover", name))
    return keys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/coverage", help="folder of a run of run.py --all")
    parser.add_argument("--plan", default="doc/verification.rst")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    parser.add_argument("--keep", nargs="*", default=[], help="tests taken whatever they add")
    options = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

    lists = sorted(coverage.glob.glob("dv/unit/*/tests.list")) + ["dv/tb/tests.list"]
    tests, _ = coverage.read_lists(lists)
    model_of = {test.name: test.model for test in tests}
    seconds = {}
    for path in sorted(coverage.glob.glob(os.path.join(options.out, "times*.txt"))):
        with open(path) as handle:
            for line in handle:
                kind, name, value = line.split()
                seconds[(kind, name)] = float(value)
    for path in coverage.glob.glob(os.path.join(options.out, "obj", "*.log")):
        model = os.path.basename(path)[:-4]
        with open(path, errors="replace") as handle:
            for line in handle:
                if line.startswith("processor time "):
                    seconds.setdefault(("model", model), float(line.split()[2]))
    plan, _ = coverage.read_plan(options.plan)
    _, regions, _ = coverage.read_exclusions(options.exclusions)

    hits = {}
    for test in tests:
        data = os.path.join(options.out, "tests", test.name + ".dat")
        if os.path.isfile(data) and ("test", test.name) in seconds:
            hits[test.name] = points_of(data, plan or [], regions)
    wanted = set().union(*hits.values())

    # weighted set cover: a test's cost holds its model's build until that model is taken
    chosen, covered, models = [], set(), set()

    def cost(name):
        extra = 0 if model_of[name] in models else seconds.get(("model", model_of[name]), 0)
        return seconds[("test", name)] + extra

    def take(name):
        chosen.append(name)
        covered.update(hits.get(name, set()))
        models.add(model_of[name])

    for name in options.keep:
        take(name)
    while covered != wanted:
        name = max((name for name in hits if name not in chosen),
                   key=lambda name: len(hits[name] - covered) / max(cost(name), 1.0))
        if not hits[name] - covered:
            break
        take(name)

    # drop a test whose points the others reach, most expensive first
    for name in sorted(chosen, key=lambda name: -seconds[("test", name)]):
        if name in options.keep:
            continue
        others = set().union(*(hits[other] for other in chosen if other != name))
        if hits[name] <= others:
            chosen.remove(name)

    unique = defaultdict(set)
    for name in chosen:
        others = set().union(*(hits[other] for other in chosen if other != name))
        unique[name] = hits.get(name, set()) - others
    total_tests = sum(seconds[("test", name)] for name in chosen)
    total_models = sum(seconds.get(("model", model), 0) for model in {model_of[name] for name in chosen})
    for name in sorted(chosen, key=lambda name: (model_of[name], -seconds[("test", name)])):
        print("%-32s %-28s %7.0f s  %4d points only here" % (name, model_of[name], seconds[("test", name)],
                                                             len(unique[name])))
    print("%d of %d tests, %d of %d points, tests %.1f min, models %.1f min"
          % (len(chosen), len(hits), len(covered & wanted), len(wanted), total_tests / 60, total_models / 60))
    return 0


if __name__ == "__main__":
    sys.exit(main())
