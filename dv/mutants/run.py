#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import Slots, launch  # noqa: E402

COLUMNS = "id\tunit\tfile\tline\tclass\toperator\ttest\tresult\twaiver\told\tnew"
ROW = re.compile(r"M\d+\t\w+\t\S+\t\d+\t(control|data)\t[\w-]+\t\S+\t(-|killed|survived|no-build|time-out|error)"
                 r"\t[^\t]*\t[^\t]+\t[^\t]+")
TEST_ENDS = ("no TEST PASSED line", "zero checks")
MAX_WAIVERS = 2
PROOFS = ROOT / "dv/mutants/proofs"


def fail(message):
    sys.exit(f"mutants: {message}")


# TABLE
def read_table(path):
    if not path.is_file():
        fail(f"no table {path}")
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or (line.startswith("#") and "\t" not in line) or line == COLUMNS:
            continue
        row = dict(zip(COLUMNS.split("\t"), line.split("\t")))
        if not ROW.fullmatch(line) or row["old"] == row["new"] or row["id"] in {other["id"] for other in rows}:
            fail(f"{path.name}:{number}: not a row of the table")
        rows.append(row)
    return rows


def record(path, outcomes):
    text = path.read_text()
    for identifier, outcome in outcomes.items():
        text = re.sub(rf"^({identifier}(\t[^\t]*){{6}}\t)[^\t]*", rf"\g<1>{outcome[0]}", text, flags=re.MULTILINE)
    path.write_text(text)


# ONE SIMULATION
def run_tests(tree, build, tests, jobs, timeout):
    command = [sys.executable, str(ROOT / "dv/run_tests.py"), "--root", str(tree), "--build", str(build), "--jobs",
               str(jobs), "--timeout", str(timeout), "--known", os.devnull]
    command += [f"--run={test}" for test in tests] + sorted({test.split("/")[0] for test in tests})
    return subprocess.run(command, cwd=ROOT, stdin=subprocess.DEVNULL, capture_output=True, text=True)


def simulate(tree, test, timeout, patterns):
    """Result, seconds and reason of one run of the test on the tree."""
    start = time.monotonic()
    process = run_tests(tree, tree / "tests", [test], 1, timeout)
    seconds = time.monotonic() - start
    status = re.search(rf"^(X?PASS|X?FAIL) +{re.escape(test)} +[\d.]+ s +(\S+) *(.*)$", process.stdout, re.MULTILINE)
    if status is None:
        output = (process.stderr + process.stdout).strip() or "no output"
        return "error", seconds, f"the test runner gave no result: {output.splitlines()[-1]}"

    verdict, log, reason = status.groups()
    text = (tree / log).read_text(errors="replace").splitlines()[1:] if (tree / log).is_file() else []
    build_errors = [line.strip() for line in text if patterns["build"].search(line)]
    if build_errors:
        return "no-build", seconds, build_errors[0][:120]
    if verdict.endswith("PASS"):
        return "survived", seconds, ""
    if reason.startswith("timed out"):
        return "time-out", seconds, reason
    if reason in TEST_ENDS or any(patterns["error"].search(line) for line in text):
        return "killed", seconds, reason
    return "error", seconds, reason or f"failed without a reason, log in {log}"


# ONE MUTANT
def copy_with_fault(row, tree, folders):
    shutil.rmtree(tree, ignore_errors=True)
    for folder in folders:
        shutil.copytree(ROOT / folder, tree / folder, ignore=shutil.ignore_patterns("__pycache__"))
    path = tree / row["file"]
    lines = path.read_text().split("\n") if path.is_file() else []
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return True


def run_mutant(row, out, timeout, patterns):
    tree = out / row["id"]
    if not copy_with_fault(row, tree, ("rtl", "dv")):
        return "error", 0.0, f"old text not found on {row['file']}:{row['line']}, the row must leave the table"
    outcome = simulate(tree, row["test"], timeout, patterns)

    # A compiled image takes up to a few hundred megabytes, so only the copy and its logs stay
    for cache in (tree / "tests").glob("*/cache"):
        shutil.rmtree(cache, ignore_errors=True)
    return outcome


