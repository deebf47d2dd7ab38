#!/usr/bin/env python3
# ============================================================================
# cross_check.py  NumPy model against the C model runner
# ============================================================================

import argparse
import dataclasses
import pathlib
import subprocess
import sys

import numpy as np

import cir_numpy as model

ROOT   = pathlib.Path(__file__).resolve().parents[2]
BUILD  = pathlib.Path("build/cir/cross")
RUNNER = pathlib.Path("build/model/hce_cir_model_cli")

FULL_LOW  = -(1 << (model.SAMPLE_BITS - 1))
FULL_HIGH = (1 << (model.SAMPLE_BITS - 1)) - 1
PAIRS_PER_LINE = 256
CIR_REPORT     = 4


@dataclasses.dataclass
class Case:
    name: str
    config: model.Config
    stimulus: object
    seed: int = 1


# ============================================================================
# Stimulus
# ============================================================================

def random_code(rng, length, ternary=True):
    values = [-1, 0, 1] if ternary else [-1, 1]
    return tuple(int(c) for c in rng.choice(values, size=length))


def uniform(low=FULL_LOW, high=FULL_HIGH):
    def make(config, rng):
        size = config.symbols * config.period
        return rng.integers(low, high + 1, size), rng.integers(low, high + 1, size)
    return make


def constant(value_i, value_q):
    def make(config, rng):
        size = config.symbols * config.period
        return np.full(size, value_i), np.full(size, value_q)
    return make


def extremes():
    def make(config, rng):
        size = config.symbols * config.period
        return rng.choice([FULL_LOW, FULL_HIGH], size), rng.choice([FULL_LOW, FULL_HIGH], size)
    return make


def last_symbol(value_i, value_q, last_i, last_q):
    """Constant input whose last symbol differs, to reach an exact sum."""
    def make(config, rng):
        x_i = np.full(config.symbols * config.period, value_i)
        x_q = np.full(config.symbols * config.period, value_q)
        x_i[-config.period:] = last_i
        x_q[-config.period:] = last_q
        return x_i, x_q
    return make


def taps(entries):
    """Single-symbol input that is itself the CIR when K = 1 and c(0) = +1."""
    def make(config, rng):
        x_i = np.zeros(config.period, dtype=np.int64)
        x_q = np.zeros(config.period, dtype=np.int64)
        for tau, value_i, value_q in entries:
            x_i[tau] = value_i
            x_q[tau] = value_q
        return np.tile(x_i, config.symbols), np.tile(x_q, config.symbols)
    return make


def channel(paths, noise_rms, pulse=(0.35, 1.0, 0.6, 0.2)):
    """Periodic preamble through integer-delay paths, plus Gaussian noise."""
    def make(config, rng):
        period = config.period
        symbol = np.zeros(period, dtype=complex)
        for delay, gain in paths:
            for i, c in enumerate(config.code):
                for offset, weight in enumerate(pulse):
                    symbol[(i * config.pulse_spacing + delay + offset) % period] += c * gain * weight
        size = config.symbols * period
        signal = np.tile(symbol, config.symbols)
        signal += noise_rms * (rng.standard_normal(size) + 1j * rng.standard_normal(size))
        x_i = np.clip(np.round(signal.real), FULL_LOW, FULL_HIGH).astype(np.int64)
        x_q = np.clip(np.round(signal.imag), FULL_LOW, FULL_HIGH).astype(np.int64)
        return x_i, x_q
    return make


# ============================================================================
# Cases
# ============================================================================

def config(code, spacing, symbols, noise_start=0, noise_log2=2, search=4,
           noise_factor=768, peak_factor=64, t0=96):
    return model.Config(tuple(code), spacing, symbols, noise_start, noise_log2, search,
                        noise_factor, peak_factor, t0)


