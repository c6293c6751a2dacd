#!/usr/bin/env python3
import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TOP_TEST = "top/tb_top_2_profiles"

# LINE RULES
STATEMENT = r"^\s*((end else )?if \(|for \(|(assign )?[a-z_][a-z0-9_.]*(\[[^]]*\])* <?= .*;$)"
LEFT_OUT = r"rst_n|genvar|begin : |\$[a-z]+|\b(assert|assume|cover)\b"
CONDITION = r" (==|!=|<|<=|>|>=|&&|\|\|) |!(?=[\w(])|^1'b[01];$| \+ 1('b1)?\b"
CONTROL_NAME = (r"(^|[_.])(state|valid|enable|count|counter|ptr|pointer|lock|locked|reset|flush|ready|grant|request"
                r"|req|ack|busy|head|tail|done|start|pending)(_|\[|$)")

# OPERATORS
# The order is fixed. A replacement of None flips the constant. Only index-inc and if-invert see the whole line,
# the others see the right side of an assignment.
CONSTANT = r"(?<![\w'.\[])(1'b|')?[01](?![\w'.\]:])"
RESET_VALUE = r"^" + CONSTANT + r"(?=;$)"
OPERATORS = [
    ("eq-ne", r" == ", " != "), ("ne-eq", r" != ", " == "), ("lt-le", r" < ", " <= "), ("le-lt", r" <= ", " < "),
    ("gt-ge", r" > ", " >= "), ("ge-gt", r" >= ", " > "), ("add-sub", r" \+ ", " - "), ("sub-add", r" - ", " + "),
    ("and-or", r" & ", " | "), ("or-and", r" \| ", " & "), ("land-lor", r" && ", " || "),
    ("lor-land", r" \|\| ", " && "), ("xor-or", r" \^ ", " | "), ("not-drop", r"~(?=[\w(])", ""),
    ("lnot-drop", r"!(?=[\w(])", ""), ("const-flip", CONSTANT, None), ("reset-flip", RESET_VALUE, None),
    ("index-inc", r"\[([a-z_]\w*)\]", r"[\1 + 1]"), ("if-invert", r"\bif \((.*)\) begin$", r"if (!(\1)) begin"),
]


def flip(match):
    return match[0][:-1] + "10"[int(match[0][-1])]


def split(text):
    assignment = re.match(r"(.*?)( <?= )(.*)$", text)
    if assignment is None or re.match(r"(end else )?(if|for) \(", text):
        return "", "", text
    return assignment.groups()


def kind(text):
    target, assign, value = split(text)
    if not assign or re.search(CONDITION, value) or re.search(CONTROL_NAME, target.removeprefix("assign ")):
        return "control"
    return "data"


def faults(text):
    """Every operator that fits the line, with the line it gives."""
    target, assign, value = split(text)
    reset = assign == " <= " and re.match(RESET_VALUE, value)
    found = []
    for name, pattern, replacement in OPERATORS:
        if name == ("const-flip" if reset else "reset-flip"):
            continue
        whole = name in ("index-inc", "if-invert")
        new, count = re.subn(pattern, flip if replacement is None else replacement, text if whole else value, count=1)
        if count:
            found.append((name, new if whole else target + assign + new))
    return found


