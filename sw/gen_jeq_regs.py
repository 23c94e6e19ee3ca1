#!/usr/bin/env python3
"""Write the equalizer's C register header from the register table of its interface specification."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SPEC = ROOT / "doc" / "jeq" / "interface.rst"
HEADER = ROOT / "sw" / "include" / "bhr_jeq_regs.h"
PREFIX = "BHR_JEQ"
ACCESSES = ("RO", "RW", "WO", "RW1C")


def fail(message):
    sys.exit(f"gen_jeq_regs: {message}")


def section_text(text, title):
    """The body of the section with this title, up to the next title of the same level."""
    lines = text.splitlines()
    for number, line in enumerate(lines[:-1]):
        underline = lines[number + 1]
        if line.strip() == title and underline and set(underline) <= set("-=~^") \
                and len(underline) >= len(title):
            level = underline[0]
            body = []
            for index in range(number + 2, len(lines)):
                following = lines[index + 1] if index + 1 < len(lines) else ""
                if following and set(following) == {level} and len(following) >= len(lines[index]) \
                        and lines[index].strip():
                    break
                body.append(lines[index])
            return "\n".join(body)
    fail(f"no section {title!r} in {SPEC}")


def list_tables(body):
    """Rows of every list-table in a section, each row a list of cell strings."""
    tables = []
    rows = None
    for line in body.splitlines():
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        match = re.match(r"^   \* - (.*)$", line)
        if match:
            rows.append([match.group(1).strip()])
            continue
        match = re.match(r"^     - ?(.*)$", line)
        if match and rows:
            rows[-1].append(match.group(1).strip())
            continue
        if line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
    return tables


def plain(cell):
    return cell.replace("``", "").strip()


def parse_number(text):
    return int(text.replace("_", ""), 16) if text.lower().startswith("0x") else int(text)


def parse_offset(cell):
    """Base and stride of the index, from text such as 0x100 + 4i."""
    terms = [term.strip() for term in plain(cell).split("+")]
    base = parse_number(terms[0])
    if len(terms) == 1:
        return base, None
    match = re.fullmatch(r"(0x[0-9A-Fa-f_]+|\d+) ?([a-z])", terms[1]) if len(terms) == 2 else None
    if not match:
        fail(f"offset {cell!r} not understood")
    return base, (match.group(2), parse_number(match.group(1)))


def parse_name(cell):
    """Register name and its index letter, for example TAP and i from TAP[i]."""
    match = re.fullmatch(r"``([A-Z0-9_]+)(?:\[([a-z])\])?``", cell.strip())
    if not match:
        fail(f"register name {cell!r} not understood")
    return match.group(1), match.group(2)


def parse_fields(name, cell):
    """Fields as (name, low bit, width), from text such as [7:0] ``G0``."""
    fields = []
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]\s*(``([A-Z0-9_]+)``)?", cell):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        field = match.group(4) or "VALUE"
        if high < low or high > 31:
            fail(f"{name}: field [{high}:{low}] out of the word")
        fields.append((field, low, high - low + 1))
    names = [field[0] for field in fields]
    if len(set(names)) != len(names):
        fail(f"{name}: a field is named twice, or more than one field has no name")
    used = 0
    for field, low, width in fields:
        mask = ((1 << width) - 1) << low
        if used & mask:
            fail(f"{name}: field {field} overlaps another")
        used |= mask
    return fields


def parse_count(name, letter, cell):
    """Number of indexed registers, from text such as i = 0 to 19."""
    match = re.search(rf"\b{letter} = 0 to (\d+)", plain(cell))
    if not match:
        fail(f"{name}: no range of {letter} in {cell!r}")
    return int(match.group(1)) + 1


def read_registers(text):
    tables = list_tables(section_text(text, "Registers"))
    if not tables:
        fail("no register table")
    header, *rows = tables[0]
    if [plain(cell) for cell in header[:5]] != ["Offset", "Name", "Access", "Reset", "Fields"]:
        fail(f"unexpected register table columns {header}")
    registers = []
    for row in rows:
        if len(row) != len(header):
            fail(f"row {row} has {len(row)} cells, not {len(header)}")
        name, letter = parse_name(row[1])
        base, stride = parse_offset(row[0])
        if (stride is None) != (letter is None) or (stride and stride[0] != letter):
            fail(f"{name}: offset {row[0]!r} does not match the index of the name")
        access = row[2].strip()
        if access not in ACCESSES:
            fail(f"{name}: access {access!r} not understood")
        reset_text = plain(row[3])
        if re.fullmatch(r"0x[0-9A-Fa-f_]+|\d+", reset_text):
            reset = parse_number(reset_text)
        elif reset_text.startswith("see "):
            reset = None
        else:
            fail(f"{name}: reset {row[3]!r} not understood")
        fields = parse_fields(name, row[4])
        if reset is not None and fields:
            allowed = 0
            for _, low, width in fields:
                allowed |= ((1 << width) - 1) << low
            if reset & ~allowed:
                fail(f"{name}: reset value 0x{reset:08X} sets bits outside its fields")
        count = parse_count(name, letter, row[4]) if letter else None
        registers.append({"name": name, "base": base, "stride": stride, "count": count,
                          "access": access, "reset": reset, "fields": fields})
    offsets = []
    for register in registers:
        step = register["stride"][1] if register["stride"] else 0
        offsets += [register["base"] + step * index for index in range(register["count"] or 1)]
    if len(set(offsets)) != len(offsets) or any(offset % 4 for offset in offsets):
        fail("two registers share a word, or an offset is not a word address")
    return registers


def hex32(value):
    return f"0x{value:08X}u"


def write_header(registers):
    out = []
    add = out.append
    add("/* bihamr-DDNP equalizer register map */")
    add("/*")
    add(" * Generated by sw/gen_jeq_regs.py from the register table of the Equalizer interface")
    add(" * specification, section Registers. Do not edit: change the specification and run the")
    add(" * script again.")
    add(" */")
    add("")
    add("#ifndef BHR_JEQ_REGS_H")
    add("#define BHR_JEQ_REGS_H")
    add("")
    add("/* Access types */")
    for code, access in enumerate(ACCESSES):
        add(f"#define {PREFIX}_ACCESS_{access} {code}u")
    for register in registers:
        name = f"{PREFIX}_{register['name']}"
        add("")
        add(f"/* {register['name']} */")
        if register["stride"]:
            letter, stride = register["stride"]
            add(f"#define {name}_OFFSET({letter}) (0x{register['base']:04X}u + 0x{stride:X}u * "
                f"({letter}))")
            add(f"#define {name}_NUM_{letter.upper()} {register['count']}u")
        else:
            add(f"#define {name}_OFFSET 0x{register['base']:04X}u")
        add(f"#define {name}_ACCESS {PREFIX}_ACCESS_{register['access']}")
        if register["reset"] is not None:
            add(f"#define {name}_RESET {hex32(register['reset'])}")
        for field, low, width in register["fields"]:
            add(f"#define {name}_{field}_SHIFT {low}u")
            add(f"#define {name}_{field}_WIDTH {width}u")
            add(f"#define {name}_{field}_MASK {hex32(((1 << width) - 1) << low)}")
    add("")
    add("/* Tables for table-driven code: X(name, offset, access, has reset, reset) over the")
    add("   registers without an index, and X(register, field, shift, width) */")
    add(f"#define {PREFIX}_REGISTERS(X) \\")
    for register in registers:
        if register["stride"]:
            continue
        reset = register["reset"]
        add(f"  X({register['name']}, 0x{register['base']:04X}u, "
            f"{PREFIX}_ACCESS_{register['access']}, {0 if reset is None else 1}, "
            f"{hex32(reset or 0)}) \\")
    add("")
    add(f"#define {PREFIX}_FIELDS(X) \\")
    for register in registers:
        for field, low, width in register["fields"]:
            add(f"  X({register['name']}, {field}, {low}u, {width}u) \\")
    add("")
    add("#endif")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="fail when the committed header differs from the specification")
    args = parser.parse_args()
    registers = read_registers(SPEC.read_text())
    header = write_header(registers)
    print(f"gen_jeq_regs: {len(registers)} register rows, "
          f"{sum(len(register['fields']) for register in registers)} fields")
    if args.check:
        if not HEADER.is_file() or HEADER.read_text() != header:
            fail(f"{HEADER.relative_to(ROOT)} is out of date, run sw/gen_jeq_regs.py")
        print(f"gen_jeq_regs: {HEADER.relative_to(ROOT)} is up to date")
        return
    HEADER.parent.mkdir(parents=True, exist_ok=True)
    HEADER.write_text(header)
    print(f"gen_jeq_regs: wrote {HEADER.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
