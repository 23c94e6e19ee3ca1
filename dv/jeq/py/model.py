# Double-precision model of the equalizer's loop

import math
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

KAISER_BETA = 4.0

# Quarter turn of the preamble's 4T pattern, in symbols
QUADRANT = 1.0


@dataclass(frozen=True)
class LoopConfig:
    target: tuple = (16, 32, 16)
    ratio: float = 1.067

    # Gains as right shifts: proportional step and period step per unit of the group's error sum
    kp_acq: int = 12
    ki_acq: int = 19
    kp_trk: int = 13
    ki_trk: int = 21

    delay_acq: int = 14
    delay_trk: int = 24
    delay_lms: int = 20
    acq_groups: int = 64

    zps: bool = True
    zps_groups: int = 4
    zps_apply: int = 20

    # Reader 2 trails reader 1 by integer and fractional sample delays
    r1_delay: int = 0
    r2_delay: int = 0
    r2_frac: int = 0

    mu: int = 17
    main_tap: int = 4
    lms: bool = True

    # Reader whose main tap is held, and readers whose taps are used
    readers: str = "joint"

    sync: str = ""
    sync_window: int = 64
    sync_tolerance: int = 1
    data_bits: int = 0

    advance_min: float = 4.0
    advance_max: float = 5.0


def kaiser(x, half, beta):
    inside = np.abs(x) < half
    argument = np.sqrt(np.clip(1.0 - (x / half) ** 2, 0.0, 1.0))
    return np.where(inside, np.i0(beta * argument) / np.i0(beta), 0.0)


def interpolator_table(beta=KAISER_BETA):
    """Windowed-sinc coefficients, row p for the instant p/64 past tap 3, taps at samples i-3..i+4."""
    table = np.zeros((PHASES, INTERP_TAPS))
    offsets = np.arange(INTERP_TAPS) - INTERP_LEAD
    for phase in range(PHASES):
        t = offsets - phase / PHASES
        row = np.sinc(t) * kaiser(t, INTERP_TAPS / 2.0, beta)
        table[phase] = row / row.sum()
    return table


def preamble_values(target):
    """Ideal values of the 1100 preamble, in order, from the symbol after two ones."""
    symbols = np.array([1.0, 1.0, -1.0, -1.0] * 3)
    g = np.asarray(target, dtype=np.float64)
    values = g[0] * symbols[2:] + g[1] * symbols[1:-1] + g[2] * symbols[:-2]
    return values[:4]


def preamble_table(target):
    """Acquisition decision indexed by (previous sign, current sign), positive as 1."""
    values = preamble_values(target)
    table = np.zeros((2, 2))
    for k in range(4):
        previous = values[k - 1]
        current = values[k]
        table[int(previous > 0), int(current > 0)] = current
    return table


def zps_reference(target):
    values = preamble_values(target)
    return math.atan2(values[1] - values[3], values[0] - values[2])


class Viterbi:
    """Four-state Viterbi on target g; state holds the last two bits, newest in bit 0."""

    def __init__(self, target, depth_groups=DECISION_GROUPS):
        self.g = [float(v) for v in target]
        self.metrics = [0.0] * STATES
        self.paths = [0] * STATES
        self.count = 0
        self.depth = depth_groups * LANES
        self.ideal = {}
        for state in range(STATES):
            for bit in range(2):
                a0 = 2.0 * bit - 1.0
                a1 = 2.0 * (state & 1) - 1.0
                a2 = 2.0 * ((state >> 1) & 1) - 1.0
                self.ideal[(state, bit)] = self.g[0] * a0 + self.g[1] * a1 + self.g[2] * a2

    def step(self, y):
        metrics = [math.inf] * STATES
        paths = [0] * STATES
        for state in range(STATES):
            base = self.metrics[state]
            for bit in range(2):
                cost = y - self.ideal[(state, bit)]
                metric = base + cost * cost
                following = ((state << 1) | bit) & 3
                if metric < metrics[following]:
                    metrics[following] = metric
                    paths[following] = (self.paths[state] << 1) | bit
        low = min(metrics)
        self.metrics = [m - low for m in metrics]
        mask = (1 << (self.depth + LANES + 2)) - 1
        self.paths = [p & mask for p in paths]
        self.count += 1

    def decide(self, age):
        """Bit decided `age` steps ago on the best path (age 0 is the newest)."""
        best = min(range(STATES), key=lambda s: self.metrics[s])
        return (self.paths[best] >> age) & 1


