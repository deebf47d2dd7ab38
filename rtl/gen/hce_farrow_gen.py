#!/usr/bin/env python3
# ============================================================================
# hce_farrow_gen.py  Farrow coefficient table generator
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np
import scipy.linalg

# ============================================================================
# Design parameters
# ============================================================================

TAPS = 10
ORDER = 4
CENTER = TAPS // 2 - 1
# Pairs kept per order, counted out from the center. Dropping the outer pairs
# of orders 3 and 4 costs 0.6 dB. The integer-point rows then force the outer
# pairs of order 1 to zero, so they are dropped as well.
PAIRS = (5, 3, 5, 3, 3)

BAND = 0.3
COEF_FRAC = 16
GUARD_FRAC = 4
FRAC_WIDTH = 16
SAMPLE_WIDTH = 12
OUT_WIDTH = 18
MAX_COEF_WIDTH = 20

DESIGN_FREQS = 61
DESIGN_TAUS = 51
LAWSON_STEPS = 400

SAMPLE_RATE = 1.8e9
LIMIT_ERROR_DB = -50.0
LIMIT_DELAY_PS = 1.0

ROOT = pathlib.Path(__file__).resolve().parents[2]
VH_PATH = "rtl/include/hce_farrow_coef.vh"
H_PATH = "dv/model/hce_farrow_coef.h"


# ============================================================================
# Minimax design
# ============================================================================

def design_basis(omega, tau, parity):
    """Columns of the even (cosine) or odd (sine) response per kept pair."""
    columns = []
    labels = []
    for order in range(parity, ORDER + 1, 2):
        for pair in range(PAIRS[order]):
            offset = pair + 0.5
            wave = np.cos(omega * offset) if parity == 0 else np.sin(omega * offset)
            columns.append(2.0 * tau**order * wave)
            labels.append((order, pair))
    return np.array(columns).T, labels


