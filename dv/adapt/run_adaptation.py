# Adaptation measurement on the RTL

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
PY_DIR = os.path.join(os.path.dirname(HERE), "py")
sys.path.insert(0, PY_DIR)

import channel  # noqa: E402
import detector  # noqa: E402
import rls  # noqa: E402
import sectorio  # noqa: E402

NAME = "make adaptation"
PLUSARGS_TOKEN = "@PLUSARGS@"
FULL_SECTOR_BITS = 40960
TRAINING_SECTORS = 4
MIN_TEST_SECTORS = 10

# Limits of the specification
TARGET_REDUCTION = 0.25
TARGET_TAP_DIFFERENCE = 0.05

# Operating point of the test sectors, as the accuracy measurement takes it
BER_RANGE = (3e-3, 3e-2)

# An update in flight for 32 cycles blocks its pattern, so issues of one pattern lie this far apart
HAZARD_GAP = 33

SIGNED_FIELDS = (rls.FIELD_T1, rls.FIELD_T2, rls.FIELD_M0, rls.FIELD_M1, rls.FIELD_M2, rls.FIELD_P12)


def say(text):
    print("%s: %s" % (NAME, text), flush=True)


class RunError(Exception):
    pass


def parse_args(argv):
    parser = argparse.ArgumentParser(description="Measure the RTL's adaptation figures.")
    parser.add_argument("--out", required=True, help="folder for sectors, dumps and results")
    parser.add_argument("--log", required=True, help="simulation log")
    parser.add_argument("--fail-pattern", required=True, help="regular expression of failing simulator lines")
    parser.add_argument("--timeout", type=int, default=600, help="simulation limit in seconds")
    parser.add_argument("--training-seed", type=int, default=4000, help="channel seed of the first training sector")
    parser.add_argument("--test-seed", type=int, default=4100, help="channel seed of the first test sector")
    parser.add_argument("--test-sectors", type=int, default=MIN_TEST_SECTORS)
    parser.add_argument("--bits", type=int, default=FULL_SECTOR_BITS)
    parser.add_argument("--forget-k", type=int, default=10, help="ADAPT_CTRL.FORGET_K")
    parser.add_argument("command", nargs=argparse.REMAINDER,
                        help="-- then the simulator command, with %s where the plusargs go" % PLUSARGS_TOKEN)
    args = parser.parse_args(argv)
    if args.command[:1] == ["--"]:
        args.command = args.command[1:]
    if PLUSARGS_TOKEN not in args.command:
        parser.error("the simulator command must hold %s" % PLUSARGS_TOKEN)
    if not rls.FORGET_MIN <= args.forget_k <= rls.FORGET_MAX:
        parser.error("--forget-k must lie in %d..%d" % (rls.FORGET_MIN, rls.FORGET_MAX))
    return args


def generate(args, config):
    """Write the training sectors for the testbench and return them with the test sectors."""
    sector_dir = os.path.join(args.out, "sectors")
    shutil.rmtree(sector_dir, ignore_errors=True)
    os.makedirs(sector_dir)

    # Write the training sectors, one tag each
    training = []
    names = []
    for index in range(TRAINING_SECTORS):
        sector = channel.make_sector(config, args.bits, args.training_seed + index, tag=index, training=True)
        names.append("training_%d.txt" % index)
        sectorio.write_sector(os.path.join(sector_dir, names[-1]), sector)
        training.append(sector)
    with open(os.path.join(sector_dir, "sectors.txt"), "w") as handle:
        handle.write("".join(name + "\n" for name in names))
    say("wrote %d training sectors of %d bits (seeds %d to %d) to %s"
        % (TRAINING_SECTORS, args.bits, args.training_seed, args.training_seed + TRAINING_SECTORS - 1, sector_dir))

    # Draw the test sectors
    tests = [channel.make_sector(config, args.bits, args.test_seed + index) for index in range(args.test_sectors)]
    say("drew %d test sectors of %d bits (seeds %d to %d)"
        % (args.test_sectors, args.bits, args.test_seed, args.test_seed + args.test_sectors - 1))
    return sector_dir, training, tests


def register_codes(config, training):
    """PR_TARGET, INIT_VAR and INIT_DELTA for a pattern-independent start."""
    pr_target = 0
    for index, tap in enumerate(config.target):
        pr_target |= (int(tap) & 0xFF) << (8 * index)
    variance = channel.noise_variance(training, config.target)
    init_var = int(np.floor(variance * 2 ** rls.VARIANCE_FRACTION + 0.5))
    return pr_target, init_var, rls.RESET_INIT_DELTA


