#!/usr/bin/env python3
"""Chip events against the reference model alone."""

import csv
import sys

NS_PER_EDGE = 1000.0 / 480.0


def percentile(values, fraction):
    ordered = sorted(values)
    return ordered[int(fraction * (len(ordered) - 1) + 0.5)] if ordered else 0


def main():
    with open(sys.argv[1]) as chip_file, open(sys.argv[2]) as model_file:
        chip = list(csv.DictReader(chip_file))
        model = list(csv.DictReader(model_file))

    # Pair the n-th event of each side; the same stimulus gives the same reads in the same order
    pairs = list(zip(chip, model))
    mismatched = [c["index"] for c, m in pairs
                  if c["tag"] != m["tag"] or c["hits"] != m["hits"] or c["read_sent_edge"] != m["read_sent_edge"]]
    print(f"{len(chip)} chip events, {len(model)} model events, {len(pairs)} paired, "
          f"{len(mismatched)} differ in tag, hit count or read")

    # Latencies over the events with clusters, and the chip's last block against the model's event end
    loaded = [(c, m) for c, m in pairs if c["loaded"] == "1" and c["index"] not in mismatched]
    chip_latency = [int(c["end_edge"]) - int(c["read_sent_edge"]) for c, _ in loaded]
    model_end = [int(m["event_end_edge"]) - int(m["read_sent_edge"]) for _, m in loaded]
    model_block = [int(m["last_block_edge"]) - int(m["read_sent_edge"]) for _, m in loaded]
    offset = [int(c["end_edge"]) - int(m["event_end_edge"]) for c, m in loaded]
    print(f"{len(loaded)} events with clusters, in ns:")
    print("%-38s %8s %8s %8s %8s %8s" % ("", "min", "p50", "p90", "p99", "max"))
    for name, values in (("chip read to last block", chip_latency),
                         ("model read to event end", model_end),
                         ("model read to last block (estimate)", model_block),
                         ("chip last block - model event end", offset)):
        print("%-38s %8.0f %8.0f %8.0f %8.0f %8.0f" % (
            name, min(values) * NS_PER_EDGE, percentile(values, 0.5) * NS_PER_EDGE,
            percentile(values, 0.9) * NS_PER_EDGE, percentile(values, 0.99) * NS_PER_EDGE,
            max(values) * NS_PER_EDGE))
    earlier = sum(1 for value in offset if value < 0)
    print(f"the chip's last block arrives before the model's event end in {earlier} of {len(offset)} events")
    return 1 if mismatched or not loaded else 0


if __name__ == "__main__":
    sys.exit(main())
