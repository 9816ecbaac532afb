#!/usr/bin/env python3
"""Summarize a synthesis or layout run of the stock flow and check its limits."""

import json
import re
import sys
from pathlib import Path

ROTATOR_SHARE_LIMIT = 15.0  # percent of standard-cell area, macros excluded
FLOP_ARRAY_LIMIT = 4096  # bits in one register or inferred memory
PNR_CELL_LIMIT = 40000  # standard cells of one layout
MACRO_PREFIX = "fakeram"
FLOP_PREFIXES = ("DFF", "SDF")
LATCH_PREFIXES = ("DHL", "DLL")


class ParseError(Exception):
    pass


def run_dirs(work, top):
    tail = Path("asap7") / top / "base"
    return {name: Path(work) / name / tail for name in ("reports", "logs", "results")}


def need(match, what, source):
    if match is None:
        raise ParseError(f"{source}: no {what}")
    return match


def instance_path(module):
    """slang names a parameterized instance <module>$<instance path>."""
    return module.partition("$")[2] or module


# SYNTHESIS STATISTICS
def parse_stat(path):
    """Per module: local area, cells by type, macro counts, submodule counts."""
    text = path.read_text()
    modules = {}
    for block in re.split(r"^=== ", text, flags=re.M)[1:]:
        name, _, body = block.partition(" ===")
        name = name.lstrip("\\")
        if name == "design hierarchy":
            continue
        area = need(re.search(r"Chip area for (?:top )?module '\\?(.+?)': ([0-9.]+)", body),
                    f"chip area of {name}", path)
        if area.group(1) != name:
            raise ParseError(f"{path}: area line names {area.group(1)}, block is {name}")
        cells = need(re.search(r"^\s+(\d+)\s+\S+\s+cells$", body, flags=re.M),
                     f"cell count of {name}", path)
        types = {m.group(2): int(m.group(1)) for m in
                 re.finditer(r"^\s+(\d+)\s+[0-9.eE+-]+\s+(\w+_ASAP7\w*|\w*fakeram\w*)$",
                              body, flags=re.M)}
        if sum(types.values()) != int(cells.group(1)):
            raise ParseError(f"{path}: cell types of {name} do not add up to its cell count")
        macros = {cell: count for cell, count in types.items() if cell.startswith(MACRO_PREFIX)}
        subs = {}
        sub_part = re.search(r"submodules\n((?:\s+\d+\s+-\s+\S+\n)+)", body)
        if sub_part:
            for line in sub_part.group(1).splitlines():
                count, _, sub = line.split()
                subs[sub.lstrip("\\")] = int(count)
        modules[name] = {"area": float(area.group(2)), "cells": int(cells.group(1)),
                         "types": types, "macros": macros, "subs": subs}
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
    """Area, standard cells, macro area, flops and latches of a module and everything below."""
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
    flops = sum(n for cell, n in module["types"].items() if cell.startswith(FLOP_PREFIXES))
    latches = sum(n for cell, n in module["types"].items() if cell.startswith(LATCH_PREFIXES))
    result = {"area": area, "cells": cells, "macro_area": macros, "flops": flops,
              "latches": latches}
    for sub, count in module["subs"].items():
        below = totals(modules, sub, macro_area)
        for key in result:
            result[key] += count * below[key]
    return result


def instance_counts(modules, name, factor=1, counts=None):
    counts = {} if counts is None else counts
    for sub, count in modules[name]["subs"].items():
        counts[sub] = counts.get(sub, 0) + factor * count
        instance_counts(modules, sub, factor * count, counts)
    return counts


