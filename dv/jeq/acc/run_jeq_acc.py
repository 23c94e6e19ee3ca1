# Equalizer figures measured on the RTL

import argparse
import json
import math
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
PY_DIR = os.path.join(os.path.dirname(HERE), "py")
sys.path.insert(0, PY_DIR)

import measure  # noqa: E402
import sectors  # noqa: E402

PLUSARGS_TOKEN = "@PLUSARGS@"
TARGETS = {"16-32-16": (16, 32, 16), "16-19-6": (16, 19, 6), "16-14-5": (16, 14, 5)}
ACQ_LIMIT = 0.04
LOSS_LIMIT = 0.3
JOINT_GAIN_LIMIT = 1.5
LMS_LIMIT = 0.5
NO_SLIP_SECTORS = 40
NAME = "jeq-accuracy"


def say(text):
    print("make %s: %s" % (NAME, text), flush=True)


@dataclass
class Track:
    name: str
    target: tuple
    offset: float
    sectors: int
    bits: int
    seed: int
    taps: str = "mmse"
    freeze: bool = False
    reader: str = "both"
    group: str = ""


def accuracy_tracks(args, rng):
    """A few tracks a target, one of each offset sign, at random offsets up to 0.2%."""
    tracks = []
    for target_name in args.targets:
        for sign in (1, -1):
            offset = sign * float(rng.uniform(0.0, 0.002))
            seed = int(rng.integers(1, 1 << 20))
            tracks.append(Track("acc_%s_%s" % (target_name, "plus" if sign > 0 else "minus"),
                                TARGETS[target_name], offset, args.sectors, args.bits, seed, group="accuracy"))
    return tracks


def long_tracks(args, rng):
    """Tracks of full sectors for slips, the study's acquisition points, the joint gain and the LMS runs."""
    tracks = []

    # Slips: full sectors at random offsets up to 0.2%, both signs
    per_track = NO_SLIP_SECTORS // args.slip_tracks
    for index in range(args.slip_tracks):
        offset = (1 if index % 2 == 0 else -1) * float(rng.uniform(0.0, 0.002))
        tracks.append(Track("slip_%d" % index, TARGETS["16-32-16"], offset, per_track, 40960,
                            int(rng.integers(1, 1 << 20)), group="slip"))

    # Acquisition points: each track's first sector starts from RATIO, the later ones carry
    for target_name in args.targets:
        for offset in (0.0, 0.001, 0.002):
            for index in range(args.acq_tracks):
                signed = offset if index % 2 == 0 else -offset
                tracks.append(Track("acq_%s_%03d_%d" % (target_name, int(round(offset * 1e4)), index),
                                    TARGETS[target_name], signed, args.acq_sectors, args.acq_bits,
                                    int(rng.integers(1, 1 << 20)), group="acq_%s_%.1f" % (target_name, 100 * offset)))

    # Joint gain: both readers, and each reader alone, all from the reset taps on the same samples
    seed = int(rng.integers(1, 1 << 20))
    for reader in ("both", "reader1", "reader2"):
        tracks.append(Track("gain_%s" % reader, TARGETS["16-32-16"], 0.0, args.adapt_sectors, 40960, seed,
                            taps="reset", reader=reader, group="gain"))

    # LMS: from the reset taps, against the MMSE taps held, on the same samples
    seed = int(rng.integers(1, 1 << 20))
    tracks.append(Track("lms_adapt", TARGETS["16-32-16"], 0.0, args.adapt_sectors, 40960, seed, taps="reset",
                        group="lms"))
    tracks.append(Track("lms_mmse", TARGETS["16-32-16"], 0.0, args.adapt_sectors, 40960, seed, taps="mmse",
                        freeze=True, group="lms"))
    return tracks


