#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover-point figures of the merged counts
# ============================================================================

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"(\w+)\s*:\s*cover\s+property\b")
LINE_GATE = 90.0
BRANCH_GATE = 90.0


class Failure(Exception):
    pass


# ---- Inputs -----------------------------------------------------------------


def read_list(path, seen=None):
    """Files of a .f list, following -f, as paths below the repository root."""
    seen = seen if seen is not None else []
    if not path.exists():
        raise Failure(f"file list {path} is missing")
    for line in path.read_text().splitlines():
        text = line.split("//")[0].strip()
        if not text or text.startswith("+"):
            continue
        if text.startswith("-f "):
            read_list(Path(text[3:].strip()), seen)
        elif text.endswith((".v", ".sv")):
            seen.append(text)
    return seen


def read_exclusions(path):
    """Rows of FILE, TEXT and REASON, tab separated; '#' starts a comment line."""
    rows = []
    if not path.exists():
        raise Failure(f"exclusion list {path} is missing")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            raise Failure(f"{path}:{number}: want file, line text and reason, tab separated")
        rows.append((fields[0].strip(), fields[1].strip(), fields[2].strip(), number))
    return rows


def cover_names(paths):
    """Labelled cover properties of the cover-point checkers, by file."""
    names = []
    for path in paths:
        text = re.sub(r"//[^\n]*", "", Path(path).read_text())
        names += [(Path(path).as_posix(), name) for name in COVER.findall(text)]
    return names


def merge(files, output):
    """Merges the count files with the simulator's own tool, in batches."""
    output.parent.mkdir(parents=True, exist_ok=True)
    parts = []
    batch = 200
    for start in range(0, len(files), batch):
        part = output.with_suffix(f".part{start // batch}.dat")
        run_merge([str(path) for path in files[start:start + batch]], part)
        parts.append(str(part))
    run_merge(parts, output)
    for part in parts:
        Path(part).unlink()


def run_merge(inputs, output):
    command = ["verilator_coverage", "--write", str(output)] + inputs
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not output.exists():
        raise Failure(f"verilator_coverage failed ({result.returncode}): {result.stderr.strip()[:400]}")


# ---- Points -----------------------------------------------------------------


def repository_path(name):
    """rtl/... from a file name as the simulator saw it (repository, copy or absolute)."""
    name = name.replace("\\", "/")
    index = name.rfind("/rtl/")
    if index >= 0:
        return name[index + 1:]
    return name if name.startswith("rtl/") else None


def line_set(text, fallback):
    lines = set()
    for part in (text or "").split(","):
        part = part.strip()
        if not part:
            continue
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            raise Failure(f"unparsed line set {text!r}")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {fallback}


def read_points(path):
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{path} is not a coverage file")
    for number, line in enumerate(lines[1:], 2):
        match = POINT.match(line)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line")
        keys = {}
        for field in match.group(1).split("\x01"):
            if field:
                key, _, value = field.partition("\x02")
                keys[key] = value
        if "f" not in keys or not keys.get("l", "").isdigit() or "t" not in keys:
            raise Failure(f"{path}:{number}: point without file, line or type")
        points.append((keys, int(match.group(2))))
    return points


# ---- Figures ----------------------------------------------------------------


def wiring_only(path):
    """True for a file without procedural code, which carries no coverage point."""
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", Path(path).read_text(), flags=re.S)
    return not re.search(r"\b(always|initial|function|task)\b", text)


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, type=Path, help="folder of count files, searched below")
    parser.add_argument("--merged", required=True, type=Path, help="merged count file to write")
    parser.add_argument("--list", required=True, type=Path, help="file list of the shipped RTL")
    parser.add_argument("--include", type=Path, help="folder of included RTL files")
    parser.add_argument("--exclusions", required=True, type=Path)
    parser.add_argument("--covers", nargs="*", default=[], help="cover-point checker files")
    args = parser.parse_args()

    try:
        status = report(args)
    except Failure as failure:
        print(f"FAIL coverage: {failure}")
        return 1
    return status


