#!/usr/bin/env python3
"""Draw mutant lines for the units of a units file and append them to the mutant table.

Candidate lines are the non-blank, non-comment, non-declaration lines of a unit's RTL files that
at least one operator below can change. Reset branches (if (!rst_ni)) are left out, because every
test kills them, and so are named generate conditions and loops (begin : name, genvar), which
only choose structure from parameters. A line is control when it names a state, valid, ready,
enable, fsm, flush, full, empty, count, pointer, grant, request, busy, last or lock signal, or
holds an if or case condition; every other line is datapath. Each class is shuffled once with shuf, whose random
source is a byte stream made from the seed, so the draw is reproducible. Lines are then taken
alternately from the two classes, control first, until the unit's share is reached.

Each line gets the operator at position (row id modulo the number that apply) among those of
OPERATORS that apply to it, in list order. Units already in the table are skipped, so a later
draw only adds rows.

With --since, the draw takes only lines that the commits after that revision added or changed,
as git blame of HEAD names them, leaving out lines whose last change is an --exclude commit. It
then covers units already in the table, splits --rows over the units in proportion to their
candidate lines (largest remainder), and alternates the odd share of control lines across units
so that half of the rows are control. Each such draw is appended to the draw record beside the
table, and a draw whose range and seed are already recorded is refused.
"""

import argparse
import csv
import hashlib
import os
import re
import subprocess
import sys
import tempfile

TABLE_HEADER = [
    "# Mutants: deliberate one-line bugs, each applied by dv/mutants/run.py to a copy of the",
    "# RTL tree in the build folder and run against its killing test. The sources are never",
    "# changed. Rows are drawn once by dv/mutants/draw.py and later draws only add rows. A row",
    "# leaves the table only if it does not build or its line is gone. An accepted survivor",
    "# carries waived: or equivalent: and its reason in the note column.",
]
COLUMNS = ["id", "unit", "file", "line", "old text", "new text", "killing test", "note"]

# Fixed operator list: (name, pattern, replacement). Binary operators need spaces around them,
# as the formatter writes them, so that <= and -> and packed ranges are not touched.
OPERATORS = [
    ("eq-to-ne", r" == ", " != "),
    ("ne-to-eq", r" != ", " == "),
    ("and-to-or", r" && ", " || "),
    ("or-to-and", r" \|\| ", " && "),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("ge-to-gt", r" >= ", " > "),
    ("bitand-to-bitor", r" & ", " | "),
    ("bitor-to-bitand", r" \| ", " & "),
    ("xor-to-or", r" \^ ", " | "),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("fill-zero-to-one", r"'0\b", "'1"),
    ("constant-plus-one", r"(?<![\w'.\[])(\d+)(?![\w'.])", None),
    ("negate-if", r"\bif \((.*)\)(\s*begin)?\s*$", None),
]

CONTROL_WORDS = re.compile(
    r"\w*(state|valid|ready|enable|fsm|flush|full|empty|count|pointer|grant|request|req|busy|"
    r"last|lock)\w*",
    re.IGNORECASE,
)
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|"
    r"parameter|localparam|typedef|import|export|module|endmodule|package|endpackage|function|"
    r"endfunction|task|endtask|interface|endinterface|modport|struct|union|enum|always_ff|"
    r"always_comb|always_latch|always|initial|generate|endgenerate|begin|end|else|endcase|`)\b"
)
ELSE_IF = re.compile(r"^\s*(end\s+)?else\s+if\b")
SKIPPED = re.compile(
    r"\$(error|fatal|warning|info|display)|\bassert\b|\bcover\b|\bif \(!rst_\w*\)|"
    r"begin\s*:\s*\w+|\bgenvar\b"
)


def code_part(text):
    """The text of a line before any comment."""
    return text.split("//", 1)[0].rstrip()


def apply_operator(name, pattern, replacement, text):
    """The line with the first match of one operator changed, or None when it does not apply."""
    code = code_part(text)
    comment = text[len(code):]
    if name == "constant-plus-one":
        match = re.search(pattern, code)
        if not match:
            return None
        value = str(int(match.group(1)) + 1)
        return code[: match.start(1)] + value + code[match.end(1):] + comment
    if name == "negate-if":
        match = re.search(pattern, code)
        if not match or code.count("(") != code.count(")"):
            return None
        return code[: match.start(1)] + "!(" + match.group(1) + ")" + code[match.end(1):] + comment
    new, count = re.subn(pattern, replacement, code, count=1)
    return new + comment if count else None


