#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

DA = re.compile(r"^(\d+),(\d+)(,\S+)?$")
BRDA = re.compile(r"^(\d+),(\d+),([^,]+),(\d+|-)$")
COVER = re.compile(r"^COVER (\S+) (\d+)$")
EXCLUSION = re.compile(r"^(rtl/\S+\.sv)\s+(\d+)(?:-(\d+))?\s+(\S+)\s+(\S.*)$")


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(2)


# LCOV DATA
def read_info(path, root):
    files = {}
    current = None
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        key, _, value = line.partition(":")
        where = f"{path}:{number}"
        if not line or key == "TN":
            continue
        if key == "SF":
            source = Path(value)
            if source.is_absolute():
                source = source.resolve().relative_to(root) if source.resolve().is_relative_to(root) else source
            current = files.setdefault(source.as_posix(), {"lines": {}, "branches": {}})
        elif key == "end_of_record":
            current = None
        elif current is None:
            fail(f"{where}: record outside a source file: {line}")
        elif key == "DA" and DA.match(value):
            number_text, hits = DA.match(value).group(1, 2)
            lines = current["lines"]
            lines[int(number_text)] = lines.get(int(number_text), 0) + int(hits)
        elif key == "BRDA" and BRDA.match(value):
            number_text, block, branch, hits = BRDA.match(value).groups()
            branches = current["branches"]
            key = (int(number_text), block, branch)
            branches[key] = branches.get(key, 0) + (0 if hits == "-" else int(hits))
        elif key in ("BRF", "BRH", "LF", "LH"):
            # Totals are counted here from the records, so the tool's own sums are not read.
            continue
        else:
            fail(f"{where}: cannot parse {line}")
    return files


# EXCLUSIONS
def read_exclusions(path, root):
    """One exclusion a line: an RTL file, a line range, a word of its first line and the reason."""
    exclusions = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match:
            fail(f"{path}:{number}: cannot parse {line}")
        name, first, last, anchor, reason = match.groups()
        first = int(first)
        last = int(last or first)
        source = root / name
        if last < first or not source.is_file():
            fail(f"{path}:{number}: no lines {first}-{last} in {name}")
        text = source.read_text().splitlines()
        if last > len(text) or anchor not in text[first - 1]:
            fail(f"{path}:{number}: line {first} of {name} no longer holds {anchor}, so the exclusion has moved")
        exclusions.append((name, first, last, reason))
    return exclusions


def apply_exclusions(files, exclusions):
    """Drops the excluded records and gives the line and branch points each exclusion took."""
    taken = []
    for name, first, last, _ in exclusions:
        records = files.get(name, {"lines": {}, "branches": {}})
        lines = [number for number in records["lines"] if first <= number <= last]
        branches = [key for key in records["branches"] if first <= key[0] <= last]
        for number in lines:
            del records["lines"][number]
        for key in branches:
            del records["branches"][key]
        taken.append((len(lines), len(branches)))
    return taken


# COVER POINTS
def read_points(path):
    names = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        if not re.fullmatch(r"[a-z0-9_]+", line):
            fail(f"{path}:{number}: cannot parse {line}")
        names.append(line)
    return names


def count_points(logs):
    hits = {}
    for log in logs:
        for number, raw in enumerate(log.read_text(errors="replace").splitlines(), start=1):
            if not raw.startswith("COVER"):
                continue
            match = COVER.match(raw.strip())
            if not match:
                fail(f"{log}:{number}: cannot parse {raw.strip()}")
            hits[match.group(1)] = hits.get(match.group(1), 0) + int(match.group(2))
    return hits


