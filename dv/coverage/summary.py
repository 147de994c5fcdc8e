#!/usr/bin/env python3
"""Line, branch and cover-point totals of a merged Verilator coverage file."""

import argparse
import collections
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def read_points(path):
    """Coverage points summed over instances, keyed by file, line, column, type and arm."""
    points = {}
    for text in pathlib.Path(path).read_text().splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(part.split("\x02", 1) for part in key.split("\x01") if part)
        name = relative(fields["f"])
        # A covergroup bin is named by its hierarchy, group.coverpoint.bin, the same in every instance
        label = fields.get("h", "") if fields["t"] == "covergroup" else fields.get("o", "")
        ident = (name, int(fields["l"]), int(fields["n"]), fields["t"], label)
        point = points.setdefault(ident, {"count": 0, "lines": set(), "label": label})
        point["count"] += int(count)
        point["lines"] |= expand(fields.get("S", ""))
    return points


def relative(name):
    path = pathlib.Path(name)
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return name


def expand(spans):
    lines = set()
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Each line: FILE:LINE or FILE:FIRST-LAST, then the reason."""
    exclusions = collections.defaultdict(list)
    errors = []
    if not path:
        return exclusions, errors
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)?$", text)
        if not match or not match.group(4):
            errors.append(f"{path}:{number}: needs FILE:LINE[-LAST] and a reason")
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        exclusions[match.group(1)].append((first, last, match.group(4)))
    return exclusions, errors


def excluded(ranges, line, used):
    for first, last, reason in ranges:
        if first <= line <= last:
            used.add((first, last, reason))
            return True
    return False


def unit_of_files():
    """RTL file to unit name, from the per-unit file lists of the top."""
    units = {}
    for listing in sorted((ROOT / "rtl").glob("tjw_*.f")):
        if listing.name == "tjw_waf.f":
            continue
        unit = listing.stem[len("tjw_"):]
        for entry in listing.read_text().split():
            if entry.endswith((".v", ".sv")):
                units[f"rtl/{entry}"] = unit
    units["rtl/tjw_waf.v"] = "top"
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage file")
    parser.add_argument("--exclusions", help="exclusion list, FILE:LINE[-LAST] REASON per line")
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("--uncovered", help="write uncovered lines and branches here")
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions, errors = read_exclusions(args.exclusions)
    used = collections.defaultdict(set)

    # Lines and branches of the RTL
    line_counts = collections.defaultdict(dict)
    branches = collections.defaultdict(list)
    covers = []
    for (name, line, column, kind, arm), point in sorted(points.items()):
        ranges = exclusions.get(name, [])
        if kind in ("user", "covergroup"):
            if not excluded(ranges, line, used[name]):
                covers.append((name, line, point["label"], point["count"]))
            continue
        if not name.startswith("rtl/"):
            continue
        if kind == "branch":
            # An arm goes with its own lines, or with its decision's line when it has none
            body = point["lines"] or {line}
            if not all([excluded(ranges, number, used[name]) for number in body]):
                branches[name].append((line, arm, point["count"]))
        for number in point["lines"]:
            if excluded(ranges, number, used[name]):
                continue
            seen = line_counts[name].get(number, 0)
            line_counts[name][number] = max(seen, point["count"])

    # An entry that matches nothing fails the run. Line numbers move when the RTL changes, and a
    # stale entry could otherwise hide the line that now sits in its range.
    for name, ranges in sorted(exclusions.items()):
        if not (ROOT / name).exists():
            errors.append(f"exclusion names {name}, which does not exist")
            continue
        for first, last, reason in ranges:
            if (first, last, reason) not in used[name]:
                span = f"{first}-{last}" if last != first else f"{first}"
                errors.append(f"stale exclusion {name}:{span} ({reason}) matches no coverage point "
                              f"in this build; fix its range or remove it from {args.exclusions}")

    # Per file and per unit
    units = unit_of_files()
    by_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    rows = []
    for name in sorted(set(line_counts) | set(branches)):
        lines_hit = sum(1 for count in line_counts[name].values() if count)
        lines_all = len(line_counts[name])
        branches_hit = sum(1 for _, _, count in branches[name] if count)
        branches_all = len(branches[name])
        rows.append((name, lines_hit, lines_all, branches_hit, branches_all))
        totals = by_unit[units.get(name, "other")]
        for i, value in enumerate((lines_hit, lines_all, branches_hit, branches_all)):
            totals[i] += value

    def table(title, entries):
        print(f"{title:34} {'lines':>17} {'branches':>17}")
        for label, line_hit, line_all, branch_hit, branch_all in entries:
            print(f"{label:34} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}% "
                  f"{branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
        print()

    table("file", rows)
    table("unit", [(unit, *values) for unit, values in sorted(by_unit.items())])
    lines_hit = sum(r[1] for r in rows)
    lines_all = sum(r[2] for r in rows)
    branches_hit = sum(r[3] for r in rows)
    branches_all = sum(r[4] for r in rows)
    table("total", [("rtl", lines_hit, lines_all, branches_hit, branches_all)])

    # Cover points of the checkers
    cover_hits = collections.defaultdict(int)
    for name, line, label, count in covers:
        cover_hits[(name, line, label)] += count
    missed = [key for key, count in cover_hits.items() if not count]
    print(f"{'cover point':58} {'hits':>8}")
    for (name, line, label), count in sorted(cover_hits.items()):
        print(f"{name + ':' + str(line) + ' ' + label:58} {count:8}")
    print()

    if args.uncovered:
        with open(args.uncovered, "w") as out:
            for name in sorted(set(line_counts) | set(branches)):
                source = (ROOT / name).read_text().splitlines() if (ROOT / name).exists() else []
                missing = sorted(n for n, count in line_counts[name].items() if not count)
                arms = sorted((line, arm) for line, arm, count in branches[name] if not count)
                if not missing and not arms:
                    continue
                out.write(f"== {name}\n")
                for number in missing:
                    out.write(f"  line   {number:5} {source[number - 1].strip() if number <= len(source) else ''}\n")
                for line, arm in arms:
                    out.write(f"  branch {line:5} {arm:10} "
                              f"{source[line - 1].strip() if line <= len(source) else ''}\n")

    status = 0
    for error in errors:
        print(f"error: {error}")
        status = 1
    if percent(lines_hit, lines_all) < args.minimum or percent(branches_hit, branches_all) < args.minimum:
        print(f"FAIL: lines {percent(lines_hit, lines_all):.1f}%, branches "
              f"{percent(branches_hit, branches_all):.1f}%, minimum {args.minimum:.0f}%")
        status = 1
    if missed:
        for name, line, label in sorted(missed):
            print(f"missed: {name}:{line} {label}")
        print(f"FAIL: {len(missed)} cover points never hit")
        status = 1
    if status == 0:
        print(f"PASS: lines {percent(lines_hit, lines_all):.1f}%, branches "
              f"{percent(branches_hit, branches_all):.1f}%, all {len(cover_hits)} cover points hit")
    return status


if __name__ == "__main__":
    sys.exit(main())
