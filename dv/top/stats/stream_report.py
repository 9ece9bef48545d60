#!/usr/bin/env python3
"""Streaming-mode figures from chip runs and the model alone on the same stimulus."""

import argparse
import csv
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from efficiency_table import clopper_pearson_lower  # noqa: E402
from latency_percentile import nearest_rank, upper_bound_rank  # noqa: E402

NS_PER_EDGE = 1000.0 / 480.0
EFFICIENCY_TARGET = 0.99
LATENCY_TARGET_NS = 10000.0
MIN_HITS = 10000
COUNTER_NAMES = ["hits", "STAGING_FULL", "BUFFER_FULL", "TAG_REFUSED", "TAG_TIMEOUT", "TRUNCATED"]


class Problems:
    """Every check that could not be made or failed, so that the report ends non-zero."""

    def __init__(self):
        self.items = []

    def add(self, text):
        self.items.append(text)
        print(f"  problem: {text}")


def read_result(stem, problems, chip):
    """The RESULT line of a run's log, and the counter totals it printed."""
    path = stem + ".log"
    if not os.path.exists(path):
        problems.add(f"{path} is missing, the run did not finish")
        return None
    with open(path) as log:
        text = log.read()
    match = re.search(r"^RESULT (.*)$", text, re.M)
    if not match:
        problems.add(f"{path} has no RESULT line, the run did not finish")
        return None
    fields = dict(item.split("=", 1) for item in match.group(1).split())
    fields["stem"] = stem
    if chip:
        if not re.search(r"^statistics: \d+ passed, \d+ failed$", text, re.M):
            problems.add(f"{path} has no final statistics line")
        totals = re.search(r"column counters of the chip: (.*)$", text, re.M)
        if not totals:
            problems.add(f"{path} has no chip counter totals")
        else:
            for item in totals.group(1).split(", "):
                name, value = item.rsplit(" ", 1)
                fields["counter%d" % COUNTER_NAMES.index(name)] = value
        kinds = re.findall(r'(\d+) errors in all of the kind "([^"]*)"', text)
        for count, kind in kinds:
            print(f"  {path}: {count} errors of the kind \"{kind}\"")
    elif not re.search(r"^model prediction: complete$", text, re.M):
        problems.add(f"{path}: the model run is incomplete")
    return fields


def read_events(path, problems):
    if not os.path.exists(path):
        problems.add(f"{path} is missing")
        return []
    with open(path) as file:
        return list(csv.DictReader(file))


def check_chip(stem, fields, problems):
    """A chip run counts only with no error and every column counter sent and equal to its model."""
    if int(fields["errors"]) != 0:
        problems.add(f"{stem}: {fields['errors']} errors (chip and model disagree or the harness failed)")
    expected = int(fields["counters_expected"])
    if int(fields["counters_seen"]) != expected or int(fields["counters_equal"]) != expected:
        problems.add(f"{stem}: {fields['counters_equal']} of {expected} column counters sent and equal to the model "
                     f"({fields['counters_seen']} sent)")


def pair_events(chip_rows, model_rows, stem, problems):
    """Pair the n-th frame event of each side; the same stimulus gives the same frames in the same order."""
    if len(chip_rows) != len(model_rows):
        problems.add(f"{stem}: {len(chip_rows)} chip frame events, {len(model_rows)} of the model alone")
    pairs = []
    for chip, model in zip(chip_rows, model_rows):
        key = ("tag", "bcid", "hits", "data_blocks", "frame_end_edge", "loaded")
        if any(chip[name] != model[name] for name in key):
            problems.add(f"{stem}: frame event {chip['index']} differs from the model alone: "
                         + ", ".join(f"{name} {chip[name]}/{model[name]}" for name in key if chip[name] != model[name]))
            continue
        pairs.append((chip, model))
    return pairs


