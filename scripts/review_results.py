#!/usr/bin/env python3
# ============================================================================
# review_results.py : results of the review record's covering runs
# ============================================================================

import argparse
import fnmatch
import re
import subprocess
import sys
from pathlib import Path

RESULT = re.compile(r"^(PASS|FAIL) (\S+?)(?::\s*(.*))?$")
NOTE = re.compile(r"\([^()]*\)")
TARGET = re.compile(r"^[a-z][a-z0-9-]*$")
CASE = re.compile(r"^[A-Za-z0-9_*]+$")
NOT_RUN = re.compile(r"^not run:\s*(\S.*)$")
COLUMN = "Covered by"


# ---- Review tables ----------------------------------------------------------


def read_tables(path):
    """Rows of every list-table as (table title, line, cells)."""
    tables = []
    lines = path.read_text().splitlines()
    index = 0
    while index < len(lines):
        match = re.match(r"^(\s*)\.\. list-table::\s*(.*)$", lines[index])
        index += 1
        if not match:
            continue
        indent = len(match.group(1))
        title = match.group(2).strip()
        rows = []
        cell_indent = None
        while index < len(lines):
            line = lines[index]
            if line.strip() and len(line) - len(line.lstrip()) <= indent:
                break
            row = re.match(r"^(\s*)\* - (.*)$", line)
            cell = re.match(r"^(\s*)  - (.*)$", line)
            if row:
                cell_indent = len(row.group(1)) + 2
                rows.append((index + 1, [row.group(2).strip()]))
            elif cell and rows and len(cell.group(1)) + 2 == cell_indent:
                rows[-1][1].append(cell.group(2).strip())
            elif line.strip() and rows and not line.lstrip().startswith(":"):
                if len(line) - len(line.lstrip()) <= cell_indent:
                    sys.exit(f"error: {path}:{index + 1}: line outside a cell of table '{title}'")
                rows[-1][1][-1] += " " + line.strip()
            index += 1
        tables.append((title, rows))
    return tables


def parse_entry(text):
    """Groups of a covering entry as (targets, cases, reason), or an error message.
    cases is empty where the whole target is the check, and reason is set for an
    entry that states that nothing was run."""
    stated = NOT_RUN.match(text.strip())
    if stated:
        return [([], [], stated.group(1))], None
    bare = NOTE.sub("", text)
    if "(" in bare or ")" in bare:
        return None, "unbalanced or nested parentheses"
    groups = []
    for part in bare.split(";"):
        targets_text, colon, cases_text = part.partition(":")
        targets = [target.strip() for target in targets_text.split(",")]
        bad = [target for target in targets if not TARGET.match(target)]
        if bad:
            return None, f"'{bad[0]}' is not a make target"
        cases = []
        if colon:
            cases = [case.strip() for case in cases_text.split(",")]
            bad = [case for case in cases if not CASE.match(case)]
            if bad:
                return None, f"'{bad[0]}' is not a case name"
        groups.append((targets, cases, None))
    return groups, None


# ---- Results ----------------------------------------------------------------


def newest_rtl(rtl):
    return max(path.stat().st_mtime for path in rtl.rglob("*") if path.is_file())


class Results:
    """Recorded logs and exit status of each target, from the first folder that
    holds both. A record older than the newest RTL file is not a result."""

    def __init__(self, folders, newest):
        self.folders = folders
        self.newest = newest
        self.cache = {}

    def target(self, name):
        if name not in self.cache:
            self.cache[name] = self.read(name)
        return self.cache[name]

    def read(self, name):
        for folder in self.folders:
            log = folder / f"{name}.log"
            status_file = folder / f"{name}.rc"
            if not log.exists() or not status_file.exists():
                continue
            if status_file.stat().st_mtime < self.newest:
                return {"problem": f"result in {folder} is older than the RTL"}
            words = status_file.read_text().split()
            cases = {}
            for line in log.read_text(errors="replace").splitlines():
                match = RESULT.match(line)
                if match:
                    cases.setdefault(match.group(2), []).append(match.group(1) == "PASS")
            status = words[0] if words else "missing"
            return {"problem": None, "status": status, "cases": cases, "folder": folder}
        return {"problem": "no recorded result"}


def case_results(results, target, pattern):
    """(case, result, problem) for each case of TARGET that PATTERN names."""
    record = results.target(target)
    if record["problem"]:
        return [(pattern, "not run", record["problem"])]
    names = sorted(fnmatch.filter(record["cases"], pattern))
    if not names:
        return [(pattern, "not run", "no such case in the log")]
    rows = []
    for name in names:
        outcomes = record["cases"][name]
        if all(outcomes):
            rows.append((name, "pass", None))
        else:
            rows.append((name, "fail", f"{outcomes.count(False)} of {len(outcomes)} runs failed"))
    return rows