def simulate(args, plusargs):
    """Run the testbench and judge its log; returns a failure or None."""
    command = []
    for word in args.command:
        command += plusargs if word == PLUSARGS_TOKEN else [word]
    say("simulating (log %s)" % args.log)

    # Stream the log and stop the run at the limit
    os.makedirs(os.path.dirname(os.path.abspath(args.log)), exist_ok=True)
    timed_out = threading.Event()
    with open(args.log, "w") as log:
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                   start_new_session=True)

        def stop():
            timed_out.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(args.timeout, stop)
        timer.start()
        for line in process.stdout:
            log.write(line)
            print("  " + line, end="", flush=True)
        status = process.wait()
        timer.cancel()

    # Judge the run as the test runner does
    with open(args.log) as handle:
        lines = handle.read().splitlines()
    pattern = re.compile(args.fail_pattern)
    errors = [line for line in lines if pattern.search(line)]
    if timed_out.is_set():
        return "simulation stopped after %d s" % args.timeout
    if errors:
        return "simulator reported: %s" % errors[0]
    if status != 0:
        return "simulator exit status %d" % status
    if "TEST FAILED" in lines or "TEST PASSED" not in lines:
        return "the testbench did not print TEST PASSED"
    return None


def read_lines(path):
    if not os.path.exists(path):
        raise RunError("%s was not written" % path)
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def read_bank(path):
    """Fields of every pattern, signed where the field is signed."""
    rows = read_lines(path)
    if len(rows) != rls.PATTERNS:
        raise RunError("%s: %d lines, expected %d" % (path, len(rows), rls.PATTERNS))
    fields = np.zeros((rls.PATTERNS, rls.FIELDS), dtype=np.int64)
    for pattern, row in enumerate(rows):
        if len(row) != rls.FIELDS + 1 or int(row[0]) != pattern:
            raise RunError("%s: bad line for pattern %d: %s" % (path, pattern, " ".join(row)))
        for field in range(rls.FIELDS):
            value = int(row[field + 1], 16)
            if field in SIGNED_FIELDS and value >= 1 << 31:
                value -= 1 << 32
            fields[pattern, field] = value
    return fields


def read_updates(path):
    """Issued updates as rows of cycle, tag, pattern, y0, y1, y2, K."""
    rows = read_lines(path)
    updates = np.array([[int(word) for word in row] for row in rows], dtype=np.int64).reshape(-1, 7)
    if np.any(updates[:, 2] < 0) or np.any(updates[:, 2] >= rls.PATTERNS):
        raise RunError("%s: pattern outside 0..31" % path)
    return updates


def read_counters(path):
    counters = {"UPDATE_COUNT": np.zeros(rls.PATTERNS, dtype=np.int64),
                "SKIP_COUNT": np.zeros(rls.PATTERNS, dtype=np.int64),
                "ENTRY_STATE": np.zeros(rls.PATTERNS, dtype=np.int64)}
    for row in read_lines(path):
        if len(row) == 3 and row[0] in counters:
            counters[row[0]][int(row[1])] = int(row[2])
        elif len(row) == 2:
            counters[row[0]] = int(row[1])
        else:
            raise RunError("%s: bad line: %s" % (path, " ".join(row)))
    for name in ("DIVERGE_COUNT", "OWNER_SKIP_COUNT", "HOLD_SKIP_COUNT", "DROPPED_STATUS_COUNT", "ERROR"):
        if name not in counters:
            raise RunError("%s: no %s" % (path, name))
    return counters


def initial_fields(pr_target, init_var, init_delta):
    """Fields that an initialization pass loads, from *Initialization*."""
    target = [((pr_target >> (8 * index)) & 0xFF) - (0x100 if (pr_target >> (8 * index)) & 0x80 else 0)
              for index in range(3)]
    fields = np.zeros((rls.PATTERNS, rls.FIELDS), dtype=np.int64)
    for pattern in range(rls.PATTERNS):
        fields[pattern, rls.FIELD_M0:rls.FIELD_M2 + 1] = [mean << rls.MEAN_FRACTION
                                                          for mean in rls.ideal_means(pattern, target)]
    fields[:, rls.FIELD_VAR] = init_var
    fields[:, rls.FIELD_P11] = init_delta
    fields[:, rls.FIELD_P22] = init_delta
    return fields, target


def detector_codes(fields):
    """Detector coefficients of a copy, from *Coefficient conversion*."""
    def saturate(values, bits):
        return np.clip(values, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)

    means = saturate((fields[:, rls.FIELD_M0:rls.FIELD_M2 + 1] + (1 << 11)) >> 12, detector.MEAN_BITS)
    taps = saturate((fields[:, rls.FIELD_T1:rls.FIELD_T2 + 1] + (1 << 11)) >> 12, detector.TAP_BITS)
    return detector.Coefficients(means=means, taps=taps, variances=fields[:, rls.FIELD_VAR].copy()).validate()


