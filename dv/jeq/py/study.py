# Loop study of the equalizer

import os

os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import argparse
import json
import math
import multiprocessing
import sys
import time
from dataclasses import replace

import numpy as np

import channel2
import model
from channel2 import ChannelConfig
from model import LoopConfig

TARGETS = {"121": (16, 32, 16), "1-1.2-0.4": (16, 19, 6), "1-0.9-0.3": (16, 14, 5)}
OFFSETS = (-0.002, 0.002)

ACQ_RMS_LIMIT = 0.04
JOINT_GAIN_LIMIT = 1.5
LMS_GAP_LIMIT = 0.5

# Symbols at the end of the preamble over which the acquisition error is measured
ACQ_WINDOW = 64

REFERENCE_SEED = 7000
ACQ_SEED = 100000
TRACK_SEED = 200000
LMS_SEED = 300000
SYNC_SEED = 400000

ACQ_GAINS = (5, 4)
TRK_GAINS = (5, 6)
LMS_MU = 8
SYNC_TOLERANCE = 2
SYNC_SECTORS = 40

# Fixed-point paths and their widths in the package, 0 where the interface leaves it to the unit
WIDTHS = (("u", 12), ("fir_sum", 0), ("y", 16), ("E", 25), ("e", 12), ("gradient", 0), ("w", 20))

# Zero-phase start as specified, and from groups 4 to 7 with the jump before group 28
VARIANTS = {"earlier": {"zps_first": 0, "zps_apply": 24}, "specified": {}, "cycle": {"cycle": True}}
DESCRIPTIONS = {"earlier": "zero-phase start from groups 0 to 3, jump before group 24, as first drafted",
                "specified": "as specified", "cycle": "as specified with decisions from the preamble cycle"}

# Design of the LMS, tracking and fixed-point runs
LOOP_VARIANT = "specified"

SHARED = {}


def say(message):
    print("[%6.1f s] %s" % (time.time() - SHARED["start"], message), flush=True)


def parallel(function, tasks, jobs):
    if jobs <= 1:
        return [function(task) for task in tasks]
    with multiprocessing.Pool(jobs) as pool:
        return pool.map(function, tasks, chunksize=1)


def aligned(gate, config):
    r1_delay, r2_delay, frac = model.reader_delays(gate.skew)
    return replace(config, r1_delay=r1_delay, r2_delay=r2_delay, r2_frac=frac)


def reference(target, channel, bits=30000, main_tap=LoopConfig.main_tap):
    """MMSE equalizers at the written symbols' centres: joint and single-reader with the held tap at
    one, and joint without a held tap, with the raw bit-error rate of the joint one."""
    gate = channel2.read_gate(replace(channel, data_bits=bits, phase=0.37), REFERENCE_SEED)
    config = aligned(gate, LoopConfig(target=target, main_tap=main_tap))
    u = model.sampled(gate, config)
    desired = model.written_ideal(gate.bits, target)
    first, last = 600, len(gate.bits) - 40
    result = {}
    for name, readers, hold in (("joint", "joint", True), ("r1", "r1", True), ("r2", "r2", True),
                                ("free", "joint", False)):
        taps, delay, snr = model.mmse(u, desired, config, first, last, readers, hold=hold)
        main = config.main_tap if hold else int(np.argmax(np.abs(taps[0])))
        result[name] = {"taps": np.round(taps).astype(np.int64), "main": main, "snr": snr, "delay": delay}

    # Count the raw errors of a Viterbi on the joint output
    joint = result["joint"]
    rows = model.fir_rows(u)
    y = np.einsum("rkj,rj->k", rows, joint["taps"] / model.TAP_ONE) / 4.0
    viterbi = model.Viterbi(target, fixed=False)
    decided = []
    for k in range(first, last):
        viterbi.step(16.0 * y[k])
        if k - first >= model.DECISION_GROUPS * model.LANES + model.LANES:
            decided.append(viterbi.paths[0] >> (model.DECISION_GROUPS * model.LANES) & 1)
    decided = np.array(decided)
    start = first + model.DECISION_GROUPS * model.LANES + model.LANES - model.DECISION_GROUPS * model.LANES
    truth = gate.bits[start - joint["delay"]:start - joint["delay"] + len(decided)]
    joint["ber"] = float(np.mean(decided != truth))
    return result


