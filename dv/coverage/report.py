#!/usr/bin/env python3
import argparse
import re
import sys
from collections import Counter
from pathlib import Path

RECORDS = {"DA": re.compile(r"^(\d+),(\d+)(,\S+)?$"), "BRDA": re.compile(r"^(\d+),(\d+),([^,]+),(\d+|-)$")}
COVER = re.compile(r"^COVER (\S+) (\d+)$")
EXCLUSION = re.compile(r"^(rtl/\S+\.sv)\s+(\d+)(?:-(\d+))?\s+(\S+)\s+(\S.*)$")
UNDERLINE = re.compile(r"^[-=~^]{3,}$")


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(2)


def stripped(path):
    return [line.strip() for line in path.read_text(errors="replace").splitlines()]


def entries(path):
    numbered = enumerate(stripped(path), start=1)
    return [(number, line) for number, line in numbered if line and not line.startswith("#")]


# LCOV DATA
# The totals in the file (LF, LH, BRF, BRH) are not read, because the points are counted from the records.
def read_info(path, root):
    files, points = {}, None
    for number, line in enumerate(stripped(path), start=1):
        key, _, value = line.partition(":")
        match = RECORDS[key].match(value) if key in RECORDS else None
        if key == "SF":
            source = Path(value)
            if source.is_absolute() and source.resolve().is_relative_to(root):
                source = source.resolve().relative_to(root)
            points = files.setdefault(source.as_posix(), (Counter(), Counter()))
        elif key == "end_of_record":
            points = None
        elif not line or key == "TN":
            continue
        elif points is None:
            fail(f"{path}:{number}: record outside a source file: {line}")
        elif match and key == "DA":
            points[0][(int(match[1]),)] += int(match[2])
        elif match:
            points[1][(int(match[1]), match[2], match[3])] += 0 if match[4] == "-" else int(match[4])
        elif key not in ("LF", "LH", "BRF", "BRH"):
            fail(f"{path}:{number}: cannot parse {line}")
    return files


# EXCLUSIONS
# The word must stand on the first line of the range, because an exclusion that has moved would hide another line.
def exclude(path, root, files):
    excluded = []
    for number, line in entries(path):
        match = EXCLUSION.match(line) or fail(f"{path}:{number}: cannot parse {line}")
        name, first, last, anchor, reason = match.groups()
        first, last = int(first), int(last or first)
        if last < first or not (root / name).is_file():
            fail(f"{path}:{number}: no lines {first}-{last} in {name}")
        text = (root / name).read_text().splitlines()
        if last > len(text) or anchor not in text[first - 1]:
            fail(f"{path}:{number}: line {first} of {name} no longer holds {anchor}, so the exclusion has moved")

        counts = []
        for points in files.get(name, ({}, {})):
            inside = [key for key in points if first <= key[0] <= last]
            for key in inside:
                del points[key]
            counts.append(len(inside))
        excluded.append((name, first, last, reason, *counts))
    return excluded


# COVER POINTS
def count_points(logs):
    hits = Counter()
    for log in logs:
        for number, line in enumerate(stripped(log), start=1):
            if line.startswith("COVER"):
                match = COVER.match(line) or fail(f"{log}:{number}: cannot parse {line}")
                hits[match[1]] += int(match[2])
    return hits


# Bullet items up to the next heading
def known_issues(readme):
    lines = stripped(readme) + [""]
    headings = [index for index in range(len(lines) - 1) if UNDERLINE.match(lines[index + 1])]
    start = next((index for index in headings if lines[index] == "Known issues"), None)
    if start is None:
        fail(f"{readme} has no Known issues section")
    end = next((index for index in headings if index > start + 1), len(lines))
    return re.split(r"^- ", "\n".join(lines[start + 2:end]), flags=re.M)[1:]


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(name, hit_lines, lines, hit_branches, branches):
    return (f"{name:30} {lines:>8} {hit_lines:>8} {percent(hit_lines, lines):6.1f}"
            f"  {branches:>8} {hit_branches:>8} {percent(hit_branches, branches):6.1f}")