def unmatched_updates(updates, training):
    """Updates that are not, in order, candidates of the training sector of their tag."""
    unmatched = 0
    for tag, sector in enumerate(training):
        mine = updates[updates[:, 1] == tag]
        patterns = channel.pattern_index(sector.bits)
        samples = sector.samples
        position = 4
        for _, _, pattern, y0, y1, y2, _ in mine:
            while position < len(sector) and (patterns[position - 4] != pattern or samples[position] != y0
                                              or samples[position - 1] != y1 or samples[position - 2] != y2):
                position += 1
            if position >= len(sector):
                unmatched += 1
                continue
            position += 1
    unmatched += int(np.sum((updates[:, 1] < 0) | (updates[:, 1] >= len(training))))
    return unmatched


def closest_issues(updates):
    """Fewest cycles between two issues of one pattern."""
    closest = None
    for pattern in range(rls.PATTERNS):
        cycles = updates[updates[:, 2] == pattern, 0]
        if len(cycles) > 1:
            gap = int(np.min(np.diff(cycles)))
            closest = gap if closest is None else min(closest, gap)
    return closest


def count_errors(tests, coefficients):
    return sum(int(np.sum(detector.detect(sector.samples, sector.priors, sector.erased, coefficients).decisions()
                          != sector.bits)) for sector in tests)


def measure(args, pr_target, init_var, init_delta, training, tests, dump_dir):
    """Every figure as (text, met or None); raises RunError when a dump is missing or malformed."""
    figures = []

    # A figure without a limit is printed for reference and passes
    def figure(text, met):
        figures.append((text, None if met is None else bool(met)))

    # Read the dumps
    updates = read_updates(os.path.join(dump_dir, "updates.txt"))
    initial = read_bank(os.path.join(dump_dir, "bank_initial.txt"))
    final = read_bank(os.path.join(dump_dir, "bank_final.txt"))
    counters = read_counters(os.path.join(dump_dir, "counters.txt"))
    say("read %d issued updates, both banks and the counters from %s" % (len(updates), dump_dir))

    # Check the start and the update stream
    expected_initial, target = initial_fields(pr_target, init_var, init_delta)
    wrong = int(np.sum(initial != expected_initial))
    figure("initial bank fields that differ from the initialization values %d of %d (limit 0)"
           % (wrong, initial.size), wrong == 0)
    counts = np.bincount(updates[:, 2], minlength=rls.PATTERNS)
    differing = int(np.sum(counts != counters["UPDATE_COUNT"]))
    figure("patterns whose issued updates differ from UPDATE_COUNT %d (limit 0)" % differing, differing == 0)
    figure("updates per pattern %d to %d, %d in all (limit at least 1 for every pattern)"
           % (counts.min(), counts.max(), counts.sum()), counts.min() >= 1)
    figure("candidates skipped for an update in flight %d to %d per pattern, %d in all; owner skips %d, "
           "hold skips %d" % (counters["SKIP_COUNT"].min(), counters["SKIP_COUNT"].max(),
                                         counters["SKIP_COUNT"].sum(), counters["OWNER_SKIP_COUNT"],
                                         counters["HOLD_SKIP_COUNT"]), None)
    forget = rls.forget_exponent(args.forget_k)
    figure("updates issued with a K other than %d: %d (limit 0)" % (forget, int(np.sum(updates[:, 6] != forget))),
           np.all(updates[:, 6] == forget))
    unmatched = unmatched_updates(updates, training)
    figure("updates that are not, in order, candidates of their training sector %d (limit 0)" % unmatched,
           unmatched == 0)
    closest = closest_issues(updates)
    figure("closest two issues of one pattern %s cycles apart (limit at least %d)" % (closest, HAZARD_GAP),
           closest is None or closest >= HAZARD_GAP)
    dirty = int(np.sum(counters["ENTRY_STATE"] & 1))
    figure("entries left dirty %d, statuses dropped %d (limit 0 each)" % (dirty, counters["DROPPED_STATUS_COUNT"]),
           dirty == 0 and counters["DROPPED_STATUS_COUNT"] == 0)

    # Replay the updates in double precision
    limits = rls.Limits(init_delta=init_delta)
    bank = rls.Bank.initial(target, init_var, init_delta)
    _, divergences = rls.replay(bank, updates[:, 2:7], limits)
    divergence_bit = (counters["ERROR"] >> 3) & 1
    figure("divergences: DIVERGE_COUNT %d, ERROR.DIVERGENCE %d, double-precision RLS %d (limit 0 each)"
           % (counters["DIVERGE_COUNT"], divergence_bit, divergences.sum()),
           counters["DIVERGE_COUNT"] == 0 and divergence_bit == 0 and divergences.sum() == 0)
    learned = rls.Bank.from_fields(final)
    tap_difference = np.abs(learned.taps - bank.taps)
    worst = np.unravel_index(np.argmax(tap_difference), tap_difference.shape)
    figure("largest tap difference from the double-precision RLS %.5f, T%d of pattern %d (%.4f against %.4f) "
           "(limit %.2f)" % (tap_difference[worst], worst[1] + 1, worst[0], learned.taps[worst], bank.taps[worst],
                             TARGET_TAP_DIFFERENCE), tap_difference.max() <= TARGET_TAP_DIFFERENCE)
    figure("largest mean difference %.4f, largest variance ratio %.4f, learned T1 %.3f to %.3f"
           % (np.abs(learned.means - bank.means).max(), np.max(np.abs(learned.variances / bank.variances - 1.0)),
              learned.taps[:, 0].min(), learned.taps[:, 0].max()), None)

    # Detect the test sectors with both banks
    shared = detector.quantize_bank(channel.estimate_bank(training, shared=True))
    say("detecting %d test sectors with the learned bank and with one shared predictor set" % len(tests))
    learned_errors = count_errors(tests, detector_codes(final))
    shared_errors = count_errors(tests, shared)
    bits = sum(len(sector) for sector in tests)
    figure("sectors tested %d of %d bits (limit at least %d of %d)"
           % (len(tests), args.bits, MIN_TEST_SECTORS, FULL_SECTOR_BITS),
           len(tests) >= MIN_TEST_SECTORS and args.bits == FULL_SECTOR_BITS)
    ber = learned_errors / bits
    figure("raw BER with the learned bank %.3e, with the shared set %.3e (limit %.0e to %.0e with the learned bank)"
           % (ber, shared_errors / bits, BER_RANGE[0], BER_RANGE[1]), BER_RANGE[0] <= ber <= BER_RANGE[1])
    reduction = 1.0 - learned_errors / shared_errors if shared_errors else float("nan")
    figure("bit errors %d with the learned bank, %d with one shared predictor set, %.1f%% fewer (limit at least %.0f%%)"
           % (learned_errors, shared_errors, 100.0 * reduction, 100.0 * TARGET_REDUCTION),
           shared_errors > 0 and reduction >= TARGET_REDUCTION)
    return figures


