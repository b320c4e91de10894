#!/usr/bin/env python3
# =============================================================================
# synth_summary.py
# Timing and area summary of a gatesyn run
# =============================================================================
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_record import verdict  # noqa: E402

USAGE = (
    "usage: synth_summary.py DIR EXIT_STATUS NAME\n"
    "       synth_summary.py --table DIR.."
)

RECORD = "record.json"
LOG = "synth.log"
RESULTS = "results.txt"
SUMMARY = "summary.txt"

ESTIMATE = re.compile(
    r"(?P<cells>\d+) cells, (?P<registers>\d+) of them registers, "
    r"area (?P<area>[\d.]+); the clock of (?P<period>[\d.]+) ns is "
    r"(?:met with (?P<spare>[\d.]+) ns to spare|missed by (?P<missed>[\d.]+) ns)"
)
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)(?:;|,)")
RESULT_LINE = re.compile(r"^(cells|registers|area|worst slack|total negative slack) (\S+)$")

# Warnings that mean part of the constraints or the design was not read
FATAL_WARNINGS = ("SDC-",)


def read_text(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def summarize(folder, status, name):
    problems = list(verdict(os.path.join(folder, RECORD), status))
    summary = {"name": os.path.basename(os.path.normpath(folder))}

    try:
        log = read_text(os.path.join(folder, LOG))
        results = read_text(os.path.join(folder, RESULTS))
    except OSError as error:
        return summary, problems + [f"report cannot be read ({error})"]

    for line in log.splitlines():
        if line.startswith("Warning:") and any(f"[{code}" in line for code in FATAL_WARNINGS):
            problems.append(line.strip())

    # Slack by the estimate of the layout
    match = ESTIMATE.search(log)
    if not match:
        problems.append("no estimate of the layout in the log")
    else:
        summary["period"] = float(match["period"])
        if match["spare"] is not None:
            summary["slack"] = float(match["spare"])
        else:
            summary["slack"] = -float(match["missed"])
    summary["relaxed"] = "[FLOW-042]" in log

    match = LATEST.search(log)
    if not match:
        problems.append("no latest path in the log")
    else:
        summary["start"], summary["end"] = match.group(1), match.group(2)

    # Figures before repair
    for line in results.splitlines():
        match = RESULT_LINE.match(line.strip())
        if match:
            summary[match.group(1).replace(" ", "_")] = match.group(2)
    for key in ("cells", "registers", "area", "worst_slack", "total_negative_slack"):
        if key not in summary:
            problems.append(f"no {key.replace('_', ' ')} in {RESULTS}")
    if summary.get("worst_slack") == "none":
        problems.append("no path was timed")

    return summary, problems


def write_summary(folder, summary):
    keys = ("name", "cells", "registers", "area", "period", "slack",
            "worst_slack", "total_negative_slack", "start", "end")
    with open(os.path.join(folder, SUMMARY), "w", encoding="utf-8") as handle:
        for key in keys:
            handle.write(f"{key} {summary[key]}\n")


def read_summary(folder):
    summary = {}
    for line in read_text(os.path.join(folder, SUMMARY)).splitlines():
        key, _, value = line.partition(" ")
        summary[key] = value
    return summary


def describe(summary):
    slack = float(summary["slack"])
    state = "met" if slack >= 0 else "MISSED"
    return (
        f"{summary['cells']} cells, clock {state} with {slack:.2f} ns slack "
        f"by the layout estimate (WNS {float(summary['worst_slack']):.2f} ns, "
        f"TNS {float(summary['total_negative_slack']):.2f} ns before repair), "
        f"worst path {summary['start']} -> {summary['end']}"
    )


def table(folders):
    rows = []
    for folder in folders:
        try:
            rows.append(read_summary(folder))
        except OSError:
            continue
    header = ("Top", "Cells", "Registers", "Slack", "WNS", "TNS", "Worst path")
    lines = [header]
    for row in rows:
        lines.append((
            row["name"],
            row["cells"],
            row["registers"],
            f"{float(row['slack']):.2f}",
            f"{float(row['worst_slack']):.2f}",
            f"{float(row['total_negative_slack']):.1f}",
            f"{row['start']} -> {row['end']}",
        ))
    widths = [max(len(line[column]) for line in lines) for column in range(len(header) - 1)]
    for line in lines:
        cells = [text.ljust(width) for text, width in zip(line, widths)]
        print("  ".join(cells + [line[-1]]))
    print("Slack by the layout estimate, WNS and TNS before repair, in ns")
    missed = [row["name"] for row in rows if float(row["slack"]) < 0]
    if missed:
        print("Clock missed: " + " ".join(missed))


def main():
    if len(sys.argv) >= 2 and sys.argv[1] == "--table":
        table(sys.argv[2:])
        return 0
    if len(sys.argv) != 4:
        print(USAGE)
        return 2
    folder, status, name = sys.argv[1], int(sys.argv[2]), sys.argv[3]

    summary, problems = summarize(folder, status, name)
    if problems:
        for problem in problems:
            print(f"  {problem}")
        print(f"FAIL {name}")
        return 1

    write_summary(folder, summary)
    if summary["relaxed"]:
        print("  the clock was out of reach and synthesis aimed at a longer period")
    print(f"  {describe(summary)}")
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