# FLOP ARRAYS
def parse_registers(path):
    """Bits per register and per inferred memory of every module, as elaborated.

    A register is every flop bit of one declared variable, whatever its
    unpacked indices or struct fields, so a split array still counts whole.
    """
    text = path.read_text()
    registers = {}
    for block in re.split(r"^module ", text, flags=re.M)[1:]:
        name = block.split("\n", 1)[0].strip().lstrip("\\")
        bits = {}
        for cell in re.finditer(r"^  cell \$\w*dff\w* (\S+)\n(.*?)^  end$", block,
                                flags=re.M | re.S):
            width = need(re.search(r"^\s+parameter \\WIDTH (\d+)$", cell.group(2), flags=re.M),
                         f"width of {cell.group(1)} in {name}", path)
            if cell.group(1).startswith("$driver$"):
                signal = cell.group(1)[len("$driver$"):]
            else:
                signal = need(re.search(r"^\s+connect \\Q \\?(\S+)", cell.group(2), flags=re.M),
                              f"output of {cell.group(1)} in {name}", path).group(1)
            base = re.split(r"[.\[]", signal, maxsplit=1)[0]
            bits[base] = bits.get(base, 0) + int(width.group(1))
        for memory in re.finditer(r"^  memory width (\d+) size (\d+) \\?(\S+)$", block,
                                  flags=re.M):
            bits[memory.group(3)] = int(memory.group(1)) * int(memory.group(2))
        registers[name] = bits
    if not registers:
        raise ParseError(f"{path}: no modules")
    return registers


def largest_register(registers, root, excluded=()):
    """Largest register or memory below an instance path, outside the excluded paths."""
    best = ("-", 0)
    for module, bits in registers.items():
        path = instance_path(module)
        if path != root and not path.startswith(root + "."):
            continue
        if any(path == other or path.startswith(other + ".") for other in excluded):
            continue
        for register, size in bits.items():
            if size > best[1]:
                best = (f"{path[len(root) + 1:]}.{register}".lstrip("."), size)
    return best


# UNIT TABLE
SUM_KEYS = ("area", "cells", "macro_area", "flops", "latches")


def unit_rows(modules, registers, top, macro_area, nested=()):
    """One row per kept module directly below the top, then the top's own logic.

    A nested layout unit, named <unit>.<instance>, gets a row of its own after
    the unit around it, and its figures are taken out of that unit's.
    """
    rows = []
    for sub, count in sorted(modules[top]["subs"].items(), key=lambda item: instance_path(item[0])):
        if count != 1:
            raise ParseError(f"module {sub} is placed {count} times under {top}")
        figures = totals(modules, sub, macro_area)
        figures["instance"] = instance_path(sub).rpartition(".")[2]
        figures["label"] = f"{sub.partition('$')[0]} ({figures['instance']})"
        inner_rows = []
        inner_paths = []
        for inner, inner_count in sorted(modules[sub]["subs"].items()):
            name = instance_path(inner).rpartition(".")[2]
            if f"{figures['instance']}.{name}" not in nested:
                continue
            inner_paths.append(instance_path(inner))
            if inner_count != 1:
                raise ParseError(f"module {inner} is placed {inner_count} times under {sub}")
            inner_figures = totals(modules, inner, macro_area)
            for key in SUM_KEYS:
                figures[key] -= inner_figures[key]
            inner_figures["array"] = largest_register(registers, instance_path(inner))
            inner_figures["instance"] = f"{figures['instance']}.{name}"
            inner_figures["label"] = f"{inner.partition('$')[0]} ({name})"
            inner_rows.append(inner_figures)
        figures["array"] = largest_register(registers, instance_path(sub), inner_paths)
        rows.append(figures)
        rows += inner_rows
    own = dict(modules[top], subs={})
    figures = totals({top: own}, top, macro_area)
    kept = [instance_path(sub) for sub in modules[top]["subs"]]
    figures["array"] = largest_register(registers, top, kept)
    figures["label"] = f"{top} (own logic)"
    figures["instance"] = top
    rows.append(figures)
    return rows


def print_table(header, lines):
    widths = [max(len(line[i]) for line in [header] + lines) for i in range(len(header))]
    for line in [header] + lines:
        print("  ".join(f"{field:<{widths[i]}}" for i, field in enumerate(line)).rstrip())


