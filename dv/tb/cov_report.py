#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import re
import sys


def read_points(paths):
    points = collections.Counter()
    for path in paths:
        with open(path, errors="replace") as handle:
            for line in handle:
                match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
                if not match:
                    continue
                fields = {}
                for item in match.group(1).split("\x01"):
                    if "\x02" in item:
                        key, value = item.split("\x02", 1)
                        fields[key] = value
                points[tuple(sorted(fields.items()))] += int(match.group(2))
    return points


def table_rows(text, title):
    """Rows of the first list-table under the heading title, without its header row."""
    lines = text.splitlines()
    try:
        start = next(i for i, line in enumerate(lines) if line.strip() == title)
    except StopIteration:
        return None
    # a section without a table of its own has no rows
    for i in range(start + 2, len(lines)):
        if lines[i].startswith(".. list-table::"):
            start = i
            break
        if re.match(r"^[~=^-]{3,}$", lines[i]):
            return []
    else:
        return []
    rows = []
    row = None
    for line in lines[start + 1:]:
        if line.strip() and not line.startswith(" "):
            break
        item = re.match(r"^   (\*| ) - (.*)$", line)
        if item:
            if item.group(1) == "*":
                row = [item.group(2).strip()]
                rows.append(row)
            elif row is not None:
                row.append(item.group(2).strip())
        elif row is not None and line.startswith("       ") and line.strip():
            row[-1] += " " + line.strip()
    return rows[1:]


def literal(cell):
    return cell.replace("``", "").strip()


def parse_lines(spec):
    out = set()
    for part in spec.split(","):
        part = part.strip()
        if "-" in part:
            low, high = part.split("-")
            out.update(range(int(low), int(high) + 1))
        elif part:
            out.add(int(part))
    return out


def main(argv=None):
    parser = argparse.ArgumentParser(description="line, branch and cover point figures from Verilator coverage data")
    parser.add_argument("--doc", required=True, help="verification chapter with the exclusion tables")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--uncovered", help="file to list uncovered lines and branches in")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args(argv)

    points = read_points(args.data)
    text = open(args.doc).read()
    excluded_rows = table_rows(text, "Coverage exclusions")
    waived_rows = table_rows(text, "Unhit cover points")
    if excluded_rows is None or waived_rows is None:
        print("RESULT FAIL coverage: the exclusion tables are missing from the verification chapter")
        return 1
    exclusions = []
    for row in excluded_rows:
        if len(row) < 3:
            print(f"RESULT FAIL coverage: exclusion row {row} has no reason")
            return 1
        exclusions.append((literal(row[0]), parse_lines(literal(row[1]))))
    waived = {literal(row[0]): row[1] for row in waived_rows if len(row) >= 2}

    # source points summed over instances
    source = collections.Counter()
    bins = collections.Counter()
    for key, count in points.items():
        fields = dict(key)
        kind = fields.get("t", "")
        if kind == "covergroup":
            name = fields.get("h", "")
            name = re.sub(r"^__vlAnonCG_", "", name)
            bins[name] += count
            continue
        if kind not in ("line", "branch") or not fields.get("f", "").startswith("rtl/"):
            continue
        line = int(fields.get("l", "0"))
        source[(kind, fields["f"], line, fields.get("n", ""), fields.get("o", ""))] += count

    totals = {}
    used = collections.Counter()
    missed = []
    for kind in ("line", "branch"):
        hit = total = 0
        for (k, path, line, column, comment), count in sorted(source.items()):
            if k != kind:
                continue
            skip = False
            for index, (pattern, lines) in enumerate(exclusions):
                if fnmatch.fnmatch(path, pattern) and (not lines or line in lines):
                    used[index] += 1
                    skip = True
            if skip:
                continue
            total += 1
            if count > 0:
                hit += 1
            else:
                missed.append(f"{kind} {path}:{line} {comment}")
        totals[kind] = (hit, total)

    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            handle.write("\n".join(missed) + "\n")

    failed = False
    for kind, (hit, total) in totals.items():
        share = 100.0 * hit / total if total else 0.0
        verdict = "PASS" if total and share >= args.limit else "FAIL"
        failed |= verdict == "FAIL"
        print(f"{kind}: {hit} of {total} points ({share:.2f}%) against {args.limit:.0f}% {verdict}")
    for index, (pattern, lines) in enumerate(exclusions):
        if used[index] == 0:
            print(f"exclusion {pattern} {sorted(lines)[:1]} matches no point")
            failed = True

    if not bins:
        print("cover points: none found in the coverage data")
        failed = True
    hit_bins = sum(1 for count in bins.values() if count > 0)
    for name, count in sorted(bins.items()):
        if count > 0:
            print(f"cover {name}: {count}")
        elif name in waived:
            print(f"cover {name}: UNHIT, waived ({waived[name]})")
        else:
            print(f"cover {name}: UNHIT")
            failed = True
    for name in sorted(set(waived) - set(bins)):
        print(f"cover {name}: listed as unhit but not in the coverage data")
        failed = True
    waived_hit = sorted(name for name in waived if bins.get(name, 0) > 0)
    for name in waived_hit:
        print(f"cover {name}: hit, so its waiver must be removed")
        failed = True
    unhit = len(bins) - hit_bins
    print(f"cover points: {hit_bins} of {len(bins)} hit, {unhit} unhit of which "
          f"{sum(1 for n in bins if bins[n] == 0 and n in waived)} listed with a reason")
    print(f"RESULT {'FAIL' if failed else 'PASS'} coverage")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
