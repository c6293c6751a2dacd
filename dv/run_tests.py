#!/usr/bin/env python3
import argparse
import array
import atexit
import fcntl
import fnmatch
import itertools
import math
import os
import queue
import re
import select
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile
import termios
import threading
import time
from collections import namedtuple
from pathlib import Path

DIRECTIVE = re.compile(r"#\s*(dut|filelist|optimize)\s*:\s*(\S+)\s*$")
Run = namedtuple("Run", "name filelist top seed plusargs random_init dut log cache optimize")


def fail(message):
    print(f"run_tests: {message}", file=sys.stderr)
    sys.exit(2)


# TEST LISTS
def default_filelist(directory):
    lists = sorted(directory.glob("*.f"))
    defaults = [path for path in lists if path.stem.endswith("_default")]
    for choice in ([directory / f"{directory.name}.f"], lists, defaults):
        if len(choice) == 1 and choice[0].is_file():
            return choice[0]
    return None


def clean(text):
    return re.sub(r"[^A-Za-z0-9_.-]+", "-", text).strip("-")


def line_problem(words, dut, filelist):
    unknown = [word for word in words[2:] if word != "random-init" and not word.startswith("+")]
    if len(words) < 2 or not words[1].isdigit():
        return "expected '<top> <seed> [+plusargs]'"
    if unknown:
        return f"unknown words {' '.join(unknown)}"
    if "random-init" in words[2:] and not dut:
        return "random-init needs a '# dut: NAME' line above it"
    return None if filelist and filelist.is_file() else "no file list"


# A file list other than the default adds its own suffix, and a repeated name adds the further plusargs.
def run_name(names, top, seed, plusargs, random_init, filelist, default):
    test = next((word[6:] for word in plusargs if word.startswith("+TEST=")), "default")
    stem = f"{top}_{seed}_{clean(test)}"
    if default is not None and filelist != default:
        prefix = os.path.commonprefix([filelist.stem, default.stem])
        stem += "_" + (clean(filelist.stem[len(prefix):]).strip("_") or clean(filelist.stem))
    if stem in names:
        extra = [word.lstrip("+") for word in plusargs if not word.startswith("+TEST=")]
        stem += "_" + clean("_".join(extra + ["random-init"] * random_init) or "again")
    name, index = stem, 2
    while name in names:
        name, index = f"{stem}_{index}", index + 1
    names.add(name)
    return name


# An optimize line sets the C++ optimization of every model the directory builds, wherever it stands.
def parse_tests(root, directory, build, list_name):
    default = filelist = default_filelist(directory)
    dut = optimize = ""
    runs, problems, names = [], [], set()
    for number, line in enumerate((directory / list_name).read_text().splitlines(), start=1):
        line = line.strip()
        where = f"{directory.name}/{list_name}:{number}"
        directive = DIRECTIVE.match(line)
        if directive and directive.group(1) == "dut":
            dut = directive.group(2)
        elif directive and directive.group(1) == "optimize":
            if optimize and optimize != directive.group(2):
                problems.append((where, f"a second optimize line, {optimize} before"))
            optimize = directive.group(2)
        elif directive:
            filelist = directory / directive.group(2)
            if not filelist.is_file():
                problems.append((where, f"no file list {filelist.relative_to(root)}"))
        if not line or line.startswith("#"):
            continue

        try:
            words = shlex.split(line)
        except ValueError as error:
            problems.append((where, str(error)))
            continue
        problem = line_problem(words, dut, filelist)
        if problem:
            problems.append((where, problem))
            continue

        random_init = "random-init" in words[2:]
        plusargs = [word for word in words[2:] if word != "random-init"]
        name = run_name(names, words[0], words[1], plusargs, random_init, filelist, default)
        folder = build / directory.name
        runs.append(Run(f"{directory.name}/{name}", filelist, words[0], words[1], plusargs, random_init, dut,
                        folder / f"{name}.log", folder / "cache" / filelist.stem, ""))
    return [run._replace(optimize=optimize) for run in runs], problems


