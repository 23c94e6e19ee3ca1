#!/usr/bin/env python3
"""Mutation probe of the control units: one deliberate fault on every logic line, on copies of rtl/."""

import argparse
import hashlib
import os
import re
import shutil
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import draw  # noqa: E402
import run  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "old", "new", "outcome", "note"]
TABLE = Path("dv/mutants/probe.tsv")
WORK = Path("build/probe")
HEADER = [
    "# Mutation probe of the control units, written by dv/mutants/probe.py.",
    "# Every row is a deliberate test bug. probe.py applies it to a copy of rtl/ in build/probe,",
    "# never to the product. The note gives the killing test, or the reason a survivor is",
    "# equivalent (see Verification, section Mutation probe).",
]

# Units in the order they are probed, with their files and own tests. A name that starts with
# formal_ is a proof harness of make formal-sim.
UNITS = [
    ("bhr_rls_issue", ["bhr_rls_issue"],
     ["rls_random", "rls_runs", "rls_reset", "formal_rls_issue", "formal_coef"]),
    ("bhr_rls_cand", ["bhr_rls_cand"], ["rls_random", "rls_runs", "rls_reset"]),
    ("bhr_coef", ["bhr_coef", "bhr_coef_status", "bhr_coef_live", "bhr_coef_access",
                  "bhr_coef_init"], ["formal_coef"]),
    ("bhr_merge", ["bhr_merge"], ["formal_merge"]),
    ("bhr_ingress_sched", ["bhr_ingress_sched"], []),
    ("bhr_csr_stats", ["bhr_csr_stats"], ["csr_counters", "csr_apb", "csr_quality", "csr_map"]),
    ("bhr_bmu", ["bhr_bmu", "bhr_bmu_pattern"], ["bmu_random", "bmu_corners", "bmu_parity"]),
    ("bhr_lane", ["bhr_lane", "bhr_lane_ctrl", "bhr_lane_acs", "bhr_lane_llr"],
     ["lane_random", "lane_random_odd", "lane_back_to_back", "lane_corners", "lane_reset"]),
]

# Top-level tests tried first for each unit, ahead of the order learned from earlier kills
FIRST = {
    "bhr_rls_issue": ["hazard_single_pattern", "adapt_training_basic"],
    "bhr_rls_cand": ["hazard_single_pattern", "margin_63", "adapt_training_basic"],
    "bhr_coef": ["bank_commands", "status_queue", "adapt_training_basic", "reset_pass_reads",
                 "init_partial_discard", "bank_field_after_discard", "bank_readback_after_reset"],
    "bhr_merge": ["smoke", "stall_out_of_order", "stall_phases"],
    "bhr_ingress_sched": ["smoke", "sector_lengths", "stall_out_of_order", "throughput",
                          "snapshot_reuse"],
    "bhr_csr_stats": ["stats_random", "hazard_single_pattern", "error_clear_meeting"],
    "bhr_bmu": ["smoke", "apriori_extremes", "erasure_bursts"],
    "bhr_lane": ["first_after_reset", "reset_mid_traffic", "smoke"],
}

# Lines that only carry payload (samples, bank values, LLRs) are left to the datapath mutants
PAYLOAD = re.compile(
    r"^(assign\s+)?(samples|sample_hist_q|pick_samples_q|upd_samples_q|rec_q|beat_bit|det_q|"
    r"active_det|snap_q|image|strobe_mask|merged|rdata_q|sum|plus_q|minus_q|init_var_q|"
    r"init_delta_q|entry_d\.|odd_q|even_q|odd_out|even_out|beat\.bit1|out_data|m_data_o|cand_o)\b")
PAYLOAD_FILES = {"bhr_coef_access", "bhr_coef_init"}

FORMAL_RESULT = "build/formal/sim/{sim}/{test}.result"
lock = threading.Lock()


def say(text):
    with lock:
        print(text, flush=True)


# Table
def read_table(path):
    rows = []
    if not path.exists():
        return rows
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"probe.py: {path} does not have the header {' '.join(COLUMNS)}")
    for number, line in enumerate(lines[1:], start=2):
        if line.strip():
            fields = line.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"probe.py: {path} row {number} has {len(fields)} fields")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    text = "\n".join(HEADER + ["\t".join(COLUMNS)]
                     + ["\t".join(row[column] for column in COLUMNS) for row in rows]) + "\n"
    path.write_text(text)


