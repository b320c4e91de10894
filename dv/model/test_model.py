#!/usr/bin/env python3
# =============================================================================
# test_model.py
# Checks of the double-precision receiver model
# =============================================================================
import argparse
import os
import sys
import time
from dataclasses import replace

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ks_model as model  # noqa: E402

TOLERANCE = 1e-9
ASYMPTOTIC_MARGIN_DB = 1.0
SECOND_ORDER_MARGIN_DB = 0.5

# The closed form is the continuous limit of the sample sums, which it meets
# to O(1/N^2)
CLOSED_FORM_TOLERANCE = 1e-3

# Test A: flat channel and full occupancy, so that the ICI of every data
# subcarrier matches the paper's analysis, SNR far above the phase-noise limit,
# and Q=4 because the expressions assume that no trajectory component is dropped
ASYMPTOTIC = model.Settings(n=512, prefix=64, chan_len=1, backoff=4, q=4, pilots=16,
                            modulation="qam64", nsym=30, pn_bandwidth=5e3, snr_db=70.0,
                            guard=0, dc_null=False)
ASYMPTOTIC_SEEDS = range(100, 130)

# Test C and the accuracy run
TARGET = model.Settings(n=512, prefix=64, chan_len=48, backoff=8, q=2, pilots=16,
                        modulation="qam64", nsym=16, decay=12.0, pn_bandwidth=20e3,
                        snr_db=30.0)
TARGET_SEEDS = range(1000, 1020)
ACCURACY_SEEDS = range(1000, 1200)


class Checker:
    def __init__(self):
        self.failures = []
        self.count = 0

    def check(self, name, passed, detail=""):
        self.count += 1
        status = "PASS" if passed else "FAIL"
        print(f"{status} {name}" + (f": {detail}" if detail else ""))
        if not passed:
            self.failures.append(name)


def relative_error(value, reference):
    return float(np.max(np.abs(value - reference)) / max(np.max(np.abs(reference)), 1e-300))


# -----------------------------------------------------------------------------
# Test B: invariants
# -----------------------------------------------------------------------------
def test_flat_no_phase_noise(checker):
    for n, q, backoff, guard in ((64, 4, 2, 3), (512, 2, 4, 32)):
        settings = model.Settings(n=n, prefix=n // 4, chan_len=1, backoff=backoff, q=q,
                                  pilots=8, modulation="qam16", nsym=3, pn_bandwidth=0.0,
                                  snr_db=np.inf, guard=guard)
        taps = np.array([0.8 - 0.5j])
        packet = model.run_packet(settings, seed=7, taps=taps)
        reception = packet.reception
        p = reception.estimate.p
        centre = q // 2
        off_centre = np.delete(p, centre)
        checker.check(f"B flat N={n} Q={q}: unit centre component",
                      abs(p[centre] - 1.0) < TOLERANCE
                      and (off_centre.size == 0 or np.max(np.abs(off_centre)) < TOLERANCE),
                      f"p = {np.round(p, 12)}")

        identity = np.zeros(q + 1)
        identity[centre] = 1.0
        worst = float(np.max(np.abs(reception.components - identity)))
        checker.check(f"B flat N={n} Q={q}: identity de-convolution",
                      worst < TOLERANCE, f"max |Phat - delta| = {worst:.2e}")

        occupied = packet.tables.kind != model.NULL
        error = relative_error(reception.equalized[:, occupied], packet.sent[1:, occupied])
        checker.check(f"B flat N={n} Q={q}: equalized values exact",
                      error < TOLERANCE, f"relative error {error:.2e}")


