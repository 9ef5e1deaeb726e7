#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy of rtl/ and run its test
# ============================================================================

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]
EQUIVALENT = "equivalent:"
MAX_WAIVERS = 2


def is_equivalent(row):
    """A survivor whose note records a proof that no port can tell it apart."""
    return row["waiver"].strip().startswith(EQUIVALENT)


# ---- Table ------------------------------------------------------------------


def read_table(path):
    rows = []
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) not in (len(COLUMNS) - 1, len(COLUMNS)):
            problems.append(f"{path}:{number}: {len(fields)} columns")
            continue
        row = dict(zip(COLUMNS, fields + [""]))
        if row["kind"] not in ("control", "data") or not row["line"].isdigit():
            problems.append(f"{path}:{number}: bad kind or line")
        if not row["test"].startswith("test-"):
            problems.append(f"{path}:{number}: test must be a make target test-*")
        rows.append(row)
    ids = [row["id"] for row in rows]
    problems += [f"{path}: id {name} used twice" for name in sorted({i for i in ids if ids.count(i) > 1})]
    waived = [row["id"] for row in rows if row["waiver"].strip() and not is_equivalent(row)]
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{path}: {len(waived)} waivers, at most {MAX_WAIVERS}: {' '.join(waived)}")
    return rows, problems


# ---- Copies -----------------------------------------------------------------


def copy_rtl(source, work):
    """Make WORK a copy of the repository whose rtl/ is a copy of SOURCE and whose
    other files are links to the repository's own. Make runs inside WORK, so every
    copy hands the simulator and the compiler the same relative paths, and the
    compiler cache serves the files that a mutant leaves unchanged."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    root = Path.cwd()
    for entry in sorted(root.iterdir()):
        if entry.name.startswith(".") or entry.name in ("rtl", "build"):
            continue
        (work / entry.name).symlink_to(entry.resolve())
    target = work / "rtl"
    shutil.copytree(source, target)
    return target


def apply_mutant(row, copy_root):
    relative = Path(row["file"])
    if relative.parts[0] != "rtl":
        return None, "file outside rtl/"
    path = copy_root.joinpath(*relative.parts[1:])
    if not path.exists():
        return None, "file is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or row["old"] not in lines[number - 1]:
        moved = [str(index + 1) for index, line in enumerate(lines) if row["old"] in line]
        where = f" (text now on line {', '.join(moved)})" if moved else ""
        return None, f"old text not on line {number}{where}"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return path, None


def write_mutant_module(row, out):
    """Write the row's file with the mutant applied and its module renamed NAME_mutant."""
    source = Path(row["file"])
    lines = source.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or row["old"] not in lines[number - 1]:
        return None, f"old text not on line {number} of {source}"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    text = "".join(lines)
    name = source.stem
    text, count = re.subn(rf"^module {name}\b", f"module {name}_mutant", text, count=1, flags=re.M)
    if count != 1:
        return None, f"no module {name} in {source}"
    out.mkdir(parents=True, exist_ok=True)
    target = out / f"{name}_mutant.v"
    target.write_text(text)
    return target, None


# ---- Make -------------------------------------------------------------------


def make_env():
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    # The copies share the repository's compiler cache, which hashes the paths below
    # the base folder relative to the compile folder, so a copy's own path is not
    # part of the hash.
    root = Path.cwd().resolve()
    env.setdefault("CCACHE_DIR", (root / "build" / "ccache").as_posix())
    env.setdefault("CCACHE_BASEDIR", root.as_posix())
    return env


STOPPED = "stopped"


def failed_line(paths, pattern, offsets):
    """True if a line matching pattern was added to one of paths since offsets."""
    for path in paths:
        try:
            with path.open(errors="replace") as text:
                text.seek(offsets.get(path, 0))
                if pattern.search(text.read()):
                    return True
        except OSError:
            continue
    return False


