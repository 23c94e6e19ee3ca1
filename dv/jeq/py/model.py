# Group model of the equalizer's loop, in double precision or in the fixed point of the interface

import math
import os
import re
from dataclasses import dataclass, field

import numpy as np

LANES = 4
READERS = 2
FIR_TAPS = 10
PHASES = 64
INTERP_TAPS = 8
INTERP_LEAD = 3
DECISION_GROUPS = 4
STATES = 4

DELAY_TRK = 24
DELAY_ACQ = 14
DELAY_LMS = 20
ZPS_FIRST = 4
ZPS_GROUPS = 4
ZPS_APPLY = 28
ACQ_MIN = 28

POS_ONE = 1 << 16
FREQ_ONE = 1 << 24
FREQ_MAX = 1 << 22
TAP_ONE = 1 << 18
ADVANCE_MIN = 4 * POS_ONE
ADVANCE_MAX = 5 * POS_ONE
QUARTER = 4096
CORDIC_ANGLE = (2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5)

KAISER_BETA = 5.0
TABLE_PATH = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl",
                          "bhr_jeq_interp_pkg.sv")


@dataclass(frozen=True)
class LoopConfig:
    target: tuple = (16, 32, 16)

    # Symbol period in samples, programmed as RATIO
    period: float = 1.067

    # Right shifts of the loop filter
    kp_acq: int = 4
    ki_acq: int = 3
    kp_trk: int = 6
    ki_trk: int = 6

    acq_groups: int = 64
    zps: bool = True
    zps_first: int = ZPS_FIRST
    zps_apply: int = ZPS_APPLY

    # Study only: acquisition decisions follow the preamble's own cycle instead of the sign table
    cycle: bool = False

    r1_delay: int = 0
    r2_delay: int = 0
    r2_frac: int = 0

    mu: int = 8
    main_tap: int = 4
    freeze: bool = False

    # Readers whose taps are used: joint, r1 or r2, the held tap being the first used reader's
    readers: str = "joint"

    sync: str = ""
    sync_tolerance: int = 1
    sync_window: int = 64
    data_len: int = 40960

    def ratio_register(self):
        return min(int(round((self.period - 1.0) * FREQ_ONE)), FREQ_MAX)


def kaiser(x, half, beta):
    inside = np.abs(x) < half
    argument = np.sqrt(np.clip(1.0 - (x / half) ** 2, 0.0, 1.0))
    return np.where(inside, np.i0(beta * argument) / np.i0(beta), 0.0)


def interpolator_table(beta=KAISER_BETA):
    """Windowed-sinc rows, row p for the fraction p/64 past tap 3, taps at samples n-3..n+4, in 1/256."""
    table = np.zeros((PHASES, INTERP_TAPS))
    offsets = np.arange(INTERP_TAPS) - INTERP_LEAD
    for phase in range(PHASES):
        t = offsets - phase / PHASES
        row = np.sinc(t) * kaiser(t, INTERP_TAPS / 2.0, beta)
        table[phase] = 256.0 * row / row.sum()
    return table


def read_table(path=TABLE_PATH):
    """The interpolator's constant table from the generated package, or None when it is absent."""
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        text = handle.read()
    rows = re.findall(r"'\{\s*(-?\d+(?:\s*,\s*-?\d+){%d})\s*\}" % (INTERP_TAPS - 1), text)
    values = [int(value) for row in rows for value in row.split(",")]
    if len(values) != PHASES * INTERP_TAPS:
        raise ValueError("%s holds %d coefficients, expected %d" % (path, len(values), PHASES * INTERP_TAPS))
    return np.array(values, dtype=np.int64).reshape(PHASES, INTERP_TAPS)


def ideal(target, b0, b1, b2):
    return target[0] * (2 * b0 - 1) + target[1] * (2 * b1 - 1) + target[2] * (2 * b2 - 1)


def preamble_decision(target, previous_positive, current_positive):
    g0, g1, g2 = target
    if previous_positive and current_positive:
        return -g0 + g1 + g2
    if previous_positive:
        return -g0 - g1 + g2
    if current_positive:
        return g0 + g1 - g2
    return g0 - g1 - g2


def fold(vx, vy):
    if vx > 0 and vy >= 0:
        return vx, vy
    if vx <= 0 and vy > 0:
        return vy, -vx
    if vx < 0 and vy <= 0:
        return -vx, -vy
    if vx >= 0 and vy < 0:
        return -vy, vx
    return 0, 0