def print_unit_table(rows, whole):
    header = ("unit", "cells", "area (um2)", "flops", "largest flop array (bits)")
    lines = [(row["label"], f"{row['cells']}", f"{row['area'] - row['macro_area']:.1f}",
              f"{row['flops']}", f"{row['array'][0]} ({row['array'][1]})") for row in rows]
    lines.append(("whole block", f"{whole['cells']}",
                  f"{whole['area'] - whole['macro_area']:.1f}", f"{whole['flops']}", ""))
    print_table(header, lines)


def unit_failures(rows, whole, layout_units=()):
    """Flop arrays, latches, and every unit's place in the layout split.

    A layout unit named <instance>:reduced is laid out at a smaller size than
    the block's, and its own run checks its cell count. A unit inside another
    is named <unit>.<instance>.
    """
    failures = []
    for row in rows:
        if row["array"][1] > FLOP_ARRAY_LIMIT:
            failures.append(f"{row['label']}: {row['array'][0]} is {row['array'][1]} bits, "
                            f"over {FLOP_ARRAY_LIMIT}")
    if whole["latches"]:
        failures.append(f"{whole['latches']} latches in the netlist")
    if not layout_units:
        return failures
    by_instance = {row["instance"]: row for row in rows}
    split = dict(unit.partition(":")[::2] for unit in layout_units)
    failures += [f"{row['label']} is in no layout unit" for row in rows[:-1]
                 if row["instance"] not in split]
    for unit, size in split.items():
        if unit not in by_instance:
            failures.append(f"layout unit {unit} is not a kept module of the block")
        elif size != "reduced" and by_instance[unit]["cells"] >= PNR_CELL_LIMIT:
            failures.append(f"layout unit {unit} has {by_instance[unit]['cells']} cells, "
                            f"not under {PNR_CELL_LIMIT}")
    return failures


def size_failures(whole, top):
    if whole["cells"] >= PNR_CELL_LIMIT:
        return [f"{top} has {whole['cells']} cells, not under {PNR_CELL_LIMIT}"]
    return []


SUMMARY_LINES = (
    (r"(\w+) (setup|hold) worst_slack_ps (-?[0-9.]+)", lambda m: ((m[1], m[2]), float(m[3]))),
    (r"(\w+) (input_hold|output_hold) worst_slack_ps (-?[0-9.]+|none)",
     lambda m: ((m[1], m[2]), None if m[3] == "none" else float(m[3]))),
    (r"(cells|macros|unrouted_nets) (\d+)", lambda m: (m[1], int(m[2]))),
    (r"(core_area_um2|utilization_pct) ([0-9.]+)", lambda m: (m[1], float(m[2]))),
)
SLACK_KEYS = (("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold"))
BOUNDARY_KEYS = tuple((corner, side) for corner in ("WC", "BC")
                      for side in ("input_hold", "output_hold"))
LAYOUT_KEYS = ("cells", "macros", "core_area_um2", "utilization_pct", "unrouted_nets")


def parse_timing(path, keys=SLACK_KEYS):
    """The summary section written by timing.tcl, every line of it parsed."""
    lines = path.read_text().splitlines()
    if "summary" not in lines or "end summary" not in lines:
        raise ParseError(f"{path}: no summary section")
    begin = lines.index("summary") + 1
    figures = {}
    for line in lines[begin:lines.index("end summary", begin)]:
        for pattern, read in SUMMARY_LINES:
            match = re.fullmatch(pattern, line)
            if match:
                key, value = read(match)
                figures[key] = value
                break
        else:
            raise ParseError(f"{path}: unparsed summary line '{line}'")
    for key in keys:
        if key not in figures:
            raise ParseError(f"{path}: no {' at '.join(reversed(key)) if isinstance(key, tuple) else key}")
    return figures