# EQUIVALENCE
def prove_harness(row, out, timeout, slots):
    """Proves the row with its own harness, which compares gold/rtl without the fault and gate/rtl with it."""
    tree = out / row["id"] / "sby"
    shutil.rmtree(tree, ignore_errors=True)
    if not copy_with_fault(row, tree / "gate", ("rtl",)):
        return "error", f"old text not found on {row['file']}:{row['line']}"
    shutil.copytree(ROOT / "rtl", tree / "gold" / "rtl")
    for harness in [*PROOFS.glob(f"{row['id']}.*"), *PROOFS.glob(f"{row['id']}_*")]:
        shutil.copy(harness, tree)

    # Only a full proof counts, so a harness in any other mode fails
    config = tree / f"{row['id']}.sby"
    if not re.search(r"^mode prove$", config.read_text(), re.MULTILINE):
        return "not proved", f"{os.path.relpath(PROOFS / config.name, ROOT)} is not in mode prove"
    log = tree / "sby.log"
    code, reason = launch(["sby", "-f", "-d", str(tree / "work"), str(config)], tree, log, timeout, slots=slots)
    if reason:
        return ("time-out" if reason.startswith("timed out") else "error"), \
            f"sby {reason}, log in {os.path.relpath(log, ROOT)}"
    text = log.read_text(errors="replace")
    verdicts = re.findall(r"DONE \((\w+), rc=", text)
    proved = code == 0 and verdicts == ["PASS"] and "successful proof" in text
    return ("proved" if proved else "not proved"), \
        f"sby on {config.name}: {verdicts[-1] if verdicts else 'no verdict'}, log in {os.path.relpath(log, ROOT)}"


def prove(row, out, timeout, slots):
    """Proves the module of the row's file with the fault equal to the module without it."""
    if (PROOFS / f"{row['id']}.sby").is_file():
        return prove_harness(row, out, timeout, slots)
    tree = out / row["id"] / "eqy"
    if not copy_with_fault(row, tree, ("rtl",)):
        return "error", f"old text not found on {row['file']}:{row['line']}"
    top = re.search(r"^module (\w+)", (ROOT / row["file"]).read_text(), re.MULTILINE)[1]
    sources = [name for name in (ROOT / "rtl/gdk_conc_default.f").read_text().split() if name.endswith(".sv")]

    # Only the row's file differs, so the modules below the top stay black boxes. Only ports and flops keep their
    # names for matching, because an internal net may differ where no flop or output can see it.
    sections = []
    for side, base in (("gold", ROOT), ("gate", tree)):
        files = " ".join(str(base / source) for source in sources)
        sections.append(f"[{side}]\nplugin -i slang\nread_slang --keep-hierarchy --ignore-assertions --top {top} "
                        f"{files}\nblackbox *$*\nprep -top {top}\nrename -hide w:* x:* %d t:*dff* %co:+[Q] w:* %i %d\n")
    config = tree / f"{row['id']}.eqy"
    config.write_text("\n".join(sections) + "\n[strategy sat]\nuse sat\ndepth 10\n")

    # Without -j the make inside eqy takes its jobs from the pool
    log = tree / "eqy.log"
    code, reason = launch(["eqy", "-f", "-d", str(tree / "work"), str(config)], tree, log, timeout, slots=slots)
    if reason:
        return ("time-out" if reason.startswith("timed out") else "error"), \
            f"eqy {reason}, log in {os.path.relpath(log, ROOT)}"
    verdicts = re.findall(r"DONE \((\w+), rc=", log.read_text(errors="replace"))
    result = "proved" if code == 0 and verdicts == ["PASS"] else "not proved"
    return result, f"eqy on {top}: {verdicts[-1] if verdicts else 'no verdict'}, log in {os.path.relpath(log, ROOT)}"


