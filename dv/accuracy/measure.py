#!/usr/bin/env python3
# ============================================================================
# measure.py  Tap accuracy and delay error against an ideal delay
# ============================================================================

import argparse
import collections
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

import numpy as np
import scipy.fft
import scipy.signal

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = pathlib.Path("build/accuracy")
MAKEFILE = "dv/accuracy/accuracy.mk"

# ============================================================================
# Targets and stimulus
# ============================================================================

LIMIT_ERROR_DB = -50.0
LIMIT_DELAY_PS = 1.0
SAMPLE_PS      = 1e12 / 1.8e9

TAPS           = 12
BAND           = 0.3
PERIOD         = 4000     # stimulus period in samples, holds 0.3 and 0.295 fs on bins
LEVEL_DBFS     = -3.0
ADC_FULL_SCALE = 2048
ADC_PER_DAC    = 1 / 16
UNITY_ATTEN    = 0x8000

SEGMENT        = 1024     # samples between commits
GUARD          = 32       # samples left out at each end of a segment
START_MARGIN   = 256      # history filled beyond the longest delay
CHUNK          = 72       # settings per simulation

TONES          = [0.3, -0.3, 0.295, -0.295, 0.2, 0.1, -0.05]
TAP_FRACTION   = 0x5A5A
TAP_DELAYS     = [2, 17, 255, 1000, 1024, 2047, 3000, 4096, 5000, 6143, 7777, 8191]
GRID_TAPS      = [0, 7]
GRID_DELAYS    = [3, 1000, 8191]
GRID_FRACTIONS = sorted(set(range(0, 1 << 16, 1 << 9)) | {1, 0x5A5A, 32767, 32769, 65535})
SCAN_TONES     = [k / 40 for k in range(-12, 13) if k != 0 and not any(abs(k / 40 - f) < 1e-9 for f in TONES)]
SCAN_TONES    += [0.005, -0.005]
SCAN_TAP       = 0
SCAN_DELAY     = 1000
SCAN_FRACTIONS = sorted(set(range(0, 1 << 16, 1 << 10)) | {1, 32767, 65535})

Setting = collections.namedtuple("Setting", "tap whole fraction atten format sweep",
                                 defaults=(UNITY_ATTEN, 0, ""))


# ============================================================================
# Stimulus files and plans
# ============================================================================

def quantize(signal):
    i = np.clip(np.round(signal.real), -ADC_FULL_SCALE, ADC_FULL_SCALE - 1)
    q = np.clip(np.round(signal.imag), -ADC_FULL_SCALE, ADC_FULL_SCALE - 1)
    return i.astype(np.int64) + 1j * q.astype(np.int64)


def band_noise(seed):
    rng = np.random.default_rng(seed)
    white = rng.standard_normal(PERIOD) + 1j * rng.standard_normal(PERIOD)
    spectrum = scipy.fft.fft(white)
    spectrum[np.abs(scipy.fft.fftfreq(PERIOD)) > BAND + 1e-12] = 0.0
    noise = scipy.fft.ifft(spectrum)
    peak = max(np.abs(noise.real).max(), np.abs(noise.imag).max())
    return quantize(noise * ADC_FULL_SCALE * 10 ** (LEVEL_DBFS / 20) / peak)


def tone(frequency, phase=0.4):
    bin_index = round(frequency * PERIOD)
    if abs(bin_index - frequency * PERIOD) > 1e-9:
        raise ValueError(f"tone {frequency} is not on a bin of the period")
    n = np.arange(PERIOD)
    return quantize(ADC_FULL_SCALE * 10 ** (LEVEL_DBFS / 20) * np.exp(1j * (2 * np.pi * bin_index * n / PERIOD + phase)))


def write_stimulus(path, samples):
    if samples.size % 4:
        raise ValueError("stimulus length must be whole clocks")
    with open(path, "w") as out:
        for word in samples.reshape(-1, 4):
            out.write(" ".join(f"{int(s.real)} {int(s.imag)}" for s in word) + "\n")


