#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from a merged Verilator coverage file, and the cover points."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    """Each line and branch point of an RTL file as a dictionary of its fields and count."""
    points = []
    for text in path.read_text(errors="replace").splitlines():
        if text.startswith("#") or not text.strip():
            continue
        found = POINT.match(text)
        if not found:
            sys.exit(f"report.py: cannot parse {path}: {text[:80]}")
        fields = dict(item.split("\x02", 1) for item in found.group(1).split("\x01") if item)
        if fields.get("t") in ("line", "branch") and fields.get("f", "").startswith("rtl/"):
            points.append((fields, int(found.group(2))))
    return points


def source_lines(spans):
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        yield from range(int(first), int(last or first) + 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage", type=Path)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--cover-logs", type=Path, nargs="*", default=[])
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", type=Path)
    args = parser.parse_args()

    # EXCLUSIONS
    rules = []
    for text in args.exclusions.read_text().splitlines():
        if text.strip() and not text.startswith("#"):
            fields = text.split("\t")
            if len(fields) != 3 or not fields[2].strip():
                sys.exit(f"report.py: exclusion needs a file, a pattern and a reason: {text}")
            rules.append((fields[0], re.compile(fields[1])))
    sources = {}

    def excluded(file, number):
        if file not in sources:
            sources[file] = Path(file).read_text().splitlines() if Path(file).exists() else []
        text = sources[file][number - 1] if 0 < number <= len(sources[file]) else ""
        return any(fnmatch.fnmatch(file, glob) and pattern.search(text) for glob, pattern in rules)

    # LINES AND BRANCHES
    # Points are merged over instances and tests, so a line or branch counts as hit
    # when any instance of its module reached it.
    lines = defaultdict(int)
    branches = defaultdict(int)
    for fields, count in read_points(args.coverage):
        file = fields["f"]
        spans = fields.get("S") or fields["l"]
        for number in source_lines(spans):
            if not excluded(file, number):
                lines[(file, number)] = max(lines[(file, number)], count)
        if fields["t"] == "branch" and not excluded(file, int(fields["l"])):
            key = (file, int(fields["l"]), fields.get("n"), fields.get("o"))
            branches[key] = max(branches[key], count)
    if not lines or not branches:
        print("FAIL coverage_report no RTL line or branch points in " + str(args.coverage))
        return 1

    by_file = defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), count in lines.items():
        by_file[file][0] += 1
        by_file[file][1] += count > 0
    for (file, *_), count in branches.items():
        by_file[file][2] += 1
        by_file[file][3] += count > 0
    print(f"{'file':32} {'lines':>15} {'branches':>15}")
    for file, (total, hit, branch_total, branch_hit) in sorted(by_file.items()):
        print(f"{file:32} {hit:6}/{total:<6} {100 * hit / total:5.1f}%"
              f" {branch_hit:6}/{branch_total:<6} {100 * branch_hit / max(1, branch_total):5.1f}%")
    if args.uncovered:
        with args.uncovered.open("w") as out:
            for (file, number), count in sorted(lines.items()):
                if count == 0:
                    out.write(f"line {file}:{number}: {sources[file][number - 1].strip()}\n")
            for (file, number, column, kind), count in sorted(branches.items()):
                if count == 0:
                    out.write(f"branch {file}:{number} {kind}: {sources[file][number - 1].strip()}\n")

    status = 0
    for name, points in (("lines", lines), ("branches", branches)):
        hit = sum(count > 0 for count in points.values())
        share = 100 * hit / len(points)
        verdict = "PASS" if share >= args.target else "FAIL"
        print(f"{verdict} coverage_{name} {share:.1f}% of {len(points)} {name} hit, "
              f"target {args.target:g}%{'' if verdict == 'PASS' else ', a miss'}")

    # COVER POINTS
    # The test plan's cover points, printed by the top-level bench as COVER <name> <hits>
    hits = defaultdict(int)
    for log in args.cover_logs:
        for found in re.finditer(r"^COVER (\S+) (\d+)", log.read_text(errors="replace"), re.M):
            hits[found.group(1)] += int(found.group(2))
    missed = sorted(name for name, count in hits.items() if count == 0)
    if not hits:
        print("FAIL coverage_cover_points no COVER lines in the top-level logs")
        status = 1
    elif missed:
        print(f"FAIL coverage_cover_points {len(missed)} of {len(hits)} not hit: {' '.join(missed)}")
    else:
        print(f"PASS coverage_cover_points {len(hits)} of {len(hits)} hit")
    return status


if __name__ == "__main__":
    sys.exit(main())