@dataclass
class Trace:
    positions: list = field(default_factory=list)
    periods: list = field(default_factory=list)
    modes: list = field(default_factory=list)
    errors: list = field(default_factory=list)
    y: list = field(default_factory=list)
    decisions: list = field(default_factory=list)
    ideal: list = field(default_factory=list)
    clamp: bool = False
    jump: float = 0.0
    sync_symbol: int = -1
    taps: np.ndarray = None
    bits: np.ndarray = None


class Loop:
    def __init__(self, config, samples, table=None, taps=None, period=None):
        self.config = config
        self.samples = [np.asarray(samples[r], dtype=np.float64) for r in range(READERS)]
        self.table = interpolator_table() if table is None else np.asarray(table, dtype=np.float64)
        self.taps = default_taps(config) if taps is None else np.array(taps, dtype=np.float64)
        if config.readers == "r1":
            self.taps[1] = 0.0
        elif config.readers == "r2":
            self.taps[0] = 0.0
        self.period = config.ratio if period is None else float(period)
        self.g = np.asarray(config.target, dtype=np.float64)
        self.table_acq = preamble_table(config.target)

    def interpolate(self, reader, positions):
        shift = (self.config.r1_delay, self.config.r2_delay)[reader]
        x = np.asarray(positions) - shift + (self.config.r2_frac / PHASES if reader == 1 else 0.0)
        scaled = np.floor(x * PHASES + 0.5)
        base = np.floor_divide(scaled, PHASES).astype(np.int64)
        phase = (scaled - base * PHASES).astype(np.int64)
        index = base[:, None] + np.arange(INTERP_TAPS)[None, :] - INTERP_LEAD
        source = self.samples[reader]
        valid = (index >= 0) & (index < len(source))
        window = np.where(valid, source[np.clip(index, 0, len(source) - 1)], 0.0)
        return np.sum(window * self.table[phase], axis=1)

    def run(self, groups, trace_taps=False):
        c = self.config
        trace = Trace()
        history = np.zeros((READERS, FIR_TAPS - 1 + LANES))
        held = (1 if c.readers == "r2" else 0, c.main_tap)
        active = {"joint": (0, 1), "r1": (0,), "r2": (1,)}[c.readers]

        scheduled = {}
        tap_updates = {}
        viterbi = Viterbi(c.target)
        pending = []
        acq_last = (0.0, 0.0)
        trk_last = (0.0, 0.0)
        zps_x = 0.0
        zps_y = 0.0
        base = 0.0
        bits_all = np.zeros(groups * LANES, dtype=np.int64)
        decided_upto = 0
        sync_bits = [int(ch) for ch in c.sync]
        sync_symbol = -1
        tap_log = []

        for n in range(groups):
            acq = n < c.acq_groups

            # Apply the error due at this group
            prop = 0.0
            if n in scheduled:
                error, mode_acq = scheduled.pop(n)
                kp = c.kp_acq if mode_acq else c.kp_trk
                ki = c.ki_acq if mode_acq else c.ki_trk
                prop = error * 2.0 ** -kp
                self.period -= error * 2.0 ** -ki

            # Jump to the zero-phase start
            if c.zps and n == c.zps_apply:
                reference = zps_reference(c.target)
                angle = math.atan2(zps_y, zps_x)
                late = ((reference - angle) / (0.5 * math.pi)) % 1.0
                trace.jump = (1.0 - late) % 1.0
                base += trace.jump * self.period

            # Place the group
            instants = base + self.period * np.arange(1, LANES + 1)
            trace.positions.append(instants)
            trace.periods.append(self.period)
            trace.modes.append(acq)
            advance = LANES * self.period - prop
            if advance < c.advance_min or advance > c.advance_max:
                trace.clamp = True
                advance = min(max(advance, c.advance_min), c.advance_max)
            base += advance

            # Interpolate and filter
            u = np.stack([self.interpolate(r, instants) for r in range(READERS)])
            history = np.concatenate([history[:, LANES:], u], axis=1)
            if n in tap_updates:
                self.taps -= tap_updates.pop(n)
            y = np.zeros(LANES)
            for r in active:
                for lane in range(LANES):
                    newest = FIR_TAPS - 1 + lane
                    y[lane] += np.dot(self.taps[r], history[r, newest - np.arange(FIR_TAPS)])
            trace.y.append(y)
            if trace_taps:
                tap_log.append(self.taps.copy())

            if c.zps and n < c.zps_groups:
                zps_x += y[0] - y[2]
                zps_y += y[1] - y[3]

            # Acquisition phase error from the preamble table
            error = 0.0
            if acq:
                last_y, last_d = acq_last
                for lane in range(LANES):
                    d = self.table_acq[int(last_y > 0), int(y[lane] > 0)]
                    error += last_y * d - y[lane] * last_d
                    last_y, last_d = y[lane], d
                acq_last = (last_y, last_d)
                if not c.zps or n >= c.zps_apply:
                    scheduled[n + c.delay_acq] = (error, True)
            trace.errors.append(error)

            # Run the tentative Viterbi and take the decisions of the group four back
            for lane in range(LANES):
                viterbi.step(y[lane])
            pending.append((n, y, history.copy()))
            if len(pending) <= DECISION_GROUPS:
                continue
            old_n, old_y, old_history = pending.pop(0)
            for lane in range(LANES):
                bits_all[old_n * LANES + lane] = viterbi.decide(DECISION_GROUPS * LANES + LANES - 1 - lane)
            decided_upto = (old_n + 1) * LANES
            if old_n < c.acq_groups:
                continue

            # Ideal values of the decided bits
            first = old_n * LANES
            window = bits_all[max(first - 2, 0):first + LANES]
            symbols = 2.0 * window - 1.0
            if len(symbols) < LANES + 2:
                symbols = np.concatenate([np.full(LANES + 2 - len(symbols), -1.0), symbols])
            d = self.g[0] * symbols[2:] + self.g[1] * symbols[1:-1] + self.g[2] * symbols[:-2]
            trace.decisions.append((old_n, old_y, d))

            # Tracking phase error, applied D groups after the decided group
            error = 0.0
            last_y, last_d = trk_last
            for lane in range(LANES):
                error += last_y * d[lane] - old_y[lane] * last_d
                last_y, last_d = old_y[lane], d[lane]
            trk_last = (last_y, last_d)
            scheduled[old_n + c.delay_trk] = (error, False)

            # Look for the sync mark once tracking decisions arrive
            if sync_bits and sync_symbol < 0:
                length = len(sync_bits)
                search_start = c.acq_groups * LANES
                for last in range(first, first + LANES):
                    if last - search_start >= c.sync_window:
                        break
                    start = last - length + 1
                    if start < 0:
                        continue
                    diff = int(np.sum(bits_all[start:last + 1] != sync_bits))
                    if diff <= c.sync_tolerance:
                        sync_symbol = last + 1
                        break

            # Adapt the taps on data symbols
            if not c.lms or sync_symbol < 0:
                continue
            gradient = np.zeros((READERS, FIR_TAPS))
            used = False
            for lane in range(LANES):
                if first + lane < sync_symbol:
                    continue
                if c.data_bits and first + lane >= sync_symbol + c.data_bits:
                    continue
                used = True
                e = old_y[lane] - d[lane]
                newest = FIR_TAPS - 1 + lane
                gradient += e * old_history[:, newest - np.arange(FIR_TAPS)]
            if not used:
                continue
            step = gradient * 2.0 ** -c.mu
            step[held] = 0.0
            for r in range(READERS):
                if r not in active:
                    step[r] = 0.0
            due = old_n + c.delay_lms
            tap_updates[due] = tap_updates.get(due, 0.0) + step

        trace.sync_symbol = sync_symbol
        trace.bits = bits_all[:decided_upto]
        trace.taps = np.array(tap_log) if trace_taps else self.taps.copy()
        return trace


