#!/usr/bin/env python3
"""Design-point runs of several seeds: merged efficiency with its lower bound, counters and checks."""

import os
import re
import sys

from efficiency_table import clopper_pearson_lower

TARGET = 0.99


def read_run(path):
    """RESULT fields, counter line, compare counts and verdict of one run log; None when it did not end."""
    with open(path) as log:
        text = log.read()
    result = re.search(r"^RESULT (.*)$", text, re.M)
    verdict = re.search(r"^\[[^\]]*\] (PASS|FAIL) with (\d+) errors at BC (\d+)$", text, re.M)
    if not result or not verdict:
        return None
    fields = dict(item.split("=") for item in result.group(1).split())
    counters = re.search(r"column counters \(model, equal to the chip when no error is reported\): (.*)$", text, re.M)
    compared = re.search(r"^\[[^\]]*\] (\d+) events, (\d+) hits, (\d+) register reads, (\d+) monitor words compared", text, re.M)
    slots = re.search(r"slot-row fill: (\d+) samples, mean ([\d.]+), most (\d+) of (\d+) rows, (\d+) differ", text)
    return {
        "fields": fields,
        "passed": verdict.group(1) == "PASS",
        "errors": int(verdict.group(2)),
        "counters": counters.group(1) if counters else "not printed",
        "compared": compared.groups() if compared else None,
        "slots": slots.groups() if slots else None,
    }


def layout_name(fields):
    return (f"ToA {'on' if fields.get('toa') == '1' else 'off'}, "
            f"clustering {'on' if fields.get('cluster') == '1' else 'off'}")


def hit_data_table(logs):
    """Bits per hit and lane load of each log, chip or model alone, and merged per layout and source."""
    print(f"{'layout':<30} {'source':<46} {'hits':>9} {'bits/hit':>9} {'lane load':>10}")
    merged = {}
    missing = 0
    for path in logs:
        name = os.path.basename(path)
        text = open(path).read() if os.path.exists(path) else ""
        result = re.search(r"^RESULT (.*)$", text, re.M)
        fields = dict(item.split("=") for item in result.group(1).split()) if result else {}
        if "bits_per_hit" not in fields:
            print(f"{'':<30} {name:<46} {'not run' if not text else 'did not end':>9}")
            missing += 1
            continue
        source = f"model {fields['size']}" if "size" in fields else "chip"
        verdict = re.search(r"^\[[^\]]*\] (PASS|FAIL) with (\d+) errors", text, re.M)
        label = f"{source}, {name}" + (" (FAIL)" if source == "chip" and (verdict is None or verdict.group(1) != "PASS") else "")
        print(f"{layout_name(fields):<30} {label:<46} {fields['hits']:>9} {float(fields['bits_per_hit']):>9.3f} "
              f"{float(fields['lane_load']):>10.4f}")
        total = merged.setdefault((layout_name(fields), source), [0, 0, 0, 0])
        for index, key in enumerate(("hit_bits", "hits", "event_blocks", "slots")):
            total[index] += int(fields[key])
    print("merged:")
    for (layout, source), (bits, hits, blocks, slots) in merged.items():
        print(f"{layout:<30} {source:<46} {hits:>9} {bits / max(hits, 1):>9.3f} {blocks / max(slots, 1):>10.4f}")
    print(f"hit data table: {len(logs) - missing} runs, {missing} not run or not ended")
    return 0


def main():
    if sys.argv[1:2] == ["--hit-data"]:
        return hit_data_table(sys.argv[2:])
    logs = sys.argv[1:]
    delivered = triggered = 0
    failed = []
    for path in logs:
        run = read_run(path)
        if run is None:
            print(f"{path}: the run did not end (no RESULT or verdict line)")
            failed.append(path)
            continue
        fields = run["fields"]
        delivered += int(fields["delivered"])
        triggered += int(fields["triggered"])
        print(f"{path}: {'PASS' if run['passed'] else 'FAIL'} with {run['errors']} errors, ToA {'on' if fields.get('toa') == '1' else 'off'}, "
              f"efficiency {float(fields['efficiency']):.5f} ({fields['delivered']} of {fields['triggered']}), "
              f"{fields['events']} events, {fields['bcs']} BCs, p99 read to last block {fields['loaded_p99_ns']} ns, "
              f"tags pending at most {fields['pending_tags_max']}")
        print(f"  column counters: {run['counters']}")
        if run["compared"]:
            events, hits, reads, words = run["compared"]
            print(f"  compared with the model: {events} events, {hits} hits, {reads} register reads, {words} monitor words")
        if run["slots"]:
            samples, mean, most, pool, differ = run["slots"]
            print(f"  slot-row fill: {samples} samples, mean {mean}, most {most} of {pool} rows, {differ} differ from the model")
        if "bits_per_hit" in fields:
            print(f"  cluster compression {'on' if fields.get('cluster') == '1' else 'off'}: {fields['bits_per_hit']} bits of hit "
                  f"data per hit ({fields['hit_bits']} bits, {fields['hits']} hits), lane load {fields['lane_load']} "
                  f"({fields['event_blocks']} event blocks in {fields['slots']} slots of the traffic)")
        if not run["passed"]:
            failed.append(path)

    if triggered:
        bound = clopper_pearson_lower(delivered, triggered)
        print(f"merged: efficiency {100.0 * delivered / triggered:.3f}% ({delivered} of {triggered} leading edges on "
              f"triggered BCs), one-sided 95% lower bound {100.0 * bound:.3f}% (Clopper-Pearson), target {100.0 * TARGET:.0f}%")
    else:
        print("merged: no triggered hit")
        failed.append("merged")
    print(f"design point: {len(logs) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
