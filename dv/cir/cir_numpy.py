#!/usr/bin/env python3
# ============================================================================
# cir_numpy.py  NumPy model of the CIR accumulator arithmetic
# ============================================================================

import dataclasses

import numpy as np

# ============================================================================
# Ranges and constants
# ============================================================================

CODE_MAX     = 127
SPACING_MAX  = 16
PERIOD_MIN   = 64
PERIOD_MAX   = 2048
SYMBOLS_MAX  = 4096
NOISE_LOG2   = 10
SEARCH_MAX   = 1023
FACTOR_MAX   = 65535
PEAK_MAX     = 255

SAMPLE_BITS  = 12
ACC_BITS     = 24
CIR_BITS     = 32
SCALED_BITS  = 18
POWER_MAX    = 1 << 35
THRESH_BITS  = 44
FRAC_BITS    = 16
TS_BITS      = 80

DONE_FIXED   = 200


@dataclasses.dataclass(frozen=True)
class Config:
    code: tuple
    spacing: int
    symbols: int
    noise_start: int
    noise_log2: int
    search: int
    noise_factor: int
    peak_factor: int
    t0: int = 96

    @property
    def length(self):
        return len(self.code)

    @property
    def pulse_spacing(self):
        return 4 * self.spacing

    @property
    def period(self):
        return self.length * self.pulse_spacing


@dataclasses.dataclass
class Result:
    valid: int = 1
    not_found: int = 0
    edge_at_start: int = 0
    scale: int = 0
    t0: int = 0
    peak_index: int = 0
    peak_power: int = 0
    noise: int = 0
    threshold: int = 0
    edge_index: int = 0
    edge_power: int = 0
    before_power: int = 0
    edge_frac: int = 0
    ts_int: int = 0
    ts_frac: int = 0

    def items(self):
        return dataclasses.asdict(self).items()


# ============================================================================
# Parameter check
# ============================================================================

