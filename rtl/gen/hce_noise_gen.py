#!/usr/bin/env python3
# ============================================================================
# hce_noise_gen.py  Writes the noise source constants and transform table
# ============================================================================
"""Write the noise source constants and the Gaussian transform table.

Takes no arguments and writes rtl/include/hce_noise_table.vh and
dv/model/hce_noise_table.h in place. The coefficients are fitted with the
standard library alone, so the files do not depend on the numeric library
versions. numpy and scipy are used only to check the result.
"""

import math
import sys
from pathlib import Path
from statistics import NormalDist

import numpy as np
from scipy.special import ndtri

ROOT = Path(__file__).resolve().parents[2]
VH_PATH = ROOT / "rtl/include/hce_noise_table.vh"
H_PATH = ROOT / "dv/model/hce_noise_table.h"
RULE = "=" * 76

# ----------------------------------------------------------------------------
# Generator constants
# ----------------------------------------------------------------------------
# The multiplier is a modulus 2^64 entry of L'Ecuyer's tables of linear
# congruential generators with good lattice structure (Mathematics of
# Computation, 1999). The addends are the first primes above 2^64 / phi and
# 2^64 / phi^2. They have no other significance than being odd, prime and
# different.
LCG_MULT = 2862933555777941757
LCG_ADD = (11400714819323198549, 7046029254386353139)

# The order-5 pair of L'Ecuyer, Blouin and Couture for modulus 2^31 - 1 (ACM
# Transactions on Modeling and Computer Simulation, 1993). The period rests on
# the primitivity check below, not on the source.
MRG_MOD = 2**31 - 1
MRG_A1 = 107374182
MRG_A5 = 104480

# Prime factors of p^5 - 1, with multiplicity, for the primitivity check
MRG_ORDER_FACTORS = (2, 3, 3, 7, 11, 31, 151, 331, 61, 271,
                     1286531238451883917612880674872731)

# Seed register reset values, the first 256 bits of the fraction of pi
SEED_RESET = (
    (0x243F6A88, 0x85A308D3, 0x13198A2E, 0x03707344),
    (0xA4093822, 0x299F31D0, 0x082EFA98, 0xEC4E6C89),
)

# ----------------------------------------------------------------------------
# Hardware structure
# ----------------------------------------------------------------------------
LANES          = 8        # uniform values per clock
LCG_DEPTH      = 4        # registers in the LCG recurrence loop
MRG_DEPTH      = 8        # registers in the MRG recurrence loop
MRG_TAPS       = 5
SEGMENT_BITS   = 3
POSITION_BITS  = 15
OCTAVES        = 64
ENTRIES        = OCTAVES << SEGMENT_BITS
C0_WIDTH       = 24
C1_WIDTH       = 16
C2_WIDTH       = 12
C0_FRAC        = 20       # scale of C0 and y
C1_FRAC        = 18       # scale of C1, C2, h and r
H_SHIFT        = 16
Y_SHIFT        = C1_FRAC + 16 - C0_FRAC
G_SHIFT        = C0_FRAC - 16
G_WIDTH        = 20
ENTRY_WIDTH    = C0_WIDTH + C1_WIDTH + C2_WIDTH
FIT_NODES      = 48
CHECK_OCTAVES  = 45       # octaves whose accuracy is promised
ERROR_LIMIT    = 1.2      # G against 2^16 Q^-1(u) in those octaves

MASK64 = (1 << 64) - 1


# ----------------------------------------------------------------------------
# Number theory checks
# ----------------------------------------------------------------------------
def is_prime(value):
    if value < 2:
        return False
    small = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41)
    for prime in small:
        if value % prime == 0:
            return value == prime
    odd = value - 1
    twos = 0
    while odd % 2 == 0:
        odd //= 2
        twos += 1
    # These bases decide every value below 3.3e24, and for the 113-bit
    # factor the chance of a false answer is below 4^-13.
    for base in small:
        x = pow(base, odd, value)
        if x in (1, value - 1):
            continue
        for _ in range(twos - 1):
            x = x * x % value
            if x == value - 1:
                break
        else:
            return False
    return True


