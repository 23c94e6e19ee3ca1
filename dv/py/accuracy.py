# Accuracy check of detector dumps

import argparse
import json
import sys
from dataclasses import replace

import numpy as np

import detector
import sectorio
from detector import DEFAULT_PARAMS, Params

TARGET_MISMATCH = 1e-4
TARGET_LLR_FRACTION = 0.99
TARGET_BURST_LLR = 1
TARGET_BURST_ERRORS = 2
BURST_GUARD = 16
REFERENCE_BATCH = 8

# A tie of the reference rounds to a few 1e-15 nats, far below any APP step of a real decision.
TIE_NATS = 1e-9


class InputError(Exception):
    pass


def mismatch_and_close(fixed_app, fixed_llr, reference_app, reference_ext, params):
    """Mismatches off the reference's ties, bits whose LLR error is at most 1 LSB, and ties.

    A reference APP of 0 is a tie with two max-log-MAP decisions, so those bits are counted apart
    and never as mismatches.
    """
    reference_app = np.asarray(reference_app)
    decided = np.abs(reference_app) > TIE_NATS
    mismatches = int(np.sum(((np.asarray(fixed_app) < 0) != (reference_app < 0)) & decided))
    expected = detector.quantized_reference_llr(reference_ext, params)
    close = int(np.sum(np.abs(np.asarray(fixed_llr) - expected) <= 1))
    return mismatches, close, int(np.sum(~decided))


def bursts(erased):
    """(start, length) of every run of erased bits."""
    flags = np.concatenate([[0], np.asarray(erased, dtype=np.int8), [0]])
    edges = np.flatnonzero(np.diff(flags))
    return [(int(start), int(stop - start)) for start, stop in zip(edges[0::2], edges[1::2])]


def burst_figures(burst_decisions, burst_llr, clean_decisions, bits, start, length):
    """Largest |LLR| inside a burst, and errors it adds beyond the guard on each side and within it."""
    end = start + length
    inside = int(np.max(np.abs(burst_llr[start:end])))
    added = (burst_decisions != bits) & (clean_decisions == bits)
    index = np.arange(len(bits))
    left = int(np.sum(added & (index < start - BURST_GUARD)))
    right = int(np.sum(added & (index >= end + BURST_GUARD)))
    near = int(np.sum(added & (((index >= start - BURST_GUARD) & (index < start))
                               | ((index >= end) & (index < end + BURST_GUARD)))))
    return inside, left, right, near


def split_dumps(paths, reader, sectors, name):
    """Per-sector values from one dump per sector or one dump for all of them."""
    lengths = [len(sector) for sector in sectors]
    if len(paths) == len(sectors):
        values = [reader(path) for path in paths]
        for path, value, length in zip(paths, values, lengths):
            if len(value) != length:
                raise InputError("%s: %d values for a %d-bit sector" % (path, len(value), length))
        return values
    if len(paths) == 1:
        value = reader(paths[0])
        if len(value) != sum(lengths):
            raise InputError("%s: %d values for %d bits of sectors" % (paths[0], len(value), sum(lengths)))
        return np.split(value, np.cumsum(lengths)[:-1])
    raise InputError("give one %s dump, or one per sector (%d sectors, %d dumps)" % (name, len(sectors), len(paths)))


def run_reference(sectors, coefficients, params, name):
    references = []
    for first in range(0, len(sectors), REFERENCE_BATCH):
        references += detector.reference(sectors[first:first + REFERENCE_BATCH], coefficients, params)
        print("%s: %d of %d sectors" % (name, len(references), len(sectors)), flush=True)
    return references


