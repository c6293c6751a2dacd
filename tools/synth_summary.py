#!/usr/bin/env python3
import os
import re
import sys
from pathlib import Path


def need(found, what, where):
    if found is None:
        raise SystemExit(f"synth_summary: {where} has no {what}")
    return found


def field(text, name, where):
    match = re.search(rf"^{name}\s+(-?[0-9.]+|none)\s*$", text, re.MULTILINE)
    return need(match, f"'{name}' line", where).group(1)


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: synth_summary.py REPORT_FOLDER LOG")
    folder = Path(sys.argv[1])
    log_path = Path(sys.argv[2])
    texts = {}
    for name in ("results.rpt", "area.rpt", "cells.rpt", "timing.rpt", "estimate.rpt", "recovery.rpt"):
        path = folder / name
        if not path.is_file() or path.stat().st_size == 0:
            raise SystemExit(f"synth_summary: {path} is missing or empty")
        texts[name] = path.read_text()
    if not log_path.is_file():
        raise SystemExit(f"synth_summary: {log_path} is missing")
    log = log_path.read_text()

    # RESULTS
    results = texts["results.rpt"]
    cells = int(field(results, "cells", "results.rpt"))
    registers = int(field(results, "registers", "results.rpt"))
    area = float(field(results, "area", "results.rpt"))
    worst = field(results, "worst slack", "results.rpt")
    total_negative = field(results, "total negative slack", "results.rpt")

    # CROSS-CHECKS
    design_area = float(field(texts["area.rpt"], "area", "area.rpt"))
    usage = need(re.search(r"^\s*(\d+)\s+([0-9.]+)\s+cells\s*$", texts["cells.rpt"], re.MULTILINE), "cell total", "cells.rpt")
    if int(usage.group(1)) != cells or abs(float(usage.group(2)) - area) > 1.0 or abs(design_area - area) > 1.0:
        raise SystemExit("synth_summary: cell count or area differ between results.rpt, area.rpt and cells.rpt")

    # PATHS
    endpoints = re.findall(r"^Endpoint (\S+), slack (-?[0-9.]+)", texts["timing.rpt"], re.MULTILINE)
    need(endpoints or None, "endpoint", "timing.rpt")
    starts = re.findall(r"^Startpoint (\S+),", texts["timing.rpt"], re.MULTILINE)
    # A unit alone takes its reset from a port that the constraints cut, so only a build must show a path.
    recovery = re.search(r"^Endpoint (\S+), slack (-?[0-9.]+)\nStartpoint (\S+),", texts["recovery.rpt"], re.MULTILINE)
    if recovery is None and (os.environ.get("SYNTH_RECOVERY") == "required"
                             or not re.match(r"no path is found\s*$", texts["recovery.rpt"], re.IGNORECASE)):
        raise SystemExit("synth_summary: recovery.rpt has no recovery path")
    estimated_paths = re.findall(r"^Path from (\S+) to (\S+): .*slack (-?[0-9.]+)", texts["estimate.rpt"], re.MULTILINE)
    need(estimated_paths or None, "path", "estimate.rpt")

    # LAYOUT ESTIMATE
    note = need(re.search(r"\[FLOW-040\] (.*)$", log, re.MULTILINE), "FLOW-040 note", str(log_path)).group(1)
    estimate = re.search(r"(met|missed) (?:with|by) (-?[0-9.]+) ns", note)
    estimated_slack = "unknown"
    if estimate:
        estimated_slack = estimate.group(2) if estimate.group(1) == "met" else "-" + estimate.group(2)
    relaxed = "[FLOW-042]" in log

    lines = [
        f"cell count                       {cells}",
        f"registers                        {registers}",
        f"cell area (um2)                  {area:.1f}",
        f"worst setup slack, netlist (ns)  {worst}",
        f"total negative slack (ns)        {total_negative}",
        f"worst setup slack, layout estimate (ns)  {estimated_slack}",
        f"clock relaxed by synthesis       {'yes' if relaxed else 'no'}",
        f"worst recovery slack, netlist (ns)  {recovery.group(2) if recovery else 'none, no timed path'}",
    ]
    if recovery:
        lines += [f"  from {recovery.group(3)}", f"  to   {recovery.group(1)}"]
    lines += [
        "",
        "worst netlist paths (slack ns, start, end):",
    ]
    for index, (end, slack) in enumerate(endpoints):
        start = starts[index] if index < len(starts) else "?"
        lines.append(f"  {slack:>8}  {start}  {end}")
    lines.append("")
    lines.append("worst paths of the layout estimate (slack ns, start, end):")
    for start, end, slack in estimated_paths:
        lines.append(f"  {slack:>8}  {start}  {end}")

    # NAMED ENDPOINTS
    groups = [group.strip() for group in os.environ.get("SYNTH_ENDPOINTS", "").split(";") if group.strip()]
    if groups:
        path = folder / "endpoints.rpt"
        if not path.is_file():
            raise SystemExit(f"synth_summary: {path} is missing")
        named = re.findall(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)", path.read_text(), re.MULTILINE)
        if len(named) != len(groups):
            raise SystemExit(f"synth_summary: {path} has {len(named)} paths for {len(groups)} endpoint groups")
        lines.append("")
        lines.append("worst netlist path into each named group (slack ns, start, end):")
        for group, (end, slack, start) in zip(groups, named):
            lines.append(f"  {slack:>8}  {start}  {end}  ({group})")

    summary = "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(summary)
    print(summary, end="")


if __name__ == "__main__":
    main()
