#!/usr/bin/env python3
# ============================================================================
# physical.py  First-path detection on m-sequence preambles
# ============================================================================

import dataclasses
import math
import sys

import numpy as np

import cir_numpy as model

# ============================================================================
# Stimulus and receiver settings
# ============================================================================

# Gaussian pulse, 2 samples wide at half amplitude. Its spectrum is 31 dB down
# at half the sample rate, and it is cut at 6 samples, where it is below 1e-10
# of its peak.
PULSE_FWHM       = 2.0
PULSE_SIGMA      = PULSE_FWHM / (2.0 * math.sqrt(2.0 * math.log(2.0)))
PULSE_REACH      = 6

AMPLITUDE        = 1200.0     # strongest path, ADC LSB at the pulse peak
SNR_DB           = 20.0       # strongest pulse peak power over complex noise power
SYMBOLS          = 32
T0               = 96
FIRST_TAP        = 100        # d0
STRONG_PHASE     = 0.7        # radians
FIRST_PHASE      = -1.9

# A first path 12 dB under the peak can sample 1.5 dB lower still, so the
# peak factor sits 18 dB under the peak (1/64). CIR noise power is
# exponential, so NF = 12 keeps the chance that one of the W + 1 searched
# noise taps reaches NF q near 17 exp(-12), below 1e-4. The noise window is
# placed half a symbol from the path and the search covers 16 taps, past the
# 6-sample path separation and the 2-sample leading edge.
NOISE_FACTOR     = 12 * 256
PEAK_FACTOR      = 4
SEARCH           = 16
NOISE_START      = 600
NOISE_LOG2       = 8

# The pulse power is 24 dB down 2 samples ahead of its peak, so tau_e must
# lie from ceil(d - 2) to floor(d) for a path at delay d, which is d0 - 2 to
# d0 over the sweep.
EDGE_REACH       = 2.0

FRACTIONS        = [k / 16 for k in range(16)]
SEPARATIONS      = [3, 4, 5, 6]
OFFSETS          = [0.0, 0.25, 0.5, 0.75]
RATIOS_DB        = [6.0, 12.0]
JITTER_RUNS      = 32
JITTER_FRACTIONS = [0.5, 0.875]

FULL_LOW         = -(1 << (model.SAMPLE_BITS - 1))
FULL_HIGH        = (1 << (model.SAMPLE_BITS - 1)) - 1


@dataclasses.dataclass(frozen=True)
class Code:
    name: str
    degree: int
    feedback: tuple    # exponents below the degree in the LFSR polynomial
    spacing: int
    seed: int


CODES = [
    Code("m31", 5, (2, 0), 8, 310),      # x^5 + x^2 + 1, D = 32, P = 992
    Code("m127", 7, (1, 0), 2, 1270),    # x^7 + x + 1, D = 8, P = 1016
]

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print(f"FAIL: {message}")


# ============================================================================
# Code and signal
# ============================================================================

def m_sequence(degree, feedback):
    """One period of the LFSR output as +1 and -1."""
    length = (1 << degree) - 1
    bits = [1] + [0] * (degree - 1)
    while len(bits) < length + degree:
        bits.append(sum(bits[len(bits) - degree + k] for k in feedback) & 1)
    bits = bits[:length]

    # maximal length: every nonzero state appears once in the period
    states = {tuple(bits[(n + k) % length] for k in range(degree)) for n in range(length)}
    if len(states) != length:
        raise ValueError(f"LFSR of degree {degree} is not maximal")

    code = np.array([1 - 2 * b for b in bits])
    autocorrelation = [int(np.dot(code, np.roll(code, shift))) for shift in range(length)]
    if autocorrelation[0] != length or any(value != -1 for value in autocorrelation[1:]):
        raise ValueError("m-sequence autocorrelation is not two-valued")
    return tuple(int(c) for c in code)


def pulse(t):
    return np.exp(-t * t / (2.0 * PULSE_SIGMA * PULSE_SIGMA))


