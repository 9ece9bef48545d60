#!/usr/bin/env python3
"""Design-point runs of several seeds: merged efficiency with its lower bound, counters and checks."""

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


def main():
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