def known_issues(readme):
    """The bullet items of the README's known-issues section."""
    lines = readme.read_text().splitlines()
    underline = re.compile(r"^[-=~^]{3,}$")
    for index in range(len(lines) - 1):
        if lines[index].strip() != "Known issues" or not underline.match(lines[index + 1].strip()):
            continue
        items = []
        for number in range(index + 2, len(lines)):
            line = lines[number].strip()
            if number + 1 < len(lines) and underline.match(lines[number + 1].strip()):
                break
            if line.startswith("- "):
                items.append(line[2:])
            elif line and items:
                items[-1] += " " + line
        return items
    fail(f"{readme} has no Known issues section")


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(name, counts):
    hit_lines, lines, hit_branches, branches = counts
    return (
        f"{name:30} {lines:>8} {hit_lines:>8} {percent(hit_lines, lines):6.1f}"
        f"  {branches:>8} {hit_branches:>8} {percent(hit_branches, branches):6.1f}"
    )


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL and the cover points.")
    parser.add_argument("--root", default=".")
    parser.add_argument("--info", required=True, help="merged lcov data")
    parser.add_argument("--runs", required=True, help="folder of the coverage runs and their logs")
    parser.add_argument("--exclusions", required=True, help="list of the excluded RTL lines with their reasons")
    parser.add_argument("--points", required=True, help="list of the expected cover points")
    parser.add_argument("--readme", required=True)
    parser.add_argument("--filelist", required=True, help="file list of the RTL that must appear")
    parser.add_argument("--line-limit", type=float, required=True)
    parser.add_argument("--branch-limit", type=float, required=True)
    parser.add_argument("--output", required=True)
    arguments = parser.parse_args()

    root = Path(arguments.root).resolve()
    for path in (arguments.info, arguments.exclusions, arguments.points, arguments.readme, arguments.filelist):
        if not (root / path).is_file():
            fail(f"no {path}")

    files = read_info(root / arguments.info, root)
    exclusions = read_exclusions(root / arguments.exclusions, root)
    expected = read_points(root / arguments.points)
    runs = root / arguments.runs
    logs = sorted(path for path in runs.glob("*/*.log"))
    data = sorted(runs.glob("*/*.dat"))
    if not logs or not data:
        fail(f"no run logs or coverage data under {arguments.runs}")
    rtl = [line.strip() for line in (root / arguments.filelist).read_text().splitlines()]
    rtl = [line for line in rtl if line.startswith("rtl/") and line.endswith(".sv")]
    report = []

    # LINES AND BRANCHES
    taken = apply_exclusions(files, exclusions)
    stale = [f"{name} {first}-{last}" for (name, first, last, _), counts in zip(exclusions, taken) if counts == (0, 0)]
    if stale:
        fail(f"exclusions that match no coverage point: {', '.join(stale)}")
    measured = {name: records for name, records in files.items() if name.startswith("rtl/")}
    if not measured:
        fail(f"{arguments.info} holds no file under rtl/")
    report.append(f"Line and branch coverage of rtl/, merged over {len(data)} runs")
    report.append("")
    report.append(f"{'File':30} {'Lines':>8} {'Hit':>8} {'%':>6}  {'Branches':>8} {'Hit':>8} {'%':>6}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(measured) | set(rtl)):
        if name not in measured:
            report.append(f"{name:30} {'no coverage points':>24}")
            continue
        lines = measured[name]["lines"]
        branches = measured[name]["branches"]
        counts = [
            sum(1 for hits in lines.values() if hits),
            len(lines),
            sum(1 for hits in branches.values() if hits),
            len(branches),
        ]
        totals = [total + count for total, count in zip(totals, counts)]
        report.append(row(name, counts))
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    report.append(row("Total", totals))
    report.append("")
    report.append("Excluded points")
    report.append("")
    report.append(f"{'File':30} {'Lines':>11} {'Lines':>8} {'Branches':>8}  Reason")
    for (name, first, last, reason), (lines, branches) in zip(exclusions, taken):
        report.append(f"{name:30} {f'{first}-{last}':>11} {lines:>8} {branches:>8}  {reason}")

    # COVER POINTS
    hits = count_points(logs)
    issues = known_issues(root / arguments.readme)
    missing = []
    report.append("")
    report.append(f"Cover points over {len(logs)} runs")
    report.append("")
    for name in expected:
        count = hits.get(name, 0)
        note = ""
        if count == 0:
            waiver = next((issue for issue in issues if re.search(rf"\b{re.escape(name)}\b", issue)), None)
            note = "  known issue" if waiver else "  NOT HIT"
            if not waiver:
                missing.append(name)
        report.append(f"  {name:40} {count:>10}{note}")
    unlisted = sorted(set(hits) - set(expected))
    if unlisted:
        report.append("")
        report.append("Points printed by the runs but not in the list: " + ", ".join(unlisted))

    # VERDICT
    problems = []
    if line_percent < arguments.line_limit:
        problems.append(f"line coverage {line_percent:.1f}% is below {arguments.line_limit:g}%")
    if branch_percent < arguments.branch_limit:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {arguments.branch_limit:g}%")
    if missing:
        problems.append(f"{len(missing)} cover points not hit: {', '.join(missing)}")
    report.append("")
    report += [f"FAIL: {problem}" for problem in problems] or ["PASS: coverage limits met and every cover point hit"]

    text = "\n".join(report) + "\n"
    (root / arguments.output).write_text(text)
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