def receive(config, paths, seed):
    """Periodic preamble through the paths, noise added and quantized to 12 bits."""
    period = config.period
    symbol = np.zeros(period, dtype=complex)
    for delay, gain in paths:
        for i, c in enumerate(config.code):
            center = i * config.pulse_spacing + delay
            n = np.arange(math.floor(center) - PULSE_REACH, math.ceil(center) + PULSE_REACH + 1)
            np.add.at(symbol, n % period, c * gain * pulse(n - center))

    rng = np.random.default_rng(seed)
    size = config.symbols * period
    noise_rms = AMPLITUDE / math.sqrt(10 ** (SNR_DB / 10) * 2.0)
    signal = np.tile(symbol, config.symbols)
    signal += noise_rms * (rng.standard_normal(size) + 1j * rng.standard_normal(size))

    x_i = np.round(signal.real).astype(np.int64)
    x_q = np.round(signal.imag).astype(np.int64)
    low = min(x_i.min(), x_q.min())
    high = max(x_i.max(), x_q.max())
    if low < FULL_LOW or high > FULL_HIGH:
        raise ValueError(f"stimulus clips: {low} to {high}")
    return x_i, x_q


def receiver(code_entries, spacing, peak_factor=None):
    return model.Config(code_entries, spacing, SYMBOLS, NOISE_START, NOISE_LOG2, SEARCH,
                        NOISE_FACTOR, PEAK_FACTOR if peak_factor is None else peak_factor, T0)


def edge_sample(result):
    """Edge position e / 2^16 as a sample index within the symbol."""
    return (result.ts_int - T0) + result.ts_frac / (1 << model.FRAC_BITS)


def leading_edge_taps(delay):
    return math.ceil(delay - EDGE_REACH), math.floor(delay)


# ============================================================================
# Single path across one sample
# ============================================================================

def single_path(code, entries):
    config = receiver(entries, code.spacing)
    print(f"\n{code.name}: single path, K = {config.length}, S = {code.spacing}, P = {config.period}, "
          f"delay d = {FIRST_TAP} + f, tau_e allowed from ceil(d - 2) to floor(d)")
    print(f"  {'f':>7s} {'tau_pk':>6s} {'tau_e':>5s} {'g':>6s} {'e':>10s} {'e - d':>8s} {'p_pk/q dB':>9s}")

    positions, errors, tap_errors = [], [], []
    for index, fraction in enumerate(FRACTIONS):
        delay = FIRST_TAP + fraction
        x_i, x_q = receive(config, [(delay, AMPLITUDE * np.exp(1j * STRONG_PHASE))], code.seed + index)
        result, _, _ = model.run(config, x_i, x_q)
        label = f"{code.name} single path f = {fraction:.4f}"
        check(not result.not_found and not result.edge_at_start, f"{label}: edge flags {result}")
        if result.not_found:
            continue

        low, high = leading_edge_taps(delay)
        check(low <= result.edge_index <= high,
              f"{label}: tau_e = {result.edge_index}, leading edge taps {low} to {high}")
        position = edge_sample(result)
        positions.append(position)
        errors.append(position - delay)
        tap_errors.append(result.edge_index - delay)
        ratio = 10 * math.log10(result.peak_power / max(result.noise, 1))
        print(f"  {fraction:7.4f} {result.peak_index:6d} {result.edge_index:5d} {result.edge_frac:6d} "
              f"{position:10.5f} {position - delay:8.4f} {ratio:9.1f}")

    steps = np.diff(positions)
    check(len(positions) == len(FRACTIONS) and np.all(steps > 0),
          f"{code.name} single path: edge position not increasing, smallest step {steps.min():.5f}")
    spread = max(errors) - min(errors)
    tap_spread = max(tap_errors) - min(tap_errors)
    print(f"  edge position step {steps.min():.4f} to {steps.max():.4f} samples (delay step 0.0625)")
    print(f"  spread of e - delay {spread:.4f} samples, of tau_e - delay {tap_spread:.4f} samples")

    # The fraction is only of use if it narrows the spread that the tap index alone leaves.
    check(spread < tap_spread, f"{code.name} single path: fraction spread {spread:.4f} not below "
                               f"tap spread {tap_spread:.4f}")

    # Edge position scatter from noise alone, where the curve is steep and flat
    for fraction in JITTER_FRACTIONS:
        delay = FIRST_TAP + fraction
        scatter = []
        for run in range(JITTER_RUNS):
            x_i, x_q = receive(config, [(delay, AMPLITUDE * np.exp(1j * STRONG_PHASE))], code.seed + 1000 + run)
            result, _, _ = model.run(config, x_i, x_q)
            if not result.not_found:
                scatter.append(edge_sample(result))
        check(len(scatter) == JITTER_RUNS, f"{code.name} single path: edge lost in the noise runs")
        print(f"  noise scatter of e at f = {fraction} over {JITTER_RUNS} seeds: {np.std(scatter):.4f} samples rms")
    return spread


