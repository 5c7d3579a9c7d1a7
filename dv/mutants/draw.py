#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing and add them to mutants.tsv.

Lines are drawn once with shuf from the units' RTL files in two classes:
control lines are if, else-if and case conditions inside always_ff and
always_comb blocks, and datapath lines are continuous assign statements.
Half of the draw comes from each class. Only lines that at least one
operator applies to are candidates. Assertion, declaration and reset
lines never are. Of the operators in OPERATORS that apply to a line, in
list order, row n takes number n modulo their count, and it changes the
first match only. Rows already in the table are kept and their lines are
not drawn again, so a later draw only adds rows.

A draw can be held to line ranges, given one by one (--region
FILE:FIRST-LAST) or as a named set from REGIONS (--regions NAME). Inside a
range, assignments in always blocks outside reset branches also count as
datapath lines, so that next-state logic written procedurally can be drawn,
and the further lines of a condition or assignment take its class. When the
ranges hold fewer control lines than half the count, every one of them is
drawn and datapath lines make up the rest. A range can name the test for
its rows (FILE:FIRST-LAST=TEST), which takes precedence over --test.
"""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
UNITS = ("pipe", "tag", "data", "miss", "snoop", "txc", "sig", "regs")
COLUMNS = ("id", "file", "line", "old", "new", "operator", "test", "waiver")
HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault in the RTL that the named\n"
    "# test must catch when run.sh applies it to a copy of the tree. The table is\n"
    "# written by draw.py before any run, and rows are only ever added. A row is\n"
    "# removed only when it does not build or its line is gone. The waiver column\n"
    "# holds the reason for a survivor that is accepted, at most two in all.\n"
)
RANDOM_SEED = b"adularia-htm mutants"


def replace_condition(line, value):
    match = re.search(r"\bif\s*\(", line)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(line)):
        if line[index] == "(":
            depth += 1
        elif line[index] == ")":
            depth -= 1
            if depth == 0:
                if line[match.end():index].strip() in ("1'b0", "1'b1"):
                    return None
                return line[:match.end()] + value + line[index:]
    return None


def substitute(pattern, replacement):
    def apply(line):
        new, count = re.subn(pattern, replacement, line, count=1)
        return new if count else None
    return apply


# line ranges by name, with the line numbers of the tree they were drawn from
REGIONS = {
    "tx": (
        # r and w clear, fill and set
        "rtl/adl_tag.sv:291-301",
        # r bit of a fill install
        "rtl/adl_miss_fill.sv:419-420",
        # gang clear and gang invalidate
        "rtl/adl_txc.sv:289-290",
        # signature insert, probe and clear
        "rtl/adl_sig.sv:46-67",
        "rtl/adl_miss_fill.sv:345-346",
        "rtl/adl_snoop.sv:253-253",
        # commit masking of the snoop outcome
        "rtl/adl_snoop.sv:264-269",
        "rtl/adl_snoop.sv:276-276",
        "rtl/adl_snoop.sv:288-288",
        # capacity and error aborts
        "rtl/adl_miss_fill.sv:371-371",
        "rtl/adl_miss_fill.sv:422-426",
        "rtl/adl_miss_fill.sv:501-520",
        "rtl/adl_txc.sv:113-113",
    ),
    "timing": (
        # d1 state read of the drain
        "rtl/adl_pipe_drain.sv:176-177",
        # c1 state read and the tag line flop of the load pipe
        "rtl/adl_pipe_load.sv:184-184",
        "rtl/adl_pipe_load.sv:215-226",
        # registered busy ways and busy flag of the snoop
        "rtl/adl_snoop.sv:439-459",
        # set unchanged gating and fill buffer state reads
        "rtl/adl_miss_fill.sv:222-236",
        "rtl/adl_miss_fill.sv:266-266",
        "rtl/adl_miss_fill.sv:337-337",
        "rtl/adl_miss_fill.sv:341-341",
        "rtl/adl_miss_fill.sv:438-438",
        "rtl/adl_miss_fill.sv:528-528",
        # registered signature probe
        "rtl/adl_sig.sv:55-73",
    ),
}

# fixed operator list, in order
OPERATORS = (
    ("eq_to_ne", substitute(r" == ", " != ")),
    ("ne_to_eq", substitute(r" != ", " == ")),
    ("land_to_lor", substitute(r" && ", " || ")),
    ("lor_to_land", substitute(r" \|\| ", " && ")),
    ("and_to_or", substitute(r" & ", " | ")),
    ("or_to_and", substitute(r" \| ", " & ")),
    ("xor_to_or", substitute(r" \^ ", " | ")),
    ("drop_not", substitute(r"(?<![!=<>])[!~](?=[\w(])", "")),
    ("zero_to_one", substitute(r"1'b0", "1'b1")),
    ("one_to_zero", substitute(r"1'b1", "1'b0")),
    ("plus_to_minus", substitute(r" \+ ", " - ")),
    ("minus_to_plus", substitute(r" - ", " + ")),
    ("condition_true", lambda line: replace_condition(line, "1'b1")),
    ("condition_false", lambda line: replace_condition(line, "1'b0")),
)

# reset branches are left out because every test catches them
SKIP = re.compile(r"^\s*(//|`)|\b(assert|assume|cover|property|sequence|\$error|\$fatal|"
                  r"\$display|localparam|parameter|typedef|input|output|logic|initial)\b|##|\|->|\|=>")


PROCEDURAL = re.compile(r"^\s*[\w\[\]\.]+\s*<?=\s*[^=]")


def candidates(path, relative, extended=False):
    """Yield (class, line number, text) for the lines of one file."""
    depth = 0
    inside = False
    reset_level = None
    continued = None
    balance = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0]
        if re.search(r"\balways_(ff|comb)\b", code):
            inside = True
            depth = 0
            reset_level = None
        opened = len(re.findall(r"\b(begin|case[zx]?)\b", code))
        closed = len(re.findall(r"\b(end|endcase)\b", code))
        if reset_level is not None and re.match(r"\s*end\b", code) and depth == reset_level:
            reset_level = None
        kind = None
        starts = None
        if SKIP.search(text) or "\t" in text:
            kind = None
        elif extended and continued:
            kind = continued
        elif inside and re.search(r"\b(if|case[zx]?)\s*\(", code) and "rst_n" not in code:
            kind = starts = "control"
        elif not inside and re.match(r"\s*assign\b", code):
            kind = starts = "datapath"
        elif extended and inside and reset_level is None and PROCEDURAL.match(code):
            kind = starts = "datapath"
        if kind and any(apply(text) for _, apply in OPERATORS):
            yield kind, number, text

        # a condition or assignment that goes on to the next line
        if starts or continued:
            balance = (balance if continued else 0) + code.count("(") - code.count(")")
            if (continued or starts) == "control":
                continued = "control" if balance > 0 else None
            else:
                continued = None if code.rstrip().endswith(";") else "datapath"
        if inside and "rst_n" in code and re.search(r"\bif\s*\(", code):
            reset_level = depth + opened
        if inside:
            depth += opened - closed
            if depth <= 0 and (opened or closed or code.strip().endswith(";")):
                inside = depth > 0


def shuffle(lines, count):
    """Draw count lines with shuf from a fixed byte stream."""
    with tempfile.NamedTemporaryFile() as source:
        block = b""
        for counter in range(1 << 15):
            block = hashlib.sha256(RANDOM_SEED + counter.to_bytes(4, "big")).digest()
            source.write(block)
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(lines) + "\n", capture_output=True, text=True,
                                check=True)
    return result.stdout.splitlines()


def read_table(table):
    rows = []
    if table.exists():
        for text in table.read_text().splitlines():
            if text.startswith("#") or not text.strip() or text.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def current_line(row):
    """Line of a row in the tree now, found as run.sh finds it, or 0 when gone."""
    path = ROOT / row["file"]
    lines = path.read_text().splitlines() if path.exists() else []
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    return matches[0] if len(matches) == 1 else 0


def parse_region(text):
    match = re.fullmatch(r"(rtl/[\w.]+\.sv):(\d+)-(\d+)(?:=(\w+))?", text)
    if not match or int(match[2]) > int(match[3]):
        raise argparse.ArgumentTypeError(f"not FILE:FIRST-LAST[=TEST]: {text}")
    return match[1], int(match[2]), int(match[3]), match[4]


def unit_of(relative):
    match = re.match(r"rtl/adl_([a-z0-9]+)", relative)
    return match[1] if match else None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", type=Path, default=TABLE, help="table to add rows to")
    parser.add_argument("--count", type=int, default=30, help="rows to add (half control)")
    parser.add_argument("--units", nargs="+", default=list(UNITS), help="units to draw from")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="test that must catch faults in UNIT (UNIT may be 'default')")
    parser.add_argument("--region", action="append", default=[], type=parse_region,
                        metavar="FILE:FIRST-LAST[=TEST]",
                        help="draw only from these line ranges, with an optional test")
    parser.add_argument("--regions", choices=sorted(REGIONS), action="append", default=[],
                        help="draw only from a named set of line ranges")
    args = parser.parse_args()
    for name in args.regions:
        args.region += [parse_region(text) for text in REGIONS[name]]

    tests = dict(item.split("=", 1) for item in args.test)
    listed = []
    for entry in (ROOT / "rtl" / "adl_base.f").read_text().splitlines():
        entry = entry.split("//")[0].strip()
        if re.fullmatch(r"rtl/adl_[a-z0-9_]+\.sv", entry) and not entry.endswith("_pkg.sv") \
                and unit_of(entry) in args.units:
            listed.append(entry)
    if args.region:
        outside = sorted({region[0] for region in args.region} - set(listed))
        if outside:
            sys.exit(f"draw: region files not among the drawn units: {' '.join(outside)}")
        listed = [entry for entry in listed if any(region[0] == entry for region in args.region)]
    missing = [entry for entry in listed if not (ROOT / entry).exists()]
    if missing:
        sys.exit(f"draw: listed files missing: {' '.join(missing)}")
    if not listed:
        sys.exit("draw: no unit files to draw from")

    rows = read_table(args.table)
    taken = {(row["file"], current_line(row)) for row in rows}
    pools = {"control": [], "datapath": []}
    texts = {}
    region_tests = {}
    for relative in listed:
        ranges = [region for region in args.region if region[0] == relative]
        found = set()
        for kind, number, text in candidates(ROOT / relative, relative, extended=bool(ranges)):
            inside = [region for region in ranges if region[1] <= number <= region[2]]
            if ranges and not inside:
                continue
            found.update(inside)
            if (relative, number) in taken:
                continue
            key = f"{relative}:{number}"
            pools[kind].append(key)
            texts[key] = text
            if inside and inside[0][3]:
                region_tests[key] = inside[0][3]

        # a range left with no candidate at all has most likely moved with its file
        for region in ranges:
            if region not in found:
                sys.exit(f"draw: no candidate line in {region[0]}:{region[1]}-{region[2]}")

    # ranges can hold fewer control lines than half the count
    control = args.count // 2 + args.count % 2
    if args.region:
        control = min(control, len(pools["control"]))
    wanted = {"control": control, "datapath": args.count - control}
    drawn = []
    for kind, count in wanted.items():
        if len(pools[kind]) < count:
            sys.exit(f"draw: only {len(pools[kind])} {kind} lines for {count} rows")
        drawn += [(kind, key) for key in shuffle(sorted(pools[kind]), count)]

    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    added = []
    for kind, key in drawn:
        relative, number = key.rsplit(":", 1)
        text = texts[key]
        unit = unit_of(relative)
        test = region_tests.get(key) or tests.get(unit, tests.get("default"))
        if not test:
            sys.exit(f"draw: no test named for unit {unit} (use --test {unit}=NAME)")
        applicable = [(name, apply(text)) for name, apply in OPERATORS if apply(text)]
        name, new = applicable[(next_id - 1) % len(applicable)]
        added.append({"id": f"m{next_id:02d}", "file": relative, "line": number, "old": text,
                      "new": new, "operator": name, "test": test, "waiver": ""})
        next_id += 1

    with args.table.open("w") as table:
        table.write(HEADER)
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows + added:
            table.write("\t".join(row.get(column, "") for column in COLUMNS) + "\n")
    print(f"draw: added {len(added)} rows to {args.table}")


if __name__ == "__main__":
    main()
