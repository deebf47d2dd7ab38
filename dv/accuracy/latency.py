#!/usr/bin/env python3
# ============================================================================
# latency.py  Impulse latency against the LATENCY register
# ============================================================================

import pathlib
import sys

import numpy as np

from measure import BUILD, ROOT, Dump, Setting, commit_times, run_case, write_plan, write_stimulus

CASE         = BUILD / "latency"
PERIOD       = 1024
SEGMENT      = 4096
EDGE         = 1024       # samples left out at each end of a segment
LATENCY_MAX  = 64
TOLERANCE    = 2          # DAC LSB, rounding of the interpolator at mu = 0

# Impulse position and value of each input
IMPULSE_A    = (70, 1000, -600)
IMPULSE_B    = (333, -800, 500)

SETTINGS = [
    Setting(0, 0, 0),
    Setting(0, 1, 0),
    Setting(5, 6, 0),
    Setting(11, 4099, 0, atten=0x4000),
    Setting(3, 8191, 0, format=1),
    Setting(8, 2, 0, atten=0x2000, format=1),
]


def impulse_stimulus(position, value_i, value_q):
    samples = np.zeros(PERIOD, dtype=complex)
    samples[position] = value_i + 1j * value_q
    return samples


def rnd(value, bits):
    return (value + (1 << (bits - 1))) >> bits


def expected_code(value, atten):
    return rnd(value * 16 * 16384 * atten, 29)


def check_side(dump, side, impulse, times, problems):
    """Latency figures of one output from the peaks in the middle of each segment."""
    position, value_i, value_q = impulse
    base = 0 if side == "b" else 2
    figures = []
    for index, setting in enumerate(SETTINGS):
        offset = setting.format == 1
        raw = dump.codes(base, offset) + 1j * dump.codes(base + 1, offset)

        # Raw index r is lane r mod 4 of the word launched at clock first_clock + r // 4
        low = times[index] + EDGE
        high = times[index + 1] - EDGE
        inputs = [j for j in range(position, high, PERIOD) if low <= j + setting.whole < high]
        if not inputs:
            problems.append(f"{side} setting {index}: no impulse in the window")
            continue
        for j in inputs:
            output = j + setting.whole
            start = 4 * (output // 4 - dump.first_clock)
            stop = start + 4 * (2 * LATENCY_MAX + 1)
            window = raw[max(start, 0):stop]
            if window.size == 0:
                problems.append(f"{side} setting {index}: impulse at input {j} is outside the dump")
                continue
            peak = int(np.argmax(np.abs(window))) + max(start, 0)
            clock = dump.first_clock + peak // 4
            lane = peak % 4
            measured = clock - output // 4
            figures.append(measured)

            want = expected_code(value_i, setting.atten) + 1j * expected_code(value_q, setting.atten)
            seen = raw[peak]
            rest = np.delete(window, peak - max(start, 0))
            if lane != output % 4:
                problems.append(f"{side} setting {index}: output {output} found in lane {lane}, not {output % 4}")
            if abs(seen.real - want.real) > TOLERANCE or abs(seen.imag - want.imag) > TOLERANCE:
                problems.append(f"{side} setting {index}: peak {seen} at clock {clock}, expected {want}")
            if np.max(np.abs(rest.real)) > TOLERANCE or np.max(np.abs(rest.imag)) > TOLERANCE:
                problems.append(f"{side} setting {index}: residue {np.max(np.abs(rest)):.1f} around the peak")
        print(f"{side}  tap {setting.tap:>2}  delay {setting.whole:>5}  atten 0x{setting.atten:04x}  "
              f"format {setting.format}  latency {figures[-len(inputs):]}")
    return figures


def main():
    folder = ROOT / CASE
    folder.mkdir(parents=True, exist_ok=True)
    for stale in ("dump.txt", "sim.log"):
        (folder / stale).unlink(missing_ok=True)
    write_stimulus(folder / "stim_a.txt", impulse_stimulus(*IMPULSE_A))
    write_stimulus(folder / "stim_b.txt", impulse_stimulus(*IMPULSE_B))
    times = commit_times(SETTINGS, SEGMENT)
    write_plan(folder / "plan.txt", SETTINGS, times)

    code, text = run_case(CASE)
    if code != 0:
        print(text.strip())
        print("LATENCY FAILED: simulation")
        return 1

    problems = []
    try:
        dump = Dump(folder / "dump.txt")
    except (OSError, ValueError) as error:
        print(f"LATENCY FAILED: {error}")
        return 1
    register = dump.latency

    # Words before E(L) carry zeros
    early = dump.clocks < register
    for column in range(4):
        if np.any(dump.codes(column).reshape(-1, 4)[early] != 0):
            problems.append(f"bus column {column} is not zero before E({register})")

    figures = check_side(dump, "b", IMPULSE_A, times, problems)
    figures += check_side(dump, "a", IMPULSE_B, times, problems)
    if not figures:
        problems.append("no latency measured")
    elif set(figures) != {register}:
        problems.append(f"measured latency {sorted(set(figures))} differs from the register {register}")
    if register > LATENCY_MAX:
        problems.append(f"LATENCY register {register} is above {LATENCY_MAX}")

    for problem in problems:
        print(f"PROBLEM {problem}")
    measured = sorted(set(figures))
    print(f"LATENCY {'PASSED' if not problems else 'FAILED'}: register {register}, measured {measured}, "
          f"{len(figures)} impulses")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
