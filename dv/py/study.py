# Fixed-point study of the detector

import os

os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import argparse
import multiprocessing
import sys
import time
from dataclasses import replace

import numpy as np

import channel
import detector
import sectorio
from accuracy import (BURST_GUARD, TARGET_BURST_ERRORS, TARGET_BURST_LLR, TARGET_LLR_FRACTION, TARGET_MISMATCH,
                      burst_figures, mismatch_and_close)
from detector import Params

TARGET_PATTERN_GAIN = 0.25
BURST_BITS = 512

TRAINING_SEED = 1000
TEST_SEED = 1
PRIOR_SEED = 500
SCALE_SEED = 700
WHITE_SEED = 900
WHITE_PRIOR_SEED = 950
BURST_SEED = 11

COST_SHIFTS = (3, 4, 5, 6, 7, 8)
CAP_NATS = (8, 16, 32, 64)
LOG_TERM_NATS = 8
PRIOR_CAP_NATS = 16
OUTPUT_LSBS = (0.25, 0.375, 0.5, 0.75, 1.0)
DEFAULT_OUTPUT_LSB = 0.5
PRIOR_MEANS = (3.0, 8.0)
TARGET_SCALES = (12, 16, 20, 24)
CHANNELS = ("jitter", "white")

# Coarse points worse than this are not confirmed on the full set.
CONFIRM_MISMATCH = 2e-4

# A chosen point keeps a quarter of the mismatch target in hand, because the rate measured on a
# few hundred thousand bits moves by about that much from one set of sectors to the next.
DESIGN_MISMATCH = 0.75 * TARGET_MISMATCH

SHARED = {}


def say(message):
    print("[%6.1f s] %s" % (time.time() - SHARED["start"], message), flush=True)


def narrowest_width(cost_cap, log_term_limit, prior_cap):
    """Smallest w for which 4(C + L + A) and 5(C + L) + A stay under 2^(w-1)."""
    width = 2
    while True:
        half = 1 << (width - 1)
        if 4 * (cost_cap + log_term_limit + prior_cap) < half and 5 * (cost_cap + log_term_limit) + prior_cap < half:
            return width
        width += 1


def scales_for(cost_shift, lsb_nats):
    """S_o for an output LSB in nats, and the S_a that reads LLRs back on the same scale."""
    output_scale = min(255, max(1, round((1 << detector.SCALE_SHIFT) / ((1 << cost_shift) * lsb_nats))))
    prior_scale = min(4095, round(16 * (1 << detector.SCALE_SHIFT) / output_scale))
    return output_scale, prior_scale


def make_params(error_fraction, cost_shift, cap_nats, lsb_nats=DEFAULT_OUTPUT_LSB):
    """A quadratic cap of 2^k - 1 units, L and A in fixed nats, and the narrowest metrics that hold them."""
    unit = 1 << cost_shift
    cost_cap = cap_nats * unit - 1
    log_term_limit = LOG_TERM_NATS * unit - 1
    prior_cap = PRIOR_CAP_NATS * unit
    output_scale, prior_scale = scales_for(cost_shift, lsb_nats)
    return Params(cost_shift=cost_shift, cost_cap=cost_cap, prior_cap=prior_cap,
                  metric_bits=narrowest_width(cost_cap, log_term_limit, prior_cap), prior_scale=prior_scale,
                  output_scale=output_scale, error_fraction=error_fraction,
                  log_term_limit=log_term_limit).validate()


def parallel(function, tasks, jobs):
    # Fork after the shared data is in place so that workers inherit it.
    if jobs <= 1:
        return [function(*task) for task in tasks]
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        return pool.starmap(function, tasks)


def reference_task(channel_name, indices, bank_name):
    sectors = [SHARED[channel_name][index] for index in indices]
    return detector.reference(sectors, SHARED[bank_name], SHARED["params"])


