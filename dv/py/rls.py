# Double-precision RLS of the coefficient bank

import argparse
import sys
from dataclasses import dataclass

import numpy as np

PATTERNS = 32
FIELDS = 9
FORGET_MIN = 6
FORGET_MAX = 12

# Fraction bits of the bank fields
TAP_FRACTION = 22
MEAN_FRACTION = 14
VARIANCE_FRACTION = 8
P_FRACTION = 32

FIELD_T1, FIELD_T2, FIELD_M0, FIELD_M1, FIELD_M2, FIELD_VAR, FIELD_P11, FIELD_P12, FIELD_P22 = range(FIELDS)
FIELD_NAMES = ("T1", "T2", "M0", "M1", "M2", "VAR", "P11", "P12", "P22")

# Register reset values of the controls that adaptation reads
RESET_TARGET = (16, 32, 16)
RESET_INIT_VAR = 0x8378
RESET_INIT_DELTA = 0x0200_0000
RESET_P_LIMIT = 0xFFFF_FFFF
RESET_VAR_FLOOR = 0x100
RESET_VAR_CEIL = 0xFF_FFFF

INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1


@dataclass(frozen=True)
class Limits:
    """Divergence limits and the P reset value, as register codes."""
    init_delta: int = RESET_INIT_DELTA
    p_limit: int = RESET_P_LIMIT
    var_floor: int = RESET_VAR_FLOOR
    var_ceil: int = RESET_VAR_CEIL


def forget_exponent(code):
    return min(max(int(code), FORGET_MIN), FORGET_MAX)


def symbol(bit):
    return 2 * int(bit) - 1


def ideal_means(pattern, target):
    """Noiseless y[k], y[k-1] and y[k-2] of a pattern, in sample units."""
    bits = [(pattern >> age) & 1 for age in range(5)]
    return [sum(target[tap] * symbol(bits[first + tap]) for tap in range(3)) for first in range(3)]


class Bank:
    """Per-pattern taps, means, variance and P times 2^K, all in double precision.

    The P fields of the hardware bank hold P times 2^K, so that their value does not move when K
    changes between sectors. The same scaled matrix is kept here and turned into P with the K of
    each update.
    """

    def __init__(self, taps, means, variances, scaled_p):
        self.taps = np.array(taps, dtype=np.float64).reshape(PATTERNS, 2)
        self.means = np.array(means, dtype=np.float64).reshape(PATTERNS, 3)
        self.variances = np.array(variances, dtype=np.float64).reshape(PATTERNS)
        self.scaled_p = np.array(scaled_p, dtype=np.float64).reshape(PATTERNS, 2, 2)

    @classmethod
    def initial(cls, target=RESET_TARGET, init_var=RESET_INIT_VAR, init_delta=RESET_INIT_DELTA):
        """The bank that an initialization pass loads, converted from the field formats."""
        means = [ideal_means(pattern, target) for pattern in range(PATTERNS)]
        delta = init_delta / 2.0 ** P_FRACTION
        return cls(np.zeros((PATTERNS, 2)), means, np.full(PATTERNS, init_var / 2.0 ** VARIANCE_FRACTION),
                   np.tile(delta * np.eye(2), (PATTERNS, 1, 1)))

    @classmethod
    def from_fields(cls, fields):
        """A bank from the nine fields of every pattern, as signed or unsigned integers."""
        fields = np.asarray(fields, dtype=np.float64).reshape(PATTERNS, FIELDS)
        scaled_p = np.empty((PATTERNS, 2, 2))
        scaled_p[:, 0, 0] = fields[:, FIELD_P11]
        scaled_p[:, 0, 1] = fields[:, FIELD_P12]
        scaled_p[:, 1, 0] = fields[:, FIELD_P12]
        scaled_p[:, 1, 1] = fields[:, FIELD_P22]
        return cls(fields[:, FIELD_T1:FIELD_T2 + 1] / 2.0 ** TAP_FRACTION,
                   fields[:, FIELD_M0:FIELD_M2 + 1] / 2.0 ** MEAN_FRACTION,
                   fields[:, FIELD_VAR] / 2.0 ** VARIANCE_FRACTION, scaled_p / 2.0 ** P_FRACTION)

    def copy(self):
        return Bank(self.taps, self.means, self.variances, self.scaled_p)

    def update(self, pattern, samples, forget, limits=Limits()):
        """One RLS update of a pattern from y[k], y[k-1], y[k-2]; returns True when it diverges."""
        k = forget_exponent(forget)
        step = 2.0 ** -k
        factor = 1.0 - step
        samples = np.asarray(samples, dtype=np.float64)

        # Noise, regressor and a-priori error
        noise = samples - self.means[pattern]
        regressor = noise[1:]
        error = noise[0] - self.taps[pattern] @ regressor

        # Gain and the new inverse correlation
        p = self.scaled_p[pattern] * step
        projected = p @ regressor
        quadratic = regressor @ projected
        gain = projected / (factor + quadratic)
        taps = self.taps[pattern] + gain * error
        p_new = (p - np.outer(gain, regressor @ p)) / factor
        scaled_p = p_new / step

        # Means and variance
        means = self.means[pattern] + step * noise
        variance = self.variances[pattern] + step * (error * error - self.variances[pattern])

        # Apply the divergence tests to the field values
        p_codes = scaled_p * 2.0 ** P_FRACTION
        variance_code = variance * 2.0 ** VARIANCE_FRACTION
        diverged = (quadratic < 0.0 or np.any(np.abs(taps) >= 1.0)
                    or p_codes[0, 0] < 0.0 or p_codes[0, 0] > limits.p_limit
                    or p_codes[1, 1] < 0.0 or p_codes[1, 1] > limits.p_limit
                    or not INT32_MIN <= p_codes[0, 1] <= INT32_MAX
                    or variance_code < limits.var_floor or variance_code > limits.var_ceil)
        if diverged:
            self.scaled_p[pattern] = limits.init_delta / 2.0 ** P_FRACTION * np.eye(2)
            return True
        self.taps[pattern] = taps
        self.means[pattern] = means
        self.variances[pattern] = variance
        self.scaled_p[pattern] = scaled_p
        return False


