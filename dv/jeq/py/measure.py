# Measurement of the equalizer's dumps against the truth and the double-precision model

import argparse
import glob
import json
import math
import os
import sys

import numpy as np

import model
import sectors

FIXED_LOSS_LIMIT = 0.3
ACQ_WINDOW = 64


def data_snr(values, truth, sync, target, shift=0):
    """Output SNR of delivered symbols against the written data, data symbol i being written bit start + i."""
    count = min(len(values), truth.data_bits)
    if count == 0:
        return float("nan")
    ideal = model.written_ideal(truth.bits, target)
    index = truth.data_start + shift + np.arange(count)
    keep = (index >= 2) & (index < len(ideal))
    desired = ideal[index[keep]]
    error = np.asarray(values, dtype=np.float64)[:count][keep] - desired
    return 10.0 * math.log10(np.mean(desired ** 2) / np.mean(error ** 2))


def timing(groups, truth, registers):
    """Timing error in symbols and the written symbol of lane 0 of every group."""
    positions = np.asarray(groups, dtype=np.float64) / model.POS_ONE - registers["r1_delay"]
    symbol_time = (positions + truth.phase) / truth.period
    nearest = np.rint(symbol_time)
    return symbol_time - nearest, nearest.astype(np.int64)


def slips(error, nearest, lock, first_group):
    index = nearest + np.rint((error - lock) - ((error - lock + 0.5) % 1.0 - 0.5)).astype(np.int64)
    offsets = index[first_group:] - 4 * np.arange(first_group, len(index))
    return int(np.count_nonzero(np.diff(offsets)))


def wrap(values):
    return (np.asarray(values) + 0.5) % 1.0 - 0.5


