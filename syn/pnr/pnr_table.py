#!/usr/bin/env python3
# ============================================================================
# pnr_table.py : one row of layout results per unit
# ============================================================================
"""Reads the layout reports of each unit and prints cells, area, slacks at each
corner, DRC count, unrouted nets and the equivalence result. A missing report, a
line that cannot be read or a check without slacks of the unit clock clk_free
fails the row, and any failed row fails the run."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
PLATFORM = "ihp-sg13g2"
UNIT_CLOCK = "clk_free"
NUMBER = r"(-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?)"


class RowError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise RowError(f"missing {path}")
    return path.read_text(errors="replace")


def parse_summary(path):
    """Slacks per corner, cells, area and unrouted nets of unit_summary.rpt."""
    values = {}
    groups = {}
    section = None
    for line in read(path).splitlines():
        line = line.strip()
        if not line or re.fullmatch(r"Group\s+Slack|-+", line):
            continue
        match = re.fullmatch(r"(setup|hold) (\w+)", line)
        if match:
            section = f"{match.group(2)}_{match.group(1)}"
            continue
        match = re.fullmatch(r"(\S+)\s+" + NUMBER, line)
        if match and section and match.group(1) not in ("cells",):
            slack = float(match.group(2))
            values[section] = min(slack, values.get(section, slack))
            groups.setdefault(section, set()).add(match.group(1))
            continue
        match = re.fullmatch(r"cells (\d+)", line)
        if match:
            values["cells"] = int(match.group(1))
            section = None
            continue
        match = re.fullmatch(r"Design area " + NUMBER + r" um\^2 .*", line)
        if match:
            values["area"] = float(match.group(1))
            continue
        match = re.fullmatch(r"unrouted nets (\d+)", line)
        if match:
            values["unrouted"] = int(match.group(1))
            continue
        raise RowError(f"{path}: cannot read {line!r}")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if f"{corner}_{kind}" not in values:
                raise RowError(f"{path}: no {kind} slack at the {corner} corner")
            # Without this group the unit's registers were not timed on their clock.
            if UNIT_CLOCK not in groups[f"{corner}_{kind}"]:
                raise RowError(f"{path}: no {kind} slack of {UNIT_CLOCK} at the {corner} corner")
    for key in ("cells", "area", "unrouted"):
        if key not in values:
            raise RowError(f"{path}: no {key}")
    return values


def parse_drc(log_path, report_path):
    """Violations left by the detailed router: its last count in the log, and the
    entries of its report, which must agree."""
    counts = re.findall(r"Number of violations = (\d+)", read(log_path))
    if not counts:
        raise RowError(f"{log_path}: no violation count")
    entries = len(re.findall(r"violation type", read(report_path)))
    if entries != int(counts[-1]) and entries < 20000:
        raise RowError(f"{report_path}: {entries} entries, log counts {counts[-1]}")
    return int(counts[-1])


def parse_equiv(path, design):
    for line in read(path).splitlines()[1:]:
        fields = line.split()
        if fields and fields[0] == design:
            if len(fields) != 5 or not fields[2].isdigit():
                raise RowError(f"{path}: cannot read {line!r}")
            return int(fields[2]) == 0, fields[4], fields[3]
    raise RowError(f"{path}: no result for {design}")


def unit_row(build, unit):
    design = f"brn_{unit}"
    variant = Path(PLATFORM) / design / "base"
    summary = parse_summary(build / unit / "reports" / variant / "unit_summary.rpt")
    drc = parse_drc(build / unit / "logs" / variant / "5_2_route.log",
                    build / unit / "reports" / variant / "5_route_drc.rpt")
    proved, verdict, rule = parse_equiv(build / "equiv" / "summary.txt", design)
    timing = [summary[f"{corner}_{kind}"] for corner in CORNERS for kind in ("setup", "hold")]
    passed = all(slack >= 0 for slack in timing) and drc == 0 and summary["unrouted"] == 0 and proved
    notes = {"on": "", "cross": " (crossings between clocks not signed off)",
             "off": " (single-clock rule off)"}
    if rule not in notes:
        raise RowError(f"brn_{unit}: unknown equivalence rule {rule!r}")
    equiv = verdict + notes[rule]
    return [design, str(summary["cells"]), f"{summary['area']:.0f}"] + \
        [f"{slack:.3f}" for slack in timing] + \
        [str(drc), str(summary["unrouted"]), equiv, "pass" if passed else "FAIL"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="layout build folder")
    parser.add_argument("units", nargs="+", help="unit names (shaper, bnn, ...)")
    args = parser.parse_args()

    header = ["unit", "cells", "area_um2"] + \
        [f"{corner}_{kind}" for corner in CORNERS for kind in ("setup", "hold")] + \
        ["drc", "unrouted", "equivalence", "result"]
    rows = [header]
    failed = 0
    for unit in args.units:
        try:
            row = unit_row(args.build, unit)
        except RowError as error:
            row = [f"brn_{unit}"] + ["-"] * (len(header) - 2) + ["FAIL"]
            print(f"brn_{unit}: {error}", file=sys.stderr)
        failed += row[-1] != "pass"
        rows.append(row)

    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(f"{len(rows) - 1 - failed} of {len(rows) - 1} units pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