def single_reader(folder, reader):
    """Keep one reader's samples as reader 1 and zero the other, with the truth moved to match."""
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".txt"):
            continue
        base = os.path.join(folder, name[:-len(".txt")])
        sector = sectors.read_sector(base + ".txt")
        truth = sectors.read_truth(base + ".truth")
        if reader == "reader2":
            # Reader 2's bit k lies at k P - F + S, so it becomes reader 1 with the phase F - S
            sector.samples[0] = sector.samples[1]
            truth.phase = truth.phase - truth.skew
            sector.config["r1_delay"] = 0
        sector.samples[1] = 0
        sector.config["r2_delay"] = 0
        sector.config["r2_frac"] = 0
        sectors.write_sector(base + ".txt", sector)
        with open(base + ".truth", "w") as handle:
            handle.write("%s\nperiod %r\nphase %r\nskew %r\ndata_start %d\ndata_bits %d\nbits %d\n"
                         % (sectors.TRUTH_MAGIC, truth.period, truth.phase, 0.0, truth.data_start, truth.data_bits,
                            len(truth.bits)))
            text = "".join("%d" % bit for bit in truth.bits)
            for start in range(0, len(text), sectors.BITS_PER_LINE):
                handle.write(text[start:start + sectors.BITS_PER_LINE] + "\n")


def write_track(out, track):
    folder = os.path.join(out, track.name)
    shutil.rmtree(folder, ignore_errors=True)
    command = [sys.executable, os.path.join(PY_DIR, "sectors.py"), "--out", folder, "--sectors", str(track.sectors),
               "--bits", str(track.bits), "--preamble", "256", "--offset", repr(track.offset), "--seed",
               str(track.seed), "--target"] + [str(value) for value in track.target] + ["--taps", track.taps]
    if track.freeze:
        command.append("--freeze")
    env = dict(os.environ, PYTHONPATH=PY_DIR, OMP_NUM_THREADS="1", OPENBLAS_NUM_THREADS="1")
    result = subprocess.run(command, capture_output=True, text=True, env=env)
    if result.returncode != 0:
        raise RuntimeError("sectors.py failed for %s:\n%s%s" % (track.name, result.stdout, result.stderr))
    if track.reader != "both":
        single_reader(folder, track.reader)
    return folder


def generate(args, tracks):
    """Write every track, then list them in one folder for the testbench with a tag that changes each sector."""
    sector_dir = os.path.join(args.out, "sectors")
    os.makedirs(sector_dir, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda track: write_track(sector_dir, track), tracks))
    names = []
    for track in tracks:
        files = sorted(name for name in os.listdir(os.path.join(sector_dir, track.name)) if name.endswith(".txt"))
        if len(files) != track.sectors:
            raise RuntimeError("%s holds %d sectors, not %d" % (track.name, len(files), track.sectors))
        for name in files:
            path = os.path.join(sector_dir, track.name, name)
            with open(path) as handle:
                text = handle.read()
            text = re.sub(r"^tag \d+$", "tag %d" % (len(names) % 16), text, count=1, flags=re.MULTILINE)
            with open(path, "w") as handle:
                handle.write(text)
            names.append("%s/%s" % (track.name, name))
        say("wrote %s: %d sectors of %d bits, target %s, offset %+.3f%%, seed %d%s%s"
            % (track.name, track.sectors, track.bits, list(track.target), 100 * track.offset, track.seed,
               ", %s taps" % track.taps, ", frozen" if track.freeze else "")
            + ("" if track.reader == "both" else ", %s alone" % track.reader))
    with open(os.path.join(sector_dir, "sectors.txt"), "w") as handle:
        handle.write("\n".join(names) + "\n")
    return sector_dir


def simulate(args, sector_dir, dump_dir, tracks):
    """Run the testbench and judge its log; returns a failure or None."""
    for track in tracks:
        os.makedirs(os.path.join(dump_dir, track.name), exist_ok=True)
    plusargs = ["+SECTOR_DIR=%s" % sector_dir, "+DUMP_DIR=%s" % dump_dir]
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
            if not line.startswith("read "):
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