def applicable(text):
    return [operator for operator in OPERATORS if apply_operator(*operator, text) is not None]


def candidates(path):
    """(line number, text, is control) of every line that may be mutated."""
    lines = open(path, encoding="utf-8").read().split("\n")
    result = []
    in_block_comment = False
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if in_block_comment:
            in_block_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        code = code_part(stripped)
        if not code or SKIPPED.search(code):
            continue
        if DECLARATION.match(code) and not ELSE_IF.match(code):
            continue
        if not applicable(text):
            continue
        control = bool(CONTROL_WORDS.search(code)) or bool(re.search(r"\b(if|case)\s*\(", code))
        result.append((number, text, control))
    return result


def git(*arguments):
    return subprocess.run(["git", *arguments], capture_output=True, text=True, check=True).stdout


def changed_lines(path, since, excluded):
    """Line numbers of HEAD's file whose last change is after since and not an excluded commit."""
    output = git("blame", "--porcelain", f"{since}..HEAD", "--", path)
    boundary = set()
    owner = {}
    commit = None
    for text in output.split("\n"):
        header = re.match(r"^([0-9a-f]{40}) \d+ (\d+)", text)
        if header:
            commit = header.group(1)
            owner[int(header.group(2))] = commit
        elif text == "boundary":
            boundary.add(commit)
    return {number for number, commit in owner.items() if commit not in boundary | excluded}


def split_rows(total, weights):
    """Integer shares of total in proportion to weights, by largest remainder."""
    whole = sum(weights.values())
    if not whole:
        return {name: 0 for name in weights}
    exact = {name: total * weight / whole for name, weight in weights.items()}
    shares = {name: int(value) for name, value in exact.items()}
    order = sorted(weights, key=lambda name: (-(exact[name] - shares[name]), -weights[name]))
    for name in order[: total - sum(shares.values())]:
        shares[name] += 1
    return shares


def read_record(path):
    if not os.path.exists(path):
        return []
    return [line.split() for line in open(path, encoding="utf-8") if line.strip() and not line.startswith("#")]


def random_source(seed, directory):
    """A file of bytes that depends only on the seed, for shuf --random-source."""
    path = os.path.join(directory, "random.bin")
    with open(path, "wb") as stream:
        for block in range(1 << 14):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuffle(keys, source):
    if not keys:
        return []
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def read_units(path):
    """Units as (name, share, enabled, test, files) from a whitespace-separated file."""
    units = []
    for raw in open(path, encoding="utf-8"):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 5:
            sys.exit(f"draw: {path}: a unit needs name, share, ci, test and files: {line}")
        name, share, enabled, test = fields[:4]
        units.append((name, int(share), enabled == "yes", test, fields[4:]))
    return units


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, encoding="utf-8", newline="") as stream:
        rows = [line for line in stream if not line.startswith("#")]
    return list(csv.DictReader(rows))


