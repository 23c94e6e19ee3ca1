# Two-reader perpendicular channel

import argparse
import math
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

SAMPLE_MIN = -128
SAMPLE_MAX = 127

# Transitions further than SPAN bits from an instant are taken as settled.
SPAN = 12

# Random bits written ahead of the preamble and after the postamble
LEAD_BITS = 64
TAIL_BITS = 64

PREAMBLE_UNIT = (1, 1, 0, 0)
DEFAULT_SYNC = "1110001011010010"
POSTAMBLE = (1, 1, 0, 0) * 4

TRACKS = ("lower", "main", "upper")


@dataclass(frozen=True)
class ChannelConfig:
    # PW50, jitter and adjacent-track phase in bit periods, width variation relative to PW50
    density: float = 2.0
    jitter: float = 0.04
    width_variation: float = 0.04

    # Cross-track geometry in track pitches, main track centred on zero
    read_width: float = 1.00
    edge_width: float = 0.12
    offsets: tuple = (0.20, -0.20)

    # Down-track lag of reader 2 behind reader 1, in bit periods
    reader_lag: float = 5.3

    # Saturation level over electronic noise rms, per reader
    snr_db: float = 20.0

    # Sampling: ratio is the programmed symbol period in sample periods
    ratio: float = 1.067
    offset: float = 0.0
    phase: float = 0.0
    adc_gain: float = 64.0

    # Sector format in bits
    preamble_bits: int = 256
    sync: str = DEFAULT_SYNC
    data_bits: int = 40960


@dataclass
class ReadGate:
    config: ChannelConfig
    bits: np.ndarray
    adjacent: dict
    samples: np.ndarray
    data_start: int
    skew: float
    period: float

    def symbol_position(self, symbols):
        """Sample position of each symbol centre on reader 1."""
        return np.asarray(symbols, dtype=np.float64) * self.period - self.config.phase

    def symbol_time(self, positions):
        """Symbol time of reader 1 sample positions."""
        return (np.asarray(positions, dtype=np.float64) + self.config.phase) / self.period


def erf(x):
    # Abramowitz and Stegun 7.1.26, absolute error under 1.5e-7
    sign = np.sign(x)
    x = np.abs(x)
    t = 1.0 / (1.0 + 0.3275911 * x)
    poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741
           + t * (-1.453152027 + t * 1.061405429))))
    return sign * (1.0 - poly * np.exp(-x * x))


def sensitivity_integral(x, config):
    """Integral of a reader's cross-track sensitivity from minus infinity to x, centred reader."""
    half = 0.5 * config.read_width
    scale = config.edge_width

    # Integrate the erf-edged flat top in closed form
    def ramp(u):
        return u * 0.5 * (1.0 + erf(u / scale)) + scale / math.sqrt(math.pi) * np.exp(-(u / scale) ** 2)
    return (ramp(np.asarray(x) + half) - ramp(np.asarray(x) - half)) / config.read_width


def track_weights(config):
    """Share of each track (lower, main, upper) in each reader, a centred reader over a wide track being 1."""
    weights = np.zeros((2, 3))
    edges = np.array([-1.5, -0.5, 0.5, 1.5])
    for reader, offset in enumerate(config.offsets):
        cumulative = sensitivity_integral(edges - offset, config)
        weights[reader] = np.diff(cumulative)
    return weights


def period_in_samples(config):
    return config.ratio * (1.0 + config.offset)


def sector_bits(config, data):
    preamble = np.resize(np.array(PREAMBLE_UNIT, dtype=np.int64), config.preamble_bits)
    sync = np.array([int(c) for c in config.sync], dtype=np.int64)
    return np.concatenate([preamble, sync, np.asarray(data, dtype=np.int64), np.array(POSTAMBLE)])


def level(bits, times, shift, width, config):
    """Readback of one track at the given bit times, bit k centred on time k, levels +-1."""
    symbols = 2.0 * bits - 1.0
    count = len(symbols)
    steps = np.zeros(count)
    steps[1:] = symbols[1:] - symbols[:-1]
    slope = 2.0 * math.sqrt(math.log(2.0)) / width

    # Sum the unsettled transitions on top of the settled level
    nearest = np.rint(times).astype(np.int64)
    signal = symbols[np.clip(nearest - SPAN - 1, 0, count - 1)].copy()
    for offset in range(-SPAN, SPAN + 1):
        source = nearest + offset
        valid = (source >= 1) & (source < count)
        source = np.clip(source, 0, count - 1)
        argument = slope[source] * (times - source + 0.5 - shift[source])
        signal += np.where(valid, steps[source] * 0.5 * (1.0 + erf(argument)), 0.0)
    return signal


def media(count, config, rng):
    shift = rng.normal(0.0, config.jitter, count)
    width = config.density * (1.0 + rng.normal(0.0, config.width_variation, count))
    return shift, np.maximum(width, 0.25 * config.density)


def quantize(values, gain):
    return np.clip(np.floor(gain * values + 0.5), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)


def read_gate(config, seed, data=None, extra_samples=0):
    """One read gate of both readers: ADC samples and the truth."""
    streams = np.random.SeedSequence(seed).spawn(6)
    data_rng, adjacent_rng, media_rng, noise1_rng, noise2_rng, phase_rng = (np.random.default_rng(s)
                                                                               for s in streams)
    if data is None:
        data = data_rng.integers(0, 2, config.data_bits)
    bits = sector_bits(config, data)
    count = len(bits)

    # Write the main track between random guard bits, and two adjacent tracks
    written = {"main": np.concatenate([data_rng.integers(0, 2, LEAD_BITS), bits,
                                       data_rng.integers(0, 2, TAIL_BITS)])}
    total = len(written["main"])
    adjacent = {}
    for name in ("lower", "upper"):
        written[name] = adjacent_rng.integers(0, 2, total)
        adjacent[name] = adjacent_rng.uniform(0.0, 1.0)
    shape = {name: media(total, config, media_rng) for name in TRACKS}

    # Sample both readers on one ADC clock
    period = period_in_samples(config)
    samples_count = int(math.floor((count + 4) * period - config.phase)) + extra_samples
    times = (np.arange(samples_count) + config.phase) / period
    weights = track_weights(config)
    lags = (0.0, config.reader_lag)
    sigma = 10.0 ** (-config.snr_db / 20.0)
    samples = np.zeros((2, samples_count), dtype=np.int64)
    for reader, noise_rng in enumerate((noise1_rng, noise2_rng)):
        signal = np.zeros(samples_count)
        for column, name in enumerate(TRACKS):
            phase = adjacent.get(name, 0.0)
            local = times - lags[reader] + LEAD_BITS - phase
            signal += weights[reader, column] * level(written[name], local, shape[name][0], shape[name][1], config)
        signal += noise_rng.normal(0.0, sigma, samples_count)
        samples[reader] = quantize(signal, config.adc_gain)

    return ReadGate(config=config, bits=bits.astype(np.uint8), adjacent=adjacent, samples=samples,
                    data_start=config.preamble_bits + len(config.sync), skew=config.reader_lag * period,
                    period=period)


def summary(config):
    weights = track_weights(config)
    lines = []
    for reader in range(2):
        shares = ", ".join("%s %.3f" % (name, weights[reader, column]) for column, name in enumerate(TRACKS))
        lines.append("reader %d at %+.2f TP: %s" % (reader + 1, config.offsets[reader], shares))
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description="Print the two-reader channel's track shares.")
    parser.add_argument("--snr", type=float, default=ChannelConfig.snr_db)
    args = parser.parse_args(argv)
    config = replace(ChannelConfig(), snr_db=args.snr)
    for line in summary(config):
        print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
