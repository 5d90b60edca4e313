#!/usr/bin/env python3
"""Merge the test plan's cover points from the logs of top-level test runs."""
import argparse
import os
import re
import sys

BIN_LINE = re.compile(r"^cover bin (\S+) (\d+)$")
COUNT_LINE = re.compile(r"^cover bins (\d+)$")
ASSERTION = re.compile(r"^%Error|Assertion failed|assertion .* failed")
KINDS = ("unreachable", "unhit")


def read_rows(path, fields):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            body, _, reason = text.partition("#")
            words = body.split()
            if not words:
                continue
            if len(words) != fields:
                sys.exit(f"cover: {path}:{number}: cannot parse '{text.rstrip()}'")
            rows.append((words, reason.strip(), number))
    return rows


def read_log(path, bins, problems):
    hits = {}
    lines = 0
    total = None
    passed = False
    asserted = False
    with open(path, errors="replace") as handle:
        for text in handle:
            text = text.rstrip("\n")
            if text.startswith("TEST PASSED"):
                passed = True
            if ASSERTION.search(text):
                asserted = True
            if not text.startswith("cover bin"):
                continue
            match = BIN_LINE.match(text)
            count = COUNT_LINE.match(text)
            if match and match.group(1) in bins:
                hits[match.group(1)] = hits.get(match.group(1), 0) + int(match.group(2))
                lines += 1
            elif count:
                total = int(count.group(1))
            else:
                problems.append(f"{path}: cannot parse '{text}'")
    if passed and total != lines:
        problems.append(f"{path}: {lines} bin lines, the log announces {total}")
    return passed and not asserted, hits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--points", default="dv/coverage/cover_points.list")
    parser.add_argument("--exclusions", default="dv/coverage/cover_exclusions.list")
    parser.add_argument("--run", action="append", default=[],
                        help="build:run list:log folder, in the order of first hits")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    # Read the bins and their exclusions
    bins = {}
    order = []
    for (build, name), _, number in read_rows(args.points, 2):
        if build not in ("small", "large") or name in bins:
            sys.exit(f"cover: {args.points}:{number}: bad build or repeated bin {name}")
        bins[name] = build
        order.append(name)
    excluded = {}
    if os.path.exists(args.exclusions):
        for (name, kind), reason, number in read_rows(args.exclusions, 2):
            if name not in bins or kind not in KINDS or not reason:
                sys.exit(f"cover: {args.exclusions}:{number}: needs a listed bin, "
                         f"{' or '.join(KINDS)}, and a reason")
            excluded[name] = (kind, reason)

    # Take the hits of every passing test, in list order
    problems = []
    hits = {name: {"small": 0, "large": 0} for name in order}
    first = {}
    failed = []
    for run in args.run:
        build, tests, folder = run.split(":", 2)
        with open(tests) as handle:
            entries = [line.split("#")[0].split() for line in handle]
        for words in entries:
            if len(words) == 4 and words[0] == build and words[1] == "top":
                name, seed = words[2], words[3]
            elif len(words) == 2:
                name, seed = words
            else:
                continue
            log = os.path.join(folder, f"{name}_{seed}.log")
            if not os.path.exists(log):
                problems.append(f"{log}: missing")
                continue
            passed, found = read_log(log, bins, problems)
            if not passed:
                failed.append(f"{build} top {name} {seed}")
                continue
            for bin_name, count in found.items():
                hits[bin_name][build] += count
                if count and bin_name not in first:
                    first[bin_name] = f"{build} {name} {seed}"

    # Judge every bin in the build that must reach it, if that build was run
    builds = {run.split(":", 1)[0] for run in args.run}
    lines = [f"{'bin':44} {'build':6} {'small':>8} {'large':>8}  first hit"]
    unhit = []
    listed = []
    wrong = []
    skipped = []
    for name in order:
        build = bins[name]
        count = hits[name][build]
        note = first.get(name, "-")
        if build not in builds:
            note = f"not checked, no {build} build run"
            skipped.append(name)
        elif name in excluded:
            kind, reason = excluded[name]
            note = f"excluded ({kind}): {reason}"
            if count:
                wrong.append(f"{name} is listed as {kind} but was hit {count} times")
            listed.append(name)
        elif count == 0:
            unhit.append(name)
        lines.append(f"{name:44} {build:6} {hits[name]['small']:>8} {hits[name]['large']:>8}  {note}")
    hit = sum(1 for name in order if hits[name][bins[name]] and bins[name] in builds)
    lines.append("")
    lines.append(f"cover points: {hit} of {len(order) - len(skipped)} bins hit, {len(listed)} "
                 f"excluded, {len(unhit)} unhit, {len(skipped)} not checked")
    for test in failed:
        lines.append(f"failed, hits not counted: {test}")
    with open(args.report, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(lines[-1 - len(failed)])

    status = 0
    for text in problems + wrong:
        print(f"cover: {text}")
        status = 1
    for name in unhit:
        print(f"cover: {name} ({bins[name]} build) was never hit and is not excluded")
        status = 1
    for test in failed:
        print(f"cover: {test} failed, so its hits are not counted")
    return status


if __name__ == "__main__":
    sys.exit(main())