def measure_track(args, sector_dir, dump_dir, track):
    """Run measure.py on one track; returns its rows, or raises on a crash or a missing result."""
    results = os.path.join(args.out, "measure", "%s.json" % track.name)
    os.makedirs(os.path.dirname(results), exist_ok=True)
    if os.path.exists(results):
        os.remove(results)
    command = [sys.executable, os.path.join(PY_DIR, "measure.py"), "--sectors",
               os.path.join(sector_dir, track.name), "--dumps", os.path.join(dump_dir, track.name), "--json", results]
    env = dict(os.environ, PYTHONPATH=PY_DIR, OMP_NUM_THREADS="1", OPENBLAS_NUM_THREADS="1")
    result = subprocess.run(command, capture_output=True, text=True, env=env)
    output = ["  %s: %s" % (track.name, line) for line in (result.stdout + result.stderr).splitlines()
              if not line.startswith("running")]
    if result.returncode not in (0, 1) or not os.path.exists(results):
        raise RuntimeError("measure.py could not measure %s:\n%s" % (track.name, "\n".join(output)))
    with open(results) as handle:
        rows = json.load(handle)["sectors"]
    if len(rows) != track.sectors:
        raise RuntimeError("measure.py measured %d of %d sectors of %s" % (len(rows), track.sectors, track.name))
    for index, row in enumerate(rows):
        row["track"] = track.name
        row["first"] = index == 0
    return rows, output


def compare_fixed(sector_dir, dump_dir, track):
    """First group or symbol at which each dump parts from the fixed-point model's run, or None."""
    files = sorted(os.path.join(sector_dir, track.name, name)
                   for name in os.listdir(os.path.join(sector_dir, track.name)) if name.endswith(".txt"))
    parts = []
    for path, (sector, loop, trace) in zip(files, measure.run_model(files, fixed=True)):
        expected = measure.model_dump(sector, loop, trace, True)
        dump = sectors.read_dump(os.path.join(dump_dir, track.name, os.path.basename(path)[:-len(".txt")] + ".dump"))
        group = next((index for index, (a, b) in enumerate(zip(expected.groups, dump.groups)) if a != b), None)
        if group is None and len(expected.groups) != len(dump.groups):
            group = min(len(expected.groups), len(dump.groups))
        symbol = next((index for index, (a, b) in enumerate(zip(expected.symbols, dump.symbols)) if a != b), None)
        if symbol is None and len(expected.symbols) != len(dump.symbols):
            symbol = min(len(expected.symbols), len(dump.symbols))
        same_state = (expected.found, expected.sync, expected.final_freq) == (dump.found, dump.sync,
                                                                              dump.final_freq)
        parts.append({"group": group, "symbol": symbol, "same_state": same_state})
    return parts


def pooled(values):
    values = [value for value in values if not math.isnan(value)]
    return math.sqrt(sum(value * value for value in values) / len(values)) if values else float("nan")


def mean_db(rows, key):
    values = [row[key] for row in rows if not math.isnan(row[key])]
    return float(np.mean(values)) if values else float("nan")


class Report:
    def __init__(self):
        self.misses = []
        self.lines = []

    def figure(self, text, ok):
        state = "met" if ok else "MISSED"
        say("%s: %s" % (text, state))
        self.lines.append({"text": text, "met": bool(ok)})
        if not ok:
            self.misses.append(text)

    def info(self, text):
        say(text)
        self.lines.append({"text": text, "met": None})


def acquisition_figures(report, label, rows):
    """Sync, acquisition RMS (pooled and worst), slips and loss of a set of sectors, first and following apart."""
    for kind, chosen in (("first sectors", [row for row in rows if row["first"]]),
                         ("following sectors", [row for row in rows if not row["first"]])):
        if not chosen:
            continue
        found = sum(1 for row in chosen if row["found"])
        acq = [row["acq_rms"] for row in chosen]
        worst = max((value for value in acq if not math.isnan(value)), default=float("nan"))
        over = sum(1 for value in acq if not value < ACQ_LIMIT)
        report.figure("%s, %s: sync found in %d of %d" % (label, kind, found, len(chosen)), found == len(chosen))
        report.figure("%s, %s: acquisition RMS timing error %.1f%% pooled, worst %.1f%%, %d of %d sectors at 4%% "
                      "or more (target below 4%%)" % (label, kind, 100 * pooled(acq), 100 * worst, over, len(chosen)),
                      pooled(acq) < ACQ_LIMIT)


