#!/usr/bin/env python3
# =============================================================================
# check_fft.py
# Checks the FFT testbench output against NumPy
# =============================================================================
"""Check every output symbol of tb_fft against np.fft.fft.

Usage: check_fft.py OUT_DIR

Reads fft_in.txt and fft_out.txt from OUT_DIR, prints one line per case and
a summary, and exits with 1 on any failure.
"""

import sys
from collections import OrderedDict
from functools import lru_cache
from pathlib import Path

import numpy as np

LANES = 4
TOLERANCE = 4
BIN_MIN = -(1 << 15)
BIN_MAX = (1 << 15) - 1
SCALE_SHIFT = {6: 3, 7: 4, 8: 4, 9: 5}
LATENCY_MARGIN = 60


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


@lru_cache(maxsize=None)
def output_order(log2n):
    return np.array([bit_reverse(k, log2n) for k in range(1 << log2n)])


def block_exponent(samples):
    peak = int(max(np.max(np.abs(samples.real)), np.max(np.abs(samples.imag))))
    exponent = 0
    while exponent < 3 and peak * (1 << (exponent + 1)) <= 2047:
        exponent += 1
    return exponent


def expected_bins(samples, log2n):
    """Exact bins before rounding, the rounded and saturated bins, and e."""
    exponent = block_exponent(samples)
    exact = np.fft.fft(samples) * 2.0 ** (exponent - SCALE_SHIFT[log2n])
    exact = exact[output_order(log2n)]
    rounded = np.floor(exact.real + 0.5) + 1j * np.floor(exact.imag + 0.5)
    saturated = np.clip(rounded.real, BIN_MIN, BIN_MAX) + 1j * np.clip(rounded.imag, BIN_MIN, BIN_MAX)
    return exact, saturated, exponent


def read_inputs(path):
    symbols = []
    dropped = set()
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "drop":
                dropped.add(int(fields[1]))
                continue
            values = np.array([int(v) for v in fields[6:]], dtype=np.int64)
            symbols.append(
                {
                    "id": int(fields[1]),
                    "log2n": int(fields[2]),
                    "case": fields[3],
                    "desc": int(fields[4]),
                    "last_in": int(fields[5]),
                    "samples": values[0::2] + 1j * values[1::2],
                }
            )
    return [s for s in symbols if s["id"] not in dropped], len(dropped)


def read_outputs(path):
    """Group output beats into symbols; a reset discards a partial symbol."""
    groups = []
    current = []
    errors = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "reset":
                current = []
                continue
            values = [int(v) for v in fields[1:]]
            beat = {
                "cycle": values[0],
                "beat": values[1],
                "sop": values[2],
                "eop": values[3],
                "exponent": values[4],
                "desc": values[5],
                "bins": np.array(values[6::2]) + 1j * np.array(values[7::2]),
            }
            if beat["sop"] and current:
                errors.append(f"sop at cycle {beat['cycle']} inside an open symbol")
                current = []
            if not beat["sop"] and not current:
                errors.append(f"beat without sop at cycle {beat['cycle']}")
                continue
            current.append(beat)
            if beat["eop"]:
                groups.append(current)
                current = []
    if current:
        errors.append("last output symbol has no eop")
    return groups, errors


def check_symbol(symbol, beats):
    """Return a list of failures and the symbol's figures."""
    failures = []
    log2n = symbol["log2n"]
    size = 1 << log2n
    count = size // LANES
    if len(beats) != count:
        return [f"{len(beats)} beats, {count} expected"], None

    for index, beat in enumerate(beats):
        if beat["beat"] != index:
            failures.append(f"beat field {beat['beat']} on beat {index}")
        if beat["sop"] != (index == 0) or beat["eop"] != (index == count - 1):
            failures.append(f"sop/eop wrong on beat {index}")
        if beat["desc"] != symbol["desc"]:
            failures.append(f"descriptor {beat['desc']:#x} on beat {index}, {symbol['desc']:#x} sent")
        if beat["exponent"] != beats[0]["exponent"]:
            failures.append(f"exponent changes on beat {index}")

    exact, saturated, exponent = expected_bins(symbol["samples"], log2n)
    if beats[0]["exponent"] != exponent:
        failures.append(f"exponent {beats[0]['exponent']}, {exponent} expected")

    bins = np.concatenate([beat["bins"] for beat in beats])
    error = np.maximum(np.abs(bins.real - saturated.real), np.abs(bins.imag - saturated.imag))
    worst = float(np.max(error))
    exact_error = np.maximum(np.abs(bins.real - exact.real), np.abs(bins.imag - exact.imag))
    in_range = (np.abs(exact.real) <= BIN_MAX) & (np.abs(exact.imag) <= BIN_MAX)
    worst_exact = float(np.max(exact_error[in_range])) if in_range.any() else 0.0
    if worst > TOLERANCE:
        where = int(np.argmax(error))
        failures.append(
            f"bin {bit_reverse(where, log2n)} (lane {where % LANES} of beat {where // LANES}) "
            f"off by {worst:.0f}: {bins[where]} for {exact[where]:.2f}"
        )

    latency = beats[-1]["cycle"] - symbol["last_in"]
    if latency > count + LATENCY_MARGIN:
        failures.append(f"latency {latency} cycles over {count + LATENCY_MARGIN}")

    figures = {
        "error": worst_exact,
        "exponent": exponent,
        "latency": latency,
        "saturated": int(np.sum(~in_range)),
    }
    return failures, figures


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    folder = Path(sys.argv[1])
    symbols, dropped = read_inputs(folder / "fft_in.txt")
    groups, stream_errors = read_outputs(folder / "fft_out.txt")

    failed = False
    for message in stream_errors:
        print(f"FAIL stream: {message}")
        failed = True
    if len(groups) != len(symbols):
        print(f"FAIL stream: {len(groups)} output symbols for {len(symbols)} input symbols")
        failed = True

    cases = OrderedDict()
    latency = {}
    for symbol, beats in zip(symbols, groups):
        failures, figures = check_symbol(symbol, beats)
        case = cases.setdefault(
            symbol["case"], {"symbols": 0, "failures": [], "error": 0.0, "exponents": set(), "saturated": 0}
        )
        case["symbols"] += 1
        case["failures"] += [f"symbol {symbol['id']}: {text}" for text in failures]
        if figures is not None:
            case["error"] = max(case["error"], figures["error"])
            case["exponents"].add(figures["exponent"])
            case["saturated"] += figures["saturated"]
            size = 1 << symbol["log2n"]
            latency[size] = max(latency.get(size, 0), figures["latency"])

    for name, case in cases.items():
        verdict = "FAIL" if case["failures"] else "PASS"
        exponents = ",".join(str(e) for e in sorted(case["exponents"]))
        print(
            f"{verdict} {name}: {case['symbols']} symbols, worst error {case['error']:.2f} LSB, "
            f"exponents {exponents}, {case['saturated']} saturated bins"
        )
        for text in case["failures"][:5]:
            print(f"     {text}")
        failed = failed or bool(case["failures"])

    for size in sorted(latency):
        print(f"latency at N={size}: {latency[size]} cycles from the last input beat to the last output beat")

    total = sum(case["symbols"] for case in cases.values())
    failing = sum(1 for case in cases.values() if case["failures"])
    print(f"check_fft: {total} symbols in {len(cases)} cases, {dropped} dropped by reset, {failing} cases failed")
    if failed:
        print("CHECK FAILED")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
