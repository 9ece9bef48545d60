#!/usr/bin/env python3
"""Simulation models for the black boxes of a synthesized netlist."""

import argparse
import re
import sys

# RTL modules that synthesis leaves as boxes, and the ports that give their sizes
BOXES = {
    "jr_ram_1r1w_sync": {"Width": "write_data_i", "Depth": "write_address_i"},
}


def count_bits(connection):
    """Count the bits of a port connection: a concatenation, a slice or one net."""
    connection = connection.strip()
    if connection.startswith("{"):
        return sum(count_bits(part) for part in split_top(connection[1:-1]))
    match = re.search(r"\[(\d+):(\d+)\]\s*$", connection)
    if match:
        return abs(int(match.group(1)) - int(match.group(2))) + 1
    match = re.match(r"(\d+)'[bhdo]", connection)
    if match:
        return int(match.group(1))
    return 1


def split_top(text):
    """Split a concatenation body at its top-level commas."""
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char in "{(":
            depth += 1
        elif char in "})":
            depth -= 1
        elif char == "," and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part for part in parts if part.strip()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()

    instance = re.compile(r"^\s*((" + "|".join(BOXES) + r")__[0-9A-Za-z_]+)\s+(\\\S+|\w+)\s*\(")
    port = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
    found = {}
    current = None

    # Scan the netlist for box instances and size each box from its connections
    with open(args.netlist) as netlist:
        for line in netlist:
            if current is None:
                match = instance.match(line)
                if match and match.group(1) not in found:
                    current = (match.group(1), match.group(2), {})
                continue
            match = port.match(line)
            if match:
                current[2][match.group(1)] = count_bits(match.group(2))
            if line.strip().startswith(");"):
                found[current[0]] = current
                current = None

    # Write one wrapper around the RTL model for each box
    with open(args.output, "w") as output:
        output.write("// Black box models\n\n")
        for name, base, widths in found.values():
            sizes = BOXES[base]
            width = widths[sizes["Width"]]
            depth = 1 << widths[sizes["Depth"]]
            output.write(f"module {name} (\n    input  logic clk_i,\n")
            output.write("    input  logic write_enable_i,\n")
            output.write(f"    input  logic [{widths['write_address_i'] - 1}:0] write_address_i,\n")
            output.write(f"    input  logic [{width - 1}:0] write_data_i,\n")
            output.write("    input  logic read_enable_i,\n")
            output.write(f"    input  logic [{widths['read_address_i'] - 1}:0] read_address_i,\n")
            output.write(f"    output logic [{width - 1}:0] read_data_o\n);\n\n")
            output.write(f"  {base} #(\n      .Width({width}),\n      .Depth({depth})\n  ) u_model (.*);\n\n")
            output.write("endmodule\n\n")
            print(f"[boxes] {name}: {base} #(Width {width}, Depth {depth})")
    if not found:
        print("[boxes] no black boxes in the netlist")
    return 0


if __name__ == "__main__":
    sys.exit(main())
