# DDNP detector models

import argparse
import math
import sys
import time
from dataclasses import dataclass

import numpy as np

PATTERNS = 32
STATES = 16
WINDOW = 64
MEAN_BITS = 11
TAP_BITS = 12
VARIANCE_BITS = 24
ERROR_LIMIT = 4095
LOG_TERM_LIMIT = 1023
LLR_LIMIT = 31
MAGNITUDE_LIMIT = 63
PRIOR_MIN = -32
PRIOR_MAX = 31
SCALE_ROUND = 512
SCALE_SHIFT = 10

PATTERN = np.arange(PATTERNS)
NEWEST = PATTERN & 1
FROM_STATE = PATTERN >> 1
TO_STATE = PATTERN & (STATES - 1)
OLDEST_ZERO = np.arange(STATES) >> 1
OLDEST_ONE = OLDEST_ZERO | 8
NEXT_ZERO = (np.arange(STATES) & 7) << 1
NEXT_ONE = NEXT_ZERO | 1


@dataclass(frozen=True)
class Params:
    # D, C (cap of the quadratic term), A, w, S_a and S_o
    cost_shift: int = 7
    cost_cap: int = 4095
    prior_cap: int = 2048
    metric_bits: int = 16
    prior_scale: int = 1024
    output_scale: int = 16

    # Fraction bits of the whitened error, 5 as specified
    error_fraction: int = 5

    # Saturation of the whitened error magnitude, in its own units
    error_limit: int = 8191

    # L, the largest log term
    log_term_limit: int = LOG_TERM_LIMIT

    def channel_cap(self):
        """C + L, the largest channel cost."""
        return self.cost_cap + self.log_term_limit

    def validate(self):
        channel = self.channel_cap()
        half = 1 << (self.metric_bits - 1)
        if min(self.cost_cap, self.prior_cap, self.log_term_limit) < 0:
            raise ValueError("C=%d L=%d A=%d must not be negative"
                             % (self.cost_cap, self.log_term_limit, self.prior_cap))
        if not 4 * (channel + self.prior_cap) < half or not 5 * channel + self.prior_cap < half:
            raise ValueError("C=%d L=%d A=%d do not fit %d-bit metrics"
                             % (self.cost_cap, self.log_term_limit, self.prior_cap, self.metric_bits))
        if not 0 <= self.prior_scale < 4096:
            raise ValueError("S_a %d does not fit Q8.4" % self.prior_scale)
        if not 0 <= self.output_scale < 256:
            raise ValueError("S_o %d does not fit 8 bits" % self.output_scale)
        if not 0 <= self.cost_shift <= 16:
            raise ValueError("D %d out of range" % self.cost_shift)
        if not 2 <= self.error_fraction <= 6:
            raise ValueError("error fraction %d out of range" % self.error_fraction)
        return self

    def cost_lsb(self):
        return 2.0 ** -self.cost_shift

    def llr_lsb_nats(self):
        return (1 << SCALE_SHIFT) / max(self.output_scale, 1) * self.cost_lsb()

    def prior_lsb_nats(self):
        return self.prior_scale / 16.0 * self.cost_lsb()


DEFAULT_PARAMS = Params()


@dataclass
class Coefficients:
    means: np.ndarray
    taps: np.ndarray
    variances: np.ndarray

    def validate(self):
        mean_limit = 1 << (MEAN_BITS - 1)
        tap_limit = 1 << (TAP_BITS - 1)
        if self.means.shape != (PATTERNS, 3) or self.taps.shape != (PATTERNS, 2) or self.variances.shape != (PATTERNS,):
            raise ValueError("coefficient arrays have the wrong shape")
        if np.any(self.means < -mean_limit) or np.any(self.means >= mean_limit):
            raise ValueError("mean code outside signed %d bits" % MEAN_BITS)
        if np.any(self.taps < -tap_limit) or np.any(self.taps >= tap_limit):
            raise ValueError("tap code outside signed %d bits" % TAP_BITS)
        if np.any(self.variances < 0) or np.any(self.variances >= 1 << VARIANCE_BITS):
            raise ValueError("variance code outside 0..2^%d-1" % VARIANCE_BITS)
        return self

    def values(self):
        """Exact real values of the codes."""
        return self.means / 4.0, self.taps / 1024.0, self.variances / 256.0