def compare_model(chip_stem, fields, model, problems):
    """Counter totals and frame events of a chip run against the model alone on the same stimulus."""
    for counter, name in enumerate(COUNTER_NAMES):
        key = f"counter{counter}"
        if fields.get(key) != model.get(key):
            problems.add(f"{chip_stem}: {name} {fields.get(key)} on the chip, {model.get(key)} in the model alone")
    print(f"{chip_stem}: counters, chip and model alone: " + ", ".join(
        f"{name} {fields.get(f'counter{counter}')}/{model.get(f'counter{counter}')}"
        for counter, name in enumerate(COUNTER_NAMES)))
    model_stem = model["stem"]
    pairs = pair_events(read_events(chip_stem + ".csv", problems), read_events(model_stem + ".csv", problems),
                        chip_stem, problems)
    print(f"{chip_stem}: {len(pairs)} frame events equal to the model alone in tag, BCID, hits and blocks, "
          f"{sum(1 for c, _ in pairs if c['loaded'] == '1')} with clusters")
    return pairs


def latency_line(name, values):
    ordered = sorted(values)
    n = len(ordered)
    if not n:
        print(f"{name}: no frame event with clusters")
        return None
    rank = upper_bound_rank(n, 0.99, 0.95)
    bound = ("p99 at most %.0f ns with 95%% confidence (rank %d)" % (ordered[rank - 1] * NS_PER_EDGE, rank)
             if rank else "too few events for a 95% bound on p99")
    p99 = nearest_rank(ordered, 0.99) * NS_PER_EDGE
    print(f"{name}: {n} events, p50 {nearest_rank(ordered, 0.5) * NS_PER_EDGE:.0f} ns, p99 {p99:.0f} ns, "
          f"max {ordered[-1] * NS_PER_EDGE:.0f} ns, {bound}")
    return p99


def summary(args):
    problems = Problems()
    delivered = generated = 0
    chip_latency, model_end, model_block = [], [], []
    for chip_stem, model_stem in zip(args.chip, args.model):
        print(f"{chip_stem}:")
        fields = read_result(chip_stem, problems, chip=True)
        model = read_result(model_stem, problems, chip=False)
        if fields is None:
            continue
        check_chip(chip_stem, fields, problems)
        delivered += int(fields["delivered"])
        generated += int(fields["generated"])
        print(f"  {fields['delivered']} of {fields['generated']} hits delivered in {fields['frames']} frame events, "
              f"TRIG_REFUSED {fields['trig_refused']}, at most {fields['pending_tags_max']} tags pending, "
              f"{fields['bcs']} BCs, {fields['errors']} errors")

        # Counters of the chip against the model alone, and the frames one to one
        if model is None:
            continue
        pairs = compare_model(chip_stem, fields, model, problems)
        loaded = [(c, m) for c, m in pairs if c["loaded"] == "1"]
        for chip, model_row in loaded:
            frame_end = int(chip["frame_end_edge"])
            chip_latency.append(int(chip["end_edge"]) - frame_end)
            model_end.append(int(model_row["event_end_edge"]) - frame_end)
            model_block.append(int(model_row["last_block_edge"]) - frame_end)

    # Efficiency with its one-sided Clopper-Pearson bound
    print()
    if generated == 0:
        problems.add("no hit was generated")
    else:
        efficiency = delivered / generated
        lower = clopper_pearson_lower(delivered, generated)
        print(f"Efficiency: {delivered} of {generated} hits, {100 * efficiency:.3f}%, one-sided 95% lower bound "
              f"{100 * lower:.3f}% (Clopper-Pearson)")
        if generated < MIN_HITS:
            problems.add(f"{generated} hits, fewer than the {MIN_HITS} the figure needs")
        if efficiency < EFFICIENCY_TARGET:
            problems.add(f"efficiency {100 * efficiency:.3f}% is below the target of 99%")

    # End of frame to last block, nearest rank over the merged frames with clusters
    print("End of frame (end of its last BC) to last block of its event, frames with clusters:")
    p99 = latency_line("chip", chip_latency)
    latency_line("model alone, event end in the event builder", model_end)
    latency_line("model alone, last block (lane estimate)", model_block)
    if p99 is None:
        problems.add("no frame latency to measure")
    elif p99 >= LATENCY_TARGET_NS:
        problems.add(f"p99 {p99:.0f} ns is not under {LATENCY_TARGET_NS:.0f} ns")

    print(f"\nstreaming targets: {'PASS' if not problems.items else 'FAIL'} "
          f"({len(problems.items)} problems)")
    return 1 if problems.items else 0


