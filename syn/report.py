#!/usr/bin/env python3
"""Summarize a synthesis or layout run of the stock flow and check its limits."""

import json
import re
import sys
from pathlib import Path

ROTATOR_SHARE_LIMIT = 15.0  # percent of standard-cell area, macros excluded
MACRO_PREFIX = "fakeram"


class ParseError(Exception):
    pass


def run_dirs(work, top):
    tail = Path("asap7") / top / "base"
    return {name: Path(work) / name / tail for name in ("reports", "logs", "results")}


def need(match, what, source):
    if match is None:
        raise ParseError(f"{source}: no {what}")
    return match


# SYNTHESIS STATISTICS
def parse_stat(path):
    """Per module: local area, local cell count, macro counts, submodule counts."""
    text = path.read_text()
    modules = {}
    for block in re.split(r"^=== ", text, flags=re.M)[1:]:
        name, _, body = block.partition(" ===")
        if name == "design hierarchy":
            continue
        area = need(re.search(r"Chip area for (?:top )?module '\\?(.+?)': ([0-9.]+)", body),
                    f"chip area of {name}", path)
        if area.group(1) != name:
            raise ParseError(f"{path}: area line names {area.group(1)}, block is {name}")
        cells = need(re.search(r"^\s+(\d+)\s+\S+\s+cells$", body, flags=re.M),
                     f"cell count of {name}", path)
        macros = {m.group(2): int(m.group(1)) for m in
                  re.finditer(rf"^\s+(\d+)\s+\S+\s+({MACRO_PREFIX}\S+)$", body, flags=re.M)}
        subs = {}
        sub_part = re.search(r"submodules\n((?:\s+\d+\s+-\s+\S+\n)+)", body)
        if sub_part:
            for line in sub_part.group(1).splitlines():
                count, _, sub = line.split()
                subs[sub] = int(count)
        modules[name] = {"area": float(area.group(2)), "cells": int(cells.group(1)),
                         "macros": macros, "subs": subs}
    if not modules:
        raise ParseError(f"{path}: no module statistics")
    return modules


def macro_areas(lib_dir, names):
    """Area of each macro from its own Liberty file."""
    areas = {}
    for name in names:
        lib = Path(lib_dir) / f"{name}.lib"
        text = lib.read_text()
        cell = need(re.search(rf"^\s*cell\s*\(\s*\"?{name}\"?\s*\)", text, flags=re.M),
                    f"cell {name}", lib)
        area = need(re.search(r"^\s*area\s*:\s*([0-9.]+)", text[cell.end():], flags=re.M),
                    "area", lib)
        areas[name] = float(area.group(1))
    return areas


def totals(modules, name, macro_area):
    """Area, cells and macro area of a module with everything below it."""
    module = modules.get(name)
    if module is None:
        raise ParseError(f"no statistics for module {name}")
    area = module["area"]
    cells = module["cells"]
    macros = 0.0
    for macro, count in module["macros"].items():
        if macro not in macro_area:
            raise ParseError(f"no library area for {macro}")
        macros += count * macro_area[macro]
        cells -= count
    for sub, count in module["subs"].items():
        sub_area, sub_cells, sub_macros = totals(modules, sub, macro_area)
        area += count * sub_area
        cells += count * sub_cells
        macros += count * sub_macros
    return area, cells, macros


def instance_counts(modules, name, factor=1, counts=None):
    counts = {} if counts is None else counts
    for sub, count in modules[name]["subs"].items():
        counts[sub] = counts.get(sub, 0) + factor * count
        instance_counts(modules, sub, factor * count, counts)
    return counts


def parse_timing(path):
    """Worst setup and hold slack per corner, as printed by timing.tcl."""
    slack = {}
    for match in re.finditer(r"^(\w+) (setup|hold) worst_slack_ps (-?[0-9.]+)$",
                             path.read_text(), flags=re.M):
        slack[(match.group(1), match.group(2))] = float(match.group(3))
    for key in (("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")):
        if key not in slack:
            raise ParseError(f"{path}: no {key[1]} slack at {key[0]}")
    return slack


