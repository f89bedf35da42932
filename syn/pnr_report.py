#!/usr/bin/env python3
"""Print one layout row per unit from the flow's reports; fail on anything missing, stale or unparsed."""
import argparse
import json
import re
import sys
from pathlib import Path


def fail(unit, what):
    print(f"{unit}: {what}")
    return None


def unit_row(work, sdc, unit):
    base = work / unit
    logs = base / "logs/asap7/cuwb/base"
    stat = base / "reports/asap7/cuwb/base/synth_stat.txt"
    check = base / "check.txt"
    sizes = base / "sizes.txt"
    revision = base / "revision.txt"
    sources, sources_now = base / "sources.txt", base / "sources-now.txt"
    for path in (logs / "6_report.json", logs / "5_2_route.json", stat, check, sizes, revision, sources,
                 sources_now):
        if not path.is_file():
            return fail(unit, f"missing {path.name}")
    # a row laid out from other sources than the checked-out ones is stale
    def source_lines(path):
        return {line for line in path.read_text().splitlines() if line.strip()}

    changed = sorted(source_lines(sources) ^ source_lines(sources_now))
    if changed:
        paths = sorted({line.split()[-1] for line in changed})
        return fail(unit, f"stale, laid out at {revision.read_text().strip()} from other sources: {' '.join(paths)}")

    cells = re.findall(r"Number of cells:?\s+(\d+)|^\s*(\d+)\s+[\d.Ee+-]+\s+cells$", stat.read_text(), re.M)
    cells = [int(a or b) for a, b in cells]
    if not cells:
        return fail(unit, "no cell count in synth_stat.txt")
    finish = json.loads((logs / "6_report.json").read_text())
    route = json.loads((logs / "5_2_route.json").read_text())
    text = check.read_text()
    # the slack counts only when it was timed against the project constraints
    timed = re.search(r"^constraints: (.+)$", text, re.M)
    if not timed or Path(timed.group(1)).resolve() != sdc:
        return fail(unit, f"check.txt is not timed against {sdc}")
    if re.search(r"^\[?error", text, re.M | re.I):
        return fail(unit, "error in check.txt")
    constrained = re.search(r"^constraint check: (\w+)$", text, re.M)
    if not constrained:
        return fail(unit, "no constraint check in check.txt")
    if constrained.group(1) != "clean":
        return fail(unit, "unconstrained endpoint, port without delay, unclocked flop or loop in check.txt")
    unrouted = re.search(r"^unrouted nets: (\d+)$", text, re.M)
    slack = {}
    for corner in ("WC", "BC"):
        for kind in ("setup", "hold"):
            # every clock group of the section, the virtual port clock included
            section = re.search(rf"^corner {corner} {kind}\n(.*?)(?=^corner |\Z)", text, re.M | re.S)
            groups = re.findall(r"^\w+\s+(-?[\d.]+)$", section.group(1), re.M) if section else []
            if not groups:
                return fail(unit, f"no {corner} {kind} slack in check.txt")
            slack[corner, kind] = min(float(value) for value in groups)
    try:
        row = {
            "unit": unit,
            "sizes": sizes.read_text().strip(),
            "revision": revision.read_text().strip(),
            "cells": cells[-1],
            "area": finish["finish__design__instance__area__stdcell"],
            "util": finish["finish__design__instance__utilization"],
            "drc": route["detailedroute__route__drc_errors"],
            "unrouted": int(unrouted.group(1)) if unrouted else None,
            "slack": slack,
        }
    except KeyError as missing:
        return fail(unit, f"no {missing} in the flow metrics")
    if row["unrouted"] is None:
        return fail(unit, "no unrouted-net count in check.txt")
    return row


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--sdc", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    ok = True
    rows = []
    print("| Unit | Cells after synthesis | Area (um2) | Util | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) "
          "| DRC | Unrouted nets | Revision |")
    print("|---|---|---|---|---|---|---|---|---|---|---|")
    for unit in args.units:
        row = unit_row(args.work, args.sdc.resolve(), unit)
        if row is None:
            ok = False
            continue
        rows.append(row)
        s = row["slack"]
        name = f"{unit} at {row['sizes']}" if row["sizes"] else unit
        print(f"| {name} | {row['cells']:,} | {row['area']:,.0f} | {row['util']:.2f} | {s['WC', 'setup']:.1f} | "
              f"{s['WC', 'hold']:.1f} | {s['BC', 'setup']:.1f} | {s['BC', 'hold']:.1f} | {row['drc']} | {row['unrouted']} | "
              f"{row['revision']} |")
        clean = row["drc"] == 0 and row["unrouted"] == 0 and min(s.values()) >= 0
        ok = ok and clean

    # totals for the pieces of one unit
    if len(rows) > 1:
        cells = sum(row["cells"] for row in rows)
        area = sum(row["area"] for row in rows)
        print(f"| sum of the {len(rows)} rows | {cells:,} | {area:,.0f} | | | | | | | | |")
    print(f"pnr: all {len(args.units)} rows of the list routed and timed clean" if ok
          else f"pnr: FAIL, {len(rows)} of {len(args.units)} rows present and current")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