def cordic_angle(vx, vy):
    x, y = fold(int(vx), int(vy))
    z = 0
    for i, step in enumerate(CORDIC_ANGLE):
        if y > 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
    return z


def exact_angle(vx, vy):
    x, y = fold(vx, vy)
    if x == 0 and y == 0:
        return 0.0
    return math.atan2(y, x) / (0.5 * math.pi) * QUARTER


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


class Viterbi:
    """Tentative Viterbi on target g, state 2 b[k] + b[k-1], survivors newest in bit 0."""

    def __init__(self, target, fixed):
        self.fixed = fixed
        self.metrics = [0.0] * STATES
        self.paths = [(state & 1) << 1 | (state >> 1) for state in range(STATES)]
        self.ideal = {}
        for state in range(STATES):
            for bit in range(2):
                self.ideal[(state, bit)] = 16 * ideal(target, bit, state >> 1, state & 1)

    def step(self, y):
        metrics = [math.inf] * STATES
        paths = [0] * STATES
        for state in range(STATES):
            base = self.metrics[state]
            for bit in range(2):
                if self.fixed:
                    cost = min(255, abs(y - self.ideal[(state, bit)]) >> 2)
                else:
                    cost = abs(y - self.ideal[(state, bit)]) / 4.0
                metric = base + cost
                following = (bit << 1) | (state >> 1)
                if metric < metrics[following]:
                    metrics[following] = metric
                    paths[following] = ((self.paths[state] << 1) | bit) & 0x3FFFFF
        low = min(metrics)
        self.metrics = [m - low for m in metrics]
        self.paths = paths

    def decisions(self):
        """Bits of the group four back, oldest first, and the two bits before them, from state 0."""
        survivor = self.paths[0]
        bits = [(survivor >> (19 - j)) & 1 for j in range(LANES)]
        return bits, (survivor >> 20) & 1, (survivor >> 21) & 1


@dataclass
class Trace:
    positions: list = field(default_factory=list)
    freqs: list = field(default_factory=list)
    errors: dict = field(default_factory=dict)
    y: list = field(default_factory=list)
    bits: dict = field(default_factory=dict)
    ideal: dict = field(default_factory=dict)
    clamp: bool = False
    jump: float = 0.0
    sync: int = -1
    taps: np.ndarray = None
    groups: int = 0
    peaks: dict = field(default_factory=dict)

    def note(self, name, value):
        value = abs(float(value))
        if value > self.peaks.get(name, 0.0):
            self.peaks[name] = value