def quantize_bank(bank):
    """Round a floating bank to the detector codes."""
    mean_limit = 1 << (MEAN_BITS - 1)
    tap_limit = 1 << (TAP_BITS - 1)
    context = np.stack([PATTERN & 7, (PATTERN >> 1) & 7, (PATTERN >> 2) & 7], axis=1)
    means = np.clip(np.floor(4.0 * bank.means[context] + 0.5), -mean_limit, mean_limit - 1)
    taps = np.clip(np.floor(1024.0 * bank.taps + 0.5), -tap_limit, tap_limit - 1)
    variances = np.clip(np.floor(256.0 * bank.variances + 0.5), 1, (1 << VARIANCE_BITS) - 1)
    return Coefficients(means=means.astype(np.int64), taps=taps.astype(np.int64),
                        variances=variances.astype(np.int64)).validate()


def round_half_up(value):
    return int(math.floor(value + 0.5))


def reciprocal_table():
    return np.array([round_half_up(256.0 / (1.0 + (2 * i + 1) / 256.0)) for i in range(128)], dtype=np.int64)


def log_table(cost_shift):
    scale = 16.0 * (1 << cost_shift) * 0.5
    return np.array([round_half_up(scale * math.log(1.0 + (2 * i + 1) / 256.0)) for i in range(128)], dtype=np.int64)


def log2_constant(cost_shift):
    return round_half_up(16.0 * (1 << cost_shift) * 0.5 * math.log(2.0))


def variance_terms(variances, cost_shift, error_fraction=5, log_term_limit=LOG_TERM_LIMIT):
    """Reciprocal multiplier, shift and log term of every variance code."""
    extra = 2 * (error_fraction - 2)
    recip = reciprocal_table()
    logs = log_table(cost_shift)
    kln2 = log2_constant(cost_shift)
    multiplier = np.zeros(len(variances), dtype=np.int64)
    shift = np.zeros(len(variances), dtype=np.int64)
    log_term = np.zeros(len(variances), dtype=np.int64)
    for entry, code in enumerate(int(v) for v in variances):
        msb = max(code.bit_length() - 1, 0)
        # Left-align codes under 128 so that the index is still the 7 bits below the msb.
        index = ((code << 7) >> msb) & 127
        multiplier[entry] = recip[index]
        shift[entry] = min(max(msb + 5 + extra - cost_shift, 0), 31 + extra)
        log_term[entry] = min(max(0, (logs[index] + (msb - 8) * kln2 + 8) >> 4), log_term_limit)
    return multiplier, shift, log_term


def erased_steps(erased):
    """True where any of the bits k-4..k is erased."""
    erased = np.asarray(erased, dtype=bool)
    hit = erased.copy()
    for age in range(1, 5):
        hit[age:] |= erased[:-age]
    return hit


def branch_costs(samples, erased, coefficients, params):
    """Fixed-point channel cost of every step and pattern."""
    samples4 = 4 * np.asarray(samples, dtype=np.int64)
    count = len(samples4)
    means = coefficients.means
    taps = coefficients.taps

    # Noise of the three samples, with zero noise before the sector
    noise0 = samples4[:, None] - means[None, :, 0]
    noise1 = np.zeros((count, PATTERNS), dtype=np.int64)
    noise2 = np.zeros((count, PATTERNS), dtype=np.int64)
    noise1[1:] = samples4[:-1, None] - means[None, :, 1]
    noise2[2:] = samples4[:-2, None] - means[None, :, 2]

    # Whiten to Q.2 as specified, or finer for the study, and square
    extra = params.error_fraction - 2
    prediction = taps[None, :, 0] * noise1 + taps[None, :, 1] * noise2
    error = (noise0 << extra) - ((prediction + (512 >> extra)) >> (10 - extra))
    magnitude = np.minimum(np.abs(error), params.error_limit)
    square = magnitude * magnitude

    # Scale by the reciprocal variance, cap, and add the log term
    multiplier, shift, log_term = variance_terms(coefficients.variances, params.cost_shift, params.error_fraction,
                                                 params.log_term_limit)
    cost = np.minimum(params.cost_cap, (square * multiplier[None, :]) >> shift[None, :]) + log_term[None, :]

    cost[erased_steps(erased)] = 0
    return cost


