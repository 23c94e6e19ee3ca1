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

ACQ_GAINS = (4, 4)
TRK_GAINS = (7, 9)

# Zero-phase start as specified, and from groups 4 to 7 with the jump before group 28
VARIANTS = {"specified": {"zps_first": 0, "zps_apply": 24}, "late": {"zps_first": 4, "zps_apply": 28}}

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


def reference(target, channel, bits=30000):
    """Unconstrained joint and single-reader MMSE equalizers at the written symbols' centres."""
    gate = channel2.read_gate(replace(channel, data_bits=bits, phase=0.37), REFERENCE_SEED)
    config = aligned(gate, LoopConfig(target=target))
    u = model.sampled(gate, config)
    desired = model.written_ideal(gate.bits, target)
    result = {}
    for readers in ("joint", "r1", "r2"):
        taps, delay, snr = model.mmse(u, desired, config, 600, len(gate.bits) - 40, readers, hold=False)
        held = 1 if readers == "r2" else 0
        main = int(np.argmax(np.abs(taps[held])))
        result[readers] = {"taps": np.round(taps).astype(np.int64), "main": main, "snr": snr, "delay": delay}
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
                                          acq_groups=groups, freeze=True))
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


def tracking_trial(task):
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
                                      sync=channel.sync, data_len=bits, mu=mu, freeze=mu is None,
                                      readers=readers, **variant))
    if mu is None:
        config = replace(config, mu=0)
    trace = model.Loop(config, gate.samples, fixed=fixed, taps=taps).run()
    error, nearest = timing_errors(trace, gate, config)
    result = {"sync": trace.sync, "clamp": trace.clamp, "taps": trace.taps}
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
    result["snr_last"] = segment_snr(desired[len(e) // 2:], e[len(e) // 2:], 1)
    result["segments"] = segment_snr(desired, e, 8)
    timing = error[acq:] - lock
    timing = (timing + 0.5) % 1.0 - 0.5
    result["rms"] = pooled(timing)
    result["decision_errors"] = int(sum(1 for k in symbols if k in trace.bits and
                                        trace.bits[k] != gate.bits[gate.data_start + k - first]))
    return result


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
        ref = references[name]["joint"]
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


def main(argv=None):
    parser = argparse.ArgumentParser(description="Loop study of the equalizer in the double-precision model.")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--trials", type=int, default=20, help="sectors per acquisition point")
    parser.add_argument("--sweep", action="store_true", help="sweep the acquisition gains")
    parser.add_argument("--out", default="build/jeq/study")
    args = parser.parse_args(argv)
    SHARED["start"] = time.time()
    SHARED["channel"] = ChannelConfig()
    os.makedirs(args.out, exist_ok=True)
    results = {}

    # Reference equalizers and the acquisition loop's resting phase
    references = {}
    locks = {}
    for name, target in TARGETS.items():
        references[name] = reference(target, SHARED["channel"])
        ref = references[name]["joint"]
        locks[name] = preamble_lock(target, ref["taps"], ref["main"])[0]
        say("MMSE %s: joint %.2f dB, reader 1 %.2f dB, reader 2 %.2f dB, main tap %d, resting phase %+.3f T" % (
            name, ref["snr"], references[name]["r1"]["snr"], references[name]["r2"]["snr"], ref["main"],
            locks[name]))

    if args.sweep:
        for label, variant in VARIANTS.items():
            for offsets in ((0.0,), (-0.002, 0.002)):
                grid = gain_sweep(TARGETS["121"], references["121"]["joint"], locks["121"], variant, offsets,
                                  args.trials, args.jobs)
                say("sweep %s offsets %s" % (label, offsets))
                for kp in range(2, 9):
                    say("  kp %d: %s" % (kp, " ".join("%5.1f" % (100 * grid[(kp, ki)]) for ki in range(0, 9))))

    for label, variant in VARIANTS.items():
        say("acquisition with the %s zero-phase start, gains %s" % (label, ACQ_GAINS))
        results["acquisition_" + label] = acquisition_table(references, locks, ACQ_GAINS, variant,
                                                            (0.0, 0.001, 0.002), args.trials, args.jobs)

    with open(os.path.join(args.out, "study.json"), "w") as handle:
        json.dump(results, handle, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