def unit_of_file(stem):
    return next(unit for unit, files, _ in UNITS if stem in files)


def make_rows(old_rows):
    """List one mutant for every logic line of the probed files, keeping known outcomes."""
    known = {(row["file"], row["line"], row["old"], row["new"]): row for row in old_rows}
    rows = []
    for unit, files, _ in UNITS:
        for stem in files:
            path = Path("rtl") / f"{stem}.sv"
            for number, code in draw.candidates(path):
                if PAYLOAD.match(code) and not (code.startswith("entry_q") and
                                                stem not in PAYLOAD_FILES):
                    continue
                new = draw.mutate(code)
                row = {"id": "", "unit": unit, "file": str(path), "line": str(number),
                       "old": code, "new": new, "outcome": "not run", "note": ""}
                previous = known.get((row["file"], row["line"], code, new))
                if previous:
                    row["outcome"], row["note"] = previous["outcome"], previous["note"]
                rows.append(row)
    for index, row in enumerate(rows, start=1):
        row["id"] = f"p{index:03d}"
    return rows


# Test lists
def listed_tests():
    top, unit = [], []
    for path, names in ((Path("dv/tests.mk"), top), (Path("dv/unit.mk"), unit)):
        for match in re.finditer(r"^\s+(\w+):(\w+):", path.read_text(), re.MULTILINE):
            names.append(match.group(1))
    formal = re.findall(r"(formal_\w+):tb_\w+:", Path("Makefile").read_text())
    return top, unit, formal


def run_formal(folder, test, sim, timeout):
    """Run one proof harness in a folder and return (outcome, seconds)."""
    result = folder / FORMAL_RESULT.format(sim=sim, test=test)
    if result.exists():
        result.unlink()
    command = ["make", "--no-print-directory", str(FORMAL_RESULT.format(sim=sim, test=test)),
               f"SIM={sim}", "JOBS=1", "TOOL_THREADS=1"]
    return run.run_make(folder, command, result, timeout)


def share_formal(folder):
    """Give a mutant folder the proof harnesses, which run.py does not share."""
    os.symlink(os.path.relpath(Path("formal").resolve(), folder), folder / "formal")


def log_of(folder, test, sim):
    if test.startswith("formal_"):
        return folder / f"build/formal/sim/{sim}/{test}.log"
    return folder / f"build/test/{sim}/{test}.log"


def trim(log, keep=4 << 20):
    """Cut a log over a few megabytes down to its start, to spare the disk."""
    if log.is_file() and log.stat().st_size > keep:
        with open(log, "r+b") as handle:
            handle.truncate(keep)
            handle.seek(0, os.SEEK_END)
            handle.write(b"\n[log cut by probe.py]\n")


def one_test(folder, test, sim, timeout):
    if test.startswith("formal_"):
        outcome, seconds = run_formal(folder, test, sim, timeout)
    else:
        outcome, seconds = run.run_test(folder, test, sim, timeout)
    log = log_of(folder, test, sim)
    if outcome == "killed" and not run.ran(log):
        outcome = "error: failed before the simulation ran"
    trim(log)
    return outcome, seconds


# Baseline
def rtl_digest():
    digest = hashlib.sha256()
    for path in sorted(Path("rtl").rglob("*")):
        if path.is_file():
            digest.update(str(path).encode() + path.read_bytes())
    return digest.hexdigest()[:16]


def baseline(tests, sim, jobs, timeout):
    """Run every test on the unchanged design, or reuse the times of a run on the same RTL."""
    record = WORK / f"baseline-{sim}.tsv"
    digest = rtl_digest()
    times = {}
    if record.exists():
        lines = record.read_text().splitlines()
        if lines and lines[0] == f"rtl {digest}":
            for line in lines[1:]:
                name, seconds = line.split("\t")
                times[name] = float(seconds)
    missing = [test for test in tests if test not in times]
    if not missing:
        print(f"Baseline: reusing the times of {record}")
        return times
    print(f"Baseline: {len(missing)} tests on the unchanged design ({sim})")
    folder = WORK / "baseline"
    run.fresh_copy(folder)
    broken = []

    def check(test):
        # Each test gets its own folder so that builds do not race
        own = folder / test
        own.mkdir()
        os.symlink(os.path.relpath((folder / "rtl").resolve(), own), own / "rtl")
        for entry in run.SHARED:
            os.symlink(os.path.relpath(Path(entry).resolve(), own), own / entry)
        share_formal(own)
        outcome, seconds = one_test(own, test, sim, timeout)
        say(f"  {test}: {'passes' if outcome == 'survived' else outcome} ({seconds:.0f} s)")
        return test, outcome, seconds

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for test, outcome, seconds in pool.map(check, missing):
            if outcome == "survived":
                times[test] = seconds
            else:
                broken.append(test)
    record.write_text(f"rtl {digest}\n" + "".join(f"{name}\t{seconds:.1f}\n"
                                                  for name, seconds in sorted(times.items())))
    if broken:
        sys.exit(f"probe.py: {' '.join(broken)} fail on the unchanged design")
    return times