def parse_paths(path):
    """Worst setup slack at WC into each register group, as printed by paths.tcl."""
    groups = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "group":
            if len(fields) != 4 or fields[2] == "none":
                raise ParseError(f"{path}: no timed path into {' '.join(fields[1:2])}")
            groups.append((fields[1], float(fields[2]), fields[3]))
    if not groups:
        raise ParseError(f"{path}: no register groups")
    return groups


def print_rows(rows):
    width = max(len(label) for label, _ in rows)
    for label, value in rows:
        print(f"{label:<{width}}  {value}")


def unit_report(work, top, lib_dir, layout_units):
    dirs = run_dirs(work, top)
    modules = parse_stat(dirs["reports"] / "synth_stat.txt")
    registers = parse_registers(dirs["results"] / "1_1_yosys_canonicalize.rtlil")
    macro_area = macro_areas(lib_dir, {name for module in modules.values()
                                       for name in module["macros"]})
    whole = totals(modules, top, macro_area)
    nested = {unit.partition(":")[0] for unit in layout_units if "." in unit.partition(":")[0]}
    rows = unit_rows(modules, registers, top, macro_area, nested)
    print_unit_table(rows, whole)
    return modules, macro_area, whole, unit_failures(rows, whole, layout_units)


def synth(work, top, lib_dir):
    dirs = run_dirs(work, top)
    modules, macro_area, whole, failures = unit_report(work, top, lib_dir, ())
    std_area = whole["area"] - whole["macro_area"]

    rotators = {name: count for name, count in instance_counts(modules, top).items()
                if name.startswith("mfh_rotator")}
    if not rotators:
        raise ParseError("no mfh_rotator module kept in the netlist")
    rotator_area = sum(count * totals(modules, name, macro_area)["area"]
                       for name, count in rotators.items())
    share = 100.0 * rotator_area / std_area
    slack = {key: value for key, value in parse_timing(dirs["reports"] / "1_synth_timing.rpt").items()
             if key in SLACK_KEYS}
    paths = parse_paths(dirs["reports"] / "1_synth_paths.rpt")

    rows = [
        ("standard cells", f"{whole['cells']}"),
        ("standard-cell area (um2)", f"{std_area:.1f}"),
        ("macro area (um2)", f"{whole['macro_area']:.1f}"),
        ("rotator instances", f"{sum(rotators.values())}"),
        ("rotator area (um2)", f"{rotator_area:.1f}"),
        ("rotator share (%)", f"{share:.2f}"),
    ]
    rows += [(f"worst {check} slack at {corner} (ps)", f"{value:.1f}")
             for (corner, check), value in sorted(slack.items(), reverse=True)]
    for group, value, start in paths:
        end, _, begin = group.partition(",")
        if group == "*,*":
            label = "between flops"
        else:
            label = f"into {end} from {begin}" if begin else f"into {end}"
        rows.append((f"setup slack at WC {label} (ps)", f"{value:.1f}, launched by {start}"))
    print()
    print_rows(rows)

    if share >= ROTATOR_SHARE_LIMIT:
        failures.append(f"rotator share {share:.2f}% is not under {ROTATOR_SHARE_LIMIT}%")
    if slack[("WC", "setup")] < 0:
        failures.append(f"negative setup slack at WC ({slack[('WC', 'setup')]:.1f} ps)")
    return failures


def core(work, top, lib_dir):
    """A block without rotators: its unit table, size and slack at both corners."""
    dirs = run_dirs(work, top)
    _, _, whole, failures = unit_report(work, top, lib_dir, ())
    slack = {key: value for key, value in parse_timing(dirs["reports"] / "1_synth_timing.rpt").items()
             if key in SLACK_KEYS}
    rows = [("standard cells", f"{whole['cells']}"),
            ("standard-cell area (um2)", f"{whole['area'] - whole['macro_area']:.1f}"),
            ("flops", f"{whole['flops']}")]
    rows += [(f"worst {check} slack at {corner} (ps)", f"{value:.1f}")
             for (corner, check), value in sorted(slack.items(), reverse=True)]
    print()
    print_rows(rows)
    if slack[("WC", "setup")] < 0:
        failures.append(f"negative setup slack at WC ({slack[('WC', 'setup')]:.1f} ps)")
    return failures


