# Sector, truth and dump files of the equalizer

import argparse
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

import channel2
import model
import study
from channel2 import ChannelConfig

SECTOR_MAGIC = "jeq-sector 1"
TRUTH_MAGIC = "jeq-truth 1"
DUMP_MAGIC = "jeq-dump 1"
BITS_PER_LINE = 64
SYMBOLS_PER_LINE = 16

CONFIG_KEYS = ("ratio", "r1_delay", "r2_delay", "r2_frac", "g0", "g1", "g2", "acq_groups", "sync_pattern",
               "sync_len", "sync_tol", "sync_window", "data_len", "kp_acq", "ki_acq", "kp_trk", "ki_trk", "mu",
               "main", "freeze")


class FormatError(Exception):
    pass


@dataclass
class SectorFile:
    tag: int
    config: dict
    samples: np.ndarray
    taps: list = None


@dataclass
class Truth:
    period: float
    phase: float
    skew: float
    data_start: int
    data_bits: int
    bits: np.ndarray


@dataclass
class Dump:
    tag: int
    flags: tuple
    found: bool
    sync: int
    final_freq: int
    final_phase: int
    sse: int
    groups: list = field(default_factory=list)
    symbols: list = field(default_factory=list)
    y: list = None


def _lines(path):
    with open(path) as handle:
        lines = [line.split("#")[0].strip() for line in handle]
    return [(number + 1, line) for number, line in enumerate(lines) if line]


def _fail(path, number, message):
    raise FormatError("%s:%d: %s" % (path, number, message))


def _expect(path, lines, index, keyword, count=None):
    if index >= len(lines):
        _fail(path, lines[-1][0] if lines else 0, "missing %r line" % keyword)
    number, line = lines[index]
    fields = line.split()
    if fields[0] != keyword:
        _fail(path, number, "expected %r, found %r" % (keyword, fields[0]))
    if count is not None and len(fields) != count + 1:
        _fail(path, number, "%r takes %d values" % (keyword, count))
    return number, fields[1:]


def _int(path, number, text):
    try:
        return int(text, 0)
    except ValueError:
        _fail(path, number, "not an integer: %r" % text)


def config_registers(loop, channel):
    """Register values of one sector, as the testbench programs them."""
    sync_value = int(channel.sync, 2)
    return {"ratio": loop.ratio_register(), "r1_delay": loop.r1_delay, "r2_delay": loop.r2_delay,
            "r2_frac": loop.r2_frac, "g0": loop.target[0], "g1": loop.target[1], "g2": loop.target[2],
            "acq_groups": loop.acq_groups, "sync_pattern": sync_value, "sync_len": len(channel.sync),
            "sync_tol": loop.sync_tolerance, "sync_window": loop.sync_window, "data_len": loop.data_len,
            "kp_acq": loop.kp_acq, "ki_acq": loop.ki_acq, "kp_trk": loop.kp_trk, "ki_trk": loop.ki_trk,
            "mu": loop.mu, "main": loop.main_tap, "freeze": int(loop.freeze)}


def loop_config(registers):
    """Model configuration from a sector's register values, with the zero-phase start of the interface."""
    pattern = format(registers["sync_pattern"], "032b")[-registers["sync_len"]:]
    return model.LoopConfig(target=(registers["g0"], registers["g1"], registers["g2"]),
                            period=1.0 + registers["ratio"] / model.FREQ_ONE, kp_acq=registers["kp_acq"],
                            ki_acq=registers["ki_acq"], kp_trk=registers["kp_trk"], ki_trk=registers["ki_trk"],
                            acq_groups=registers["acq_groups"], r1_delay=registers["r1_delay"],
                            r2_delay=registers["r2_delay"], r2_frac=registers["r2_frac"], mu=registers["mu"],
                            main_tap=registers["main"], freeze=bool(registers["freeze"]), sync=pattern,
                            sync_tolerance=registers["sync_tol"], sync_window=registers["sync_window"],
                            data_len=registers["data_len"], **study.VARIANTS["late"])


def write_sector(path, sector):
    beats = sector.samples.shape[1] // 4
    with open(path, "w") as handle:
        handle.write(SECTOR_MAGIC + "\n")
        handle.write("tag %d\n" % sector.tag)
        handle.write("config %s\n" % " ".join("%s=%d" % (key, sector.config[key]) for key in CONFIG_KEYS))
        if sector.taps is not None:
            handle.write("taps %s\n" % " ".join("%d" % value for value in sector.taps))
        handle.write("beats %d\n" % beats)
        for beat in range(beats):
            values = list(sector.samples[0, 4 * beat:4 * beat + 4]) + list(sector.samples[1, 4 * beat:4 * beat + 4])
            handle.write(" ".join("%d" % value for value in values) + "\n")