def run_make(words, log, timeout, stop_at=None, watch=None, cwd=None):
    """Exit status of make, None on a time-out, or STOPPED when a line matching the
    pattern stop_at was written to the log or to a *.log file below watch."""
    with log.open("a") as output:
        output.write(f"$ make {' '.join(words)}\n")
        output.flush()
        start = output.tell()
        process = subprocess.Popen(
            ["make", "--no-print-directory"] + words,
            stdout=output,
            stderr=subprocess.STDOUT,
            env=make_env(),
            cwd=cwd,
            start_new_session=True,
        )
        deadline = time.monotonic() + timeout
        while True:
            try:
                return process.wait(timeout=min(5.0, max(0.0, deadline - time.monotonic())))
            except subprocess.TimeoutExpired:
                pass
            stop = time.monotonic() >= deadline
            if stop_at and not stop:
                paths = [log] + (sorted(watch.rglob("*.log")) if watch and watch.exists() else [])
                if failed_line(paths, stop_at, {log: start}):
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    output.write("\nstopped at the first FAIL line\n")
                    return STOPPED
            if stop:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None


RESULT = re.compile(r"^(PASS|FAIL) (\S+?)(?::.*)?$")
STARTED = re.compile(r"^RUN  (\S+)")


ANY_FAIL = re.compile(r"^FAIL \S", re.M)


def run_test(test, work, log, timeout, venv, stop_on_fail=False):
    """Runs one test target in the copy WORK and judges it from its output."""
    target, _, case = test.partition("/")
    # Mutant models need no coverage counters, which only slow them down.
    words = ["RTL_ROOT=rtl", "BUILD=build", f"VENV={venv.resolve().as_posix()}", "COVERAGE=0", target,
             f"TEST_ARGS={case}"]
    stop_at = None
    if stop_on_fail:
        stop_at = re.compile(rf"^FAIL {re.escape(case)}(:|$)", re.M) if case else ANY_FAIL
    start = time.monotonic()
    status = run_make(words, log, timeout, stop_at, work / "build", cwd=work)
    seconds = time.monotonic() - start
    if status is None:
        return "timeout", seconds
    if status == STOPPED:
        return "failed", seconds

    results = {}
    running = None
    for line in log.read_text(errors="replace").splitlines():
        started = STARTED.match(line)
        match = RESULT.match(line)
        if started:
            running = started.group(1)
        elif match:
            results[match.group(2)] = match.group(1) == "PASS"
            running = None

    if case:
        if results.get(case) is False or running == case:
            return "failed", seconds
        if results.get(case) is True:
            return "passed", seconds
        return ("build-error" if not results and running is None else "no-result"), seconds
    if not results and running is None:
        return ("build-error" if status != 0 else "no-result"), seconds
    return ("passed" if status == 0 else "failed"), seconds


def read_mutant_file(work, mutated):
    """True if a verilated model under WORK/build read the mutated file. The models
    name their files relative to WORK."""
    wanted = mutated.resolve()
    for depend in (work / "build").rglob("*__ver.d"):
        for word in depend.read_text().split():
            if word.endswith(mutated.name) and (work / word).resolve() == wanted:
                return True
    return False


# ---- Runs -------------------------------------------------------------------


def newest_source():
    """Modification time of the newest file the tests are built from."""
    paths = [Path("Makefile")]
    for folder in ("rtl", "dv", "scripts"):
        paths += [path for path in Path(folder).rglob("*") if path.is_file()]
    return max(path.stat().st_mtime for path in paths)


def recorded_baseline(test, results, newest):
    """The result of TEST in a make test run of the same tree, if it passed. A result
    older than any source file is not used."""
    target, _, case = test.partition("/")
    log = results / f"{target}.log"
    status_file = results / f"{target}.rc"
    if not log.exists() or not status_file.exists() or status_file.stat().st_mtime < newest:
        return None
    words = status_file.read_text().split()
    if len(words) != 2 or not all(word.isdigit() for word in words):
        return None
    text = log.read_text(errors="replace")
    if case:
        if not re.search(rf"^PASS {re.escape(case)}$", text, re.M):
            return None
    elif words[0] != "0" or not re.search(r"^PASS \S", text, re.M):
        return None
    return test, "passed", float(words[1]), log, not ANY_FAIL.search(text)


def finished_without(test, results, newest):
    """True once a make test of the same sources has recorded TEST's target."""
    status_file = results / f"{test.partition('/')[0]}.rc"
    try:
        return status_file.stat().st_mtime >= newest
    except OSError:
        return False