def select_directories(root, wanted, list_name):
    units = sorted(path for path in (root / "dv" / "unit").glob("*") if path.is_dir())
    if list_name != "tests.txt":
        units = [path for path in units if (path / list_name).is_file()]
    others = {path.parent for path in (root / "dv").glob(f"*/{list_name}")} | {root / "dv" / "top"}
    others = sorted(path for path in others if path.is_dir() and path != root / "dv" / "unit")

    chosen = [] if wanted else units + others
    for word in (word.rstrip("/") for word in wanted):
        matches = units if word in ("unit", "dv/unit") else [
            path for path in units + others if word in (path.name, str(path.relative_to(root)))]
        if not matches:
            fail(f"no test directory {word}")
        chosen += [path for path in matches if path not in chosen]
    return chosen


# The bytes of source behind a file list, included files counted once, stand in for the cost of its build and of
# each of its runs.
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.MULTILINE)


def source_size(root, filelist):
    sources, folders, lists = [], [], [filelist]
    while lists:
        path = lists.pop()
        if not path.is_file():
            continue
        words = iter(shlex.split(path.read_text(errors="replace"), comments=True))
        for word in words:
            if word == "-f":
                lists.append(root / next(words, ""))
            elif word.startswith("+incdir+"):
                folders.append(root / word[8:])
            elif not word.startswith(("+", "-")):
                sources.append(root / word)
    counted, size = set(), 0
    while sources:
        path = sources.pop()
        if path in counted or not path.is_file():
            continue
        counted.add(path)
        text = path.read_text(errors="replace")
        size += len(text)
        for name in INCLUDE.findall(text):
            sources += [folder / name for folder in [path.parent] + folders if (folder / name).is_file()][:1]
    return size


def read_known(paths):
    known = {}
    for path in paths:
        if not path.exists():
            fail(f"no known-failure list {path}")
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            words = line.strip().split(None, 1)
            if not words or words[0].startswith("#"):
                continue
            if len(words) < 2:
                fail(f"{path}:{number}: a known failure needs a name and a reason")
            known[words[0]] = words[1]
    return known


# SIMULATOR
# {optimize} takes the optimize line of the test list, or else the default in OPTIMIZE.
def read_simulator(prefix):
    names = ("RUN", "RANDOM_INIT", "ERROR_REGEX", "BUILD", "COMPILE", "RESULT", "OPTIMIZE")
    simulator = {name: os.environ.get(f"{prefix}_{name}", "").strip() for name in names}
    if not all(simulator[name] for name in names[:3]):
        fail(f"{prefix}_RUN, {prefix}_RANDOM_INIT and {prefix}_ERROR_REGEX must be set "
             "(the Makefile takes them from tools/tools.mk or its coverage section)")
    if any("{optimize}" in simulator[name] for name in names[:6]) and not simulator["OPTIMIZE"]:
        fail(f"{prefix}_OPTIMIZE must be set, because a command of {prefix} holds {{optimize}}")
    simulator["ERROR_REGEX"] = re.compile(simulator["ERROR_REGEX"])
    return simulator


def command(template, run, root):
    values = {"filelist": run.filelist.relative_to(root), "top": run.top, "seed": run.seed, "dut": run.dut,
              "cache": run.cache, "run": run.log.with_suffix(""), "optimize": run.optimize}
    return [word.format(**values) for word in shlex.split(template)]


# The whole process group is killed on a time-out, because the simulator may have started children.
# With slots the command is a make or starts one, and its jobs come from the pool through a fifo of its own.
def launch(words, root, log_path, timeout, mode="w", slots=None):
    log_path.parent.mkdir(parents=True, exist_ok=True)
    lender = Lender(slots) if slots else None
    with open(log_path, mode) as log:
        print("#", shlex.join(words), file=log, flush=True)
        try:
            process = subprocess.Popen(words, cwd=root, stdin=subprocess.DEVNULL, stdout=log,
                                       stderr=subprocess.STDOUT, start_new_session=True,
                                       env=dict(os.environ, MAKEFLAGS=lender.makeflags) if lender else None)
            deadline = time.monotonic() + timeout
            while lender and process.poll() is None and time.monotonic() < deadline:
                lender.feed()
                time.sleep(0.2)
            return process.wait(timeout=max(0.0, deadline - time.monotonic())), ""
        except OSError as error:
            return None, f"did not start: {error}"
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, f"timed out after {timeout:.0f} s"
        finally:
            if lender:
                lender.close()


