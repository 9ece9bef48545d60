#!/usr/bin/env python3
"""Efficiency table from the logs of the table points."""

import re
import sys

DESIGN_PRODUCT = 500 * 95


def main():
    points_file, logs = sys.argv[1], sys.argv[2:]
    results = {}
    run_errors = 0
    for path in logs:
        with open(path) as log:
            text = log.read()
        for match in re.finditer(r"^RESULT (.*)$", text, re.M):
            fields = dict(item.split("=") for item in match.group(1).split())
            key = (int(fields["latency"]), float(fields["rate_khz"]), fields["tot"])
            results[key] = fields
        if not re.search(r"^statistics: \d+ passed, \d+ failed$", text, re.M):
            print(f"{path}: the point did not finish")
            run_errors += 1
            continue

        # Name the errors of a point that finished, as they are not efficiency losses
        kinds = re.findall(r'(\d+) errors in all of the kind "([^"]*)"', text)
        if kinds:
            run_errors += 1
            print(f"{path}: " + ", ".join(f'{count} errors "{kind}"' for count, kind in kinds))

    # Read the grid in its own order
    grid = []
    with open(points_file) as points:
        for line in points:
            cells = line.strip().split(",")
            if not cells[0].isdigit():
                continue
            grid.append((int(cells[0]), float(cells[1]), cells[2]))

    # Print the linear table, then every point with its statistics
    latencies = sorted({latency for latency, _, mode in grid if mode == "linear"})
    rates = sorted({rate for _, rate, mode in grid if mode == "linear"})
    print("\nHit efficiency (%) in linear mode by latency (rows, BCs) and pixel rate (columns, kHz)")
    print("%8s" % "" + "".join("%10.0f" % rate for rate in rates))
    for latency in latencies:
        cells = []
        for rate in rates:
            fields = results.get((latency, rate, "linear"))
            cells.append("%10s" % ("%.2f" % (100 * float(fields["efficiency"])) if fields else "-"))
        print("%8d" % latency + "".join(cells))

    print("\nlatency  rate  ToT         efficiency  delivered/triggered  events  p99 ns  fill mean/Poisson  inside  result")
    missing = 0
    failures = 0
    for latency, rate, mode in grid:
        fields = results.get((latency, rate, mode))
        inside = latency * rate <= DESIGN_PRODUCT
        if not fields:
            print("%7d %5.0f  %-10s  not run" % (latency, rate, mode))
            missing += 1
            continue
        efficiency = float(fields["efficiency"])
        verdict = "met" if efficiency >= 0.99 else ("missed" if inside else "outside")
        print("%7d %5.0f  %-10s  %9.2f%%  %8s/%-10s  %6s  %6s  %8s/%-8s  %-6s  %s" % (
            latency, rate, mode, 100 * efficiency, fields["delivered"], fields["triggered"],
            fields["events"], fields["p99_ns"], fields["fill_mean"], fields["fill_predicted"],
            "yes" if inside else "no", verdict))
        if inside and efficiency < 0.99:
            failures += 1
    print("%d points with other errors, listed above" % run_errors)
    print("efficiency table: %d passed, %d failed" % (len(grid) - failures - missing, failures + missing))
    return 1 if failures or missing or run_errors else 0


if __name__ == "__main__":
    sys.exit(main())
