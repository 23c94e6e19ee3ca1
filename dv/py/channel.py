# Perpendicular media channel

import argparse
import functools
import math
import os
import sys
from dataclasses import dataclass, replace

import numpy as np

SAMPLE_MIN = -128
SAMPLE_MAX = 127
PRIOR_MIN = -32
PRIOR_MAX = 31
PATTERNS = 32

# Transitions further than SPAN bits from a sample are taken as settled.
SPAN = 12
GUARD = 40
EQUALIZER_TRAINING_BITS = 20000
EQUALIZER_SEED = 7

# White-noise channel and the reset values that the initialization pass reads
WHITE_SIGMA = 12.0
RESET_TARGET = (16, 32, 16)
RESET_INIT_VAR = 0x8378
MEAN_FIELD_SHIFT = 14
CODE_SHIFT = 12


@dataclass(frozen=True)
class ChannelConfig:
    # PW50 and jitter in bit periods, width variation relative to PW50
    density: float = 2.0
    jitter: float = 0.2
    width_variation: float = 0.04

    # Saturation level over electronic noise rms
    snr_db: float = 28.0

    # Pops per bit, peak offset relative to the saturation level, decay in bits
    pop_rate: float = 2.5e-5
    pop_amplitude: float = 0.4
    pop_decay: float = 48.0

    target: tuple = (16, 32, 16)
    equalizer_taps: int = 15


@dataclass
class Sector:
    bits: np.ndarray
    samples: np.ndarray
    priors: np.ndarray
    erased: np.ndarray
    tag: int = 0
    training: bool = False

    def __len__(self):
        return len(self.bits)


@dataclass
class Bank:
    means: np.ndarray
    taps: np.ndarray
    variances: np.ndarray


def erf(x):
    # Abramowitz and Stegun 7.1.26, absolute error under 1.5e-7
    sign = np.sign(x)
    x = np.abs(x)
    t = 1.0 / (1.0 + 0.3275911 * x)
    poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741
           + t * (-1.453152027 + t * 1.061405429))))
    return sign * (1.0 - poly * np.exp(-x * x))


def noise_sigma(config):
    return 10.0 ** (-config.snr_db / 20.0)


def readback(bits, config, media_rng, noise_rng, pop_rng=None):
    # Sample r(t) at bit centres, with levels +-1 and one erf step per transition
    symbols = 2.0 * bits - 1.0
    count = len(symbols)
    steps = np.zeros(count)
    steps[1:] = symbols[1:] - symbols[:-1]

    # Draw per-transition media noise
    shift = media_rng.normal(0.0, config.jitter, count)
    width = config.density * (1.0 + media_rng.normal(0.0, config.width_variation, count))
    width = np.maximum(width, 0.25 * config.density)
    slope = 2.0 * math.sqrt(math.log(2.0)) / width

    # Sum the unsettled transitions on top of the settled level
    index = np.arange(count)
    signal = symbols[np.maximum(index - SPAN - 1, 0)].copy()
    for offset in range(-SPAN, SPAN + 1):
        source = index - offset
        valid = (source >= 1) & (source < count)
        source = np.clip(source, 0, count - 1)
        argument = slope[source] * (offset + 0.5 - shift[source])
        signal += np.where(valid, steps[source] * 0.5 * (1.0 + erf(argument)), 0.0)

    # Add electronic noise
    signal += noise_rng.normal(0.0, noise_sigma(config), count)

    # Add baseline pops
    if pop_rng is not None and config.pop_rate > 0.0:
        starts = np.flatnonzero(pop_rng.random(count) < config.pop_rate)
        for start in starts:
            amplitude = config.pop_amplitude * pop_rng.uniform(0.5, 1.0) * pop_rng.choice((-1.0, 1.0))
            tail = np.arange(count - start)
            signal[start:] += amplitude * np.exp(-tail / config.pop_decay)
    return signal


def ideal_samples(bits, target):
    symbols = 2.0 * bits - 1.0
    ideal = target[0] * symbols
    ideal[1:] += target[1] * symbols[:-1]
    ideal[2:] += target[2] * symbols[:-2]
    return ideal