class Counts:
    """Mismatches, bits within 1 LSB, reference ties and bits of one set."""

    def __init__(self, mismatches=0, close=0, ties=0, bits=0):
        self.mismatches = mismatches
        self.close = close
        self.ties = ties
        self.bits = bits

    def add(self, other):
        self.mismatches += other.mismatches
        self.close += other.close
        self.ties += other.ties
        self.bits += other.bits
        return self

    def rate(self):
        return self.mismatches / max(self.bits - self.ties, 1)

    def fraction(self):
        return self.close / max(self.bits, 1)

    def passes(self, limit=TARGET_MISMATCH):
        return self.bits > 0 and self.rate() <= limit and self.fraction() >= TARGET_LLR_FRACTION


def compare(fixed, reference, params):
    mismatches, close, ties = mismatch_and_close(fixed.app, fixed.llr, reference[0], reference[1], params)
    return Counts(mismatches, close, ties, len(fixed.app))


def sweep_task(key, params, channel_name, indices):
    bank = "initial" if channel_name == "white" else "coefficients"
    counts = Counts()
    for index in indices:
        sector = SHARED[channel_name][index]
        fixed = detector.detect(sector.samples, sector.priors, sector.erased, SHARED[bank], params)
        counts.add(compare(fixed, SHARED["references"][channel_name][index], params))
    return key, channel_name, counts


def detect_task(sector, params):
    fixed = detector.detect(sector.samples, sector.priors, sector.erased, SHARED["coefficients"], params)
    return fixed.app, fixed.extrinsic, fixed.llr


def prior_task(key, channel_name, prior_mean, index, params):
    # Draw the sector with priors on the output LLR scale
    if channel_name == "white":
        sector = channel.make_white_sector(SHARED["config"].target, SHARED["white_bits"], WHITE_PRIOR_SEED + index,
                                           prior_mean=prior_mean, prior_lsb=params.llr_lsb_nats())
        bank = SHARED["initial"]
    else:
        sector = channel.make_sector(SHARED["config"], SHARED["bits"], SHARED["seed"] + PRIOR_SEED + index,
                                     prior_mean=prior_mean, prior_lsb=params.llr_lsb_nats())
        bank = SHARED["coefficients"]
    fixed = detector.detect(sector.samples, sector.priors, sector.erased, bank, params)
    reference = detector.reference([sector], bank, params)[0]
    return key, channel_name, prior_mean, compare(fixed, reference, params)


def scale_task(scale, params, count, training_count):
    config = replace(SHARED["config"], target=(scale, 2 * scale, scale))
    bits = SHARED["bits"]
    training = [channel.make_sector(config, bits, SCALE_SEED + 100 + index) for index in range(training_count)]
    coefficients = detector.quantize_bank(channel.estimate_bank(training))
    sectors = [channel.make_sector(config, bits, SHARED["seed"] + SCALE_SEED + index) for index in range(count)]
    references = detector.reference(sectors, coefficients, params)
    counts = Counts()
    errors = clipped = 0
    for sector, reference in zip(sectors, references):
        fixed = detector.detect(sector.samples, sector.priors, sector.erased, coefficients, params)
        counts.add(compare(fixed, reference, params))
        errors += int(np.sum((reference[0] < 0) != sector.bits))
        clipped += int(np.sum((sector.samples <= channel.SAMPLE_MIN) | (sector.samples >= channel.SAMPLE_MAX)))
    return scale, counts, errors, clipped


def bit_errors(app, bits):
    return int(np.sum((np.asarray(app) < 0) != bits))


def mutual_information(llr, bits):
    """I(b; LLR) in bits from the joint histogram of the 6-bit output."""
    values = np.asarray(llr) + 32
    joint = np.zeros((2, 64))
    np.add.at(joint, (bits.astype(np.int64), values), 1.0)
    joint /= joint.sum()
    marginal_bit = joint.sum(axis=1, keepdims=True)
    marginal_llr = joint.sum(axis=0, keepdims=True)
    used = joint > 0
    return float(np.sum(joint[used] * np.log2(joint[used] / (marginal_bit @ marginal_llr)[used])))


def rst_table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)).rstrip(), rule]
    for row in rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def gather(function, tasks, jobs):
    """Sum the counts of every (key, channel) over the tasks."""
    results = {}
    for result in parallel(function, tasks, jobs):
        results.setdefault(result[:-1], Counts()).add(result[-1])
    return results