def coverage_table(measured, rtl, excluded, runs):
    report = [f"Line and branch coverage of rtl/, merged over {runs} runs", "",
              f"{'File':30} {'Lines':>8} {'Hit':>8} {'%':>6}  {'Branches':>8} {'Hit':>8} {'%':>6}"]
    totals = [0, 0, 0, 0]
    for name in sorted(set(measured) | set(rtl)):
        if name not in measured:
            report.append(f"{name:30} {'no coverage points':>24}")
            continue
        counts = [count for points in measured[name] for count in (sum(map(bool, points.values())), len(points))]
        totals = [total + count for total, count in zip(totals, counts)]
        report.append(row(name, *counts))
    report += [row("Total", *totals), "", "Excluded points", "",
               f"{'File':30} {'Lines':>11} {'Lines':>8} {'Branches':>8}  Reason"]
    for name, first, last, reason, lines, branches in excluded:
        report.append(f"{name:30} {f'{first}-{last}':>11} {lines:>8} {branches:>8}  {reason}")
    return report, totals


def cover_table(expected, hits, issues, runs):
    waived = [name for name in expected if any(re.search(rf"\b{re.escape(name)}\b", issue) for issue in issues)]
    report = ["", f"Cover points over {runs} runs", ""]
    for name in expected:
        note = "" if hits[name] else "  known issue" if name in waived else "  NOT HIT"
        report.append(f"  {name:40} {hits[name]:>10}{note}")
    unlisted = sorted(set(hits) - set(expected))
    if unlisted:
        report += ["", "Points printed by the runs but not in the list: " + ", ".join(unlisted)]
    return report, [name for name in expected if not hits[name] and name not in waived]


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL and the cover points.")
    parser.add_argument("--root", default=".")
    for name in ("--info", "--runs", "--exclusions", "--points", "--readme", "--output"):
        parser.add_argument(name, required=True)
    parser.add_argument("--filelist", action="append", required=True, help="RTL file list, once per list")
    for name in ("--line-limit", "--branch-limit"):
        parser.add_argument(name, type=float, required=True)
    arguments = parser.parse_args()

    root = Path(arguments.root).resolve()
    for path in (arguments.info, arguments.exclusions, arguments.points, arguments.readme, *arguments.filelist):
        if not (root / path).is_file():
            fail(f"no {path}")
    files = read_info(root / arguments.info, root)
    excluded = exclude(root / arguments.exclusions, root, files)
    points = entries(root / arguments.points)
    for number, line in points:
        if not re.fullmatch(r"[a-z0-9_]+", line):
            fail(f"{arguments.points}:{number}: cannot parse {line}")
    expected = [line for _, line in points]
    logs = sorted((root / arguments.runs).glob("*/*.log"))
    data = sorted((root / arguments.runs).glob("*/*.dat"))
    if not logs or not data:
        fail(f"no run logs or coverage data under {arguments.runs}")
    rtl = sorted({line for filelist in arguments.filelist for line in stripped(root / filelist)
                  if line.startswith("rtl/") and line.endswith(".sv")})

    # LINES AND BRANCHES
    stale = [f"{name} {first}-{last}" for name, first, last, _, lines, branches in excluded if not lines + branches]
    if stale:
        fail(f"exclusions that match no coverage point: {', '.join(stale)}")
    measured = {name: points for name, points in files.items() if name.startswith("rtl/")}
    if not measured:
        fail(f"{arguments.info} holds no file under rtl/")
    report, totals = coverage_table(measured, rtl, excluded, len(data))

    # COVER POINTS
    hits = count_points(logs)
    points, missing = cover_table(expected, hits, known_issues(root / arguments.readme), len(logs))
    report += points

    # VERDICT
    line_percent, branch_percent = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    problems = []
    if line_percent < arguments.line_limit:
        problems.append(f"line coverage {line_percent:.1f}% is below {arguments.line_limit:g}%")
    if branch_percent < arguments.branch_limit:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {arguments.branch_limit:g}%")
    if missing:
        problems.append(f"{len(missing)} cover points not hit: {', '.join(missing)}")
    verdict = [f"FAIL: {problem}" for problem in problems] or ["PASS: coverage limits met and every cover point hit"]
    report += [""] + verdict

    text = "\n".join(report) + "\n"
    (root / arguments.output).write_text(text)
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