def prior_terms(priors, params):
    """Capped a-priori magnitude a and its signed value."""
    priors = np.asarray(priors, dtype=np.int64)
    magnitude = np.minimum(params.prior_cap, (np.abs(priors) * params.prior_scale) >> 4)
    return magnitude, np.sign(priors) * magnitude


def branch_gammas(costs, priors, params):
    magnitude, signed = prior_terms(priors, params)
    gamma = costs.copy()
    gamma[:, NEWEST == 1] += np.where(priors > 0, magnitude, 0)[:, None]
    gamma[:, NEWEST == 0] += np.where(priors < 0, magnitude, 0)[:, None]
    return gamma, signed


class Metrics:
    """Add-compare-select on plain or w-bit modulo metrics."""

    def __init__(self, metric_bits=None):
        self.bits = metric_bits
        if metric_bits is not None:
            self.mask = (1 << metric_bits) - 1
            self.half = 1 << (metric_bits - 1)

    def wrap(self, value):
        return value if self.bits is None else value & self.mask

    def signed(self, value):
        return value if self.bits is None else ((value + self.half) & self.mask) - self.half

    def select(self, first, second):
        if self.bits is None:
            return np.minimum(first, second)
        first = first & self.mask
        second = second & self.mask
        return np.where(self.signed(second - first) < 0, second, first)

    def forward(self, alpha, gamma):
        # Predecessors of state s differ in their oldest bit only
        return self.select(alpha[..., OLDEST_ZERO] + gamma[..., :16], alpha[..., OLDEST_ONE] + gamma[..., 16:])

    def backward(self, beta, gamma):
        return self.select(beta[..., NEXT_ZERO] + gamma[..., 0::2], beta[..., NEXT_ONE] + gamma[..., 1::2])


@dataclass
class Result:
    app: np.ndarray
    extrinsic: np.ndarray
    llr: np.ndarray
    magnitude: np.ndarray

    def decisions(self):
        return (self.app < 0).astype(np.uint8)


def output_llr(extrinsic, params):
    scaled = (np.asarray(extrinsic, dtype=np.int64) * params.output_scale + SCALE_ROUND) >> SCALE_SHIFT
    return np.clip(scaled, -LLR_LIMIT, LLR_LIMIT)


def app_magnitude(app, params):
    scaled = (np.abs(np.asarray(app, dtype=np.int64)) * params.output_scale + SCALE_ROUND) >> SCALE_SHIFT
    return np.minimum(MAGNITUDE_LIMIT, scaled)


