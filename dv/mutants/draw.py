#!/usr/bin/env python3
"""Draw mutant lines from RTL units and append them to the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status"]

# Leading words of lines that hold no logic
SKIP_WORDS = {
    "module", "endmodule", "input", "output", "inout", "logic", "wire", "reg", "bit", "int",
    "integer", "genvar", "localparam", "parameter", "typedef", "import", "package",
    "endpackage", "function", "endfunction", "task", "endtask", "begin", "end", "else",
    "endcase", "endgenerate", "generate", "for", "assert", "assume", "cover",
    "property", "endproperty", "sequence", "endsequence", "initial", "final",
    "always_ff", "always_comb", "always_latch", "always", "struct", "enum", "union",
}

# Words on the left-hand side that mark control logic
CONTROL_NAMES = re.compile(
    r"valid|ready|state|count|counter|cnt|sel|select|enable|_en\b|_en_|busy|full|empty|ptr|"
    r"pointer|done|start|stall|last|first|grant|req|ack|flag|mode|owner|dirty|tag|phase|"
    r"dir|index|idx|addr|pending|hold|clear|load|bank|sync|rst|reset",
    re.IGNORECASE,
)

OPERATORS = [
    "<<<=", ">>>=", "<<<", ">>>", "===", "!==", "==?", "!=?", "<<", ">>", "<=", ">=", "==",
    "!=", "&&", "||", "->", "~&", "~|", "~^", "^~", "++", "--", "+:", "-:", "::", "+=",
    "-=", "|=", "&=", "^=", "'{",
]
TOKEN = re.compile(
    r"(?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*)"
    r"|(?P<id>[A-Za-z_$][A-Za-z0-9_$]*)"
    r"|(?P<op>" + "|".join(re.escape(op) for op in OPERATORS) + r"|[^\sA-Za-z0-9_$])"
)
CONDITION = re.compile(r"((end )?else )?if \(")
COMPARISONS = {"==", "!=", "===", "!==", "<", "<=", ">", ">="}


class Token:
    def __init__(self, kind, text, start, end, depth, bracket):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end
        self.depth = depth
        self.bracket = bracket


def tokenize(code):
    """Split a line into tokens with their parenthesis and bracket depth."""
    tokens = []
    depth = 0
    bracket = 0
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        text = match.group()
        if text == ")":
            depth -= 1
        if text == "]":
            bracket -= 1
        tokens.append(Token(kind, text, match.start(), match.end(), depth, bracket))
        if text == "(":
            depth += 1
        if text == "[":
            bracket += 1
    return tokens


def is_operand(token):
    return token is not None and (token.kind in ("num", "id") or token.text in (")", "]", "}"))


def split_statement(tokens):
    """Return (region start index, kind) for the tokens a fault may touch."""
    first = tokens[0].text
    if CONDITION.match(" ".join(token.text for token in tokens)):
        return 0, "condition"
    if first == "assign":
        for index, token in enumerate(tokens):
            if token.text == "=" and token.depth == 0:
                return index + 1, "assignment"
        return None, None
    if first == "return":
        return 1, "assignment"
    for index, token in enumerate(tokens):
        if token.depth == 0 and token.bracket == 0 and token.text in ("=", "<="):
            return index + 1, "assignment"
    return 0, "expression"


def lhs_name(tokens, region):
    names = [t.text for t in tokens[: max(region - 1, 0)] if t.kind == "id" and t.text != "assign"]
    return names[0] if names else ""


def new_constant(text):
    """Add one to a literal, keeping its width and base, or return None."""
    match = re.fullmatch(r"(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)", text)
    if match:
        width, signed, base, digits = match.groups()
        radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix) + 1
        if value >= (1 << int(width)):
            return None
        digits = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[radix]
        return f"{width}'{signed}{base}{digits}"
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    return None


def mutate(code):
    """Apply the first operator of the fixed list that matches, or return None."""
    tokens = tokenize(code)
    if not tokens:
        return None
    region, kind = split_statement(tokens)
    if region is None:
        return None
    body = [t for t in tokens[region:] if t.bracket == 0]
    condition = None
    if kind == "condition":
        open_index = next(i for i, t in enumerate(tokens) if t.text == "(")
        close = next((t for t in tokens[open_index + 1 :] if t.text == ")" and t.depth == 0), None)
        if close is None:
            return None
        condition = (tokens[open_index], close)
        body = [t for t in body if condition[0].end <= t.start < close.start]

    def replace(token, text):
        return code[: token.start] + text + code[token.end :]

    def previous(token):
        index = tokens.index(token)
        return tokens[index - 1] if index > 0 else None

    simple = [
        ("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"), ("<", "<="), (">", ">="),
        ("&&", "||"), ("||", "&&"),
    ]
    for old, new in simple:
        for token in body:
            if token.text == old:
                return replace(token, new)
    for old in ("!", "~"):
        for token in body:
            if token.text == old:
                return replace(token, "")
    for old, new in (("+", "-"), ("-", "+"), ("&", "|"), ("|", "&")):
        for token in body:
            if token.text == old and (old in "&|" or is_operand(previous(token))):
                return replace(token, new)
    for old, new in (("1'b0", "1'b1"), ("1'b1", "1'b0"), ("'0", "'1"), ("'1", "'0")):
        for token in body:
            if token.text == old:
                return replace(token, new)
    for token in body:
        if token.kind == "num":
            value = new_constant(token.text)
            if value is not None:
                return replace(token, value)
    if condition:
        start, end = condition[0].end, condition[1].start
        return code[:start] + "!(" + code[start:end] + ")" + code[end:]
    if kind == "assignment":
        ends = [t for t in tokens[region:] if t.text == ";" and t.depth == 0]
        if ends and region < len(tokens) and tokens[region] is not ends[0]:
            start = tokens[region].start
            return code[:start] + "~(" + code[start : ends[0].start] + ")" + code[ends[0].start :]
    return None


def classify(code):
    tokens = tokenize(code)
    region, kind = split_statement(tokens)
    if kind == "condition" or tokens[0].text in ("case", "unique", "priority"):
        return "control"
    texts = {token.text for token in tokens[region or 0 :]}
    if texts & (COMPARISONS | {"&&", "||", "!", "?"}):
        return "control"
    if CONTROL_NAMES.search(lhs_name(tokens, region or 0)):
        return "control"
    return "datapath"


def candidates(path):
    """Yield (line number, stripped text) of the logic lines of one RTL file."""
    in_comment = False
    sim_only = 0
    open_parens = 0
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw
        if in_comment:
            if "*/" not in line:
                continue
            line = line.split("*/", 1)[1]
            in_comment = False
        line = re.sub(r"/\*.*?\*/", "", line)
        if "/*" in line:
            line, in_comment = line.split("/*", 1)[0], True
        code = line.split("//", 1)[0].strip()

        # Skip simulation-only code and assertion macros
        if re.match(r"`ifndef\s+SYNTHESIS\b", code) or (sim_only and code.startswith("`if")):
            sim_only += 1
            continue
        if sim_only:
            if code.startswith("`endif"):
                sim_only -= 1
            continue
        if open_parens > 0:
            open_parens += code.count("(") - code.count(")")
            continue
        if (code.startswith("`") or code.startswith("$")
                or re.match(r"(\w+\s*:\s*)?(assert|assume|cover)\b", code)):
            open_parens = code.count("(") - code.count(")")
            continue

        if not code or "\t" in raw or '"' in code:
            continue
        words = re.findall(r"[A-Za-z_]\w*", code)
        is_condition = re.match(r"((end\s+)?else\s+)?if\s*\(", code)
        if not words or (words[0] in SKIP_WORDS and not is_condition):
            continue
        if code.startswith(".") or re.fullmatch(r"[\w\[\]:]+\s*:\s*(begin)?", code):
            continue
        # Skip enum and parameter list items
        if re.match(r"\w+\s*=[^=]", code) and not code.endswith(";"):
            continue
        # Skip generate conditions, which the house style labels g_*
        if re.search(r"\bbegin\s*:\s*g_\w*$", code):
            continue
        if mutate(code) is None:
            continue
        yield number, code


def shuffled(keys, seed):
    """Shuffle the keys with shuf, seeded as the table's draw rule states."""
    if not keys:
        return []
    result = subprocess.run(
        ["bash", "-c", 'shuf --random-source=<(yes "$1")', "shuf", str(seed)],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def read_table(path):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"draw.py: {path} does not start with the header {' '.join(COLUMNS)}")
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_map(path):
    tests = {}
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.replace("->", " ").split()
        if len(fields) != 2:
            sys.exit(f"draw.py: cannot parse line of {path}: {line}")
        tests[fields[0]] = fields[1]
    return tests


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", help="RTL file stems, such as bhr_merge")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/table.tsv"))
    parser.add_argument("--map", type=Path, default=Path("dv/mutants/tests.map"))
    parser.add_argument("--rtl", type=Path, default=Path("rtl"))
    args = parser.parse_args()

    units = [unit for item in args.units for unit in item.replace(",", " ").split()]
    tests = read_map(args.map)
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}

    # Collect candidate lines per class
    pool = {"control": [], "datapath": []}
    for unit in units:
        if unit not in tests:
            sys.exit(f"draw.py: {args.map} names no test for {unit}")
        files = sorted(args.rtl.rglob(f"{unit}.sv"))
        if len(files) != 1:
            sys.exit(f"draw.py: expected one file {unit}.sv under {args.rtl}, found {len(files)}")
        for number, code in candidates(files[0]):
            if (str(files[0]), str(number)) not in taken:
                pool[classify(code)].append((unit, str(files[0]), number, code))
        print(f"{unit}: {files[0]}")
    print(f"candidates: {len(pool['control'])} control, {len(pool['datapath'])} datapath")

    # Draw half from each class, and fill from the other where one runs short
    wanted = {"control": (args.count + 1) // 2, "datapath": args.count // 2}
    for name, other in (("control", "datapath"), ("datapath", "control")):
        spare = len(pool[other]) - wanted[other]
        if len(pool[name]) < wanted[name] and spare > 0:
            moved = min(wanted[name] - len(pool[name]), spare)
            wanted[name] -= moved
            wanted[other] += moved
            print(f"warning: only {len(pool[name])} {name} lines, {moved} more drawn as {other}")
    drawn = []
    for name in ("control", "datapath"):
        entries = {f"{file}:{number}": (unit, file, number, code)
                   for unit, file, number, code in pool[name]}
        keys = shuffled(sorted(entries, key=lambda key: (key.split(":")[0],
                                                         int(key.split(":")[1]))), args.seed)
        drawn += [(name, entries[key]) for key in keys[: wanted[name]]]
    if len(drawn) < args.count:
        sys.exit(f"draw.py: only {len(drawn)} lines can be drawn, {args.count} asked")

    # Append rows, numbering on from the table
    numbers = [int(row["id"].lstrip("m")) for row in rows if row["id"].lstrip("m").isdigit()]
    next_id = max(numbers, default=0) + 1
    new_rows = []
    for name, (unit, file, number, code) in drawn:
        new_rows.append([f"m{next_id:03d}", unit, file, str(number), name, code, mutate(code),
                         tests[unit], "not run"])
        next_id += 1
    write_header = not args.table.exists()
    ends_open = not write_header and not args.table.read_text().endswith("\n")
    with args.table.open("a") as table:
        if write_header:
            table.write("\t".join(COLUMNS) + "\n")
        if ends_open:
            table.write("\n")
        for row in new_rows:
            table.write("\t".join(row) + "\n")
            print(f"{row[0]} {row[1]} {row[2]}:{row[3]} {row[4]}: {row[5]}  ->  {row[6]}")
    print(f"appended {len(new_rows)} rows to {args.table}")


if __name__ == "__main__":
    main()
