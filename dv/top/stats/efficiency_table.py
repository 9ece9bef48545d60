#!/usr/bin/env python3
"""Efficiency table from the logs of the table points."""

import math
import re
import sys

DESIGN_PRODUCT = 500 * 95
MIN_TRIGGERED = 1000
CONFIDENCE = 0.95


def binomial_tail(n, p, k):
    """P(X >= k) for X ~ Bin(n, p)."""
    if k <= 0:
        return 1.0
    if p <= 0.0:
        return 0.0
    if p >= 1.0:
        return 1.0
    return sum(math.exp(math.lgamma(n + 1) - math.lgamma(i + 1) - math.lgamma(n - i + 1)
                        + i * math.log(p) + (n - i) * math.log1p(-p)) for i in range(k, n + 1))


def clopper_pearson_lower(k, n, confidence=CONFIDENCE):
    """One-sided lower bound: the p at which k or more successes of n have probability 1 - confidence."""
    if k == 0:
        return 0.0
    if k == n:
        return (1.0 - confidence) ** (1.0 / n)
    low, high = 0.0, k / n
    for _ in range(60):
        middle = (low + high) / 2
        if binomial_tail(n, middle, k) < 1.0 - confidence:
            low = middle
        else:
            high = middle
    return low


def point_key(name):
    """Grid key of a point from its run name, as in L160 95kHz linear."""
    match = re.fullmatch(r"L(\d+) (\d+)kHz (\S+)", name)
    return (int(match.group(1)), float(match.group(2)), match.group(3)) if match else None


def main():
    points_file, logs = sys.argv[1], sys.argv[2:]
    results = {}
    run_failed = set()
    run_errors = 0
    for path in logs:
        with open(path) as log:
            text = log.read()
        keys = []
        for match in re.finditer(r"^RESULT (.*)$", text, re.M):
            fields = dict(item.split("=") for item in match.group(1).split())
            key = (int(fields["latency"]), float(fields["rate_khz"]), fields["tot"])
            results[key] = fields
            keys.append(key)
            if int(fields.get("errors", "0")):
                run_failed.add(key)
        finished = re.search(r"^statistics: \d+ passed, (\d+) failed$", text, re.M)
        if not finished:
            print(f"{path}: the point did not finish")
            run_errors += 1
            run_failed.update(keys)
            continue

        # Fail a point whose run failed, whatever its efficiency
        failed_runs = re.findall(r"^=== (.*): FAIL", text, re.M)
        result_errors = [int(value) for value in re.findall(r"^RESULT .*\berrors=(\d+)", text, re.M)]
        if int(finished.group(1)) or failed_runs or any(result_errors):
            print(f"{path}: the run failed ({', '.join(failed_runs) or 'errors in its result line'})")
            run_errors += 1
            named = {point_key(name) for name in failed_runs} - {None}
            run_failed.update(named if named else keys)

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

    # Dual-slope points beside the table
    for latency, rate, mode in grid:
        fields = results.get((latency, rate, mode))
        if mode != "linear" and fields:
            delivered, triggered = int(fields["delivered"]), int(fields["triggered"])
            lower = clopper_pearson_lower(min(delivered, triggered), triggered) if triggered else 0.0
            print("%s ToT at L = %d and %.0f kHz: %.2f%% (%d of %d hits, at least %.2f%% with 95%% confidence)" % (
                mode, latency, rate, 100 * float(fields["efficiency"]), delivered, triggered, 100 * lower))

    print("\nlatency  rate  ToT         efficiency  95% lower  delivered/triggered  events  p99 ns  fill mean/Poisson"
          "  inside  result")
    missing = 0
    failures = 0
    too_few = 0
    failed = 0
    for latency, rate, mode in grid:
        fields = results.get((latency, rate, mode))
        inside = latency * rate <= DESIGN_PRODUCT
        if not fields:
            print("%7d %5.0f  %-10s  not run" % (latency, rate, mode))
            missing += 1
            failed += 1
            continue
        efficiency = float(fields["efficiency"])
        triggered = int(fields["triggered"])
        lower = clopper_pearson_lower(min(int(fields["delivered"]), triggered), triggered) if triggered else 0.0
        verdict = "met" if efficiency >= 0.99 else ("missed" if inside else "outside")
        if triggered < MIN_TRIGGERED:
            verdict += ", under %d hits" % MIN_TRIGGERED
            too_few += 1
        if (latency, rate, mode) in run_failed:
            verdict += ", run failed"
        print("%7d %5.0f  %-10s  %9.2f%%  %8.2f%%  %8s/%-10s  %6s  %6s  %8s/%-8s  %-6s  %s" % (
            latency, rate, mode, 100 * efficiency, 100 * lower, fields["delivered"], fields["triggered"],
            fields["events"], fields["p99_ns"], fields["fill_mean"], fields["fill_predicted"],
            "yes" if inside else "no", verdict))
        if inside and efficiency < 0.99:
            failures += 1
        if (inside and efficiency < 0.99) or triggered < MIN_TRIGGERED or (latency, rate, mode) in run_failed:
            failed += 1
    print("95% lower: one-sided Clopper-Pearson bound on the efficiency from the delivered and triggered counts")
    print("%d points with fewer than %d triggered hits" % (too_few, MIN_TRIGGERED))
    print("%d points with other errors, listed above" % run_errors)
    print("efficiency table: %d passed, %d failed" % (len(grid) - failed, failed))
    return 1 if failures or missing or run_errors or too_few else 0


if __name__ == "__main__":
    sys.exit(main())
