#!/usr/bin/env python3
# ============================================================================
# farrow_design_check.py  Bit-exact Farrow accuracy check
# ============================================================================

import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
HEADER = ROOT / "dv/model/hce_farrow_coef.h"
INCLUDE = ROOT / "rtl/include/hce_farrow_coef.vh"

LIMIT_ERROR_DB = -50.0
LIMIT_DELAY_PS = 1.0
SAMPLE_PS = 1e12 / 1.8e9

TONE_COUNT = 121
TONE_LENGTH = 128
NOISE_LENGTH = 4000
NOISE_SEED = 20250
BAND = 0.3
INTEGER_DELAY = 5


# ============================================================================
# Table parsing
# ============================================================================

def parse_header(text):
    constants = {m[1]: int(m[2]) for m in re.finditer(r"#define\s+HCE_FARROW_(\w+)\s+(-?\d+)", text)}
    body = re.search(r"hce_farrow_coef\s*\[[^]]*\]\s*\[[^]]*\]\s*=\s*\{(.*?)\};", text, re.S)[1]
    rows = [[int(v) for v in row.split(",") if v.strip()] for row in re.findall(r"\{([^{}]*)\}", body)]
    return constants, np.array(rows, dtype=np.int64)


def parse_include(text):
    constants = {m[1]: int(m[2]) for m in re.finditer(r"localparam\s+integer\s+FARROW_(\w+)\s*=\s*(-?\d+)\s*;", text)}
    taps = constants["TAPS"]
    order = constants["ORDER"]
    width = constants["COEF_WIDTH"]

    # packed vector lists the last element first
    vector = re.search(r"FARROW_COEF\s*=\s*\{(.*?)\};", text, re.S)[1]
    vector = re.sub(r"//[^\n]*", "", vector)
    words = [int(digits, 16) for size, digits in re.findall(r"(\d+)'h([0-9a-fA-F]+)", vector) if int(size) == width]
    words = [v - (1 << width) if v >> (width - 1) else v for v in reversed(words)]
    return constants, np.array(words, dtype=np.int64).reshape(order + 1, taps)


# ============================================================================
# Bit-exact interpolator
# ============================================================================

class Farrow:
    def __init__(self, constants, table):
        self.taps = constants["TAPS"]
        self.order = constants["ORDER"]
        self.center = self.taps // 2 - 1
        self.shift = constants["COEF_FRAC"] - constants["GUARD_FRAC"]
        self.guard = constants["GUARD_FRAC"]
        self.frac_width = constants["FRAC_WIDTH"]
        self.table = table

    @staticmethod
    def rnd(value, bits):
        return (value + (1 << (bits - 1))) >> bits

    def windows(self, samples, outputs, delay):
        """w[s, i] = x[s - n + H - i], indices taken modulo the stimulus length."""
        index = outputs[:, None] - delay + self.center - np.arange(self.taps)[None, :]
        return samples[index % samples.size]

    def subfilters(self, windows):
        sums = [windows @ self.table[m] for m in range(self.order + 1)]
        return sums, [self.rnd(v, self.shift) for v in sums]

    def horner(self, subs, t):
        """Output, Horner states and products; t broadcasts against the subfilter outputs."""
        t = np.asarray(t, dtype=np.int64)
        state = subs[self.order] + 0 * t
        states = [state]
        products = []
        for m in reversed(range(self.order)):
            product = state * t
            products.append(product)
            state = self.rnd(product, self.frac_width) + subs[m]
            states.append(state)
        return state, states, products


# ============================================================================
# Checks
# ============================================================================

class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def record(self, name, ok, detail):
        print(f"{'PASS' if ok else 'FAIL'}  {name}: {detail}")
        if ok:
            self.passed += 1
        else:
            self.failed += 1


def fraction_grid():
    grid = set(range(0, 1 << 16, 128)) | {1, 32767, 32768, 65535}
    return np.array(sorted(grid), dtype=np.int64)