def figures(counts):
    return "mismatch %.1e LLR %.4f" % (counts.rate(), counts.fraction())


def main(argv=None):
    parser = argparse.ArgumentParser(description="Fixed-point study of the DDNP detector.")
    parser.add_argument("--out", default="build/study")
    parser.add_argument("--sectors", type=int, default=40, help="full-length sectors for confirmed points")
    parser.add_argument("--coarse-sectors", type=int, default=3, help="sectors for the coarse sweep")
    parser.add_argument("--training-sectors", type=int, default=2)
    parser.add_argument("--bits", type=int, default=40960)
    parser.add_argument("--white-sectors", type=int, default=8, help="white-noise sectors, used at every point")
    parser.add_argument("--white-bits", type=int, default=8192)
    parser.add_argument("--first-seed", type=int, default=TEST_SEED, help="seed of the first test sector")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--error-fractions", type=int, nargs="+", default=[2, 5],
                        help="fraction bits of the whitened error (5 as specified)")
    args = parser.parse_args(argv)

    SHARED["start"] = time.time()
    SHARED["bits"] = args.bits
    SHARED["white_bits"] = args.white_bits
    SHARED["seed"] = args.first_seed
    config = channel.ChannelConfig()
    SHARED["config"] = config
    os.makedirs(args.out, exist_ok=True)
    coarse = list(range(min(args.coarse_sectors, args.sectors)))
    full = list(range(args.sectors))
    white = list(range(args.white_sectors))
    full_bits = args.sectors * args.bits
    white_bits = args.white_sectors * args.white_bits

    # Estimate the bank
    say("channel: density %.2f, SNR %.1f dB, jitter %.2f, width %.2f, pops %.1e/bit, target %s"
        % (config.density, config.snr_db, config.jitter, config.width_variation, config.pop_rate, config.target))
    training = [channel.make_sector(config, args.bits, TRAINING_SEED + index) for index in range(args.training_sectors)]
    bank = channel.estimate_bank(training)
    shared_bank = channel.estimate_bank(training, shared=True)
    initial_variance = channel.noise_variance(training, config.target)
    initial_code = int(np.floor(256.0 * initial_variance + 0.5))
    SHARED["coefficients"] = detector.quantize_bank(bank)
    SHARED["shared"] = detector.quantize_bank(shared_bank)
    SHARED["initial"] = channel.initial_coefficients(config.target, initial_code)
    sectorio.write_coefficients(os.path.join(args.out, "coefficients.txt"), SHARED["coefficients"])
    say("bank from %d training sectors: s2 %.1f..%.1f LSB^2, taps-off noise variance %.1f LSB^2 (V = %d)"
        % (args.training_sectors, bank.variances.min(), bank.variances.max(), initial_variance, initial_code))

    # Draw the test sectors of both channels
    SHARED["jitter"] = [channel.make_sector(config, args.bits, args.first_seed + index, tag=index % 16)
                        for index in full]
    SHARED["white"] = [channel.make_white_sector(config.target, args.white_bits, WHITE_SEED + index, tag=index % 16)
                       for index in white]
    SHARED["params"] = detector.DEFAULT_PARAMS

    # Run the reference on the jitter channel with three banks, and on the white channel with the initial one
    say("double-precision reference on %d sectors of %d bits and %d white-noise sectors of %d bits"
        % (len(full), args.bits, len(white), args.white_bits))
    references = {}
    errors = {}
    runs = [("jitter", name, full) for name in ("coefficients", "shared", "initial")] + [("white", "initial", white)]
    for channel_name, name, indices in runs:
        parts = [indices[part::args.jobs] for part in range(args.jobs)] if args.jobs > 1 else [indices]
        parts = [part for part in parts if part]
        per_sector = {}
        for part, result in zip(parts, parallel(reference_task, [(channel_name, part, name) for part in parts],
                                                args.jobs)):
            per_sector.update(zip(part, result))
        references[(channel_name, name)] = [per_sector[index] for index in indices]
        errors[(channel_name, name)] = sum(bit_errors(per_sector[index][0], SHARED[channel_name][index].bits)
                                           for index in indices)
    SHARED["references"] = {"jitter": references[("jitter", "coefficients")],
                            "white": references[("white", "initial")]}
    raw_ber = errors[("jitter", "coefficients")] / full_bits
    white_ber = errors[("white", "initial")] / white_bits
    gain = 1.0 - errors[("jitter", "coefficients")] / max(errors[("jitter", "shared")], 1)
    say("raw BER %.3e with the pattern bank, %.3e with one shared predictor set (%.0f%% fewer errors), "
        "%.3e with the initial bank; white noise %.3e with the initial bank"
        % (raw_ber, errors[("jitter", "shared")] / full_bits, 100 * gain, errors[("jitter", "initial")] / full_bits,
           white_ber))

    # Sweep every point on the coarse jitter set and on the white set
    points = {}
    for fraction in args.error_fractions:
        for shift in COST_SHIFTS:
            for cap in CAP_NATS:
                points[(fraction, shift, cap)] = make_params(fraction, shift, cap)
    say("coarse sweep: %d points on %d jitter sectors and %d white-noise sectors" % (len(points), len(coarse), len(white)))
    tasks = []
    for key, params in points.items():
        tasks += [(key, params, "jitter", [index]) for index in coarse]
        tasks += [(key, params, "white", white[part::2]) for part in range(2)]
    coarse_results = gather(sweep_task, tasks, args.jobs)
    for key, params in points.items():
        say("  Q.%d D %d cap %2d nats (C %5d, L %4d, A %4d) w %d: jitter %s, white %s"
            % (key[0], key[1], key[2], params.cost_cap, params.log_term_limit, params.prior_cap, params.metric_bits,
               figures(coarse_results[(key, "jitter")]), figures(coarse_results[(key, "white")])))

    # Confirm the promising points on the full jitter set
    promising = [key for key in points
                 if coarse_results[(key, "jitter")].passes(CONFIRM_MISMATCH) and coarse_results[(key, "white")].passes()]
    say("confirming %d points on %d sectors" % (len(promising), len(full)))
    tasks = [(key, points[key], "jitter", full[part::args.jobs]) for key in promising for part in range(args.jobs)
             if full[part::args.jobs]]
    full_results = gather(sweep_task, tasks, args.jobs)
    for key in promising:
        full_results[(key, "white")] = coarse_results[(key, "white")]
        say("  Q.%d D %d cap %2d nats w %d: jitter %s"
            % (key[0], key[1], key[2], points[key].metric_bits, figures(full_results[(key, "jitter")])))

    # Take the narrowest metrics that keep the design margin, then the fewest mismatches
    passing = sorted((key for key in promising if full_results[(key, "jitter")].passes(DESIGN_MISMATCH)
                      and full_results[(key, "white")].passes()),
                     key=lambda key: (points[key].metric_bits, full_results[(key, "jitter")].mismatches, -key[0]))
    say("%d points meet both targets on both channels without a-priori LLRs" % len(passing))

    # Keep the first one that also meets them with a-priori LLRs on both channels
    prior_results = {}
    chosen_key = None
    for key in passing:
        tasks = [(key, "jitter", mean, index, points[key]) for mean in PRIOR_MEANS for index in coarse]
        tasks += [(key, "white", mean, index, points[key]) for mean in PRIOR_MEANS for index in white]
        for (_, channel_name, mean), counts in gather(prior_task, tasks, args.jobs).items():
            prior_results[(key, channel_name, mean)] = counts
        verdict = all(prior_results[(key, name, mean)].passes() for name in CHANNELS for mean in PRIOR_MEANS)
        say("  a-priori check of Q.%d D %d cap %d nats w %d: %s" % (key + (points[key].metric_bits, ", ".join(
            "%s %g nats %s" % (name, mean, figures(prior_results[(key, name, mean)]))
            for name in CHANNELS for mean in PRIOR_MEANS))))
        if verdict:
            chosen_key = key
            break
    if chosen_key is None:
        say("no point meets the accuracy targets with and without a-priori LLRs")
        chosen_key = passing[0] if passing else None
    if chosen_key is None:
        say("no point was confirmed; nothing to report")
        return 1
    chosen = points[chosen_key]
    jitter_counts = full_results[(chosen_key, "jitter")]
    white_counts = full_results[(chosen_key, "white")]
    say("chosen: Q.%d whitened error, w %d, D %d, C %d, L %d, A %d, S_a %d, S_o %d: jitter mismatch %.2e (%d), "
        "LLR within 1 LSB %.4f; white mismatch %.2e (%d, %d ties), LLR within 1 LSB %.4f"
        % (chosen.error_fraction, chosen.metric_bits, chosen.cost_shift, chosen.cost_cap, chosen.log_term_limit,
           chosen.prior_cap, chosen.prior_scale, chosen.output_scale, jitter_counts.rate(), jitter_counts.mismatches,
           jitter_counts.fraction(), white_counts.rate(), white_counts.mismatches, white_counts.ties,
           white_counts.fraction()))
    accuracy_ok = (jitter_counts.passes() and white_counts.passes()
                   and all((chosen_key, name, mean) in prior_results and prior_results[(chosen_key, name, mean)].passes()
                           for name in CHANNELS for mean in PRIOR_MEANS))

    # Keep the per-bit results of the chosen point
    finals = parallel(detect_task, [(SHARED["jitter"][index], chosen) for index in full], args.jobs)
    all_bits = np.concatenate([SHARED["jitter"][index].bits for index in full])
    reference_ext = np.concatenate([SHARED["references"]["jitter"][index][1] for index in full])
    fixed_ext = np.concatenate([final[1] for final in finals])
    fixed_error_rate = sum(bit_errors(final[0], SHARED["jitter"][index].bits)
                           for index, final in zip(full, finals)) / full_bits

    # Sweep the output scale by requantizing the chosen point
    scale_rows = []
    for lsb in OUTPUT_LSBS:
        output_scale, prior_scale = scales_for(chosen.cost_shift, lsb)
        params = replace(chosen, output_scale=output_scale, prior_scale=prior_scale)
        fixed_llr = detector.output_llr(fixed_ext, params)
        expected = detector.quantized_reference_llr(reference_ext, params)
        fraction = float(np.mean(np.abs(fixed_llr - expected) <= 1))
        clamped = float(np.mean(np.abs(fixed_llr) == detector.LLR_LIMIT))
        information = mutual_information(fixed_llr, all_bits)
        scale_rows.append((lsb, output_scale, prior_scale, fraction, clamped, information))
        say("  output LSB %.3f nat: S_o %3d S_a %4d, LLR within 1 LSB %.4f, clamped %.3f, I(b;LLR) %.5f bit"
            % (lsb, output_scale, prior_scale, fraction, clamped, information))

    # Erase a 512-bit burst in every sector and compare with the clean sector
    rng = np.random.default_rng([BURST_SEED, args.first_seed])
    starts = [int(rng.integers(BURST_GUARD, args.bits - BURST_BITS - BURST_GUARD)) for _ in full]
    if len(starts) >= 2:
        starts[0] = 0
        starts[1] = args.bits - BURST_BITS
    bursts = [channel.add_erasure(SHARED["jitter"][index], start, BURST_BITS) for index, start in zip(full, starts)]
    say("erasure check: one %d-bit burst in each of %d sectors" % (BURST_BITS, len(full)))
    burst_results = parallel(detect_task, [(sector, chosen) for sector in bursts], args.jobs)
    burst_rows = []
    for index, start, result in zip(full, starts, burst_results):
        bits = SHARED["jitter"][index].bits
        inside, left, right, near = burst_figures((result[0] < 0).astype(np.uint8), result[2],
                                                  (finals[index][0] < 0).astype(np.uint8), bits, start, BURST_BITS)
        burst_rows.append((index, start, inside, left, right, near))
        say("  sector %d burst at %5d: max |LLR| inside %d, added errors beyond %d bits %d left %d right, %d near"
            % (index, start, inside, BURST_GUARD, left, right, near))
    burst_ok = all(row[2] <= TARGET_BURST_LLR and row[3] + row[4] <= TARGET_BURST_ERRORS for row in burst_rows)

    # Sweep the target amplitude at the chosen point
    say("target amplitude: scales %s on %d sectors each" % (", ".join(map(str, TARGET_SCALES)), len(coarse)))
    scale_results = parallel(scale_task, [(scale, chosen, len(coarse), args.training_sectors)
                                          for scale in TARGET_SCALES], args.jobs)
    for scale, counts, errors_found, clipped in scale_results:
        say("  g = (%d, %d, %d): raw BER %.2e, clipped %.1e, %s"
            % (scale, 2 * scale, scale, errors_found / counts.bits, clipped / counts.bits, figures(counts)))

    # Write the tables
    write_outputs(args, config, points, coarse_results, full_results, chosen_key, chosen,
                  raw_ber, white_ber, errors, full_bits, gain, fixed_error_rate, scale_rows, prior_results, burst_rows,
                  scale_results, initial_code, initial_variance)

    # Report against the targets
    met = accuracy_ok and burst_ok and gain >= TARGET_PATTERN_GAIN
    say("accuracy targets %s at the chosen point, erasure targets %s, pattern bank gain %s"
        % ("met" if accuracy_ok else "MISSED", "met" if burst_ok else "MISSED",
           "met" if gain >= TARGET_PATTERN_GAIN else "MISSED"))
    say("tables written to %s" % args.out)
    return 0 if met else 1


