# Accuracy and erasure measurements on the RTL

import argparse
import filecmp
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
PY_DIR = os.path.join(os.path.dirname(HERE), "py")
sys.path.insert(0, PY_DIR)

import detector  # noqa: E402

NAME = "accuracy"
PLUSARGS_TOKEN = "@PLUSARGS@"
MIN_SECTORS = 10
FULL_SECTOR_BITS = 40960
WINDOW = 64
WHITE_SECTORS = 4
WHITE_BITS = 8192


def say(text):
    print("make %s: %s" % (NAME, text), flush=True)


def parse_args(argv):
    parser = argparse.ArgumentParser(description="Measure the RTL's accuracy and erasure figures.")
    parser.add_argument("--out", required=True, help="folder for sectors, dumps and results")
    parser.add_argument("--log", required=True, help="simulation log")
    parser.add_argument("--fail-pattern", required=True, help="regular expression of failing simulator lines")
    parser.add_argument("--timeout", type=int, default=600, help="simulation limit in seconds")
    parser.add_argument("--seed", type=int, default=3000, help="channel seed of the first sector")
    parser.add_argument("--sectors", type=int, default=MIN_SECTORS)
    parser.add_argument("--bits", type=int, default=FULL_SECTOR_BITS)
    parser.add_argument("--burst", type=int, default=512, help="erasure burst length")
    parser.add_argument("--white-sectors", type=int, default=WHITE_SECTORS,
                        help="sectors of each white-noise set, without and with a-priori LLRs (0 leaves them out)")
    parser.add_argument("--white-bits", type=int, default=WHITE_BITS)
    parser.add_argument("--white-seed", type=int, default=3200, help="seed of the first white-noise sector")
    parser.add_argument("--white-sigma", type=float, default=12.0, help="white noise rms in sample LSBs")
    parser.add_argument("--white-prior-mean", type=float, default=3.0,
                        help="a-priori LLR mean of the second white-noise set, in nats")
    parser.add_argument("--name", default=NAME, help="target named in the progress lines")
    parser.add_argument("command", nargs=argparse.REMAINDER,
                        help="-- then the simulator command, with %s where the plusargs go" % PLUSARGS_TOKEN)
    args = parser.parse_args(argv)
    if args.command[:1] == ["--"]:
        args.command = args.command[1:]
    if PLUSARGS_TOKEN not in args.command:
        parser.error("the simulator command must hold %s" % PLUSARGS_TOKEN)
    if args.sectors < len(burst_places(args.bits, args.burst)):
        parser.error("each burst erases its own clean sector, so give at least %d sectors"
                     % len(burst_places(args.bits, args.burst)))
    return args