def read_sector(path):
    lines = _lines(path)
    if not lines or lines[0][1] != SECTOR_MAGIC:
        _fail(path, 1, "not a sector file")
    number, fields = _expect(path, lines, 1, "tag", 1)
    tag = _int(path, number, fields[0])
    number, fields = _expect(path, lines, 2, "config")
    config = {}
    for item in fields:
        key, _, value = item.partition("=")
        if key not in CONFIG_KEYS:
            _fail(path, number, "unknown configuration field %r" % key)
        config[key] = _int(path, number, value)
    missing = [key for key in CONFIG_KEYS if key not in config]
    if missing:
        _fail(path, number, "configuration lacks %s" % ", ".join(missing))
    index = 3
    taps = None
    if index < len(lines) and lines[index][1].startswith("taps"):
        number, fields = _expect(path, lines, index, "taps", 2 * model.FIR_TAPS)
        taps = [_int(path, number, value) for value in fields]
        index += 1
    number, fields = _expect(path, lines, index, "beats", 1)
    beats = _int(path, number, fields[0])
    rows = lines[index + 1:]
    if len(rows) != beats:
        _fail(path, number, "%d beats announced, %d found" % (beats, len(rows)))
    samples = np.zeros((2, 4 * beats), dtype=np.int64)
    for beat, (number, line) in enumerate(rows):
        values = [_int(path, number, value) for value in line.split()]
        if len(values) != 8 or not all(-128 <= value <= 127 for value in values):
            _fail(path, number, "a beat holds eight samples in -128..127")
        samples[0, 4 * beat:4 * beat + 4] = values[:4]
        samples[1, 4 * beat:4 * beat + 4] = values[4:]
    return SectorFile(tag=tag, config=config, samples=samples, taps=taps)


def write_truth(path, gate):
    with open(path, "w") as handle:
        handle.write(TRUTH_MAGIC + "\n")
        handle.write("period %r\n" % gate.period)
        handle.write("phase %r\n" % gate.config.phase)
        handle.write("skew %r\n" % gate.skew)
        handle.write("data_start %d\n" % gate.data_start)
        handle.write("data_bits %d\n" % gate.config.data_bits)
        handle.write("bits %d\n" % len(gate.bits))
        text = "".join("%d" % bit for bit in gate.bits)
        for start in range(0, len(text), BITS_PER_LINE):
            handle.write(text[start:start + BITS_PER_LINE] + "\n")


def read_truth(path):
    lines = _lines(path)
    if not lines or lines[0][1] != TRUTH_MAGIC:
        _fail(path, 1, "not a truth file")
    values = {}
    for index, key in enumerate(("period", "phase", "skew", "data_start", "data_bits", "bits")):
        number, fields = _expect(path, lines, index + 1, key, 1)
        try:
            values[key] = float(fields[0]) if index < 3 else int(fields[0])
        except ValueError:
            _fail(path, number, "bad value %r" % fields[0])
    text = "".join(line for _, line in lines[7:])
    if len(text) != values["bits"] or set(text) - {"0", "1"}:
        _fail(path, lines[-1][0], "expected %d bits of 0 and 1" % values["bits"])
    return Truth(period=values["period"], phase=values["phase"], skew=values["skew"],
                 data_start=values["data_start"], data_bits=values["data_bits"],
                 bits=np.array([int(c) for c in text], dtype=np.uint8))


def read_dump(path):
    lines = _lines(path)
    if not lines or lines[0][1] != DUMP_MAGIC:
        _fail(path, 1, "not a dump file")
    number, fields = _expect(path, lines, 1, "tag", 1)
    tag = _int(path, number, fields[0])
    number, fields = _expect(path, lines, 2, "flags", 3)
    flags = tuple(_int(path, number, value) for value in fields)
    number, fields = _expect(path, lines, 3, "sync", 2)
    found, sync = (_int(path, number, value) for value in fields)
    number, fields = _expect(path, lines, 4, "final", 2)
    final_freq, final_phase = (_int(path, number, value) for value in fields)
    number, fields = _expect(path, lines, 5, "sse", 1)
    sse = _int(path, number, fields[0])
    number, fields = _expect(path, lines, 6, "groups", 1)
    count = _int(path, number, fields[0])
    groups = []
    for offset in range(count):
        number, fields = _expect_row(path, lines, 7 + offset, 2)
        index, position = (_int(path, number, value) for value in fields)
        if index != offset:
            _fail(path, number, "group %d out of order" % index)
        groups.append(position)
    index = 7 + count
    symbols, index = _block(path, lines, index, "symbols", -128, 127)
    y = None
    if index < len(lines):
        y, index = _block(path, lines, index, "y", -(1 << 15), (1 << 15) - 1)
        if len(y) != len(symbols):
            _fail(path, lines[-1][0], "y holds %d values for %d symbols" % (len(y), len(symbols)))
    if index < len(lines):
        _fail(path, lines[index][0], "unexpected line")
    return Dump(tag=tag, flags=flags, found=bool(found), sync=sync, final_freq=final_freq,
                final_phase=final_phase, sse=sse, groups=groups, symbols=symbols, y=y)


def _expect_row(path, lines, index, count):
    if index >= len(lines):
        _fail(path, lines[-1][0], "file ends inside a block")
    number, line = lines[index]
    fields = line.split()
    if len(fields) != count:
        _fail(path, number, "expected %d values" % count)
    return number, fields