def poly_mulmod(left, right):
    """Product of two residues modulo x^5 - a1 x^4 - a5 over GF(p)."""
    product = [0] * (2 * MRG_TAPS - 1)
    for i, a in enumerate(left):
        for j, b in enumerate(right):
            product[i + j] = (product[i + j] + a * b) % MRG_MOD
    for degree in range(2 * MRG_TAPS - 2, MRG_TAPS - 1, -1):
        top = product[degree]
        product[degree] = 0
        product[degree - 1] = (product[degree - 1] + top * MRG_A1) % MRG_MOD
        product[degree - MRG_TAPS] = (product[degree - MRG_TAPS] + top * MRG_A5) % MRG_MOD
    return product[:MRG_TAPS]


def poly_power_of_x(exponent):
    result = [1, 0, 0, 0, 0]
    base = [0, 1, 0, 0, 0]
    while exponent:
        if exponent & 1:
            result = poly_mulmod(result, base)
        base = poly_mulmod(base, base)
        exponent >>= 1
    return result


def check_constants():
    if LCG_MULT % 4 != 1:
        sys.exit("LCG multiplier is not 1 mod 4")
    for add in LCG_ADD:
        if add % 2 == 0 or not is_prime(add):
            sys.exit(f"LCG addend {add} is not an odd prime")
    order = MRG_MOD**MRG_TAPS - 1
    if math.prod(MRG_ORDER_FACTORS) != order:
        sys.exit("factors do not multiply to p^5 - 1")
    if not all(is_prime(factor) for factor in MRG_ORDER_FACTORS):
        sys.exit("a factor of p^5 - 1 is not prime")
    one = [1, 0, 0, 0, 0]
    if poly_power_of_x(order) != one:
        sys.exit("x^(p^5 - 1) is not 1")
    for factor in set(MRG_ORDER_FACTORS):
        if poly_power_of_x(order // factor) == one:
            sys.exit(f"MRG polynomial is not primitive (factor {factor})")


# ----------------------------------------------------------------------------
# Leap-ahead constants
# ----------------------------------------------------------------------------
def lcg_leap(add, steps):
    """Multiplier and addend of X(n + steps) = A X(n) + C."""
    mult, total = 1, 0
    for _ in range(steps):
        mult, total = mult * LCG_MULT & MASK64, (total * LCG_MULT + add) & MASK64
    return mult, total


def mrg_leap():
    """Y(8t + j) as a combination of Y(8(t - D) + 7 - i), i = 0 to 4."""
    rows = []
    for lane in range(LANES):
        distance = LANES * MRG_DEPTH + lane - (LANES - 1)
        # The residue of x^(distance + 4) gives Y(n0 + distance) in terms of
        # Y(n0 - 4 + d) for d = 0 to 4, so weight i belongs to d = 4 - i.
        residue = poly_power_of_x(distance + MRG_TAPS - 1)
        rows.append([residue[MRG_TAPS - 1 - i] for i in range(MRG_TAPS)])
    return rows


def check_leaps(rows):
    seed_x = 0x0123456789ABCDEF
    history = [5, 4, 3, 2, 1]
    xs, ys = [], []
    x = seed_x
    for _ in range(LANES * (MRG_DEPTH + 2)):
        x = (LCG_MULT * x + LCG_ADD[0]) & MASK64
        xs.append(x)
        y = (MRG_A1 * history[-1] + MRG_A5 * history[-5]) % MRG_MOD
        history.append(y)
        ys.append(y)
    steps = LANES * LCG_DEPTH
    mult, add = lcg_leap(LCG_ADD[0], steps)
    for n in range(len(xs) - steps):
        if (mult * xs[n] + add) & MASK64 != xs[n + steps]:
            sys.exit("LCG leap constants are wrong")
    for block in range(MRG_DEPTH, MRG_DEPTH + 2):
        base = LANES * (block - MRG_DEPTH) + LANES - 1
        for lane in range(LANES):
            total = sum(rows[lane][i] * ys[base - i] for i in range(MRG_TAPS))
            if total % MRG_MOD != ys[LANES * block + lane]:
                sys.exit("MRG leap constants are wrong")


# ----------------------------------------------------------------------------
# Gaussian transform table
# ----------------------------------------------------------------------------
STANDARD = NormalDist()


def probability(octave, segment, x):
    return 2.0 ** -(octave + 2) * (1.0 + (segment + x) / 2**SEGMENT_BITS)


def fit_entry(octave, segment):
    """Least squares quadratic in x = tt / 2^16 on Chebyshev nodes."""
    sums = [[0.0] * 3 for _ in range(3)]
    right = [0.0] * 3
    for node in range(FIT_NODES):
        x = 0.5 - 0.5 * math.cos(math.pi * (node + 0.5) / FIT_NODES)
        value = -STANDARD.inv_cdf(probability(octave, segment, x))
        powers = (1.0, x, x * x)
        for row in range(3):
            right[row] += powers[row] * value
            for col in range(3):
                sums[row][col] += powers[row] * powers[col]
    # Gaussian elimination with partial pivoting on the 3 x 3 system
    matrix = [sums[row] + [right[row]] for row in range(3)]
    for col in range(3):
        pivot = max(range(col, 3), key=lambda row: abs(matrix[row][col]))
        matrix[col], matrix[pivot] = matrix[pivot], matrix[col]
        for row in range(col + 1, 3):
            factor = matrix[row][col] / matrix[col][col]
            for k in range(col, 4):
                matrix[row][k] -= factor * matrix[col][k]
    coef = [0.0] * 3
    for row in range(2, -1, -1):
        partial = matrix[row][3] - sum(matrix[row][k] * coef[k] for k in range(row + 1, 3))
        coef[row] = partial / matrix[row][row]
    c0 = math.floor(coef[0] * 2**C0_FRAC + 0.5) + (1 << (G_SHIFT - 1))
    c1 = math.floor(coef[1] * 2**C1_FRAC + 0.5)
    c2 = math.floor(coef[2] * 2**C1_FRAC + 0.5)
    return c0, c1, c2


def evaluate(entry, tt):
    """Bit-exact transform of one entry for an array of tt values."""
    c0, c1, c2 = entry
    h = (c2 * tt) >> H_SHIFT
    r = c1 + h
    y = c0 + ((r * tt) >> Y_SHIFT)
    return r, y, y >> G_SHIFT


def build_table():
    table = [fit_entry(octave, segment)
             for octave in range(OCTAVES) for segment in range(2**SEGMENT_BITS)]
    for c0, c1, c2 in table:
        if not (0 <= c0 < 2**C0_WIDTH and abs(c1) < 2**(C1_WIDTH - 1)
                and abs(c2) < 2**(C2_WIDTH - 1)):
            sys.exit(f"coefficient out of range: {c0} {c1} {c2}")
    return table


def check_table(table):
    tt = np.arange(1, 2**(POSITION_BITS + 1), 2, dtype=np.int64)
    worst = 0.0
    for address, entry in enumerate(table):
        octave, segment = divmod(address, 2**SEGMENT_BITS)
        r, y, g = evaluate(entry, tt)
        if r.min() < -(2**(C1_WIDTH - 1)) or r.max() >= 2**(C1_WIDTH - 1):
            sys.exit(f"entry {address}: r leaves {C1_WIDTH} bits")
        if y.min() < 0 or y.max() >= 2**C0_WIDTH:
            sys.exit(f"entry {address}: y leaves 0 to 2^{C0_WIDTH}")
        if octave < CHECK_OCTAVES:
            ideal = -ndtri(probability(octave, segment, tt / 2.0**16)) * 2**16
            worst = max(worst, float(np.max(np.abs(g - ideal))))
    if worst > ERROR_LIMIT:
        sys.exit(f"transform error {worst:.3f} above {ERROR_LIMIT}")
    largest = int(evaluate(table[ENTRIES - 2**SEGMENT_BITS], tt)[2][0])
    return worst, largest


# ----------------------------------------------------------------------------
# Verilog include
# ----------------------------------------------------------------------------
def vh_text(table, lcg_leaps, rows):
    steps = LANES * LCG_DEPTH
    lines = [
        f"// {RULE}",
        f"// {VH_PATH.name}  Noise source constants and transform table",
        f"// {RULE}",
        "// Generated by rtl/gen/hce_noise_gen.py. Do not edit.",
        "",
        "// verilog_format: off",
        f"localparam HCE_NOISE_LANES         = {LANES};",
        f"localparam HCE_NOISE_LCG_DEPTH     = {LCG_DEPTH};",
        f"localparam HCE_NOISE_MRG_DEPTH     = {MRG_DEPTH};",
        f"localparam HCE_NOISE_MRG_TAPS      = {MRG_TAPS};",
        f"localparam HCE_NOISE_SEGMENT_BITS  = {SEGMENT_BITS};",
        f"localparam HCE_NOISE_POSITION_BITS = {POSITION_BITS};",
        f"localparam HCE_NOISE_ENTRIES       = {ENTRIES};",
        f"localparam HCE_NOISE_C0_WIDTH      = {C0_WIDTH};",
        f"localparam HCE_NOISE_C1_WIDTH      = {C1_WIDTH};",
        f"localparam HCE_NOISE_C2_WIDTH      = {C2_WIDTH};",
        f"localparam HCE_NOISE_ENTRY_WIDTH   = {ENTRY_WIDTH};",
        f"localparam HCE_NOISE_H_SHIFT       = {H_SHIFT};",
        f"localparam HCE_NOISE_Y_SHIFT       = {Y_SHIFT};",
        f"localparam HCE_NOISE_G_SHIFT       = {G_SHIFT};",
        f"localparam HCE_NOISE_G_WIDTH       = {G_WIDTH};",
        "// verilog_format: on",
        "",
        "// Recurrences, one step",
        f"localparam [63:0] HCE_NOISE_LCG_MULT   = 64'h{LCG_MULT:016X};",
        f"localparam [63:0] HCE_NOISE_LCG_ADD_0  = 64'h{LCG_ADD[0]:016X};",
        f"localparam [63:0] HCE_NOISE_LCG_ADD_1  = 64'h{LCG_ADD[1]:016X};",
        f"localparam [30:0] HCE_NOISE_MRG_A1     = 31'h{MRG_A1:08X};",
        f"localparam [30:0] HCE_NOISE_MRG_A5     = 31'h{MRG_A5:08X};",
        "",
        f"// LCG leap of {steps} values, X(n + {steps}) = A X(n) + C",
        f"localparam [63:0] HCE_NOISE_LCG_LEAP_MULT  = 64'h{lcg_leaps[0][0]:016X};",
        f"localparam [63:0] HCE_NOISE_LCG_LEAP_ADD_0 = 64'h{lcg_leaps[0][1]:016X};",
        f"localparam [63:0] HCE_NOISE_LCG_LEAP_ADD_1 = 64'h{lcg_leaps[1][1]:016X};",
        "",
        f"// MRG leap: Y(8t + j) is the sum over i of coefficient (j, i) times",
        f"// Y(8(t - {MRG_DEPTH}) + 7 - i), modulo 2^31 - 1. Coefficient (j, i) sits at",
        "// [(j * HCE_NOISE_MRG_TAPS + i) * 31 +: 31].",
        "localparam [HCE_NOISE_LANES*HCE_NOISE_MRG_TAPS*31-1:0] HCE_NOISE_MRG_LEAP = {",
    ]
    flat = [(lane, tap) for lane in range(LANES) for tap in range(MRG_TAPS)]
    for position, (lane, tap) in enumerate(reversed(flat)):
        tail = "," if position < len(flat) - 1 else " "
        lines.append(f"  31'h{rows[lane][tap]:08X}{tail}  // ({lane}, {tap})")
    lines += [
        "};",
        "",
        "// Seed register reset values, SEED3 in the high word",
    ]
    for output, words in enumerate(SEED_RESET):
        value = "".join(f"{word:08X}" for word in reversed(words))
        lines.append(f"localparam [127:0] HCE_NOISE_SEED_RESET_{output} = 128'h{value};")
    lines += [
        "",
        "// Transform table: entry A = 8 L + g sits at",
        "// [A * HCE_NOISE_ENTRY_WIDTH +: HCE_NOISE_ENTRY_WIDTH] as {C2, C1, C0}.",
        "localparam [HCE_NOISE_ENTRIES*HCE_NOISE_ENTRY_WIDTH-1:0] HCE_NOISE_TABLE = {",
    ]
    digits = (ENTRY_WIDTH + 3) // 4
    for address in reversed(range(ENTRIES)):
        c0, c1, c2 = table[address]
        word = ((c2 & (2**C2_WIDTH - 1)) << (C0_WIDTH + C1_WIDTH)
                | (c1 & (2**C1_WIDTH - 1)) << C0_WIDTH | c0)
        tail = "," if address else " "
        lines.append(f"  {ENTRY_WIDTH}'h{word:0{digits}X}{tail}  // {address}")
    lines.append("};")
    return "\n".join(lines) + "\n"


# ----------------------------------------------------------------------------
# C header
# ----------------------------------------------------------------------------
def h_text(table):
    lines = [
        f"/* {RULE}",
        f" * {H_PATH.name}  Noise source constants and transform table",
        f" * {RULE} */",
        "/* Generated by rtl/gen/hce_noise_gen.py. Do not edit. */",
        "#ifndef HCE_NOISE_TABLE_H",
        "#define HCE_NOISE_TABLE_H",
        "",
        "#include <stdint.h>",
        "",
        f"#define HCE_NOISE_LCG_MULT   UINT64_C({LCG_MULT})",
        f"#define HCE_NOISE_LCG_ADD_0  UINT64_C({LCG_ADD[0]})",
        f"#define HCE_NOISE_LCG_ADD_1  UINT64_C({LCG_ADD[1]})",
        f"#define HCE_NOISE_MRG_MOD    {MRG_MOD}u",
        f"#define HCE_NOISE_MRG_A1     {MRG_A1}u",
        f"#define HCE_NOISE_MRG_A5     {MRG_A5}u",
        "",
        f"#define HCE_NOISE_ENTRIES    {ENTRIES}",
        f"#define HCE_NOISE_H_SHIFT    {H_SHIFT}",
        f"#define HCE_NOISE_Y_SHIFT    {Y_SHIFT}",
        f"#define HCE_NOISE_G_SHIFT    {G_SHIFT}",
        "",
        "/* Seed register reset values, SEED0 first */",
        "static const uint32_t hce_noise_seed_reset[2][4] = {",
    ]
    for output, words in enumerate(SEED_RESET):
        text = ", ".join(f"0x{word:08X}u" for word in words)
        tail = "," if output == 0 else ""
        lines.append(f"  {{{text}}}{tail}")
    lines += [
        "};",
        "",
        "/* Transform table, {C0, C1, C2} for entry A = 8 L + g */",
        "static const int32_t hce_noise_table[HCE_NOISE_ENTRIES][3] = {",
    ]
    for address, (c0, c1, c2) in enumerate(table):
        tail = "," if address < ENTRIES - 1 else ""
        lines.append(f"  {{{c0:8d}, {c1:6d}, {c2:5d}}}{tail}")
    lines += ["};", "", "#endif"]
    return "\n".join(lines) + "\n"


def main():
    check_constants()
    lcg_leaps = [lcg_leap(add, LANES * LCG_DEPTH) for add in LCG_ADD]
    rows = mrg_leap()
    check_leaps(rows)
    table = build_table()
    worst, largest = check_table(table)
    VH_PATH.write_text(vh_text(table, lcg_leaps, rows))
    H_PATH.write_text(h_text(table))
    print(f"transform error at most {worst:.3f} in octaves 0 to {CHECK_OCTAVES - 1}, "
          f"largest G {largest} ({largest / 2**16:.3f})")


if __name__ == "__main__":
    main()