def report(args):
    shipped = [name for name in read_list(args.list) if not name.startswith("rtl/checkers/")]
    if args.include:
        shipped += sorted(path.as_posix() for path in args.include.glob("*.vh"))
    shipped_set = set(shipped)
    files = sorted(args.data.rglob("*.dat"))
    if not files:
        raise Failure(f"no count files below {args.data}; run make test first")
    merge(files, args.merged)
    points = read_points(args.merged)

    # Source lines of every excluded point, matched by their text. "FIRST ... LAST"
    # takes the lines from the one line with FIRST to the next line with LAST.
    excluded = {}
    for name, text, reason, number in read_exclusions(args.exclusions):
        if name not in shipped_set:
            raise Failure(f"{args.exclusions}:{number}: {name} is not shipped RTL")
        source = Path(name).read_text().splitlines()
        first, _, last = text.partition(" ... ")
        found = [index + 1 for index, line in enumerate(source) if first in line]
        if len(found) != 1:
            raise Failure(f"{args.exclusions}:{number}: text found on {len(found)} lines of {name}, want one")
        end = found[0]
        if last:
            ends = [index + 1 for index, line in enumerate(source) if index + 1 > end and last in line]
            if not ends:
                raise Failure(f"{args.exclusions}:{number}: no line with {last!r} after line {end} of {name}")
            end = ends[0]
        for line in range(found[0], end + 1):
            excluded[(name, line)] = number

    line_hits = {}
    branch_hits = {}
    user_hits = defaultdict(int)
    used_exclusions = set()
    scopes = set()
    for keys, count in points:
        scopes.update(keys.get("h", "").split("."))
        kind = keys["t"]
        if kind == "user":
            user_hits[(repository_path(keys["f"]) or keys["f"], keys.get("o", ""))] += count
            continue
        path = repository_path(keys["f"])
        if path not in shipped_set:
            continue
        if kind not in ("line", "branch"):
            raise Failure(f"point of unknown type {kind} in {path}")
        lines = line_set(keys.get("S"), int(keys["l"]))
        kept = set()
        for line in lines:
            if (path, line) in excluded:
                used_exclusions.add((path, line))
            else:
                kept.add(line)
        for line in kept:
            line_hits[(path, line)] = line_hits.get((path, line), 0) or count
        if kind == "branch" and (path, int(keys["l"])) not in excluded and kept:
            key = (path, keys["l"], keys.get("n", ""), keys.get("o", ""))
            branch_hits[key] = branch_hits.get(key, 0) or count
        elif kind == "branch":
            used_exclusions.add((path, int(keys["l"])))

    # Lines and branches never reached, for the search of missing tests
    holes = args.merged.with_name("holes.txt")
    with holes.open("w") as out:
        for path, line in sorted(key for key, count in line_hits.items() if count == 0):
            out.write(f"{path}:{line}: line\n")
        for path, line, column, comment in sorted(key for key, count in branch_hits.items() if count == 0):
            out.write(f"{path}:{line}:{column}: branch {comment}\n")

    rows = set(excluded.values())
    used_rows = {excluded[key] for key in used_exclusions}
    unused = sorted(rows - used_rows)
    if unused:
        raise Failure(f"rows of {args.exclusions} that match no point: " + ", ".join(str(row) for row in unused))

    # Table of units
    units = sorted({unit_of(name) for name in shipped if name.endswith(".v")})
    units += sorted({unit_of(name) for name in shipped} - set(units))
    table = {unit: [0, 0, 0, 0] for unit in units}
    for (path, _), count in line_hits.items():
        table[unit_of(path)][0] += count > 0
        table[unit_of(path)][1] += 1
    for (path, *_), count in branch_hits.items():
        table[unit_of(path)][2] += count > 0
        table[unit_of(path)][3] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    problems = []
    print(f"{'unit':<10} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    for unit in units:
        lines_hit, lines_total, branches_hit, branches_total = table[unit]
        if lines_total == 0 and not any(unit_of(name) == unit and name.endswith(".v") for name in shipped):
            continue
        print(f"{unit:<10} {lines_hit:>7d} / {lines_total:<5d} {percent(lines_hit, lines_total):7.2f} "
              f"{branches_hit:>7d} / {branches_total:<5d} {percent(branches_hit, branches_total):7.2f}")
        unit_files = [name for name in shipped if unit_of(name) == unit and name.endswith(".v")]
        if lines_total == 0 and not all(wiring_only(name) and Path(name).stem in scopes for name in unit_files):
            problems.append(f"unit {unit} has no coverage data")
    total = [sum(row[index] for row in table.values()) for index in range(4)]
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'total':<10} {total[0]:>7d} / {total[1]:<5d} {line_percent:7.2f} "
          f"{total[2]:>7d} / {total[3]:<5d} {branch_percent:7.2f}")
    print(f"count files {len(files)}, excluded lines {len(used_exclusions)} in {len(rows)} rows, "
          f"holes listed in {holes}")

    covered_files = {path for path, _ in line_hits}
    missing_files = sorted(name for name in shipped_set if name.endswith(".v") and name not in covered_files)
    for name in missing_files:
        if wiring_only(name) and (table[unit_of(name)][1] > 0 or Path(name).stem in scopes):
            print(f"{name}: wiring only, no coverage point")
        else:
            problems.append(f"no coverage data for {name}")
    if line_percent < LINE_GATE:
        problems.append(f"line coverage {line_percent:.2f} % is below {LINE_GATE:.0f} %")
    if branch_percent < BRANCH_GATE:
        problems.append(f"branch coverage {branch_percent:.2f} % is below {BRANCH_GATE:.0f} %")

    # Cover points of the test plan
    names = cover_names(args.covers)
    if args.covers and not names:
        problems.append("no cover property found in " + " ".join(args.covers))
    if names:
        print()
        print(f"{'cover point':<44} {'hits':>10}")
    for path, name in names:
        hits = user_hits.get((path, name), 0)
        print(f"{name:<44} {hits:>10d}")
        if hits == 0:
            problems.append(f"cover point {name} was not hit")

    print()
    for problem in problems:
        print(f"FAIL coverage: {problem}")
    if not problems:
        print(f"PASS coverage: lines {line_percent:.2f} %, branches {branch_percent:.2f} %, "
              f"{len(names)} cover points hit")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
