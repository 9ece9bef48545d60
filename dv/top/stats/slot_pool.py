#!/usr/bin/env python3
"""Slot pool sizing with ToA: hit-weighted loss of a region's slot rows from the hits per entry of a run."""

import argparse
import math
import sys

PIXELS_PER_REGION = 16
SLOTS_PER_ROW = 8
FIELD_BITS = 4

# Limits of the slot-row fill check, the same as those of the entry fill histogram
FILL_MEAN_RELATIVE = 0.05
FILL_TOTAL_VARIATION = 0.05

# Mean occupancies of the entry table in README "Latency buffer sizing"
ERLANG_TABLE_LOADS = (8.0, 10.0, 11.0)


def rows_of(hits, fields):
    """Slot rows of an entry: ceil(hits x fields / 8)."""
    return -(-hits * fields // SLOTS_PER_ROW)


def read_runs(paths):
    """Sum the rows of every file: counts by kind and region row, with the run parameters of the first."""
    params = None
    data = {}
    for path in paths:
        with open(path) as file:
            lines = file.read().splitlines()
        header = dict(item.split("=") for item in lines[0].lstrip("# ").split())
        if params is None:
            params = header
        elif any(header[key] != params[key] for key in ("latency", "entries", "slot_rows", "toa", "tot")):
            sys.exit(f"FAIL: {path} is a run of another operating point ({lines[0]})")
        for line in lines[2:]:
            cells = line.split(",")
            kind, row, regions, samples = cells[0], int(cells[1]), int(cells[2]), int(cells[3])
            counts = [int(cell) for cell in cells[4:]]
            entry = data.setdefault((kind, row), {"regions": regions, "samples": 0, "counts": [0] * len(counts)})
            entry["samples"] += samples
            entry["counts"] = [a + b for a, b in zip(entry["counts"], counts)]
        print(f"read {path}")
    return params, data


def poisson_terms(load, limit):
    terms = [1.0]
    for m in range(1, limit + 1):
        terms.append(terms[-1] * load / m)
    return terms


def pool_states(loads, entries, rows):
    """Occupancy of a multi-rate loss system: entries of class r take r slot rows and one entry.

    The state probabilities are the product of Poisson terms of each class, cut to at most `entries`
    entries and `rows` slot rows and normalised, which holds for any holding time distribution.
    Returns P[n][j] for n entries and j rows in use.
    """
    table = [[0.0] * (rows + 1) for _ in range(entries + 1)]
    table[0][0] = 1.0
    for size, load in loads.items():
        if load <= 0.0:
            continue
        most = entries if size == 0 else min(entries, rows // size)
        terms = poisson_terms(load, most)
        grown = [[0.0] * (rows + 1) for _ in range(entries + 1)]
        for n in range(entries + 1):
            for j in range(rows + 1):
                if table[n][j] == 0.0:
                    continue
                for m, term in enumerate(terms):
                    if n + m > entries or j + size * m > rows:
                        break
                    grown[n + m][j + size * m] += table[n][j] * term
        table = grown
    total = sum(sum(line) for line in table)
    return [[value / total for value in line] for line in table]


def blocking(states, size, entries, rows):
    """Fraction of time an arriving entry of `size` slot rows finds no entry or too few free rows."""
    return sum(states[n][j] for n in range(entries + 1) for j in range(rows + 1) if n == entries or j + size > rows)


def erlang_loss(load, entries):
    terms = poisson_terms(load, entries)
    return terms[-1] / sum(terms)


def region_loss(load, hits_probability, fields, entries, rows):
    """Hit-weighted and entry-weighted loss, and the slot-row fill, of one region at mean occupancy `load`."""
    loads = {}
    for hits, probability in enumerate(hits_probability):
        if hits and probability:
            size = rows_of(hits, fields)
            loads[size] = loads.get(size, 0.0) + load * probability
    states = pool_states(loads, entries, rows)
    blocked = {size: blocking(states, size, entries, rows) for size in loads}
    hits_mean = sum(hits * p for hits, p in enumerate(hits_probability))
    hit_loss = sum(hits * p * blocked[rows_of(hits, fields)] for hits, p in enumerate(hits_probability) if hits and p)
    entry_loss = sum(p * blocked[rows_of(hits, fields)] for hits, p in enumerate(hits_probability) if hits and p)
    fill = [sum(states[n][j] for n in range(entries + 1)) for j in range(rows + 1)]
    return hit_loss / hits_mean, entry_loss, fill


def normalised(counts):
    total = sum(counts[1:])
    return [0.0] + [count / total for count in counts[1:]] if total else None


class Matrix:
    """Region rows of a run: hit BCs per BC of each row, and hits per entry of each band of rows."""

    def __init__(self, data, source, band):
        self.rows = sorted(row for kind, row in data if kind == "deposits")
        self.rates = {}
        for row in self.rows:
            deposits = data[("deposits", row)]
            self.rates[row] = sum(deposits["counts"][1:]) / (deposits["regions"] * deposits["samples"])
        self.hits = {}
        self.entries = 0
        for first in range(0, len(self.rows), band):
            members = self.rows[first:first + band]
            counts = [0] * (PIXELS_PER_REGION + 1)
            for row in members:
                for hits, count in enumerate(data[(source, row)]["counts"]):
                    counts[hits] += count
            self.entries += sum(counts[1:])
            probability = normalised(counts)
            if probability is None:
                sys.exit(f"FAIL: no {source} in region rows {members[0]} to {members[-1]}")
            for row in members:
                self.hits[row] = probability

    def pooled_hits(self):
        """Hits per entry over the matrix, each row weighted by its hit BCs."""
        total = sum(self.rates.values())
        return [sum(self.rates[row] * self.hits[row][hits] for row in self.rows) / total
                for hits in range(PIXELS_PER_REGION + 1)]

    def loss(self, hold, fields, entries, rows, scale=1.0):
        """Hit-weighted slot pool loss, entry loss and mean slot-row fill over the regions of every row."""
        hit_weight = hits_lost = entries_lost = erlang_lost = 0.0
        fill = [0.0] * (rows + 1)
        for row in self.rows:
            load = self.rates[row] * hold * scale
            probability = self.hits[row]
            hits_mean = sum(hits * p for hits, p in enumerate(probability))
            hit_loss, entry_loss, row_fill = region_loss(load, probability, fields, entries, rows)
            hit_weight += self.rates[row] * hits_mean
            hits_lost += self.rates[row] * hits_mean * hit_loss
            entries_lost += self.rates[row] * hits_mean * erlang_loss(load, entries)
            fill = [a + b / len(self.rows) for a, b in zip(fill, row_fill)]
        return hits_lost / hit_weight, entries_lost / hit_weight, fill

    def mean_load(self, hold):
        return sum(self.rates.values()) / len(self.rows) * hold


def percent(value):
    return f"{100.0 * value:.2e}%" if 0 < value < 1e-3 else f"{100.0 * value:.3f}%"


def compare_fill(name, measured, predicted):
    """Measured slot-row fill against the prediction: mean within 5% and total variation at most 0.05."""
    samples = sum(measured)
    if not samples:
        print(f"FAIL: the {name} holds no sample")
        return False
    share = [count / samples for count in measured]
    measured_mean = sum(j * p for j, p in enumerate(share))
    predicted_mean = sum(j * p for j, p in enumerate(predicted))
    variation = 0.5 * sum(abs(a - b) for a, b in zip(share, predicted))
    passed = abs(measured_mean / predicted_mean - 1.0) <= FILL_MEAN_RELATIVE and variation <= FILL_TOTAL_VARIATION
    print(f"{name}: {samples} samples, mean {measured_mean:.3f} rows measured, {predicted_mean:.3f} computed "
          f"({100.0 * (measured_mean / predicted_mean - 1.0):+.1f}%), total variation {variation:.4f} "
          f"(limits {100.0 * FILL_MEAN_RELATIVE:.0f}% and {FILL_TOTAL_VARIATION:.2f}): {'PASS' if passed else 'FAIL'}")
    print("  rows   measured %   computed %")
    for j, (a, b) in enumerate(zip(share, predicted)):
        if a or b >= 1e-5:
            print(f"  {j:4d} {100.0 * a:11.4f} {100.0 * b:12.4f}")
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("files", nargs="+", help="files written by +slots= of a statistical run or the model alone")
    parser.add_argument("--hits", choices=("entries", "deposits"), default="entries",
                        help="hits per entry from the triggered entries of the events, or from the deposits of every BC")
    parser.add_argument("--band", type=int, default=8, help="region rows pooled for the hits per entry")
    parser.add_argument("--pools", default="20,24,28,32", help="slot pool sizes of the table")
    parser.add_argument("--budget", type=float, default=0.001, help="largest hit-weighted slot pool loss that holds")
    parser.add_argument("--check-fill", default="", help="compare this measured fill (chip_fill or model_fill)")
    args = parser.parse_args()

    params, data = read_runs(args.files)
    hold = float(params["hold_bcs"])
    entries = int(params["entries"])
    rows = int(params["slot_rows"])
    fields = (1 if params["tot"] != "binary" else 0) + (1 if params["toa"] == "1" else 0)
    pools = sorted(set(int(size) for size in args.pools.split(",")) | {rows})
    matrix = Matrix(data, args.hits, args.band)
    pooled = matrix.pooled_hits()
    hits_mean = sum(hits * p for hits, p in enumerate(pooled))

    # Hits per entry and the slot rows they take
    print(f"operating point: L = {params['latency']}, hold {hold:.0f} BCs, {entries} entries, {rows} slot rows, "
          f"{params['tot']} ToT, ToA {'on' if params['toa'] == '1' else 'off'} ({fields} fields per hit)")
    print(f"hits per entry from the {args.hits} ({matrix.entries} entries, {len(matrix.rows)} region rows in bands of "
          f"{args.band}): mean {hits_mean:.2f}")
    print("  hits   entries %   hits %   slot rows (ToA off, on)")
    for hits in range(1, PIXELS_PER_REGION + 1):
        if pooled[hits]:
            print(f"  {hits:4d} {100.0 * pooled[hits]:10.3f} {100.0 * hits * pooled[hits] / hits_mean:8.3f}"
                  f"   {rows_of(hits, 1)}, {rows_of(hits, 2)}")
    for label, count in (("off", 1), ("on", 2)):
        mean_rows = sum(p * rows_of(hits, count) for hits, p in enumerate(pooled))
        print(f"mean slot rows per entry with ToA {label}: {mean_rows:.3f}")

    # Loss table: the design point region row by region row, then the occupancies of the Erlang table
    design_load = matrix.mean_load(hold)
    cases = [("design point", None, 1.0)]
    cases += [(f"A = {load:g}", load, load / design_load) for load in ERLANG_TABLE_LOADS]
    print()
    print("hit-weighted loss by cause, in % of hits (entries: 24 entries alone; ToA off: 24 rows;")
    print("ToA on: N rows and 24 entries)")
    header = f"{'case':14s} {'A':>6s} {'entries':>10s} {'ToA off':>10s}" + "".join(f" {'on, ' + str(size):>10s}" for size in pools)
    print(header)
    for label, _, scale in cases:
        per_row = label == "design point"
        line = f"{label:14s} {design_load * scale:6.2f}"
        if per_row:
            off_loss, entry_loss, _ = matrix.loss(hold, 1, entries, rows)
            on_losses = [matrix.loss(hold, 2, entries, size)[0] for size in pools]
        else:
            load = design_load * scale
            entry_loss = erlang_loss(load, entries)
            off_loss = region_loss(load, pooled, 1, entries, rows)[0]
            on_losses = [region_loss(load, pooled, 2, entries, size)[0] for size in pools]
        line += f" {percent(entry_loss):>10s} {percent(off_loss):>10s}" + "".join(f" {percent(loss):>10s}" for loss in on_losses)
        print(line)
        if per_row:
            design_on = on_losses[pools.index(rows)]

    # Smallest pool that holds the design point
    needed = next((size for size in range(1, 4 * entries + 1) if matrix.loss(hold, 2, entries, size)[0] <= args.budget), None)
    print()
    print(f"design point with ToA on: {percent(design_on)} of hits lost with {rows} slot rows "
          f"(limit {percent(args.budget)}, a tenth of the 1% budget); {needed} rows are the fewest within the limit")
    holds = design_on <= args.budget
    print(f"{rows} slot rows {'hold' if holds else 'do NOT hold'} the design point with ToA on")
    verdict = True

    # Loss the run counted, against the computation for its own ToA setting
    if ("counters", -1) in data:
        counts = data[("counters", -1)]["counts"]
        written, staging, buffer_full = counts[0], counts[1], counts[2]
        offered = written + staging + buffer_full
        computed = matrix.loss(hold, fields, entries, rows)[0]
        print(f"run: BUFFER_FULL {buffer_full} of {offered} hits ({percent(buffer_full / offered)}), "
              f"STAGING_FULL {staging}; computed slot pool loss {percent(computed)}")

    # Measured slot-row fill against the computation
    if args.check_fill:
        key = (args.check_fill, -1)
        if key not in data:
            print(f"FAIL: no {args.check_fill} in the files")
            return 1
        predicted = matrix.loss(hold, fields, entries, rows)[2]
        verdict = compare_fill(f"slot-row fill ({args.check_fill})", data[key]["counts"], predicted) and verdict

    print(f"slot pool: {'PASS' if verdict else 'FAIL'}")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
