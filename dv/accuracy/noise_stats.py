#!/usr/bin/env python3
# ============================================================================
# noise_stats.py  Power, histogram and tail checks of the noise source
# ============================================================================
"""Check the noise source statistics from unit simulation dumps.

Each --dump LEVEL=FILE names a file of 2^20 consecutive noise samples nu, one
integer per line, written by the unit testbench with NOISE_LEVEL = LEVEL (hex).
A level may have several dumps, one for each generator seed. For each dump the
delivered power after the DAC rounding is compared with the programmed
sigma^2, and the histogram of nu is tested against the normal distribution.
The worst power error of each level is reported with its estimate spread. The
transform table is also checked on its own, by the exact tail probabilities it
gives. Exits with 1 on any failure or missing input.
"""

import argparse
import math
import re
import sys
from pathlib import Path

import numpy as np
from scipy.special import ndtr
from scipy.stats import chi2, poisson

ROOT = Path(__file__).resolve().parents[2]
TABLE_PATH = ROOT / "dv/model/hce_noise_table.h"

# ----------------------------------------------------------------------------
# Limits
# ----------------------------------------------------------------------------
# verilog_format: off
SAMPLES        = 1 << 20
POWER_LIMIT_DB = 0.1
LEVEL_FLOOR    = 3.0       # smallest accepted level, DAC LSB rms
ALPHA          = 0.001     # significance level of every statistical test
BIN_WIDTH      = 0.1       # sigma
BIN_RANGE      = 5.0       # sigma, inner bins cover -5 to 5
MIN_EXPECTED   = 5.0       # outer bins are merged inwards up to this count
TAIL_POINTS    = (3.0, 4.0, 4.5, 5.0)
EXACT_POINTS   = (1.0, 2.0, 3.0, 4.0, 5.0, 6.0, 7.0, 8.0)
EXACT_LIMIT    = 1e-3      # relative error of the table's tail probability
VARIANCE_LIMIT = 1e-4      # of the table's unit variance
NU_SCALE       = 256       # nu units per DAC LSB
# verilog_format: on

failures = []


def check(condition, message):
    status = "pass" if condition else "FAIL"
    print(f"  {status}  {message}")
    if not condition:
        failures.append(message)


def sigma_of(level):
    mantissa = level & 0xFFFF
    exponent = (level >> 16) & 0xF
    return mantissa * 2.0 ** (exponent - 12)