def tracking_figures(report, label, rows):
    slip_total = sum(row["slips"] for row in rows)
    slipped = sum(1 for row in rows if row["slips"])
    report.figure("%s: cycle slips %d in %d of %d sectors (target none)" % (label, slip_total, slipped, len(rows)),
                  slip_total == 0)
    losses = [row["loss"] for row in rows if row["found"] and not math.isnan(row["loss"])]
    worst = max(losses, default=float("nan"))
    report.figure("%s: output SNR %.2f dB to %.2f dB, loss against the double-precision model %.2f dB at most over "
                  "%d sectors with a mark (target within 0.3 dB)"
                  % (label, min((row["snr"] for row in rows if row["found"]), default=float("nan")),
                     max((row["snr"] for row in rows if row["found"]), default=float("nan")), worst, len(losses)),
                  bool(losses) and worst <= LOSS_LIMIT)
    clean = [row["loss"] for row in rows if row["found"] and row["slips"] == 0 and not math.isnan(row["loss"])]
    report.figure("%s: loss against the double-precision model %.2f dB at most over the %d sectors with a mark and "
                  "no cycle slip (target within 0.3 dB)" % (label, max(clean, default=float("nan")), len(clean)),
                  bool(clean) and max(clean) <= LOSS_LIMIT)
    track = [row["track_rms"] for row in rows if row["found"]]
    report.info("%s: tracking RMS timing error %.1f%% pooled, worst %.1f%%"
                % (label, 100 * pooled(track), 100 * max(track, default=float("nan"))))


def report_accuracy(report, tracks, rows_of):
    targets = []
    for track in tracks:
        if track.target not in targets:
            targets.append(track.target)
    for target in targets:
        rows = [row for track in tracks if track.target == target for row in rows_of[track.name]]
        label = "target %s" % list(target)
        acquisition_figures(report, label, rows)
        tracking_figures(report, label, rows)


