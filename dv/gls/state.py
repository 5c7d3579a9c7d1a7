#!/usr/bin/env python3
"""Write the scan_state task of the gate-level harness for one netlist."""

import argparse
import re
import sys

SEQUENTIAL = re.compile(r"^(DFF|SDF|DHL|DLL|ICG|TIEHI)\w*_ASAP7_75t_R$")
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(\s*$")
PIN = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")


def read_cells(path):
    cells = []
    cell_type = None
    name = None
    text = []
    with open(path) as netlist:
        for line in netlist:
            if cell_type is None:
                match = INSTANCE.match(line)
                if match and SEQUENTIAL.match(match.group(1)):
                    cell_type, name, text = match.group(1), match.group(2), []
                continue
            text.append(line)
            if line.strip().endswith(");"):
                pins = dict(PIN.findall(" ".join(text)))
                cells.append((cell_type, name, pins))
                cell_type = None
    return cells


def group_of(name):
    plain = name.lstrip("\\")
    plain = re.sub(r"\$_.*$", "", plain)
    return re.sub(r"\[\d+\]", "", plain)


def tied_high(net, high_nets):
    return net in ("1'h1", "1'b1") or net in high_nets


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()

    cells = read_cells(args.netlist)
    high_nets = {pins["H"] for cell_type, name, pins in cells if cell_type.startswith("TIEHI")}
    cells = [cell for cell in cells if not cell[0].startswith("TIEHI")]
    if not cells:
        sys.exit(f"state.py: no sequential cells found in {args.netlist}")

    lines = [
        "// written by dv/gls/state.py from the netlist",
        "task automatic scan_state(input string when, input bit before_reset);",
        "  integer file;",
        "  integer reset_unknown;",
        "  integer plain_unknown;",
        "  begin",
        "    reset_unknown = 0;",
        "    plain_unknown = 0;",
        "    file = $fopen({state_prefix, when, \".txt\"}, \"w\");",
    ]
    counts = {"reset": 0, "plain": 0, "gate": 0}
    for cell_type, name, pins in cells:
        path = f"u_dut.{name} " if name.startswith("\\") else f"u_dut.{name}"
        if cell_type.startswith("ICG"):
            kind, signal = "gate", "int_fwire_IQ"
        elif "RESETN" in pins or "SETN" in pins:
            resettable = not (tied_high(pins.get("RESETN", "1'h1"), high_nets) and
                              tied_high(pins.get("SETN", "1'h1"), high_nets))
            kind = "reset" if resettable else "plain"
            signal = "QN"
        else:
            kind = "plain"
            signal = "QN" if "QN" in pins else "Q"
        counts[kind] += 1
        counter = "reset_unknown" if kind in ("reset", "gate") else "plain_unknown"
        label = f"{kind} {group_of(name)} {name.lstrip(chr(92))}"
        lines.append(
            f"    if ({path}.{signal} === 1'bx) begin {counter} = {counter} + 1; "
            f"$fdisplay(file, \"%0s\", \"{label}\"); end"
        )
    lines += [
        "    $fclose(file);",
        f"    $display(\"gls: %0s, %0d of {counts['reset'] + counts['gate']} reset flops and clock-gate latches"
        f" unknown, %0d of {counts['plain']} flops without reset unknown\", when, reset_unknown, plain_unknown);",
        "    if (before_reset && reset_unknown == 0) fail(\"the scan finds no unknown reset flop before the reset\");",
        "    if (!before_reset && reset_unknown != 0)",
        "      fail($sformatf(\"%0d reset flop(s) or clock-gate latch(es) unknown, %0s\", reset_unknown, when));",
        "  end",
        "endtask",
    ]
    with open(args.output, "w") as output:
        output.write("\n".join(lines) + "\n")
    print(f"state.py: {counts['reset']} reset flops, {counts['plain']} flops without reset, "
          f"{counts['gate']} clock gates")


if __name__ == "__main__":
    main()