def main(argv=None):
    args = parse_args(argv)
    begin = time.time()
    os.makedirs(args.out, exist_ok=True)
    dump_dir = os.path.join(args.out, "dump")
    shutil.rmtree(dump_dir, ignore_errors=True)
    os.makedirs(dump_dir)
    config = channel.ChannelConfig()

    # Generate the sectors
    try:
        sector_dir, training, tests = generate(args, config)
    except (OSError, ValueError) as error:
        say("FAILED, the sectors could not be written: %s" % error)
        return 1
    pr_target, init_var, init_delta = register_codes(config, training)
    params = detector.DEFAULT_PARAMS
    plusargs = ["+SECTOR_DIR=%s" % sector_dir, "+DUMP_DIR=%s" % dump_dir, "+SA=%d" % params.prior_scale,
                "+SO=%d" % params.output_scale, "+FORGET_K=%d" % args.forget_k, "+PR_TARGET=%08x" % pr_target,
                "+INIT_VAR=%08x" % init_var, "+INIT_DELTA=%08x" % init_delta]
    say("PR_TARGET %08x, INIT_VAR %08x (%.2f), INIT_DELTA %08x, FORGET_K %d"
        % (pr_target, init_var, init_var / 2.0 ** rls.VARIANCE_FRACTION, init_delta, args.forget_k))

    # Run the testbench
    start = time.time()
    failure = simulate(args, plusargs)
    say("simulation took %.0f s" % (time.time() - start))
    if failure:
        say("FAILED, %s (see %s)" % (failure, args.log))
        return 1

    # Measure
    try:
        figures = measure(args, pr_target, init_var, init_delta, training, tests, dump_dir)
    except (OSError, ValueError, RunError) as error:
        say("FAILED, the dumps could not be read: %s" % error)
        return 1
    misses = []
    for text, met in figures:
        if met is None:
            say(text)
            continue
        say("%s %s" % (text, "met" if met else "MISSED"))
        if not met:
            misses.append(text.split(" (")[0])
    say("wall time %.0f s" % (time.time() - begin))
    if misses:
        say("FAILED: %s" % "; ".join(misses))
        return 1
    say("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
