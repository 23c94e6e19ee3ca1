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
BURST_SEED = 11

WIDTHS = (12, 13, 14, 15, 16)
COST_SHIFTS = (3, 4, 5, 6, 7, 8)
SPLITS = ("balanced", "cost-heavy")
OUTPUT_LSBS = (0.25, 0.375, 0.5, 0.75, 1.0)
DEFAULT_OUTPUT_LSB = 0.5
PRIOR_MEANS = (3.0, 8.0)
TARGET_SCALES = (12, 16, 20, 24)

# Coarse points worse than this are not confirmed on the full set.
CONFIRM_MISMATCH = 2e-4

# A chosen point keeps a quarter of the mismatch target in hand, because the rate measured on a
# few hundred thousand bits moves by about that much from one set of sectors to the next.
DESIGN_MISMATCH = 0.75 * TARGET_MISMATCH
CONFIRM_LLR_FRACTION = 0.99

SHARED = {}


def say(message):
    print("[%6.1f s] %s" % (time.time() - SHARED["start"], message), flush=True)


def caps(metric_bits, split):
    """C and A with C + A at its largest legal value for w-bit metrics."""
    half = 1 << (metric_bits - 1)
    total = (half - 1) // 4
    if split == "balanced":
        return total // 2, total - total // 2
    cost_cap = (half - 1 - total) // 4
    return cost_cap, total - cost_cap


def scales_for(cost_shift, lsb_nats):
    """S_o for an output LSB in nats, and the S_a that reads LLRs back on the same scale."""
    output_scale = min(255, max(1, round((1 << detector.SCALE_SHIFT) / ((1 << cost_shift) * lsb_nats))))
    prior_scale = min(4095, round(16 * (1 << detector.SCALE_SHIFT) / output_scale))
    return output_scale, prior_scale


def make_params(error_fraction, split, metric_bits, cost_shift, lsb_nats=DEFAULT_OUTPUT_LSB):
    cost_cap, prior_cap = caps(metric_bits, split)
    output_scale, prior_scale = scales_for(cost_shift, lsb_nats)
    return Params(cost_shift=cost_shift, cost_cap=cost_cap, prior_cap=prior_cap, metric_bits=metric_bits,
                  prior_scale=prior_scale, output_scale=output_scale, error_fraction=error_fraction).validate()


def parallel(function, tasks, jobs):
    # Fork after the shared data is in place so that workers inherit it.
    if jobs <= 1:
        return [function(*task) for task in tasks]
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        return pool.starmap(function, tasks)


def reference_task(indices, bank_name):
    sectors = [SHARED["sectors"][index] for index in indices]
    return detector.reference(sectors, SHARED[bank_name], SHARED["params"])


def compare(fixed, reference, params):
    return mismatch_and_close(fixed.app, fixed.llr, reference[0], reference[1], params)[:2]


def sweep_task(key, params, indices):
    mismatches = close = bits = 0
    for index in indices:
        sector = SHARED["sectors"][index]
        fixed = detector.detect(sector.samples, sector.priors, sector.erased, SHARED["coefficients"], params)
        counts = compare(fixed, SHARED["references"][index], params)
        mismatches += counts[0]
        close += counts[1]
        bits += len(sector)
    return key, mismatches, close, bits


def detect_task(sector, params):
    fixed = detector.detect(sector.samples, sector.priors, sector.erased, SHARED["coefficients"], params)
    return fixed.app, fixed.extrinsic, fixed.llr


def prior_task(key, prior_mean, index, params):
    # Draw the sector with priors on the output LLR scale
    config = SHARED["config"]
    sector = channel.make_sector(config, SHARED["bits"], SHARED["seed"] + PRIOR_SEED + index, prior_mean=prior_mean,
                                 prior_lsb=params.llr_lsb_nats())
    fixed = detector.detect(sector.samples, sector.priors, sector.erased, SHARED["coefficients"], params)
    reference = detector.reference([sector], SHARED["coefficients"], params)[0]
    mismatches, close = compare(fixed, reference, params)
    return key, prior_mean, mismatches, close, len(sector)