def report_long(report, tracks, rows_of):
    # Slips on full sectors
    slip_rows = [row for track in tracks if track.group == "slip" for row in rows_of[track.name]]
    if slip_rows:
        tracking_figures(report, "full sectors, target [16, 32, 16]", slip_rows)
        report.figure("full sectors tracked %d (no-slip target over 40)" % len(slip_rows),
                      len(slip_rows) >= NO_SLIP_SECTORS)
        acquisition_figures(report, "full sectors", slip_rows)

    # Acquisition points
    for group in sorted({track.group for track in tracks if track.group.startswith("acq_")}):
        rows = [row for track in tracks if track.group == group for row in rows_of[track.name]]
        _, target_name, offset = group.split("_")
        label = "acquisition point %s, offset %s%%" % (list(TARGETS[target_name]),
                                                       offset if offset == "0.0" else "±" + offset)
        acquisition_figures(report, label, rows)
        slip_total = sum(row["slips"] for row in rows)
        report.info("%s: %d cycle slips, worst loss %.2f dB" % (label, slip_total,
                                                                 max((row["loss"] for row in rows if row["found"]),
                                                                     default=float("nan"))))

    # Joint gain after convergence, the last half of each run
    gain = {track.reader: rows_of[track.name] for track in tracks if track.group == "gain"}
    if gain:
        settled = {reader: rows[len(rows) // 2:] for reader, rows in gain.items()}
        snr = {reader: mean_db(rows, "snr") for reader, rows in settled.items()}
        better = max(("reader1", "reader2"), key=lambda reader: snr[reader])
        for reader, rows in gain.items():
            report.info("joint gain run, %s: output SNR by sector %s dB, model %s dB"
                        % (reader, ", ".join("%.2f" % row["snr"] for row in rows),
                           ", ".join("%.2f" % row["model_snr"] for row in rows)))
        value = snr["both"] - snr[better]
        report.figure("joint gain %.2f dB (both readers %.2f dB against %s alone %.2f dB, sectors %d to %d) "
                      "(target 1.5 dB)" % (value, snr["both"], better, snr[better], len(gain["both"]) // 2,
                                           len(gain["both"]) - 1), value >= JOINT_GAIN_LIMIT)

    # LMS from the reset taps against the MMSE taps held
    lms = {track.name: rows_of[track.name] for track in tracks if track.group == "lms"}
    if lms:
        adapt, mmse = lms["lms_adapt"], lms["lms_mmse"]
        report.info("LMS run: output SNR by sector from the reset taps %s dB, with the MMSE taps held %s dB"
                    % (", ".join("%.2f" % row["snr"] for row in adapt), ", ".join("%.2f" % row["snr"] for row in mmse)))
        gap = mmse[1]["snr"] - adapt[1]["snr"] if len(adapt) > 1 else float("nan")
        report.figure("LMS from the reset taps within %.2f dB of the MMSE equalizer in the second sector "
                      "(target within 0.5 dB)" % gap, gap <= LMS_LIMIT)


def parse_args(argv):
    parser = argparse.ArgumentParser(description="Measure the equalizer's figures on the RTL.")
    parser.add_argument("--out", required=True, help="folder for sectors, dumps and results")
    parser.add_argument("--log", required=True, help="simulation log")
    parser.add_argument("--fail-pattern", required=True, help="regular expression of failing simulator lines")
    parser.add_argument("--timeout", type=int, default=600, help="simulation limit in seconds")
    parser.add_argument("--profile", choices=("accuracy", "long"), default="accuracy")
    parser.add_argument("--name", default=NAME, help="target named in the progress lines")
    parser.add_argument("--seed", type=int, default=4100)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--targets", nargs="+", choices=sorted(TARGETS), default=["16-32-16", "16-19-6", "16-14-5"])
    parser.add_argument("--sectors", type=int, default=3, help="sectors a track of the accuracy profile")
    parser.add_argument("--bits", type=int, default=8192, help="data bits a sector of the accuracy profile")
    parser.add_argument("--slip-tracks", type=int, default=4)
    parser.add_argument("--acq-tracks", type=int, default=8, help="tracks an acquisition point")
    parser.add_argument("--acq-sectors", type=int, default=3)
    parser.add_argument("--acq-bits", type=int, default=1024)
    parser.add_argument("--adapt-sectors", type=int, default=4)
    parser.add_argument("command", nargs=argparse.REMAINDER,
                        help="-- then the simulator command, with %s where the plusargs go" % PLUSARGS_TOKEN)
    args = parser.parse_args(argv)
    if args.command[:1] == ["--"]:
        args.command = args.command[1:]
    if PLUSARGS_TOKEN not in args.command:
        parser.error("the simulator command must hold %s" % PLUSARGS_TOKEN)
    return args


def main(argv=None):
    global NAME
    args = parse_args(argv)
    NAME = args.name
    begin = time.time()
    shutil.rmtree(args.out, ignore_errors=True)
    os.makedirs(args.out)
    dump_dir = os.path.join(args.out, "dumps")
    rng = np.random.default_rng(args.seed)
    tracks = accuracy_tracks(args, rng) if args.profile == "accuracy" else long_tracks(args, rng)

    # Write the sectors
    try:
        sector_dir = generate(args, tracks)
    except (OSError, RuntimeError, sectors.FormatError) as error:
        say("FAILED, the sectors could not be written: %s" % error)
        return 1
    say("sectors written in %.0f s" % (time.time() - begin))

    # Run the testbench
    start = time.time()
    failure = simulate(args, sector_dir, dump_dir, tracks)
    say("simulation took %.0f s" % (time.time() - start))
    if failure:
        say("FAILED, %s (see %s)" % (failure, args.log))
        return 1

    # Measure every track against the truth and the double-precision model
    start = time.time()
    rows_of = {}
    failures = []
    try:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for track, (rows, output) in zip(tracks, pool.map(
                    lambda track: measure_track(args, sector_dir, dump_dir, track), tracks)):
                for line in output:
                    print(line, flush=True)
                rows_of[track.name] = rows
    except RuntimeError as error:
        say("FAILED, %s" % error)
        return 1
    say("measurement took %.0f s" % (time.time() - start))

    # Compare every dump with the fixed-point model run on the same files
    start = time.time()
    try:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            parts_of = dict(zip((track.name for track in tracks), pool.map(
                lambda track: compare_fixed(sector_dir, dump_dir, track), tracks)))
    except (OSError, sectors.FormatError) as error:
        say("FAILED, the dumps could not be compared with the fixed-point model: %s" % error)
        return 1
    for track in tracks:
        for row, part in zip(rows_of[track.name], parts_of[track.name]):
            row["fixed_group"] = part["group"]
            row["fixed_symbol"] = part["symbol"]
            row["fixed_same"] = part["group"] is None and part["symbol"] is None and part["same_state"]
    say("compared with the fixed-point model in %.0f s" % (time.time() - start))

    # Data off the written bits are delivered at the wrong place unless a cycle slip moved them or the
    # double-precision model finds the same false mark on the same samples. Those two are figures.
    false_marks = []
    for track in tracks:
        for row in rows_of[track.name]:
            if not row["found"] or row["best_shift"] == 0:
                continue
            where = "%s/%s: data lie %d symbols off" % (track.name, row["sector"], row["best_shift"])
            if row["slips"]:
                say("%s after %d cycle slips" % (where, row["slips"]))
            elif row["sync"] == row["model_sync"]:
                say("%s after a false mark at %d, which the model finds too" % (where, row["sync"]))
                false_marks.append(row)
            else:
                failures.append("%s, with no cycle slip and the mark at %d where the model finds it at %d"
                                % (where, row["sync"], row["model_sync"]))

    # Report every figure against its target
    report = Report()
    all_rows = [row for track in tracks for row in rows_of[track.name]]
    report.figure("false marks %d in %d sectors (data off the written bits without a cycle slip, target none)"
                  % (len(false_marks), len(all_rows)), not false_marks)
    report.info("dumps identical to the fixed-point model (groups, symbols, sync and final frequency): %d of %d"
                % (sum(1 for row in all_rows if row["fixed_same"]), len(all_rows)))
    for track in tracks:
        for row in rows_of[track.name]:
            if not row["fixed_same"]:
                report.info("  %s/%s parts from the fixed-point model at group %s, data symbol %s"
                            % (track.name, row["sector"], row["fixed_group"], row["fixed_symbol"]))
    if args.profile == "accuracy":
        report_accuracy(report, tracks, rows_of)
    else:
        report_long(report, tracks, rows_of)
    with open(os.path.join(args.out, "results.json"), "w") as handle:
        json.dump({"profile": args.profile, "seed": args.seed,
                   "tracks": [track.__dict__ for track in tracks], "rows": rows_of, "figures": report.lines,
                   "failures": failures}, handle, indent=1, default=float)
    say("%d of %d figures met, %d missed" % (len(report.lines) - len(report.misses) - sum(
        1 for line in report.lines if line["met"] is None), sum(1 for line in report.lines if line["met"] is not None),
        len(report.misses)))
    say("wall time %.0f s" % (time.time() - begin))
    if failures:
        for failure in failures:
            say("FAILED, %s" % failure)
        return 1
    say("PASSED (figures are reported against their targets above, and a missed one does not fail the run)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