# Mutants
def order(unit, own, top, times, kills):
    """Own tests first, then the first list, then by time over earlier kills in the unit."""
    first = [test for test in FIRST.get(unit, []) if test in top]
    rest = sorted((test for test in top if test not in first),
                  key=lambda test: times[test] / (1 + kills.get((unit, test), 0)))
    return sorted(own, key=lambda test: times[test]), first + rest


def probe_one(row, own, top, sim, times, slack, keep, limit):
    """Run the tests in order until one kills the mutant."""
    folder = WORK / row["id"]
    problem, number = run.prepare(row, folder)
    if problem:
        return problem, "", 0.0
    share_formal(folder)
    done = row["note"].split("passed:", 1)[1].split() if "passed:" in row["note"] else []
    tests = own + (top if limit is None else top[:limit])
    spent = 0.0
    passed = list(done)
    stuck = []
    for test in tests:
        if test in done:
            continue
        timeout = max(180.0, slack * times[test])
        outcome, seconds = one_test(folder, test, sim, timeout)
        spent += seconds
        if outcome == "killed":
            verdict = (log_of(folder, test, sim).parent / f"{test}.result").read_text().strip()
            if not keep:
                shutil.rmtree(folder / "rtl", ignore_errors=True)
            return "killed", f"{test} ({verdict.split(':', 1)[-1].strip()[:80]})", spent
        if outcome == "build error":
            return "build error", test, spent
        if outcome == "survived":
            passed.append(test)
        else:
            stuck.append(f"{test} {outcome}")
    note = "passed: " + " ".join(passed)
    if stuck:
        return "unresolved", "; ".join(stuck) + "; " + note, spent
    if len(set(passed)) < len(own) + len(top):
        return "alive", note, spent
    return "survived", note, spent


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", default=os.environ.get("SIM"),
                        help="simulator, as make's SIM (default: the SIM environment variable)")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--units", default="", help="units to run (default: all, in order)")
    parser.add_argument("--ids", default="", help="only these mutant ids")
    parser.add_argument("--rerun", action="store_true", help="run rows that have an outcome")
    parser.add_argument("--limit", type=int, default=None,
                        help="top-level tests to try per mutant (default: all)")
    parser.add_argument("--go-on", action="store_true",
                        help="also run the rows left alive by an earlier limited run")
    parser.add_argument("--table-only", action="store_true", help="write the table and stop")
    parser.add_argument("--slack", type=float, default=5.0,
                        help="wall-clock limit of a test as a multiple of its baseline time")
    parser.add_argument("--keep", action="store_true", help="keep the copies of killed mutants")
    parser.add_argument("--eqy", default="", help="write eqy files for these mutant ids")
    parser.add_argument("--summary", action="store_true", help="print the outcomes and stop")
    args = parser.parse_args()

    rows = make_rows(read_table(TABLE))
    write_table(TABLE, rows)
    counts = {}
    for row in rows:
        counts.setdefault(row["unit"], 0)
        counts[row["unit"]] += 1
    print(f"{len(rows)} mutants in {TABLE}: "
          + ", ".join(f"{unit} {count}" for unit, count in counts.items()))
    if args.table_only:
        return 0
    if args.summary:
        summarize(rows)
        return 0
    if not args.sim:
        parser.error("name the simulator with --sim or SIM")
    if args.eqy:
        for key in args.eqy.replace(",", " ").split():
            write_eqy(next(row for row in rows if row["id"] == key))
        return 0

    units = args.units.replace(",", " ").split() or [unit for unit, _, _ in UNITS]
    ids = set(args.ids.replace(",", " ").split())
    selected = [row for row in rows if row["unit"] in units and (not ids or row["id"] in ids)
                and (args.rerun or ids or row["outcome"] == "not run"
                     or (args.go_on and row["outcome"] in ("alive", "unresolved")))]
    top, unit_tests, formal = listed_tests()
    own = {unit: [test for test in tests if test in unit_tests + formal]
           for unit, _, tests in UNITS}
    needed = sorted(set(top) | {test for unit in units for test in own[unit]})
    WORK.mkdir(parents=True, exist_ok=True)
    times = baseline(needed, args.sim, args.jobs, 900)

    # Learn from the kills already in the table
    kills = {}
    for row in rows:
        if row["outcome"] == "killed":
            test = row["note"].split(" ", 1)[0]
            kills[(row["unit"], test)] = kills.get((row["unit"], test), 0) + 1

    print(f"Running {len(selected)} mutants with {args.jobs} jobs ({args.sim})")
    start = time.monotonic()

    def work(row):
        with lock:
            own_tests, top_tests = order(row["unit"], own[row["unit"]], top, times, kills)
        outcome, note, spent = probe_one(row, own_tests, top_tests, args.sim, times, args.slack,
                                         args.keep, args.limit)
        with lock:
            row["outcome"], row["note"] = outcome, note
            if outcome == "killed":
                test = note.split(" ", 1)[0]
                kills[(row["unit"], test)] = kills.get((row["unit"], test), 0) + 1
            write_table(TABLE, rows)
            print(f"{row['id']} {row['file']}:{row['line']} {outcome} {note} ({spent:.0f} s)",
                  flush=True)
        return outcome

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(work, selected))

    print(f"Probe run: {len(selected)} mutants in {time.monotonic() - start:.0f} s")
    summarize(rows)
    open_rows = [row["id"] for row in rows if row["unit"] in units
                 and row["outcome"] not in ("killed", "not run")
                 and not row["outcome"].startswith("equivalent")]
    if open_rows:
        print(f"Neither killed nor shown equivalent: {' '.join(open_rows)}")
        return 1
    return 0 if all(outcome == "killed" for outcome in outcomes) else 1


