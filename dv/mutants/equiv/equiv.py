#!/usr/bin/env python3
"""Prove a mutant row equivalent to the unchanged RTL by k-induction on a miter.

Both copies of the module start from the same power-up state and one reset, see the same
inputs, and must give the same outputs. The registers of the two copies are exposed and
asserted equal as well (except those named with --exclude), which makes the property
inductive; --invariant adds SystemVerilog expressions over gold_<reg> and gate_<reg>.
--assume restricts the proof to states that the rest of the chip lets the module reach, and
the row's note must say why those are the only ones.
"""

import argparse
import csv
import json
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "../../.."))


def read_row(row_id):
    with open(os.path.join(ROOT, "dv/mutants/mutants.csv"), encoding="utf-8") as stream:
        rows = [line for line in stream if not line.startswith("#")]
    for row in csv.DictReader(rows):
        if row["id"] == row_id:
            return row
    sys.exit(f"no row {row_id}")


def mutate(path, row):
    lines = open(path, encoding="utf-8").read().split("\n")
    number = int(row["line"])
    old = row["old text"].strip()
    if lines[number - 1].strip() != old:
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
        assert len(matches) == 1, "line gone"
        number = matches[0]
    text = lines[number - 1]
    lines[number - 1] = text[: len(text) - len(text.lstrip())] + row["new text"].strip()
    open(path, "w", encoding="utf-8").write("\n".join(lines))


def plain(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name.lstrip("\\"))


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else "\\" + name + " "


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row")
    parser.add_argument("top")
    parser.add_argument("files", nargs="+")
    parser.add_argument("--engine", default="smtbmc bitwuzla")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--exclude", action="append", default=[])
    parser.add_argument("--invariant", action="append", default=[])
    parser.add_argument("--assume", action="append", default=[], help="constraint on reachable states")
    parser.add_argument("--expose", action="append", default=[], help="further wires to expose")
    parser.add_argument("--unchanged", action="store_true", help="miter the gold design with itself")
    arguments = parser.parse_args()
    row = read_row(arguments.row)
    work = os.path.join(ROOT, "build/mutants/equiv", arguments.row + ("-self" if arguments.unchanged else ""))
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        folder = os.path.join(work, side)
        os.makedirs(folder)
        names = []
        for name in arguments.files:
            target = os.path.join(folder, os.path.basename(name))
            shutil.copy(os.path.join(ROOT, name), target)
            if side == "gate" and name == row["file"] and not arguments.unchanged:
                mutate(target, row)
            names.append(target)
        assert row["file"] in arguments.files
        params = " ".join(f"-G {p}" for p in arguments.param)
        script = os.path.join(work, f"{side}.ys")
        with open(script, "w") as stream:
            stream.write(f"read_slang --no-implicit-memories {params} --top {arguments.top} {' '.join(names)}\n")
            stream.write(f"hierarchy -top {arguments.top}\nproc\nflatten\nmemory -nomap\nmemory_map\n")
            stream.write("opt_clean\nsetundef -zero -init\n")
            stream.write(f"rename {arguments.top} {side}\nwrite_rtlil {work}/{side}.il\n")
        print(f"[equiv] reading the {side} design", flush=True)
        subprocess.run(["yosys", "-q", "-l", os.path.join(work, f"{side}.log"), script], check=True,
                       stdout=subprocess.DEVNULL)

    # Expose the registers that both copies hold
    with open(os.path.join(work, "expose.ys"), "w") as stream:
        stream.write(f"read_rtlil {work}/gold.il\nread_rtlil {work}/gate.il\n")
        stream.write("expose -dff -shared gold gate\n")
        for name in arguments.expose:
            stream.write(f"expose -shared gold/w:{name} gate/w:{name}\n")
        stream.write(f"write_rtlil {work}/exposed.il\nwrite_json {work}/exposed.json\n")
    subprocess.run(["yosys", "-q", "-l", os.path.join(work, "expose.log"),
                    os.path.join(work, "expose.ys")], check=True, stdout=subprocess.DEVNULL)
    modules = json.load(open(os.path.join(work, "exposed.json")))["modules"]
    ports = modules["gold"]["ports"]
    assert ports.keys() == modules["gate"]["ports"].keys()
    inputs = [(n, len(p["bits"])) for n, p in ports.items() if p["direction"] == "input"]
    outputs = [(n, len(p["bits"])) for n, p in ports.items() if p["direction"] == "output"]
    resets = [n for n, _ in inputs if n.startswith("rst") and n.endswith("ni")]
    clocks = [n for n, _ in inputs if n.startswith("clk")]
    print(f"[equiv] {len(outputs) - len(arguments.exclude)} outputs and registers compared", flush=True)

    lines = ["module miter_top ("]
    lines.append(",\n".join(f"  input wire [{w-1}:0] {escaped(n)}" for n, w in inputs))
    lines.append(");")
    lines.append("  reg started = 1'b0;")
    lines.append(f"  always @(posedge {escaped(clocks[0])}) started <= 1'b1;")
    for side in ("gold", "gate"):
        for n, w in outputs:
            lines.append(f"  wire [{w-1}:0] {side}_{plain(n)};")
        connections = [f".{escaped(n)}({'started & ' + escaped(n) if n in resets else escaped(n)})"
                       for n, _ in inputs]
        connections += [f".{escaped(n)}({side}_{plain(n)})" for n, _ in outputs]
        lines.append(f"  {side} u_{side} (\n    " + ",\n    ".join(connections) + "\n  );")
    for n, _ in outputs:
        if n not in arguments.exclude:
            lines.append(f"  always @* if (started) assert (gold_{plain(n)} == gate_{plain(n)});")
    for expression in arguments.invariant:
        lines.append(f"  always @* if (started) assert ({expression});")
    for expression in arguments.assume:
        lines.append(f"  always @* if (started) assume ({expression});")
    lines.append("endmodule")
    open(os.path.join(work, "miter_top.sv"), "w").write("\n".join(lines) + "\n")

    with open(os.path.join(work, "miter.sby"), "w") as stream:
        stream.write(f"[options]\nmode prove\ndepth {arguments.depth}\n\n[engines]\n{arguments.engine}\n\n")
        stream.write("[script]\nread_rtlil exposed.il\nread -formal miter_top.sv\n")
        stream.write("prep -top miter_top\n\n[files]\n")
        stream.write(f"{work}/exposed.il\n{work}/miter_top.sv\n")
    print(f"[equiv] proving row {arguments.row} with {arguments.engine}, depth {arguments.depth}",
          flush=True)
    result = subprocess.run(["sby", "-f", "miter.sby"], cwd=work, capture_output=True, text=True)
    open(os.path.join(work, "sby.log"), "w").write(result.stdout + result.stderr)
    status = result.stdout.strip().splitlines()[-1] if result.stdout.strip() else "no output"
    print(f"[equiv] row {arguments.row}: {status}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