@functools.lru_cache(maxsize=16)
def equalizer(config):
    """Least-squares FIR from readback to the target, in sample LSBs."""
    seeds = np.random.SeedSequence([EQUALIZER_SEED, 0]).spawn(3)
    bits_rng, media_rng, noise_rng = (np.random.default_rng(s) for s in seeds)
    bits = bits_rng.integers(0, 2, EQUALIZER_TRAINING_BITS).astype(np.int64)
    signal = readback(bits, config, media_rng, noise_rng)
    desired = ideal_samples(bits, config.target)

    # Try every delay and keep the smallest residual
    taps = config.equalizer_taps
    rows = np.arange(GUARD, EQUALIZER_TRAINING_BITS - GUARD)
    best = None
    for delay in range(taps + 3):
        matrix = signal[rows[:, None] + delay - np.arange(taps)[None, :]]
        coefficients, _, _, _ = np.linalg.lstsq(matrix, desired[rows], rcond=None)
        residual = np.mean((matrix @ coefficients - desired[rows]) ** 2)
        if best is None or residual < best[0]:
            best = (residual, delay, coefficients)
    return best[1], best[2]


def equalize(signal, config):
    delay, coefficients = equalizer(config)
    full = np.convolve(signal, coefficients)
    return full[delay:delay + len(signal)]


def quantize_samples(values):
    return np.clip(np.floor(values + 0.5), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)


def make_sector(config, length, seed, bits=None, prior_mean=0.0, prior_lsb=0.5,
                tag=0, training=False):
    """Write one sector of `length` bits; priors stay zero unless prior_mean > 0 (nats)."""
    streams = np.random.SeedSequence(seed).spawn(5)
    bits_rng, media_rng, noise_rng, pop_rng, prior_rng = (np.random.default_rng(s) for s in streams)

    # Place the sector between random guard bits
    if bits is None:
        bits = bits_rng.integers(0, 2, length)
    bits = np.asarray(bits, dtype=np.int64)
    if len(bits) != length:
        raise ValueError("bits has %d entries, expected %d" % (len(bits), length))
    taps = config.equalizer_taps
    guard = GUARD + taps
    written = np.concatenate([bits_rng.integers(0, 2, guard), bits, bits_rng.integers(0, 2, guard)])

    # Read back, equalize and quantize
    signal = readback(written, config, media_rng, noise_rng, pop_rng)
    samples = quantize_samples(equalize(signal, config))[guard:guard + length]

    priors = draw_priors(bits, prior_mean, prior_lsb, prior_rng)
    return Sector(bits=bits.astype(np.uint8), samples=samples, priors=priors,
                  erased=np.zeros(length, dtype=bool), tag=int(tag), training=bool(training))


def draw_priors(bits, prior_mean, prior_lsb, rng):
    """A-priori LLRs from a consistent Gaussian of mean prior_mean nats, or zeros when it is 0."""
    priors = np.zeros(len(bits), dtype=np.int64)
    if prior_mean > 0.0:
        nats = (1.0 - 2.0 * bits) * prior_mean + rng.normal(0.0, math.sqrt(2.0 * prior_mean), len(bits))
        priors = np.clip(np.floor(nats / prior_lsb + 0.5), PRIOR_MIN, PRIOR_MAX).astype(np.int64)
    return priors


def make_white_sector(target, length, seed, sigma=WHITE_SIGMA, prior_mean=0.0, prior_lsb=0.5, tag=0):
    """Target response of random bits in white Gaussian noise, with a = -1 before the sector."""
    streams = np.random.SeedSequence([seed, 1]).spawn(3)
    bits_rng, noise_rng, prior_rng = (np.random.default_rng(s) for s in streams)
    bits = bits_rng.integers(0, 2, length).astype(np.int64)

    # Take the two bits before the sector as zeros
    ideal = ideal_samples(np.concatenate([[0, 0], bits]), target)[2:]
    samples = quantize_samples(ideal + noise_rng.normal(0.0, sigma, length))

    priors = draw_priors(bits, prior_mean, prior_lsb, prior_rng)
    return Sector(bits=bits.astype(np.uint8), samples=samples, priors=priors,
                  erased=np.zeros(length, dtype=bool), tag=int(tag))