def sweep_cell(counts, confirmed):
    return "%.1e / %.4f%s" % (counts.rate(), counts.fraction(), "" if confirmed else "*")


def write_outputs(args, config, points, coarse_results, full_results, chosen_key, chosen,
                  raw_ber, white_ber, errors, full_bits, gain, fixed_error_rate, scale_rows, prior_results, burst_rows,
                  scale_results, initial_code, initial_variance):
    # Write every point as CSV
    with open(os.path.join(args.out, "sweep.csv"), "w") as handle:
        handle.write("error_fraction,D,cap_nats,C,L,A,w,S_a,S_o,coarse_bits,coarse_mismatch,coarse_ties,"
                     "coarse_llr_fraction,full_bits,full_mismatch,full_ties,full_llr_fraction,"
                     "white_bits,white_mismatch,white_ties,white_llr_fraction\n")
        for key, params in points.items():
            jitter = coarse_results[(key, "jitter")]
            white = coarse_results[(key, "white")]
            line = "%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%.5f" % (
                key[0], key[1], key[2], params.cost_cap, params.log_term_limit, params.prior_cap, params.metric_bits,
                params.prior_scale, params.output_scale, jitter.bits, jitter.mismatches, jitter.ties,
                jitter.fraction())
            if (key, "jitter") in full_results:
                counts = full_results[(key, "jitter")]
                line += ",%d,%d,%d,%.5f" % (counts.bits, counts.mismatches, counts.ties, counts.fraction())
            else:
                line += ",,,,"
            line += ",%d,%d,%d,%.5f" % (white.bits, white.mismatches, white.ties, white.fraction())
            handle.write(line + "\n")

    # Write the grids and figures as reStructuredText
    sections = []
    for fraction in args.error_fractions:
        for name, title in (("jitter", "jitter channel"), ("white", "white noise, initial bank")):
            rows = []
            for shift in COST_SHIFTS:
                row = [str(shift)]
                for cap in CAP_NATS:
                    key = (fraction, shift, cap)
                    confirmed = name == "white" or (key, name) in full_results
                    counts = full_results.get((key, name), coarse_results[(key, name)])
                    row.append("%d: %s" % (points[key].metric_bits, sweep_cell(counts, confirmed)))
                rows.append(row)
            header = ["D"] + ["C = %d nats" % cap for cap in CAP_NATS]
            sections.append("Q.%d whitened error, %s\n\n%s" % (fraction, title, rst_table(header, rows)))

    burst_table = rst_table(["sector", "burst start", "max abs LLR inside", "added left", "added right", "added near"],
                            [tuple(str(cell) for cell in row) for row in burst_rows])
    scale_table = rst_table(["LLR LSB (nat)", "S_o", "S_a", "LLR within 1 LSB", "clamped", "I(b;LLR) (bit)"],
                            [("%.3f" % row[0], str(row[1]), str(row[2]), "%.4f" % row[3], "%.3f" % row[4],
                              "%.4f" % row[5]) for row in scale_rows])
    prior_table = rst_table(["Q", "D", "cap (nat)", "w", "channel", "prior mean (nat)", "mismatch", "LLR within 1 LSB"],
                            [("%d" % key[0], "%d" % key[1], "%d" % key[2], "%d" % points[key].metric_bits, name,
                              "%g" % mean, "%.1e" % counts.rate(), "%.4f" % counts.fraction())
                             for (key, name, mean), counts in prior_results.items()])
    target_table = rst_table(["g", "raw BER", "clipped", "mismatch", "LLR within 1 LSB"],
                             [("%d, %d, %d" % (scale, 2 * scale, scale), "%.2e" % (errors_found / counts.bits),
                               "%.1e" % (clipped / counts.bits), "%.1e" % counts.rate(), "%.4f" % counts.fraction())
                              for scale, counts, errors_found, clipped in scale_results])
    jitter = full_results[(chosen_key, "jitter")]
    white = full_results[(chosen_key, "white")]
    operating = rst_table(["figure", "value"], [
        ("raw BER, pattern bank", "%.2e" % raw_ber),
        ("raw BER, shared predictor set", "%.2e" % (errors[("jitter", "shared")] / full_bits)),
        ("raw BER, initial bank", "%.2e" % (errors[("jitter", "initial")] / full_bits)),
        ("fewer errors than the shared set", "%.0f%%" % (100 * gain)),
        ("fixed-point BER", "%.2e" % fixed_error_rate),
        ("hard-decision mismatch", "%.2e (%d of %d)" % (jitter.rate(), jitter.mismatches, jitter.bits - jitter.ties)),
        ("LLR within 1 LSB", "%.4f" % jitter.fraction()),
        ("raw BER, white noise, initial bank", "%.2e" % white_ber),
        ("hard-decision mismatch, white noise", "%.2e (%d of %d, %d ties apart)"
         % (white.rate(), white.mismatches, white.bits - white.ties, white.ties)),
        ("LLR within 1 LSB, white noise", "%.4f" % white.fraction()),
        ("taps-off noise variance", "%.1f LSB^2 (V = %d)" % (initial_variance, initial_code)),
    ])
    with open(os.path.join(args.out, "report.rst"), "w") as handle:
        handle.write("Operating point\n\n%s\n\n" % operating)
        handle.write("Sweep (w: mismatch / LLR fraction, * = coarse set only)\n\n%s\n\n" % "\n\n".join(sections))
        handle.write("Output scale\n\n%s\n\nA-priori LLRs\n\n%s\n\nErasure bursts\n\n%s\n\nTarget amplitude\n\n%s\n"
                     % (scale_table, prior_table, burst_table, target_table))

    # Write the chosen constants under the names of the interface specification
    target = config.target
    lines = [
        "localparam int unsigned COST_D = %d;" % chosen.cost_shift,
        "localparam int unsigned COST_CAP = %d;" % chosen.cost_cap,
        "localparam int unsigned APRI_CAP = %d;" % chosen.prior_cap,
        "localparam int unsigned METRIC_W = %d;" % chosen.metric_bits,
        "localparam int unsigned ERROR_FRAC = %d;" % chosen.error_fraction,
        "localparam logic [9:0] SA_RESET = 10'd%d;" % chosen.prior_scale,
        "localparam logic [7:0] SO_RESET = 8'd%d;" % chosen.output_scale,
        "localparam logic signed [7:0] G0_RESET = 8'sd%d;" % target[0],
        "localparam logic signed [7:0] G1_RESET = 8'sd%d;" % target[1],
        "localparam logic signed [7:0] G2_RESET = 8'sd%d;" % target[2],
        "localparam logic [23:0] INIT_VAR_RESET = 24'd%d;" % initial_code,
    ]
    with open(os.path.join(args.out, "localparams.svh"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    sys.exit(main())
