#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from dataclasses import dataclass
from pathlib import Path

PASS_LINE = re.compile(r"^TEST PASSED:")
CHECK_COUNT = re.compile(r"\bchecks=(\d+)")
DIRECTIVE = re.compile(r"#\s*(dut|filelist)\s*:\s*(\S+)\s*$")


@dataclass
class Run:
    name: str
    filelist: Path
    top: str
    seed: str
    plusargs: list
    random_init: bool
    dut: str
    log: Path
    cache: Path


@dataclass
class Result:
    name: str
    passed: bool
    reason: str
    seconds: float
    log: Path


def fail(message):
    print(f"run_tests: {message}", file=sys.stderr)
    sys.exit(2)


# TEST LISTS
def default_filelist(directory):
    own = directory / f"{directory.name}.f"
    if own.is_file():
        return own
    lists = sorted(directory.glob("*.f"))
    if len(lists) == 1:
        return lists[0]
    defaults = [path for path in lists if path.stem.endswith("_default")]
    if len(defaults) == 1:
        return defaults[0]
    return None


def sanitize(text):
    return re.sub(r"[^A-Za-z0-9_.-]+", "-", text).strip("-")


def run_stem(top, seed, plusargs, filelist, default):
    test = next((word[len("+TEST="):] for word in plusargs if word.startswith("+TEST=")), "default")
    stem = f"{top}_{seed}_{sanitize(test)}"
    if default is not None and filelist != default:
        prefix = os.path.commonprefix([filelist.stem, default.stem])
        stem += "_" + (sanitize(filelist.stem[len(prefix):]).strip("_") or sanitize(filelist.stem))
    return stem


def parse_tests(root, directory, build, list_name):
    short = directory.name
    default = default_filelist(directory)
    filelist = default
    dut = ""
    runs = []
    problems = []
    names = set()

    for number, raw in enumerate((directory / list_name).read_text().splitlines(), start=1):
        line = raw.strip()
        where = f"{short}/{list_name}:{number}"
        if not line:
            continue

        if line.startswith("#"):
            directive = DIRECTIVE.match(line)
            if directive and directive.group(1) == "dut":
                dut = directive.group(2)
            elif directive:
                filelist = directory / directive.group(2)
                if not filelist.is_file():
                    problems.append((where, f"no file list {filelist.relative_to(root)}"))
            continue

        try:
            words = shlex.split(line)
        except ValueError as error:
            problems.append((where, str(error)))
            continue
        top = words[0]
        seed = words[1] if len(words) > 1 else ""
        random_init = "random-init" in words[2:]
        plusargs = [word for word in words[2:] if word != "random-init"]
        unknown = [word for word in plusargs if not word.startswith("+")]
        if not seed.isdigit():
            problems.append((where, "expected '<top> <seed> [+plusargs]'"))
            continue
        if unknown:
            problems.append((where, f"unknown words {' '.join(unknown)}"))
            continue
        if random_init and not dut:
            problems.append((where, "random-init needs a '# dut: NAME' line above it"))
            continue
        if filelist is None or not filelist.is_file():
            problems.append((where, "no file list"))
            continue

        # Two lines that differ only in further plusargs get those in their names.
        stem = run_stem(top, seed, plusargs, filelist, default)
        if stem in names:
            extra = [word.lstrip("+") for word in plusargs if not word.startswith("+TEST=")]
            stem += "_" + sanitize("_".join(extra + (["random-init"] if random_init else [])) or "again")
        unique = stem
        index = 2
        while unique in names:
            unique = f"{stem}_{index}"
            index += 1
        names.add(unique)

        runs.append(
            Run(
                name=f"{short}/{unique}",
                filelist=filelist,
                top=top,
                seed=seed,
                plusargs=plusargs,
                random_init=random_init,
                dut=dut,
                log=build / short / f"{unique}.log",
                cache=build / short / "cache" / filelist.stem,
            )
        )
    return runs, problems


def select_directories(root, wanted, list_name):
    units = sorted(path for path in (root / "dv" / "unit").glob("*") if path.is_dir())
    if list_name != "tests.txt":
        units = [path for path in units if (path / list_name).is_file()]
    others = {path.parent for path in (root / "dv").glob(f"*/{list_name}")}
    if (root / "dv" / "top").is_dir():
        others.add(root / "dv" / "top")
    others = sorted(others - {root / "dv" / "unit"})
    if not wanted:
        return units + others

    chosen = []
    for word in wanted:
        word = word.rstrip("/")
        if word in ("unit", "dv/unit"):
            matches = units
        else:
            matches = [path for path in units + others if word in (path.name, str(path.relative_to(root)))]
        if not matches:
            fail(f"no test directory {word}")
        chosen += [path for path in matches if path not in chosen]
    return chosen


