# =============================================================================
# ks_model.py
# Double-precision model of the receiver algorithm
# =============================================================================
from dataclasses import dataclass, field

import numpy as np

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
SAMPLE_RATE = 384e6
FFT_SHIFT = {64: 3, 128: 4, 256: 4, 512: 5}
EXPONENT_MAX = 3
SAMPLE_PEAK = 2047
BITS_PER_SUBCARRIER = {"bpsk": 1, "qpsk": 2, "qam16": 4, "qam64": 6, "qam256": 8}
HEADER_CODED_BITS = 48

NULL = 0
DATA = 1
PILOT = 2

MODES = ("nobuf", "buf", "cpe")


# -----------------------------------------------------------------------------
# Settings and tables
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Settings:
    n: int = 512
    prefix: int = 64
    chan_len: int = 48
    backoff: int = 8
    q: int = 2
    pilots: int = 16
    modulation: str = "qam64"
    nsym: int = 16
    full_pilot_symbols: int = 1
    decay: float = 12.0
    pn_bandwidth: float = 20e3
    snr_db: float = 30.0
    buffered: bool = False
    guard: int = -1
    dc_null: bool = True
    adc_rms: float = 256.0
    table_seed: int = 1

    def __post_init__(self):
        if self.n not in FFT_SHIFT:
            raise ValueError(f"N={self.n} not supported")
        if self.prefix not in (self.n // 8, self.n // 4):
            raise ValueError(f"prefix {self.prefix} is neither N/8 nor N/4")
        if not 1 <= self.chan_len or self.chan_len + self.backoff > self.prefix:
            raise ValueError("L + b must not exceed the prefix")
        if self.q not in (0, 2, 4):
            raise ValueError(f"Q={self.q} not supported")
        if not 4 <= self.pilots <= 32:
            raise ValueError(f"{self.pilots} pilots out of range")
        if self.modulation not in BITS_PER_SUBCARRIER:
            raise ValueError(f"unknown modulation {self.modulation}")
        if self.full_pilot_symbols not in (1, 2) or self.nsym < 1:
            raise ValueError("packet length out of range")

    @property
    def period(self):
        return self.n + self.prefix

    @property
    def window(self):
        return self.chan_len + self.backoff

    @property
    def edge_nulls(self):
        return self.n // 32 if self.guard < 0 else self.guard


@dataclass
class Tables:
    kind: np.ndarray
    pilot_positions: np.ndarray
    pilot_values: np.ndarray
    full_pilot: np.ndarray

    @property
    def data_positions(self):
        return np.flatnonzero(self.kind == DATA)


def qpsk(code):
    code = np.asarray(code)
    real = np.where(code & 1, -1.0, 1.0)
    imag = np.where(code & 2, -1.0, 1.0)
    return (real + 1j * imag) / np.sqrt(2.0)


def default_tables(settings):
    n = settings.n
    rng = np.random.default_rng(settings.table_seed)
    kind = np.full(n, DATA, dtype=int)
    if settings.dc_null:
        kind[0] = NULL
    guard = settings.edge_nulls
    if guard:
        kind[n // 2 - guard:n // 2 + guard] = NULL

    # Pilots evenly spread in frequency order
    by_frequency = np.argsort((np.arange(n) + n // 2) % n)
    occupied = [k for k in by_frequency if kind[k] != NULL]
    picks = [occupied[int((i + 0.5) * len(occupied) / settings.pilots)]
             for i in range(settings.pilots)]
    positions = np.sort(np.array(picks))
    kind[positions] = PILOT
    if np.count_nonzero(kind == DATA) < HEADER_CODED_BITS:
        raise ValueError("occupied table leaves fewer than 48 data subcarriers")

    return Tables(kind=kind,
                  pilot_positions=positions,
                  pilot_values=qpsk(rng.integers(0, 4, settings.pilots)),
                  full_pilot=qpsk(rng.integers(0, 4, n)))


# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------
def map_bits(bits, modulation):
    """Gray-mapped, unit-energy values from rows of m bits, first bit first."""
    m = BITS_PER_SUBCARRIER[modulation]
    bits = np.asarray(bits).reshape(-1, m)
    if m == 1:
        return 2.0 * bits[:, 0] - 1.0 + 0j

    half = m // 2
    levels = 1 << half
    scale = 1.0 / np.sqrt(2.0 * (levels * levels - 1) / 3.0)

    def axis(group):
        gray = np.zeros(len(group), dtype=int)
        for column in range(half):
            gray = (gray << 1) | group[:, column]
        index = gray.copy()
        shift = gray >> 1
        while np.any(shift):
            index ^= shift
            shift >>= 1
        return 2.0 * index - (levels - 1)

    return scale * (axis(bits[:, :half]) + 1j * axis(bits[:, half:]))


# -----------------------------------------------------------------------------
# Transmitter
# -----------------------------------------------------------------------------
def build_symbols(settings, tables, rng, header_bits=None):
    """Frequency-domain values of every symbol, full-pilot symbols first."""
    n = settings.n
    data = tables.data_positions
    m = BITS_PER_SUBCARRIER[settings.modulation]
    count = settings.full_pilot_symbols + 1 + settings.nsym
    values = np.zeros((count, n), dtype=complex)
    bits = []

    for index in range(settings.full_pilot_symbols):
        values[index] = tables.full_pilot

    # Header
    if header_bits is None:
        header_bits = rng.integers(0, 2, HEADER_CODED_BITS)
    header = np.asarray(header_bits)[np.arange(len(data)) % HEADER_CODED_BITS]
    row = settings.full_pilot_symbols
    values[row, data] = map_bits(header, "bpsk")
    values[row, tables.pilot_positions] = tables.pilot_values
    bits.append(header)

    # Data symbols
    for symbol in range(settings.nsym):
        row = settings.full_pilot_symbols + 1 + symbol
        payload = rng.integers(0, 2, len(data) * m)
        values[row, data] = map_bits(payload, settings.modulation)
        values[row, tables.pilot_positions] = tables.pilot_values
        bits.append(payload)

    return values, bits


def modulate(values, prefix):
    n = values.shape[1]
    body = np.sqrt(n) * np.fft.ifft(values, axis=1)
    return np.concatenate([body[:, n - prefix:], body], axis=1).reshape(-1)


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def channel_taps(settings, rng):
    profile = np.exp(-np.arange(settings.chan_len) / settings.decay)
    profile /= profile.sum()
    gauss = rng.standard_normal(settings.chan_len) + 1j * rng.standard_normal(settings.chan_len)
    return np.sqrt(profile / 2.0) * gauss


def wiener_phase(length, bandwidth, rng):
    step = np.sqrt(2.0 * np.pi * bandwidth / SAMPLE_RATE)
    start = rng.uniform(-np.pi, np.pi)
    return start + np.cumsum(step * rng.standard_normal(length))


def apply_channel(sent, taps, phase, noise_power, gain, rng):
    faded = np.convolve(sent, taps)[:len(sent)]
    noise = np.sqrt(noise_power / 2.0) * (rng.standard_normal(len(sent))
                                          + 1j * rng.standard_normal(len(sent)))
    return gain * (np.exp(1j * phase) * faded + noise)


def quantize_adc(samples, bits=12):
    """Round and clip to the ADC's signed range, as integer I and Q."""
    top = (1 << (bits - 1)) - 1
    real = np.clip(np.round(samples.real), -top - 1, top).astype(int)
    imag = np.clip(np.round(samples.imag), -top - 1, top).astype(int)
    return real, imag


# -----------------------------------------------------------------------------
# FFT in the hardware convention
# -----------------------------------------------------------------------------
def block_exponent(window):
    peak = max(np.max(np.abs(window.real)), np.max(np.abs(window.imag)))
    exponent = 0
    while exponent < EXPONENT_MAX and peak * 2 ** (exponent + 1) <= SAMPLE_PEAK:
        exponent += 1
    return exponent


def hardware_fft(window, exponent=None):
    """Bins r_k = 2^(e-S) sum_n y_n exp(-j 2 pi k n / N) and the exponent e."""
    n = len(window)
    if exponent is None:
        exponent = block_exponent(window)
    return 2.0 ** (exponent - FFT_SHIFT[n]) * np.fft.fft(window), exponent


# -----------------------------------------------------------------------------
# Joint estimator
# -----------------------------------------------------------------------------
def component_indices(q):
    return np.arange(-(q // 2), q // 2 + 1)


def pilot_products(bins, full_pilot, q):
    """s_q(k) = conj(x_k) r_((k+q) mod N), one row per q from -Q/2 to Q/2."""
    return np.array([np.conj(full_pilot) * np.roll(bins, -shift)
                     for shift in component_indices(q)])


def projections(products, window):
    """V_q(t), the 1/N inverse DFT of each product on taps 0..L'-1."""
    return np.fft.ifft(products, axis=1)[:, :window]


def estimator_matrix(products, proj):
    n = products.shape[1]
    full_band = products.conj() @ products.T
    in_window = proj.conj() @ proj.T
    return full_band - n * in_window


def full_band_from_profile(window_samples, gain, q, energy=1.0):
    """First sum of M from the window's power profile: Ex g^2 N DFT(|y|^2)[b-a]."""
    n = len(window_samples)
    power = np.abs(window_samples) ** 2
    times = np.arange(n)
    shifts = component_indices(q)
    matrix = np.zeros((len(shifts), len(shifts)), dtype=complex)
    for row, a in enumerate(shifts):
        for column, b in enumerate(shifts):
            lag = b - a
            matrix[row, column] = np.sum(power * np.exp(-2j * np.pi * lag * times / n))
    return energy * gain ** 2 * n * matrix


def solve_reduced(matrix):
    """Centre fixed to one, M_rr pbar_r = -m_r0; returns p (not conjugated)."""
    size = matrix.shape[0]
    centre = size // 2
    if size == 1:
        return np.ones(1, dtype=complex)
    others = [i for i in range(size) if i != centre]
    conj_p = np.ones(size, dtype=complex)
    conj_p[others] = np.linalg.solve(matrix[np.ix_(others, others)], -matrix[others, centre])
    return np.conj(conj_p)


def solve_proposition(matrix):
    """Equations (9) and (10) evaluated directly; returns p."""
    size = matrix.shape[0]
    gamma = matrix.real
    lam = matrix.imag
    unit = np.zeros(size)
    unit[size // 2] = 1.0
    gamma_inv = np.linalg.inv(gamma)
    rotation = gamma_inv @ lam
    s_matrix = np.linalg.inv(np.eye(size) + rotation @ rotation) @ rotation @ gamma_inv
    multiplier = 1.0 / (unit @ (gamma_inv @ lam.T @ s_matrix + gamma_inv) @ unit)
    imag = multiplier * s_matrix @ unit
    real = multiplier * gamma_inv @ (lam.T @ s_matrix + np.eye(size)) @ unit
    return real + 1j * imag


@dataclass
class Estimate:
    p: np.ndarray
    matrix: np.ndarray
    taps: np.ndarray
    response: np.ndarray
    coefficients: np.ndarray
    reciprocal: np.ndarray
    csi: np.ndarray
    tap_energy: float


def joint_estimate(bins, tables, settings, energy=1.0):
    products = pilot_products(bins, tables.full_pilot, settings.q)
    proj = projections(products, settings.window)
    matrix = estimator_matrix(products, proj)
    p = solve_reduced(matrix)

    # Channel
    taps = (np.conj(p) @ proj) / energy
    response = np.fft.fft(taps, settings.n)
    tap_energy = float(np.sum(np.abs(taps) ** 2))

    # Coefficients, reciprocals and CSI
    positions = tables.pilot_positions
    coefficients = np.conj(response[positions] * tables.pilot_values)
    return Estimate(p=p,
                    matrix=matrix,
                    taps=taps,
                    response=response,
                    coefficients=coefficients,
                    reciprocal=1.0 / response,
                    csi=np.abs(response) ** 2 / tap_energy,
                    tap_energy=tap_energy)


# -----------------------------------------------------------------------------
# CPE and trajectory
# -----------------------------------------------------------------------------
def wrap(angle):
    return (angle + np.pi) % (2.0 * np.pi) - np.pi


def cpe_angle(bins, tables, coefficients):
    return float(np.angle(np.sum(bins[tables.pilot_positions] * coefficients)))


def unwrap_against(previous, measured):
    return previous + wrap(measured - previous)


def slopes(phi_prev, phi, phi_next, period):
    """Phase steps of the two halves; phi_next None means a flat second half."""
    first = (phi - phi_prev) / period
    second = 0.0 if phi_next is None else (phi_next - phi) / period
    return first, second


def interpolation_weights(n, period, buffered):
    """Rows (w_prev, w_cur, w_next) for each window sample."""
    samples = np.arange(n)
    weights = np.zeros((n, 3))
    first = samples < n // 2
    back = (n / 2 - samples) / period
    ahead = (samples - n / 2) / period
    weights[first, 0] = back[first]
    weights[first, 1] = 1.0 - back[first]
    if buffered:
        weights[~first, 1] = 1.0 - ahead[~first]
        weights[~first, 2] = ahead[~first]
    else:
        weights[~first, 1] = 1.0
    return weights


def trajectory(n, phi, first, second):
    samples = np.arange(n)
    return np.where(samples < n // 2,
                    phi + first * (samples - n / 2),
                    phi + second * (samples - n / 2))


def dirichlet(w, n):
    """D(w) = prod_(l=0..log2(N/2)-1) cos(w 2^(l-1))."""
    value = np.ones_like(np.asarray(w, dtype=float))
    for level in range(int(np.log2(n // 2))):
        value = value * np.cos(w * 2.0 ** (level - 1))
    return value


def components(n, phi, first, second, q):
    """Phat_q from the two half segments, q from -Q/2 to Q/2."""
    shifts = component_indices(q)
    centres = (n / 4 - 0.5, 3 * n / 4 - 0.5)
    phases = (phi - first * (n / 4 + 0.5), phi + second * (n / 4 - 0.5))
    result = np.zeros(len(shifts), dtype=complex)
    for step, centre, phase in zip((first, second), centres, phases):
        w = step - 2.0 * np.pi * shifts / n
        psi = phase - 2.0 * np.pi * shifts * centre / n
        result += 0.5 * dirichlet(w, n) * np.exp(1j * psi)
    return result


def components_direct(theta, q):
    n = len(theta)
    spectrum = np.fft.fft(np.exp(1j * theta)) / n
    return spectrum[component_indices(q) % n]


# -----------------------------------------------------------------------------
# De-convolution and equalizer
# -----------------------------------------------------------------------------
def deconvolve(bins, comps):
    q = len(comps) - 1
    return sum(np.conj(c) * np.roll(bins, -shift)
               for c, shift in zip(comps, component_indices(q)))


# -----------------------------------------------------------------------------
# Receiver
# -----------------------------------------------------------------------------
@dataclass
class Reception:
    mode: str
    exponents: np.ndarray
    estimate: Estimate
    cpe: np.ndarray
    components: np.ndarray
    equalized: np.ndarray
    signal: float
    error: float

    @property
    def sinr_db(self):
        return 10.0 * np.log10(self.signal / self.error)


def receive(samples, settings, tables, sent=None, mode=None, exponent=None):
    """Receive one packet whose first full-pilot prefix starts at sample 0.

    Symbol m counts from the last full-pilot symbol (m = 0), so the header is
    m = 1 and the data symbols follow. Rows of the outputs are m = 1 onwards.
    """
    mode = mode or ("buf" if settings.buffered else "nobuf")
    if mode not in MODES:
        raise ValueError(f"unknown receiver mode {mode}")
    n = settings.n
    period = settings.period
    first_window = settings.prefix - settings.backoff
    count = settings.full_pilot_symbols + 1 + settings.nsym

    # Transform every symbol
    bins = np.zeros((count, n), dtype=complex)
    exponents = np.zeros(count, dtype=int)
    for row in range(count):
        start = row * period + first_window
        bins[row], exponents[row] = hardware_fft(samples[start:start + n], exponent)

    # Joint estimate on the last full-pilot symbol
    last_pilot = settings.full_pilot_symbols - 1
    estimate = joint_estimate(bins[last_pilot], tables, settings)
    later = bins[last_pilot + 1:]
    later_exponents = exponents[last_pilot + 1:]
    symbols = len(later)

    # CPE with unwrapping
    phi = np.zeros(symbols + 1)
    for index in range(symbols):
        measured = cpe_angle(later[index], tables, estimate.coefficients)
        phi[index + 1] = unwrap_against(phi[index], measured)

    # Trajectory components, de-convolution and equalizer
    comps = np.zeros((symbols, settings.q + 1), dtype=complex)
    equalized = np.zeros((symbols, n), dtype=complex)
    for index in range(symbols):
        m = index + 1
        if mode == "cpe":
            first, second = 0.0, 0.0
        else:
            following = phi[m + 1] if mode == "buf" and m < symbols else None
            first, second = slopes(phi[m - 1], phi[m], following, period)
        comps[index] = components(n, phi[m], first, second, settings.q)
        z = deconvolve(later[index], comps[index])
        alignment = 2.0 ** (exponents[last_pilot] - later_exponents[index])
        equalized[index] = alignment * z * estimate.reciprocal

    # CSI-weighted SINR over the data subcarriers of the data symbols
    signal = error = np.nan
    if sent is not None:
        data = tables.data_positions
        weight = estimate.csi[data]
        reference = sent[last_pilot + 2:, :][:, data]
        output = equalized[1:, :][:, data]
        signal = float(np.sum(weight * np.abs(reference) ** 2))
        error = float(np.sum(weight * np.abs(output - reference) ** 2))

    return Reception(mode=mode,
                     exponents=exponents,
                     estimate=estimate,
                     cpe=phi[1:],
                     components=comps,
                     equalized=equalized,
                     signal=signal,
                     error=error)


# -----------------------------------------------------------------------------
# One packet end to end
# -----------------------------------------------------------------------------
@dataclass
class Packet:
    settings: Settings
    tables: Tables
    sent: np.ndarray
    bits: list
    taps: np.ndarray
    phase: np.ndarray
    adc: np.ndarray
    gain: float
    reception: Reception = field(default=None)


def transmit(settings, seed, tables=None, taps=None, header_bits=None):
    """Sent values, channel and ADC samples of one packet (no receiver)."""
    tables = tables or default_tables(settings)
    rng = np.random.default_rng(seed)
    sent, bits = build_symbols(settings, tables, rng, header_bits)
    stream = modulate(sent, settings.prefix)
    if taps is None:
        taps = channel_taps(settings, rng)
    phase = wiener_phase(len(stream), settings.pn_bandwidth, rng)
    noise_power = 10.0 ** (-settings.snr_db / 10.0) if np.isfinite(settings.snr_db) else 0.0
    occupancy = np.count_nonzero(tables.kind != NULL) / settings.n
    gain = settings.adc_rms / np.sqrt(occupancy + noise_power)
    adc = apply_channel(stream, taps, phase, noise_power, gain, rng)
    return Packet(settings=settings, tables=tables, sent=sent, bits=bits,
                  taps=taps, phase=phase, adc=adc, gain=gain)


def run_packet(settings, seed, tables=None, mode=None, taps=None, header_bits=None):
    """Transmit, pass through the channel and receive one packet."""
    packet = transmit(settings, seed, tables, taps, header_bits)
    packet.reception = receive(packet.adc, settings, packet.tables, packet.sent, mode)
    return packet


def run_packets(settings, seeds, mode=None):
    """Per-packet SINR in dB and the SINR of all packets pooled."""
    values, signal, error = [], 0.0, 0.0
    for seed in seeds:
        reception = run_packet(settings, seed, mode=mode).reception
        values.append(reception.sinr_db)
        signal += reception.signal
        error += reception.error
    return np.array(values), 10.0 * np.log10(signal / error)


# -----------------------------------------------------------------------------
# SINR expressions
# -----------------------------------------------------------------------------
def phase_noise_load(settings):
    return np.pi * settings.pn_bandwidth * settings.n / SAMPLE_RATE


def sinr_conventional_db(settings):
    """Equation (18), high-SNR limit."""
    return 10.0 * np.log10(3.0 / phase_noise_load(settings) - 1.0)


def sinr_buffered_db(settings):
    """Equation (22), high-SNR limit."""
    spread = 1.0 + 2.0 / settings.pilots + settings.prefix / settings.n
    return 10.0 * np.log10(9.0 / (spread * phase_noise_load(settings)))


def interpolation_residual(n, prefix, variance):
    """Mean squared interpolation error over the N + C samples between two midpoints.

    Window-mean CPEs, linear interpolation between the midpoints, Wiener
    phase noise of the given variance per sample, continuous limit.
    """
    return variance * (37 * n ** 3 + 104 * n ** 2 * prefix + 112 * n * prefix ** 2
                       + 48 * prefix ** 3) / (288 * (n + prefix) ** 2)


def interpolation_residual_discrete(n, prefix, variance):
    """The same mean over the samples of two windows and the prefix between them."""
    period = n + prefix
    times = np.arange(2 * period)
    covariance = variance * np.minimum.outer(times, times).astype(float)
    region = np.arange(n // 2, n // 2 + period)
    ahead = (region - n / 2) / period
    residual = np.zeros((period, 2 * period))
    residual[np.arange(period), region] = 1.0
    residual[:, :n] -= (1.0 - ahead)[:, None] / n
    residual[:, period:period + n] -= ahead[:, None] / n
    return np.trace(residual @ covariance @ residual.T) / period


def sinr_second_order_db(settings, mode):
    """Exact second-order residual of the linear trajectory under Wiener noise.

    Each CPE is taken as the mean phase of its window plus the pilot error of
    equation (39). Serves as a cross-check of the simulated receivers. Over
    the paper's interpolation region the same calculation gives the closed
    form of interpolation_residual(), about 2.27 times the interpolation term
    of equation (38) at C = N/8 (algorithm.rst Section 6.1).
    """
    n = settings.n
    period = settings.period
    variance = 2.0 * np.pi * settings.pn_bandwidth / SAMPLE_RATE
    total = 3 * period
    times = np.arange(total)
    covariance = variance * np.minimum.outer(times, times).astype(float)
    windows = [np.arange(j * period + settings.prefix, j * period + settings.prefix + n)
               for j in range(3)]

    if mode == "cpe":
        weights = np.zeros((n, 3))
        weights[:, 1] = 1.0
    else:
        weights = interpolation_weights(n, period, mode == "buf")

    residual = np.zeros((n, total))
    residual[np.arange(n), windows[1]] = 1.0
    for j in range(3):
        residual[:, windows[j]] -= weights[:, [j]] / n
    energy = np.trace(residual @ covariance @ residual.T) / n

    noise = 10.0 ** (-settings.snr_db / 10.0) if np.isfinite(settings.snr_db) else 0.0
    pilot_error = (n * variance / 6.0 + noise) / settings.pilots
    energy += pilot_error * np.mean(np.sum(weights ** 2, axis=1))
    return -10.0 * np.log10(energy + noise)