def directed_cases():
    rng = np.random.default_rng(7)
    code16 = random_code(rng, 16)
    code32 = random_code(rng, 32)
    code64 = random_code(rng, 64)
    code127 = random_code(rng, 127)
    code127_binary = random_code(rng, 127, ternary=False)
    ones16 = (1,) * 16
    paths = [(5, 300 + 0j), (9, 700 + 500j), (30, -200j)]
    cases = [
        # short symbol, both codes signs
        Case("k1_s16_n1_uniform", config([1], 16, 1), uniform(), 1),
        Case("k1_s16_n1_minus", config([-1], 16, 1, search=20), uniform(), 2),
        Case("k16_s1_n1_uniform", config(code16, 1, 1), uniform(), 3),
        Case("k16_s1_n1_channel", config(code16, 1, 1, search=8), channel(paths, 20.0), 4),

        # full scale at N = 4096, both signs
        Case("k16_s1_n4096_pos_full", config(ones16, 1, 4096, search=32, noise_factor=256), constant(FULL_HIGH, FULL_HIGH)),
        Case("k16_s1_n4096_neg_full", config(ones16, 1, 4096, search=32, noise_factor=256), constant(FULL_LOW, FULL_LOW)),
        Case("k1_s16_n4096_mixed_full", config([1], 16, 4096, search=3), constant(FULL_HIGH, FULL_LOW)),
        Case("k1_s16_n4096_neg_code", config([-1], 16, 4096), constant(FULL_LOW, FULL_LOW)),
        Case("k16_s1_n4096_extremes", config(code16, 1, 4096, search=32), extremes(), 5),
        Case("k4_s4_n4096_uniform", config([1, -1, 1, 1], 4, 4096, noise_log2=6), uniform(), 6),
        Case("k4_s4_n4096_channel", config([1, -1, 1, 1], 4, 4096, noise_start=40, noise_log2=4, search=16),
             channel([(3, 1.0 + 0.5j), (7, 2.0)], 600.0), 7),

        # all-zero input and code
        Case("k16_s1_n1_zero", config(code16, 1, 1), constant(0, 0)),
        Case("k16_s1_n4096_zero", config(code16, 1, 4096), constant(0, 0)),
        Case("k32_s16_n2_zero", config(code32, 16, 2, search=1023), constant(0, 0)),
        Case("k16_s1_zero_code", config((0,) * 16, 1, 3), uniform(), 8),

        # NOT_FOUND and EDGE_AT_START
        Case("not_found_noise_factor", config(code16, 1, 2, noise_log2=6, noise_factor=65535), uniform(), 9),
        Case("edge_at_start_zero_threshold", config(code16, 1, 2, noise_factor=0, peak_factor=0), uniform(), 10),
        Case("edge_at_start_plateau",
             config([1], 16, 1, search=1, noise_factor=0, peak_factor=128),
             taps([(29, 90, 0), (30, 90, 0), (31, 100, 0), (32, 90, 0)])),

        # peak ties, lowest index wins
        Case("tie_three_taps", config([1], 16, 1, noise_start=50, noise_log2=3, search=10, peak_factor=32),
             taps([(10, 1, 1), (18, 2, 1), (20, 3, 4), (40, 5, 0), (50, 0, -5), (61, -4, 3)])),
        Case("tie_first_and_last", config([1], 16, 1, search=5, noise_factor=0, peak_factor=128),
             taps([(0, 0, 7), (1, 2, 2), (60, 1, 1), (61, 3, 3), (62, 4, 4), (63, -7, 0)])),
        Case("tie_all_taps", config([1], 16, 7, noise_log2=6, search=32, noise_factor=256), constant(-3, 4)),

        # edge at tap 0 with a fraction, so e wraps to the end of the symbol
        Case("edge_wraps_to_end", config([1], 16, 1, noise_start=20, noise_log2=4, search=6, noise_factor=256),
             taps([(61, 1, 0), (62, 2, 1), (63, 3, 0), (0, 20, 5), (1, 30, 0), (2, 40, 0), (3, 10, 0)])),
        Case("edge_threshold_equal", config([1], 16, 1, noise_start=20, noise_log2=4, search=8, noise_factor=0,
                                            peak_factor=128),
             taps([(40, 1, 1), (41, 5, 5), (42, 10, 0), (43, 6, 8), (44, 3, 0)])),
        Case("edge_before_just_below", config([1], 16, 1, noise_start=20, noise_log2=4, search=8, noise_factor=0,
                                              peak_factor=128),
             taps([(40, 7, 0), (41, 300, 0), (42, 310, 0)])),
        Case("edge_before_equal", config([1], 16, 1, noise_start=20, noise_log2=4, search=1, noise_factor=0,
                                         peak_factor=128),
             taps([(40, 5, 5), (41, 5, 5), (42, 10, 0)])),

        # scale at its limits and the widest powers
        Case("scale_zero_at_limit", config([1], 16, 64, noise_log2=6, noise_factor=65535), constant(FULL_LOW, FULL_LOW)),
        Case("scale_one", config([1], 16, 65, search=2), constant(FULL_HIGH, 0)),
        Case("scale_one_at_limit", config([1], 16, 65, search=2, noise_factor=256),
             last_symbol(FULL_HIGH, FULL_LOW, 64, 0)),
        Case("scale_zero_minus_one", config([1], 16, 1, search=2, noise_factor=256), constant(-1, -1)),
        Case("scale_zero_small", config(code16, 1, 1), uniform(-40, 40), 11),
        Case("k127_s1_n4096_neg_full", config((1,) * 127, 1, 4096, search=100), constant(FULL_LOW, FULL_LOW)),
        Case("k127_s1_n4096_pos_full", config((-1,) * 127, 1, 4096, search=100), constant(FULL_HIGH, FULL_LOW)),

        # long symbols and wrapping windows
        Case("k32_s16_n1_channel", config(code32, 16, 1, noise_start=1500, noise_log2=8, search=64),
             channel(paths, 30.0), 12),
        Case("k64_s8_n4_channel_wraps", config(code64, 8, 4, noise_start=1500, noise_log2=10, search=1023),
             channel([(2, 400 + 0j), (6, 900j)], 50.0), 13),
        Case("k64_s8_n1_uniform_max_window", config(code64, 8, 1, noise_start=2047, noise_log2=10, search=1023),
             uniform(), 14),
        Case("k32_s16_n16_search_wraps", config(code32, 16, 16, noise_start=1000, noise_log2=9, search=40),
             channel([(0, 150 + 80j), (2047, 60 + 0j), (5, -300j)], 40.0), 15),
        Case("k64_s8_n2_noise_one_tap", config(code64, 8, 2, noise_start=2047, noise_log2=0, search=10),
             channel(paths, 30.0), 16),
        Case("p64_noise_full_wraps", config([1, 1, -1, 1], 4, 3, noise_start=17, noise_log2=6, search=32),
             channel([(60, 500 + 0j)], 100.0), 17),

        # K = 127 codes
        Case("k127_s1_n1_uniform", config(code127, 1, 1, search=200), uniform(), 18),
        Case("k127_s1_n32_search_wraps", config(code127_binary, 1, 32, noise_start=200, noise_log2=7, search=30),
             channel([(1, 60 + 0j), (4, 120j)], 200.0), 19),
        Case("k127_s2_n8_channel", config(code127, 2, 8, noise_start=500, noise_log2=8, search=20),
             channel(paths, 100.0), 20),
        Case("k127_s4_n2_channel", config(code127_binary, 4, 2, noise_start=1000, noise_log2=10, search=1016),
             channel(paths, 80.0), 21),

        # other spacings and factors
        Case("k2_s8_n16_channel", config([1, -1], 8, 16, noise_start=32, noise_log2=4, search=16),
             channel([(4, 200 + 0j), (8, 500 + 500j)], 150.0), 22),
        Case("k13_s5_max_search", config(random_code(rng, 13), 5, 3, noise_start=200, noise_log2=5, search=130),
             channel(paths, 60.0), 23),
        Case("k31_s8_binary", config(random_code(rng, 31, ternary=False), 8, 4, noise_start=600, noise_log2=8,
                                     search=24),
             channel(paths, 60.0), 24),
        Case("factors_at_max", config(code16, 1, 8, noise_start=40, noise_log2=4, search=8, noise_factor=65535,
                                      peak_factor=255),
             channel([(3, 400 + 0j)], 1.0), 25),
        Case("peak_factor_max", config(code32, 16, 1, noise_start=1000, noise_log2=8, search=16, noise_factor=0,
                                       peak_factor=255),
             channel(paths, 30.0), 26),
        Case("search_one", config(code32, 16, 1, noise_start=1000, noise_log2=8, search=1),
             channel(paths, 30.0), 27),

        # start times that carry into the upper words
        Case("t0_word_carry", config(code16, 1, 2, search=8, t0=(1 << 32) - 4), channel(paths, 20.0), 28),
        Case("t0_large", config(code16, 1, 2, search=8, t0=(1 << 63) + 4), channel(paths, 20.0), 29),
        Case("t0_last", config(code16, 1, 2, search=8, t0=(1 << 64) - 4), channel(paths, 20.0), 30),
    ]
    return cases