def added_lines(path, since):
    """Line numbers of path that are new or changed since the given revision."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout
    if not diff and subprocess.run(["git", "cat-file", "-e", f"{since}:{path}"], cwd=ROOT).returncode != 0:
        return None
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        numbers.update(range(int(start), int(start) + int(count or 1)))
    return numbers


def candidates(files, since=None):
    found = {}
    for path in files:
        lines = (ROOT / path).read_text().splitlines()
        end = next((number for number, line in enumerate(lines) if "// ASSERTIONS" in line), len(lines))
        new = added_lines(path, since) if since else None
        for number, line in enumerate(lines[:end], start=1):
            if since and new is not None and number not in new:
                continue
            if re.search(STATEMENT, line) and not re.search(LEFT_OUT, line) and faults(line.strip()):
                found[f"{path}:{number}"] = line.strip()
    return found


def owner(path):
    """The unit testbench with the shortest file list that names the file, and its first run."""
    lists = {unit: (unit / f"{unit.name}.f").read_text().split() for unit in sorted(ROOT.glob("dv/unit/*"))}
    units = [unit for unit in lists if path in lists[unit]]
    if not units:
        return "top", TOP_TEST
    unit = min(units, key=lambda unit: len(lists[unit]))
    runs = (unit / "tests.txt").read_text().splitlines()
    run = next(line.split() for line in runs if line.strip() and not line.startswith("#"))
    test = next((word[6:] for word in run if word.startswith("+TEST=")), "default")
    return unit.name, f"{unit.name}/{run[0]}_{run[1]}_{test}"


def main():
    parser = argparse.ArgumentParser(description="Draws RTL lines and adds their faults to the mutation table.")
    parser.add_argument("--seed", required=True, help="text repeated as the random source of shuf")
    parser.add_argument("--control", type=int, default=0, help="control lines to add")
    parser.add_argument("--data", type=int, default=0, help="data lines to add")
    parser.add_argument("--per-file", type=int, default=2, help="most rows of one RTL file in the table")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--since", help="draw only lines added or changed since this git revision")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    arguments = parser.parse_args()

    files = [name for name in (ROOT / "rtl/gdk_conc_default.f").read_text().split() if name.endswith(".sv")]
    lines = candidates(files, arguments.since)
    if arguments.list:
        print("\n".join(f"{key:32} {kind(text):8} {text}" for key, text in lines.items()))
        return 0

    # TABLE SO FAR
    table = ROOT / arguments.table
    text = table.read_text()
    rows = [line.split("\t") for line in text.splitlines() if re.match(r"M\d+\t", line)]
    taken = {(row[2], row[9]) for row in rows} | set(re.findall(r"^# left: M\d+ (\S+):(\d+)", text, re.MULTILINE))
    per_file = collections.Counter(row[2] for row in rows)
    number = max((int(found) for found in re.findall(r"^(?:# left: )?M(\d+)\b", text, re.MULTILINE)), default=0) + 1

    # DRAW
    shuffle = ["bash", "-c", 'shuf --random-source=<(yes "$1")', "draw", arguments.seed]
    order = subprocess.run(shuffle, input="\n".join(sorted(lines)) + "\n", capture_output=True, text=True, check=True)
    wanted = {"control": arguments.control, "data": arguments.data}
    added = []
    for key in order.stdout.split():
        path, line = key.rsplit(":", 1)
        if wanted[kind(lines[key])] == 0 or per_file[path] >= arguments.per_file:
            continue
        if (path, lines[key]) in taken or (path, line) in taken:
            continue
        wanted[kind(lines[key])] -= 1
        per_file[path] += 1

        # The row number turns through the operators that fit the line
        fitting = faults(lines[key])
        operator, new = fitting[number % len(fitting)]
        unit, test = owner(path)
        added.append("\t".join([f"M{number:02d}", unit, path, line, kind(lines[key]), operator, test, "-", "",
                                lines[key], new]))
        number += 1

    if any(wanted.values()) or not added:
        sys.exit(f"draw: not enough lines, {wanted['control']} control and {wanted['data']} data missing")
    draw = len(re.findall(r"^# draw ", text, re.MULTILINE)) + 1
    first, last = added[0].split("\t")[0], added[-1].split("\t")[0]
    with table.open("a") as output:
        scope = f", lines changed since {arguments.since}" if arguments.since else ""
        if arguments.per_file != parser.get_default("per_file"):
            scope += f", at most {arguments.per_file} rows a file"
        output.write(f"# draw {draw}: seed {arguments.seed}, {arguments.control} control and {arguments.data} data "
                     f"rows{scope}, {first} to {last}\n" + "\n".join(added) + "\n")
    print("\n".join(added))
    return 0


if __name__ == "__main__":
    sys.exit(main())