def config_errors(config):
    errors = []
    if not 1 <= config.length <= CODE_MAX:
        errors.append(f"K = {config.length}")
    if any(c not in (-1, 0, 1) for c in config.code):
        errors.append("code entry not ternary")
    if not 1 <= config.spacing <= SPACING_MAX:
        errors.append(f"S = {config.spacing}")
    if not PERIOD_MIN <= config.period <= PERIOD_MAX:
        errors.append(f"P = {config.period}")
    if not 1 <= config.symbols <= SYMBOLS_MAX:
        errors.append(f"N = {config.symbols}")
    if not 0 <= config.noise_start < config.period:
        errors.append(f"NS = {config.noise_start}")
    if not (0 <= config.noise_log2 <= NOISE_LOG2 and (1 << config.noise_log2) <= config.period):
        errors.append(f"NL = {config.noise_log2}")
    if not 1 <= config.search <= min(SEARCH_MAX, config.period // 2):
        errors.append(f"W = {config.search}")
    if not 0 <= config.noise_factor <= FACTOR_MAX:
        errors.append(f"NF = {config.noise_factor}")
    if not 0 <= config.peak_factor <= PEAK_MAX:
        errors.append(f"PF = {config.peak_factor}")
    if config.t0 % 4:
        errors.append(f"t0 = {config.t0}")
    return errors


def timing(config):
    """Clock of the last accumulated word and of DONE."""
    k, s, w = config.length, config.spacing, config.search
    m_last = config.t0 // 4 + config.symbols * config.period // 4 - 1
    t_done = 3 * k * s - s - k + (w + 4) // 4 + DONE_FIXED
    return m_last, m_last + t_done


def _check_signed(name, values, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    if values.size and (values.min() < low or values.max() > high):
        raise OverflowError(f"{name} leaves {bits} bits")


# ============================================================================
# Arithmetic
# ============================================================================

def accumulate(x_i, x_q, config):
    shape = (config.symbols, config.period)
    acc_i = np.asarray(x_i, dtype=np.int64).reshape(shape).sum(axis=0)
    acc_q = np.asarray(x_q, dtype=np.int64).reshape(shape).sum(axis=0)
    _check_signed("A", acc_i, ACC_BITS)
    _check_signed("A", acc_q, ACC_BITS)
    return acc_i, acc_q


def correlate(acc, config):
    h = np.zeros(config.period, dtype=np.int64)
    for i, c in enumerate(config.code):
        if c:
            # np.roll by -k gives A((tau + k) mod P) at tau
            h += c * np.roll(acc, -i * config.pulse_spacing)
    _check_signed("h", h, CIR_BITS)
    return h


def scale_of(h_i, h_q):
    magnitude = np.bitwise_or.reduce(np.concatenate((h_i ^ (h_i >> 31), h_q ^ (h_q >> 31))))
    return max(0, int(magnitude).bit_length() - (SCALED_BITS - 1))


def power_of(h_i, h_q, scale):
    scaled_i = h_i >> scale
    scaled_q = h_q >> scale
    _check_signed("h'", scaled_i, SCALED_BITS)
    _check_signed("h'", scaled_q, SCALED_BITS)
    power = scaled_i * scaled_i + scaled_q * scaled_q
    assert int(power.max()) <= POWER_MAX
    return power


def detect(power, config, result):
    period = config.period

    # peak, lowest index on ties
    result.peak_index = int(np.argmax(power))
    result.peak_power = int(power[result.peak_index])

    # noise mean over the cyclic window
    taps = (config.noise_start + np.arange(1 << config.noise_log2)) % period
    result.noise = int(power[taps].sum()) >> config.noise_log2

    # threshold
    threshold = max(config.noise_factor * result.noise // 256,
                    config.peak_factor * result.peak_power // 256)
    assert threshold < (1 << THRESH_BITS)
    result.threshold = threshold

    if result.peak_power == 0 or threshold > result.peak_power:
        result.not_found = 1
        return

    # edge search back from the peak
    window = (result.peak_index - config.search + np.arange(config.search + 1)) % period
    first = int(np.flatnonzero(power[window] >= threshold)[0])
    edge = int(window[first])
    edge_power = int(power[edge])
    before = int(power[(edge - 1) % period])
    if before < threshold:
        fraction = ((edge_power - threshold) << FRAC_BITS) // (edge_power - before)
    else:
        assert first == 0
        fraction = 0
        result.edge_at_start = 1
    assert 0 <= fraction < (1 << FRAC_BITS)

    result.edge_index = edge
    result.edge_power = edge_power
    result.before_power = before
    result.edge_frac = fraction

    # 64.16 timestamp
    position = ((edge << FRAC_BITS) - fraction) % (period << FRAC_BITS)
    stamp = ((config.t0 << FRAC_BITS) + position) % (1 << TS_BITS)
    result.ts_int = stamp >> FRAC_BITS
    result.ts_frac = stamp & ((1 << FRAC_BITS) - 1)


def run(config, x_i, x_q):
    """Results and CIR of one run; x holds N P samples from x(t0) on."""
    if config_errors(config):
        raise ValueError("; ".join(config_errors(config)))
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    assert x_i.size == x_q.size == config.symbols * config.period
    _check_signed("x", x_i, SAMPLE_BITS)
    _check_signed("x", x_q, SAMPLE_BITS)

    acc_i, acc_q = accumulate(x_i, x_q, config)
    h_i = correlate(acc_i, config)
    h_q = correlate(acc_q, config)

    result = Result(t0=config.t0)
    result.scale = scale_of(h_i, h_q)
    power = power_of(h_i, h_q, result.scale)
    detect(power, config, result)
    return result, h_i, h_q


# ============================================================================
# Result registers
# ============================================================================

def registers(result):
    low = 0xFFFFFFFF
    return {
        "RESULT":        result.valid | result.not_found << 1 | result.edge_at_start << 2,
        "SCALE":         result.scale,
        "T0_LO":         result.t0 & low,
        "T0_HI":         result.t0 >> 32 & low,
        "PEAK_INDEX":    result.peak_index,
        "PEAK_LO":       result.peak_power & low,
        "PEAK_HI":       result.peak_power >> 32 & 0xF,
        "NOISE_LO":      result.noise & low,
        "NOISE_HI":      result.noise >> 32 & 0xF,
        "THRESH_LO":     result.threshold & low,
        "THRESH_HI":     result.threshold >> 32 & 0xFFF,
        "EDGE_INDEX":    result.edge_index,
        "EDGE_POWER_LO": result.edge_power & low,
        "EDGE_POWER_HI": result.edge_power >> 32 & 0xF,
        "BEFORE_LO":     result.before_power & low,
        "BEFORE_HI":     result.before_power >> 32 & 0xF,
        "EDGE_FRAC":     result.edge_frac,
        "TS_FRAC":       result.ts_frac,
        "TS_LO":         result.ts_int & low,
        "TS_HI":         result.ts_int >> 32 & low,
    }