def random_cases(count, seed):
    rng = np.random.default_rng(seed)
    cases = []
    while len(cases) < count:
        length = int(rng.integers(1, model.CODE_MAX + 1))
        spacing = int(rng.integers(1, model.SPACING_MAX + 1))
        period = 4 * length * spacing
        if not model.PERIOD_MIN <= period <= model.PERIOD_MAX:
            continue
        symbols = int(rng.choice([1, 2, 3, 8, 33, 100]))
        noise_log2 = int(rng.integers(0, min(10, period.bit_length() - 1) + 1))
        search = int(rng.integers(1, min(model.SEARCH_MAX, period // 2) + 1))
        paths = [(int(rng.integers(0, period)), complex(*rng.normal(0, 300, 2)))
                 for _ in range(int(rng.integers(1, 4)))]
        cfg = config(random_code(rng, length), spacing, symbols, int(rng.integers(0, period)), noise_log2, search,
                     int(rng.integers(0, 2000)), int(rng.integers(0, 256)),
                     4 * int(rng.integers(24, 1 << 40)))
        cases.append(Case(f"random_{len(cases):02d}", cfg, channel(paths, float(rng.uniform(1, 400))),
                          int(rng.integers(1 << 30))))
    return cases


def refused_cases():
    """Starts that the parameter check must refuse with CONFIG."""
    valid = dict(spacing=16, symbols=1, noise_start=0, noise_log2=2, search=4)
    return [
        Case("refuse_period_short", config([1], 8, 1), None),
        Case("refuse_period_long", config((1,) * 33, 16, 1), None),
        Case("refuse_code_empty", config([], 16, 1), None),
        Case("refuse_spacing_17", config([1] * 4, 17, 1), None),
        Case("refuse_symbols_zero", config([1], 16, 0), None),
        Case("refuse_symbols_4097", config([1], 16, 4097), None),
        Case("refuse_noise_start", config([1], **{**valid, "noise_start": 64}), None),
        Case("refuse_noise_length", config([1], **{**valid, "noise_log2": 7}), None),
        Case("refuse_noise_log2_11", config((1,) * 32, 16, 1, noise_log2=11), None),
        Case("refuse_search_zero", config([1], **{**valid, "search": 0}), None),
        Case("refuse_search_half", config([1], **{**valid, "search": 33}), None),
    ]


# ============================================================================
# C model runner
# ============================================================================

def write_run(path, case, x_i, x_q):
    c = case.config
    lines = [f"K {c.length}", f"S {c.spacing}", f"N {c.symbols}", f"NS {c.noise_start}",
             f"NL {c.noise_log2}", f"W {c.search}", f"NF {c.noise_factor}", f"PF {c.peak_factor}",
             f"t0 {c.t0}"]
    if c.code:
        lines.append("code " + " ".join(str(v) for v in c.code))
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")
        if x_i is not None:
            pairs = np.column_stack((x_i, x_q)).ravel()
            for start in range(0, pairs.size, 2 * PAIRS_PER_LINE):
                out.write("x " + " ".join(map(str, pairs[start:start + 2 * PAIRS_PER_LINE].tolist())) + "\n")


def parse_output(text):
    seen = {"reg": {}, "result": {}, "h": {}}
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key == "start" and len(words) == 3:
            seen["start"] = (int(words[1]), int(words[2], 0))
        elif key == "run" and len(words) == 4:
            seen["run"] = tuple(int(w) for w in words[1:])
        elif key == "state" and len(words) == 2:
            seen["state"] = int(words[1], 0)
        elif key == "reg" and len(words) == 3:
            seen["reg"][words[1]] = int(words[2], 0)
        elif key == "result" and len(words) == 3:
            seen["result"][words[1]] = int(words[2], 0)
        elif key == "h" and len(words) == 4:
            seen["h"][int(words[1])] = (int(words[2]), int(words[3]))
        else:
            raise ValueError(f"unparsed runner line: {line}")
    return seen


# ============================================================================
# Comparison
# ============================================================================

def compare(case, seen, expected):
    """List of (field, expected, seen) for every difference."""
    differences = []

    def check(field, want, got):
        if want != got:
            differences.append((field, want, got))

    start_expected = (2, 0x04) if expected is None else (0, 0x00)
    check("start", start_expected, seen.get("start"))
    if expected is None:
        for key in ("run", "state"):
            check(key, None, seen.get(key))
        check("results", 0, len(seen["reg"]) + len(seen["result"]) + len(seen["h"]))
        return differences

    result, h_i, h_q = expected
    c = case.config
    check("run", (c.t0, *model.timing(c)), seen.get("run"))
    check("state", 0x105, seen.get("state"))

    expected_regs = model.registers(result)
    for name, value in expected_regs.items():
        check(f"reg {name}", value, seen["reg"].get(name))
    for name in sorted(set(seen["reg"]) - set(expected_regs)):
        check(f"reg {name}", None, seen["reg"][name])
    for name, value in result.items():
        check(f"result {name}", value, seen["result"].get(name))
    for name in sorted(set(seen["result"]) - {name for name, _ in result.items()}):
        check(f"result {name}", None, seen["result"][name])

    cir_differences = []
    for tau in range(c.period):
        want = (int(h_i[tau]), int(h_q[tau]))
        if seen["h"].get(tau) != want:
            cir_differences.append((f"h {tau}", want, seen["h"].get(tau)))
    extra = sorted(set(seen["h"]) - set(range(c.period)))
    cir_differences += [(f"h {tau}", None, seen["h"][tau]) for tau in extra]
    differences += cir_differences[:CIR_REPORT]
    if len(cir_differences) > CIR_REPORT:
        differences.append(("h", f"{len(cir_differences)} entries differ", "more not listed"))
    return differences


# ============================================================================
# Coverage of the case list
# ============================================================================

CORNERS = [
    "P = 64", "P = 2048", "K = 1", "K = 127", "S = 1", "S = 16", "N = 1", "N = 4096",
    "N = 4096 at positive full scale", "N = 4096 at negative full scale", "all-zero input",
    "NOT_FOUND with zero peak", "NOT_FOUND with T above peak", "EDGE_AT_START", "noise window wraps",
    "search window wraps", "peak tie", "s = 0", "s >= 10", "edge at tap 0 with g > 0",
    "g = 0 without EDGE_AT_START", "timestamp carries into TS_HI", "start refused",
]


def corners(case, x_i, x_q, expected):
    c = case.config
    if expected is None:
        return {"start refused"}
    result, h_i, h_q = expected
    power = model.power_of(h_i, h_q, result.scale)
    hit = {f"P = {c.period}", f"K = {c.length}", f"S = {c.spacing}", f"N = {c.symbols}"}
    if c.symbols == model.SYMBOLS_MAX and np.all(x_i == FULL_HIGH):
        hit.add("N = 4096 at positive full scale")
    if c.symbols == model.SYMBOLS_MAX and np.all(x_i == FULL_LOW):
        hit.add("N = 4096 at negative full scale")
    if not np.any(x_i) and not np.any(x_q):
        hit.add("all-zero input")
    if result.not_found:
        hit.add("NOT_FOUND with zero peak" if result.peak_power == 0 else "NOT_FOUND with T above peak")
    if result.edge_at_start:
        hit.add("EDGE_AT_START")
    if c.noise_start + (1 << c.noise_log2) > c.period:
        hit.add("noise window wraps")
    if not result.not_found and result.peak_index < c.search:
        hit.add("search window wraps")
    if np.count_nonzero(power == result.peak_power) > 1 and result.peak_power:
        hit.add("peak tie")
    if result.scale == 0:
        hit.add("s = 0")
    if result.scale >= 10:
        hit.add("s >= 10")
    if not result.not_found and result.edge_index == 0 and result.edge_frac:
        hit.add("edge at tap 0 with g > 0")
    if not result.not_found and not result.edge_at_start and result.edge_frac == 0:
        hit.add("g = 0 without EDGE_AT_START")
    if not result.not_found and (result.ts_int >> 32) != (result.t0 >> 32):
        hit.add("timestamp carries into TS_HI")
    return hit


def describe(case):
    c = case.config
    return (f"K={c.length} S={c.spacing} P={c.period} N={c.symbols} NS={c.noise_start} NL={c.noise_log2} "
            f"W={c.search} NF={c.noise_factor} PF={c.peak_factor} t0={c.t0} seed={case.seed}")


def run_case(case, runner, folder):
    rng = np.random.default_rng(case.seed)
    refused = bool(model.config_errors(case.config))
    x_i = x_q = None
    expected = None
    if not refused:
        x_i, x_q = case.stimulus(case.config, rng)
        expected = model.run(case.config, x_i, x_q)

    hit = corners(case, x_i, x_q, expected)
    path = folder / f"{case.name}.run"
    write_run(path, case, x_i, x_q)
    process = subprocess.run([str(runner), str(path)], capture_output=True, text=True)
    if process.returncode != 0:
        return [("exit status", 0, f"{process.returncode}: {process.stderr.strip()[:200]}")], path, hit
    differences = compare(case, parse_output(process.stdout), expected)
    if not differences:
        path.unlink()
    return differences, path, hit


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runner", default=str(RUNNER))
    parser.add_argument("--random", type=int, default=40, help="random configurations added")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", help="run the cases whose name contains this")
    args = parser.parse_args()

    runner = ROOT / args.runner
    if not runner.is_file():
        print(f"FAIL: runner {runner} not built")
        return 1
    folder = ROOT / BUILD
    folder.mkdir(parents=True, exist_ok=True)

    cases = directed_cases() + random_cases(args.random, args.seed) + refused_cases()
    if args.only:
        cases = [case for case in cases if args.only in case.name]
    if not cases:
        print("FAIL: no case selected")
        return 1

    failed = 0
    covered = set()
    for case in cases:
        try:
            differences, path, hit = run_case(case, runner, folder)
            covered |= hit
        except Exception as error:
            differences, path = [("script", "no error", f"{type(error).__name__}: {error}")], None
        if differences:
            failed += 1
            print(f"MISMATCH {case.name}: {describe(case)}")
            for field, want, got in differences:
                print(f"  {field:24s} model {want}  C model {got}")
            if path:
                print(f"  run file kept: {path.relative_to(ROOT)}")
        else:
            print(f"ok       {case.name}")

    print(f"{len(cases)} configurations, {len(cases) - failed} matched, {failed} mismatched")
    missed = [corner for corner in CORNERS if corner not in covered]
    if missed and not args.only:
        print("FAIL: corners not reached: " + ", ".join(missed))
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