def summarize(rows):
    """Print the outcomes of each unit."""
    for unit, _, _ in UNITS:
        mine = [row for row in rows if row["unit"] == unit]
        tally = {}
        for row in mine:
            outcome = row["outcome"].split(":", 1)[0]
            tally[outcome] = tally.get(outcome, 0) + 1
        print(f"  {unit}: {len(mine)} mutants, "
              + ", ".join(f"{count} {name}" for name, count in sorted(tally.items())))


# Equivalence files
def write_eqy(row):
    """Write an eqy job that compares the unit module before and after the mutant."""
    folder = (WORK / "eqy" / row["id"]).resolve()
    if folder.exists():
        shutil.rmtree(folder)
    (folder / "gate").mkdir(parents=True)
    source = Path(row["file"])
    lines = source.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if run.code_of(lines[number - 1]) != row["old"]:
        sys.exit(f"probe.py: {row['id']} no longer matches {source}:{number}")
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    (folder / "gate" / source.name).write_text("".join(lines))
    packages = " ".join(str(Path(name).resolve()) for name in ("rtl/bhr_pkg.sv",
                                                                 "rtl/bhr_conv_pkg.sv"))
    include = Path("rtl/lib").resolve()
    module = source.stem
    read = "read_slang -D SYNTHESIS -I {inc} {pkgs} {file} --top {top}"
    text = "\n".join([
        "[gold]",
        read.format(inc=include, pkgs=packages, file=source.resolve(), top=module),
        f"prep -top {module}",
        "",
        "[gate]",
        read.format(inc=include, pkgs=packages, file=folder / "gate" / source.name, top=module),
        f"prep -top {module}",
        "",
        "[collect *]",
        "group *",
        "",
        "[strategy sat]",
        "use sat",
        "depth 5",
        "",
        "[strategy sby]",
        "use sby",
        "depth 10",
        "engine smtbmc bitwuzla",
        "",
    ])
    (folder / f"{row['id']}.eqy").write_text(text)
    print(f"eqy job for {row['id']} in {folder}; run: eqy -f {row['id']}.eqy in that folder")


if __name__ == "__main__":
    sys.exit(main())