def read_known(path):
    known = {}
    if not path.is_file():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 1)
        if len(words) < 2:
            fail(f"{path}:{number}: a known failure needs a name and a reason")
        known[words[0]] = words[1]
    return known


def known_reason(known, name):
    for pattern, reason in known.items():
        if fnmatch.fnmatchcase(name, pattern):
            return reason
    return None


# SIMULATOR
@dataclass
class Simulator:
    prefix: str
    run: str
    random_init: str
    error_pattern: re.Pattern
    build: str
    result: str


def read_simulator(prefix):
    run, random_init, error_regex, build, result = (
        os.environ.get(f"{prefix}_{name}", "").strip() for name in ("RUN", "RANDOM_INIT", "ERROR_REGEX", "BUILD", "RESULT")
    )
    if not run or not random_init or not error_regex:
        fail(
            f"{prefix}_RUN, {prefix}_RANDOM_INIT and {prefix}_ERROR_REGEX must be set "
            "(the Makefile takes them from tools/tools.mk or its coverage section)"
        )
    return Simulator(prefix, run, random_init, re.compile(error_regex), build, result)


def fill(template, values):
    return [word.format(**values) for word in shlex.split(template)]


def launch(command, root, log_path, timeout):
    """Runs one command with its output in log_path and gives its exit code, or a reason why it has none."""
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(
                command,
                cwd=root,
                stdin=subprocess.DEVNULL,
                stdout=log,
                stderr=subprocess.STDOUT,
                start_new_session=True,
            )
        except OSError as error:
            return None, f"did not start: {error}"

        # The whole process group goes on a time-out, because the simulator may have started children.
        try:
            return process.wait(timeout=timeout), ""
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, f"timed out after {timeout:.0f} s"


# BUILD
def build_name(runs):
    return f"{runs[0].name.split('/')[0]}/build_{runs[0].filelist.stem}"


def build_image(runs, root, simulator, timeout):
    first = runs[0]
    first.cache.mkdir(parents=True, exist_ok=True)
    log = first.cache / "build.log"
    values = {
        "filelist": str(first.filelist.relative_to(root)),
        "top": first.top,
        "cache": str(first.cache),
    }
    start = time.monotonic()
    returncode, reason = launch(fill(simulator.build, values), root, log, timeout)
    if returncode is None:
        return Result(build_name(runs), False, f"build {reason}", time.monotonic() - start, log)
    if returncode != 0:
        return Result(build_name(runs), False, f"build exit code {returncode}", time.monotonic() - start, log)
    return Result(build_name(runs), True, "", time.monotonic() - start, log)


# ONE RUN
def run_values(run, root):
    return {
        "filelist": str(run.filelist.relative_to(root)),
        "top": run.top,
        "seed": run.seed,
        "dut": run.dut,
        "cache": str(run.cache),
        "run": str(run.log.with_suffix("")),
    }


def command_for(run, root, simulator):
    values = run_values(run, root)
    words = fill(simulator.run, values)
    if run.random_init:
        words += fill(simulator.random_init, values)
    return words + run.plusargs


def judge(log, returncode, error_pattern):
    lines = log.read_text(errors="replace").splitlines()[1:]
    errors = [line for line in lines if error_pattern.search(line)]
    passes = [line for line in lines if PASS_LINE.search(line)]
    if errors:
        return False, errors[0].strip()[:120]
    if returncode != 0:
        return False, f"simulator exit code {returncode}"
    if not passes:
        return False, "no TEST PASSED line"
    count = CHECK_COUNT.search(passes[-1])
    if count and int(count.group(1)) == 0:
        return False, "zero checks"
    return True, ""


