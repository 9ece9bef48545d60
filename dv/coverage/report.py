#!/usr/bin/env python3
# Coverage report

import argparse
import fnmatch
import glob
import math
import os
import re
import subprocess
import sys
import time
from collections import defaultdict

UNITS = (("rtl/matrix/", "matrix"), ("rtl/periph/", "periph"), ("rtl/lib/", "lib"))
CHECKER_FOLDER = "rtl/sva/"
HOLES_SHOWN = 15


def read_waivers(path):
    waivers = {"skip": [], "exclude": [], "cover": []}
    problems = []
    for number, raw in enumerate(open(path, encoding="utf-8"), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        kind = fields[0]
        if kind == "cover":
            parts = text.split(None, 3)
            if len(parts) < 4 or parts[2] not in ("required", "optional"):
                problems.append(f"{path}:{number}: cover needs a name, required or optional, and a reason")
                continue
            waivers["cover"].append({"name": parts[1], "required": parts[2] == "required",
                                     "reason": parts[3], "line": number})
        elif kind in ("skip", "exclude"):
            if len(fields) < 3:
                problems.append(f"{path}:{number}: {kind} needs a target and a reason")
                continue
            waivers[kind].append({"target": fields[1], "reason": fields[2], "line": number, "used": 0})
        else:
            problems.append(f"{path}:{number}: unknown kind {kind}")
    return waivers, problems


def failing_scenarios(log_path):
    """Scenarios that a top-level harness run reports as failed, in order."""
    failing = []
    if os.path.isfile(log_path):
        for line in open(log_path, encoding="utf-8", errors="replace"):
            match = re.match(r"^=== (\S+): FAIL,", line)
            if match and match.group(1) not in failing:
                failing.append(match.group(1))
    return failing


def parse_exclusion(target):
    """File and line range of an exclude target: FILE, FILE:LINE or FILE:FIRST-LAST."""
    if ":" not in target:
        return target, 1, 1 << 30
    name, lines = target.rsplit(":", 1)
    first, _, last = lines.partition("-")
    return name, int(first), int(last or first)


def read_file_list(path):
    files = []
    for raw in open(path, encoding="utf-8"):
        text = raw.strip()
        if text and not text.startswith(("#", "//", "-", "+")):
            files.append(os.path.normpath(text))
    return files


def read_result(path):
    result = {"build": None, "seeds": []}
    for raw in open(path, encoding="utf-8"):
        fields = raw.split()
        if fields and fields[0] == "build":
            result["build"] = fields[1]
        elif fields and fields[0] == "seed":
            result["seeds"].append({"seed": fields[1], "code": int(fields[2]), "seconds": int(fields[3]),
                                    "part": fields[4] if len(fields) > 4 else "all"})
    return result


def seed_state(code):
    if code == 0:
        return "pass"
    if code == 1:
        return "fail"
    if code in (124, 137):
        return "timeout"
    return "crash"


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for raw in open(path, encoding="utf-8", errors="replace"):
        match = pattern.match(raw.rstrip("\n"))
        if match:
            fields = parse_key(match.group(1))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def line_set(text):
    lines = set()
    for part in filter(None, (text or "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def unit_of(name):
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    return "top"


def percent(hit, total):
    """Share in percent, rounded down so that a figure short of complete never shows 100.0."""
    return math.floor(1000.0 * hit / total) / 10.0 if total else 0.0


def figure_text(hit, total):
    if total == 0:
        return f"{'-':>17}"
    return f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%"


def source_line(name, number):
    try:
        with open(name, encoding="utf-8") as stream:
            for index, text in enumerate(stream, 1):
                if index == number:
                    return text.strip()
    except OSError:
        pass
    return ""


def find_cover_properties():
    """Every labelled cover property of the checkers, as module.label."""
    found = {}
    pattern = re.compile(r"(\w+)\s*:\s*cover\s+property")
    for path in sorted(glob.glob(CHECKER_FOLDER + "*.sv")):
        text = open(path, encoding="utf-8").read()
        module = os.path.splitext(os.path.basename(path))[0]
        for match in pattern.finditer(text):
            found[f"{module}.{match.group(1)}"] = f"{path}:{text.count(chr(10), 0, match.start()) + 1}"
    return found


def read_plan_cover_points(path):
    """Rows of the test plan's cover point table: (point, scenario patterns)."""
    rows = []
    if not os.path.isfile(path):
        return rows
    lines = open(path, encoding="utf-8").read().split("\n")
    try:
        start = lines.index("Cover points")
    except ValueError:
        return rows
    point = None
    in_table = False
    for text in lines[start + 2:]:
        if text.startswith(".. list-table::"):
            in_table = True
            continue
        if text and not text.startswith(" "):
            if in_table:
                break
            continue
        stripped = text.strip()
        if stripped.startswith("* - "):
            point = stripped[4:]
        elif stripped.startswith("- ") and point is not None:
            patterns = re.findall(r"``([^`]+)``", stripped)
            if point != "cover point":
                rows.append((point, patterns))
            point = None
    return rows


def read_scenarios(build_dir, tests):
    """Scenario verdicts from the run logs of the tests, by name."""
    verdicts = defaultdict(list)
    pattern = re.compile(r"^=== (\S+): (PASS|FAIL)")
    paths = [path for test in tests for path in glob.glob(os.path.join(build_dir, test, "run-*.log"))]
    for path in paths:
        for raw in open(path, encoding="utf-8", errors="replace"):
            match = pattern.match(raw)
            if match:
                verdicts[match.group(1)].append(match.group(2))
    return verdicts


def main():
    parser = argparse.ArgumentParser(description="Merge and report line, branch and cover-point counts")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--merge-tool", default="verilator_coverage")
    parser.add_argument("--known-issues", default="")
    parser.add_argument("--test-plan", default="doc/test_plan.rst")
    parser.add_argument("--tests", nargs="*", default=[])
    arguments = parser.parse_args()
    build_dir = arguments.build_dir
    fatal = []
    warnings = []

    # Read the waivers
    waivers, problems = read_waivers(arguments.waivers)
    fatal.extend(problems)
    known = set()
    if arguments.known_issues and os.path.isfile(arguments.known_issues):
        for raw in open(arguments.known_issues, encoding="utf-8"):
            fields = raw.split()
            if fields and not fields[0].startswith("#"):
                known.add(fields[0])

    # Collect each test's runs and data files
    data_files = []
    failed_tests = []
    print(f"[coverage] {'test':<40} {'build':>6} {'seeds':>14} {'run':>6}  result")
    for test in arguments.tests:
        result_path = os.path.join(build_dir, test + ".result")
        if not os.path.isfile(result_path):
            fatal.append(f"{test}: no result, the run did not finish")
            continue
        result = read_result(result_path)
        if result["build"] == "no-build":
            fatal.append(f"{test}: the build failed, see {os.path.join(build_dir, test, 'build.log')}")
            print(f"[coverage] {test:<40} {'failed':>6}")
            continue
        states = []
        for run in result["seeds"]:
            state = seed_state(run["code"])
            prefix = os.path.join(build_dir, test, f"seed-{run['seed']}-{run['part']}")
            where = f"{test} seed {run['seed']}" + (f" {run['part']}" if run["part"] != "all" else "")
            files = sorted(glob.glob(prefix + ".dat") + glob.glob(prefix + "-*.dat"))
            if state in ("timeout", "crash"):
                fatal.append(f"{where}: {state} (exit {run['code']})")
            elif not files:
                fatal.append(f"{where}: {state}, and no coverage data was written")
            if state == "fail":
                log = os.path.join(build_dir, test, f"run-{run['seed']}-{run['part']}.log")
                failing = failing_scenarios(log)
                listed = test in known or (bool(failing) and all(f"{test}:{name}" in known for name in failing))
                if failing:
                    where += " (" + ", ".join(failing) + ")"
                failed_tests.append((where, listed))
            data_files.extend(files)
            states.append(state)
        seeds = " ".join(sorted(set(run["seed"] for run in result["seeds"]), key=int))
        seconds = sum(run["seconds"] for run in result["seeds"])
        summary = ", ".join(sorted(set(states))) or "no run"
        print(f"[coverage] {test:<40} {result['build'] + 's':>6} {seeds:>14} {str(seconds) + 's':>6}  {summary}")

    # Merge every data file, and write the annotated sources and an lcov file beside it
    merged = os.path.join(build_dir, "merged.dat")
    if os.path.isfile(merged):
        os.remove(merged)
    if data_files:
        print(f"[coverage] merging {len(data_files)} data files")
        list_path = os.path.join(build_dir, "data_files.txt")
        with open(list_path, "w", encoding="utf-8") as stream:
            stream.write("\n".join(data_files) + "\n")
        command = [arguments.merge_tool, "--write", merged] + data_files
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0 or not os.path.isfile(merged):
            fatal.append("the coverage data could not be merged")
        else:
            annotated = os.path.join(build_dir, "annotated")
            subprocess.run([arguments.merge_tool, "--annotate", annotated, "--annotate-all", merged],
                           stdout=subprocess.DEVNULL)
            subprocess.run([arguments.merge_tool, "--write-info", os.path.join(build_dir, "merged.info"),
                            merged], stdout=subprocess.DEVNULL)
    else:
        fatal.append("no coverage data at all")

    points = read_points(merged) if os.path.isfile(merged) else []

    # Keep the design's own files and drop the excluded lines
    rtl_files = [name for name in read_file_list(arguments.rtl_list) if not name.startswith(CHECKER_FOLDER)]
    rtl_set = set(rtl_files)
    exclusions = [(parse_exclusion(item["target"]), item) for item in waivers["exclude"]]
    for (name, _, _), item in exclusions:
        if name not in rtl_set:
            fatal.append(f"{arguments.waivers}:{item['line']}: {name} is not a design file")

    def excluded(name, number):
        for (target, first, last), item in exclusions:
            if target == name and first <= number <= last:
                item["used"] += 1
                return True
        return False

    # Fold the instances of each point together: a point is hit when any instance hit it
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    covers = defaultdict(int)
    for point in points:
        name = os.path.normpath(point.get("f", ""))
        kind = point.get("t")
        if kind == "user":
            module = os.path.splitext(os.path.basename(name))[0]
            covers[f"{module}.{point.get('o')}"] += point["count"]
            continue
        if name not in rtl_set:
            continue
        number = int(point.get("l", 0))
        spanned = line_set(point.get("S")) or {number}
        if point.get("o") != "block":
            if not excluded(name, number):
                key = (number, int(point.get("n", 0)), point.get("o"))
                branches[name][key] += point["count"]
        for line in spanned:
            if not excluded(name, line):
                lines[name][line] = max(lines[name][line], point["count"])

    # Figures per file and per unit
    totals = defaultdict(lambda: [0, 0, 0, 0])
    rows = []
    for name in rtl_files:
        line_hit = sum(1 for count in lines[name].values() if count)
        branch_hit = sum(1 for count in branches[name].values() if count)
        figures = (line_hit, len(lines[name]), branch_hit, len(branches[name]))
        rows.append((name, figures))
        for group in (unit_of(name), "total"):
            for index in range(4):
                totals[group][index] += figures[index]

    report = []

    def say(text=""):
        report.append(text)
        print(text)

    say()
    whole_files = {name for (name, first, last), _ in exclusions if first == 1 and last == 1 << 30}
    say(f"{'file':<44} {'lines':>17} {'branches':>17}")
    for name, (line_hit, line_total, branch_hit, branch_total) in rows:
        if name in whole_files:
            say(f"{name:<44} {'excluded':>17}")
        elif line_total == 0:
            say(f"{name:<44} {'no counted code':>17}")
        else:
            say(f"{name:<44} {figure_text(line_hit, line_total)} {figure_text(branch_hit, branch_total)}")
    say()
    say(f"{'unit':<44} {'lines':>17} {'branches':>17}")
    for group in ("matrix", "periph", "lib", "top", "total"):
        line_hit, line_total, branch_hit, branch_total = totals[group]
        label = {"top": "top (rtl/jr_top.sv, rtl/pkg)", "total": "total"}.get(group, "rtl/" + group)
        say(f"{label:<44} {figure_text(line_hit, line_total)} {figure_text(branch_hit, branch_total)}")

    # Largest holes: runs of uncovered lines, biggest first
    holes = []
    for name, counts in lines.items():
        missed = sorted(line for line, count in counts.items() if count == 0)
        run = []
        for line in missed + [None]:
            if run and (line is None or line - run[-1] > 2 or any(
                    counts.get(between, 0) for between in range(run[-1] + 1, line))):
                holes.append((len(run), name, run[0], run[-1]))
                run = []
            if line is not None:
                run.append(line)
    holes.sort(key=lambda hole: (-hole[0], hole[1], hole[2]))
    with open(os.path.join(build_dir, "holes.txt"), "w", encoding="utf-8") as stream:
        for size, name, first, last in holes:
            where = f"{name}:{first}" + (f"-{last}" if last != first else "")
            stream.write(f"{size:4} {where:<44} {source_line(name, first)}\n")
    missed_branches = []
    for name, keys in branches.items():
        for (number, column, comment), count in keys.items():
            if count == 0:
                missed_branches.append((name, number, comment))
    missed_branches.sort()
    with open(os.path.join(build_dir, "branches_missed.txt"), "w", encoding="utf-8") as stream:
        for name, number, comment in missed_branches:
            stream.write(f"{name}:{number} {comment}: {source_line(name, number)}\n")
    say()
    say(f"Largest holes ({len(holes)} in all, every one in {os.path.join(build_dir, 'holes.txt')}):")
    for size, name, first, last in holes[:HOLES_SHOWN]:
        where = f"{name}:{first}" + (f"-{last}" if last != first else "")
        say(f"  {size:3} lines  {where:<40} {source_line(name, first)[:70]}")

    say()
    say(f"Branch arms never taken ({len(missed_branches)} in all, every one in "
        f"{os.path.join(build_dir, 'branches_missed.txt')}):")
    for name, number, comment in missed_branches[:HOLES_SHOWN]:
        where = f"{name}:{number}"
        say(f"  {comment:<9} {where:<40} {source_line(name, number)[:70]}")

    # Cover properties of the checkers
    properties = find_cover_properties()
    cover_waivers = {item["name"]: item for item in waivers["cover"]}
    for name in cover_waivers:
        if name not in properties:
            fatal.append(f"{arguments.waivers}: cover {name} names no cover property of {CHECKER_FOLDER}")
    say()
    say("Cover properties of the checkers:")
    for name, where in properties.items():
        count = covers.get(name, 0)
        state = "hit" if count else ("never elaborated" if name not in covers else "never hit")
        waiver = cover_waivers.get(name)
        mark = "required" if waiver and waiver["required"] else "optional"
        say(f"  {name:<44} {count:>9}  {state:<16} {mark}  ({where})")
        if not count and waiver and waiver["required"]:
            fatal.append(f"required cover property {name} was never hit")

    # Test plan cover points, confirmed by the directed checks of their scenarios
    verdicts = read_scenarios(build_dir, arguments.tests)
    plan = read_plan_cover_points(arguments.test_plan)
    if plan:
        say()
        say("Test plan cover points (a scenario fails when its directed check misses the point):")
        for point, patterns in plan:
            names = sorted({name for pattern in patterns for name in verdicts
                            if fnmatch.fnmatchcase(name, pattern)})
            failing = [name for name in names if "FAIL" in verdicts[name]]
            if not names:
                state = "not run"
            elif failing:
                state = "not confirmed, failed: " + " ".join(failing)
            else:
                state = "confirmed"
            say(f"  {point[:72]:<72} {state}")

    # Exclusions and skipped tests
    say()
    say("Exclusions:")
    for (name, first, last), item in exclusions:
        say(f"  {item['target']:<44} {item['reason']}")
        if item["used"] == 0 and name not in whole_files:
            warnings.append(f"{arguments.waivers}:{item['line']}: exclusion {item['target']} matches no counted line")
    for item in waivers["skip"]:
        say(f"  skipped {item['target']:<36} {item['reason']}")

    # Tests that failed their own checks
    if failed_tests:
        say()
        for where, listed in failed_tests:
            note = "known issue" if listed else "FAILED, not a known issue"
            say(f"[coverage] {where} failed its checks ({note}); its counts are included")

    # Verdict
    say()
    line_hit, line_total, branch_hit, branch_total = totals["total"]
    line_figure = percent(line_hit, line_total)
    branch_figure = percent(branch_hit, branch_total)
    for label, figure, hit, total in (("lines", line_figure, line_hit, line_total),
                                      ("branches", branch_figure, branch_hit, branch_total)):
        verdict = "MET" if total and figure >= arguments.goal else "MISSED"
        say(f"[coverage] {label} {figure:.1f}% ({hit} of {total}), goal {arguments.goal:g}%: {verdict}")
    start_path = os.path.join(build_dir, "start")
    if os.path.isfile(start_path):
        elapsed = int(time.time()) - int(open(start_path, encoding="utf-8").read().strip() or 0)
        say(f"[coverage] {elapsed // 60} min {elapsed % 60} s from the first build to this report")
    with open(os.path.join(build_dir, "summary.txt"), "w", encoding="utf-8") as stream:
        stream.write("\n".join(report) + "\n")

    for text in warnings:
        print(f"[coverage] warning: {text}")
    if fatal:
        print()
        for text in fatal:
            print(f"[coverage] ERROR: {text}")
        print("[coverage] the coverage run is incomplete, so its figures do not stand")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