def add_erasure(sector, start, length, offset=96):
    """Return a copy with an erased burst whose samples sit near the upper rail."""
    if start < 0 or length <= 0 or start + length > len(sector):
        raise ValueError("burst %d+%d does not fit a %d-bit sector" % (start, length, len(sector)))
    samples = sector.samples.copy()
    erased = sector.erased.copy()
    samples[start:start + length] = np.minimum(samples[start:start + length] + offset, SAMPLE_MAX)
    erased[start:start + length] = True
    return replace(sector, samples=samples, erased=erased)


def pattern_index(bits):
    """Pattern of every step k >= 4, with p[0] = b[k] and p[4] = b[k-4]."""
    bits = np.asarray(bits, dtype=np.int64)
    count = len(bits)
    pattern = np.zeros(count - 4, dtype=np.int64)
    for age in range(5):
        pattern |= bits[4 - age:count - age] << age
    return pattern


def usable_steps(sector):
    """Steps whose five pattern bits lie inside the sector and are not erased."""
    erased = sector.erased.astype(np.int64)
    window = np.zeros(len(sector) - 4, dtype=np.int64)
    for age in range(5):
        window += erased[4 - age:len(sector) - age]
    return np.flatnonzero(window == 0) + 4


def estimate_bank(sectors, shared=False):
    """Least-squares means, 2-tap predictors and error variances from known bits."""
    # Gather steps and their patterns
    patterns, current, previous, older = [], [], [], []
    for sector in sectors:
        steps = usable_steps(sector)
        samples = sector.samples.astype(np.float64)
        patterns.append(pattern_index(sector.bits)[steps - 4])
        current.append(samples[steps])
        previous.append(samples[steps - 1])
        older.append(samples[steps - 2])
    patterns = np.concatenate(patterns)
    current = np.concatenate(current)
    previous = np.concatenate(previous)
    older = np.concatenate(older)

    # Estimate the 3-bit conditional means
    means = np.zeros(8)
    for context in range(8):
        chosen = (patterns & 7) == context
        if not chosen.any():
            raise ValueError("no step with mean context %d" % context)
        means[context] = current[chosen].mean()

    # Form the noise seen by each pattern
    noise0 = current - means[patterns & 7]
    noise1 = previous - means[(patterns >> 1) & 7]
    noise2 = older - means[(patterns >> 2) & 7]
    regressors = np.stack([noise1, noise2], axis=1)

    taps = np.zeros((PATTERNS, 2))
    variances = np.zeros(PATTERNS)
    counts = np.bincount(patterns, minlength=PATTERNS)
    if shared:
        solution, _, _, _ = np.linalg.lstsq(regressors, noise0, rcond=None)
        residual = noise0 - regressors @ solution
        taps[:] = solution
        variances[:] = np.mean(residual ** 2)
    else:
        for pattern in range(PATTERNS):
            chosen = patterns == pattern
            if counts[pattern] < 16:
                raise ValueError("pattern %d seen %d times" % (pattern, counts[pattern]))
            solution, _, _, _ = np.linalg.lstsq(regressors[chosen], noise0[chosen], rcond=None)
            residual = noise0[chosen] - regressors[chosen] @ solution
            taps[pattern] = solution
            variances[pattern] = np.mean(residual ** 2)
    return Bank(means=means, taps=taps, variances=variances)


def noise_variance(sectors, target):
    """Variance of the samples about the ideal target response, taps off."""
    residuals = []
    for sector in sectors:
        steps = usable_steps(sector)
        ideal = ideal_samples(sector.bits, target)
        residuals.append(sector.samples[steps] - ideal[steps])
    return float(np.mean(np.concatenate(residuals) ** 2))


def ideal_bank(target, variance):
    """Pattern-independent bank: ideal means, taps off, one variance."""
    means = np.zeros(8)
    for context in range(8):
        symbols = [2 * ((context >> age) & 1) - 1 for age in range(3)]
        means[context] = sum(g * a for g, a in zip(target, symbols))
    return Bank(means=means, taps=np.zeros((PATTERNS, 2)), variances=np.full(PATTERNS, float(variance)))