def timing_errors(trace, gate, config):
    """Timing error in symbols of every placed instant, and the written symbol it lands on."""
    positions = np.array(trace.positions, dtype=np.float64) / model.POS_ONE - config.r1_delay
    time_symbols = gate.symbol_time(positions)
    nearest = np.rint(time_symbols)
    return time_symbols - nearest, nearest.astype(np.int64)


def preamble_lock(target, taps, main, seeds=4, groups=512):
    """Mean timing error of the acquisition loop at rest on a long preamble, offset zero."""
    channel = SHARED["channel"]
    means = []
    for index in range(seeds):
        gate = channel2.read_gate(replace(channel, preamble_bits=4 * groups + 64, data_bits=64,
                                          phase=0.25 * index + 0.1), REFERENCE_SEED + 10 + index)
        config = aligned(gate, LoopConfig(target=target, period=channel.ratio, kp_acq=6, ki_acq=8, main_tap=main,
                                          acq_groups=groups, freeze=True, **VARIANTS["cycle"]))
        trace = model.Loop(config, gate.samples, taps=taps).run(max_groups=groups)
        error, _ = timing_errors(trace, gate, config)
        means.append(float(np.mean(error[groups // 2:])))
    return float(np.mean(means)), float(np.std(means))


def acquisition_trial(task):
    target, taps, main, gains, offset, seed, fixed, lock, variant = task
    rng = np.random.default_rng(seed)
    channel = SHARED["channel"]
    period = channel.ratio * (1.0 + offset)
    phase = rng.uniform(0.0, period)
    channel = replace(channel, offset=offset, phase=phase, data_bits=64)
    gate = channel2.read_gate(channel, seed)
    kp, ki = gains
    config = aligned(gate, LoopConfig(target=target, period=channel.ratio, kp_acq=kp, ki_acq=ki, main_tap=main,
                                      acq_groups=channel.preamble_bits // 4, freeze=True, **variant))
    trace = model.Loop(config, gate.samples, fixed=fixed, taps=taps).run(
        max_groups=channel.preamble_bits // 4 + 2)
    error, nearest = timing_errors(trace, gate, config)
    window = (nearest >= channel.preamble_bits - ACQ_WINDOW) & (nearest < channel.preamble_bits)
    chosen = error[window] - lock
    chosen = (chosen + 0.5) % 1.0 - 0.5
    return float(np.sqrt(np.mean(chosen ** 2))), int(window.sum()), bool(trace.clamp)


def acquisition(target, reference_taps, main, gains, trials, seed, fixed=False, lock=0.0, jobs=2, variant=None,
                offsets=OFFSETS):
    tasks = []
    for index in range(trials):
        offset = offsets[index % len(offsets)]
        tasks.append((target, reference_taps, main, gains, offset, seed + index, fixed, lock, variant or {}))
    results = parallel(acquisition_trial, tasks, jobs)
    rms = np.array([r[0] for r in results])
    return rms


def symbol_slips(error, nearest, first_group, lock):
    """Slips of the placed symbols against the written ones from first_group on."""
    shifted = error - lock
    index = nearest + np.rint(shifted - ((shifted + 0.5) % 1.0 - 0.5)).astype(np.int64)
    offsets = index - np.arange(index.size).reshape(index.shape)
    offsets = offsets[first_group:].ravel()
    return int(np.count_nonzero(np.diff(offsets))), offsets


def tracking_trial(task, freq=None):
    target, taps, main, gains, offset, seed, bits, mu, lock, readers, fixed, variant = task
    rng = np.random.default_rng(seed)
    channel = SHARED["channel"]
    period = channel.ratio * (1.0 + offset)
    phase = rng.uniform(0.0, period)
    channel = replace(channel, offset=offset, phase=phase, data_bits=bits)
    gate = channel2.read_gate(channel, seed)
    acq = channel.preamble_bits // 4
    config = aligned(gate, LoopConfig(target=target, period=channel.ratio, kp_acq=ACQ_GAINS[0], ki_acq=ACQ_GAINS[1],
                                      kp_trk=gains[0], ki_trk=gains[1], main_tap=main, acq_groups=acq,
                                      sync=channel.sync, sync_tolerance=SHARED.get("tolerance", SYNC_TOLERANCE),
                                      data_len=bits, mu=mu,
                                      freeze=mu is None,
                                      readers=readers, **variant))
    if mu is None:
        config = replace(config, mu=0)
    trace = model.Loop(config, gate.samples, fixed=fixed, taps=taps, freq=freq).run()
    error, nearest = timing_errors(trace, gate, config)
    result = {"sync": trace.sync, "clamp": trace.clamp, "taps": trace.taps, "peaks": dict(trace.peaks),
              "freq": trace.final_freq}
    result["peaks"]["w"] = float(np.max(np.abs(trace.taps)))
    if trace.sync < 0:
        return result
    slips, offsets = symbol_slips(error, nearest, acq, lock)
    result["slips"] = slips
    first = trace.sync + 1
    symbols = np.arange(first, first + bits)
    groups = symbols // model.LANES
    keep = groups < len(trace.y)
    symbols = symbols[keep]
    y = np.array([trace.y[k // model.LANES][k % model.LANES] for k in symbols], dtype=np.float64) / 16.0
    written = gate.data_start + (symbols - first)
    desired = model.written_ideal(gate.bits, target)[written]
    e = y - desired
    result["snr"] = segment_snr(desired, e, 1)
    result["shift"] = best_shift(gate, symbols, first, y, target)
    result["snr_last"] = segment_snr(desired[len(e) // 2:], e[len(e) // 2:], 1)
    result["segments"] = segment_snr(desired, e, 8)
    timing = error[acq:] - lock
    timing = (timing + 0.5) % 1.0 - 0.5
    result["rms"] = pooled(timing)
    result["mean"] = float(np.mean(timing))
    result["jitter"] = float(np.std(timing))
    result["decision_errors"] = int(sum(1 for k in symbols if k in trace.bits and
                                        trace.bits[k] != gate.bits[gate.data_start + k - first]))
    return result


def best_shift(gate, symbols, first, y, target):
    """Offset in symbols between the delivered data and the written data that fits best."""
    ideal = model.written_ideal(gate.bits, target)
    best = None
    for shift in (-2, -1, 0, 1, 2):
        written = gate.data_start + (symbols - first) + shift
        keep = (written >= 2) & (written < len(ideal))
        power = np.mean((y[keep] - ideal[written[keep]]) ** 2)
        if best is None or power < best[0]:
            best = (power, shift)
    return best[1]


def tracking_chain(task):
    """Sectors of one track in a row, taps and frequency carried as the block carries them."""
    target, taps, main, offset, count, seed, variant = task
    freq = None
    rows = []
    for index in range(count):
        result = tracking_trial((target, taps, main, TRK_GAINS, offset, seed + index, 40960, LMS_MU,
                                 SHARED["lock"], "joint", False, variant), freq=freq)
        taps = np.rint(result["taps"]).astype(np.int64)
        freq = result["freq"] if result["sync"] >= 0 and not result["clamp"] else None
        rows.append(tracking_row(offset, result))
    return rows


def tracking_row(offset, result):
    row = {"offset": float(offset), "sync": int(result["sync"]), "clamp": bool(result["clamp"])}
    if result["sync"] >= 0:
        row.update({key: result[key] for key in ("slips", "snr", "rms", "mean", "jitter", "decision_errors",
                                                 "peaks", "shift")})
    return row


def report_tracking(label, rows, failures):
    for row in rows:
        if row["sync"] < 0:
            say("%s offset %+.3f%%: sync mark missed" % (label, 100 * row["offset"]))
        else:
            say("%s offset %+.3f%%: sync %d, %d slips, data %+d symbols off, timing error %.2f%% RMS (mean %+.2f%%, "
                "spread %.2f%%), output SNR %.2f dB" % (
                    label, 100 * row["offset"], row["sync"], row["slips"], row["shift"], 100 * row["rms"],
                    100 * row["mean"], 100 * row["jitter"], row["snr"]))
    missed = sum(1 for row in rows if row["sync"] < 0)
    slipped = sum(1 for row in rows if row.get("slips", 0) > 0)
    shifted = sum(1 for row in rows if row.get("shift", 0) != 0)
    say("%s: %d sectors, %d missed the sync mark, %d slipped, %d delivered shifted data" % (
        label, len(rows), missed, slipped, shifted))
    if missed or slipped or shifted:
        failures.append("%s: %d missed, %d slipped, %d shifted" % (label, missed, slipped, shifted))
    return {"missed": missed, "slipped": slipped, "shifted": shifted}


def segment_snr(desired, error, pieces):
    values = []
    for part in range(pieces):
        lo = part * len(error) // pieces
        hi = (part + 1) * len(error) // pieces
        values.append(10.0 * math.log10(np.mean(desired[lo:hi] ** 2) / np.mean(error[lo:hi] ** 2)))
    return values[0] if pieces == 1 else values


def pooled(values):
    values = np.asarray(values, dtype=np.float64)
    return float(np.sqrt(np.mean(values ** 2)))


def acquisition_table(references, locks, gains, variant, offsets, trials, jobs, fixed=False, channel=None):
    rows = []
    for name, target in TARGETS.items():
        ref = references[name]["free"]
        for offset in offsets:
            pair = (-offset, offset) if offset else (0.0,)
            rms = acquisition(target, ref["taps"], ref["main"], gains, trials, ACQ_SEED, fixed=fixed,
                              lock=locks[name], jobs=jobs, variant=variant, offsets=pair)
            rows.append({"target": name, "offset": offset, "rms": pooled(rms), "worst": float(rms.max()),
                         "passing": float(np.mean(rms < ACQ_RMS_LIMIT))})
            say("acquisition %-10s offset %.2f%%: RMS %.2f%%, worst sector %.2f%%, %.0f%% of sectors below 4%%" % (
                name, 100 * offset, 100 * rows[-1]["rms"], 100 * rows[-1]["worst"], 100 * rows[-1]["passing"]))
    return rows


def gain_sweep(target, ref, lock, variant, offsets, trials, jobs, kp_range=range(2, 9), ki_range=range(0, 9)):
    grid = {}
    for kp in kp_range:
        for ki in ki_range:
            rms = acquisition(target, ref["taps"], ref["main"], (kp, ki), trials, ACQ_SEED, lock=lock, jobs=jobs,
                              variant=variant, offsets=offsets)
            grid[(kp, ki)] = pooled(rms)
    return grid


def lms_chain(task):
    """Sectors in a row from the reset taps, the taps carried from one to the next."""
    target, readers, mu, sectors, bits, seed = task
    taps = np.zeros((model.READERS, model.FIR_TAPS), dtype=np.int64)
    taps[1 if readers == "r2" else 0, model.LoopConfig().main_tap] = model.TAP_ONE
    segments = []
    for index in range(sectors):
        result = tracking_trial((target, taps, model.LoopConfig().main_tap, TRK_GAINS, 0.0, seed + index, bits, mu,
                                 SHARED["lock"], readers, False, VARIANTS[LOOP_VARIANT]))
        if result["sync"] < 0:
            segments.append(None)
            continue
        taps = np.rint(result["taps"]).astype(np.int64)
        segments.append((result["segments"], result["shift"]))
    return segments


def lms_study(target, mmse_snr, mu, chains, sectors, bits, jobs, readers="joint"):
    tasks = [(target, readers, mu, sectors, bits, LMS_SEED + 100 * index) for index in range(chains)]
    results = parallel(lms_chain, tasks, jobs)
    rows = []
    for index, segments in enumerate(results):
        for sector, entry in enumerate(segments):
            if entry is None:
                say("LMS %s MU %d chain %d sector %d: sync mark missed" % (readers, mu, index, sector + 1))
                rows.append({"chain": index, "sector": sector + 1, "missed": True})
                continue
            values, shift = entry
            if shift:
                say("LMS %s MU %d chain %d sector %d: data delivered %+d symbols off" % (
                    readers, mu, index, sector + 1, shift))
                rows.append({"chain": index, "sector": sector + 1, "shift": shift})
                continue
            say("LMS %s MU %d chain %d sector %d: output SNR by eighths %s dB" % (
                readers, mu, index, sector + 1, " ".join("%.2f" % v for v in values)))
            rows.append({"chain": index, "sector": sector + 1, "segments": values})
    finals = [np.mean(row["segments"]) for row in rows if row["sector"] == sectors and "segments" in row]
    final = float(np.mean(finals)) if finals else float("nan")
    say("LMS %s MU %d: %.2f dB over sector %d, MMSE %.2f dB, gap %.2f dB" % (
        readers, mu, final, sectors, mmse_snr, mmse_snr - final))
    return {"rows": rows, "final": final, "mmse": mmse_snr}


def tracking_study(target, ref, lock, count, bits, jobs, fixed=False, offsets=None, seed=TRACK_SEED):
    if offsets is None:
        rng = np.random.default_rng(seed)
        offsets = rng.uniform(-0.002, 0.002, count)
    tasks = [(target, ref["taps"], ref["main"], TRK_GAINS, float(offsets[index]), seed + index, bits, 8, lock,
              "joint", fixed, VARIANTS[LOOP_VARIANT]) for index in range(count)]
    results = parallel(tracking_trial, tasks, jobs)
    return [tracking_row(offset, result) for offset, result in zip(offsets, results)], results


def main(argv=None):
    global LOOP_VARIANT
    parser = argparse.ArgumentParser(description="Loop study of the equalizer in the double-precision model.")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--full", action="store_true", help="full counts: 40 tracking sectors, 40 acquisition "
                        "sectors a point, four LMS chains")
    parser.add_argument("--sweep", action="store_true", help="sweep the acquisition gains and the LMS step")
    parser.add_argument("--design", choices=sorted(VARIANTS), default=LOOP_VARIANT,
                        help="zero-phase start and preamble decisions of the LMS, tracking and fixed-point runs")
    parser.add_argument("--out", default="build/jeq/study")
    args = parser.parse_args(argv)
    LOOP_VARIANT = args.design
    SHARED["start"] = time.time()
    SHARED["channel"] = ChannelConfig()
    os.makedirs(args.out, exist_ok=True)
    acq_trials = 40 if args.full else 20
    track_sectors = 40 if args.full else 8
    lms_chains = 4 if args.full else 2
    sync_sectors = SYNC_SECTORS if args.full else SYNC_SECTORS // 2
    results = {"full": bool(args.full), "design": args.design}
    say("LMS, tracking and fixed-point runs with the design %s" % DESCRIPTIONS[args.design])
    failures = []

    # Reference equalizers and the acquisition loop's resting phase
    references = {}
    locks = {}
    for name, target in TARGETS.items():
        references[name] = reference(target, SHARED["channel"])
        ref = references[name]["free"]
        locks[name] = preamble_lock(target, ref["taps"], ref["main"])[0]
        say("MMSE %s: joint %.2f dB (raw bit-error rate %.2e), reader 1 %.2f dB, reader 2 %.2f dB with the held "
            "tap at 1.0; joint %.2f dB with tap %d at %.2f; resting phase %+.3f T" % (
                name, references[name]["joint"]["snr"], references[name]["joint"]["ber"],
                references[name]["r1"]["snr"], references[name]["r2"]["snr"], ref["snr"], ref["main"],
                ref["taps"][0, ref["main"]] / model.TAP_ONE, locks[name]))
        results["mmse_" + name] = {key: {"snr": value["snr"], "main": value["main"]}
                                   for key, value in references[name].items()}
    results["raw_ber"] = references["121"]["joint"]["ber"]
    SHARED["lock"] = locks["121"]

    if args.sweep:
        for label, variant in VARIANTS.items():
            for offsets in ((0.0,), (-0.002, 0.002)):
                grid = gain_sweep(TARGETS["121"], references["121"]["free"], locks["121"], variant, offsets,
                                  acq_trials, args.jobs)
                say("sweep %s offsets %s" % (label, offsets))
                for kp in range(2, 9):
                    say("  kp %d: %s" % (kp, " ".join("%5.1f" % (100 * grid[(kp, ki)]) for ki in range(0, 9))))
        for mu in (6, 7, 8, 9, 10):
            lms_study(TARGETS["121"], references["121"]["joint"]["snr"], mu, lms_chains, 2, 40960, args.jobs)

    # Acquisition
    for label, variant in VARIANTS.items():
        say("acquisition, %s, gains %s" % (DESCRIPTIONS[label], ACQ_GAINS))
        rows = acquisition_table(references, locks, ACQ_GAINS, variant, (0.0, 0.001, 0.002), acq_trials, args.jobs)
        results["acquisition_" + label] = rows
        if label != "specified":
            continue
        failures += ["acquisition %s %s offset %.1f%%: RMS %.1f%%" % (label, row["target"], 100 * row["offset"],
                                                                    100 * row["rms"])
                     for row in rows if row["rms"] >= ACQ_RMS_LIMIT]

    # Sync marks found with trained and with reset taps
    reset = np.zeros((model.READERS, model.FIR_TAPS), dtype=np.int64)
    reset[0, model.LoopConfig().main_tap] = model.TAP_ONE
    offsets = np.random.default_rng(SYNC_SEED).uniform(-0.002, 0.002, sync_sectors)
    sync_rows = []
    for label, taps in (("MMSE", references["121"]["joint"]["taps"]), ("reset", reset)):
        for tolerance in (1, 2, 3):
            SHARED["tolerance"] = tolerance
            tasks = [(TARGETS["121"], taps, model.LoopConfig().main_tap, TRK_GAINS, float(offsets[index]),
                      SYNC_SEED + index, 512, None, locks["121"], "joint", False, VARIANTS[LOOP_VARIANT])
                     for index in range(sync_sectors)]
            found = [result for result in parallel(tracking_trial, tasks, args.jobs) if result["sync"] >= 0]
            right = sum(1 for result in found if result["shift"] == 0)
            say("sync with %s taps, TOL %d: %d of %d sectors found the mark, %d of them at the right place" % (
                label, tolerance, len(found), sync_sectors, right))
            sync_rows.append({"taps": label, "tolerance": tolerance, "found": len(found), "right": right})
    SHARED.pop("tolerance")
    results["sync"] = sync_rows

    # LMS from the reset taps, joint and with reader 1 alone
    lms = {}
    for readers in ("joint", "r1"):
        lms[readers] = lms_study(TARGETS["121"], references["121"][readers]["snr"], LMS_MU, lms_chains, 2, 40960,
                                 args.jobs, readers)
    results["lms"] = lms
    gap = lms["joint"]["mmse"] - lms["joint"]["final"]
    gain = lms["joint"]["final"] - lms["r1"]["final"]
    say("LMS gap to the MMSE after two sectors %.2f dB (limit %.1f dB), joint gain %.2f dB (limit %.1f dB)" % (
        gap, LMS_GAP_LIMIT, gain, JOINT_GAIN_LIMIT))
    if not gap <= LMS_GAP_LIMIT:
        failures.append("LMS gap %.2f dB" % gap)
    if not gain >= JOINT_GAIN_LIMIT:
        failures.append("joint gain %.2f dB" % gain)
    results["joint_gain"] = gain
    results["lms_gap"] = gap

    # Tracking over whole sectors with random offsets, no frequency carried
    ref = dict(references["121"]["joint"])
    rows, _ = tracking_study(TARGETS["121"], ref, locks["121"], track_sectors, 40960, args.jobs)
    results["tracking"] = rows
    results["tracking_summary"] = report_tracking("tracking", rows, failures)

    # Tracks of sectors at the largest offsets, frequency and taps carried
    chains = [(TARGETS["121"], ref["taps"], ref["main"], offset, 20 if args.full else 2, TRACK_SEED + 1000 * (index + 1),
               VARIANTS[LOOP_VARIANT]) for index, offset in enumerate((0.002, -0.002))]
    rows = [row for chain in parallel(tracking_chain, chains, args.jobs) for row in chain]
    results["carried"] = rows
    results["carried_summary"] = report_tracking("carried", rows, failures)

    # Fixed point against double precision on the same sectors
    offsets = np.zeros(2)
    double_rows, _ = tracking_study(TARGETS["121"], ref, locks["121"], 2, 40960, args.jobs, offsets=offsets,
                                    seed=TRACK_SEED + 500)
    fixed_rows, fixed_results = tracking_study(TARGETS["121"], ref, locks["121"], 2, 40960, args.jobs, fixed=True,
                                               offsets=offsets, seed=TRACK_SEED + 500)
    for double_row, fixed_row in zip(double_rows, fixed_rows):
        loss = double_row.get("snr", float("nan")) - fixed_row.get("snr", float("nan"))
        say("fixed point: output SNR %.2f dB against %.2f dB in double precision, loss %.2f dB" % (
            fixed_row.get("snr", float("nan")), double_row.get("snr", float("nan")), loss))
        if not abs(loss) <= 0.3:
            failures.append("fixed-point loss %.2f dB" % loss)
    results["fixed"] = {"double": double_rows, "fixed": fixed_rows}

    # Peaks of the fixed-point paths against their widths
    peaks = {}
    for row in fixed_rows:
        for key, value in row.get("peaks", {}).items():
            peaks[key] = max(peaks.get(key, 0.0), value)
    for key, width in WIDTHS:
        value = peaks.get(key, float("nan"))
        limit = float(2 ** (width - 1) - 1) if width else float("nan")
        needed = int(math.ceil(math.log2(value + 1))) + 1 if value == value and value > 0 else 0
        say("width %-9s peak %10.0f, needs %2d bits signed%s" % (
            key, value, needed, (", has %d" % width) if width else ""))
        if width and not value <= limit:
            failures.append("%s peaks at %.0f, over its %d bits" % (key, value, width))
    results["peaks"] = peaks

    with open(os.path.join(args.out, "study.json"), "w") as handle:
        json.dump(results, handle, indent=1, default=float)
    for failure in failures:
        say("MISSED %s" % failure)
    say("done, %d targets missed" % len(failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