def test_exact_taps(checker):
    for n, prefix, length, backoff, q, pilots in ((64, 16, 8, 2, 0, 8), (64, 16, 12, 4, 4, 8),
                                                  (512, 64, 48, 8, 2, 16),
                                                  (256, 64, 40, 24, 4, 32)):
        settings = model.Settings(n=n, prefix=prefix, chan_len=length, backoff=backoff, q=q,
                                  pilots=pilots, modulation="qam256", nsym=2, decay=length / 3,
                                  pn_bandwidth=0.0, snr_db=np.inf)
        packet = model.run_packet(settings, seed=11)
        reception = packet.reception
        # The LO's starting phase is constant without phase noise and lands in the taps
        gain = 2.0 ** (reception.exponents[0] - model.FFT_SHIFT[n]) * packet.gain * np.sqrt(n)
        gain *= np.exp(1j * packet.phase[0])
        expected = np.zeros(settings.window, dtype=complex)
        expected[backoff:] = gain * packet.taps
        error = relative_error(reception.estimate.taps, expected)
        checker.check(f"B exact taps N={n} L={length} b={backoff} Q={q}",
                      error < TOLERANCE, f"relative error {error:.2e}")

        unit = np.zeros(q + 1)
        unit[q // 2] = 1.0
        worst = float(np.max(np.abs(reception.estimate.p - unit)))
        checker.check(f"B exact taps N={n} L={length} b={backoff} Q={q}: unit centre component",
                      worst < TOLERANCE, f"max |p - delta| = {worst:.2e}")

        occupied = packet.tables.kind != model.NULL
        error = relative_error(reception.equalized[:, occupied], packet.sent[1:, occupied])
        checker.check(f"B exact taps N={n} L={length} b={backoff} Q={q}: equalized values",
                      error < TOLERANCE, f"relative error {error:.2e}")


def test_weights_and_midpoints(checker):
    rng = np.random.default_rng(3)
    for n in (64, 128, 256, 512):
        for prefix in (n // 8, n // 4):
            period = n + prefix
            for buffered in (False, True):
                weights = model.interpolation_weights(n, period, buffered)
                worst = float(np.max(np.abs(weights.sum(axis=1) - 1.0)))
                checker.check(f"B weights N={n} C={prefix} buffered={buffered}: sum to one",
                              worst < TOLERANCE, f"max deviation {worst:.2e}")

                phi = np.cumsum(rng.normal(0.0, 1.0, 3))
                following = phi[2] if buffered else None
                first, second = model.slopes(phi[0], phi[1], following, period)
                theta = model.trajectory(n, phi[1], first, second)
                from_weights = weights @ phi
                worst = float(np.max(np.abs(theta - from_weights)))
                middle = abs(theta[n // 2] - phi[1])
                previous = abs(phi[1] + first * (n / 2 - period - n / 2) - phi[0])
                following_error = abs(phi[1] + second * period - phi[2]) if buffered else 0.0
                checker.check(f"B trajectory N={n} C={prefix} buffered={buffered}: meets CPEs",
                              max(worst, middle, previous, following_error) < TOLERANCE,
                              f"weights {worst:.1e}, midpoint {middle:.1e}, "
                              f"neighbours {max(previous, following_error):.1e}")


def test_dirichlet_components(checker):
    rng = np.random.default_rng(5)
    worst = 0.0
    cases = 0
    for n in (64, 128, 256, 512):
        for prefix in (n // 8, n // 4):
            for q in (0, 2, 4):
                for _ in range(10):
                    phi = rng.uniform(-4.0, 4.0, 3)
                    for following in (None, phi[2]):
                        first, second = model.slopes(phi[0], phi[1], following, n + prefix)
                        theta = model.trajectory(n, phi[1], first, second)
                        closed = model.components(n, phi[1], first, second, q)
                        direct = model.components_direct(theta, q)
                        worst = max(worst, float(np.max(np.abs(closed - direct))))
                        cases += 1
    checker.check("B Dirichlet components equal the direct DFT",
                  worst < TOLERANCE, f"{cases} cases, max difference {worst:.2e}")


def test_estimator_forms(checker):
    settings = replace(TARGET, nsym=1, q=4, snr_db=25.0, pn_bandwidth=50e3)
    packet = model.transmit(settings, seed=21)
    start = settings.prefix - settings.backoff
    window = packet.adc[start:start + settings.n]
    bins, exponent = model.hardware_fft(window)
    products = model.pilot_products(bins, packet.tables.full_pilot, settings.q)
    full_band = products.conj() @ products.T
    gain = 2.0 ** (exponent - model.FFT_SHIFT[settings.n])
    from_profile = model.full_band_from_profile(window, gain, settings.q)
    error = relative_error(from_profile, full_band)
    checker.check("B first sum of M from the power profile", error < TOLERANCE,
                  f"relative error {error:.2e}")

    estimate = model.joint_estimate(bins, packet.tables, settings)
    matrix = estimate.matrix
    hermitian = relative_error(matrix, matrix.conj().T)
    proposition = model.solve_proposition(matrix)
    error = relative_error(proposition, estimate.p)
    checker.check("B reduced solve equals equations (9) and (10)",
                  error < TOLERANCE and hermitian < TOLERANCE,
                  f"relative error {error:.2e}, Im(p0) = {proposition[settings.q // 2].imag:.1e}")


def test_exponent_cancels(checker):
    settings = replace(TARGET, nsym=4)
    packet = model.transmit(settings, seed=31)
    results = [model.receive(packet.adc, settings, packet.tables, packet.sent, exponent=e)
               for e in (None, 0, 3)]
    error = max(relative_error(other.equalized, results[0].equalized) for other in results[1:])
    checker.check("B block exponents cancel", error < TOLERANCE, f"relative error {error:.2e}")


def test_unwrap(checker):
    true_phase = np.array([0.0, 2.6, 3.5, 4.4, 2.9, -0.2, -3.0, -3.9])
    unwrapped = [0.0]
    for value in model.wrap(true_phase[1:]):
        unwrapped.append(model.unwrap_against(unwrapped[-1], value))
    error = float(np.max(np.abs(np.array(unwrapped) - true_phase)))
    checker.check("B CPE unwrapping across +-pi", error < TOLERANCE, f"max error {error:.2e}")


# -----------------------------------------------------------------------------
# Test A: asymptotic SINR expressions
# -----------------------------------------------------------------------------
def pooled_sinr(settings, seeds, modes):
    totals = {mode: [0.0, 0.0] for mode in modes}
    for seed in seeds:
        packet = model.transmit(settings, seed)
        for mode in modes:
            reception = model.receive(packet.adc, settings, packet.tables, packet.sent, mode)
            totals[mode][0] += reception.signal
            totals[mode][1] += reception.error
    return {mode: 10.0 * np.log10(signal / error) for mode, (signal, error) in totals.items()}


def test_asymptotic(checker, buffered_only=False):
    settings = ASYMPTOTIC
    measured = pooled_sinr(settings, ASYMPTOTIC_SEEDS, ("cpe", "nobuf", "buf"))
    conventional = model.sinr_conventional_db(settings)
    buffered = model.sinr_buffered_db(settings)
    print(f"     settings: N={settings.n} C={settings.prefix} P={settings.pilots} Q={settings.q} "
          f"beta={settings.pn_bandwidth / 1e3:g} kHz SNR={settings.snr_db:g} dB flat channel, "
          f"{len(ASYMPTOTIC_SEEDS)} packets of {settings.nsym} data symbols")
    print(f"     (18) {conventional:.2f} dB, (22) {buffered:.2f} dB")

    comparisons = (("cpe", "CPE-only receiver", conventional, "(18)"),
                   ("nobuf", "no-buffer build", conventional, "(18)"),
                   ("buf", "buffered build", buffered, "(22)"))
    for mode, label, reference, equation in comparisons:
        if buffered_only != (mode == "buf"):
            continue
        difference = measured[mode] - reference
        checker.check(f"A {label} within {ASYMPTOTIC_MARGIN_DB:g} dB of {equation}",
                      abs(difference) <= ASYMPTOTIC_MARGIN_DB,
                      f"{measured[mode]:.2f} dB against {reference:.2f} dB "
                      f"({difference:+.2f} dB)")

    if buffered_only:
        return
    for mode, label in (("cpe", "CPE-only receiver"), ("nobuf", "no-buffer build"),
                        ("buf", "buffered build")):
        expected = model.sinr_second_order_db(settings, mode)
        difference = measured[mode] - expected
        checker.check(f"A {label} within {SECOND_ORDER_MARGIN_DB:g} dB of the second-order "
                      "Wiener expectation",
                      abs(difference) <= SECOND_ORDER_MARGIN_DB,
                      f"{measured[mode]:.2f} dB against {expected:.2f} dB ({difference:+.2f} dB)")


def test_interpolation_closed_form(checker):
    variance = 2.0 * np.pi * ASYMPTOTIC.pn_bandwidth / model.SAMPLE_RATE
    worst = 0.0
    for n in (64, 128, 256, 512):
        for prefix in (n // 8, n // 4):
            closed = model.interpolation_residual(n, prefix, variance)
            discrete = model.interpolation_residual_discrete(n, prefix, variance)
            worst = max(worst, abs(discrete / closed - 1.0))
    ratio = (model.interpolation_residual(512, 64, variance)
             / (np.pi * ASYMPTOTIC.pn_bandwidth * 576 / model.SAMPLE_RATE / 9.0))
    print(f"     closed form at N=512 C=64 is {ratio:.3f} times the term of (38)")
    checker.check("A closed-form interpolation residual against the sample sums",
                  worst < CLOSED_FORM_TOLERANCE,
                  f"worst relative difference {worst:.1e} over N=64 to 512, C=N/8 and N/4")


# -----------------------------------------------------------------------------
# Test C: accuracy-target settings
# -----------------------------------------------------------------------------
def target_run(checker, seeds, label):
    settings = TARGET
    modes = ("cpe", "nobuf", "buf")
    per_packet = {mode: [] for mode in modes}
    for seed in seeds:
        packet = model.transmit(settings, seed)
        for mode in modes:
            reception = model.receive(packet.adc, settings, packet.tables, packet.sent, mode)
            per_packet[mode].append(reception.sinr_db)
    means = {mode: float(np.mean(values)) for mode, values in per_packet.items()}
    print(f"     settings: 64-QAM N={settings.n} C={settings.prefix} P={settings.pilots} "
          f"Q={settings.q} L={settings.chan_len} b={settings.backoff} decay={settings.decay:g} "
          f"beta={settings.pn_bandwidth / 1e3:g} kHz SNR={settings.snr_db:g} dB, "
          f"{len(seeds)} packets of {settings.nsym} data symbols")
    for mode in modes:
        values = np.array(per_packet[mode])
        print(f"     {mode:5s} mean {means[mode]:.2f} dB, min {values.min():.2f}, "
              f"max {values.max():.2f}")

    finite = all(np.all(np.isfinite(values)) for values in per_packet.values())
    checker.check(f"C {label}: SINR measured on every packet", finite)
    checker.check(f"C {label}: buffered build above no-buffer build",
                  means["buf"] > means["nobuf"],
                  f"{means['buf']:.2f} dB against {means['nobuf']:.2f} dB")
    checker.check(f"C {label}: no-buffer build above the CPE-only receiver",
                  means["nobuf"] > means["cpe"],
                  f"{means['nobuf']:.2f} dB against {means['cpe']:.2f} dB")
    return means


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--accuracy", action="store_true",
                        help="run the 200-packet accuracy-target set only")
    parser.add_argument("--buffered-asymptotic", action="store_true",
                        help="run only the buffered build against (22)")
    parser.add_argument("--out", help="folder for the summary file")
    arguments = parser.parse_args()

    checker = Checker()
    started = time.time()
    summary = []

    def guarded(test, *extra):
        try:
            return test(checker, *extra)
        except Exception as error:  # a check that cannot run is a failure
            checker.check(f"{test.__name__} ran to completion", False, repr(error))
            return None

    if arguments.buffered_asymptotic:
        print("---- test A: buffered build against (22)")
        guarded(test_asymptotic, True)
    elif arguments.accuracy:
        means = guarded(target_run, ACCURACY_SEEDS, "200 packets") or {}
        summary.append("accuracy " + " ".join(f"{mode}={value:.3f}" for mode, value in means.items()))
    else:
        print("---- test B: invariants")
        guarded(test_flat_no_phase_noise)
        guarded(test_exact_taps)
        guarded(test_weights_and_midpoints)
        guarded(test_dirichlet_components)
        guarded(test_estimator_forms)
        guarded(test_exponent_cancels)
        guarded(test_unwrap)

        print("---- test A: asymptotic SINR")
        guarded(test_asymptotic)
        guarded(test_interpolation_closed_form)

        print("---- test C: accuracy-target settings")
        means = guarded(target_run, TARGET_SEEDS, f"{len(TARGET_SEEDS)} packets") or {}
        summary.append("target " + " ".join(f"{mode}={value:.3f}" for mode, value in means.items()))

    elapsed = time.time() - started
    if arguments.out:
        os.makedirs(arguments.out, exist_ok=True)
        name = "accuracy.txt" if arguments.accuracy else "summary.txt"
        with open(os.path.join(arguments.out, name), "w", encoding="ascii") as handle:
            handle.write("\n".join(summary + [f"failures {len(checker.failures)}"]) + "\n")

    print(f"---- {checker.count - len(checker.failures)} of {checker.count} checks passed "
          f"in {elapsed:.1f} s")
    if checker.failures:
        for name in checker.failures:
            print(f"FAILED: {name}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
