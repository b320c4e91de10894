#!/usr/bin/env python3
# =============================================================================
# run.py
# Runs the mutant table against the unit tests
# =============================================================================
"""Run each mutant of the table against its unit test.

Usage: run.py [--all] [--prove] [--jobs N] [--timeout SECONDS] [--proof-timeout SECONDS]
              [ID ...]

Without ids the rows of the units in enabled.txt run, with --all every row.
Each mutant is applied to its own copy of the repository under
build/mutants/ID, never to the repository itself. Each test first runs once
unchanged in a copy of its own, so that a test that already fails cannot
count as a kill.

A mutant is killed when its test fails, survives when the test passes, and
ends as timeout when the wall-clock limit stops it. A mutant that does not
build, or whose line no longer holds the old text, is no kill either. The
exit status is 1 unless every mutant run is killed, or survives and is
marked equivalent or waived in the table.

With --prove only the rows marked equivalent run, and each survivor is
proved again by eqy with dv/mutants/eqy/ID.eqy, on copies of the RTL with
and without the mutant (gold.f and gate.f list their files).
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
WORK = ROOT / "build" / "mutants"

COPIED = ["Makefile", "rtl", "dv", "tools", "lint", "sw", "doc/regmap.yaml"]
BUILDS = ["ks_ofdm_rx_nobuf", "ks_ofdm_rx_buf"]
PROOFS = ROOT / "dv" / "mutants" / "eqy"
SLANG = os.environ.get("SLANG", "slang")
EQY = os.environ.get("EQY", "eqy")


def read_rows():
    with TABLE.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def enabled_units():
    lines = ENABLED.read_text().splitlines()
    return {line.split("#", 1)[0].strip() for line in lines} - {""}


def copy_tree(folder, names=COPIED):
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in names:
        source = ROOT / name
        target = folder / name
        target.parent.mkdir(parents=True, exist_ok=True)
        if source.is_dir():
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, target)


def apply(folder, row):
    """Put the new text on the row's line of the copy, False if the line is gone."""
    path = folder / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines))
    return True


def builds(folder, log):
    """True if both receiver builds of the copy elaborate."""
    with log.open("w") as handle:
        for top in BUILDS:
            command = [SLANG, "--quiet", "--top", top, "-f", f"rtl/{top}.f"]
            status = subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT).returncode
            if status != 0:
                return False
    return True


def run_limited(command, folder, log, timeout, environment=None):
    """Exit status of a command in folder, or None once the wall-clock limit stops it."""
    with log.open("w") as handle:
        process = subprocess.Popen(
            command, cwd=folder, env=environment, stdout=handle, stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def run_test(folder, test, timeout, log):
    """Status of make test-TEST in the copy, or None on the wall-clock limit."""
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    command = ["make", "--no-print-directory", f"test-{test}"]
    return run_limited(command, folder, log, timeout, environment)


def source_list(base, name):
    """Files of a source list, nested lists expanded, relative to base."""
    files = []
    for line in (base / name).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line.startswith(("-f ", "-F ")):
            files += source_list(base, line[3:].strip())
        elif line:
            files.append(line)
    return files


def prove(row, timeout):
    """True if eqy proves the mutant equal to the RTL, with both copied side by side."""
    folder = WORK / f"{row['id']}-eqy"
    shutil.rmtree(folder, ignore_errors=True)
    for side in ("gold", "gate"):
        copy_tree(folder / side, ["rtl"])
        files = source_list(folder / side, f"rtl/{BUILDS[0]}.f")
        (folder / f"{side}.f").write_text("".join(f"{side}/{name}\n" for name in files))
    for harness in PROOFS.glob("*.sv"):
        shutil.copy2(harness, folder)
    if not apply(folder / "gate", row):
        return False
    command = [EQY, "-f", str(PROOFS / f"{row['id']}.eqy"), "-d", "work", "-j", "4"]
    return run_limited(command, folder, folder / "eqy.log", timeout) == 0


def baseline(test, timeout):
    folder = WORK / f"base-{test}"
    copy_tree(folder)
    status = run_test(folder, test, timeout, folder / "test.log")
    return test, status == 0


def mutant(row, timeout, proof_timeout):
    folder = WORK / row["id"]
    start = time.monotonic()
    copy_tree(folder)
    if not apply(folder, row):
        outcome = "line gone"
    elif not builds(folder, folder / "build.log"):
        outcome = "no-build"
    else:
        status = run_test(folder, row["test"], timeout, folder / "test.log")
        outcome = "timeout" if status is None else "survived" if status == 0 else "killed"
    if outcome == "survived" and row["result"] == "equivalent" and proof_timeout:
        outcome = "survived (proved)" if prove(row, proof_timeout) else "survived (not proved)"
    elif outcome == "survived" and row["result"] in ("equivalent", "waived"):
        outcome = f"survived ({row['result']})"
    return row, outcome, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--all", action="store_true", help="every row, enabled or not")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=float, default=300.0, help="seconds for one test")
    parser.add_argument("--prove", action="store_true", help="the equivalent rows, proved again")
    parser.add_argument("--proof-timeout", type=float, default=3600.0, help="seconds for one proof")
    args = parser.parse_args()

    for tool in (SLANG, EQY) if args.prove else (SLANG,):
        if shutil.which(tool) is None:
            print(f"FAIL mutants: {tool} not found on PATH")
            return 1
    rows = read_rows()
    if args.ids:
        known = {row["id"] for row in rows}
        unknown = sorted(set(args.ids) - known)
        if unknown:
            print(f"FAIL mutants: no rows {' '.join(unknown)}")
            return 1
        rows = [row for row in rows if row["id"] in args.ids]
    elif not args.all:
        units = enabled_units()
        rows = [row for row in rows if row["unit"] in units]
    if args.prove:
        rows = [row for row in rows if row["result"] == "equivalent"]
    if not rows:
        print("FAIL mutants: no rows selected")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)

    # Unchanged tests
    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        passing = dict(pool.map(lambda test: baseline(test, args.timeout), tests))
    broken = [test for test in tests if not passing[test]]
    if broken:
        print(f"FAIL mutants: unchanged tests fail: {' '.join(broken)}")
        return 1

    # Mutants
    counts = {}
    failures = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        proof_timeout = args.proof_timeout if args.prove else None
        jobs = [pool.submit(mutant, row, args.timeout, proof_timeout) for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, outcome, seconds = job.result()
            where = f"{row['file']}:{row['line']}"
            print(f"{row['id']:<4} {outcome:<22} {where:<46} test-{row['test']:<24} {seconds:4.0f} s",
                  flush=True)
            kind = outcome.split(" (")[0]
            counts[kind] = counts.get(kind, 0) + 1
            if outcome not in ("killed", "survived (proved)", "survived (equivalent)",
                               "survived (waived)"):
                failures.append(row["id"])

    killed = counts.get("killed", 0)
    survived = counts.get("survived", 0) + counts.get("timeout", 0)
    others = ", ".join(f"{counts[name]} {name}" for name in ("timeout", "no-build", "line gone") if name in counts)
    print(f"{killed} killed, {survived} survived" + (f" ({others})" if others else ""), flush=True)
    if failures:
        print(f"FAIL mutants: {' '.join(sorted(failures))}", flush=True)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