# JOB SLOTS
# Every process the runner starts holds a slot. The first slot is the runner's own, and each further one is a token
# of the job server of make -j (make 4.4, MAKEFLAGS --jobserver-auth=fifo:PATH), so that the checks of one make
# share its cores. Without a job server the runner serves JOBS slots through a fifo of its own.
# The children see only -j and the job server in MAKEFLAGS, so that a make below them takes none of the variables
# given to the outer make.
class Slots:
    def __init__(self, jobs):
        self.lock = threading.Lock()
        self.own = True
        words = shlex.split(os.environ.get("MAKEFLAGS", ""))
        fifo = next((word.split(":", 1)[1] for word in reversed(words)
                     if word.startswith("--jobserver-auth=fifo:")), None)
        counts = [word for word in words if re.fullmatch(r"-j\d+", word)]
        if fifo and counts:
            self.fd = os.open(fifo, os.O_RDWR | os.O_NONBLOCK)
        else:
            folder = tempfile.mkdtemp(prefix="slots.")
            atexit.register(shutil.rmtree, folder, ignore_errors=True)
            fifo = os.path.join(folder, "fifo")
            os.mkfifo(fifo)
            self.fd = os.open(fifo, os.O_RDWR | os.O_NONBLOCK)
            os.write(self.fd, b"+" * (max(1, jobs) - 1))
            counts = [f"-j{max(1, jobs)}"]
        self.count = counts[-1]
        os.environ["MAKEFLAGS"] = f"{self.count} --jobserver-auth=fifo:{fifo}"
        os.environ.pop("MFLAGS", None)

    # The waiting threads look at the own slot twice a second, because it comes back without a byte on the fifo.
    def take(self):
        while True:
            with self.lock:
                if self.own:
                    self.own = False
                    return None
            if select.select([self.fd], [], [], 0.5)[0]:
                try:
                    token = os.read(self.fd, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def give(self, token):
        if token is None:
            with self.lock:
                self.own = True
        else:
            os.write(self.fd, token)

    def run(self, function, *arguments):
        token = self.take()
        try:
            return function(*arguments)
        finally:
            self.give(token)


# A make started by the runner reads its tokens from a fifo of its own, which the runner keeps one token ahead of
# its need from the pool. The runner counts what it moves and gives exactly that many tokens back when the make
# ends, because a killed make loses the tokens it holds and a make that dies on a signal may return too few.
# A token left in the fifo for half a second goes back to the pool. The make then has no job to start, typically
# while one large file compiles, and the token would idle a core. The next offer comes after a pause, which
# doubles from 4 to 16 seconds while the offers go unused.
class Lender:
    UNUSED = 0.5
    PAUSE = 4.0
    LONGEST_PAUSE = 16.0

    def __init__(self, slots):
        self.slots, self.moved = slots, bytearray()
        self.folder = tempfile.mkdtemp(prefix="lend.")
        fifo = os.path.join(self.folder, "fifo")
        os.mkfifo(fifo)
        self.fd = os.open(fifo, os.O_RDWR | os.O_NONBLOCK)
        self.makeflags = f"{slots.count} --jobserver-auth=fifo:{fifo}"
        self.unused_since = self.next_offer = time.monotonic()
        self.pause, self.offered = self.PAUSE, False

    def waiting(self):
        size = array.array("i", [0])
        fcntl.ioctl(self.fd, termios.FIONREAD, size)
        return size[0]

    def feed(self):
        now = time.monotonic()
        waiting = self.waiting()
        if waiting == 0:
            if self.offered:
                self.pause, self.offered = self.PAUSE, False
            self.unused_since = now
            if now < self.next_offer:
                return
            try:
                token = os.read(self.slots.fd, 1)
            except BlockingIOError:
                return
            if token:
                os.write(self.fd, token)
                self.moved += token
                self.offered = True
            return
        keep = 0 if now - self.unused_since > self.UNUSED else 1
        while waiting > keep and self.moved:
            try:
                token = os.read(self.fd, 1)
            except BlockingIOError:
                break
            os.write(self.slots.fd, self.moved[-1:])
            del self.moved[-1:]
            waiting -= 1
        if waiting == 0:
            self.offered = False
            self.next_offer = now + self.pause
            self.pause = min(2 * self.pause, self.LONGEST_PAUSE)

    def close(self):
        while True:
            try:
                if not os.read(self.fd, 64):
                    break
            except BlockingIOError:
                break
        os.close(self.fd)
        shutil.rmtree(self.folder, ignore_errors=True)
        if self.moved:
            os.write(self.slots.fd, bytes(self.moved))
        self.moved.clear()


# BUILD AND RUN
# A build starts from an empty folder, because a killed compile leaves a broken precompiled header behind.
def build_image(runs, root, simulator, timeout, slots):
    shutil.rmtree(runs[0].cache, ignore_errors=True)
    log = runs[0].cache / "build.log"
    start = time.monotonic()
    code, reason = launch(command(simulator["BUILD"], runs[0], root), root, log, timeout)
    if code == 0 and simulator["COMPILE"]:
        left = max(1.0, timeout - (time.monotonic() - start))
        code, reason = launch(command(simulator["COMPILE"], runs[0], root), root, log, left, "a", slots)
    reason = f"build exit code {code}" if code else f"build {reason}" if reason else ""
    name = f"{runs[0].name.split('/')[0]}/build_{runs[0].filelist.stem}"
    return name, not reason, reason, time.monotonic() - start, log


def judge(log, code, error_pattern):
    lines = log.read_text(errors="replace").splitlines()[1:]
    errors = [line for line in lines if error_pattern.search(line)]
    passes = [line for line in lines if line.startswith("TEST PASSED:")]
    checks = re.search(r"\bchecks=(\d+)", passes[-1]) if passes else None
    if errors:
        return False, errors[0].strip()[:120]
    if code:
        return False, f"simulator exit code {code}"
    if not passes:
        return False, "no TEST PASSED line"
    if checks and int(checks.group(1)) == 0:
        return False, "zero checks"
    return True, ""


def execute(run, root, simulator, timeout):
    run.cache.mkdir(parents=True, exist_ok=True)
    result = Path(command(simulator["RESULT"], run, root)[0]) if simulator["RESULT"] else None
    if result:
        result.unlink(missing_ok=True)
    words = command(simulator["RUN"], run, root)
    if run.random_init:
        words += command(simulator["RANDOM_INIT"], run, root)
    start = time.monotonic()

    code, reason = launch(words + run.plusargs, root, run.log, timeout)
    if reason.startswith("did not start"):
        return run.name, False, f"simulator {reason}", 0.0, run.log
    passed, reason = (False, reason) if code is None else judge(run.log, code, simulator["ERROR_REGEX"])
    if passed and result and not result.is_file():
        passed, reason = False, f"no {os.path.relpath(result, root)}"
    return run.name, passed, reason, time.monotonic() - start, run.log


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Runs the simulations listed in the tests.txt files under dv/.")
    parser.add_argument("directories", nargs="*", help="unit name, top or unit, every directory if none")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--build", default="build/tests", help="folder for logs and compiled images")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=300.0, help="limit of one run in seconds")
    parser.add_argument("--build-timeout", type=float, default=1800.0, help="limit of one build in seconds")
    parser.add_argument("--known", action="append", help="list of known failures, may repeat")
    parser.add_argument("--list", default="tests.txt", help="name of the run list in each directory")
    parser.add_argument("--run", action="append", default=[], help="only the runs of this name or pattern")
    parser.add_argument("--simulator", default="SIM", help="prefix of the variables with the simulator commands")
    arguments = parser.parse_args()

    root = Path(arguments.root).resolve()
    build = (root / arguments.build).resolve()
    simulator = read_simulator(arguments.simulator)
    known_lists = arguments.known or ["dv/known_failures.txt"]
    known = read_known([root / path for path in known_lists])

    # COLLECT RUNS
    groups, results = {}, []
    for directory in select_directories(root, arguments.directories, arguments.list):
        tests = directory / arguments.list
        if not tests.is_file():
            results.append((directory.name, False, f"no {arguments.list}", 0.0, directory))
            continue
        runs, problems = parse_tests(root, directory, build, arguments.list)
        results += [(where, False, problem, 0.0, tests) for where, problem in problems]
        if not runs and not problems:
            results.append((directory.name, False, f"{arguments.list} lists no run", 0.0, tests))
        for run in runs:
            if not arguments.run or any(fnmatch.fnmatchcase(run.name, pattern) for pattern in arguments.run):
                run = run._replace(optimize=run.optimize or simulator["OPTIMIZE"])
                groups.setdefault(run.cache, []).append(run)
    chosen = [run.name for runs in groups.values() for run in runs]
    results += [(pattern, False, "no run of this name", 0.0, root)
                for pattern in arguments.run if not fnmatch.filter(chosen, pattern)]

    # REPORT
    def report(name, passed, reason, seconds, log, build=False):
        listed = None if build else next((text for pattern, text in known.items()
                                          if fnmatch.fnmatchcase(name, pattern)), None)
        status = "BUILT" if build and passed else ("X" if listed else "") + ("PASS" if passed else "FAIL")
        if passed and listed:
            reason = f"listed as a known failure ({listed}) but passed"
        print(f"{status:5} {name:56} {seconds:6.1f} s  {os.path.relpath(log, root)}  {reason}".rstrip(), flush=True)
        return status

    statuses = [report(*result) for result in results]

    # RUN
    # With a build command every file list is built first. Without one the first run of a list compiles the
    # image, and the other runs of the list start after it. The largest lists go first, because a chip-level
    # model takes the longest to build and has the longest runs. The waiting runs of all lists take turns, the
    # first run of every list before the second of any and the largest list first within a turn, so that the
    # runs of a list built late do not queue behind every run of the lists built before it.
    building = bool(simulator["BUILD"])
    slots = Slots(arguments.jobs)
    waiting, finished, order = queue.PriorityQueue(), queue.Queue(), itertools.count()

    def work():
        while (job := waiting.get())[3]:
            kind, runs = job[3]
            try:
                if kind == "build":
                    result = slots.run(build_image, runs, root, simulator, arguments.build_timeout, slots)
                else:
                    result = slots.run(execute, runs[0], root, simulator, arguments.timeout)
            except Exception as error:
                result = error
            finished.put((kind, runs, result))

    workers = [threading.Thread(target=work, daemon=True) for _ in range(max(1, arguments.jobs))]
    for worker in workers:
        worker.start()
    sizes = {cache: source_size(root, runs[0].filelist) for cache, runs in groups.items()}
    for runs in sorted(groups.values(), key=lambda runs: (sizes[runs[0].cache], len(runs)), reverse=True):
        waiting.put((0, -sizes[runs[0].cache], next(order), ("build" if building else "head", runs)))
    pending = len(groups)
    while pending:
        kind, runs, result = finished.get()
        pending -= 1
        if isinstance(result, Exception):
            raise result
        statuses.append(report(*result, build=kind == "build"))
        if kind == "build" and not result[1]:
            reason = f"no image, see {os.path.relpath(result[4], root)}"
            statuses += [report(run.name, False, reason, 0.0, run.log) for run in runs]
            continue
        followers = runs if kind == "build" else runs[1:] if kind == "head" else []
        for turn, run in enumerate(followers, start=1):
            waiting.put((turn, -sizes[run.cache], next(order), ("run", [run])))
        pending += len(followers)
    for worker in workers:
        waiting.put((math.inf, 0, next(order), None))

    # SUMMARY
    lists = " and ".join(known_lists)
    if statuses.count("XFAIL"):
        print(f"{statuses.count('XFAIL')} of the failures are listed in {lists}")
    if statuses.count("XPASS"):
        print(f"{statuses.count('XPASS')} runs listed in {lists} passed and can leave the list")
    print(f"{statuses.count('PASS') + statuses.count('XPASS')} passed, "
          f"{statuses.count('FAIL') + statuses.count('XFAIL')} failed")
    return 1 if statuses.count("FAIL") or not statuses else 0


if __name__ == "__main__":
    sys.exit(main())