# LAYOUT
PNR_COLUMNS = ("unit", "cells", "macros", "core (um2)", "util (%)", "WC setup", "WC hold",
               "BC setup", "BC hold", "BC in hold", "BC out hold", "DRC", "unrouted")


def pnr_figures(work, top):
    """Layout figures of one unit from its routed timing report and router metrics."""
    dirs = run_dirs(work, top)
    figures = parse_timing(dirs["reports"] / "6_final_timing.rpt",
                           SLACK_KEYS + BOUNDARY_KEYS + LAYOUT_KEYS)
    route_log = dirs["logs"] / "5_2_route.json"
    key = "detailedroute__route__drc_errors"
    drc = json.loads(route_log.read_text()).get(key)
    if not isinstance(drc, int):
        raise ParseError(f"{route_log}: no metric {key}")
    figures["drc"] = drc
    return figures


def pnr_failures(unit, figures):
    failures = [f"{unit}: negative {check} slack at {corner} ({figures[(corner, check)]:.1f} ps)"
                for corner, check in SLACK_KEYS if figures[(corner, check)] < 0]
    if figures["drc"]:
        failures.append(f"{unit}: {figures['drc']} router DRC violations")
    if figures["unrouted_nets"]:
        failures.append(f"{unit}: {figures['unrouted_nets']} unrouted nets")
    return failures


def pnr_row(unit, figures):
    return (unit, f"{figures['cells']}", f"{figures['macros']}", f"{figures['core_area_um2']:.1f}",
            f"{figures['utilization_pct']:.1f}",
            *(f"{figures[key]:.1f}" for key in SLACK_KEYS),
            *("none" if figures[("BC", side)] is None else f"{figures[('BC', side)]:.1f}"
              for side in ("input_hold", "output_hold")),
            f"{figures['drc']}", f"{figures['unrouted_nets']}")


def pnr(work, top, lib_dir):
    """The layout figures of one unit, and its synthesized size checked."""
    modules = parse_stat(run_dirs(work, top)["reports"] / "synth_stat.txt")
    macro_area = macro_areas(lib_dir, {name for module in modules.values()
                                       for name in module["macros"]})
    failures = size_failures(totals(modules, top, macro_area), top)
    unit = Path(work).name
    figures = pnr_figures(work, top)
    print_table(PNR_COLUMNS, [pnr_row(unit, figures)])
    return failures + pnr_failures(unit, figures)


def pnr_table(pnr_work, units):
    """One row per unit whose layout has finished. Slack is in ps."""
    rows, failures, waiting = [], [], []
    for unit, _, top in (entry.partition(":") for entry in units):
        work = Path(pnr_work) / unit
        if not (run_dirs(work, top)["results"] / "6_final.odb").exists():
            waiting.append(unit)
            continue
        figures = pnr_figures(work, top)
        rows.append(pnr_row(unit, figures))
        failures += pnr_failures(unit, figures)
    if rows:
        print_table(PNR_COLUMNS, rows)
    if waiting:
        failures.append(f"not laid out: {' '.join(waiting)}")
    return failures


# CLOCK LATENCY
LATENCY_LINES = (
    (r"stage (\w+) (extracted|placement)", lambda m: ("stage", (m[1], m[2]))),
    (r"reference_pin (\S+)", lambda m: ("reference_pin", m[1])),
    (r"(reference)_ps (-?[0-9.]+)", lambda m: (m[1], (float(m[2]), ""))),
    (r"(smallest|median|largest)_ps (-?[0-9.]+) (\S+)", lambda m: (m[1], (float(m[2]), m[3]))),
    (r"(registers|registers_below_reference) (\d+)", lambda m: (m[1], int(m[2]))),
)
LATENCY_KEYS = ("stage", "reference_pin", "reference", "smallest", "median", "largest", "registers",
                "registers_below_reference")


