#!/usr/bin/env python3
"""Read-to-last-block percentile over several seeds."""

import argparse
import csv
import math
import os
import re
import sys

NS_PER_EDGE = 1000.0 / 480.0
FRACTION = 0.99
CONFIDENCE = 0.95
TARGET_NS = 10000.0


def nearest_rank(ordered, fraction):
    return ordered[int(fraction * (len(ordered) - 1) + 0.5)]


def binomial_tail(n, p, k):
    """P(X >= k) for X ~ Bin(n, p)."""
    total = 0.0
    for i in range(k, n + 1):
        total += math.exp(math.lgamma(n + 1) - math.lgamma(i + 1) - math.lgamma(n - i + 1)
                          + i * math.log(p) + (n - i) * math.log1p(-p))
    return total


def upper_bound_rank(n, fraction, confidence):
    """Smallest 1-based rank k whose order statistic bounds the quantile from above with the confidence.

    The k-th smallest of n lies below the quantile only when k or more samples do, which has probability
    P(Bin(n, fraction) >= k). None when even the maximum is not enough.
    """
    for k in range(1, n + 1):
        if binomial_tail(n, fraction, k) <= 1.0 - confidence:
            return k
    return None


def read_events(path, end_column):
    with open(path) as file:
        rows = list(csv.DictReader(file))
    return {int(row["index"]): row for row in rows}, [
        int(row[end_column]) - int(row["read_sent_edge"]) for row in rows if row["loaded"] == "1"]


def summary(name, latencies):
    ordered = sorted(latencies)
    n = len(ordered)
    if not n:
        print(f"{name}: no events with clusters")
        return None
    rank = upper_bound_rank(n, FRACTION, CONFIDENCE)
    if rank:
        bound = "p99 at most %.0f ns (rank %d of %d)" % (ordered[rank - 1] * NS_PER_EDGE, rank, n)
    else:
        bound = "no bound on p99 below %d events" % math.ceil(math.log(1.0 - CONFIDENCE) / math.log(FRACTION))
    p99 = nearest_rank(ordered, FRACTION) * NS_PER_EDGE
    print(f"{name}: {n} events, p50 {nearest_rank(ordered, 0.5) * NS_PER_EDGE:.0f} ns, "
          f"p99 {p99:.0f} ns (rank {int(FRACTION * (n - 1) + 0.5) + 1} of {n}), max {ordered[-1] * NS_PER_EDGE:.0f} ns, "
          f"{bound} with {100 * CONFIDENCE:.0f}% confidence")
    return p99, ordered[rank - 1] * NS_PER_EDGE if rank else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--chip", nargs="+", required=True)
    parser.add_argument("--model", nargs="*", default=[])
    parser.add_argument("--logs", nargs="*", default=[], help="run logs of the chip seeds, each of which must pass")
    args = parser.parse_args()

    # Take no seed whose run failed its own checks, such as an event or monitor word against the model
    failed = 0
    for path in args.logs:
        text = open(path).read() if os.path.exists(path) else ""
        if not re.search(r"^statistics: \d+ passed, 0 failed$", text, re.M) or re.search(r"^=== .*: FAIL", text, re.M):
            print(f"{path}: the run did not pass")
            failed += 1
            continue

        # Every column counter must have been read back at the end and found equal to the model
        result = re.search(r"^RESULT (.*)$", text, re.M)
        fields = dict(item.split("=", 1) for item in result.group(1).split() if "=" in item) if result else {}
        expected = fields.get("counters_expected", "0")
        if fields.get("counters") == "registers":
            print(f"{path}: column counters read back as registers and compared in the run")
        elif expected == "0" or fields.get("counters_seen") != expected or fields.get("counters_equal") != expected:
            print(f"{path}: {fields.get('counters_equal', 'no')} of {expected} column counters read back and equal "
                  f"to the model")
            failed += 1
        else:
            print(f"{path}: {expected} of {expected} column counters read back as monitor words and equal to the model")

    # Read every seed's chip events, and the model's of the same seed when it ran
    chip_all = []
    model_paired = []
    model_all = []
    missing = 0
    models = {os.path.basename(path).rsplit("-", 1)[-1]: path for path in args.model}
    for path in args.chip:
        if not os.path.exists(path):
            print(f"{path}: missing, the seed did not finish")
            missing += 1
            continue
        chip_rows, chip_latencies = read_events(path, "end_edge")
        chip_all += chip_latencies
        seed = os.path.basename(path).rsplit("-", 1)[-1]
        line = f"{path}: {len(chip_rows)} events, {len(chip_latencies)} with clusters"
        if seed in models:
            model_rows, model_latencies = read_events(models[seed], "last_block_edge")
            model_all += model_latencies

            # Pair the n-th event of each side, as the same seed gives the same reads in the same order
            paired = 0
            for index, chip in chip_rows.items():
                model = model_rows.get(index)
                if not model or chip["loaded"] != "1":
                    continue
                if (chip["tag"], chip["hits"], chip["read_sent_edge"]) != (
                        model["tag"], model["hits"], model["read_sent_edge"]):
                    print(f"{path}: event {index} differs from the model in tag, hit count or read")
                    missing += 1
                    continue
                model_paired.append(int(model["last_block_edge"]) - int(model["read_sent_edge"]))
                paired += 1
            line += f", {paired} paired with the model's {len(model_rows)} events"
        print(line)

    # Chip figure, then the model's on the same events and on its whole runs
    print(f"\nRead request to last block of events with clusters, nearest rank on the merged events")
    chip = summary("chip", chip_all)
    if model_paired:
        summary("model, same events (lane estimate)", model_paired)
    if model_all:
        summary("model, whole runs (lane estimate)", model_all)
    if chip is None or missing or failed:
        print("latency percentile: FAIL, runs failed, or events missing or unpaired")
        return 1
    passed = chip[0] < TARGET_NS
    print(f"latency percentile: {'PASS' if passed else 'FAIL'}, p99 {chip[0]:.0f} ns against {TARGET_NS:.0f} ns")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
