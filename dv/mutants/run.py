#!/usr/bin/env python3
"""Run the mutant table rows of units whose ci column says yes.

Each row is applied to a copy of the source tree under the build folder and its killing test is
run there through make run-test. A failing test (a cycle watchdog of the testbench included)
kills the mutant. A build error is no kill (no-build), nor is a wall-clock timeout (timeout).
A row whose old text is no longer in its file is reported as line-gone. The killing test must
pass unchanged first, or the rows of that test are not run. The run fails unless every row run
is killed or its note starts with waived: or equivalent:. Unless --timeout is given, a mutant
run may take four times as long as the unchanged test, and at least 60 s. Under a make that
shares its job slots through a named pipe, every test run takes one of those slots.
"""

import argparse
import concurrent.futures
import csv
import os
import select
import shutil
import subprocess
import sys
import threading
import time

SKIPPED = {"build", ".git"}
ACCEPTED_NOTES = ("waived:", "equivalent:")


class JobSlots:
    """Job slots of the calling make, the first of them its own, or none to wait for."""

    def __init__(self):
        self.pipe = None
        self.own = 1
        self.lock = threading.Lock()
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth=fifo:"):
                try:
                    self.pipe = os.open(word.split(":", 1)[1], os.O_RDWR | os.O_NONBLOCK)
                except OSError:
                    self.pipe = None

    def take(self):
        # Wait for a token of the pipe or for the own slot, whichever comes first. A
        # blocking read would hold on to the pipe while the own slot lies idle.
        if self.pipe is None:
            return None
        while True:
            with self.lock:
                if self.own:
                    self.own = 0
                    return None
            readable, _, _ = select.select([self.pipe], [], [], 0.2)
            if readable:
                try:
                    return os.read(self.pipe, 1)
                except BlockingIOError:
                    pass

    def give(self, token):
        if self.pipe is None:
            return
        if token is None:
            with self.lock:
                self.own = 1
        else:
            os.write(self.pipe, token)


def read_units(path):
    enabled = set()
    for raw in open(path, encoding="utf-8"):
        fields = raw.split("#", 1)[0].split()
        if len(fields) >= 3 and fields[2] == "yes":
            enabled.add(fields[0])
    return enabled


def read_table(path):
    with open(path, encoding="utf-8", newline="") as stream:
        rows = [line for line in stream if not line.startswith("#")]
    return list(csv.DictReader(rows))


def copy_tree(root, destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    for name in sorted(os.listdir(root)):
        if name in SKIPPED:
            continue
        source = os.path.join(root, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(destination, name))
        elif os.path.isfile(source):
            shutil.copy2(source, destination)


def mutate(copy, row):
    """Replace the row's line in the copy; False when the old text is gone."""
    path = os.path.join(copy, row["file"])
    if not os.path.isfile(path):
        return False
    lines = open(path, encoding="utf-8").read().split("\n")
    number = int(row["line"])
    old = row["old text"].strip()
    if not (0 < number <= len(lines) and lines[number - 1].strip() == old):
        # Follow the line when edits above it moved it, as long as it is unique
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            return False
        number = matches[0]
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new text"].strip()
    with open(path, "w", encoding="utf-8") as stream:
        stream.write("\n".join(lines))
    return True


def run_test(copy, test, arguments, timeout=0):
    """Result word that make run-test leaves: pass, fail, no-build or timeout."""
    command = [
        "make", "--no-print-directory", "-C", copy, "run-test", f"TEST={test}",
        "BUILD_DIR=build", f"SIM={arguments.sim}", "BUILD_JOBS=1",
    ]
    if timeout:
        command.append(f"TEST_TIMEOUT={timeout}")
    completed = subprocess.run(command, capture_output=True, text=True)
    result_path = os.path.join(copy, "build", "test", arguments.sim, test + ".result")
    if not os.path.isfile(result_path):
        sys.stdout.write(completed.stdout + completed.stderr)
        return "error"
    return open(result_path, encoding="utf-8").read().strip()


def with_slot(arguments, work, *items):
    token = arguments.slots.take()
    try:
        return work(*items)
    finally:
        arguments.slots.give(token)


def run_baseline(root, test, index, arguments):
    copy = os.path.join(arguments.build_dir, f"baseline-{index}")
    copy_tree(root, copy)
    start = time.time()
    result = run_test(copy, test, arguments)
    return test, result, time.time() - start


def run_row(root, row, arguments):
    copy = os.path.join(arguments.build_dir, row["id"])
    start = time.time()
    copy_tree(root, copy)
    if not mutate(copy, row):
        status = "line-gone"
    else:
        timeout = arguments.timeout or arguments.limits[row["killing test"]]
        result = run_test(copy, row["killing test"], arguments, timeout)
        status = {"pass": "survived", "fail": "killed"}.get(result, result)
    return row, status, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=0, help="seconds per test run")
    parser.add_argument("--ids", nargs="*", help="run these rows, whatever the units file says")
    arguments = parser.parse_args()
    root = os.getcwd()
    arguments.build_dir = os.path.abspath(arguments.build_dir)

    if not os.path.isfile(arguments.table):
        print(f"mutants: the table {arguments.table} is missing")
        return 1
    rows = read_table(arguments.table)
    if arguments.ids:
        rows = [row for row in rows if row["id"] in arguments.ids]
    else:
        enabled = read_units(arguments.units)
        rows = [row for row in rows if row["unit"] in enabled]
    if not rows:
        print(f"mutants: no row of {arguments.table} belongs to a unit enabled in {arguments.units}")
        return 0

    # Each killing test must pass on the unchanged tree, each in a copy of its own
    arguments.slots = JobSlots()
    baseline = {}
    arguments.limits = {}
    tests = sorted({row["killing test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(with_slot, arguments, run_baseline, root, test, index, arguments)
                   for index, test in enumerate(tests)]
        for future in concurrent.futures.as_completed(futures):
            test, result, seconds = future.result()
            baseline[test] = result
            arguments.limits[test] = max(60, int(4 * seconds))
            print(f"[mutants] baseline {test}: {result} in {seconds:.0f} s", flush=True)

    results = []
    runnable = [row for row in rows if baseline[row["killing test"]] == "pass"]
    for row in rows:
        if row not in runnable:
            results.append((row, "not-run", 0.0))
    print(f"[mutants] {len(runnable)} rows, {arguments.jobs} at a time", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(with_slot, arguments, run_row, root, row, arguments) for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            row, status, seconds = future.result()
            results.append((row, status, seconds))
            print(f"[mutants] {row['id']:>3} {row['unit']:<12} {row['file']}:{row['line']} "
                  f"{status} ({seconds:.0f} s)", flush=True)

    results.sort(key=lambda item: int(item[0]["id"]))
    report = os.path.join(arguments.build_dir, "report.txt")
    counts = {}
    bad = []
    with open(report, "w", encoding="utf-8") as stream:
        for row, status, _ in results:
            counts[status] = counts.get(status, 0) + 1
            accepted = row.get("note", "").startswith(ACCEPTED_NOTES)
            if status != "killed" and not (status == "survived" and accepted):
                bad.append((row, status))
            stream.write(f"{row['id']},{row['unit']},{status},{row.get('note', '')}\n")
    summary = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"[mutants] {summary}; report in {report}")
    for row, status in bad:
        print(f"[mutants] not killed: {row['id']} {row['file']}:{row['line']} {status}: "
              f"{row['new text']}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
