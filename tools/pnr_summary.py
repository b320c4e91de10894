#!/usr/bin/env python3
# =============================================================================
# pnr_summary.py
# Verdict of one unit's layout from the flow's metrics
# =============================================================================
import glob
import json
import os
import sys

USAGE = "usage: pnr_summary.py DIR UNIT EXIT_STATUS NAME"

WIRING_REPORT = "5_route_wiring.rpt"


def find_one(pattern):
    matches = sorted(glob.glob(pattern))
    return matches[0] if matches else None


def read_metrics(path):
    with open(path, encoding="utf-8") as handle:
        return json.load(handle)


def summarize(folder, unit, status):
    problems = []
    if status != 0:
        problems.append(f"the flow exited {status}")

    logs = find_one(os.path.join(folder, "logs", "*", unit, "base"))
    reports = find_one(os.path.join(folder, "reports", "*", unit, "base"))
    if logs is None or reports is None:
        return {}, problems + ["no flow logs or reports"]

    summary = {}
    try:
        route = read_metrics(os.path.join(logs, "5_2_route.json"))
        final = read_metrics(os.path.join(logs, "6_report.json"))
    except (OSError, ValueError) as error:
        return summary, problems + [f"metrics cannot be read ({error})"]

    fields = {
        "cells": (final, "finish__design__instance__count__stdcell"),
        "macros": (final, "finish__design__instance__count__macros"),
        "die_area": (final, "finish__design__die__area"),
        "drc": (route, "detailedroute__route__drc_errors"),
        "antenna_nets": (route, "detailedroute__antenna__violating__nets"),
        "setup_ws": (final, "finish__timing__setup__ws"),
        "setup_tns": (final, "finish__timing__setup__tns"),
        "hold_ws": (final, "finish__timing__hold__ws"),
        "hold_tns": (final, "finish__timing__hold__tns"),
    }
    for key, (metrics, name) in fields.items():
        if name not in metrics:
            problems.append(f"no metric {name}")
        else:
            summary[key] = metrics[name]

    try:
        with open(os.path.join(reports, WIRING_REPORT), encoding="utf-8") as handle:
            words = handle.read().split()
        summary["wiring_faults"] = int(words[1])
    except (OSError, IndexError, ValueError):
        problems.append(f"no wiring check ({WIRING_REPORT})")

    if problems:
        return summary, problems

    if summary["drc"] != 0:
        problems.append(f"{summary['drc']} DRC violations after routing")
    if summary["wiring_faults"] != 0:
        problems.append(f"{summary['wiring_faults']} wiring faults (opens) after routing")
    if summary["setup_ws"] < 0:
        problems.append(f"setup slack {summary['setup_ws']:.3f} ns")
    if summary["hold_ws"] < 0:
        problems.append(f"hold slack {summary['hold_ws']:.3f} ns")
    return summary, problems


def main():
    if len(sys.argv) != 5:
        print(USAGE)
        return 2
    folder, unit, status, name = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4]

    summary, problems = summarize(folder, unit, status)
    if summary:
        with open(os.path.join(folder, "summary.txt"), "w", encoding="utf-8") as handle:
            for key, value in summary.items():
                handle.write(f"{key} {value}\n")
    if "hold_ws" in summary and "wiring_faults" in summary:
        print(
            f"  {summary['cells']} cells, {summary['macros']} macros, "
            f"{summary['drc']} DRC, {summary['wiring_faults']} wiring faults, "
            f"{summary['antenna_nets']} antenna nets, "
            f"setup slack {summary['setup_ws']:.3f} ns, hold slack {summary['hold_ws']:.3f} ns "
            f"over both corners"
        )
    if problems:
        for problem in problems:
            print(f"  {problem}")
        print(f"FAIL {name}")
        return 1
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