def _block(path, lines, index, keyword, low, high):
    number, fields = _expect(path, lines, index, keyword, 1)
    count = _int(path, number, fields[0])
    values = []
    index += 1
    while len(values) < count:
        if index >= len(lines):
            _fail(path, number, "%s announces %d values, %d found" % (keyword, count, len(values)))
        row_number, line = lines[index]
        row = [_int(path, row_number, value) for value in line.split()]
        if not all(low <= value <= high for value in row):
            _fail(path, row_number, "%s value outside %d..%d" % (keyword, low, high))
        values.extend(row)
        index += 1
    if len(values) != count:
        _fail(path, number, "%s announces %d values, %d found" % (keyword, count, len(values)))
    return values, index


def write_dump(path, dump):
    """Write a dump, as the testbench does; the measurement reads the model's own runs this way too."""
    with open(path, "w") as handle:
        handle.write(DUMP_MAGIC + "\n")
        handle.write("tag %d\n" % dump.tag)
        handle.write("flags %d %d %d\n" % tuple(dump.flags))
        handle.write("sync %d %d\n" % (int(dump.found), dump.sync))
        handle.write("final %d %d\n" % (dump.final_freq, dump.final_phase))
        handle.write("sse %d\n" % dump.sse)
        handle.write("groups %d\n" % len(dump.groups))
        for index, position in enumerate(dump.groups):
            handle.write("%d %d\n" % (index, position))
        for keyword, values in (("symbols", dump.symbols), ("y", dump.y)):
            if values is None:
                continue
            handle.write("%s %d\n" % (keyword, len(values)))
            for start in range(0, len(values), SYMBOLS_PER_LINE):
                handle.write(" ".join("%d" % value for value in values[start:start + SYMBOLS_PER_LINE]) + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write sectors of the two-reader channel for the RTL.")
    parser.add_argument("--out", required=True, help="output folder, under build/")
    parser.add_argument("--sectors", type=int, default=4)
    parser.add_argument("--bits", type=int, default=40960, help="data bits a sector")
    parser.add_argument("--preamble", type=int, default=ChannelConfig.preamble_bits)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--offset", type=float, default=0.0, help="ADC frequency offset, 0.002 is 0.2%%")
    parser.add_argument("--snr", type=float, default=ChannelConfig.snr_db)
    parser.add_argument("--target", type=int, nargs=3, default=(16, 32, 16))
    parser.add_argument("--gains", type=int, nargs=4, default=(5, 4, 5, 6), metavar=("KP_ACQ", "KI_ACQ", "KP_TRK",
                                                                                      "KI_TRK"))
    parser.add_argument("--mu", type=int, default=8)
    parser.add_argument("--main-tap", type=int, default=4)
    parser.add_argument("--freeze", action="store_true")
    parser.add_argument("--sync-tol", type=int, default=2, help="bit differences the mark may have")
    parser.add_argument("--taps", choices=("mmse", "reset"), default="mmse",
                        help="taps written before the first sector: the joint MMSE equalizer, or the reset taps")
    args = parser.parse_args(argv)

    os.makedirs(args.out, exist_ok=True)
    channel = replace(ChannelConfig(), preamble_bits=args.preamble, data_bits=args.bits, offset=args.offset,
                      snr_db=args.snr)
    rng = np.random.default_rng(args.seed)
    for index in range(args.sectors):
        # Every read gate of a track starts at its own phase
        gate = channel2.read_gate(replace(channel, phase=rng.uniform(0.0, channel.ratio)), args.seed * 1000 + index)
        r1_delay, r2_delay, frac = model.reader_delays(gate.skew)
        loop = model.LoopConfig(target=tuple(args.target), period=channel.ratio, kp_acq=args.gains[0],
                                ki_acq=args.gains[1], kp_trk=args.gains[2], ki_trk=args.gains[3],
                                acq_groups=channel.preamble_bits // 4, r1_delay=r1_delay, r2_delay=r2_delay,
                                r2_frac=frac, mu=args.mu, main_tap=args.main_tap, freeze=args.freeze,
                                sync=channel.sync, sync_tolerance=args.sync_tol, data_len=args.bits)
        taps = None
        if index == 0 and args.taps == "reset":
            taps = [0] * (2 * model.FIR_TAPS)
            taps[args.main_tap] = model.TAP_ONE
        elif index == 0:
            print("computing the joint MMSE equalizer for the first sector's taps", flush=True)
            trained = study.reference(tuple(args.target), channel, main_tap=args.main_tap)["joint"]
            taps = [int(value) for value in trained["taps"].ravel()]
        beats = gate.samples.shape[1] // 4
        sector = SectorFile(tag=index % 16, config=config_registers(loop, channel),
                            samples=gate.samples[:, :4 * beats], taps=taps)
        base = os.path.join(args.out, "sector_%03d" % index)
        write_sector(base + ".txt", sector)
        write_truth(base + ".truth", gate)
        print("wrote %s.txt and %s.truth, %d beats" % (base, base, beats), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