def commit_times(settings, segment=SEGMENT):
    start = max(1024, -(-(max(s.whole for s in settings) + START_MARGIN) // 256) * 256)
    return [start + segment * index for index in range(len(settings) + 1)]


def write_plan(path, settings, times):
    with open(path, "w") as out:
        for setting, when in zip(settings, times):
            out.write(f"{when} {setting.tap} {setting.whole} {setting.fraction} {setting.atten} {setting.format}\n")
        out.write(f"{times[-1]} -1 0 0 0 0\n")


# ============================================================================
# Simulation and dump
# ============================================================================

def run_case(folder):
    (ROOT / folder).mkdir(parents=True, exist_ok=True)
    result = subprocess.run(
        ["make", "--no-print-directory", "-s", "-f", MAKEFILE, "accuracy-sim", f"CASE={folder}"],
        cwd=ROOT, capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr


def run_cases(folders, jobs):
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for folder, (code, text) in zip(folders, pool.map(run_case, folders)):
            if code != 0:
                failures.append(f"{folder}: simulation failed\n{text.strip()}")
    return failures


def lanes(words, offset_binary):
    """Signed codes of 64-bit bus words, four lanes a word, lane 0 first."""
    codes = (words[:, None] >> (16 * np.arange(4, dtype=np.uint64))) & np.uint64(0xFFFF)
    codes = codes.astype(np.int64).ravel()
    if offset_binary:
        return codes - 0x8000
    return np.where(codes >= 0x8000, codes - 0x10000, codes)


class Dump:
    """DAC codes of one simulation, raw and by output sample."""

    def __init__(self, path):
        self.latency = None
        first, clocks, words = [], [], []
        with open(path) as text:
            for line in text:
                if line.startswith("# latency"):
                    self.latency = int(line.split()[2])
                    continue
                fields = line.split()
                if len(fields) != 6:
                    raise ValueError(f"{path}: bad line {line.strip()!r}")
                first.append(int(fields[0]))
                clocks.append(int(fields[1]))
                words.append([int(f, 16) for f in fields[2:]])
        if self.latency is None or not clocks:
            raise ValueError(f"{path}: no latency header or no words")
        if np.any(np.diff(clocks) != 1) or np.any(np.array(first) != 4 * (np.array(clocks) - self.latency)):
            raise ValueError(f"{path}: clocks or sample stamps are not contiguous")
        self.first_clock = clocks[0]
        self.clocks = np.array(clocks, dtype=np.int64)
        self.words = np.array(words, dtype=np.uint64)

    def codes(self, column, offset_binary=False):
        """Signed codes of one bus column (0 dac_b_i, 1 dac_b_q, 2 dac_a_i, 3 dac_a_q), four per clock."""
        return lanes(self.words[:, column], offset_binary)

    def output(self, side, offset_binary=False):
        """Complex output of side 'b' or 'a' and the output sample index of its first entry."""
        base = 0 if side == "b" else 2
        values = self.codes(base, offset_binary) + 1j * self.codes(base + 1, offset_binary)
        return values, 4 * (self.first_clock - self.latency)


# ============================================================================
# Ideal delay and estimates
# ============================================================================

class Ideal:
    """Periodic input delayed in the frequency domain over one whole period."""

    def __init__(self, period):
        self.spectrum = scipy.fft.fft(period)
        self.freqs = scipy.fft.fftfreq(period.size)

    def delayed(self, delay, samples):
        shifted = scipy.fft.ifft(self.spectrum * np.exp(-2j * np.pi * self.freqs * delay))
        return shifted[samples % shifted.size]


def error_db(actual, ideal):
    return 10 * np.log10(np.sum(np.abs(actual - ideal) ** 2) / np.sum(np.abs(ideal) ** 2))


def delay_error(actual, ideal, frequency):
    """Delay of the output behind the ideal in samples, by tone phase or cross-spectrum slope."""
    if frequency is not None:
        return -np.angle(np.sum(actual * np.conj(ideal))) / (2 * np.pi * frequency)
    window = scipy.signal.windows.hann(actual.size, sym=False)
    cross = scipy.fft.fft(actual * window) * np.conj(scipy.fft.fft(ideal * window))
    freqs = scipy.fft.fftfreq(actual.size)
    band = (np.abs(freqs) <= BAND) & (freqs != 0)
    weight = np.abs(cross[band])
    slope = np.sum(weight * freqs[band] * np.angle(cross[band])) / np.sum(weight * freqs[band] ** 2)
    return -slope / (2 * np.pi)


Result = collections.namedtuple("Result", "stimulus side sweep tap whole fraction error_db delay_ps")


def measure_segments(name, side, values, first, ideal, frequency, settings, times):
    results = []
    for index, setting in enumerate(settings):
        samples = np.arange(times[index] + GUARD, times[index + 1] - GUARD)
        position = samples - first
        if position[0] < 0 or position[-1] >= values.size:
            raise ValueError(f"{name}: segment {index} is outside the dump")
        actual = values[position] * ADC_PER_DAC * UNITY_ATTEN / setting.atten
        expected = ideal.delayed(setting.whole + setting.fraction / 65536, samples)
        results.append(Result(name, side, setting.sweep, setting.tap, setting.whole, setting.fraction,
                              error_db(actual, expected),
                              delay_error(actual, expected, frequency) * SAMPLE_PS))
    return results


# ============================================================================
# Cases
# ============================================================================

Case = collections.namedtuple("Case", "folder stimulus stim_a frequency settings stim_b")


def sweep():
    settings = [Setting(tap, TAP_DELAYS[tap], TAP_FRACTION, sweep="taps") for tap in range(TAPS)]
    for tap in GRID_TAPS:
        for whole in GRID_DELAYS:
            settings += [Setting(tap, whole, fraction, sweep="grid") for fraction in GRID_FRACTIONS]
    return settings


def build_cases():
    stimuli = [("noise", band_noise(1), None, sweep())]
    stimuli += [(f"tone{f:+.3f}", tone(f), f, sweep()) for f in TONES]
    scan = [Setting(SCAN_TAP, SCAN_DELAY, fraction, sweep="scan") for fraction in SCAN_FRACTIONS]
    stimuli += [(f"tone{f:+.3f}", tone(f), f, scan) for f in SCAN_TONES]
    cases = []
    for name, samples, frequency, settings in stimuli:
        for start in range(0, len(settings), CHUNK):
            folder = BUILD / f"{name}_{start // CHUNK:02d}"
            # The first noise chunk also drives B to check the other direction
            other = band_noise(2) if name == "noise" and start == 0 else None
            cases.append(Case(folder, name, samples, frequency, settings[start:start + CHUNK], other))
    return cases


def prepare(case):
    (ROOT / case.folder).mkdir(parents=True, exist_ok=True)
    for stale in ("dump.txt", "sim.log", "stim_b.txt"):
        (ROOT / case.folder / stale).unlink(missing_ok=True)
    write_stimulus(ROOT / case.folder / "stim_a.txt", case.stim_a)
    if case.stim_b is not None:
        write_stimulus(ROOT / case.folder / "stim_b.txt", case.stim_b)
    times = commit_times(case.settings)
    write_plan(ROOT / case.folder / "plan.txt", case.settings, times)
    return times


def analyse(case, times):
    problems = []
    dump = Dump(ROOT / case.folder / "dump.txt")
    values, first = dump.output("b")
    quiet = values[:max(0, times[0] - first)]
    if np.any(quiet != 0):
        problems.append(f"{case.folder}: dac_b is not zero before the first commit")
    results = measure_segments(case.stimulus, "b", values, first, Ideal(case.stim_a), case.frequency,
                               case.settings, times)

    other, first = dump.output("a")
    if case.stim_b is None:
        if np.any(other != 0):
            problems.append(f"{case.folder}: dac_a is not zero with adc_b idle")
    else:
        results += measure_segments(case.stimulus + "/b", "a", other, first, Ideal(case.stim_b), None,
                                    case.settings, times)
    return results, problems


# ============================================================================
# Report
# ============================================================================

def rms(values):
    return float(np.sqrt(np.mean(np.square(values))))


def stimulus_order(name):
    return (1, float(name[4:]), name) if name.startswith("tone") else (0, 0.0, name)


def report(results, problems, planned, seconds):
    lines = []
    worst = max(results, key=lambda r: r.error_db)

    # Every tap at one fraction
    names = sorted({r.stimulus for r in results if r.sweep == "taps"}, key=stimulus_order)
    lines.append(f"Error in dB of every tap at fraction 0x{TAP_FRACTION:04x}")
    lines.append(f"{'tap':>4} {'delay':>6}  " + " ".join(f"{n:>11}" for n in names))
    for tap in range(TAPS):
        row = [r for r in results if r.sweep == "taps" and r.tap == tap]
        cells = []
        for name in names:
            found = [r.error_db for r in row if r.stimulus == name]
            cells.append(f"{max(found):11.2f}" if found else f"{'':>11}")
        lines.append(f"{tap:>4} {TAP_DELAYS[tap]:>6}  " + " ".join(cells))
    lines.append("")

    # Fraction sweeps
    groups = collections.defaultdict(list)
    for r in results:
        if r.sweep in ("grid", "scan"):
            groups[(r.stimulus, r.tap, r.whole)].append(r)
    lines.append("Fraction sweeps, error and delay error over the fractions of each row")
    lines.append(f"{'stimulus':>12} {'tap':>4} {'delay':>6} {'fractions':>9} {'worst dB':>9} {'at mu':>7} "
                 f"{'rms ps':>7} {'peak ps':>8}")
    delay_groups = []
    for key in sorted(groups, key=lambda k: (stimulus_order(k[0]), k[1:])):
        rows = groups[key]
        bad = max(rows, key=lambda r: r.error_db)
        spread = [r.delay_ps for r in rows]
        delay_groups.append((rms(spread),) + key)
        lines.append(f"{key[0]:>12} {key[1]:>4} {key[2]:>6} {len(rows):>9} {bad.error_db:9.2f} {bad.fraction:>7} "
                     f"{rms(spread):7.3f} {np.max(np.abs(spread)):8.3f}")
    lines.append("")

    if len(results) != planned:
        problems = problems + [f"{len(results)} segments measured, {planned} planned"]
    worst_delay = max(delay_groups) if delay_groups else (float("nan"), "none", -1, -1)
    passed = (not problems and worst.error_db <= LIMIT_ERROR_DB and worst_delay[0] <= LIMIT_DELAY_PS)

    lines.append(f"Segments measured       {len(results)}")
    lines.append(f"Worst error             {worst.error_db:.2f} dB (limit {LIMIT_ERROR_DB:.0f} dB), "
                 f"{worst.stimulus}, tap {worst.tap}, delay {worst.whole}, fraction {worst.fraction}")
    lines.append(f"Worst RMS delay error   {worst_delay[0]:.3f} ps (limit {LIMIT_DELAY_PS:.0f} ps), "
                 f"{worst_delay[1]}, tap {worst_delay[2]}, delay {worst_delay[3]}")
    lines.append(f"RMS delay error, all    {rms([r.delay_ps for r in results]):.3f} ps")
    lines.append(f"Run time                {seconds:.0f} s")
    for problem in problems:
        lines.append(f"PROBLEM {problem}")
    lines.append(f"ACCURACY {'PASSED' if passed else 'FAILED'}: worst error {worst.error_db:.2f} dB, "
                 f"worst RMS delay error {worst_delay[0]:.3f} ps")

    detail = ["", "Every segment",
              f"{'stimulus':>12} {'sweep':>5} {'tap':>4} {'delay':>6} {'fraction':>8} {'error dB':>9} {'delay ps':>9}"]
    detail += [f"{r.stimulus:>12} {r.sweep:>5} {r.tap:>4} {r.whole:>6} {r.fraction:>8} {r.error_db:9.2f} "
               f"{r.delay_ps:9.4f}" for r in results]
    return "\n".join(lines), passed, "\n".join(detail)


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Measure tap accuracy on the RTL")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()

    started = time.time()
    (ROOT / BUILD).mkdir(parents=True, exist_ok=True)
    report_path = ROOT / BUILD / "report.txt"
    report_path.unlink(missing_ok=True)

    cases = build_cases()
    times = [prepare(case) for case in cases]
    print(f"running {len(cases)} simulations, {args.jobs} at a time")
    failures = run_cases([case.folder for case in cases], args.jobs)
    if failures:
        text = "\n".join(failures) + "\nACCURACY FAILED: simulation"
        report_path.write_text(text + "\n")
        print(text)
        return 1

    results, problems = [], []
    for case, plan in zip(cases, times):
        try:
            found, issues = analyse(case, plan)
        except (OSError, ValueError) as error:
            problems.append(f"{case.folder}: {error}")
            continue
        results += found
        problems += issues
    if not results:
        text = "\n".join(problems) + "\nACCURACY FAILED: nothing measured"
        report_path.write_text(text + "\n")
        print(text)
        return 1

    planned = sum(len(case.settings) * (2 if case.stim_b is not None else 1) for case in cases)
    summary, passed, detail = report(results, problems, planned, time.time() - started)
    report_path.write_text(summary + "\n" + detail + "\n")
    print(summary)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