def detect(samples, priors, erased, coefficients, params=DEFAULT_PARAMS, modular=True):
    """Bit-exact windowed max-log-MAP of one sector, all windows in parallel."""
    count = len(samples)
    windows = -(-count // WINDOW)
    steps = windows * WINDOW
    metrics = Metrics(params.metric_bits if modular else None)

    # Branch metrics, with flat padding past the sector end
    costs = branch_costs(samples, erased, coefficients, params)
    gamma, signed_prior = branch_gammas(costs, priors, params)
    padded = np.zeros((steps, PATTERNS), dtype=np.int64)
    padded[:count] = gamma
    gamma = padded.reshape(windows, WINDOW, PATTERNS)
    flat = np.zeros((1, WINDOW, PATTERNS), dtype=np.int64)

    # Forward acquisition over the previous window, then forward
    earlier = np.concatenate([flat, gamma[:-1]])
    alpha = np.zeros((windows, STATES), dtype=np.int64)
    for step in range(WINDOW):
        alpha = metrics.forward(alpha, earlier[:, step])
    alphas = np.empty((windows, WINDOW, STATES), dtype=np.int64)
    for step in range(WINDOW):
        alphas[:, step] = alpha
        alpha = metrics.forward(alpha, gamma[:, step])

    # Backward acquisition over the next window, then backward
    later = np.concatenate([gamma[1:], flat])
    beta = np.zeros((windows, STATES), dtype=np.int64)
    for step in reversed(range(WINDOW)):
        beta = metrics.backward(beta, later[:, step])
    betas = np.empty((windows, WINDOW, STATES), dtype=np.int64)
    for step in reversed(range(WINDOW)):
        betas[:, step] = beta
        beta = metrics.backward(beta, gamma[:, step])

    # Combine relative to state 0
    alphas = metrics.signed(alphas - alphas[..., :1]).reshape(steps, STATES)[:count]
    betas = metrics.signed(betas - betas[..., :1]).reshape(steps, STATES)[:count]
    total = alphas[:, FROM_STATE] + gamma.reshape(steps, PATTERNS)[:count] + betas[:, TO_STATE]
    app = total[:, NEWEST == 1].min(axis=1) - total[:, NEWEST == 0].min(axis=1)

    extrinsic = app - signed_prior
    return Result(app=app, extrinsic=extrinsic, llr=output_llr(extrinsic, params),
                  magnitude=app_magnitude(app, params))


def reference_costs(samples, erased, coefficients):
    """Double-precision e^2/(2 s2) + 0.5 ln s2 in nats."""
    means, taps, variances = coefficients.values()
    if np.any(variances <= 0.0):
        raise ValueError("the double-precision detector needs every variance above zero")
    values = np.asarray(samples, dtype=np.float64)
    count = len(values)
    noise0 = values[:, None] - means[None, :, 0]
    noise1 = np.zeros((count, PATTERNS))
    noise2 = np.zeros((count, PATTERNS))
    noise1[1:] = values[:-1, None] - means[None, :, 1]
    noise2[2:] = values[:-2, None] - means[None, :, 2]
    error = noise0 - taps[None, :, 0] * noise1 - taps[None, :, 1] * noise2
    cost = error ** 2 / (2.0 * variances[None, :]) + 0.5 * np.log(variances[None, :])
    cost[erased_steps(erased)] = 0.0
    return cost


def reference(sectors, coefficients, params=DEFAULT_PARAMS):
    """Double-precision max-log-MAP over whole sectors, no caps and no windows.

    Returns (app, extrinsic) in nats per sector. Sectors run side by side and the
    shorter ones are padded with flat steps, which leaves their APPs unchanged.
    """
    count = max(len(sector.samples) for sector in sectors)
    batch = len(sectors)
    gamma = np.zeros((count, batch, PATTERNS))
    signed = np.zeros((count, batch))
    prior_lsb = params.prior_lsb_nats()
    for column, sector in enumerate(sectors):
        length = len(sector.samples)
        prior = np.asarray(sector.priors, dtype=np.float64) * prior_lsb
        gamma[:length, column] = reference_costs(sector.samples, sector.erased, coefficients)
        gamma[:length, column, NEWEST == 1] += np.maximum(prior, 0.0)[:, None]
        gamma[:length, column, NEWEST == 0] += np.maximum(-prior, 0.0)[:, None]
        signed[:length, column] = prior

    metrics = Metrics(None)
    alphas = np.empty((count, batch, STATES))
    alpha = np.zeros((batch, STATES))
    for step in range(count):
        alphas[step] = alpha
        alpha = metrics.forward(alpha, gamma[step])
        alpha -= alpha.min(axis=1, keepdims=True)
    betas = np.empty((count, batch, STATES))
    beta = np.zeros((batch, STATES))
    for step in reversed(range(count)):
        betas[step] = beta
        beta = metrics.backward(beta, gamma[step])
        beta -= beta.min(axis=1, keepdims=True)

    total = alphas[:, :, FROM_STATE] + gamma + betas[:, :, TO_STATE]
    app = total[:, :, NEWEST == 1].min(axis=2) - total[:, :, NEWEST == 0].min(axis=2)
    extrinsic = app - signed
    return [(app[:len(s.samples), c], extrinsic[:len(s.samples), c]) for c, s in enumerate(sectors)]


def quantized_reference_llr(extrinsic_nats, params):
    """Reference extrinsic LLR on the output scale and clamp of the detector."""
    scaled = np.asarray(extrinsic_nats) * (1 << params.cost_shift) * params.output_scale / (1 << SCALE_SHIFT)
    return np.clip(np.floor(scaled + 0.5), -LLR_LIMIT, LLR_LIMIT).astype(np.int64)


def detect_scalar(samples, priors, erased, coefficients, params):
    """Step-by-step model in plain integers, for checking detect() on short sectors."""
    count = len(samples)
    mask = (1 << params.metric_bits) - 1
    half = 1 << (params.metric_bits - 1)
    multiplier, shift, log_term = variance_terms(coefficients.variances, params.cost_shift, params.error_fraction,
                                                 params.log_term_limit)

    def signed(value):
        return ((value + half) & mask) - half

    def gamma(k, pattern):
        if k >= count:
            return 0
        cost = 0
        if not any(erased[k - age] for age in range(5) if k - age >= 0):
            m0, m1, m2 = (int(v) for v in coefficients.means[pattern])
            t1, t2 = (int(v) for v in coefficients.taps[pattern])
            n0 = 4 * int(samples[k]) - m0
            n1 = 4 * int(samples[k - 1]) - m1 if k >= 1 else 0
            n2 = 4 * int(samples[k - 2]) - m2 if k >= 2 else 0
            extra = params.error_fraction - 2
            e = (n0 << extra) - ((t1 * n1 + t2 * n2 + (512 >> extra)) >> (10 - extra))
            e = min(abs(e), params.error_limit)
            quadratic = (e * e * int(multiplier[pattern])) >> int(shift[pattern])
            cost = min(params.cost_cap, quadratic) + int(log_term[pattern])
        prior = int(priors[k])
        a = min(params.prior_cap, (abs(prior) * params.prior_scale) >> 4)
        if (prior > 0 and pattern & 1) or (prior < 0 and not pattern & 1):
            cost += a
        return cost

    def forward_step(alpha, k):
        result = []
        for state in range(STATES):
            best = None
            for oldest in range(2):
                pattern = (oldest << 4) | state
                candidate = (alpha[pattern >> 1] + gamma(k, pattern)) & mask
                if best is None or signed(candidate - best) < 0:
                    best = candidate
            result.append(best)
        return result

    def backward_step(beta, k):
        result = []
        for state in range(STATES):
            best = None
            for newest in range(2):
                pattern = (state << 1) | newest
                candidate = (beta[pattern & 15] + gamma(k, pattern)) & mask
                if best is None or signed(candidate - best) < 0:
                    best = candidate
            result.append(best)
        return result

    windows = -(-count // WINDOW)
    app = []
    for window in range(windows):
        start = window * WINDOW
        alpha = [0] * STATES
        if window > 0:
            for k in range(start - WINDOW, start):
                alpha = forward_step(alpha, k)
        alpha_at = []
        for k in range(start, start + WINDOW):
            alpha_at.append(alpha)
            alpha = forward_step(alpha, k)
        beta = [0] * STATES
        if window < windows - 1:
            for k in reversed(range(start + WINDOW, start + 2 * WINDOW)):
                beta = backward_step(beta, k)
        beta_after = [None] * WINDOW
        for k in reversed(range(start, start + WINDOW)):
            beta_after[k - start] = beta
            beta = backward_step(beta, k)
        for k in range(start, min(start + WINDOW, count)):
            a = alpha_at[k - start]
            b = beta_after[k - start]
            best = [None, None]
            for pattern in range(PATTERNS):
                total = signed(a[pattern >> 1] - a[0]) + gamma(k, pattern) + signed(b[pattern & 15] - b[0])
                if best[pattern & 1] is None or total < best[pattern & 1]:
                    best[pattern & 1] = total
            app.append(best[1] - best[0])
    return np.array(app, dtype=np.int64)


def random_case(rng, count):
    """Random coefficients and samples, either arbitrary codes or a noisy target response."""
    erased = np.zeros(count, dtype=bool)
    if rng.random() < 0.5:
        start = int(rng.integers(0, count))
        erased[start:start + int(rng.integers(1, 80))] = True
    priors = np.where(rng.random(count) < 0.5, rng.integers(PRIOR_MIN, PRIOR_MAX + 1, count), 0)

    # Arbitrary codes over their full ranges
    if rng.random() < 0.5:
        means = rng.integers(-1024, 1024, (PATTERNS, 3))
        taps = rng.integers(-2048, 2048, (PATTERNS, 2))
        variances = np.exp(rng.uniform(0.0, math.log(1 << VARIANCE_BITS), PATTERNS)).astype(np.int64) - 1
        coefficients = Coefficients(means, taps, variances).validate()
        return rng.integers(-128, 128, count), priors, erased, coefficients

    # Noisy response of a random 3-tap target
    target = rng.integers(-40, 41, 3)
    sigma = rng.uniform(2.0, 20.0)
    bits = rng.integers(0, 2, count + 2)
    symbols = 2 * bits - 1
    ideal = target[0] * symbols[2:] + target[1] * symbols[1:-1] + target[2] * symbols[:-2]
    samples = np.clip(np.round(ideal + rng.normal(0.0, sigma, count)), -128, 127).astype(np.int64)
    context = np.stack([PATTERN & 7, (PATTERN >> 1) & 7, (PATTERN >> 2) & 7], axis=1)
    mean_of = np.array([sum(target[age] * (2 * ((c >> age) & 1) - 1) for age in range(3)) for c in range(8)])
    means = 4 * mean_of[context] + rng.integers(-4, 5, (PATTERNS, 3))
    taps = rng.integers(-900, 901, (PATTERNS, 2))
    variances = np.floor(256 * sigma ** 2 * rng.uniform(0.5, 2.0, PATTERNS)).astype(np.int64)
    return samples, priors, erased, Coefficients(means, taps, variances).validate()


def random_params(rng):
    """Legal parameters, with C + L + A at its largest, C + L anywhere in its range and L at most 1023."""
    metric_bits = int(rng.integers(12, 18))
    half = 1 << (metric_bits - 1)
    total = (half - 1) // 4
    channel = int(rng.integers(0, (half - 1 - total) // 4 + 1))
    log_term_limit = int(rng.integers(0, min(channel, LOG_TERM_LIMIT) + 1))
    return Params(cost_shift=int(rng.integers(0, 9)), cost_cap=channel - log_term_limit,
                  prior_cap=total - channel, metric_bits=metric_bits, prior_scale=int(rng.integers(0, 1024)),
                  output_scale=int(rng.integers(0, 256)), error_fraction=int(rng.choice((2, 3, 4, 5, 5))),
                  log_term_limit=log_term_limit).validate()


def selftest(cases, seed):
    """Compare detect() with the step-by-step model and with unbounded metrics."""
    rng = np.random.default_rng(seed)
    failures = 0
    for case in range(cases):
        params = random_params(rng)
        count = 2 * int(rng.integers(1, 150))
        samples, priors, erased, coefficients = random_case(rng, count)
        fast = detect(samples, priors, erased, coefficients, params)
        plain = detect(samples, priors, erased, coefficients, params, modular=False)
        slow = detect_scalar(samples, priors, erased, coefficients, params)
        same = np.array_equal(fast.app, slow) and np.array_equal(fast.app, plain.app)
        failures += not same
        print("case %2d  bits %3d  D %d  w %d  C %5d  L %4d  A %5d  Q.%d  %s" % (
            case, count, params.cost_shift, params.metric_bits, params.cost_cap, params.log_term_limit,
            params.prior_cap, params.error_fraction, "ok" if same else "MISMATCH"), flush=True)
    print("%d passed, %d failed" % (cases - failures, failures))
    return failures


def main(argv=None):
    parser = argparse.ArgumentParser(description="Detector model checks.")
    parser.add_argument("--selftest", action="store_true", help="compare the vectorized and step-by-step models")
    parser.add_argument("--cases", type=int, default=20)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timing", action="store_true", help="time one 40,960-bit sector")
    args = parser.parse_args(argv)
    if not args.selftest and not args.timing:
        parser.error("nothing to do")
    if args.timing:
        rng = np.random.default_rng(args.seed)
        samples, priors, erased, coefficients = random_case(rng, 40960)
        begin = time.time()
        detect(samples, priors, erased, coefficients, DEFAULT_PARAMS)
        print("40,960-bit sector in %.2f s" % (time.time() - begin))
    if args.selftest:
        return 1 if selftest(args.cases, args.seed) else 0
    return 0


if __name__ == "__main__":
    sys.exit(main())