def scan(args):
    problems = Problems()
    rows = []
    for chip_stem, model_stem, long_stem in zip(args.chip, args.model, args.long):
        fields = read_result(chip_stem, problems, chip=True)
        model = read_result(model_stem, problems, chip=False)
        long_run = read_result(long_stem, problems, chip=False)
        if fields is None:
            continue
        check_chip(chip_stem, fields, problems)
        if model is not None:
            compare_model(chip_stem, fields, model, problems)
        rows.append((float(fields["rate_khz"]), fields, long_run))

    # The chip's points, then the model alone over the long runs
    print("\n%8s %6s %9s %9s %9s %9s %9s %8s | %7s %9s %9s %9s" % (
        "kHz", "BCs", "hits", "delivered", "eff. %", "bound %", "p99 ns", "refused",
        "BCs", "hits", "eff. %", "p99 ns"))
    highest = {"chip": None, "model": None}
    holding = {"chip": True, "model": True}
    for rate, fields, long_run in sorted(rows, key=lambda row: row[0]):
        delivered, generated = int(fields["delivered"]), int(fields["generated"])
        efficiency = delivered / generated if generated else 0.0
        lower = clopper_pearson_lower(delivered, generated) if generated else 0.0
        if long_run:
            long_text = "%7s %9s %9.3f %9s" % (long_run["bcs"], long_run["generated"],
                                               100 * float(long_run["efficiency"]), long_run["p99_block_ns"])
        else:
            long_text = "%7s %9s %9s %9s" % ("-", "-", "-", "-")
        print("%8g %6s %9d %9d %9.3f %9.3f %9s %8s | %s" % (rate, fields["bcs"], generated, delivered,
                                                            100 * efficiency, 100 * lower, fields["p99_ns"],
                                                            fields["trig_refused"], long_text))
        holding["chip"] = holding["chip"] and generated > 0 and efficiency >= EFFICIENCY_TARGET
        holding["model"] = holding["model"] and long_run is not None and float(long_run["efficiency"]) >= EFFICIENCY_TARGET
        for side in highest:
            if holding[side]:
                highest[side] = rate
    if not rows:
        problems.add("no scan point finished")
    top = max((row[0] for row in rows), default=None)
    for side, what in (("chip", "chip runs"), ("model", "model alone, long runs (lane estimate for p99)")):
        rate = highest[side]
        note = ", the highest rate scanned, so these runs do not bound it from above" if rate is not None and rate == top else ""
        print(f"highest rate with at least 99% delivered, from the lowest rate up, {what}: "
              f"{'%g kHz' % rate if rate is not None else 'none'}{note}")
    print(f"rate scan: {'PASS' if not problems.items else 'FAIL'} ({len(problems.items)} problems)")
    return 1 if problems.items else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["summary", "scan"])
    parser.add_argument("--chip", action="append", default=[], help="chip run, log and events without suffix")
    parser.add_argument("--model", action="append", default=[], help="model run of the same stimulus")
    parser.add_argument("--long", action="append", default=[], help="longer model run of the same rate (scan)")
    args = parser.parse_args()
    if len(args.chip) != len(args.model) or not args.chip or (args.mode == "scan" and len(args.long) != len(args.chip)):
        print("give one --model (and for a scan one --long) for every --chip")
        return 1
    return summary(args) if args.mode == "summary" else scan(args)


if __name__ == "__main__":
    sys.exit(main())
