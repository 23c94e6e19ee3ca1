#!/usr/bin/env python3
"""Write the C register header from the register table of the interface specification."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "include" / "bhr_ddnp_regs.h"
PREFIX = "BHR_DDNP"
ACCESSES = ("RO", "RW", "WO", "W1C")
# Index names of the per-pattern rows and the bank windows
INDEX_RANGES = {"p": 32, "f": 9}


def fail(message):
    sys.exit(f"gen_regs: {message}")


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
    """Base, strides by index name, from text such as 0x1000 + 0x40 p + 4 f."""
    terms = [term.strip() for term in plain(cell).split("+")]
    base = parse_number(terms[0])
    strides = []
    for term in terms[1:]:
        match = re.fullmatch(r"(0x[0-9A-Fa-f_]+|\d+) ([a-z])", term)
        if not match or match.group(2) not in INDEX_RANGES:
            fail(f"offset term {term!r} not understood")
        strides.append((match.group(2), parse_number(match.group(1))))
    return base, strides


def parse_name(cell):
    """Register name without its index, for example SHADOW from SHADOW[p].f."""
    match = re.fullmatch(r"``([A-Z0-9_]+)(\[[a-z]\])?(\.[a-z])?``", cell.strip())
    if not match:
        fail(f"register name {cell!r} not understood")
    return match.group(1)


def parse_fields(name, cell):
    """Fields as (name, low bit, width), from text such as [7:4] ``FORGET_K`` (...)."""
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


def read_registers(text):
    tables = list_tables(section_text(text, "Registers"))
    if not tables:
        fail("no register table")
    header, *rows = tables[0]
    if [plain(cell) for cell in header[:4]] != ["Offset", "Name", "Access", "Reset"]:
        fail(f"unexpected register table columns {header}")
    registers = []
    for row in rows:
        if len(row) != len(header):
            fail(f"row {row} has {len(row)} cells, not {len(header)}")
        name = parse_name(row[1])
        base, strides = parse_offset(row[0])
        access = row[2].strip()
        if access not in ACCESSES:
            fail(f"{name}: access {access!r} not understood")
        reset = parse_number(row[3].strip()) if row[3].strip() else None
        fields = parse_fields(name, row[4])
        if reset is not None and fields:
            allowed = 0
            for _, low, width in fields:
                allowed |= ((1 << width) - 1) << low
            if reset & ~allowed:
                fail(f"{name}: reset value 0x{reset:08X} sets bits outside its fields")
        registers.append({"name": name, "base": base, "strides": strides, "access": access,
                          "reset": reset, "fields": fields})
    return registers


def read_bank_fields(text):
    tables = list_tables(section_text(text, "Coefficient bank"))
    fields = []
    for row in tables[0][1:]:
        names = re.findall(r"``([A-Z0-9_]+)``", row[0])
        indices = [int(index) for index in re.findall(r"\d+", row[1])]
        if len(names) != len(indices):
            fail(f"bank field row {row} not understood")
        fields.extend(zip(names, indices))
    return fields


def hex32(value):
    return f"0x{value:08X}u"


def write_header(registers, bank_fields):
    out = []
    add = out.append
    add("/* bihamr-DDNP register map */")
    add("/*")
    add(" * Generated by sw/gen_regs.py from the register table of the Interface specification,")
    add(" * section Registers. Do not edit: change the specification and run the script again.")
    add(" */")
    add("")
    add("#ifndef BHR_DDNP_REGS_H")
    add("#define BHR_DDNP_REGS_H")
    add("")
    add("/* Access types */")
    for code, access in enumerate(ACCESSES):
        add(f"#define {PREFIX}_ACCESS_{access} {code}u")
    add("")
    add("/* Bank entry fields, the f index of the windows */")
    for name, index in bank_fields:
        add(f"#define {PREFIX}_FIELD_{name} {index}u")
    add(f"#define {PREFIX}_FIELD_COUNT {len(bank_fields)}u")
    for register in registers:
        name = f"{PREFIX}_{register['name']}"
        add("")
        add(f"/* {register['name']} */")
        if register["strides"]:
            indices = [index for index, _ in register["strides"]]
            offset = f"0x{register['base']:04X}u" + "".join(
                f" + 0x{stride:X}u * ({index})" for index, stride in register["strides"])
            add(f"#define {name}_OFFSET({', '.join(indices)}) ({offset})")
            for index, _ in register["strides"]:
                add(f"#define {name}_NUM_{index.upper()} {INDEX_RANGES[index]}u")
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
    add("/* Tables for table-driven code: X(name, offset, access, has reset, reset) and")
    add("   X(register, field, shift, width) */")
    add(f"#define {PREFIX}_REGISTERS(X) \\")
    for register in registers:
        if register["strides"]:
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
    text = SPEC.read_text()
    registers = read_registers(text)
    header = write_header(registers, read_bank_fields(text))
    print(f"gen_regs: {len(registers)} register rows, "
          f"{sum(len(register['fields']) for register in registers)} fields")
    if args.check:
        if not HEADER.is_file() or HEADER.read_text() != header:
            fail(f"{HEADER.relative_to(ROOT)} is out of date, run sw/gen_regs.py")
        print(f"gen_regs: {HEADER.relative_to(ROOT)} is up to date")
        return
    HEADER.parent.mkdir(parents=True, exist_ok=True)
    HEADER.write_text(header)
    print(f"gen_regs: wrote {HEADER.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