def execute(run, root, simulator, timeout):
    run.log.parent.mkdir(parents=True, exist_ok=True)
    run.cache.mkdir(parents=True, exist_ok=True)
    result_file = Path(simulator.result.format(**run_values(run, root))) if simulator.result else None
    if result_file:
        result_file.unlink(missing_ok=True)
    start = time.monotonic()

    returncode, reason = launch(command_for(run, root, simulator), root, run.log, timeout)
    if returncode is None and reason.startswith("did not start"):
        return Result(run.name, False, f"simulator {reason}", 0.0, run.log)
    if returncode is None:
        return Result(run.name, False, reason, time.monotonic() - start, run.log)

    passed, reason = judge(run.log, returncode, simulator.error_pattern)
    if passed and result_file and not result_file.is_file():
        passed, reason = False, f"no {os.path.relpath(result_file, root)}"
    return Result(run.name, passed, reason, time.monotonic() - start, run.log)


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Runs the simulations listed in the tests.txt files under dv/.")
    parser.add_argument("directories", nargs="*", help="unit name, dv/unit/NAME, top or unit; every directory if none")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--build", default="build/tests", help="folder for logs and compiled images")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=300.0, help="wall-clock limit of one run in seconds")
    parser.add_argument("--build-timeout", type=float, default=1800.0, help="wall-clock limit of one build in seconds")
    parser.add_argument("--known", action="append", help="list of known failures, may repeat, dv/known_failures.txt if none")
    parser.add_argument("--list", default="tests.txt", help="name of the run list in each directory")
    parser.add_argument("--run", action="append", default=[], help="only the runs of this name or pattern, may repeat")
    parser.add_argument(
        "--simulator",
        default="SIM",
        help="prefix of the environment variables with the simulator commands, SIM for the simulator of make test",
    )
    arguments = parser.parse_args()

    root = Path(arguments.root).resolve()
    build = (root / arguments.build).resolve()
    simulator = read_simulator(arguments.simulator)
    known_lists = arguments.known or ["dv/known_failures.txt"]
    known = {}
    for path in known_lists:
        known.update(read_known(root / path))

    # COLLECT RUNS
    groups = {}
    chosen = set()
    results = []
    list_name = arguments.list
    for directory in select_directories(root, arguments.directories, list_name):
        if not (directory / list_name).is_file():
            results.append(Result(directory.name, False, f"no {list_name}", 0.0, directory))
            continue
        runs, problems = parse_tests(root, directory, build, list_name)
        for where, problem in problems:
            results.append(Result(where, False, problem, 0.0, directory / list_name))
        if not runs and not problems:
            results.append(Result(directory.name, False, f"{list_name} lists no run", 0.0, directory / list_name))
        for run in runs:
            if arguments.run and not any(fnmatch.fnmatchcase(run.name, pattern) for pattern in arguments.run):
                continue
            chosen.add(run.name)
            groups.setdefault(run.cache, []).append(run)

    for pattern in arguments.run:
        if not fnmatch.filter(chosen, pattern):
            results.append(Result(pattern, False, "no run of this name", 0.0, root))

    # REPORT
    def report(result, build=False):
        reason = None if build else known_reason(known, result.name)
        if build and result.passed:
            status, detail = "BUILT", ""
        elif result.passed:
            status = "PASS" if reason is None else "XPASS"
            detail = "" if reason is None else f"listed as a known failure ({reason}) but passed"
        else:
            status = "FAIL" if reason is None else "XFAIL"
            detail = result.reason
        log = os.path.relpath(result.log, root)
        print(f"{status:5} {result.name:56} {result.seconds:6.1f} s  {log}  {detail}".rstrip(), flush=True)
        return status

    statuses = [report(result) for result in results]

    # RUN
    # Without a build command the first run of each file list compiles the image that the others of that list
    # reuse, so they start after it. With one, a build job comes first and every run of the list follows it.
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        def submit(run):
            return pool.submit(execute, run, root, simulator, arguments.timeout)

        pending = {}
        if simulator.build:
            for runs in sorted(groups.values(), key=len, reverse=True):
                pending[pool.submit(build_image, runs, root, simulator, arguments.build_timeout)] = ("build", runs)
        else:
            pending = {submit(runs[0]): ("run", runs[1:]) for runs in groups.values()}

        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, followers = pending.pop(future)
                result = future.result()
                statuses.append(report(result, build=kind == "build"))
                if kind == "build" and not result.passed:
                    log = os.path.relpath(result.log, root)
                    for run in followers:
                        statuses.append(report(Result(run.name, False, f"no image, see {log}", 0.0, run.log)))
                    continue
                for run in followers:
                    pending[submit(run)] = ("run", [])

    # SUMMARY
    passed = statuses.count("PASS") + statuses.count("XPASS")
    failed = statuses.count("FAIL") + statuses.count("XFAIL")
    if statuses.count("XFAIL"):
        print(f"{statuses.count('XFAIL')} of the failures are listed in {' and '.join(known_lists)}")
    if statuses.count("XPASS"):
        print(f"{statuses.count('XPASS')} runs listed in {' and '.join(known_lists)} passed and can leave the list")
    print(f"{passed} passed, {failed} failed")
    return 1 if statuses.count("FAIL") or not statuses else 0


if __name__ == "__main__":
    sys.exit(main())
