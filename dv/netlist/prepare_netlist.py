#!/usr/bin/env python3
"""Give the modules of one unit netlist names that no other netlist or RTL file uses."""

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--top", required=True, help="top module of the netlist")
    parser.add_argument("--top-name", help="new name of the top module (kept when omitted)")
    args = parser.parse_args()

    with open(args.netlist) as netlist:
        text = netlist.read()

    # Name every submodule after the unit, so that two unit netlists can share a run
    defined = re.findall(r"^module\s+([\w$]+)", text, flags=re.MULTILINE)
    if args.top not in defined:
        print(f"[prepare] {args.netlist}: no module {args.top}", file=sys.stderr)
        return 1
    names = {name: f"{args.top}__{name}" for name in defined if name != args.top}
    if args.top_name:
        names[args.top] = args.top_name

    # Rename definitions and instantiations, which both start a line with the name
    pattern = re.compile(r"^(\s*(?:module\s+)?)(" + "|".join(map(re.escape, names)) + r")\b",
                         flags=re.MULTILINE)
    text = pattern.sub(lambda match: match.group(1) + names[match.group(2)], text) if names else text

    with open(args.output, "w") as output:
        output.write(text)
    print(f"[prepare] {args.top}: {len(defined)} modules, {len(names)} renamed, in {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