def target_result(results, target):
    """The whole target as one check: exit status 0 and no FAIL line."""
    record = results.target(target)
    if record["problem"]:
        return [("", "not run", record["problem"])]
    failed = sorted(name for name, outcomes in record["cases"].items() if not all(outcomes))
    if record["status"] != "0":
        return [("", "fail", f"exit status {record['status']}")]
    if failed:
        return [("", "fail", f"failed {', '.join(failed)}")]
    return [("", "pass", None)]


# ---- Output -----------------------------------------------------------------


def rtl_state(rtl):
    """Tree hash of the RTL folder as committed, and whether it has local changes."""
    try:
        tree = subprocess.run(["git", "rev-parse", "--short=12", f"HEAD:{rtl}"], check=True,
                              capture_output=True, text=True).stdout.strip()
        changes = subprocess.run(["git", "status", "--porcelain", "--", str(rtl)], check=True,
                                 capture_output=True, text=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "on an RTL tree that git could not name"
    return f"on the RTL of git tree {tree}" + (" with uncommitted changes" if changes else "")


def write_table(path, rows, rtl_text, command):
    counts = {result: sum(1 for row in rows if row[3] == result) for result in ("pass", "fail", "not run")}
    text = [
        f".. Generated by {command} (scripts/review_results.py). Do not edit.",
        "",
        f"The table below is generated by ``{command}`` from the results that make test,",
        f"make formal and the recorded runs left in the build folder, {rtl_text}.",
        f"Of its {len(rows)} entries {counts['pass']} passed, {counts['fail']} failed and "
        f"{counts['not run']} were not run.",
        "",
        ".. list-table:: Results of the covering runs",
        "   :header-rows: 1",
        "   :widths: 8 24 52 16",
        "",
        "   * - ID",
        "     - Target",
        "     - Case",
        "     - Result",
    ]
    for identifier, target, case, result in rows:
        text += ["", f"   * - {identifier}", f"     - {target or '(none)'}",
                 f"     - {case or '(whole target)'}", f"     - {result}"]
    path.write_text("\n".join(text) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--review", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--rtl", required=True, type=Path)
    parser.add_argument("--results", required=True, type=Path, action="append",
                        help="folder of TARGET.log and TARGET.rc files, searched in order")
    parser.add_argument("--command", default="make review-results")
    args = parser.parse_args()

    results = Results(args.results, newest_rtl(args.rtl))
    rows = []
    problems = []
    seen = set()
    tables = read_tables(args.review)
    if not tables:
        sys.exit(f"error: no table in {args.review}")

    for title, table in tables:
        if not table:
            problems.append(f"table '{title}' has no rows")
            continue
        header = table[0][1]
        if COLUMN not in header or header[0] != "ID":
            problems.append(f"table '{title}' has no ID or '{COLUMN}' column")
            continue
        column = header.index(COLUMN)
        for line, cells in table[1:]:
            identifier = cells[0]
            if identifier in seen:
                problems.append(f"{args.review}:{line}: {identifier} appears twice")
            seen.add(identifier)
            if len(cells) != len(header):
                problems.append(f"{args.review}:{line}: {identifier} has {len(cells)} cells, not {len(header)}")
                rows.append((identifier, "", "", "not run"))
                continue
            groups, error = parse_entry(cells[column])
            if error:
                problems.append(f"{args.review}:{line}: {identifier}: cannot parse '{cells[column]}': {error}")
                rows.append((identifier, "", cells[column], "not run"))
                continue
            for targets, cases, reason in groups:
                if reason:
                    problems.append(f"{identifier}: not run: {reason}")
                    rows.append((identifier, "", reason, "not run"))
                    continue
                for target in targets:
                    found = []
                    if cases:
                        for case in cases:
                            found += case_results(results, target, case)
                    else:
                        found = target_result(results, target)
                    for case, result, problem in found:
                        rows.append((identifier, target, case, result))
                        if problem:
                            problems.append(f"{identifier}: {target}{f' {case}' if case else ''}: {result}, {problem}")

    write_table(args.out, rows, rtl_state(args.rtl), args.command)
    count = {result: sum(1 for row in rows if row[3] == result) for result in ("pass", "fail", "not run")}
    print(f"{args.out}: {len(rows)} entries of {len(seen)} findings")
    if problems:
        print("Problems:")
        print("\n".join(f"  {problem}" for problem in problems))
    print(f"{count['pass']} passed, {count['fail']} failed, {count['not run']} not run")
    passed = count["pass"]
    return 1 if problems or passed != len(rows) else 0


if __name__ == "__main__":
    sys.exit(main())