def burst_places(bits, length):
    """(name, start) of each burst: sector start, mid-sector on window edges, straddling windows, sector end."""
    return [("start", 0),
            ("mid", (bits // 2) // WINDOW * WINDOW),
            ("window", (bits // 4) // WINDOW * WINDOW + WINDOW // 2 + 8),
            ("end", bits - length)]


def channel(out, count, seed, bits, erase=None, extra=()):
    command = [sys.executable, os.path.join(PY_DIR, "channel.py"), "--out", out, "--sectors", str(count),
               "--seed", str(seed), "--bits", str(bits)] + list(extra)
    if erase is not None:
        command += ["--erase", str(erase[0]), str(erase[1])]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("channel.py failed:\n%s%s" % (result.stdout, result.stderr))


def generate(args):
    """Write the clean sectors and one burst case per place, all on the same bank."""
    channel_dir = os.path.join(args.out, "channel")
    sector_dir = os.path.join(args.out, "sectors")
    for folder in (channel_dir, sector_dir):
        shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(sector_dir)

    # Write the clean sectors and their bank
    clean_dir = os.path.join(channel_dir, "clean")
    channel(clean_dir, args.sectors, args.seed, args.bits)
    names = []
    for index in range(args.sectors):
        names.append("clean_%03d.txt" % index)
        shutil.copyfile(os.path.join(clean_dir, "sector_%03d.txt" % index), os.path.join(sector_dir, names[-1]))
    coefficients = os.path.join(sector_dir, "coefficients.txt")
    shutil.copyfile(os.path.join(clean_dir, "coefficients.txt"), coefficients)
    say("wrote %d clean %d-bit sectors (seed %d) and their bank" % (args.sectors, args.bits, args.seed))

    # Erase one burst in a different sector for each place
    cases = []
    for index, (place, start) in enumerate(burst_places(args.bits, args.burst)):
        folder = os.path.join(channel_dir, place)
        channel(folder, index + 1, args.seed, args.bits, (start, args.burst))
        if not filecmp.cmp(os.path.join(folder, "coefficients.txt"), coefficients, shallow=False):
            raise RuntimeError("the %s case was written with another bank" % place)
        twin = os.path.join(folder, "sector_%03d_clean.txt" % index)
        if not filecmp.cmp(twin, os.path.join(sector_dir, names[index]), shallow=False):
            raise RuntimeError("the %s case does not erase clean sector %d" % (place, index))
        name = "erase_%s.txt" % place
        shutil.copyfile(os.path.join(folder, "sector_%03d.txt" % index), os.path.join(sector_dir, name))
        cases.append((name, names[index], start))
        say("wrote %s: clean_%03d.txt with bits %d to %d erased" % (name, index, start, start + args.burst - 1))

    with open(os.path.join(sector_dir, "sectors.txt"), "w") as handle:
        for name in names + [case[0] for case in cases]:
            handle.write(name + "\n")
    return sector_dir, coefficients, names, cases


def generate_white(args):
    """Write the white-noise sets, without and with a-priori LLRs, and the bank of the initialization pass."""
    channel_dir = os.path.join(args.out, "white_channel")
    sector_dir = os.path.join(args.out, "white_sectors")
    for folder in (channel_dir, sector_dir):
        shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(sector_dir)
    white = ["--white", str(args.white_sigma)]
    sets = [("white", args.white_seed, white),
            ("white_prior", args.white_seed + 100, white + ["--prior-mean", str(args.white_prior_mean)])]

    # Write each set and check that both carry the same bank
    coefficients = os.path.join(sector_dir, "coefficients.txt")
    names = {}
    for name, seed, extra in sets:
        folder = os.path.join(channel_dir, name)
        channel(folder, args.white_sectors, seed, args.white_bits, extra=extra)
        if not os.path.exists(coefficients):
            shutil.copyfile(os.path.join(folder, "coefficients.txt"), coefficients)
        elif not filecmp.cmp(os.path.join(folder, "coefficients.txt"), coefficients, shallow=False):
            raise RuntimeError("the %s set was written with another bank" % name)
        names[name] = []
        for index in range(args.white_sectors):
            names[name].append("%s_%03d.txt" % (name, index))
            shutil.copyfile(os.path.join(folder, "sector_%03d.txt" % index), os.path.join(sector_dir, names[name][-1]))
    say("wrote %d white-noise %d-bit sectors of %.1f LSB rms without a-priori LLRs (seed %d) and %d with a mean "
        "of %g nats (seed %d), and the bank of the initialization pass"
        % (args.white_sectors, args.white_bits, args.white_sigma, args.white_seed, args.white_sectors,
           args.white_prior_mean, args.white_seed + 100))

    with open(os.path.join(sector_dir, "sectors.txt"), "w") as handle:
        for name, _, _ in sets:
            for sector in names[name]:
                handle.write(sector + "\n")
    return sector_dir, coefficients, names


def simulate(args, sector_dir, coefficients, dump_dir, log_path, init_bank=False):
    """Run the testbench and judge its log; returns a failure or None."""
    params = detector.DEFAULT_PARAMS
    plusargs = ["+SECTOR_DIR=%s" % sector_dir, "+COEFFICIENTS=%s" % coefficients, "+DUMP_DIR=%s" % dump_dir,
                "+SA=%d" % params.prior_scale, "+SO=%d" % params.output_scale]
    if init_bank:
        plusargs.append("+INIT_BANK")
    command = []
    for word in args.command:
        command += plusargs if word == PLUSARGS_TOKEN else [word]
    say("simulating (log %s)" % log_path)

    # Stream the log and stop the run at the limit
    os.makedirs(os.path.dirname(os.path.abspath(log_path)), exist_ok=True)
    timed_out = threading.Event()
    with open(log_path, "w") as log:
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
    with open(log_path) as handle:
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


def check(args, name, sector_dir, coefficients, dump_dir, sector_names):
    """Run accuracy.py with the integer-model comparison; returns its figures or None."""
    results = os.path.join(args.out, "%s.json" % name)
    if os.path.exists(results):
        os.remove(results)
    command = [sys.executable, os.path.join(PY_DIR, "accuracy.py"), "--coefficients", coefficients,
               "--exact", "--results", results]
    for sector in sector_names:
        command += ["--llr", os.path.join(dump_dir, sector[:-len(".txt")] + ".llr")]
    command += [os.path.join(sector_dir, sector) for sector in sector_names]
    say("checking the %s set with accuracy.py" % name)
    result = subprocess.run(command, capture_output=True, text=True)
    for line in (result.stdout + result.stderr).splitlines():
        print("  " + line, flush=True)
    if result.returncode not in (0, 1) or not os.path.exists(results):
        return None
    with open(results) as handle:
        return json.load(handle)


def report_accuracy(prefix, figures):
    """Mismatch and LLR lines of one set; returns the misses."""
    misses = []
    if not say_figure("%shard-decision mismatch %.2e, %d of %d bits with a non-zero reference APP, "
                      "decisions from %s (limit %.0e)"
                      % (prefix, figures["mismatch_rate"], figures["mismatches"], figures["decided_bits"],
                         figures["decisions_from"], figures["mismatch_limit"]),
                      figures["mismatch_rate"] <= figures["mismatch_limit"]):
        misses.append("%shard-decision mismatch" % prefix)
    say("%sties of the reference %d, %d of them decided the other way (not counted)"
        % (prefix, figures["ties"], figures["ties_differing"]))
    if not say_figure("%sLLR within 1 LSB on %.5f of bits (limit at least %.2f)"
                      % (prefix, figures["llr_close_fraction"], figures["llr_close_limit"]),
                      figures["llr_close_fraction"] >= figures["llr_close_limit"]):
        misses.append("%sLLR error" % prefix)
    return misses


def say_figure(text, ok):
    say("%s %s" % (text, "met" if ok else "MISSED"))
    return ok


def report_white(args, name, figures):
    """Every figure of one white-noise set; returns the misses."""
    prefix = "%s: " % name
    misses = []
    low, high = figures["ber_range"]
    if not say_figure("%sraw BER of the reference without a-priori LLRs %.3e (limit %.0e to %.0e)"
                      % (prefix, figures["raw_ber"], low, high), low <= figures["raw_ber"] <= high):
        misses.append("%sraw BER" % prefix)
    misses += report_accuracy(prefix, figures)
    differing = sum(entry["count"] for entry in figures["first_differences"])
    if not say_figure("%sbits differing from the integer model %d of %d (limit 0)"
                      % (prefix, differing, figures["bits"]), differing == 0 and figures["differing"] == 0):
        misses.append("%snot bit-exact" % prefix)
    for entry in figures["first_differences"]:
        say("  %s: %d bits differ, the first at bit %d (model %d, RTL %d)"
            % (os.path.basename(entry["sector"]), entry["count"], entry["bit"], entry["model"], entry["dump"]))
    for failure in figures["failures"]:
        if failure not in ("hard-decision mismatch", "LLR error", "not bit-exact") and not failure.startswith("raw BER"):
            say_figure("%s%s" % (prefix, failure), False)
            misses.append(prefix + failure)
    return misses


def report(args, figures, erasure, cases):
    """Print every figure with its limit; returns the misses."""
    misses = []

    # Accuracy on the clean sectors
    low, high = figures["ber_range"]
    if not say_figure("sectors measured %d of %d bits (limit at least %d)"
                      % (figures["sectors"], args.bits, MIN_SECTORS),
                      figures["sectors"] >= MIN_SECTORS and args.bits == FULL_SECTOR_BITS):
        misses.append("sectors")
    if not say_figure("raw BER of the reference %.3e (limit %.0e to %.0e)" % (figures["raw_ber"], low, high),
                      low <= figures["raw_ber"] <= high):
        misses.append("raw BER")
    misses += report_accuracy("", figures)

    # Bursts
    found = {os.path.basename(burst["sector"]): burst for burst in erasure["bursts"]}
    for name, _, start in cases:
        burst = found.get(name)
        if burst is None or burst["start"] != start or burst["length"] != args.burst:
            say_figure("%s: no burst of %d bits at %d found" % (name, args.burst, start), False)
            misses.append("burst in %s" % name)
            continue
        where = "%s, bits %d to %d" % (name, start, start + args.burst - 1)
        if not say_figure("%s: largest |LLR| inside %d (limit %d)"
                          % (where, burst["inside"], erasure["burst_llr_limit"]),
                          burst["inside"] <= erasure["burst_llr_limit"]):
            misses.append("LLR inside the burst of %s" % name)
        added = burst["left"] + burst["right"]
        if not say_figure("%s: errors added beyond %d bits %d (%d left, %d right; %d within) (limit %d)"
                          % (where, erasure["burst_guard"], added, burst["left"], burst["right"], burst["near"],
                             erasure["burst_errors_limit"]), added <= erasure["burst_errors_limit"]):
            misses.append("errors added by the burst of %s" % name)
    for failure in erasure["failures"]:
        if not failure.startswith(("LLR magnitude inside", "errors added", "not bit-exact")):
            say_figure("erasure set: %s" % failure, False)
            misses.append("erasure set: %s" % failure)

    # Bit-exact comparison with the integer model, each sector counted once
    differing = {}
    for results in (figures, erasure):
        for entry in results["first_differences"]:
            differing[os.path.basename(entry["sector"])] = entry
    total = sum(entry["count"] for entry in differing.values())
    bits = figures["bits"] + args.bits * len(cases)
    if not say_figure("bits differing from the integer model %d of %d (limit 0)" % (total, bits), total == 0):
        misses.append("not bit-exact")
    for name in sorted(differing):
        entry = differing[name]
        say("  %s: %d bits differ, the first at bit %d (model %d, RTL %d)"
            % (name, entry["count"], entry["bit"], entry["model"], entry["dump"]))
    return misses


def run_white(args, dump_dir):
    """Simulate and check the white-noise sets; returns the misses."""
    try:
        sector_dir, coefficients, names = generate_white(args)
    except (OSError, RuntimeError) as error:
        say("FAILED, the white-noise sectors could not be written: %s" % error)
        return ["white-noise sectors"]
    log_path = os.path.join(os.path.dirname(os.path.abspath(args.log)), "sim_white.log")
    start = time.time()
    failure = simulate(args, sector_dir, coefficients, dump_dir, log_path, init_bank=True)
    say("white-noise simulation took %.0f s" % (time.time() - start))
    if failure:
        say("white-noise sets FAILED, %s (see %s)" % (failure, log_path))
        return ["white-noise simulation"]
    misses = []
    for name in ("white", "white_prior"):
        figures = check(args, name, sector_dir, coefficients, dump_dir, names[name])
        if figures is None:
            say("%s: FAILED, accuracy.py could not check the dumps" % name)
            misses.append("%s: no figures" % name)
            continue
        misses += report_white(args, name, figures)
    return misses


def main(argv=None):
    global NAME
    args = parse_args(argv)
    NAME = args.name
    begin = time.time()
    os.makedirs(args.out, exist_ok=True)
    dump_dir = os.path.join(args.out, "dump")
    shutil.rmtree(dump_dir, ignore_errors=True)
    os.makedirs(dump_dir)

    # Generate the sectors
    try:
        sector_dir, coefficients, names, cases = generate(args)
    except (OSError, RuntimeError) as error:
        say("FAILED, the sectors could not be written: %s" % error)
        return 1

    # Run the testbench
    start = time.time()
    failure = simulate(args, sector_dir, coefficients, dump_dir, args.log)
    say("simulation took %.0f s" % (time.time() - start))
    if failure:
        say("FAILED, %s (see %s)" % (failure, args.log))
        return 1

    # Measure
    figures = check(args, "accuracy", sector_dir, coefficients, dump_dir, names)
    erasure = check(args, "erasure", sector_dir, coefficients, dump_dir,
                    [case[0] for case in cases] + [case[1] for case in cases])
    if figures is None or erasure is None:
        say("FAILED, accuracy.py could not check the dumps")
        return 1
    misses = report(args, figures, erasure, cases)

    # Run the white-noise sets on the bank of the initialization pass
    if args.white_sectors > 0:
        misses += run_white(args, dump_dir)
    else:
        say("white-noise sets left out (--white-sectors 0)")
    say("wall time %.0f s" % (time.time() - begin))
    if misses:
        say("FAILED: %s" % "; ".join(misses))
        return 1
    say("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