def parse_args(argv):
    parser = argparse.ArgumentParser(description="Check detector LLR dumps against the double-precision detector.")
    parser.add_argument("sectors", nargs="+", help="sector files, in the order the dumps hold them")
    parser.add_argument("--coefficients", required=True, help="coefficient file")
    parser.add_argument("--llr", action="append", required=True, help="LLR dump (repeat for one per sector)")
    parser.add_argument("--app", action="append", default=[], help="APP dump (repeat for one per sector)")
    parser.add_argument("--exact", action="store_true", help="also require bit-exact agreement with the integer model")
    parser.add_argument("--results", help="write every figure to this JSON file")
    parser.add_argument("--ber-range", type=float, nargs=2, default=(3e-3, 3e-2), metavar=("LOW", "HIGH"),
                        help="raw bit-error rate the sectors must show for the targets to apply")
    parser.add_argument("--cost-shift", type=int, default=DEFAULT_PARAMS.cost_shift)
    parser.add_argument("--cost-cap", type=int, default=DEFAULT_PARAMS.cost_cap)
    parser.add_argument("--prior-cap", type=int, default=DEFAULT_PARAMS.prior_cap)
    parser.add_argument("--metric-bits", type=int, default=DEFAULT_PARAMS.metric_bits)
    parser.add_argument("--prior-scale", type=int, default=DEFAULT_PARAMS.prior_scale)
    parser.add_argument("--output-scale", type=int, default=DEFAULT_PARAMS.output_scale)
    parser.add_argument("--error-fraction", type=int, default=DEFAULT_PARAMS.error_fraction)
    parser.add_argument("--log-term-limit", type=int, default=DEFAULT_PARAMS.log_term_limit)
    return parser.parse_args(argv)