def model_dump(sector, loop, trace, fixed):
    """A dump of the model's run, in the testbench's format."""
    first = trace.sync + 1 if trace.sync >= 0 else None
    y = []
    if first is not None:
        for k in range(first, first + loop.config.data_len):
            if k // model.LANES >= len(trace.y):
                break
            y.append(trace.y[k // model.LANES][k % model.LANES])
    if fixed:
        y_int = [int(v) for v in y]
    else:
        y_int = [int(math.floor(v + 0.5)) for v in y]
    symbols = [max(-128, min(127, (v + 8) >> 4)) for v in y_int]
    groups = [int(math.floor(positions[0])) for positions in trace.positions]
    final_phase = 0
    if trace.positions:
        final_phase = int(math.floor(trace.positions[-1][0] - (trace.positions[-1][1] - trace.positions[-1][0]))) & 0xFFFF
    flags = (int(first is None), int(first is not None and len(y) < loop.config.data_len), 0)
    return sectors.Dump(tag=sector.tag, flags=flags, found=first is not None, sync=max(trace.sync, 0),
                        final_freq=int(trace.final_freq), final_phase=final_phase, sse=0, groups=groups,
                        symbols=symbols, y=y_int)


def run_model(files, fixed):
    """Run the model over the sectors in order, carrying taps and frequency as the block does."""
    taps = None
    freq = None
    runs = []
    for path in files:
        sector = sectors.read_sector(path)
        config = sectors.loop_config(sector.config)
        if sector.taps is not None:
            taps = np.array(sector.taps, dtype=np.int64).reshape(model.READERS, model.FIR_TAPS)
        loop = model.Loop(config, sector.samples, fixed=fixed, taps=taps, freq=freq)
        trace = loop.run()
        taps = np.rint(trace.taps).astype(np.int64) if not fixed else trace.taps
        carried = trace.sync >= 0 and not trace.clamp
        freq = trace.final_freq if carried else None
        runs.append((sector, loop, trace))
    return runs


def measure(sector_dir, dump_dir, write_model=None):
    files = sorted(glob.glob(os.path.join(sector_dir, "sector_*.txt")))
    if not files:
        raise SystemExit("no sector files in %s" % sector_dir)

    # Run the double-precision model on the same samples
    print("running the double-precision model on %d sectors" % len(files), flush=True)
    doubles = run_model(files, fixed=False)
    if write_model:
        print("running the fixed-point model as the dump source", flush=True)
        os.makedirs(dump_dir, exist_ok=True)
        for path, (sector, loop, trace) in zip(files, run_model(files, fixed=True)):
            name = os.path.basename(path)[:-len(".txt")] + ".dump"
            sectors.write_dump(os.path.join(dump_dir, name), model_dump(sector, loop, trace, True))

    rows = []
    failures = []
    for path, (sector, loop, trace) in zip(files, doubles):
        base = path[:-len(".txt")]
        name = os.path.basename(base)
        truth = sectors.read_truth(base + ".truth")
        dump_path = os.path.join(dump_dir, name + ".dump")
        if not os.path.exists(dump_path):
            raise SystemExit("missing dump %s" % dump_path)
        dump = sectors.read_dump(dump_path)
        registers = sector.config
        target = (registers["g0"], registers["g1"], registers["g2"])
        acq_groups = max(registers["acq_groups"], model.ACQ_MIN)

        # Resting phase from the model's tracking groups
        model_groups = [int(math.floor(p[0])) for p in trace.positions]
        model_error, _ = timing(model_groups, truth, registers)
        lock = float(np.mean(model_error[acq_groups:])) if len(model_error) > acq_groups else 0.0

        # Timing of the dump
        error, nearest = timing(dump.groups, truth, registers)
        preamble = truth.data_start - len(loop.config.sync)
        window = (nearest >= preamble - ACQ_WINDOW) & (nearest < preamble)
        acq_rms = float(np.sqrt(np.mean(wrap(error[window] - lock) ** 2))) if window.any() else float("nan")
        track_rms = float(np.sqrt(np.mean(wrap(error[acq_groups:] - lock) ** 2))) if len(error) > acq_groups \
            else float("nan")
        slip_count = slips(error, nearest, lock, acq_groups)

        # Output SNR, from y where the dump has it
        values = np.array(dump.y, dtype=np.float64) / 16.0 if dump.y is not None else np.array(dump.symbols,
                                                                                               dtype=np.float64)
        shifts = {shift: data_snr(values, truth, dump.sync, target, shift) for shift in (-2, -1, 0, 1, 2)}
        best = max(shifts, key=lambda s: shifts[s] if not math.isnan(shifts[s]) else -1e9)
        rtl_snr = shifts[0]
        model_values = []
        if trace.sync >= 0:
            for k in range(trace.sync + 1, trace.sync + 1 + loop.config.data_len):
                if k // model.LANES >= len(trace.y):
                    break
                model_values.append(trace.y[k // model.LANES][k % model.LANES] / 16.0)
        model_snr = data_snr(model_values, truth, trace.sync, target)
        loss = model_snr - rtl_snr
        row = {"sector": name, "found": dump.found, "sync": dump.sync, "model_sync": trace.sync,
               "flags": list(dump.flags), "acq_rms": acq_rms, "track_rms": track_rms, "slips": slip_count,
               "snr": rtl_snr, "model_snr": model_snr, "loss": loss, "best_shift": best}
        rows.append(row)
        print("%s: sync %s at %d (model %d), acquisition RMS %.2f%%, tracking RMS %.2f%%, %d slips, output SNR "
              "%.2f dB, model %.2f dB, loss %.2f dB" % (name, "found" if dump.found else "MISSED", dump.sync,
                                                        trace.sync, 100 * acq_rms, 100 * track_rms, slip_count,
                                                        rtl_snr, model_snr, loss), flush=True)
        if not dump.found:
            failures.append("%s: sync mark missed" % name)
        elif best != 0:
            failures.append("%s: data lie %d symbols off" % (name, best))
        if slip_count:
            failures.append("%s: %d cycle slips" % (name, slip_count))
        if not loss <= FIXED_LOSS_LIMIT:
            failures.append("%s: output SNR %.2f dB below the double model" % (name, loss))
    return rows, failures


def main(argv=None):
    parser = argparse.ArgumentParser(description="Measure the equalizer's dumps against the truth and the model.")
    parser.add_argument("--sectors", required=True, help="folder of sector_NNN.txt and .truth files")
    parser.add_argument("--dumps", required=True, help="folder of sector_NNN.dump files")
    parser.add_argument("--model-dumps", action="store_true",
                        help="write the fixed-point model's dumps into --dumps first, to check this script")
    parser.add_argument("--json", help="write the figures here")
    args = parser.parse_args(argv)
    rows, failures = measure(args.sectors, args.dumps, write_model=args.model_dumps)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump({"sectors": rows, "failures": failures}, handle, indent=1, default=float)
    for failure in failures:
        print("FAIL %s" % failure)
    print("%d sectors, %d failures" % (len(rows), len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
