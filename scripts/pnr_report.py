#!/usr/bin/env python3
"""Layout figures of one finished flow run"""
import glob
import json
import os
import re
import sys

STAGES = ["1_1_yosys_canonicalize", "1_2_yosys", "1_synth", "2_1_floorplan", "2_2_floorplan_macro",
          "2_3_floorplan_tapcell", "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop",
          "3_3_place_gp", "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
          "5_3_fillcell", "6_1_fill", "6_report"]
CORNERS = ["WC", "BC"]
USAGE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                   r"Peak memory: (\d+)KB")


def fail(message):
    print(f"pnr_report: {message}", flush=True)
    sys.exit(1)


def one_dir(work, kind):
    found = glob.glob(os.path.join(work, kind, "asap7", "*", "base"))
    if len(found) != 1:
        fail(f"expected one {kind} folder below {work}, found {len(found)}")
    return found[0]


def metric(logs, stage, suffix):
    path = os.path.join(logs, stage + ".json")
    if not os.path.isfile(path):
        fail(f"no metrics file {path}")
    with open(path) as handle:
        metrics = json.load(handle)
    values = [value for key, value in metrics.items() if key.endswith(suffix)]
    if len(values) != 1 or not isinstance(values[0], (int, float)):
        fail(f"no single {suffix} in {path}")
    return values[0]


def stage_slack(logs, stage):
    path = os.path.join(logs, stage + ".json")
    if not os.path.isfile(path):
        return ""
    with open(path) as handle:
        metrics = json.load(handle)
    slack = []
    for check in ("setup", "hold"):
        values = [value for key, value in metrics.items() if key.endswith(f"timing__{check}__ws")]
        if len(values) == 1 and isinstance(values[0], (int, float)):
            slack.append(f"{check} {values[0]:+.1f} ps")
    return ", ".join(slack)


def stage_usage(logs, stage):
    path = os.path.join(logs, stage + ".log")
    if not os.path.isfile(path):
        fail(f"no log of stage {stage} ({path})")
    usage = None
    with open(path) as handle:
        for line in handle:
            found = USAGE.search(line)
            if found:
                usage = found
    if not usage:
        fail(f"no run time or peak memory in {path}")
    hours, minutes, seconds, memory = usage.groups()
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds), int(memory) / 1024


def corner_slack(reports):
    path = os.path.join(reports, "6_corners.rpt")
    if not os.path.isfile(path):
        fail(f"no corner report {path}")
    slack = {}
    with open(path) as handle:
        for line in handle:
            found = re.fullmatch(r"corner (\S+) setup (\S+) hold (\S+)", line.strip())
            if found:
                slack[found.group(1)] = (float(found.group(2)), float(found.group(3)))
    for corner in CORNERS:
        if corner not in slack:
            fail(f"no slack of corner {corner} in {path}")
    return slack


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_report.py <flow work folder>")
    work = sys.argv[1]
    logs = one_dir(work, "logs")
    reports = one_dir(work, "reports")
    print(f"pnr_report: reading {work}", flush=True)

    # Print each stage as it is read, so that a partial run shows how far it got
    total = 0.0
    peak = 0.0
    for stage in STAGES:
        seconds, memory = stage_usage(logs, stage)
        total += seconds
        peak = max(peak, memory)
        slack = stage_slack(logs, stage)
        print(f"pnr_report: stage {stage:<22} {seconds:>8.0f} s {memory:>8.0f} MB"
              + (f"  worst {slack}" if slack else ""), flush=True)

    # Read the results of the finished layout
    drc = metric(logs, "5_2_route", "route__drc_errors")
    cells = metric(logs, "6_report", "design__instance__count__stdcell")
    macros = metric(logs, "6_report", "design__instance__count__macros")
    area = metric(logs, "6_report", "design__instance__area")
    slack = corner_slack(reports)

    print(f"pnr_report: route DRC errors {drc}")
    print(f"pnr_report: standard cells {cells}, macros {macros}, cell area {area:.1f} um2")
    for corner in CORNERS:
        setup, hold = slack[corner]
        print(f"pnr_report: {corner} worst setup slack {setup:+.1f} ps, hold {hold:+.1f} ps")
    print(f"pnr_report: run time {total / 60:.1f} min in all, peak memory {peak:.0f} MB")

    # Judge the layout against the release targets
    faults = []
    if drc != 0:
        faults.append(f"{drc} route DRC errors")
    for corner in CORNERS:
        setup, hold = slack[corner]
        if setup < 0:
            faults.append(f"negative setup slack at {corner}")
        if hold < 0:
            faults.append(f"negative hold slack at {corner}")
    if faults:
        fail("FAIL " + ", ".join(faults))
    print("pnr_report: PASS routed with no DRC error and no negative slack", flush=True)


if __name__ == "__main__":
    main()