def main(argv=None):
    args = parse_args(argv)

    # Read every input
    try:
        params = Params(cost_shift=args.cost_shift, cost_cap=args.cost_cap, prior_cap=args.prior_cap,
                        metric_bits=args.metric_bits, prior_scale=args.prior_scale,
                        output_scale=args.output_scale, error_fraction=args.error_fraction,
                        log_term_limit=args.log_term_limit).validate()
        sectors = [sectorio.read_sector(path) for path in args.sectors]
        coefficients = sectorio.read_coefficients(args.coefficients)
        if np.any(coefficients.variances == 0):
            raise InputError("%s: the double-precision detector needs every V above zero" % args.coefficients)
        llrs = split_dumps(args.llr, sectorio.read_llr_dump, sectors, "LLR")
        apps = split_dumps(args.app, sectorio.read_app_dump, sectors, "APP") if args.app else None
    except (OSError, ValueError, InputError, sectorio.FormatError) as error:
        print("error: %s" % error, file=sys.stderr)
        return 2
    total_bits = sum(len(sector) for sector in sectors)
    print("%d sectors, %d bits; D %d, C %d, L %d, A %d, w %d, S_a %d, S_o %d, Q.%d error"
          % (len(sectors), total_bits, params.cost_shift, params.cost_cap, params.log_term_limit, params.prior_cap,
             params.metric_bits, params.prior_scale, params.output_scale, params.error_fraction), flush=True)

    # Run the double-precision reference, and again without a-priori LLRs for the raw BER
    references = run_reference(sectors, coefficients, params, "reference")
    unaided = [replace(sector, priors=np.zeros_like(sector.priors)) for sector in sectors]
    if any(sector.priors.any() for sector in sectors):
        raw_references = run_reference(unaided, coefficients, params, "reference without a-priori LLRs")
    else:
        raw_references = references

    # Take hard decisions from the APP dump, or else from the LLR signs on both sides
    if apps is not None:
        decisions = [app < 0 for app in apps]
        expected_decisions = [reference[0] < 0 for reference in references]
        source = "APP dump"
    else:
        decisions = [llr < 0 for llr in llrs]
        expected_decisions = [detector.quantized_reference_llr(reference[1], params) < 0 for reference in references]
        source = "LLR signs"

    # Measure the accuracy figures, with the reference's ties counted apart
    ties = [np.abs(reference[0]) <= TIE_NATS for reference in references]
    mismatches = sum(int(np.sum((found != expected) & ~tie))
                     for found, expected, tie in zip(decisions, expected_decisions, ties))
    tie_bits = sum(int(np.sum(tie)) for tie in ties)
    tie_differing = sum(int(np.sum((found != expected) & tie))
                        for found, expected, tie in zip(decisions, expected_decisions, ties))
    decided_bits = total_bits - tie_bits
    close = sum(int(np.sum(np.abs(llr - detector.quantized_reference_llr(reference[1], params)) <= 1))
                for llr, reference in zip(llrs, references))
    clean = [index for index, sector in enumerate(sectors) if not sector.erased.any()]
    clean_bits = sum(len(sectors[index]) for index in clean)
    raw_errors = sum(int(np.sum((raw_references[index][0] < 0) != sectors[index].bits)) for index in clean)
    failures = []
    raw_ber = raw_errors / clean_bits if clean_bits else float("nan")
    results = {"sectors": len(sectors), "bits": total_bits, "clean_sectors": len(clean), "raw_ber": raw_ber,
               "ber_range": list(args.ber_range), "decisions_from": source,
               "priors": bool(any(sector.priors.any() for sector in sectors))}
    print("raw BER of the reference without a-priori LLRs %.3e on %d sectors without erasures"
          % (raw_ber, len(clean)))
    if not clean_bits or not args.ber_range[0] <= raw_ber <= args.ber_range[1]:
        failures.append("raw BER outside %.1e..%.1e, so the targets do not apply" % tuple(args.ber_range))
    if not decided_bits:
        failures.append("every bit is a tie of the reference")
    rate = mismatches / decided_bits if decided_bits else float("nan")
    fraction = close / total_bits
    print("hard-decision mismatch %.3e (%d of %d bits with a non-zero reference APP, from %s), target at most %.0e"
          % (rate, mismatches, decided_bits, source, TARGET_MISMATCH))
    print("ties of the reference (|APP| at most %.0e nat) %d bits, %d of them decided the other way, not counted"
          % (TIE_NATS, tie_bits, tie_differing))
    print("LLR within 1 LSB on %.5f of bits, target at least %.2f" % (fraction, TARGET_LLR_FRACTION))
    results.update(mismatches=mismatches, decided_bits=decided_bits, ties=tie_bits, ties_differing=tie_differing,
                   mismatch_rate=rate, mismatch_limit=TARGET_MISMATCH,
                   llr_close_fraction=fraction, llr_close_limit=TARGET_LLR_FRACTION,
                   burst_llr_limit=TARGET_BURST_LLR, burst_errors_limit=TARGET_BURST_ERRORS,
                   burst_guard=BURST_GUARD, bursts=[])
    if not rate <= TARGET_MISMATCH:
        failures.append("hard-decision mismatch")
    if fraction < TARGET_LLR_FRACTION:
        failures.append("LLR error")

    # Compare every erased burst with the same sector written without it
    for index, sector in enumerate(sectors):
        runs = bursts(sector.erased)
        if not runs:
            continue
        twins = [other for other in clean if np.array_equal(sectors[other].bits, sector.bits)]
        if not twins:
            failures.append("%s has an erasure burst and no clean sector with the same bits" % args.sectors[index])
            continue
        twin = twins[0]
        for start, length in runs:
            inside, left, right, near = burst_figures(decisions[index], llrs[index], decisions[twin],
                                                      sector.bits, start, length)
            print("%s: burst %d+%d, max |LLR| inside %d, added errors beyond %d bits %d left %d right, %d near"
                  % (args.sectors[index], start, length, inside, BURST_GUARD, left, right, near))
            results["bursts"].append({"sector": args.sectors[index], "start": start, "length": length,
                                      "inside": inside, "left": left, "right": right, "near": near})
            if inside > TARGET_BURST_LLR:
                failures.append("LLR magnitude inside the burst at %d" % start)
            if left + right > TARGET_BURST_ERRORS:
                failures.append("errors added by the burst at %d" % start)

    # Compare with the integer model
    if args.exact:
        differing = 0
        results["first_differences"] = []
        for index, sector in enumerate(sectors):
            model = detector.detect(sector.samples, sector.priors, sector.erased, coefficients, params)
            wrong = model.llr != llrs[index]
            if apps is not None:
                wrong |= model.app != apps[index]
            differing += int(np.sum(wrong))
            if wrong.any():
                first = int(np.flatnonzero(wrong)[0])
                results["first_differences"].append({"sector": args.sectors[index], "bit": first,
                                                     "count": int(np.sum(wrong)), "model": int(model.llr[first]),
                                                     "dump": int(llrs[index][first])})
                print("%s: first difference from the integer model at bit %d" % (args.sectors[index], first))
        print("bits differing from the integer model: %d" % differing)
        results["differing"] = differing
        if differing:
            failures.append("not bit-exact")

    results["failures"] = failures
    if args.results:
        with open(args.results, "w") as handle:
            json.dump(results, handle, indent=1)
    if failures:
        print("FAIL: %s" % "; ".join(failures))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