def prove_rows(rows, out, slots, jobs, timeout):
    rows = [row for row in rows if row["waiver"].startswith("equivalent")]
    if not rows:
        fail("no row in scope is marked equivalent")

    def timed(row):
        start = time.monotonic()
        return *prove(row, out, timeout, slots), time.monotonic() - start

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        running = {pool.submit(slots.run, timed, row): row for row in rows}
        for job in concurrent.futures.as_completed(running):
            row = running[job]
            result, reason, seconds = job.result()
            failed += result != "proved"
            print(f"{result:10} {row['id']} {row['file']}:{row['line']:<5} {seconds:6.1f} s  {reason}", flush=True)
    print(f"{len(rows) - failed} proved, {failed} not proved")
    return 1 if failed else 0


# ROWS
def run_rows(rows, out, slots, jobs, timeout, patterns):
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        running = {pool.submit(slots.run, run_mutant, row, out, timeout, patterns): row for row in rows}
        for job in concurrent.futures.as_completed(running):
            row = running[job]
            result, seconds, reason = job.result()
            print(f"{result:9} {row['id']} {row['unit']:16} {row['file']}:{row['line']:<5} {row['test']:44} "
                  f"{seconds:6.1f} s  {reason}".rstrip(), flush=True)
    return {running[job]["id"]: job.result() for job in running}


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Runs the rows of the mutation table, each on its own RTL copy.")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--scope", default="dv/mutants/ci.txt", help="units whose rows run, one a line")
    parser.add_argument("--all", action="store_true", help="run every row")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=300.0, help="wall-clock limit of one run in seconds")
    parser.add_argument("--record", action="store_true", help="write the results into the table's result column")
    parser.add_argument("--prove", action="store_true", help="prove the rows marked equivalent instead")
    arguments = parser.parse_args()

    table = ROOT / arguments.table
    out = (ROOT / arguments.out).resolve()
    rows = read_table(table)
    waivers = [row["id"] for row in rows if row["waiver"] and not row["waiver"].startswith("equivalent")]
    if not arguments.all:
        if not (ROOT / arguments.scope).is_file():
            fail(f"no scope list {arguments.scope}")
        units = (ROOT / arguments.scope).read_text().split()
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        fail("no row to run")
    slots = Slots(arguments.jobs)
    if arguments.prove:
        return prove_rows(rows, out, slots, arguments.jobs, arguments.timeout)
    if len(waivers) > MAX_WAIVERS:
        fail(f"{' '.join(waivers)} are waived, at most {MAX_WAIVERS} rows may be")

    patterns = {}
    for name, variable in (("error", "SIM_ERROR_REGEX"), ("build", "SIM_BUILD_ERROR_REGEX")):
        if not os.environ.get(variable, "").strip():
            fail(f"{variable} must be set, as the Makefile does")
        patterns[name] = re.compile(os.environ[variable].strip())

    # A kill means nothing if the test fails without the fault
    tests = sorted({row["test"] for row in rows})
    print(f"mutants: {len(tests)} tests on the unmutated RTL, then {len(rows)} rows, {arguments.jobs} jobs", flush=True)
    baseline = run_tests(ROOT, out / "baseline", tests, arguments.jobs, arguments.timeout)
    if baseline.returncode != 0:
        print(baseline.stdout + baseline.stderr)
        fail("a test of the table fails on the unmutated RTL")
    outcomes = run_rows(rows, out, slots, arguments.jobs, arguments.timeout, patterns)

    # RESULTS
    if arguments.record:
        record(table, outcomes)
    counts = collections.Counter("waived" if outcomes[row["id"]][0] == "survived" and row["waiver"]
                                 else outcomes[row["id"]][0] for row in rows)
    summary = [f"{counts[name]} {name}" for name in ("killed", "survived", "waived")]
    summary += [f"{counts[name]} {name}" for name in ("no-build", "time-out", "error") if name in counts]
    print(", ".join(summary))
    return 0 if set(counts) <= {"killed", "waived"} else 1


if __name__ == "__main__":
    sys.exit(main())