def integer_point_rows(labels):
    """Rows forcing h(-1/2) to pass w[CENTER] and reject every other sample.

    With mu = 0 the tap then passes x[s-n] through, and a delay ramp stays
    continuous where its integer part steps.
    """
    rows = []
    targets = []
    for pair in range(TAPS // 2):
        row = np.array([0.5**order if p == pair else 0.0 for order, p in labels])
        if row.any():
            rows.append(row)
            targets.append(0.5 if pair == 0 else 0.0)
    return np.array(rows), np.array(targets)


def design_pairs():
    """Complex minimax over band and fraction by Lawson reweighting.

    Returns pair[order][p], the coefficient of w[CENTER - p]; the mirrored
    sample w[CENTER + 1 + p] takes (-1)**order times it.
    """
    freq = np.linspace(0.0, BAND, DESIGN_FREQS)
    tau = np.linspace(0.0, 0.5, DESIGN_TAUS)
    omega, tau = [a.ravel() for a in np.meshgrid(2 * np.pi * freq, tau, indexing="ij")]

    # even part fits cos(omega tau), odd part fits -sin(omega tau)
    systems = []
    for parity, desired in ((0, np.cos(omega * tau)), (1, -np.sin(omega * tau))):
        basis, labels = design_basis(omega, tau, parity)
        rows, targets = integer_point_rows(labels)
        if parity == 1:
            targets = -targets
        systems.append((basis, desired, rows, targets, labels))

    weight = np.full(omega.size, 1.0 / omega.size)
    for _ in range(LAWSON_STEPS):
        solutions = []
        residual = np.zeros(omega.size)
        for basis, desired, rows, targets, _labels in systems:
            root = np.sqrt(weight)[:, None]
            normal = (basis * root).T @ (basis * root)
            count = rows.shape[0]
            kkt = np.block([[normal, rows.T], [rows, np.zeros((count, count))]])
            rhs = np.concatenate([(basis * weight[:, None]).T @ desired, targets])
            solution = scipy.linalg.solve(kkt, rhs, assume_a="sym")[: basis.shape[1]]
            solutions.append(solution)
            residual += (basis @ solution - desired) ** 2
        weight = weight * np.sqrt(residual)
        weight /= weight.sum()

    pair = np.zeros((ORDER + 1, TAPS // 2))
    for (_basis, _desired, _rows, _targets, labels), solution in zip(systems, solutions):
        for (order, p), value in zip(labels, solution):
            pair[order, p] = value
    return pair


# ============================================================================
# Quantization
# ============================================================================

def quantize(pair):
    scale = 1 << COEF_FRAC
    fixed = np.floor(pair * scale + 0.5).astype(np.int64)

    # Re-impose the integer-point rows on the highest kept order of every pair
    # after rounding, so h(-1/2) stays an exact unit impulse in integers.
    for pair_index in range(TAPS // 2):
        for parity in (0, 1):
            orders = [m for m in range(parity, ORDER + 1, 2) if pair_index < PAIRS[m]]
            if not orders:
                continue
            top = orders[-1]
            target = (scale // 2 if pair_index == 0 else 0) * (1 if parity == 0 else -1)
            lower = sum(int(fixed[m, pair_index]) << (top - m) for m in orders[:-1])
            fixed[top, pair_index] = (target << top) - lower

    table = np.zeros((ORDER + 1, TAPS), dtype=np.int64)
    for order in range(ORDER + 1):
        for p in range(TAPS // 2):
            table[order, CENTER - p] = fixed[order, p]
            table[order, CENTER + 1 + p] = (-1) ** order * fixed[order, p]
    return table


def check_table(table):
    for order in range(ORDER + 1):
        for index in range(TAPS):
            mirror = table[order, TAPS - 1 - index]
            assert mirror == (-1) ** order * table[order, index], "symmetry"
        for p in range(PAIRS[order], TAPS // 2):
            assert table[order, CENTER - p] == 0, "pruned pair"

    # sum_m C[m][i] (-1/2)^m == 2^CF delta(i - CENTER), scaled by 2^ORDER
    impulse = sum(table[m].astype(object) * (-2) ** (ORDER - m) for m in range(ORDER + 1))
    expected = [(1 << (COEF_FRAC + ORDER)) * (-1) ** ORDER if i == CENTER else 0 for i in range(TAPS)]
    assert list(impulse) == expected, "integer point"

    width = signed_width(int(np.abs(table).max()))
    assert width <= MAX_COEF_WIDTH, "coefficient width"
    return width


# ============================================================================
# Accuracy analysis
# ============================================================================

def all_fractions():
    return np.arange(-(1 << (FRAC_WIDTH - 1)), 1 << (FRAC_WIDTH - 1), dtype=np.int64)


def impulse_responses(table, t):
    """h[fraction, i] in real units for centered fraction codes t."""
    tau = t / float(1 << FRAC_WIDTH)
    powers = tau[:, None] ** np.arange(ORDER + 1)[None, :]
    return powers @ (table / float(1 << COEF_FRAC))


def response_error(table, freq, t):
    """Complex error against exp(-j omega (1/2 + tau)), shape [fraction, freq]."""
    omega = 2 * np.pi * freq
    taps = impulse_responses(table, t)
    phasor = np.exp(1j * np.outer(CENTER - np.arange(TAPS), omega))
    tau = t / float(1 << FRAC_WIDTH)
    ideal = np.exp(-1j * np.outer(0.5 + tau, omega))
    return taps @ phasor - ideal, taps @ phasor, ideal


def analyze(table):
    freq = np.linspace(0.0, BAND, 601)
    t = np.append(np.arange(-(1 << 15), 1 << 15, 64), (1 << 15) - 1)
    error, actual, ideal = response_error(table, freq, t)
    magnitude = np.abs(error)

    worst = np.unravel_index(np.argmax(magnitude), magnitude.shape)

    # phase delay error over (0, BAND]
    omega = 2 * np.pi * freq[1:]
    delay = -np.angle(actual[:, 1:] / ideal[:, 1:]) / omega[None, :]
    sample_ps = 1e12 / SAMPLE_RATE

    return {
        "freq": freq,
        "t": t,
        "peak_by_fraction": magnitude.max(axis=1),
        "peak_freq_by_fraction": freq[np.argmax(magnitude, axis=1)],
        "delay_by_fraction": np.sqrt(np.mean(delay**2, axis=1)) * sample_ps,
        "worst_db": decibels(magnitude[worst]),
        "worst_freq": freq[worst[1]],
        "worst_mu": int(t[worst[0]]) + (1 << 15),
        "delay_rms_ps": float(np.sqrt(np.mean(delay**2))) * sample_ps,
        "delay_peak_ps": float(np.abs(delay).max()) * sample_ps,
    }


# ============================================================================
# Fixed-point bounds
# ============================================================================

def signed_width(high, low=None):
    """Bits of a two's complement value in [low, high], low = -high by default."""
    low = -high if low is None else low
    return max(int(high).bit_length(), int(-low - 1).bit_length()) + 1


def decibels(value):
    with np.errstate(divide="ignore"):
        return 20 * np.log10(value)


def fixed_point_bounds(table):
    shift = COEF_FRAC - GUARD_FRAC
    full_scale = 1 << (SAMPLE_WIDTH - 1)
    t_max = 1 << (FRAC_WIDTH - 1)

    # subfilter sums, exact over every 12-bit window
    sums = [full_scale * int(np.abs(table[m]).sum()) for m in range(ORDER + 1)]
    subs = [(v + (1 << (shift - 1))) >> shift for v in sums]

    # Horner states from the exact polynomial plus the rounding it can gather:
    # each u rounding and each product rounding is within 1/2 and is scaled by
    # |tau|^k <= 2^-k, so the total stays below 2 output units.
    t = all_fractions()
    tau = t / float(1 << FRAC_WIDTH)
    horner = [0] * (ORDER + 1)
    for m in reversed(range(ORDER + 1)):
        effective = sum(table[k][None, :] * tau[:, None] ** (k - m) for k in range(m, ORDER + 1))
        gain = np.abs(effective).sum(axis=1).max() / (1 << shift)
        horner[m] = int(np.ceil(full_scale * gain * (1 + 1e-12))) + 2
    horner[ORDER] = min(horner[ORDER], subs[ORDER])
    products = [horner[m + 1] * t_max for m in range(ORDER)]
    rounded = [(p + (1 << (FRAC_WIDTH - 1))) >> FRAC_WIDTH for p in products]

    preadd = 2 * full_scale
    terms = [int(np.abs(table[m]).max()) * preadd for m in range(ORDER + 1)]
    widths = {
        "preadd": signed_width(preadd - 1, -preadd),
        "term": signed_width(max(terms)),
        "sum": signed_width(max(sums)),
        "b": signed_width(max(subs)),
        "h": signed_width(max(horner)),
        "product": signed_width(max(products)),
        "out": signed_width(horner[0]),
    }
    assert widths["out"] <= OUT_WIDTH, "output width"
    return {
        "sums": sums,
        "subs": subs,
        "horner": horner,
        "products": products,
        "rounded": rounded,
        "widths": widths,
    }


# ============================================================================
# Output files
# ============================================================================

GENERATED = "Generated by rtl/gen/hce_farrow_gen.py. Do not edit by hand."


def render_verilog(table, coef_width, bounds):
    widths = bounds["widths"]
    params = [
        ("FARROW_TAPS", TAPS, "window length W"),
        ("FARROW_ORDER", ORDER, "polynomial order M"),
        ("FARROW_CENTER", CENTER, "window index of x[s-n]"),
        ("FARROW_COEF_WIDTH", coef_width, ""),
        ("FARROW_COEF_FRAC", COEF_FRAC, ""),
        ("FARROW_GUARD_FRAC", GUARD_FRAC, ""),
        ("FARROW_SUB_SHIFT", COEF_FRAC - GUARD_FRAC, "v to b rounding shift"),
        ("FARROW_SAMPLE_WIDTH", SAMPLE_WIDTH, ""),
        ("FARROW_FRAC_WIDTH", FRAC_WIDTH, ""),
        ("FARROW_FRAC_OFFSET", 1 << (FRAC_WIDTH - 1), "u = mu - offset"),
        ("FARROW_PREADD_WIDTH", widths["preadd"], "w[i] +/- w[W-1-i]"),
        ("FARROW_TERM_WIDTH", widths["term"], "coefficient times pre-add"),
        ("FARROW_SUM_WIDTH", widths["sum"], "subfilter sum v"),
        ("FARROW_B_WIDTH", widths["b"], "rounded subfilter b"),
        ("FARROW_H_WIDTH", widths["h"], "Horner state h"),
        ("FARROW_PRODUCT_WIDTH", widths["product"], "h times u"),
        ("FARROW_OUT_WIDTH", OUT_WIDTH, "y in 2^-4 input LSB"),
    ]
    name_width = max(len(p[0]) for p in params)
    lines = [
        "// ============================================================================",
        "// hce_farrow_coef.vh  Farrow interpolator coefficient table",
        "// ============================================================================",
        f"// {GENERATED}",
        "",
        "// Included at module scope. It has no include guard because every module",
        "// that includes it needs its own copy of the localparams.",
        "",
        "// ============================================================================",
        "// Sizes",
        "// ============================================================================",
        "",
        "// Most includers use only a few of these sizes.",
        "// verilator lint_off UNUSEDPARAM",
    ]
    for name, value, note in params:
        text = f"localparam integer {name.ljust(name_width)} = {value:>5};"
        lines.append(f"{text}  // {note}" if note else text)

    lines += [
        "",
        "// ============================================================================",
        "// Coefficients C[order][index], symmetric as C[m][W-1-i] = (-1)^m C[m][i]",
        "// ============================================================================",
        "",
        "// element (order, index) at [(order * FARROW_TAPS + index) * FARROW_COEF_WIDTH +: FARROW_COEF_WIDTH]",
    ]
    mask = (1 << coef_width) - 1
    digits = (coef_width + 3) // 4
    flat = [int(v) & mask for v in table.ravel()]
    lines.append("localparam [(FARROW_ORDER+1)*FARROW_TAPS*FARROW_COEF_WIDTH-1:0] FARROW_COEF = {")
    for order in reversed(range(ORDER + 1)):
        chunk = [f"{coef_width}'h{flat[order * TAPS + i]:0{digits}x}" for i in reversed(range(TAPS))]
        tail = "," if order > 0 else ""
        lines.append(f"  {', '.join(chunk)}{tail}  // order {order}, index {TAPS - 1} down to 0")
    lines += [
        "};",
        "// verilator lint_on UNUSEDPARAM",
        "",
    ]
    return "\n".join(lines)


def render_header(table, coef_width, bounds):
    widths = bounds["widths"]
    defines = [
        ("HCE_FARROW_TAPS", TAPS),
        ("HCE_FARROW_ORDER", ORDER),
        ("HCE_FARROW_CENTER", CENTER),
        ("HCE_FARROW_COEF_WIDTH", coef_width),
        ("HCE_FARROW_COEF_FRAC", COEF_FRAC),
        ("HCE_FARROW_GUARD_FRAC", GUARD_FRAC),
        ("HCE_FARROW_SAMPLE_WIDTH", SAMPLE_WIDTH),
        ("HCE_FARROW_FRAC_WIDTH", FRAC_WIDTH),
        ("HCE_FARROW_FRAC_OFFSET", 1 << (FRAC_WIDTH - 1)),
        ("HCE_FARROW_SUM_WIDTH", widths["sum"]),
        ("HCE_FARROW_B_WIDTH", widths["b"]),
        ("HCE_FARROW_H_WIDTH", widths["h"]),
        ("HCE_FARROW_PRODUCT_WIDTH", widths["product"]),
        ("HCE_FARROW_OUT_WIDTH", OUT_WIDTH),
    ]
    name_width = max(len(d[0]) for d in defines)
    lines = [
        "/* ============================================================================",
        " * hce_farrow_coef.h  Farrow interpolator coefficient table",
        " * ============================================================================ */",
        f"/* {GENERATED} */",
        "",
        "#ifndef HCE_FARROW_COEF_H",
        "#define HCE_FARROW_COEF_H",
        "",
        "#include <stdint.h>",
        "",
    ]
    lines += [f"#define {name.ljust(name_width)} {value:>5}" for name, value in defines]
    lines += [
        "",
        "static const int32_t hce_farrow_coef[HCE_FARROW_ORDER + 1][HCE_FARROW_TAPS] = {",
    ]
    for order in range(ORDER + 1):
        values = ", ".join(f"{int(v):>7}" for v in table[order])
        lines.append(f"    {{{values}}},")
    lines += [
        "};",
        "",
        "#endif",
        "",
    ]
    return "\n".join(lines)


# ============================================================================
# Report
# ============================================================================

def report(table, coef_width, accuracy, bounds):
    out = []
    out.append(f"W = {TAPS}  M = {ORDER}  CF = {COEF_FRAC}  CW = {coef_width}  GF = {GUARD_FRAC}")
    out.append(f"pairs kept per order: {' '.join(str(p) for p in PAIRS)}")
    out.append("")
    out.append("coefficients C[m][i]")
    for order in range(ORDER + 1):
        out.append(f"  m={order}  " + " ".join(f"{int(v):>7}" for v in table[order]))
    out.append("")
    out.append(f"peak error over |f| <= {BAND} fs by fraction")
    out.append("      mu    peak dB   at f/fs   delay RMS ps")
    t = accuracy["t"]
    for mu in list(range(0, 1 << 16, 4096)) + [(1 << 16) - 1]:
        row = int(np.argmin(np.abs(t + (1 << 15) - mu)))
        out.append(
            f"  {mu:>6}   {decibels(accuracy['peak_by_fraction'][row]):>7.2f}"
            f"   {accuracy['peak_freq_by_fraction'][row]:>7.4f}"
            f"   {accuracy['delay_by_fraction'][row]:>12.4f}"
        )
    out.append("")
    out.append(
        f"worst error {accuracy['worst_db']:.2f} dB at f = {accuracy['worst_freq']:.4f} fs,"
        f" mu = {accuracy['worst_mu']} (limit {LIMIT_ERROR_DB:.0f} dB,"
        f" margin {LIMIT_ERROR_DB - accuracy['worst_db']:.2f} dB)"
    )
    rounding = 2.0 / (1 << GUARD_FRAC) / ((1 << (SAMPLE_WIDTH - 1)) - 1)
    out.append(f"rounding bound {decibels(rounding):.1f} dB of full scale (2 units of 2^-{GUARD_FRAC} LSB)")
    out.append(
        f"phase delay error RMS {accuracy['delay_rms_ps']:.4f} ps, peak {accuracy['delay_peak_ps']:.4f} ps"
        f" (limit {LIMIT_DELAY_PS:.1f} ps RMS)"
    )
    out.append("")
    out.append("worst-case magnitudes, any 12-bit window and any fraction")
    for m in range(ORDER + 1):
        out.append(f"  m={m}  |v| <= {bounds['sums'][m]:>10}  |b| <= {bounds['subs'][m]:>7}  |h| <= {bounds['horner'][m]:>7}")
    for m in range(ORDER):
        out.append(f"  stage {m}  |h*u| <= {bounds['products'][m]:>11}  |rnd(h*u,16)| <= {bounds['rounded'][m]:>6}")
    out.append("widths (signed bits): " + "  ".join(f"{k} {v}" for k, v in bounds["widths"].items()))
    return "\n".join(out)


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Generate the Farrow coefficient table.")
    parser.add_argument("--check", action="store_true", help="compare with the files on disk, write nothing")
    args = parser.parse_args()

    table = quantize(design_pairs())
    coef_width = check_table(table)
    accuracy = analyze(table)
    bounds = fixed_point_bounds(table)

    outputs = {
        VH_PATH: render_verilog(table, coef_width, bounds),
        H_PATH: render_header(table, coef_width, bounds),
    }
    print(report(table, coef_width, accuracy, bounds))

    stale = []
    for relative, text in outputs.items():
        path = ROOT / relative
        if args.check:
            if not path.exists() or path.read_text() != text:
                stale.append(relative)
        else:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
    for relative in stale:
        print(f"out of date: {relative}", file=sys.stderr)

    if accuracy["worst_db"] > LIMIT_ERROR_DB or accuracy["delay_rms_ps"] > LIMIT_DELAY_PS:
        print("design misses its accuracy limits", file=sys.stderr)
        return 1
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())