def whole_baseline(target, args):
    """The whole TARGET run on an unchanged copy: state, seconds, log and whether
    the first FAIL line may stop a run."""
    work = args.build / "baseline" / target
    copy_rtl(args.rtl, work)
    log = work / "make.log"
    state, seconds = run_test(target, work, log, args.build_timeout + args.timeout, args.venv)
    # A passing run whose logs still hold a FAIL line (an expected failure inside a
    # case) cannot be stopped at the first one.
    logs = [log] + sorted((work / "build").rglob("*.log"))
    stoppable = state == "passed" and not failed_line(logs, ANY_FAIL, {})
    if state == "passed" and not args.keep:
        shutil.rmtree(work / "build", ignore_errors=True)
    return state, seconds, log, stoppable


class Baselines:
    """Runs each target once on an unchanged copy, however many of its cases the
    table names. A case passes its baseline when it passed in that run, which is
    how the results of make test serve as baselines too."""

    def __init__(self, args, slots):
        self.args = args
        self.slots = slots
        self.lock = threading.Lock()
        self.runs = {}

    def whole(self, target):
        with self.lock:
            entry = self.runs.setdefault(target, [threading.Lock(), None])
        with entry[0]:
            if entry[1] is None:
                with self.slots:
                    entry[1] = whole_baseline(target, self.args)
            return entry[1]


class Queue:
    """Hands out the rows whose baselines passed. A row of a unit that no other job
    is building goes first, so that the later mutants of a unit find its unchanged
    files in the compiler cache."""

    def __init__(self):
        self.condition = threading.Condition()
        self.ready = []
        self.busy = {}
        self.closed = False

    def add(self, rows):
        with self.condition:
            self.ready += rows
            self.condition.notify_all()

    def close(self):
        with self.condition:
            self.closed = True
            self.condition.notify_all()

    def take(self):
        with self.condition:
            while not self.ready and not self.closed:
                self.condition.wait()
            if not self.ready:
                return None
            row = next((row for row in self.ready if not self.busy.get(row["unit"])), self.ready[0])
            self.ready.remove(row)
            self.busy[row["unit"]] = self.busy.get(row["unit"], 0) + 1
            return row

    def done(self, row):
        with self.condition:
            self.busy[row["unit"]] -= 1


def baseline(test, args, baselines):
    if args.results:
        deadline = time.monotonic() + args.wait
        while True:
            try:
                recorded = recorded_baseline(test, args.results, args.newest)
            except OSError:
                recorded = None
            if recorded or time.monotonic() >= deadline or finished_without(test, args.results, args.newest):
                break
            time.sleep(10)
        if recorded:
            return recorded
    target, _, case = test.partition("/")
    state, seconds, log, stoppable = baselines.whole(target)
    if case and state == "passed" and not re.search(rf"^PASS {re.escape(case)}$", log.read_text(errors="replace"), re.M):
        state = "no-result"
    return test, state, seconds, log, stoppable


def mutant(row, args, limits, stoppable):
    work = args.build / row["id"]
    copy = copy_rtl(args.rtl, work)
    log = work / "make.log"
    mutated, problem = apply_mutant(row, copy)
    if problem:
        return row, "stale", problem
    # The baseline passed without a FAIL line, so the first FAIL line kills the
    # mutant and the rest of the target need not run.
    limit = limits[row["test"]]
    state, _ = run_test(row["test"], work, log, limit, args.venv, stop_on_fail=row["test"] in stoppable)
    if state == "timeout":
        return row, state, f"no result within {limit:.0f} s, see {log}"
    if state in ("build-error", "no-result"):
        return row, state, f"see {log}"
    if not read_mutant_file(work, mutated):
        return row, "not-built", f"no model under {work / 'build'} read {mutated}"
    if state == "failed":
        result = ("killed", "")
    elif is_equivalent(row):
        result = prove_equivalent(row, work, log)
    elif row["waiver"].strip():
        result = ("waived", row["waiver"])
    else:
        result = ("survived", "")
    if not args.keep:
        shutil.rmtree(work / "build", ignore_errors=True)
    return (row,) + result