def default_taps(config):
    taps = np.zeros((READERS, FIR_TAPS))
    reader = 1 if config.readers == "r2" else 0
    taps[reader, config.main_tap] = 1.0
    return taps


def true_instants(gate, config, shift=0.0):
    """Window positions of every written symbol's centre, moved by `shift` symbols."""
    symbols = np.arange(len(gate.bits)) + shift
    return gate.symbol_position(symbols) + config.r1_delay


def reader_delays(skew):
    """Integer delays and fractional skew that line reader 2 up with reader 1."""
    whole = int(math.floor(skew))
    frac = int(round((skew - whole) * PHASES))
    if frac == PHASES:
        whole, frac = whole + 1, 0
    return whole, 0, frac


def regressors(u, main_tap, readers="joint"):
    """FIR inputs of every output k: u[r, k - j] for j = 0..9, with zeros before the start."""
    count = u.shape[1]
    padded = np.concatenate([np.zeros((READERS, FIR_TAPS - 1)), u], axis=1)
    rows = np.stack([padded[:, FIR_TAPS - 1 + np.arange(count) - j] for j in range(FIR_TAPS)], axis=2)
    return rows


def mmse(u, ideal, config, first, last, readers="joint"):
    """Joint FIR minimising the error to the ideal values with the held main tap at one.

    u holds both readers' samples at the chosen instants, ideal the target values of the written
    bits; every alignment of the output to the ideal values is tried and the best is kept.
    """
    rows = regressors(u, config.main_tap)
    held_reader = 1 if readers == "r2" else 0
    best = None
    for delay in range(-2, FIR_TAPS + 3):
        k = np.arange(first, last)
        source = k - delay
        valid = (source >= 2) & (source < len(ideal))
        k = k[valid]
        desired = ideal[source[valid]]
        fixed = rows[held_reader, k, config.main_tap]
        columns = []
        names = []
        for r in range(READERS):
            if readers == "r1" and r == 1 or readers == "r2" and r == 0:
                continue
            for j in range(FIR_TAPS):
                if r == held_reader and j == config.main_tap:
                    continue
                columns.append(rows[r, k, j])
                names.append((r, j))
        matrix = np.stack(columns, axis=1)
        solution, _, _, _ = np.linalg.lstsq(matrix, desired - fixed, rcond=None)
        error = matrix @ solution + fixed - desired
        mse = float(np.mean(error ** 2))
        if best is None or mse < best[0]:
            taps = np.zeros((READERS, FIR_TAPS))
            taps[held_reader, config.main_tap] = 1.0
            for (r, j), value in zip(names, solution):
                taps[r, j] = value
            best = (mse, delay, taps, float(np.mean(desired ** 2)))
    mse, delay, taps, power = best
    return taps, delay, 10.0 * math.log10(power / mse)


def viterbi_errors(y, bits, target, delay, first, last):
    """Bit errors of a plain Viterbi over y[first:last], aligned so y[k] ends at bit k - delay."""
    viterbi = Viterbi(target, depth_groups=8)
    decided = []
    depth = viterbi.depth
    for k in range(first, last):
        viterbi.step(y[k])
        if k - first >= depth:
            decided.append(viterbi.decide(depth))
    decided = np.array(decided, dtype=np.int64)
    truth = np.asarray(bits, dtype=np.int64)[first - delay:first - delay + len(decided)]
    return int(np.sum(decided != truth)), len(decided)