def scale_task(scale, params, count, training_count):
    config = replace(SHARED["config"], target=(scale, 2 * scale, scale))
    bits = SHARED["bits"]
    training = [channel.make_sector(config, bits, SCALE_SEED + 100 + index) for index in range(training_count)]
    coefficients = detector.quantize_bank(channel.estimate_bank(training))
    sectors = [channel.make_sector(config, bits, SHARED["seed"] + SCALE_SEED + index) for index in range(count)]
    references = detector.reference(sectors, coefficients, params)
    mismatches = close = errors = clipped = 0
    for sector, reference in zip(sectors, references):
        fixed = detector.detect(sector.samples, sector.priors, sector.erased, coefficients, params)
        counts = compare(fixed, reference, params)
        mismatches += counts[0]
        close += counts[1]
        errors += int(np.sum((reference[0] < 0) != sector.bits))
        clipped += int(np.sum((sector.samples <= channel.SAMPLE_MIN) | (sector.samples >= channel.SAMPLE_MAX)))
    return scale, mismatches, close, errors, clipped, count * bits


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


def main(argv=None):
    parser = argparse.ArgumentParser(description="Fixed-point study of the DDNP detector.")
    parser.add_argument("--out", default="build/study")
    parser.add_argument("--sectors", type=int, default=40, help="full-length sectors for confirmed points")
    parser.add_argument("--coarse-sectors", type=int, default=3, help="sectors for the coarse sweep")
    parser.add_argument("--training-sectors", type=int, default=2)
    parser.add_argument("--bits", type=int, default=40960)
    parser.add_argument("--first-seed", type=int, default=TEST_SEED, help="seed of the first test sector")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--error-fractions", type=int, nargs="+", default=[2, 4, 5],
                        help="fraction bits of the whitened error (2 as specified)")
    args = parser.parse_args(argv)

    SHARED["start"] = time.time()
    SHARED["bits"] = args.bits
    SHARED["seed"] = args.first_seed
    config = channel.ChannelConfig()
    SHARED["config"] = config
    os.makedirs(args.out, exist_ok=True)
    coarse = list(range(min(args.coarse_sectors, args.sectors)))
    full = list(range(args.sectors))
    full_bits = args.sectors * args.bits

    # Estimate the bank
    say("channel: density %.2f, SNR %.1f dB, jitter %.2f, width %.2f, pops %.1e/bit, target %s"
        % (config.density, config.snr_db, config.jitter, config.width_variation, config.pop_rate, config.target))
    training = [channel.make_sector(config, args.bits, TRAINING_SEED + index) for index in range(args.training_sectors)]
    bank = channel.estimate_bank(training)
    shared_bank = channel.estimate_bank(training, shared=True)
    initial_variance = channel.noise_variance(training, config.target)
    SHARED["coefficients"] = detector.quantize_bank(bank)
    SHARED["shared"] = detector.quantize_bank(shared_bank)
    SHARED["initial"] = detector.quantize_bank(channel.ideal_bank(config.target, initial_variance))
    sectorio.write_coefficients(os.path.join(args.out, "coefficients.txt"), SHARED["coefficients"])
    say("bank from %d training sectors: s2 %.1f..%.1f LSB^2, taps-off noise variance %.1f LSB^2"
        % (args.training_sectors, bank.variances.min(), bank.variances.max(), initial_variance))

    # Draw the test sectors and run the reference
    SHARED["sectors"] = [channel.make_sector(config, args.bits, args.first_seed + index, tag=index % 16) for index in full]
    SHARED["params"] = detector.DEFAULT_PARAMS
    halves = [full[0::2], full[1::2]] if args.jobs > 1 and len(full) > 1 else [full]
    say("double-precision reference on %d sectors of %d bits" % (len(full), args.bits))
    references = {}
    errors = {}
    for name in ("coefficients", "shared", "initial"):
        results = parallel(reference_task, [(half, name) for half in halves], args.jobs)
        per_sector = {}
        for half, result in zip(halves, results):
            per_sector.update(zip(half, result))
        references[name] = [per_sector[index] for index in full]
        errors[name] = sum(bit_errors(references[name][index][0], SHARED["sectors"][index].bits) for index in full)
    SHARED["references"] = references["coefficients"]
    raw_ber = errors["coefficients"] / full_bits
    gain = 1.0 - errors["coefficients"] / max(errors["shared"], 1)
    say("raw BER %.3e with the pattern bank, %.3e with one shared predictor set (%.0f%% fewer errors), "
        "%.3e with the initial bank" % (raw_ber, errors["shared"] / full_bits, 100 * gain, errors["initial"] / full_bits))

    # Sweep every legal point on the coarse set
    points = {}
    for fraction in args.error_fractions:
        for split in SPLITS:
            for width in WIDTHS:
                for shift in COST_SHIFTS:
                    points[(fraction, split, width, shift)] = make_params(fraction, split, width, shift)
    say("coarse sweep: %d points on %d sectors" % (len(points), len(coarse)))
    chunks = [coarse[0::2], coarse[1::2]] if args.jobs > 1 and len(coarse) > 1 else [coarse]
    tasks = [(key, params, chunk) for key, params in points.items() for chunk in chunks]
    coarse_results = {key: [0, 0, 0] for key in points}
    for key, mismatches, close, bits in parallel(sweep_task, tasks, args.jobs):
        coarse_results[key][0] += mismatches
        coarse_results[key][1] += close
        coarse_results[key][2] += bits
    for fraction in args.error_fractions:
        for split in SPLITS:
            cells = []
            for width in WIDTHS:
                best = min(COST_SHIFTS, key=lambda shift: coarse_results[(fraction, split, width, shift)][0])
                mismatches, close, bits = coarse_results[(fraction, split, width, best)]
                cells.append("w%d D%d %.1e %.4f" % (width, best, mismatches / bits, close / bits))
            say("  Q.%d %-10s best per width: %s" % (fraction, split, " | ".join(cells)))

    # Confirm the promising points on the full set
    promising = [key for key, (mismatches, close, bits) in coarse_results.items()
                 if mismatches / bits <= CONFIRM_MISMATCH and close / bits >= CONFIRM_LLR_FRACTION]
    say("confirming %d points on %d sectors" % (len(promising), len(full)))
    halves = [full[0::2], full[1::2]] if args.jobs > 1 and len(full) > 1 else [full]
    tasks = [(key, points[key], half) for key in promising for half in halves]
    full_results = {key: [0, 0, 0] for key in promising}
    for key, mismatches, close, bits in parallel(sweep_task, tasks, args.jobs):
        full_results[key][0] += mismatches
        full_results[key][1] += close
        full_results[key][2] += bits

    def passes(counts, limit=TARGET_MISMATCH):
        mismatches, close, bits = counts
        return mismatches / bits <= limit and close / bits >= TARGET_LLR_FRACTION

    specified = [key for key in promising if key[0] == 2]
    best_specified = min(specified, key=lambda key: (full_results[key][0], key[2])) if specified else None
    if best_specified:
        mismatches, close, bits = full_results[best_specified]
        say("best point with the specified Q.2 error: w %d D %d %s caps, mismatch %.2e, LLR within 1 LSB %.4f"
            % (best_specified[2], best_specified[3], best_specified[1], mismatches / bits, close / bits))

    # Take the narrowest metrics that keep the design margin, then the fewest mismatches
    passing = sorted((key for key in promising if passes(full_results[key], DESIGN_MISMATCH)),
                     key=lambda key: (key[2], full_results[key][0], key[0]))
    say("%d points meet both targets without a-priori LLRs" % len(passing))

    # Keep the first one that also meets them with a-priori LLRs
    prior_results = {}
    chosen_key = None
    for key in passing:
        tasks = [(key, mean, index, points[key]) for mean in PRIOR_MEANS for index in coarse]
        for _, mean, mismatches, close, bits in parallel(prior_task, tasks, args.jobs):
            counts = prior_results.setdefault((key, mean), [0, 0, 0])
            counts[0] += mismatches
            counts[1] += close
            counts[2] += bits
        verdict = all(passes(prior_results[(key, mean)]) for mean in PRIOR_MEANS)
        say("  a-priori check of Q.%d %s w %d D %d: %s" % (key[0], key[1], key[2], key[3], ", ".join(
            "mean %g nats mismatch %.1e LLR %.4f" % (mean, prior_results[(key, mean)][0] / prior_results[(key, mean)][2],
                                                    prior_results[(key, mean)][1] / prior_results[(key, mean)][2])
            for mean in PRIOR_MEANS)))
        if verdict:
            chosen_key = key
            break
    if chosen_key is None:
        say("no point meets the accuracy targets with and without a-priori LLRs")
        chosen_key = passing[0] if passing else best_specified
    if chosen_key is None:
        say("no point was confirmed; nothing to report")
        return 1
    chosen = points[chosen_key]
    mismatches, close, bits = full_results[chosen_key]
    say("chosen: Q.%d whitened error, w %d, D %d, C %d, A %d, S_a %d, S_o %d: mismatch %.2e (%d), "
        "LLR within 1 LSB %.4f" % (chosen.error_fraction, chosen.metric_bits, chosen.cost_shift, chosen.cost_cap,
                                   chosen.prior_cap, chosen.prior_scale, chosen.output_scale, mismatches / bits,
                                   mismatches, close / bits))
    accuracy_ok = passes(full_results[chosen_key]) and all(
        (chosen_key, mean) in prior_results and passes(prior_results[(chosen_key, mean)]) for mean in PRIOR_MEANS)

    # Keep the per-bit results of the chosen point
    finals = parallel(detect_task, [(SHARED["sectors"][index], chosen) for index in full], args.jobs)
    all_bits = np.concatenate([SHARED["sectors"][index].bits for index in full])
    reference_ext = np.concatenate([SHARED["references"][index][1] for index in full])
    fixed_ext = np.concatenate([final[1] for final in finals])
    fixed_error_rate = sum(bit_errors(final[0], SHARED["sectors"][index].bits)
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
    bursts = [channel.add_erasure(SHARED["sectors"][index], start, BURST_BITS) for index, start in zip(full, starts)]
    say("erasure check: one %d-bit burst in each of %d sectors" % (BURST_BITS, len(full)))
    burst_results = parallel(detect_task, [(sector, chosen) for sector in bursts], args.jobs)
    burst_rows = []
    for index, start, result in zip(full, starts, burst_results):
        bits = SHARED["sectors"][index].bits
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
    for scale, mismatches, close, errors_found, clipped, bits in scale_results:
        say("  g = (%d, %d, %d): raw BER %.2e, clipped %.1e, mismatch %.2e, LLR within 1 LSB %.4f"
            % (scale, 2 * scale, scale, errors_found / bits, clipped / bits, mismatches / bits, close / bits))

    # Write the tables
    initial_code = int(SHARED["initial"].variances[0])
    write_outputs(args, config, points, coarse_results, full_results, chosen_key, chosen,
                  raw_ber, errors, full_bits, gain, fixed_error_rate, scale_rows, prior_results, burst_rows,
                  scale_results, initial_code, initial_variance)

    # Report against the targets
    met = accuracy_ok and burst_ok and gain >= TARGET_PATTERN_GAIN
    say("accuracy targets %s at the chosen point, erasure targets %s, pattern bank gain %s"
        % ("met" if accuracy_ok else "MISSED", "met" if burst_ok else "MISSED",
           "met" if gain >= TARGET_PATTERN_GAIN else "MISSED"))
    say("tables written to %s" % args.out)
    return 0 if met else 1


def write_outputs(args, config, points, coarse_results, full_results, chosen_key, chosen,
                  raw_ber, errors, full_bits, gain, fixed_error_rate, scale_rows, prior_results, burst_rows,
                  scale_results, initial_code, initial_variance):
    # Write every point as CSV
    with open(os.path.join(args.out, "sweep.csv"), "w") as handle:
        handle.write("error_fraction,split,w,D,C,A,S_a,S_o,cap_nats,coarse_bits,coarse_mismatch,coarse_llr_fraction,"
                     "full_bits,full_mismatch,full_llr_fraction\n")
        for key, params in points.items():
            mismatches, close, bits = coarse_results[key]
            line = "%d,%s,%d,%d,%d,%d,%d,%d,%.2f,%d,%d,%.5f" % (
                key[0], key[1], key[2], key[3], params.cost_cap, params.prior_cap, params.prior_scale,
                params.output_scale, params.cost_cap * params.cost_lsb(), bits, mismatches, close / bits)
            if key in full_results:
                mismatches, close, bits = full_results[key]
                line += ",%d,%d,%.5f" % (bits, mismatches, close / bits)
            else:
                line += ",,,"
            handle.write(line + "\n")

    # Write the grids and figures as reStructuredText
    sections = []
    for fraction in args.error_fractions:
        for split in SPLITS:
            rows = []
            for width in WIDTHS:
                cost_cap, prior_cap = caps(width, split)
                row = [str(width), "%d/%d" % (cost_cap, prior_cap)]
                for shift in COST_SHIFTS:
                    key = (fraction, split, width, shift)
                    mismatches, close, bits = full_results.get(key, coarse_results[key])
                    mark = "" if key in full_results else "*"
                    row.append("%.1e / %.3f%s" % (mismatches / bits, close / bits, mark))
                rows.append(row)
            header = ["w", "C/A"] + ["D=%d" % shift for shift in COST_SHIFTS]
            sections.append("Q.%d whitened error, %s caps\n\n%s" % (fraction, split, rst_table(header, rows)))

    burst_table = rst_table(["sector", "burst start", "max abs LLR inside", "added left", "added right", "added near"],
                            [tuple(str(cell) for cell in row) for row in burst_rows])
    scale_table = rst_table(["LLR LSB (nat)", "S_o", "S_a", "LLR within 1 LSB", "clamped", "I(b;LLR) (bit)"],
                            [("%.3f" % row[0], str(row[1]), str(row[2]), "%.4f" % row[3], "%.3f" % row[4],
                              "%.4f" % row[5]) for row in scale_rows])
    prior_table = rst_table(["Q", "caps", "w", "D", "prior mean (nat)", "mismatch", "LLR within 1 LSB"],
                            [("%d" % key[0], key[1], "%d" % key[2], "%d" % key[3], "%g" % mean,
                              "%.1e" % (values[0] / values[2]), "%.4f" % (values[1] / values[2]))
                             for (key, mean), values in prior_results.items()])
    target_table = rst_table(["g", "raw BER", "clipped", "mismatch", "LLR within 1 LSB"],
                             [("%d, %d, %d" % (scale, 2 * scale, scale), "%.2e" % (errors_found / bits),
                               "%.1e" % (clipped / bits), "%.1e" % (mismatches / bits), "%.4f" % (close / bits))
                              for scale, mismatches, close, errors_found, clipped, bits in scale_results])
    mismatches, close, bits = full_results[chosen_key]
    operating = rst_table(["figure", "value"], [
        ("raw BER, pattern bank", "%.2e" % raw_ber),
        ("raw BER, shared predictor set", "%.2e" % (errors["shared"] / full_bits)),
        ("raw BER, initial bank", "%.2e" % (errors["initial"] / full_bits)),
        ("fewer errors than the shared set", "%.0f%%" % (100 * gain)),
        ("fixed-point BER", "%.2e" % fixed_error_rate),
        ("hard-decision mismatch", "%.2e (%d of %d)" % (mismatches / bits, mismatches, bits)),
        ("LLR within 1 LSB", "%.4f" % (close / bits)),
        ("taps-off noise variance", "%.1f LSB^2 (V = %d)" % (initial_variance, initial_code)),
    ])
    with open(os.path.join(args.out, "report.rst"), "w") as handle:
        handle.write("Operating point\n\n%s\n\n" % operating)
        handle.write("Sweep (mismatch / LLR fraction, * = coarse set only)\n\n%s\n\n" % "\n\n".join(sections))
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