def latency(work, top, stage):
    """The reference flop's clock latency at WC beside the unit's own spread."""
    path = run_dirs(work, top)["reports"] / f"{stage}_latency.rpt"
    lines = path.read_text().splitlines()
    if "summary" not in lines or "end summary" not in lines:
        raise ParseError(f"{path}: no summary section")
    begin = lines.index("summary") + 1
    figures = {}
    for line in lines[begin:lines.index("end summary", begin)]:
        for pattern, read in LATENCY_LINES:
            match = re.fullmatch(pattern, line)
            if match:
                key, value = read(match)
                figures[key] = value
                break
        else:
            raise ParseError(f"{path}: unparsed summary line '{line}'")
    for key in LATENCY_KEYS:
        if key not in figures:
            raise ParseError(f"{path}: no {key}")
    if figures["stage"][0] != stage:
        raise ParseError(f"{path}: written for stage {figures['stage'][0]}")
    if figures["registers"] == 0:
        raise ParseError(f"{path}: no registers")
    rank = 100.0 * figures["registers_below_reference"] / figures["registers"]
    rows = [("stage", f"{stage}, {figures['stage'][1]} parasitics"),
            ("reference flop", figures["reference_pin"]),
            ("reference latency at WC (ps)",
             f"{figures['reference'][0]:.1f}, {rank:.0f}% of {figures['registers']} "
             f"registers are earlier")]
    rows += [(f"{key} register latency at WC (ps)", f"{figures[key][0]:.1f}, {figures[key][1]}")
             for key in ("smallest", "median", "largest")]
    print_rows(rows)


def main():
    usage = ("usage: report.py synth WORK_HOME DESIGN_NAME LIB_DIR\n"
             "       report.py core WORK_HOME DESIGN_NAME LIB_DIR\n"
             "       report.py units WORK_HOME DESIGN_NAME LIB_DIR [INSTANCE[:reduced]...]\n"
             "       report.py size WORK_HOME DESIGN_NAME LIB_DIR\n"
             "       report.py pnr WORK_HOME DESIGN_NAME LIB_DIR\n"
             "       report.py table PNR_WORK INSTANCE:DESIGN_NAME...\n"
             "       report.py latency WORK_HOME DESIGN_NAME STAGE")
    args = sys.argv[1:]
    if len(args) >= 3 and args[0] == "table":
        try:
            failures = pnr_table(args[1], args[2:])
        except (OSError, ValueError, ParseError) as error:
            sys.exit(f"report.py: cannot read the layout results: {error}")
        for failure in failures:
            print(f"FAIL {failure}")
        sys.exit(1 if failures else 0)
    if len(args) == 4 and args[0] == "latency":
        try:
            latency(args[1], args[2], args[3])
        except (OSError, ValueError, ParseError) as error:
            sys.exit(f"report.py: cannot read the latency results: {error}")
        sys.exit(0)
    if len(args) < 4 or args[0] not in ("synth", "core", "units", "size", "pnr"):
        sys.exit(usage)
    mode, work, top, lib_dir = args[:4]
    try:
        if mode == "synth" and len(args) == 4:
            failures = synth(work, top, lib_dir)
        elif mode == "core" and len(args) == 4:
            failures = core(work, top, lib_dir)
        elif mode == "units":
            failures = unit_report(work, top, lib_dir, args[4:])[3]
        elif mode == "size" and len(args) == 4:
            _, _, whole, failures = unit_report(work, top, lib_dir, ())
            failures += size_failures(whole, top)
        elif mode == "pnr" and len(args) == 4:
            failures = pnr(work, top, lib_dir)
        else:
            sys.exit(usage)
    except (OSError, ValueError, ParseError) as error:
        sys.exit(f"report.py: cannot read the {mode} results: {error}")
    for failure in failures:
        print(f"FAIL {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
