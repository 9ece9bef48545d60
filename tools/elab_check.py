#!/usr/bin/env python3
"""Compare the warnings of gatesyn lint logs with the list of expected warnings.

Usage: elab_check.py LIST LOG.. [--gate-model LOG]
Every log must give exactly the listed warnings, matched by code, file and signal (line numbers
are ignored). The log of --gate-model, a read with the clock gate model instead of the black box,
must give none of the warnings listed with reason gate.
"""

import re
import sys

WARNING = re.compile(r"^Warning: \[(\S+)\] ([^:\s]+):\d+: (.*)$")


def signal_of(code, message):
    if code == "SV-258":
        return message.split()[0]
    match = re.search(r"read of (\S+)", message)
    if code == "SV-276" and match:
        return match.group(1)
    return message


def read_list(path):
    expected = {}
    for raw in open(path, encoding="utf-8"):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 5 or not fields[4]:
            sys.exit(f"[elab] {path}: a line needs code, file, signal, reason and text: {line}")
        expected[tuple(fields[:3])] = fields[3]
    return expected


def read_log(path):
    found = []
    for line in open(path, encoding="utf-8"):
        match = WARNING.match(line.rstrip("\n"))
        if match:
            code, file, message = match.groups()
            found.append((code, file, signal_of(code, message)))
    return found


def main():
    arguments = sys.argv[1:]
    gate_log = None
    if "--gate-model" in arguments:
        index = arguments.index("--gate-model")
        gate_log = arguments[index + 1]
        del arguments[index:index + 2]
    if len(arguments) < 2:
        sys.exit(__doc__)
    expected = read_list(arguments[0])
    failed = False
    for log in arguments[1:]:
        found = read_log(log)
        new = sorted(set(found) - set(expected))
        gone = sorted(set(expected) - set(found))
        for key in new:
            print(f"[elab] {log}: warning not in the list: {' '.join(key)}")
        for key in gone:
            print(f"[elab] {log}: listed warning no longer given: {' '.join(key)}")
        print(f"[elab] {log}: {len(found)} warnings, {len(new)} new, {len(gone)} listed and gone")
        failed |= bool(new or gone)
    if gate_log:
        kept = sorted(key for key in set(read_log(gate_log)) if expected.get(key) == "gate")
        for key in kept:
            print(f"[elab] {gate_log}: also given with the clock gate model: {' '.join(key)}")
        print(f"[elab] {gate_log}: {len(kept)} of the gate warnings remain with the gate model")
        failed |= bool(kept)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