class Loop:
    def __init__(self, config, samples, fixed=False, table=None, taps=None, freq=None):
        self.config = config
        self.fixed = fixed
        self.samples = [np.asarray(samples[r], dtype=np.int64) for r in range(READERS)]
        if table is None:
            table = read_table() if fixed else None
            if table is None:
                table = interpolator_table()
                if fixed:
                    table = np.floor(table + 0.5)
        self.table = np.asarray(table, dtype=np.int64 if fixed else np.float64)
        self.held = (1 if config.readers == "r2" else 0, config.main_tap)
        if taps is None:
            taps = np.zeros((READERS, FIR_TAPS))
            taps[self.held] = TAP_ONE
        self.taps = np.array(taps, dtype=np.int64 if fixed else np.float64)
        self.active = {"joint": (0, 1), "r1": (0,), "r2": (1,)}[config.readers]
        for r in range(READERS):
            if r not in self.active:
                self.taps[r] = 0
        self.freq = config.ratio_register() if freq is None else freq
        if not fixed:
            self.freq = float(self.freq)
        self.target = tuple(int(v) for v in config.target)

    def period(self):
        if self.fixed:
            return POS_ONE + (self.freq >> 8)
        return POS_ONE + self.freq / 256.0

    def interpolate(self, reader, positions):
        delay = (self.config.r1_delay, self.config.r2_delay)[reader]
        source = self.samples[reader]
        if self.fixed:
            whole = np.array([int(x) >> 16 for x in positions], dtype=np.int64)
            phase = np.array([(int(x) >> 10) & 63 for x in positions], dtype=np.int64)
        else:
            x = np.asarray(positions, dtype=np.float64)
            whole = np.floor(x / POS_ONE).astype(np.int64)
            phase = (np.floor(x / 1024.0).astype(np.int64)) & 63
        index = whole[:, None] + np.arange(INTERP_TAPS)[None, :] - INTERP_LEAD - delay
        valid = (index >= 0) & (index < len(source))
        window = np.where(valid, source[np.clip(index, 0, len(source) - 1)], 0)
        total = np.sum(window * self.table[phase], axis=1)
        if self.fixed:
            return (total + 32) >> 6
        return total / 64.0

    def coefficients(self):
        if self.fixed:
            return np.clip((self.taps + 512) >> 10, -512, 511)
        return self.taps / 1024.0

    def placeable(self, instants):
        last = instants[-1]
        for r in range(READERS):
            x = last + (self.config.r2_frac * 1024 if r == 1 else 0)
            whole = int(x) >> 16 if self.fixed else math.floor(x / POS_ONE)
            if whole + 4 >= len(self.samples[r]):
                return False
        return True

    def run(self, max_groups=None):
        c = self.config
        fixed = self.fixed
        acq_groups = max(c.acq_groups, ACQ_MIN)
        trace = Trace()
        sync_bits = [int(ch) for ch in c.sync]
        length = len(sync_bits)
        search_first = LANES * acq_groups + length - 1
        search_last = LANES * acq_groups + length + max(c.sync_window, 1) - 2

        u_history = np.zeros((READERS, FIR_TAPS - 1 + LANES), dtype=np.int64 if fixed else np.float64)
        u_log = []
        y_log = []
        table_d = []
        errors = {}
        updates = {}
        viterbi = Viterbi(self.target, fixed)
        bits = {}
        d_all = {}
        zps_x = 0
        zps_y = 0
        jump = 0
        t = 0 if fixed else 0.0
        sync = -1
        miss = False
        m = 0

        while max_groups is None or m < max_groups:
            # Choose the error applied at this group
            error = None
            if c.zps_apply <= m - DELAY_ACQ < acq_groups:
                error, kp, ki = errors.get(m - DELAY_ACQ), c.kp_acq, c.ki_acq
            elif m - DELAY_TRK >= acq_groups:
                error, kp, ki = errors.get(m - DELAY_TRK), c.kp_trk, c.ki_trk
            prop = 0
            if error is not None:
                if fixed:
                    raw = self.freq - (error >> ki)
                    prop = error >> kp
                else:
                    raw = self.freq - error / 2.0 ** ki
                    prop = error / 2.0 ** kp
                if raw < 0 or raw > FREQ_MAX:
                    trace.clamp = True
                self.freq = min(max(raw, 0), FREQ_MAX)
                trace.note("E", error)

            # Place the group
            period = self.period()
            instants = [t + (k + 1) * period for k in range(LANES)]
            if not self.placeable(instants):
                break
            advance = LANES * period - prop
            if advance < ADVANCE_MIN or advance > ADVANCE_MAX:
                trace.clamp = True
            advance = min(max(advance, ADVANCE_MIN), ADVANCE_MAX)
            if m == c.zps_apply - 1 and c.zps:
                jump = self.zero_phase_jump(zps_x, zps_y, period)
                trace.jump = jump / period
                advance += jump
            trace.positions.append(instants)
            trace.freqs.append(self.freq)
            t += advance

            # Interpolate both readers and filter
            u = np.stack([self.interpolate(r, [x + (c.r2_frac * 1024 if r == 1 else 0) for x in instants])
                          for r in range(READERS)])
            for name, value in (("u", np.max(np.abs(u))),):
                trace.note(name, value)
            u_history = np.concatenate([u_history[:, LANES:], u], axis=1)
            u_log.append(u)
            for due in [g for g in updates if g <= m]:
                self.apply_update(updates.pop(due))
            coef = self.coefficients()
            y = []
            for lane in range(LANES):
                newest = FIR_TAPS - 1 + lane
                window = u_history[:, newest - np.arange(FIR_TAPS)]
                total = 0
                for r in self.active:
                    total += np.dot(coef[r], window[r])
                if fixed:
                    trace.note("fir_sum", total)
                    y.append(saturate((int(total) + 32) >> 6, 16))
                else:
                    y.append(float(total) / 64.0)
            y_log.append(y)
            for value in y:
                trace.note("y", value)
            y_pd = [(v >> 2) if fixed else v / 4.0 for v in y]

            # Zero-phase start sums
            if c.zps_first <= m < c.zps_first + ZPS_GROUPS:
                zps_x += y_pd[0] - y_pd[2]
                zps_y += y_pd[1] - y_pd[3]

            # Preamble-table decisions and the acquisition error
            previous = y_log[m - 1][3] if m > 0 else 0
            if c.cycle and m >= ZPS_GROUPS:
                table_d.extend(self.cycle_decisions(y_log, m))
            else:
                for lane in range(LANES):
                    table_d.append(preamble_decision(self.target, previous >= 0, y[lane] >= 0))
                    previous = y[lane]
            if c.zps_apply <= m < acq_groups:
                errors[m] = self.phase_error(m, y_log, table_d, fixed)

            # Tentative Viterbi, decisions of the group four back
            for value in y:
                viterbi.step(value)
            if m < DECISION_GROUPS:
                m += 1
                continue
            g = m - DECISION_GROUPS
            decided, older, oldest = viterbi.decisions()
            history = [oldest, older] + decided
            for j in range(LANES):
                k = LANES * g + j
                bits[k] = decided[j]
                d_all[k] = ideal(self.target, history[j + 2], history[j + 1], history[j])

            # Tracking error
            if g >= acq_groups:
                errors[g] = self.tracking_error(g, y_log, d_all, fixed)

            # Sync search
            if sync_bits and sync < 0 and not miss:
                for e in range(LANES * g, LANES * g + LANES):
                    if e < search_first:
                        continue
                    if e > search_last:
                        miss = True
                        break
                    diff = sum(1 for i in range(length) if bits[e - length + 1 + i] != sync_bits[i])
                    if diff <= c.sync_tolerance:
                        sync = e
                        break

            # LMS gradient of the group's data symbols
            if sync >= 0 and not c.freeze:
                gradient = None
                recent = None
                for j in range(LANES):
                    k = LANES * g + j
                    if not sync < k <= sync + c.data_len:
                        continue
                    if fixed:
                        err = saturate(y_log[g][j] - 16 * d_all[k], 12)
                    else:
                        err = y_log[g][j] - 16.0 * d_all[k]
                    trace.note("e", err)
                    if recent is None:
                        recent = self.recent_u(u_log, g)
                    term = err * recent[:, 3 * LANES + j - np.arange(FIR_TAPS)]
                    gradient = term if gradient is None else gradient + term
                if gradient is not None:
                    trace.note("gradient", np.max(np.abs(gradient)))
                    updates[g + DELAY_LMS] = gradient
            m += 1

        trace.groups = m
        trace.sync = sync
        trace.y = y_log
        trace.bits = bits
        trace.ideal = d_all
        trace.errors = errors
        trace.taps = self.taps.copy()
        # The error of a group that could not be placed has already moved f, so carry the last placed group's
        trace.final_freq = trace.freqs[-1] if trace.freqs else self.freq
        return trace

    @staticmethod
    def recent_u(u_log, g):
        """u of symbols 4g - 12 to 4g + 3, zero before the sector."""
        parts = [u_log[h] if h >= 0 else np.zeros_like(u_log[0]) for h in range(g - 3, g + 1)]
        return np.concatenate(parts, axis=1)

    def apply_update(self, gradient):
        mu = self.config.mu
        if self.fixed:
            if mu == 0:
                step = gradient
            else:
                step = (gradient + (1 << (mu - 1))) >> mu
            new = np.clip(self.taps - step, -(1 << 19), (1 << 19) - 1)
        else:
            new = self.taps - gradient / 2.0 ** mu
        new[self.held] = self.taps[self.held]
        for r in range(READERS):
            if r not in self.active:
                new[r] = 0
        self.taps = new

    def phase_error(self, m, y_log, table_d, fixed):
        total = 0
        for j in range(LANES):
            k = LANES * m + j
            y_now = y_log[m][j]
            y_before = y_log[(k - 1) // LANES][(k - 1) % LANES] if k > 0 else 0
            if fixed:
                y_now, y_before = y_now >> 2, y_before >> 2
            else:
                y_now, y_before = y_now / 4.0, y_before / 4.0
            d_before = table_d[k - 1] if k > 0 else 0
            total += y_before * table_d[k] - y_now * d_before
        return total

    def tracking_error(self, g, y_log, d_all, fixed):
        total = 0
        for j in range(LANES):
            k = LANES * g + j
            y_now = y_log[g][j]
            y_before = y_log[(k - 1) // LANES][(k - 1) % LANES]
            if fixed:
                y_now, y_before = y_now >> 2, y_before >> 2
            else:
                y_now, y_before = y_now / 4.0, y_before / 4.0
            total += y_before * d_all[k] - y_now * d_all[k - 1]
        return total

    def cycle_decisions(self, y_log, m):
        """Preamble values of the group, in the alignment that best fits its last four groups."""
        g0, g1, g2 = self.target
        pattern = [g0 + g1 - g2, -g0 + g1 + g2, -g0 - g1 + g2, g0 - g1 - g2]
        recent = [v for group in y_log[m - ZPS_GROUPS + 1:m + 1] for v in group]
        best = max(range(LANES), key=lambda q: sum(v * pattern[(i + q) % LANES] for i, v in enumerate(recent)))
        return [pattern[(j + best) % LANES] for j in range(LANES)]

    def zero_phase_jump(self, zps_x, zps_y, period):
        g0, g1, g2 = self.target
        if self.fixed:
            z_m = cordic_angle(zps_x, zps_y)
            z_t = cordic_angle(g0 + g1 - g2, -g0 + g1 + g2)
            phi = ((z_m - z_t + 32) >> 6) % 64
            return (phi * period) >> 6
        z_m = exact_angle(zps_x, zps_y)
        z_t = exact_angle(g0 + g1 - g2, -g0 + g1 + g2)
        phi = ((z_m - z_t) / 64.0) % 64.0
        return phi * period / 64.0


def reader_delays(skew):
    """Integer delays and fractional offset that line reader 2 up with reader 1."""
    whole = int(math.floor(skew))
    frac = int(round((skew - whole) * PHASES))
    if frac == PHASES:
        whole, frac = whole + 1, 0
    return whole, 0, frac



def true_instants(gate, config, shift=0.0):
    """Reader 1 window positions, in 2^-16 samples, of every written symbol's centre moved by `shift`."""
    symbols = np.arange(len(gate.bits)) + shift
    return (gate.symbol_position(symbols) + config.r1_delay) * POS_ONE


def sampled(gate, config, shift=0.0):
    """Both readers interpolated in double precision at the written symbols' centres, in 1/4 LSB."""
    loop = Loop(config, gate.samples)
    positions = true_instants(gate, config, shift)
    return np.stack([loop.interpolate(r, positions + (config.r2_frac * 1024 if r == 1 else 0))
                     for r in range(READERS)])


def written_ideal(bits, target):
    """Ideal value of every written bit in sample units, nan where the bits run out."""
    b = np.asarray(bits, dtype=np.int64)
    out = np.full(len(b), np.nan)
    out[2:] = (target[0] * (2 * b[2:] - 1) + target[1] * (2 * b[1:-1] - 1) + target[2] * (2 * b[:-2] - 1))
    return out


def fir_rows(u):
    """u[r, k - j] for every output k and tap j, zero before the start."""
    count = u.shape[1]
    padded = np.concatenate([np.zeros((READERS, FIR_TAPS - 1)), u], axis=1)
    return np.stack([padded[:, FIR_TAPS - 1 + np.arange(count) - j] for j in range(FIR_TAPS)], axis=2)


def mmse(u, desired, config, first, last, readers="joint", hold=True):
    """Taps (register units) minimising the error of y to the ideal values with the held tap at one.

    Every alignment of the output to the ideal values is tried and the best is kept. Returns the
    taps, the alignment (y[k] against desired[k - delay]) and the output SNR in dB.
    """
    rows = fir_rows(u)
    held_reader = 1 if readers == "r2" else 0
    used = {"joint": (0, 1), "r1": (0,), "r2": (1,)}[readers]
    best = None
    for delay in range(0, FIR_TAPS):
        k = np.arange(first, last)
        source = k - delay
        keep = (source >= 0) & (source < len(desired))
        k, source = k[keep], source[keep]
        keep = ~np.isnan(desired[source])
        k, source = k[keep], source[keep]
        target = desired[source]
        fixed = rows[held_reader, k, config.main_tap] / 4.0 if hold else 0.0
        names = [(r, j) for r in used for j in range(FIR_TAPS)
                 if not hold or (r, j) != (held_reader, config.main_tap)]
        matrix = np.stack([rows[r, k, j] / 4.0 for r, j in names], axis=1)
        solution, _, _, _ = np.linalg.lstsq(matrix, target - fixed, rcond=None)
        error = matrix @ solution + fixed - target
        mse = float(np.mean(error ** 2))
        if best is None or mse < best[0]:
            taps = np.zeros((READERS, FIR_TAPS))
            if hold:
                taps[held_reader, config.main_tap] = TAP_ONE
            for (r, j), value in zip(names, solution):
                taps[r, j] = value * TAP_ONE
            best = (mse, delay, taps, float(np.mean(target ** 2)))
    mse, delay, taps, power = best
    return taps, delay, 10.0 * math.log10(power / mse)
