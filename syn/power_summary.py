#!/usr/bin/env python3
# =============================================================================
# power_summary.py
# Idle and active power ratio, clock-gate check verdicts
# =============================================================================
import os
import re
import sys

USAGE = (
    "usage: power_summary.py POWER_DIR LIMIT_PERCENT\n"
    "       power_summary.py --gating REPORT NAME"
)

SCENARIOS = ("idle", "active")
BLOCKS_SHOWN = 12
GROUPS = ("Sequential", "Combinational", "Clock", "Macro", "Pad", "Total")
NUMBER = r"([-+0-9.eE]+)"
GROUP_LINE = re.compile(rf"^(\w+)\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}")
CHECK_LINE = re.compile(r"^check (\S+) (slow|fast) (max|min)$")
END_LINE = re.compile(rf"^(\S+) \((\S+)\)\s+{NUMBER}\s+{NUMBER}\s+{NUMBER} \((MET|VIOLATED)\)")


def read_text(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


# -----------------------------------------------------------------------------
# Power
# -----------------------------------------------------------------------------
def read_power(folder):
    groups = {}
    for line in read_text(os.path.join(folder, "power.txt")).splitlines():
        match = GROUP_LINE.match(line.strip())
        if match and match.group(1) in GROUPS:
            groups[match.group(1)] = [float(value) for value in match.groups()[1:]]
    missing = [group for group in GROUPS if group not in groups]
    if missing:
        raise ValueError(f"no {', '.join(missing)} line in {folder}/power.txt")
    return groups


def read_annotation(folder):
    counts = {}
    for line in read_text(os.path.join(folder, "annotation.txt")).splitlines():
        words = line.split()
        if len(words) == 2 and words[1].isdigit():
            counts[words[0]] = int(words[1])
    if counts.get("vcd", 0) == 0:
        raise ValueError(f"no pin takes its activity from the dump in {folder}/annotation.txt")
    return counts


def read_units(folder):
    rows = []
    lines = read_text(os.path.join(folder, "units.txt")).splitlines()
    for line in lines[1:]:
        words = line.split()
        if len(words) != 7:
            raise ValueError(f"unparsed line in {folder}/units.txt: {line}")
        rows.append((f"{words[0]} {words[1]}", int(words[2]), float(words[6])))
    if not rows:
        raise ValueError(f"no units in {folder}/units.txt")
    return rows


def read_blocks(folder):
    rows = []
    for line in read_text(os.path.join(folder, "blocks.txt")).splitlines()[1:]:
        words = line.split()
        if len(words) != 4:
            raise ValueError(f"unparsed line in {folder}/blocks.txt: {line}")
        rows.append((f"{words[0]} {words[1]}", int(words[2]), float(words[3])))
    return rows


def power_summary(power_dir, limit):
    problems = []
    totals = {}
    units = {}
    blocks = {}
    for scenario in SCENARIOS:
        folder = os.path.join(power_dir, scenario)
        try:
            annotation = read_annotation(folder)
            groups = read_power(folder)
            units[scenario] = read_units(folder)
            blocks[scenario] = read_blocks(folder)
        except (OSError, ValueError) as error:
            problems.append(f"{scenario}: {error}")
            continue
        totals[scenario] = groups["Total"][3]
        print(f"  {scenario:<7} total {groups['Total'][3] * 1e3:9.3f} mW, pins from the dump"
              f" {annotation['vcd']}, without activity {annotation.get('unannotated', 0)}")
        for group in GROUPS[:-1]:
            internal, switching, leakage, total = groups[group]
            if total > 0.0:
                print(f"    {group:<14} {total * 1e3:9.3f} mW  (internal {internal * 1e3:.3f},"
                      f" switching {switching * 1e3:.3f}, leakage {leakage * 1e3:.4f})")

    if len(totals) == len(SCENARIOS):
        if totals["active"] <= 0.0:
            problems.append("active power is not positive")
        else:
            ratio = 100.0 * totals["idle"] / totals["active"]
            print(f"  idle is {ratio:.1f}% of active, target at most {limit:g}%")
            if ratio > limit:
                problems.append(f"idle is {ratio:.1f}% of active, over {limit:g}%")
        print("  registers and macros by unit, idle and active power in mW")
        active = {name: total for name, _, total in units["active"]}
        for name, cells, total in units["idle"]:
            print(f"    {name:<30} {cells:>7} {total * 1e3:9.3f} {active.get(name, 0.0) * 1e3:9.3f}")
        print("  largest idle blocks, idle and active power in mW")
        active = {name: total for name, _, total in blocks["active"]}
        for name, cells, total in sorted(blocks["idle"], key=lambda row: -row[2])[:BLOCKS_SHOWN]:
            print(f"    {name:<42} {cells:>7} {total * 1e3:9.3f} {active.get(name, 0.0) * 1e3:9.3f}")

    for problem in problems:
        print(f"  {problem}")
    print("FAIL power" if problems else "PASS power")
    return 1 if problems else 0


# -----------------------------------------------------------------------------
# Clock-gate checks
# -----------------------------------------------------------------------------
def gating_summary(path, name):
    problems = []
    try:
        lines = read_text(path).splitlines()
    except OSError as error:
        print(f"  {error}")
        print(f"FAIL {name}")
        return 1

    gates = None
    expected = []
    found = {}
    current = None
    for line in lines:
        if line.startswith("gates "):
            gates = int(line.split()[1])
            continue
        match = CHECK_LINE.match(line.strip())
        if match:
            current = match.groups()
            expected.append(current)
            continue
        match = END_LINE.match(line.strip())
        if match and current is not None:
            found[current] = (float(match.group(5)), match.group(6))
            current = None

    if gates is None:
        problems.append("no count of clock gates in the report")
    elif gates == 0:
        problems.append("the netlist holds no integrated clock gate")
    for check in expected:
        if check not in found:
            problems.append(f"no path end for {' '.join(check)}")
            continue
        slack, state = found[check]
        kind = "setup" if check[2] == "max" else "hold"
        print(f"  {check[0]} {check[1]} {kind} slack {slack:.3f} ns")
        if state != "MET":
            problems.append(f"{check[0]} {check[1]} {kind} violated")
    if gates and len(expected) != 4 * gates:
        problems.append(f"{len(expected)} checks for {gates} gates")

    for problem in problems:
        print(f"  {problem}")
    print(f"FAIL {name}" if problems else f"PASS {name}")
    return 1 if problems else 0


def main(argv):
    if len(argv) == 4 and argv[1] == "--gating":
        return gating_summary(argv[2], argv[3])
    if len(argv) == 3 and argv[1] != "--gating":
        return power_summary(argv[1], float(argv[2]))
    print(USAGE)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
