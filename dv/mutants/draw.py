#!/usr/bin/env python3
# =============================================================================
# draw.py
# Draws mutant lines across the units and picks their faults
# =============================================================================
"""Draw one-line RTL faults into the mutant table.

Usage: draw.py [--count N] [--seed TEXT] [--table FILE] [--unit NAME] [--relocate]

The candidate lines of every unit are shuffled once by shuf, and the first
lines in that order are taken with a cap per unit, so that the whole table
stays spread over the units and split evenly between control and data. Each
line gets the first operator of OPERATORS that applies outside its target
and its index expressions. Rows already in the table are kept exactly as
they are, so a later draw only adds rows with new ids.

With --unit only that unit's lines are drawn, without the cap, and the rows
added are split evenly between control and data.

With --relocate nothing is drawn. A row whose old text has moved to one
other line of its file follows it, and a row whose line is gone is dropped.
"""
import argparse
import csv
import hashlib
import math
import pathlib
import re
import subprocess
import sys

UNITS = [
    "regs", "front_end", "sync", "derot_framer", "fft", "joint_est",
    "cpe_interp", "pn_eq", "demapper", "header_dec", "sequencer",
]

FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "result", "note"]

HEADER = [
    "# Mutant table: deliberate test bugs, each applied to a copy of the RTL by run.py",
    "# and never to the repository. Rows leave the table only if they do not build or",
    "# their line is gone. Later draws only add rows.",
]

# Fixed operator list, tried in this order
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("le-to-lt", r"<=", "<"),
    ("ge-to-gt", r"(?<![>])>=", ">"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>-])>(?![>=])", ">="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<![&~])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|~])\|(?![|])", "&"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("not-dropped", r"!(?!=)", ""),
    ("invert-dropped", r"~", ""),
]

# Lines that declare, instantiate or frame rather than compute
SKIP = re.compile(
    r"^\s*(`|import\b|module\b|endmodule\b|package\b|parameter\b|localparam\b|typedef\b|"
    r"input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|genvar\b|"
    r"[A-Za-z_]\w*_t\b|for\b|function\b|\.[A-Z][A-Z0-9_]*\s*\()"
)
DECLARATION = re.compile(r"^\s*(parameter|localparam|typedef)\b")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|sequence)\b")
STEMS = {
    "valid", "ready", "state", "count", "cnt", "busy", "start", "stop", "done",
    "last", "first", "sop", "eop", "en", "enable", "stall", "abort", "flush",
    "ptr", "addr", "address", "index", "timer", "ctx", "req", "ack", "idle",
    "full", "empty", "pending", "owed", "error", "timeout", "overflow", "wr",
    "rd", "write", "read", "sel", "mode", "bank", "slot", "lock", "wait",
    "cycle", "step", "id", "tag", "token", "op", "size", "log2n", "flag", "hit",
    "match", "skip", "fault", "pready", "psel", "penable", "pslverr",
}


def logic_lines(path):
    """Number and text of the lines that hold logic outside checks."""
    synthesis_off = 0
    depth = 0
    in_check = False
    in_declaration = False
    in_block_comment = False
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        code = line
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in code:
            in_block_comment = "*/" not in code.split("/*", 1)[1]
            continue
        code = code.split("//", 1)[0]
        if re.match(r"\s*`ifn?def\b", code):
            depth += 1
            if re.match(r"\s*`ifndef\s+SYNTHESIS\b", code) and not synthesis_off:
                synthesis_off = depth
            continue
        if re.match(r"\s*`endif\b", code):
            if synthesis_off == depth:
                synthesis_off = 0
            depth -= 1
            continue
        if synthesis_off:
            continue
        if in_check or ASSERTION.search(code):
            # A check runs to the semicolon that closes it
            in_check = not re.search(r"(;|endproperty|endsequence)\s*$", code)
            continue
        if in_declaration or DECLARATION.match(code):
            in_declaration = not re.search(r";\s*$", code)
            continue
        # Reset tests are left out, as every register has one
        if not code.strip() or '"' in code or "rst_n" in code or SKIP.match(code):
            continue
        yield number, line.rstrip()


def protected(code):
    """Mask of the characters that no operator may touch."""
    mask = [False] * len(code)
    bracket = 0
    for index, char in enumerate(code):
        if char == "[":
            bracket += 1
        if bracket:
            mask[index] = True
        if char == "]":
            bracket = max(bracket - 1, 0)

    # Assignment target and its operator, behind an optional label or condition
    start = re.match(r"\s*(?:end\s+)?(?:else\s+)?(?:assign\s+)?(?:(?:\w+|default)\s*:(?!:)\s*)?", code).end()
    if re.match(r"if\s*\(", code[start:]):
        opening = code.find("(", start)
        level = 0
        for index in range(opening, len(code)):
            level += {"(": 1, ")": -1}.get(code[index], 0)
            if level == 0:
                start = index + 1
                break
    end = target_end(code, start)
    if end:
        for index in range(start, end):
            mask[index] = True
    return mask