# ----------------------------------------------------------------------------
# Power at the DAC
# ----------------------------------------------------------------------------
def check_power(nu, sigma):
    """Power error and estimate spread in dB."""
    dac = np.floor_divide(nu + NU_SCALE // 2, NU_SCALE)
    power = float(np.mean(dac.astype(np.float64) ** 2))
    raw = float(np.mean((nu.astype(np.float64) / NU_SCALE) ** 2))
    error_db = 10 * math.log10(power / sigma**2)
    # The estimate of a Gaussian power from N values has a relative standard
    # deviation of sqrt(2 / N), printed to show how much of the error it is.
    spread_db = 10 * math.log10(1 + math.sqrt(2 / len(nu)))
    print(f"  power {power:.6g} LSB^2 at the DAC, {raw:.6g} before rounding, "
          f"programmed {sigma**2:.6g}")
    check(abs(error_db) <= POWER_LIMIT_DB,
          f"power error {error_db:+.4f} dB (estimate spread {spread_db:.4f} dB), "
          f"limit {POWER_LIMIT_DB} dB")
    return error_db, spread_db


# ----------------------------------------------------------------------------
# Histogram against the normal distribution
# ----------------------------------------------------------------------------
def bin_edges(scale):
    """Integer nu edges: bin i holds edges[i] <= nu < edges[i + 1]."""
    count = int(round(2 * BIN_RANGE / BIN_WIDTH))
    inner = [math.ceil((-BIN_RANGE + i * BIN_WIDTH) * scale) for i in range(count + 1)]
    return [-(2**23)] + inner + [2**23]


def merge_tails(edges, expected, observed):
    """Merge outer bins inwards until each expects MIN_EXPECTED values."""
    edges, expected, observed = list(edges), list(expected), list(observed)
    # Pop first and add after, because a[i] += a.pop() reads a[i] before the
    # pop and writes it after, to the bin beyond.
    while expected[0] < MIN_EXPECTED:
        outer_expected, outer_observed = expected.pop(0), observed.pop(0)
        expected[0] += outer_expected
        observed[0] += outer_observed
        del edges[1]
    while expected[-1] < MIN_EXPECTED:
        outer_expected, outer_observed = expected.pop(), observed.pop()
        expected[-1] += outer_expected
        observed[-1] += outer_observed
        del edges[-2]
    return edges, expected, observed


def check_histogram(nu, sigma):
    scale = sigma * NU_SCALE
    edges = bin_edges(scale)
    # nu is an integer rounded from a continuous value, so integer k stands for
    # k - 1/2 to k + 1/2.
    cdf = ndtr((np.array(edges, dtype=np.float64) - 0.5) / scale)
    cdf[0], cdf[-1] = 0.0, 1.0
    expected = np.diff(cdf) * len(nu)
    observed, _ = np.histogram(nu, bins=np.array(edges, dtype=np.float64) - 0.5)
    if observed.sum() != len(nu):
        check(False, "samples outside the 24-bit range")
        return
    edges, expected, observed = merge_tails(edges, expected, observed)
    bins = len(expected)
    statistic = float(np.sum((np.array(observed) - np.array(expected)) ** 2 / np.array(expected)))
    dof = bins - 1
    p_value = float(chi2.sf(statistic, dof))
    low = (edges[1] - 0.5) / scale
    high = (edges[-2] - 0.5) / scale
    print(f"  chi-square {statistic:.1f} with {dof} degrees of freedom over {bins} bins "
          f"({BIN_WIDTH} sigma, outer bins from {low:+.2f} and {high:+.2f} sigma)")
    check(p_value >= ALPHA, f"histogram p-value {p_value:.4f}, significance level {ALPHA}")

    magnitude = np.abs(nu.astype(np.float64))
    for point in TAIL_POINTS:
        count = int(np.sum(magnitude >= math.ceil(point * scale - 0.5)))
        mean = 2 * len(nu) * float(ndtr(-point))
        # Two-sided Poisson test of the count beyond the point
        p_low = float(poisson.cdf(count, mean))
        p_high = float(poisson.sf(count - 1, mean))
        p_value = min(1.0, 2 * min(p_low, p_high))
        check(p_value >= ALPHA, f"{count} beyond {point} sigma, {mean:.1f} expected, "
                                f"p-value {p_value:.4f}")


# ----------------------------------------------------------------------------
# Exact tail probabilities of the transform table
# ----------------------------------------------------------------------------
def read_table():
    text = TABLE_PATH.read_text()
    body = text[text.index("hce_noise_table[HCE_NOISE_ENTRIES][3]"):]
    rows = re.findall(r"\{\s*(-?\d+),\s*(-?\d+),\s*(-?\d+)\}", body)
    table = np.array(rows, dtype=np.int64)
    if table.shape != (512, 3):
        raise ValueError(f"table of shape {table.shape}")
    return table


def check_table():
    """P(|g| >= x) of the bit-exact transform over all 2^63 values of U."""
    table = read_table()
    tt = np.arange(1, 2**16, 2, dtype=np.int64)
    magnitudes = []
    weights = []
    for address, (c0, c1, c2) in enumerate(table):
        octave, segment = divmod(address, 8)
        h = (c2 * tt) >> 16
        r = c1 + h
        g = (c0 + ((r * tt) >> 14)) >> 4
        # Codes of U per segment and position: 2^(44 - L) while the octave has
        # 18 bits below its leading one, else one code for every position whose
        # missing low bits are zero. U = 0 is the single code of octave 63.
        bits = 62 - octave
        if octave == 63:
            count = np.zeros(len(tt))
            if segment == 0:
                count[0] = 1
        elif bits >= 18:
            count = np.full(len(tt), 2.0 ** (bits - 18))
        else:
            step = 2 ** (18 - bits)
            position = segment * 2**15 + (tt >> 1)
            count = (position % step == 0).astype(np.float64)
        magnitudes.append(g)
        weights.append(count)
    magnitudes = np.concatenate(magnitudes)
    weights = np.concatenate(weights) / 2.0**63
    check(abs(weights.sum() - 1.0) < 1e-12, f"table covers all codes ({weights.sum():.15f})")
    variance = float(np.sum(weights * (magnitudes / 2.0**16) ** 2))
    check(abs(variance - 1.0) <= VARIANCE_LIMIT, f"table variance {variance:.7f}")
    order = np.argsort(magnitudes)
    sorted_g = magnitudes[order]
    tail = np.cumsum(weights[order][::-1])[::-1]
    for point in EXACT_POINTS:
        first = np.searchsorted(sorted_g, math.ceil(point * 2**16))
        exact = float(tail[first]) if first < len(tail) else 0.0
        ideal = 2 * float(ndtr(-point))
        error = exact / ideal - 1
        check(abs(error) <= EXACT_LIMIT,
              f"P(|g| >= {point}) {exact:.6e}, normal {ideal:.6e}, relative error {error:+.2e}")
    print(f"  largest magnitude {sorted_g[-1] / 2**16:.3f} sigma, for U = 0")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def parse_dump(text):
    level_text, _, path = text.partition("=")
    if not path:
        raise argparse.ArgumentTypeError(f"expected LEVEL=FILE, got {text}")
    return int(level_text, 16), Path(path)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dump", action="append", type=parse_dump, default=[],
                        metavar="LEVEL=FILE", help="dump of 2^20 samples at a hex level")
    args = parser.parse_args()
    if not args.dump:
        print("noise_stats: no dump given")
        return 1

    print("transform table")
    try:
        check_table()
    except (OSError, ValueError) as error:
        check(False, f"cannot read {TABLE_PATH.name}: {error}")

    worst = {}
    for level, path in args.dump:
        sigma = sigma_of(level)
        print(f"level {level:05X}, sigma {sigma:g} DAC LSB, {path}")
        try:
            nu = np.loadtxt(path, dtype=np.int64)
        except (OSError, ValueError) as error:
            check(False, f"cannot read {path}: {error}")
            continue
        if len(nu) != SAMPLES or sigma < LEVEL_FLOOR:
            check(False, f"{len(nu)} samples at sigma {sigma}, "
                         f"need {SAMPLES} at {LEVEL_FLOOR} or more")
            continue
        error_db, spread_db = check_power(nu, sigma)
        if level not in worst or abs(error_db) > abs(worst[level][0]):
            worst[level] = (error_db, spread_db, path.name)
        check_histogram(nu, sigma)

    print("worst power error of each level")
    for level, (error_db, spread_db, name) in sorted(worst.items()):
        seeds = sum(1 for item, _ in args.dump if item == level)
        print(f"  level {level:05X} (sigma {sigma_of(level):g}): {error_db:+.4f} dB, "
              f"estimate spread {spread_db:.4f} dB, worst of {seeds} dumps ({name})")

    if failures:
        print(f"noise_stats: {len(failures)} checks failed")
        return 1
    print("noise_stats: all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