def check_tables(results, header, include):
    constants, table = header
    vh_constants, from_vector = include
    shared = set(constants) & set(vh_constants)
    agree = all(constants[k] == vh_constants[k] for k in shared) and {"TAPS", "ORDER", "COEF_WIDTH"} <= shared
    agree &= table.shape == from_vector.shape and np.array_equal(table, from_vector)
    results.record("tables", agree, f"C header and Verilog include agree on the table and {len(shared)} sizes")

    taps, order, width = constants["TAPS"], constants["ORDER"], constants["COEF_WIDTH"]
    mirror = table[:, ::-1] * ((-1) ** np.arange(order + 1))[:, None]
    fits = np.all(table >= -(1 << (width - 1))) and np.all(table < (1 << (width - 1)))
    ok = table.shape == (order + 1, taps) and taps % 2 == 0 and np.array_equal(mirror, table) and fits
    results.record("symmetry", ok, f"C[m][W-1-i] = (-1)^m C[m][i], {width}-bit signed")


def worst_windows(farrow, t):
    """Sign windows that drive v, and each Horner state, to both extremes."""
    tau = t / float(1 << farrow.frac_width)
    patterns = [np.broadcast_to(np.sign(farrow.table[m]), (t.size, farrow.taps)) for m in range(farrow.order + 1)]
    for m in range(farrow.order + 1):
        effective = sum(farrow.table[k][None, :] * tau[:, None] ** (k - m) for k in range(m, farrow.order + 1))
        patterns.append(np.sign(effective))
    windows = []
    for sign in patterns:
        windows.append(np.where(sign > 0, 2047, -2048))
        windows.append(np.where(sign > 0, -2048, 2047))
    return np.stack(windows, axis=1).astype(np.int64)


def check_widths(results, farrow, constants):
    t = np.arange(-(1 << 15), 1 << 15, dtype=np.int64)
    windows = worst_windows(farrow, t)
    sums, subs = farrow.subfilters(windows)
    state, states, products = farrow.horner(subs, t[:, None])

    def needed(values):
        values = np.concatenate([np.ravel(v) for v in values])
        high, low = int(values.max()), int(values.min())
        return max(high.bit_length(), (-low - 1).bit_length()) + 1, max(high, -low)

    rows = [
        ("SUM_WIDTH", sums),
        ("B_WIDTH", subs),
        ("H_WIDTH", states),
        ("PRODUCT_WIDTH", products),
        ("OUT_WIDTH", [state]),
    ]
    for name, values in rows:
        bits, peak = needed(values)
        declared = constants[name]
        results.record(f"width {name}", bits <= declared, f"max |value| {peak} needs {bits} bits, declared {declared}")


def check_tones(results, farrow, mu):
    t = mu - (1 << 15)
    freqs = np.linspace(-BAND, BAND, TONE_COUNT)
    amplitude = 2047.0
    outputs = np.arange(TONE_LENGTH) + 64
    span = np.arange(outputs[-1] + farrow.taps + 64)

    error_db = np.zeros((freqs.size, mu.size))
    delay = np.zeros((freqs.size, mu.size))
    for row, freq in enumerate(freqs):
        phase = 0.7 + 2.39996 * row
        wave = amplitude * np.exp(1j * (2 * np.pi * freq * span + phase))
        in_i = np.round(wave.real).astype(np.int64)
        in_q = np.round(wave.imag).astype(np.int64)

        out_i = farrow.horner(farrow.subfilters(farrow.windows(in_i, outputs, INTEGER_DELAY))[1], t[:, None])[0]
        out_q = farrow.horner(farrow.subfilters(farrow.windows(in_q, outputs, INTEGER_DELAY))[1], t[:, None])[0]
        actual = (out_i + 1j * out_q) / float(1 << farrow.guard)

        position = outputs[None, :] - INTEGER_DELAY - mu[:, None] / 65536.0
        ideal = amplitude * np.exp(1j * (2 * np.pi * freq * position + phase))

        error = actual - ideal
        error_db[row] = 10 * np.log10(np.mean(np.abs(error) ** 2, axis=1) / amplitude**2)
        if freq != 0.0:
            ratio = np.sum(actual * np.conj(ideal), axis=1)
            delay[row] = -np.angle(ratio) / (2 * np.pi * freq)

    worst = np.unravel_index(np.argmax(error_db), error_db.shape)
    edge = np.isclose(np.abs(freqs), BAND)
    results.record(
        "tone error",
        error_db.max() <= LIMIT_ERROR_DB,
        f"peak {error_db.max():.2f} dB at f = {freqs[worst[0]]:+.4f} fs, mu = {mu[worst[1]]}"
        f" ({TONE_COUNT} tones x {mu.size} fractions, {error_db[edge].max():.2f} dB at |f| = {BAND} fs)",
    )

    in_band = freqs != 0.0
    rms_ps = float(np.sqrt(np.mean(delay[in_band] ** 2))) * SAMPLE_PS
    peak_ps = float(np.abs(delay[in_band]).max()) * SAMPLE_PS
    results.record(
        "delay error",
        rms_ps <= LIMIT_DELAY_PS,
        f"phase delay RMS {rms_ps:.4f} ps over every tone and fraction, peak {peak_ps:.4f} ps",
    )


