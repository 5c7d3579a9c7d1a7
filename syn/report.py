#!/usr/bin/env python3
"""Summarize timing reports written by syn/timing.tcl and fail on a missing section."""

import argparse
import json
import re
import sys
from pathlib import Path

COUNTS = ("cells", "macros", "flops", "latches")
CORNERS = ("WC", "BC")
SLACKS = ("setup_ws", "setup_tns", "hold_ws")


def parse(path):
    text = path.read_text()
    lines = text.splitlines()
    values = {}
    blocks = {}
    current = None
    for line in lines:
        match = re.fullmatch(r"(begin|end) (\w+) (\w+)", line)
        if match:
            current = (match[2], match[3]) if match[1] == "begin" else None
            if current:
                blocks[current] = []
            continue
        if current:
            blocks[current].append(line)
            continue
        fields = line.split()
        if len(fields) == 2 and fields[0] in ("io_inputs", "io_paths") and fields[1].isdigit():
            values[fields[0]] = int(fields[1])
        elif len(fields) == 2 and fields[0] in COUNTS + ("stage",):
            values[fields[0]] = fields[1]
        elif len(fields) == 2 and fields[0] == "routed":
            values["routed"] = fields[1]
        elif len(fields) == 3 and fields[0] in SLACKS:
            values[(fields[0], fields[1])] = float(fields[2])
    problems = []
    if lines[-1:] != ["done"]:
        problems.append("report is cut short")
    for key in COUNTS + ("stage",):
        if key not in values:
            problems.append(f"no {key} count")
    if "io_inputs" not in values or "io_paths" not in values or ("io_paths", "all") not in blocks:
        problems.append("no input-to-output path section")
    elif values["io_inputs"] == 0:
        problems.append("the input-to-output check saw no input port")
    else:
        endpoints = [line.split()[1] for line in blocks[("io_paths", "all")]
                     if line.startswith("endpoint ")]
        if len(endpoints) != values["io_paths"]:
            problems.append("input-to-output path count does not match its endpoint list")
        if values["io_paths"] != 0:
            problems.append(f"{values['io_paths']} output(s) reached from an input port through "
                            f"logic alone: {', '.join(endpoints[:20])}")
    for corner in CORNERS:
        for key in SLACKS:
            if (key, corner) not in values:
                problems.append(f"no {key} for {corner}")
        path_lines = blocks.get(("setup_paths", corner), [])
        if not any("slack (" in line for line in path_lines):
            problems.append(f"no worst setup path for {corner}")
        if values.get("stage") == "final":
            if "routed" not in values:
                problems.append("no routing status")
            path_lines = blocks.get(("hold_paths", corner), [])
            if not any("slack (" in line for line in path_lines):
                problems.append(f"no worst hold path for {corner}")
    return values, blocks, problems


def route_drc_errors(log_dir):
    """Return the detailed router's DRC error count from the flow's metrics, or None."""
    path = log_dir / "5_2_route.json"
    if not path.exists():
        return None
    return json.loads(path.read_text()).get("detailedroute__route__drc_errors")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", nargs="+", type=Path,
                        help="timing reports, named build/syn/<build>/timing.rpt")
    parser.add_argument("--signoff", action="store_true",
                        help="also fail on negative slack, DRC errors or unrouted nets")
    parser.add_argument("--log-dir", type=Path, action="append", default=[],
                        help="flow log folder per report, for route metrics (with --signoff)")
    args = parser.parse_args()

    failed = False
    rows = []
    for index, path in enumerate(args.reports):
        name = path.parent.name
        if not path.exists():
            print(f"{name}: {path} is missing")
            failed = True
            continue
        values, blocks, problems = parse(path)
        for problem in problems:
            print(f"{name}: {problem} in {path}")
        if problems:
            failed = True
            continue
        row = [name, values["stage"]] + [values[key] for key in COUNTS]
        for corner in CORNERS:
            row += [f"{values[('setup_ws', corner)]:.1f}", f"{values[('setup_tns', corner)]:.1f}",
                    f"{values[('hold_ws', corner)]:.1f}"]
        rows.append(row)

        if args.signoff:
            for corner in CORNERS:
                for key in ("setup_ws", "hold_ws"):
                    if values[(key, corner)] < 0:
                        print(f"{name}: negative {key.split('_')[0]} slack at {corner}")
                        failed = True
            if values.get("routed") != "1":
                print(f"{name}: not every net is routed")
                failed = True
            drc = route_drc_errors(args.log_dir[index]) if index < len(args.log_dir) else None
            if drc is None:
                print(f"{name}: no router DRC count (5_2_route.json) in the flow logs")
                failed = True
            else:
                print(f"{name}: router DRC errors {drc}")
                failed |= drc != 0

        print(f"{name}: no path from an input port to an output port "
              f"({values['io_inputs']} input ports checked)")
        for corner in CORNERS:
            keys = [("setup_paths", corner)]
            if values["stage"] == "final":
                keys.append(("hold_paths", corner))
            for key in keys:
                print(f"\n{name} {key[0]} {corner}")
                print("\n".join(line for line in blocks[key] if line.strip()))

    header = ["build", "stage"] + list(COUNTS)
    for corner in CORNERS:
        header += [f"setup WNS {corner}", f"TNS {corner}", f"hold WNS {corner}"]
    if rows:
        widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
        print("\nslack in ps; hold before placement uses an ideal clock")
        for row in [header] + rows:
            print("  ".join(str(cell).rjust(width) for cell, width in zip(row, widths)))
    if failed:
        print("report check failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