def prove_equivalent(row, work, log):
    """An equivalent row counts only when its proof target passes, else it survived."""
    target = f"formal-mutant-{row['id']}"
    status = run_make([f"BUILD={(work / 'proof').as_posix()}", target], log, 1800)
    if status == 0:
        return ("equivalent", f"{target} passed")
    reason = "timed out" if status is None else f"exit {status}"
    return ("survived", f"{target} {reason}, see {log}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--rtl", type=Path, default=Path("rtl"))
    parser.add_argument("--build", type=Path, default=Path("build/mutants"))
    parser.add_argument("--unit", action="append", help="only rows of this unit")
    parser.add_argument("--id", action="append", help="only this row")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=float, default=900, help="seconds for a test run")
    parser.add_argument("--build-timeout", type=float, default=1200, help="seconds added for the build")
    parser.add_argument("--keep", action="store_true", help="keep the build folders")
    parser.add_argument("--venv", type=Path, default=Path("build/venv"), help="Python environment of the tests")
    parser.add_argument("--results", type=Path,
                        help="results of a make test run of the same tree, used as the baselines it passed")
    parser.add_argument("--wait", type=float, default=0,
                        help="seconds to wait for a make test running side by side to record a test")
    parser.add_argument("--write-mutant", metavar="ID", help="only write the row's mutated module to --out")
    parser.add_argument("--out", type=Path, help="folder of --write-mutant")
    args = parser.parse_args()
    os.chdir(Path(__file__).resolve().parents[2])

    rows, problems = read_table(args.table)
    for problem in problems:
        print(f"error: {problem}")
    if problems:
        return 1

    if args.write_mutant:
        found = [row for row in rows if row["id"] == args.write_mutant]
        if not found or not args.out:
            print(f"error: no row {args.write_mutant} or no --out")
            return 1
        target, problem = write_mutant_module(found[0], args.out)
        if problem:
            print(f"error: {args.write_mutant}: {problem}")
            return 1
        print(f"{args.write_mutant}: wrote {target}")
        return 0
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        print(f"mutants: the table {args.table} holds no row to run")
        return 0 if not (args.unit or args.id) else 1

    args.build.mkdir(parents=True, exist_ok=True)
    tests = sorted({row["test"] for row in rows})
    args.newest = newest_source() if args.results else 0

    # Each test must pass on an unchanged copy before its mutants mean anything. A
    # test's mutants start as soon as its own baseline is known. Baseline runs and
    # mutants share the job count.
    limits = {}
    stoppable = set()
    failed_baselines = []
    results = []
    slots = threading.Semaphore(args.jobs)
    baselines = Baselines(args, slots)
    queue = Queue()

    def start(test):
        test, state, seconds, log, clean = baseline(test, args, baselines)
        recorded = " (recorded by make test)" if args.results and log.parent == args.results else ""
        print(f"baseline {test}: {state} in {seconds:.1f} s{recorded}", flush=True)
        if state != "passed":
            failed_baselines.append(test)
            print(f"  see {log}", flush=True)
            return
        limits[test] = args.build_timeout + min(args.timeout, max(60.0, 10 * seconds))
        if clean:
            stoppable.add(test)
        queue.add([row for row in rows if row["test"] == test])

    def work():
        while (row := queue.take()) is not None:
            with slots:
                results.append(mutant(row, args, limits, stoppable))
            queue.done(row)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool, \
            ThreadPoolExecutor(max_workers=len(tests)) as waiting:
        workers = [pool.submit(work) for _ in range(args.jobs)]
        for future in [waiting.submit(start, test) for test in tests]:
            future.result()
        queue.close()
        for future in workers:
            future.result()
    results += [(row, "baseline-failed", "") for row in rows if row["test"] in failed_baselines]
    results.sort(key=lambda result: result[0]["id"])

    print()
    print(f"{'id':<6} {'unit':<8} {'kind':<8} {'result':<15} {'test':<32} note")
    for row, state, note in results:
        print(f"{row['id']:<6} {row['unit']:<8} {row['kind']:<8} {state:<15} {row['test']:<32} {note}")

    counts = {}
    for _, state, _ in results:
        counts[state] = counts.get(state, 0) + 1
    print()
    print("mutants: " + ", ".join(f"{count} {state}" for state, count in sorted(counts.items())))
    bad = [row["id"] for row, state, _ in results if state not in ("killed", "waived", "equivalent")]
    if bad:
        print(f"error: not killed: {' '.join(bad)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
