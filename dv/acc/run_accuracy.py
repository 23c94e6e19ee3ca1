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


def channel(out, count, seed, bits, erase=None):
    command = [sys.executable, os.path.join(PY_DIR, "channel.py"), "--out", out, "--sectors", str(count),
               "--seed", str(seed), "--bits", str(bits)]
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


def simulate(args, sector_dir, coefficients, dump_dir):
    """Run the testbench and judge its log; returns a failure or None."""
    params = detector.DEFAULT_PARAMS
    plusargs = ["+SECTOR_DIR=%s" % sector_dir, "+COEFFICIENTS=%s" % coefficients, "+DUMP_DIR=%s" % dump_dir,
                "+SA=%d" % params.prior_scale, "+SO=%d" % params.output_scale]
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


def report(args, figures, erasure, cases):
    """Print every figure with its limit; returns the misses."""
    misses = []

    def line(text, ok):
        say("%s %s" % (text, "met" if ok else "MISSED"))
        return ok

    # Accuracy on the clean sectors
    low, high = figures["ber_range"]
    if not line("sectors measured %d of %d bits (limit at least %d)" % (figures["sectors"], args.bits, MIN_SECTORS),
                figures["sectors"] >= MIN_SECTORS and args.bits == FULL_SECTOR_BITS):
        misses.append("sectors")
    if not line("raw BER of the reference %.3e (limit %.0e to %.0e)" % (figures["raw_ber"], low, high),
                low <= figures["raw_ber"] <= high):
        misses.append("raw BER")
    if not line("hard-decision mismatch %.2e, %d of %d bits, decisions from %s (limit %.0e)"
                % (figures["mismatch_rate"], figures["mismatches"], figures["bits"], figures["decisions_from"],
                   figures["mismatch_limit"]), figures["mismatch_rate"] <= figures["mismatch_limit"]):
        misses.append("hard-decision mismatch")
    if not line("LLR within 1 LSB on %.5f of bits (limit at least %.2f)"
                % (figures["llr_close_fraction"], figures["llr_close_limit"]),
                figures["llr_close_fraction"] >= figures["llr_close_limit"]):
        misses.append("LLR error")

    # Bursts
    found = {os.path.basename(burst["sector"]): burst for burst in erasure["bursts"]}
    for name, _, start in cases:
        burst = found.get(name)
        if burst is None or burst["start"] != start or burst["length"] != args.burst:
            line("%s: no burst of %d bits at %d found" % (name, args.burst, start), False)
            misses.append("burst in %s" % name)
            continue
        where = "%s, bits %d to %d" % (name, start, start + args.burst - 1)
        if not line("%s: largest |LLR| inside %d (limit %d)" % (where, burst["inside"], erasure["burst_llr_limit"]),
                    burst["inside"] <= erasure["burst_llr_limit"]):
            misses.append("LLR inside the burst of %s" % name)
        added = burst["left"] + burst["right"]
        if not line("%s: errors added beyond %d bits %d (%d left, %d right; %d within) (limit %d)"
                    % (where, erasure["burst_guard"], added, burst["left"], burst["right"], burst["near"],
                       erasure["burst_errors_limit"]), added <= erasure["burst_errors_limit"]):
            misses.append("errors added by the burst of %s" % name)
    for failure in erasure["failures"]:
        if not failure.startswith(("LLR magnitude inside", "errors added", "not bit-exact")):
            line("erasure set: %s" % failure, False)
            misses.append("erasure set: %s" % failure)

    # Bit-exact comparison with the integer model, each sector counted once
    differing = {}
    for results in (figures, erasure):
        for entry in results["first_differences"]:
            differing[os.path.basename(entry["sector"])] = entry
    total = sum(entry["count"] for entry in differing.values())
    bits = figures["bits"] + args.bits * len(cases)
    if not line("bits differing from the integer model %d of %d (limit 0)" % (total, bits), total == 0):
        misses.append("not bit-exact")
    for name in sorted(differing):
        entry = differing[name]
        say("  %s: %d bits differ, the first at bit %d (model %d, RTL %d)"
            % (name, entry["count"], entry["bit"], entry["model"], entry["dump"]))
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
    failure = simulate(args, sector_dir, coefficients, dump_dir)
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
    say("wall time %.0f s" % (time.time() - begin))
    if misses:
        say("FAILED: %s" % "; ".join(misses))
        return 1
    say("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