# ============================================================================
# Weak first path ahead of a strong one
# ============================================================================

def two_path(code, entries, ratio_db):
    config = receiver(entries, code.spacing)
    weak = AMPLITUDE * 10 ** (-ratio_db / 20)
    print(f"\n{code.name}: first path {ratio_db:.0f} dB under a path 3 to 6 samples later")
    print(f"  {'sep':>3s} {'f':>5s} {'tau_pk':>6s} {'tau_e':>5s} {'g':>6s} {'e - d0 - f':>10s} {'highest PF':>10s}")

    highest = []
    for separation in SEPARATIONS:
        for index, offset in enumerate(OFFSETS):
            first = FIRST_TAP + offset
            strong = first + separation
            paths = [(first, weak * np.exp(1j * FIRST_PHASE)), (strong, AMPLITUDE * np.exp(1j * STRONG_PHASE))]
            x_i, x_q = receive(config, paths, code.seed + 100 * separation + index + int(ratio_db) * 7)
            result, h_i, h_q = model.run(config, x_i, x_q)
            label = f"{code.name} {ratio_db:.0f} dB, separation {separation}, f = {offset}"

            check(abs(result.peak_index - strong) <= 1, f"{label}: peak at {result.peak_index}, strong path {strong}")
            check(not result.not_found and not result.edge_at_start, f"{label}: edge flags {result}")
            low, high = leading_edge_taps(first)
            check(low <= result.edge_index <= high,
                  f"{label}: tau_e = {result.edge_index}, first path leading edge taps {low} to {high}")

            # highest peak factor that still finds the first path, for the margin figure
            limit = PEAK_FACTOR
            for factor in range(PEAK_FACTOR + 1, model.PEAK_MAX + 1):
                probe = model.Result(t0=T0)
                probe.scale = result.scale
                model.detect(model.power_of(h_i, h_q, result.scale), receiver(entries, code.spacing, factor), probe)
                if probe.not_found or not low <= probe.edge_index <= high:
                    break
                limit = factor
            highest.append(limit)

            error = edge_sample(result) - first if not result.not_found else float("nan")
            print(f"  {separation:3d} {offset:5.2f} {result.peak_index:6d} {result.edge_index:5d} "
                  f"{result.edge_frac:6d} {error:10.4f} {limit:10d}")
    print(f"  tau_e stays on the first path's leading edge up to PF = {min(highest)} in every run")


# ============================================================================
# Main
# ============================================================================

def main():
    print(f"Gaussian pulse, FWHM {PULSE_FWHM} samples; N = {SYMBOLS}; SNR {SNR_DB} dB (pulse peak over noise); "
          f"amplitude {AMPLITUDE:.0f} LSB")
    print(f"NS = {NOISE_START}, NL = {NOISE_LOG2}, W = {SEARCH}, NF = {NOISE_FACTOR} ({NOISE_FACTOR / 256}), "
          f"PF = {PEAK_FACTOR} ({PEAK_FACTOR / 256})")

    spreads = {}
    for code in CODES:
        entries = m_sequence(code.degree, code.feedback)
        spreads[code.name] = single_path(code, entries)
        for ratio in RATIOS_DB:
            two_path(code, entries, ratio)

    print("\nspread of edge position - delay: " + ", ".join(f"{name} {value:.4f}" for name, value in spreads.items()))
    if failures:
        print(f"FAIL: {len(failures)} physical checks failed")
        return 1
    print("PASS: physical cases")
    return 0


if __name__ == "__main__":
    sys.exit(main())