def synth(work, top, lib_dir):
    dirs = run_dirs(work, top)
    modules = parse_stat(dirs["reports"] / "synth_stat.txt")
    macro_area = macro_areas(lib_dir, {name for module in modules.values()
                                       for name in module["macros"]})
    area, cells, macros = totals(modules, top, macro_area)
    std_area = area - macros

    rotators = {name: count for name, count in instance_counts(modules, top).items()
                if name.startswith("mfh_rotator")}
    if not rotators:
        raise ParseError("no mfh_rotator module kept in the netlist")
    rotator_area = sum(count * totals(modules, name, macro_area)[0]
                       for name, count in rotators.items())
    share = 100.0 * rotator_area / std_area
    slack = parse_timing(dirs["reports"] / "1_synth_timing.rpt")

    rows = [
        ("standard cells", f"{cells}"),
        ("standard-cell area (um2)", f"{std_area:.1f}"),
        ("macro area (um2)", f"{macros:.1f}"),
        ("rotator instances", f"{sum(rotators.values())}"),
        ("rotator area (um2)", f"{rotator_area:.1f}"),
        ("rotator share (%)", f"{share:.2f}"),
    ]
    rows += [(f"worst {check} slack at {corner} (ps)", f"{value:.1f}")
             for (corner, check), value in sorted(slack.items(), reverse=True)]
    width = max(len(label) for label, _ in rows)
    for label, value in rows:
        print(f"{label:<{width}}  {value}")

    failures = []
    if share >= ROTATOR_SHARE_LIMIT:
        failures.append(f"rotator share {share:.2f}% is not under {ROTATOR_SHARE_LIMIT}%")
    if slack[("WC", "setup")] < 0:
        failures.append(f"negative setup slack at WC ({slack[('WC', 'setup')]:.1f} ps)")
    return failures


# LAYOUT
def pnr(work, top):
    dirs = run_dirs(work, top)
    route_log = dirs["logs"] / "5_2_route.json"
    route = json.loads(route_log.read_text())
    key = "detailedroute__route__drc_errors"
    if not isinstance(route.get(key), int):
        raise ParseError(f"{route_log}: no metric {key}")
    drc = route[key]

    timing_report = dirs["reports"] / "6_final_timing.rpt"
    slack = parse_timing(timing_report)
    unrouted = need(re.search(r"^unrouted_nets (\d+)$", timing_report.read_text(), flags=re.M),
                    "unrouted net count", timing_report)
    unrouted = int(unrouted.group(1))

    rows = [("router DRC violations", f"{drc}"), ("unrouted nets", f"{unrouted}")]
    rows += [(f"worst {check} slack at {corner} (ps)", f"{value:.1f}")
             for (corner, check), value in sorted(slack.items(), reverse=True)]
    width = max(len(label) for label, _ in rows)
    for label, value in rows:
        print(f"{label:<{width}}  {value}")

    failures = []
    if drc:
        failures.append(f"{drc} router DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    failures += [f"negative {check} slack at {corner} ({value:.1f} ps)"
                 for (corner, check), value in sorted(slack.items()) if value < 0]
    return failures


def main():
    usage = "usage: report.py synth WORK_HOME DESIGN_NAME LIB_DIR | pnr WORK_HOME DESIGN_NAME"
    if len(sys.argv) < 4 or sys.argv[1] not in ("synth", "pnr"):
        sys.exit(usage)
    mode, work, top = sys.argv[1:4]
    if mode == "synth" and len(sys.argv) != 5:
        sys.exit(usage)
    try:
        failures = synth(work, top, sys.argv[4]) if mode == "synth" else pnr(work, top)
    except (OSError, ValueError, ParseError) as error:
        sys.exit(f"report.py: cannot read the {mode} results: {error}")
    for failure in failures:
        print(f"FAIL {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
