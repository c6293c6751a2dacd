#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

UNITS_FILE = Path("syn/layout/units.txt")
CORNERS = ("slow", "fast")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path} is missing or empty")
    return path.read_text()


def unit_sizes():
    sizes = {}
    for line in read(UNITS_FILE).splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if len(words) != 3:
            raise ReportError(f"{UNITS_FILE}: cannot parse '{line}'")
        name, _, file_list = words
        defines = dict(re.findall(r"\+define\+(\w+)=(\w+)", read(Path(file_list))))
        parts = []
        if "GDK_MODULES" in defines:
            count = defines.pop("GDK_MODULES")
            parts.append(f"{count} module" + ("" if count == "1" else "s"))
        if "GDK_DEPTH" in defines:
            parts.append(f"{defines.pop('GDK_DEPTH')} words")
        if defines:
            raise ReportError(f"{file_list}: unknown size settings {sorted(defines)}")
        sizes[name] = ", ".join(parts) if parts else "whole"
    return sizes


# WORST SLACK AND ROUTING
# The sign-off hook writes, for each corner, the slack of every path group, setup first, then the worst
# endpoint of each group, then the routing state.
def read_signoff(path):
    slack = {}
    routed = unrouted = None
    corner = None
    table = 0
    for number, line in enumerate(read(path).splitlines(), 1):
        where = f"{path}:{number}"
        text = line.strip()
        if not text or set(text) == {"-"}:
            continue
        if match := re.fullmatch(r"routed ([01])", text):
            routed = match.group(1) == "1"
        elif match := re.fullmatch(r"unrouted nets (\d+)", text):
            unrouted = int(match.group(1))
        elif match := re.fullmatch(r"corner (\w+)", text):
            corner = match.group(1)
            table = 0
        elif text == "Group Slack" or re.fullmatch(r"Group\s+Slack", text):
            table += 1
            if corner is None or table > 2:
                raise ReportError(f"{where}: slack table out of place")
        elif match := re.fullmatch(r"(\S+)\s+(-?[0-9.]+)", text):
            if table not in (1, 2) or corner is None:
                raise ReportError(f"{where}: slack line out of place")
            check = "setup" if table == 1 else "hold"
            value = float(match.group(2))
            key = (corner, check)
            slack[key] = min(slack.get(key, value), value)
        elif re.fullmatch(r"(min|max)_delay/(hold|setup) group \S+", text):
            table = 3
        elif re.fullmatch(r"Required\s+Actual", text) or re.fullmatch(r"Endpoint\s+Delay\s+Delay\s+Slack", text):
            continue
        elif re.fullmatch(r"\S+ \(\S+\)\s+-?[0-9.]+\s+-?[0-9.]+\s+-?[0-9.]+ \((MET|VIOLATED)\)", text):
            if table != 3:
                raise ReportError(f"{where}: endpoint line out of place")
        else:
            raise ReportError(f"{where}: cannot parse '{text}'")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack at the {corner} corner")
    if routed is None or unrouted is None:
        raise ReportError(f"{path}: no routing state")
    return slack, routed, unrouted


def metric(metrics, name, where):
    if name not in metrics:
        raise ReportError(f"{where} has no {name}")
    return metrics[name]


def unit_row(folder, name, size):
    for product in ("synth.v", "final.v"):
        read(folder / product)
    slack, routed, unrouted = read_signoff(folder / "reports" / "6_corners.rpt")

    finish_path = folder / "logs" / "6_report.json"
    finish = json.loads(read(finish_path))
    cells = int(metric(finish, "finish__design__instance__count__stdcell", finish_path))
    area = float(metric(finish, "finish__design__instance__area__stdcell", finish_path))
    die = float(metric(finish, "finish__design__die__area", finish_path))

    route_path = folder / "logs" / "5_2_route.json"
    route = json.loads(read(route_path))
    violations = int(metric(route, "detailedroute__route__drc_errors", route_path))
    route_log = read(folder / "logs" / "5_2_route.log")
    last = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", route_log)
    if not last:
        raise ReportError(f"{folder}/logs/5_2_route.log has no violation count")
    violations = max(violations, int(last[-1]))

    failures = []
    for (corner, check), value in sorted(slack.items()):
        if value < 0:
            failures.append(f"{check} slack {value:.3f} ns at the {corner} corner")
    if not routed or unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if violations:
        failures.append(f"{violations} router DRC violations")
    row = [
        name,
        size,
        f"{cells}",
        f"{area:.0f}",
        f"{die / 1e6:.3f}",
        f"{slack[('slow', 'setup')]:.3f}",
        f"{slack[('slow', 'hold')]:.3f}",
        f"{slack[('fast', 'setup')]:.3f}",
        f"{slack[('fast', 'hold')]:.3f}",
        f"{unrouted}",
        f"{violations}",
    ]
    return row, failures


def main():
    if len(sys.argv) < 3:
        raise SystemExit("usage: pnr_table.py LAYOUT_FOLDER UNIT..")
    layout = Path(sys.argv[1])
    sizes = unit_sizes()
    header = ["unit", "size", "cells", "area um2", "die mm2", "setup slow", "hold slow", "setup fast",
              "hold fast", "unrouted", "DRC"]
    rows = []
    failed = []
    for name in sys.argv[2:]:
        if name not in sizes:
            failed.append(f"{name}: not in {UNITS_FILE}")
            continue
        try:
            row, failures = unit_row(layout / name, name, sizes[name])
        except (ReportError, ValueError) as error:
            failed.append(f"{name}: {error}")
            continue
        rows.append(row)
        failed.extend(f"{name}: {failure}" for failure in failures)

    widths = [max(len(row[index]) for row in [header] + rows) for index in range(len(header))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in [header] + rows]
    lines.insert(1, "  ".join("-" * width for width in widths))
    print("\n".join(lines))
    print("slacks in ns, at the router's extracted parasitics")
    if failed:
        print("\n".join(["", "FAILED:"] + failed))
        raise SystemExit(1)
    print("every unit passes")


if __name__ == "__main__":
    main()
