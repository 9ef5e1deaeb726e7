#!/usr/bin/env python3
# ============================================================================
# test_summary.py : count test results and known failures
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

RESULT = re.compile(r"^(PASS|FAIL) (\S+?)(?::\s*(.*))?$")
STARTED = re.compile(r"^RUN  (\S+)")
TIMEOUT = re.compile(r"\*\*\* \[.*\] Error 124$")
PROCESSOR = re.compile(r"^\s+[0-9.]+ s, ([0-9.]+) s of processor time$")


def read_known(path):
    known = {}
    if not path.exists():
        sys.exit(f"error: {path} is missing")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text, _, reason = line.partition("#")
        name = text.strip()
        if not name:
            continue
        if not reason.strip():
            sys.exit(f"error: {path}:{number}: {name} has no reason after '#'")
        known[name] = reason.strip()
    return known


def read_cases(directory, target):
    """Case names listed for TARGET, or None for a target without a case list. The
    cases that TARGET runs on the public model may be listed in TARGET-public.txt."""
    path = directory / f"{target}.txt" if directory else None
    if not path or not path.exists():
        return None
    public = directory / f"{target}-public.txt"
    names = []
    for listed in (path, public):
        if listed.exists():
            names += [line.partition("#")[0].strip() for line in listed.read_text().splitlines()]
    return [name for name in names if name]


def read_processor(directory, target):
    """Processor seconds of the whole run of TARGET (builds included), or None where
    the run left no TARGET.cpu."""
    path = directory / f"{target}.cpu"
    if not path.exists():
        return None
    words = path.read_text().split()
    try:
        return sum(float(word) for word in words[-2:]) if len(words) >= 2 else None
    except ValueError:
        return None


def read_target(directory, target, cases_seconds=None):
    """Results (name, passed, reason) of one target, its seconds, the processor seconds
    of its cases and a problem, if any. cases_seconds, if given, collects the processor
    seconds of each case."""
    log = directory / f"{target}.log"
    status_file = directory / f"{target}.rc"
    if not log.exists() or not status_file.exists():
        return [], 0, 0.0, "was not run"
    words = status_file.read_text().split()
    status = int(words[0]) if words else 1
    seconds = int(words[1]) if len(words) > 1 else 0
    results = []
    running = None
    timed_out = False
    processor = 0.0
    for line in log.read_text(errors="replace").splitlines():
        timed_out = timed_out or bool(TIMEOUT.search(line))
        used = PROCESSOR.match(line)
        if used:
            processor += float(used.group(1))
            if cases_seconds is not None and running:
                cases_seconds.append((float(used.group(1)), f"{target}/{running}"))
        started = STARTED.match(line)
        match = RESULT.match(line)
        if started:
            running = started.group(1)
        elif match:
            results.append((f"{target}/{match.group(2)}", match.group(1) == "PASS", match.group(3) or ""))
            running = None
    failed = any(not passed for _, passed, _ in results)
    if timed_out:
        return results, seconds, processor, f"timed out{f' in {running}' if running else ''}"
    if running:
        return results, seconds, processor, f"ended in {running} without a result (exit {status})"
    if not results:
        return results, seconds, processor, f"printed no result (exit {status}, see {log})"
    if status != 0 and not failed:
        return results, seconds, processor, f"exited {status} after its last result"
    if status == 0 and failed:
        return results, seconds, processor, "exited 0 although a test failed"
    return results, seconds, processor, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--known", required=True, type=Path)
    parser.add_argument("--cases", type=Path, help="folder of TARGET.txt case lists")
    parser.add_argument("--slowest", type=int, default=0, help="list the N cases of most processor time")
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()

    known = read_known(args.known)
    lines = []
    passed = failed = 0
    unexpected = []
    known_seen = []
    known_passing = []
    used_known = set()
    processor_total = 0.0
    run_total = 0.0
    cases_seconds = []

    for target in args.targets:
        results, seconds, processor, problem = read_target(args.dir, target, cases_seconds)
        whole = read_processor(args.dir, target)
        run_total += whole or 0.0
        cases = read_cases(args.cases, target)
        if cases is not None:
            reported = {name for name, _, _ in results}
            results += [(f"{target}/{case}", False, "printed no PASS or FAIL line")
                        for case in cases if f"{target}/{case}" not in reported]
        target_pass = sum(1 for _, ok, _ in results if ok)
        target_fail = len(results) - target_pass
        for name, ok, reason in results:
            key = name if name in known else None
            if key:
                used_known.add(key)
                if ok:
                    known_passing.append(name)
                else:
                    known_seen.append(f"{name}: {reason}  [{known[key]}]")
            elif not ok:
                unexpected.append(f"{name}: {reason}")
        if problem:
            target_fail += 1
            if target in known:
                used_known.add(target)
                known_seen.append(f"{target}: {problem}  [{known[target]}]")
            else:
                unexpected.append(f"{target}: {problem}")
        passed += target_pass
        failed += target_fail
        processor_total += processor
        whole_text = f", {whole:6.0f} s in all" if whole is not None else ""
        lines.append(f"{target:<28} {target_pass:5d} passed {target_fail:5d} failed {seconds:6d} s"
                     f" {processor:8.0f} s of processor time in cases{whole_text}")

    lines.append("")
    if unexpected:
        lines.append("Failures:")
        lines += [f"  {entry}" for entry in unexpected]
    if known_seen:
        lines.append("Known failures:")
        lines += [f"  {entry}" for entry in known_seen]
    if known_passing:
        lines.append(f"Known failures that now pass (remove them from {args.known}):")
        lines += [f"  {entry}" for entry in known_passing]
    stale = sorted(set(known) - used_known)
    if stale:
        lines.append(f"Entries of {args.known} that no run reported:")
        lines += [f"  {entry}" for entry in stale]
    lines.append(f"known failures: {len(known_seen)}")
    lines.append(f"unexpected failures: {len(unexpected)}")
    lines.append(f"processor time in cases: {processor_total:.0f} s")
    if run_total:
        lines.append(f"processor time in all, builds and shared boots included: {run_total:.0f} s")
    if args.slowest and cases_seconds:
        lines.append(f"The {min(args.slowest, len(cases_seconds))} cases of most processor time:")
        for used, name in sorted(cases_seconds, reverse=True)[: args.slowest]:
            lines.append(f"  {used:8.1f} s {name}")
    lines.append(f"{passed} passed, {failed} failed")

    sys.stdout.write("\n".join(lines) + "\n")
    return 1 if unexpected or known_passing or passed + failed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