def initial_coefficients(target=RESET_TARGET, variance_code=RESET_INIT_VAR):
    """Detector codes of the bank that an initialization pass loads from PR_TARGET and INIT_VAR."""
    import detector

    # Form M0, M1 and M2 from p[0..2], p[1..3] and p[2..4]
    means = np.zeros((PATTERNS, 3), dtype=np.int64)
    for pattern in range(PATTERNS):
        for column in range(3):
            symbols = [2 * ((pattern >> (column + age)) & 1) - 1 for age in range(3)]
            field = sum(int(g) * a for g, a in zip(target, symbols)) << MEAN_FIELD_SHIFT
            means[pattern, column] = (field + (1 << (CODE_SHIFT - 1))) >> CODE_SHIFT

    # Saturate to the mean code
    limit = 1 << (detector.MEAN_BITS - 1)
    means = np.clip(means, -limit, limit - 1)
    return detector.Coefficients(means=means, taps=np.zeros((PATTERNS, 2), dtype=np.int64),
                                 variances=np.full(PATTERNS, int(variance_code), dtype=np.int64)).validate()


def main(argv=None):
    # Import late because both modules import this one
    import detector
    import sectorio

    parser = argparse.ArgumentParser(description="Write channel sectors and the estimated coefficient bank.")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--sectors", type=int, default=2)
    parser.add_argument("--bits", type=int, default=40960)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snr", type=float, default=ChannelConfig.snr_db)
    parser.add_argument("--jitter", type=float, default=ChannelConfig.jitter)
    parser.add_argument("--width", type=float, default=ChannelConfig.width_variation)
    parser.add_argument("--pop-rate", type=float, default=ChannelConfig.pop_rate)
    parser.add_argument("--target", type=int, nargs=3, default=ChannelConfig.target)
    parser.add_argument("--prior-mean", type=float, default=0.0, help="a-priori LLR mean in nats (0 is off)")
    parser.add_argument("--erase", type=int, nargs=2, action="append", default=[],
                        metavar=("START", "LENGTH"), help="erasure burst, applied to every sector")
    parser.add_argument("--training", action="store_true")
    parser.add_argument("--training-sectors", type=int, default=2,
                        help="sectors used to estimate the coefficient bank")
    parser.add_argument("--white", type=float, metavar="SIGMA",
                        help="white Gaussian noise of SIGMA LSB rms on the target response instead of the "
                             "recording channel, with the bank of an initialization pass")
    parser.add_argument("--init-var", type=int, default=RESET_INIT_VAR, help="INIT_VAR code for --white")
    args = parser.parse_args(argv)

    config = replace(ChannelConfig(), snr_db=args.snr, jitter=args.jitter, width_variation=args.width,
                     pop_rate=args.pop_rate, target=tuple(args.target))
    os.makedirs(args.out, exist_ok=True)

    # Estimate the bank on separate seeds, or take the initialization pass's bank
    if args.white is not None:
        print("white noise of %.2f LSB, bank of an initialization pass with INIT_VAR %d"
              % (args.white, args.init_var), flush=True)
        coefficients = initial_coefficients(tuple(args.target), args.init_var)
    else:
        print("estimating the bank on %d training sectors" % args.training_sectors, flush=True)
        training = [make_sector(config, args.bits, 100000 + args.seed * 100 + index)
                    for index in range(args.training_sectors)]
        coefficients = detector.quantize_bank(estimate_bank(training))
    sectorio.write_coefficients(os.path.join(args.out, "coefficients.txt"), coefficients)

    # Write the sectors
    prior_lsb = detector.DEFAULT_PARAMS.prior_lsb_nats()
    for index in range(args.sectors):
        if args.white is not None:
            sector = make_white_sector(tuple(args.target), args.bits, args.seed + index, sigma=args.white,
                                       prior_mean=args.prior_mean, prior_lsb=prior_lsb, tag=index % 16)
            sector.training = args.training
        else:
            sector = make_sector(config, args.bits, args.seed + index, prior_mean=args.prior_mean,
                                 prior_lsb=prior_lsb, tag=index % 16, training=args.training)
        paths = []
        if args.erase:
            # Keep the clean sector too, because the erasure figures compare against it
            paths.append(os.path.join(args.out, "sector_%03d_clean.txt" % index))
            sectorio.write_sector(paths[-1], sector)
            for start, length in args.erase:
                sector = add_erasure(sector, start, length)
        paths.append(os.path.join(args.out, "sector_%03d.txt" % index))
        sectorio.write_sector(paths[-1], sector)
        print("wrote %s" % " ".join(paths), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