def write_table(path, rows):
    with open(path, "w", encoding="utf-8", newline="") as stream:
        stream.write("\n".join(TABLE_HEADER) + "\n")
        writer = csv.DictWriter(stream, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--units", help="units file: name share ci test files...")
    parser.add_argument("--table", required=True, help="mutant table to create or extend")
    parser.add_argument("--seed", default="jigsaw-roc", help="seed of the random source")
    parser.add_argument("--header-only", action="store_true", help="write an empty table")
    parser.add_argument("--since", help="draw only lines changed after this revision")
    parser.add_argument("--exclude", action="append", default=[],
                        help="with --since, leave out lines last changed by this commit")
    parser.add_argument("--rows", type=int, help="with --since, rows of the draw over all units")
    arguments = parser.parse_args()

    if arguments.header_only:
        write_table(arguments.table, [])
        print(f"draw: wrote the empty table {arguments.table}")
        return

    if not arguments.units:
        parser.error("--units is needed to draw")
    if arguments.since and not arguments.rows:
        parser.error("--since needs --rows")
    if (arguments.exclude or arguments.rows) and not arguments.since:
        parser.error("--exclude and --rows only go with --since")
    rows = read_table(arguments.table)
    drawn_units = {row["unit"] for row in rows}
    used = {(row["file"], row["line"]) for row in rows}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    units = read_units(arguments.units)
    first_id = next_id

    # Lines of a --since draw, checked against the draw record
    changed = None
    record = os.path.join(os.path.dirname(os.path.abspath(arguments.table)), "draws.txt")
    if arguments.since:
        since = git("rev-parse", "--short", arguments.since).strip()
        excluded = {git("rev-parse", name).strip() for name in arguments.exclude}
        excluded_short = ",".join(sorted(git("rev-parse", "--short", name).strip()
                                         for name in arguments.exclude)) or "-"
        files = [path for unit in units for path in unit[4]]
        if subprocess.run(["git", "diff", "--quiet", "HEAD", "--", *files]).returncode:
            sys.exit("draw: commit the unit files first, as --since reads them from HEAD")
        for entry in read_record(record):
            if entry[1:4] == [since, excluded_short, arguments.seed]:
                sys.exit(f"draw: a draw since {since} with that seed is already recorded in {record}")
        changed = {path: changed_lines(path, since, excluded) for path in files}
        head = git("rev-parse", "--short", "HEAD").strip()
        print(f"draw: lines changed after {since} up to {head}, without {excluded_short}")

    with tempfile.TemporaryDirectory() as directory:
        source = random_source(arguments.seed, directory)
        # Candidate lines of every unit to draw
        pools = {}
        for name, share, _, test, files in units:
            if changed is None and name in drawn_units:
                print(f"draw: {name} is already in the table, left as it is")
                continue
            lines = {}
            for path in files:
                for number, text, control in candidates(path):
                    if changed is not None and number not in changed[path]:
                        continue
                    if (path, str(number)) not in used:
                        lines[f"{path}:{number}"] = (path, number, text, control)
            pools[name] = (share, test, lines)

        # Shares and control counts of a --since draw
        shares = {name: pool[0] for name, pool in pools.items()}
        control_counts = {}
        if changed is not None:
            shares = split_rows(arguments.rows, {name: len(pool[2]) for name, pool in pools.items()})
            odd_to_control = True
            for name in pools:
                control_counts[name] = shares[name] // 2
                if shares[name] % 2:
                    control_counts[name] += odd_to_control
                    odd_to_control = not odd_to_control

        for name, (_, test, lines) in pools.items():
            share = shares[name]
            control = shuffle(sorted(k for k, v in lines.items() if v[3]), source)
            datapath = shuffle(sorted(k for k, v in lines.items() if not v[3]), source)
            print(f"draw: {name}: {len(control)} control and {len(datapath)} datapath lines, "
                  f"{share} rows")

            # Alternate the classes, starting with the larger count
            picked = []
            wanted = control_counts.get(name, (share + 1) // 2)
            control_first = wanted >= share - wanted
            while len(picked) < share and (control or datapath):
                take_control = (len(picked) % 2 == 0) == control_first
                queue = control if (take_control and control) or not datapath else datapath
                picked.append(queue.pop(0))
            if len(picked) < share:
                print(f"draw: {name}: only {len(picked)} lines for a share of {share}")

            for key in picked:
                path, number, text, _ = lines[key]
                operators = applicable(text)
                operator = operators[next_id % len(operators)]
                new_text = apply_operator(*operator, text)
                rows.append({
                    "id": str(next_id),
                    "unit": name,
                    "file": path,
                    "line": str(number),
                    "old text": text.strip(),
                    "new text": new_text.strip(),
                    "killing test": test,
                    "note": "",
                })
                print(f"draw: {next_id} {path}:{number} {operator[0]}: {new_text.strip()}")
                next_id += 1

    write_table(arguments.table, rows)
    print(f"draw: {arguments.table} holds {len(rows)} rows")

    # Record a --since draw
    if changed is not None:
        drawn = [row["id"] for row in rows if int(row["id"]) >= first_id]
        new_record = not os.path.exists(record)
        with open(record, "a", encoding="utf-8") as stream:
            if new_record:
                stream.write("# Draws over changed lines: head, since, excluded commits, seed, rows\n")
            stream.write(f"{head} {since} {excluded_short} {arguments.seed} {','.join(drawn) or '-'}\n")
        print(f"draw: recorded in {record}")


if __name__ == "__main__":
    main()
