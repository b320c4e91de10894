#!/usr/bin/env python3
# =============================================================================
# run_record.py
# Verdict of a gatesyn run from its record
# =============================================================================
import json
import sys

USAGE = "usage: run_record.py RECORD EXIT_STATUS NAME"


def verdict(path, status):
    try:
        with open(path, encoding="utf-8") as handle:
            record = json.load(handle)
    except (OSError, ValueError) as error:
        return [f"run record cannot be read ({error})"]

    problems = []
    if record.get("exit_code") != status:
        problems.append(
            f"record says exit {record.get('exit_code')}, the run exited {status}"
        )
    if record.get("end") != "pass":
        problems.append(f"run ended as {record.get('end')}")
    for reason in record.get("reasons", []):
        problems.append(f"{reason.get('code')}: {reason.get('detail')}")

    # Loops and undriven nets are first reported as warnings
    warnings = record.get("counts", {}).get("warnings_by_code", {})
    for code, count in sorted(warnings.items()):
        if code.startswith("LINT-"):
            problems.append(f"{count} warning(s) {code}")
    return problems


def main():
    if len(sys.argv) != 4:
        print(USAGE)
        return 2
    path, status, name = sys.argv[1], int(sys.argv[2]), sys.argv[3]

    problems = verdict(path, status)
    if problems:
        for problem in problems:
            print(f"  {problem}")
        print(f"FAIL {name}")
        return 1
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