def check_noise(results, farrow, mu):
    t = mu - (1 << 15)
    rng = np.random.default_rng(NOISE_SEED)
    bins = np.fft.fftfreq(NOISE_LENGTH)
    in_band = np.abs(bins) <= BAND + 1e-12
    spectrum = np.where(in_band, np.exp(2j * np.pi * rng.random(NOISE_LENGTH)), 0.0)
    clean = np.fft.ifft(spectrum)
    clean *= 2047.0 / max(np.abs(clean.real).max(), np.abs(clean.imag).max())
    spectrum = np.fft.fft(clean)

    in_i = np.round(clean.real).astype(np.int64)
    in_q = np.round(clean.imag).astype(np.int64)
    outputs = np.arange(NOISE_LENGTH)
    windows_i = farrow.windows(in_i, outputs, INTEGER_DELAY)
    windows_q = farrow.windows(in_q, outputs, INTEGER_DELAY)
    out_i = farrow.horner(farrow.subfilters(windows_i)[1], t[:, None])[0]
    out_q = farrow.horner(farrow.subfilters(windows_q)[1], t[:, None])[0]
    actual = (out_i + 1j * out_q) / float(1 << farrow.guard)

    delay = INTEGER_DELAY + mu[:, None] / 65536.0
    ideal = np.fft.ifft(spectrum[None, :] * np.exp(-2j * np.pi * bins[None, :] * delay), axis=1)
    error_db = 10 * np.log10(np.mean(np.abs(actual - ideal) ** 2, axis=1) / np.mean(np.abs(ideal) ** 2, axis=1))
    worst = int(np.argmax(error_db))
    results.record(
        "noise error",
        error_db.max() <= LIMIT_ERROR_DB,
        f"peak {error_db.max():.2f} dB at mu = {mu[worst]} (flat to {BAND} fs, {mu.size} fractions)",
    )

    # mu = 0 passes x[s-n] apart from rounding
    zero = farrow.horner(farrow.subfilters(windows_i)[1], -(1 << 15))[0]
    center = windows_i[:, farrow.center] << farrow.guard
    offset = int(np.abs(zero - center).max())
    results.record("integer fraction", offset <= 2, f"mu = 0 within {offset} of 2^-4 LSB of x[s-n]")


# ============================================================================
# Main
# ============================================================================

def main():
    results = Results()
    try:
        header = parse_header(HEADER.read_text())
        include = parse_include(INCLUDE.read_text())
    except (OSError, TypeError, KeyError, ValueError) as error:
        print(f"FAIL  tables: cannot read the generated files ({error})")
        print("0 passed, 1 failed")
        return 1

    constants, table = header
    check_tables(results, header, include)
    farrow = Farrow(constants, table)
    print(f"W = {farrow.taps}  M = {farrow.order}  CF = {constants['COEF_FRAC']}  CW = {constants['COEF_WIDTH']}")

    mu = fraction_grid()
    check_widths(results, farrow, constants)
    check_tones(results, farrow, mu)
    check_noise(results, farrow, mu)

    print(f"{results.passed} passed, {results.failed} failed")
    return 0 if results.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