def target_end(code, start):
    """End of an assignment target and its operator at start, or None."""
    found = re.compile(r"\s*(\{[^}]*\}|[A-Za-z_]\w*)").match(code, start)
    if not found:
        return None
    index = found.end()
    while index < len(code):
        if code[index] == "[":
            level = 0
            while index < len(code):
                level += {"[": 1, "]": -1}.get(code[index], 0)
                index += 1
                if level == 0:
                    break
        elif re.match(r"\.\w", code[index:index + 2]):
            index = re.compile(r"\.\w+").match(code, index).end()
        elif code[index].isspace():
            index += 1
        else:
            break
    operator = re.compile(r"(<=|=)(?!=)").match(code, index)
    return operator.end() if operator else None


def mutate(line):
    """First operator of the list that applies, and the changed line."""
    code, sep, comment = line.partition("//")
    mask = protected(code)
    masked = "".join("\0" if hidden else char for char, hidden in zip(code, mask))
    for name, pattern, replacement in OPERATORS:
        found = re.search(pattern, masked)
        if found:
            new = code[:found.start()] + replacement + code[found.end():]
            return name, new + sep + comment
    return None, None


def kind(line):
    code = line.split("//", 1)[0]
    if re.search(r"\b(if|case|unique|priority)\b", code):
        return "control"
    for word in re.findall(r"[A-Za-z_]\w*", code):
        if STEMS & {part.rstrip("0123456789") for part in word.lower().split("_")}:
            return "control"
    return "data"


def random_source(seed, path):
    """Fixed byte stream for shuf, so that a seed always draws the same lines."""
    stream = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(4096))
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_bytes(stream)


def read_table(table):
    if not table.exists():
        return []
    with table.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_table(table, rows):
    with table.open("w", newline="") as handle:
        handle.write("\n".join(HEADER) + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def relocate(root, table, rows):
    """Follow rows whose old text has moved, and drop rows whose line is gone."""
    kept = []
    for row in rows:
        lines = [line.strip() for line in (root / row["file"]).read_text().splitlines()]
        number = int(row["line"])
        found = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if number <= len(lines) and lines[number - 1] == row["old"]:
            kept.append(row)
        elif len(found) == 1:
            print(f"{row['id']} moved from line {number} to {found[0]}")
            row["line"] = str(found[0])
            kept.append(row)
        else:
            print(f"{row['id']} line gone, row removed")
    write_table(table, kept)
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--seed", default="kinsale")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--unit", choices=UNITS, help="draw from this unit only")
    parser.add_argument("--relocate", action="store_true", help="follow moved lines, draw nothing")
    args = parser.parse_args()
    root = pathlib.Path(__file__).resolve().parents[2]
    table = root / args.table
    existing = read_table(table)
    if args.relocate:
        return relocate(root, table, existing)
    taken = {(row["file"], int(row["line"])) for row in existing}

    candidates = {}
    for unit in [args.unit] if args.unit else UNITS:
        for path in sorted((root / "rtl" / unit).glob("*.sv")):
            name = path.relative_to(root).as_posix()
            for number, line in logic_lines(path):
                operator, new = mutate(line)
                if operator and (name, number) not in taken:
                    candidates[f"{name}:{number}"] = (unit, name, number, line, operator, new)

    seed_file = root / "build" / "mutants" / "random_source"
    random_source(args.seed, seed_file)
    order = subprocess.run(
        ["shuf", f"--random-source={seed_file}"], input="\n".join(candidates) + "\n",
        capture_output=True, text=True, check=True,
    ).stdout.split()

    # Spread over the units, then half control and half data, over the whole table
    total = len(existing) + args.count
    cap = math.ceil(total / len(UNITS))
    quota = {"control": (total + 1) // 2, "data": total // 2}
    per_unit = {unit: 0 for unit in UNITS}
    for row in existing:
        per_unit[row["unit"]] += 1
        quota[row["kind"]] -= 1
    if args.unit:
        cap = per_unit[args.unit] + args.count
        quota = {"control": (args.count + 1) // 2, "data": args.count // 2}
    picked = []
    for key in order:
        unit, name, number, line, operator, new = candidates[key]
        line_kind = kind(line)
        if len(picked) == args.count:
            break
        if per_unit[unit] >= cap or quota[line_kind] <= 0:
            continue
        per_unit[unit] += 1
        quota[line_kind] -= 1
        picked.append({
            "unit": unit, "kind": line_kind, "file": name, "line": number,
            "operator": operator, "old": line.strip(), "new": new.strip(),
            "test": "", "result": "", "note": "",
        })
    if len(picked) < args.count:
        print(f"only {len(picked)} of {args.count} lines found")
        return 1

    picked.sort(key=lambda row: (UNITS.index(row["unit"]), row["file"], row["line"]))
    last = max((int(row["id"][1:]) for row in existing), default=0)
    for offset, row in enumerate(picked, start=1):
        row["id"] = f"M{last + offset:02d}"
    write_table(table, existing + picked)
    print(f"added {len(picked)} rows, table holds {len(existing) + len(picked)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