def replay(bank, updates, limits=Limits()):
    """Apply updates (pattern, y0, y1, y2, K) in order; returns updates and divergences per pattern."""
    counts = np.zeros(PATTERNS, dtype=np.int64)
    divergences = np.zeros(PATTERNS, dtype=np.int64)
    for pattern, y0, y1, y2, forget in updates:
        counts[pattern] += 1
        divergences[pattern] += bank.update(int(pattern), (y0, y1, y2), forget, limits)
    return counts, divergences


def weighted_least_squares(regressors, targets, factor, delta):
    """Taps that minimize the exponentially weighted error plus the decayed prior of P = delta I."""
    count = len(targets)
    weights = factor ** np.arange(count - 1, -1, -1)
    normal = factor ** count / delta * np.eye(2) + (regressors * weights[:, None]).T @ regressors
    return np.linalg.solve(normal, (regressors * weights[:, None]).T @ targets)


def selftest(seed):
    """Check the recursion against closed forms; returns the number of failures."""
    rng = np.random.default_rng(seed)
    failures = 0

    def check(name, ok, detail):
        nonlocal failures
        failures += not ok
        print("%-44s %s  %s" % (name, "ok" if ok else "FAILED", detail), flush=True)

    # Compare taps, means and variance with their closed forms
    for k in (6, 8, 10, 12):
        bank = Bank.initial()
        pattern = int(rng.integers(0, PATTERNS))
        start_means = bank.means[pattern].copy()
        start_variance = bank.variances[pattern]
        count = 3000
        true_taps = np.array([0.45, -0.2])
        regressors, targets, errors, samples = [], [], [], []
        older, old = rng.normal(0.0, 8.0, 2)
        for _ in range(count):
            new = true_taps @ (old, older) + rng.normal(0.0, 6.0)
            y = np.array([new, old, older]) + bank.means[pattern] + rng.normal(0.0, 0.5, 3)
            noise = y - bank.means[pattern]
            regressors.append(noise[1:])
            targets.append(noise[0])
            errors.append(noise[0] - bank.taps[pattern] @ noise[1:])
            samples.append(y)
            if bank.update(pattern, y, k):
                check("K %d: no divergence" % k, False, "diverged")
                break
            older, old = old, new
        step = 2.0 ** -k
        factor = 1.0 - step
        delta = RESET_INIT_DELTA / 2.0 ** P_FRACTION * step
        expected = weighted_least_squares(np.array(regressors), np.array(targets), factor, delta)
        difference = np.max(np.abs(bank.taps[pattern] - expected))
        check("K %d: taps equal weighted least squares" % k, difference < 1e-9,
              "taps %s, difference %.1e" % (np.round(bank.taps[pattern], 4), difference))
        weights = step * factor ** np.arange(count - 1, -1, -1)
        means = factor ** count * start_means + weights @ np.array(samples)
        variance = factor ** count * start_variance + weights @ np.array(errors) ** 2
        check("K %d: means and variance equal their sums" % k,
              np.max(np.abs(bank.means[pattern] - means)) < 1e-9 and abs(bank.variances[pattern] - variance) < 1e-9,
              "variance %.3f" % bank.variances[pattern])
        others = [index for index in range(PATTERNS) if index != pattern]
        fresh = Bank.initial()
        check("K %d: other patterns untouched" % k,
              np.array_equal(bank.taps[others], fresh.taps[others])
              and np.array_equal(bank.scaled_p[others], fresh.scaled_p[others]), "")

    # Divergence keeps the entry and resets P
    limits = Limits(var_ceil=0x100 * 150)
    bank = Bank.initial()
    before = bank.copy()
    bank.scaled_p[5] *= 3.0
    diverged = bank.update(5, (120.0, 0.0, 0.0), 8, limits)
    check("variance above the ceiling diverges", diverged
          and np.array_equal(bank.means[5], before.means[5]) and bank.variances[5] == before.variances[5]
          and np.array_equal(bank.scaled_p[5], limits.init_delta / 2.0 ** P_FRACTION * np.eye(2)),
          "variance kept at %.2f" % bank.variances[5])
    bank = Bank.initial(init_delta=0xFFFF_FFFF)
    diverged = bank.update(9, (ideal_means(9, RESET_TARGET)[0] + 90.0, ideal_means(9, RESET_TARGET)[1] + 60.0,
                               ideal_means(9, RESET_TARGET)[2]), 6)
    check("tap of one or more diverges", diverged and np.all(bank.taps[9] == 0.0), "")
    bank = Bank.initial()
    diverged = bank.update(9, (ideal_means(9, RESET_TARGET)[0] + 3.0, ideal_means(9, RESET_TARGET)[1] + 2.0,
                               ideal_means(9, RESET_TARGET)[2]), 6, Limits(p_limit=RESET_INIT_DELTA))
    check("P diagonal above P_LIMIT diverges", diverged, "")

    # Fields round-trip to the same bank
    fields = np.zeros((PATTERNS, FIELDS), dtype=np.int64)
    for pattern, means in enumerate(ideal_means(pattern, RESET_TARGET) for pattern in range(PATTERNS)):
        fields[pattern, FIELD_M0:FIELD_M2 + 1] = np.array(means) * 2 ** MEAN_FRACTION
    fields[:, FIELD_VAR] = RESET_INIT_VAR
    fields[:, FIELD_P11] = RESET_INIT_DELTA
    fields[:, FIELD_P22] = RESET_INIT_DELTA
    converted = Bank.from_fields(fields)
    initial = Bank.initial()
    check("initial bank equals its fields", all(np.array_equal(getattr(converted, name), getattr(initial, name))
                                                for name in ("taps", "means", "variances", "scaled_p")), "")

    print("%d failed" % failures)
    return failures


def main(argv=None):
    parser = argparse.ArgumentParser(description="Double-precision RLS checks.")
    parser.add_argument("--selftest", action="store_true", help="check the recursion against closed forms")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    if not args.selftest:
        parser.error("nothing to do")
    return 1 if selftest(args.seed) else 0


if __name__ == "__main__":
    sys.exit(main())
