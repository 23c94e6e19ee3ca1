# Sector, coefficient and dump files

import numpy as np

from channel import Sector, PRIOR_MAX, PRIOR_MIN, SAMPLE_MAX, SAMPLE_MIN
from detector import (Coefficients, LLR_LIMIT, MEAN_BITS, PATTERNS, TAP_BITS, VARIANCE_BITS)

TAG_LIMIT = 16


class FormatError(Exception):
    pass


def _fail(path, line, message):
    raise FormatError("%s:%d: %s" % (path, line, message))


def _integers(path, number, text, count):
    fields = text.split()
    if len(fields) != count:
        _fail(path, number, "expected %d fields, found %d" % (count, len(fields)))
    try:
        return [int(field, 10) for field in fields]
    except ValueError:
        _fail(path, number, "field is not a decimal integer: %r" % text.strip())


def _check_range(path, number, name, value, low, high):
    if not low <= value <= high:
        _fail(path, number, "%s %d outside %d..%d" % (name, value, low, high))


def _lines(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    if lines and lines[-1] == "":
        lines.pop()
    return lines


def write_sector(path, sector):
    count = len(sector)
    if count % 2:
        raise ValueError("a sector holds an even number of bits, not %d" % count)
    if not 0 <= int(sector.tag) < TAG_LIMIT:
        raise ValueError("tag %s does not fit 4 bits" % sector.tag)
    columns = np.stack([sector.samples, sector.priors, sector.erased.astype(np.int64),
                        sector.bits.astype(np.int64)], axis=1).reshape(count // 2, 2, 4)
    with open(path, "w") as handle:
        handle.write("sector bits=%d tag=%d training=%d\n" % (count, int(sector.tag), int(bool(sector.training))))
        for beat in columns:
            handle.write("%d %d %d %d %d %d %d %d\n" % (beat[0, 0], beat[1, 0], beat[0, 1], beat[1, 1],
                                                     beat[0, 2], beat[1, 2], beat[0, 3], beat[1, 3]))


def read_sector(path):
    lines = _lines(path)
    if not lines:
        _fail(path, 1, "empty file")

    # Parse the header
    words = lines[0].split()
    if len(words) != 4 or words[0] != "sector":
        _fail(path, 1, "header must be 'sector bits=N tag=T training=0|1'")
    header = {}
    for word, key in zip(words[1:], ("bits", "tag", "training")):
        name, _, value = word.partition("=")
        if name != key or not value.isdigit():
            _fail(path, 1, "expected %s=<decimal>, found %r" % (key, word))
        header[key] = int(value)
    count = header["bits"]
    if count <= 0 or count % 2:
        _fail(path, 1, "bits=%d must be positive and even" % count)
    _check_range(path, 1, "tag", header["tag"], 0, TAG_LIMIT - 1)
    _check_range(path, 1, "training", header["training"], 0, 1)
    if len(lines) - 1 != count // 2:
        _fail(path, len(lines), "expected %d beats, found %d" % (count // 2, len(lines) - 1))

    # Parse the beats
    table = np.zeros((count // 2, 8), dtype=np.int64)
    for beat, text in enumerate(lines[1:]):
        number = beat + 2
        values = _integers(path, number, text, 8)
        for slot in range(2):
            _check_range(path, number, "sample", values[slot], SAMPLE_MIN, SAMPLE_MAX)
            _check_range(path, number, "a-priori LLR", values[2 + slot], PRIOR_MIN, PRIOR_MAX)
            _check_range(path, number, "erasure flag", values[4 + slot], 0, 1)
            _check_range(path, number, "known bit", values[6 + slot], 0, 1)
        table[beat] = values
    return Sector(bits=table[:, 6:8].reshape(-1).astype(np.uint8),
                  samples=table[:, 0:2].reshape(-1),
                  priors=table[:, 2:4].reshape(-1),
                  erased=table[:, 4:6].reshape(-1).astype(bool),
                  tag=header["tag"], training=bool(header["training"]))


def write_coefficients(path, coefficients):
    coefficients.validate()
    with open(path, "w") as handle:
        for pattern in range(PATTERNS):
            m0, m1, m2 = coefficients.means[pattern]
            t1, t2 = coefficients.taps[pattern]
            handle.write("%d %d %d %d %d %d %d\n" % (pattern, m0, m1, m2, t1, t2, coefficients.variances[pattern]))


def read_coefficients(path):
    lines = _lines(path)
    if len(lines) != PATTERNS:
        _fail(path, max(len(lines), 1), "expected %d lines, found %d" % (PATTERNS, len(lines)))
    means = np.zeros((PATTERNS, 3), dtype=np.int64)
    taps = np.zeros((PATTERNS, 2), dtype=np.int64)
    variances = np.zeros(PATTERNS, dtype=np.int64)
    mean_limit = 1 << (MEAN_BITS - 1)
    tap_limit = 1 << (TAP_BITS - 1)
    for index, text in enumerate(lines):
        number = index + 1
        pattern, m0, m1, m2, t1, t2, variance = _integers(path, number, text, 7)
        if pattern != index:
            _fail(path, number, "pattern %d out of order, expected %d" % (pattern, index))
        for name, value in (("m0", m0), ("m1", m1), ("m2", m2)):
            _check_range(path, number, name, value, -mean_limit, mean_limit - 1)
        for name, value in (("t1", t1), ("t2", t2)):
            _check_range(path, number, name, value, -tap_limit, tap_limit - 1)
        _check_range(path, number, "V", variance, 0, (1 << VARIANCE_BITS) - 1)
        means[index] = (m0, m1, m2)
        taps[index] = (t1, t2)
        variances[index] = variance
    return Coefficients(means=means, taps=taps, variances=variances).validate()


def _read_pairs(path, low, high, name):
    lines = _lines(path)
    values = np.zeros((len(lines), 2), dtype=np.int64)
    for index, text in enumerate(lines):
        pair = _integers(path, index + 1, text, 2)
        for value in pair:
            if low is not None:
                _check_range(path, index + 1, name, value, low, high)
        values[index] = pair
    return values.reshape(-1)


def read_llr_dump(path):
    """Extrinsic LLRs, two per output beat, in bit order."""
    return _read_pairs(path, -(LLR_LIMIT + 1), LLR_LIMIT, "LLR")


def read_app_dump(path):
    """APP LLRs in cost units, two per output beat, in bit order."""
    return _read_pairs(path, None, None, "APP")
