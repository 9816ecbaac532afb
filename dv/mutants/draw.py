#!/usr/bin/env python3
"""Draw mutant lines from the units' RTL with a seeded shuf and pick each fault."""

import argparse
import hashlib
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "test", "old", "new"]

# UNITS
# Each unit's top module and the test target that must catch its mutants. A
# unit's files are its top module's file and those of every module below it.
UNITS = {
    "ctb": ("mfh_ctb", "test-ctb"),
    "timebase": ("mfh_timebase", "test-timebase"),
    "ingress": ("mfh_ingress", "test-ingress"),
    "sect_table": ("mfh_sect_table", "test-ingress"),
    "playout": ("mfh_playout", "test-playout"),
    "regs": ("mfh_regs", "test-timebase"),
}

# Shared types and the top level belong to no unit. A module used by several
# units (the RAM wrapper) goes to the first unit listed.
EXCLUDED_MODULES = {"mfh_pkg", "mfh_top", "mfh_rst_sync"}

HEADER = """\
# Deliberate one-line RTL faults for mutation testing. Each is applied only to a
# copy of the repository in build/mutants/<id>/ by dv/mutants/run.py, never to
# rtl/. Rows are drawn by dv/mutants/draw.py and later draws only add rows.
"""

# LINE CLASSES
# A statement is control or datapath by the last telling word of the name it
# assigns (rd_data_ready_o is control, ram_wdata.start_prb is datapath).
CONTROL_WORDS = {
    "state", "count", "cnt", "valid", "ready", "en", "enable", "grant", "accept", "discard",
    "busy", "pending", "pointer", "ptr", "first", "last", "done", "ok", "open", "alloc",
    "release", "advance", "abandon", "step", "running", "clear", "credit", "full", "empty",
    "window", "fire", "use", "sel", "match", "hit", "drop", "commit", "apply", "irq", "err",
    "error", "we", "write", "read", "outstanding", "found", "fill", "level", "guard", "abort",
    "take", "occupied", "fail", "keep", "push", "pop", "load", "flush", "realign", "start",
    "index", "idx", "live", "store", "emit", "update", "allocate", "close", "complete",
    "abandoned", "sent", "issue", "played", "missing", "expired"}
DATAPATH_WORDS = {
    "data", "wdata", "rdata", "addr", "shift", "beat", "payload", "tdata", "tkeep", "time",
    "offset", "sum", "prb", "symbol", "section", "layer", "hdr", "word", "k", "iq", "deadline",
    "period", "product", "quot", "rem", "divisor", "dividend", "instant", "delta", "mtu",
    "mac", "ethertype", "cfg", "value", "mul", "div", "slot", "stream", "seq", "re", "lane"}


ENABLE_WORDS = {
    "valid", "ready", "en", "enable", "grant", "accept", "use", "we", "write", "read", "ok",
    "open", "fire", "start", "load", "push", "pop", "clear", "discard", "keep", "credit",
    "apply", "commit", "irq", "take", "abort", "store", "emit", "update", "hit", "match",
    "live", "found", "sel", "flush", "realign", "drop"}


def target_kind(target, code=""):
    """Class of a statement by its target name, else by its expression."""
    words = [word for word in re.split(r"[_.]", target.lower()) if word]
    for word in reversed(words):
        if word in CONTROL_WORDS:
            return "control"
        if word in DATAPATH_WORDS:
            return "datapath"
    return "control" if re.search(r"&&|\|\||==|!=", code) else "datapath"


SKIP_START = re.compile(
    r"^\s*(logic|wire|reg|bit|int|input|output|inout|localparam|parameter|typedef|import|"
    r"module|endmodule|package|endpackage|function|endfunction|task|endtask|always_ff|"
    r"always_comb|always_latch|always|initial|begin|end|endcase|endgenerate|case|unique|"
    r"priority|default|for|genvar|generate|\.|\)|\(|`|\$|mfh_\w+\s+(\[|\w))")
SECTION = re.compile(r"^\s*//\s*([A-Z][A-Z0-9 ,/()-]+)$")


def expression_span(code):
    """Start of the part of a statement line that holds an expression."""
    match = re.match(r"^\s*(else\s+)?if\s*\(", code)
    if match:
        return match.end()
    match = re.match(r"^\s*assign\s+[^=]*?=(?!=)", code)
    if match:
        return match.end()
    match = re.match(r"^\s*[\w.\[\]:+\-\s']*?(<=|=)(?!=)", code)
    if match:
        return match.end()
    return 0


def statement_target(code):
    """The assigned name with its members, selects removed."""
    match = re.match(r"^\s*(?:assign\s+|[\w']+\s*:(?!:)\s*)?([\w.]+(?:\[[^\]]*\])*(?:\.\w+)*)"
                     r"[\w.\[\]:+\-\s']*?(?:<=|=)(?!=)", code)
    return re.sub(r"\[[^\]]*\]", "", match.group(1)) if match else None


def simulated(frames):
    """Whether code under these preprocessor branches runs in the unit tests."""
    for macro, defined in frames:
        if macro in ("SYNTHESIS", "MFH_SRAM_SP_MACROS", "FORMAL") and defined:
            return False
        if macro == "SYNTHESIS" and not defined:
            return False  # checking code kept out of synthesis
    return True


def candidates(path):
    """Lines of simulated design logic with their class.

    Assertions, parameter checks, reset conditions, reset values of data
    registers (never used before a load), initial blocks and code that only
    synthesis or only checking sees are left out.
    """
    lines = path.read_text().splitlines()
    result = []
    section = ""
    target = None
    macro_depth = 0
    initial_depth = 0
    reset_depth = 0
    frames = []
    statement_open = False
    for number, raw in enumerate(lines, start=1):
        heading = SECTION.match(raw)
        if heading:
            section = heading.group(1)
            continue
        code = raw.split("//", 1)[0].rstrip()
        if not code.strip():
            continue
        directive = re.match(r"^\s*`(ifdef|ifndef|else|endif)\b\s*(\w*)", code)
        if directive:
            word, macro = directive.groups()
            if word in ("ifdef", "ifndef"):
                frames.append((macro, word == "ifdef"))
            elif word == "else" and frames:
                frames[-1] = (frames[-1][0], not frames[-1][1])
            elif word == "endif" and frames:
                frames.pop()
            continue
        if macro_depth > 0 or code.lstrip().startswith("`"):
            macro_depth = max(0, macro_depth + code.count("(") - code.count(")"))
            continue
        if initial_depth > 0 or re.match(r"^\s*initial\b", code):
            opened = len(re.findall(r"\bbegin\b", code))
            closed = len(re.findall(r"\bend\b", code))
            initial_depth = max(0, initial_depth + opened - closed)
            continue
        if not simulated(frames):
            continue
        if "ASSERTION" in section or "PARAMETER CHECK" in section or "$error" in code:
            continue
        if reset_depth > 0:
            reset_depth -= len(re.findall(r"\bend\b", code))
            if reset_depth > 0:
                reset_depth += len(re.findall(r"\bbegin\b", code))
            else:
                reset_depth = 0
        if re.match(r"^\s*if\s*\(\s*!\s*rst_ni\s*\)", code):
            reset_depth = len(re.findall(r"\bbegin\b", code))
            continue
        in_reset = reset_depth > 0
        continuation = statement_open
        statement_open = not code.rstrip().endswith((";", "begin", "end", "else"))
        if not continuation:
            if SKIP_START.match(code) and not re.match(r"^\s*(end\s+)?(else\s+)?if\b", code):
                statement_open = False
                continue
            target = statement_target(code)
        if re.match(r"^\s*(end\s+)?(else\s+)?if\b", code):
            kind = "control"
        elif target:
            kind = target_kind(target, code)
            if kind == "datapath" and in_reset:
                continue
        else:
            continue
        result.append((number, raw, kind))
    return result


# OPERATORS
# Each returns the mutated line or None where it does not apply.
def op_invert_condition(line, rng, source=""):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*begin\s*)$", line)
    if match:
        return f"{match.group(1)}!({match.group(2)}){match.group(3)}"
    match = re.search(r"(=\s*)([\w.]+(?:\[[^\]]+\])?)(\s*\?)", line)
    if match and not line.lstrip().startswith("//"):
        return line[:match.start(2)] + f"!{match.group(2)}" + line[match.end(2):]
    return None


def expression_matches(line, pattern):
    start = expression_span(line)
    return [m for m in re.finditer(pattern, line) if m.start() >= start]


def op_swap_equality(line, rng, source=""):
    found = expression_matches(line, r"(?<![=!<>])(==|!=)(?!=)")
    if not found:
        return None
    m = rng.choice(found)
    new = "!=" if m.group(1) == "==" else "=="
    return line[:m.start(1)] + new + line[m.end(1):]


def op_swap_relational(line, rng, source=""):
    found = expression_matches(line, r"(?<=\s)(<=|>=|<|>)(?=\s)")
    if not found:
        return None
    m = rng.choice(found)
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return line[:m.start(1)] + swap[m.group(1)] + line[m.end(1):]


def bracket_depth(line, index):
    return line.count("[", 0, index) - line.count("]", 0, index)


def op_off_by_one(line, rng, source=""):
    found = expression_matches(line, r"([+-])(\s*)((?:\d+)?'[bdh]1|\w+'\(1\)|1)(?![\w'])(?!\s*\)\s*')")
    found = [m for m in found if bracket_depth(line, m.start()) == 0]
    if not found:
        return None
    m = rng.choice(found)
    sign = "-" if m.group(1) == "+" else "+"
    return line[:m.start(1)] + sign + line[m.end(1):]


def term_end(line, start):
    depth = 0
    index = start
    while index < len(line):
        char = line[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and (line.startswith("&&", index) or line.startswith("||", index)
                             or char in ";?:,"):
            break
        index += 1
    while index > start and line[index - 1] == " ":
        index -= 1
    return index


def op_drop_term(line, rng, source=""):
    found = expression_matches(line, r"\s*(&&|\|\|)\s*")
    if not found:
        return None
    m = rng.choice(found)
    end = term_end(line, m.end())
    if end <= m.end():
        return None
    return line[:m.start()] + line[end:]


def op_replace_constant(line, rng, source=""):
    found = expression_matches(line, r"(?<![\w'])(\d+)'([bdh])([0-9a-fA-F_]+)\b|(?<![\w)])'([01])\b")
    if not found:
        return None
    m = rng.choice(found)
    if m.group(4) is not None:
        new = "'1" if m.group(4) == "0" else "'0"
    else:
        width, base, digits = int(m.group(1)), m.group(2), m.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        value = value + 1 if value + 1 < (1 << width) else value - 1
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        new = f"{width}'{base}{text}"
    return line[:m.start()] + new + line[m.end():]


def op_swap_index_bits(line, rng, source=""):
    found = expression_matches(line, r"([A-Za-z_][\w.]*)\[(\d+):(\d+)\]")
    found = [m for m in found if int(m.group(2)) > int(m.group(3))]
    if not found:
        return None
    m = rng.choice(found)
    name, high, low = m.group(1), int(m.group(2)), int(m.group(3))
    parts = [f"{name}[{high}:{low + 2}]"] if high >= low + 2 else []
    parts += [f"{name}[{low}]", f"{name}[{low + 1}]"]
    return line[:m.start()] + "{" + ", ".join(parts) + "}" + line[m.end():]


def op_stuck_enable(line, rng, source=""):
    target = statement_target(line)
    if not target or target_kind(target) != "control":
        return None
    words = [word for word in re.split(r"[_.]", target.lower()) if word in CONTROL_WORDS]
    if not words or words[-1] not in ENABLE_WORDS:
        return None
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-\s']*?(?:<=|=)(?!=)\s*)(.+?)(;?)\s*$", line)
    if not match or match.group(2) in ("'0", "'1", "1'b0", "1'b1"):
        return None
    return match.group(1) + rng.choice(["'0", "'1"]) + match.group(3)


SCALAR_TYPES = ("logic", "wire", "reg", "bit")


def multi_bit(operand, source):
    """Whether an operand is wider than one bit, judged from its declaration."""
    match = re.match(r"^([A-Za-z_]\w*)((?:\[[^\]]+\])*)$", operand)
    if not match or not source:
        return False
    name, selects = match.group(1), re.findall(r"\[([^\]]+)\]", match.group(2))
    declaration = re.search(
        r"^\s*(?:input|output|inout)?\s*(\w+)?\s*(?:signed\s+)?((?:\[[^\]]*\]\s*)*)"
        rf"\b{re.escape(name)}\b\s*((?:\[[^\]]*\]\s*)*)[,;)=]", source, flags=re.M)
    if not declaration:
        return False
    kind = declaration.group(1)
    if kind and kind.endswith("_e"):
        return False
    packed = declaration.group(2).count("[")
    unpacked = declaration.group(3).count("[")
    if kind and kind not in SCALAR_TYPES and kind not in ("input", "output"):
        packed += 1
    indexed = sum(1 for select in selects if ":" not in select)
    remaining = packed - max(0, indexed - unpacked)
    return remaining >= 1


def op_reverse_bits(line, rng, source=""):
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-\s']*?(?:<=|=)(?!=)\s*)"
                     r"([A-Za-z_][\w.]*(?:\[[^\]]+\])*)(\s*;\s*)$", line)
    if not match or not multi_bit(match.group(2), source):
        return None
    return f"{match.group(1)}{{<<{{{match.group(2)}}}}}{match.group(3)}"


OPERATORS = {
    "invert_condition": op_invert_condition,
    "swap_equality": op_swap_equality,
    "swap_relational": op_swap_relational,
    "off_by_one": op_off_by_one,
    "drop_term": op_drop_term,
    "replace_constant": op_replace_constant,
    "swap_index_bits": op_swap_index_bits,
    "stuck_enable": op_stuck_enable,
    "reverse_bits": op_reverse_bits,
}


# DRAW
def random_source(seed, path, size=1 << 20):
    data = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest()
                    for block in range(size // 32))
    path.write_bytes(data)


def shuf(entries, source):
    result = subprocess.run(["shuf", f"--random-source={source}"],
                            input="\n".join(entries) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


def module_tree(module, sources):
    files = []
    pending = [module]
    while pending:
        module = pending.pop(0)
        path = sources.get(module)
        if path is None or module in EXCLUDED_MODULES or path in files:
            continue
        files.append(path)
        pending += re.findall(r"^\s*(mfh_\w+)\s+(?:#\s*\(|u_\w+)", path.read_text(), flags=re.M)
    return files


def unit_files():
    """Each unit's top module file and the files of the modules below it."""
    sources = {path.stem: path for path in (ROOT / "rtl").glob("mfh_*.sv")}
    owned = set()
    files = {}
    for unit, (module, _) in UNITS.items():
        files[unit] = sorted(path for path in module_tree(module, sources) if path not in owned)
        owned.update(files[unit])
    return files


def read_table(table):
    rows = []
    if table.exists():
        for line in table.read_text().splitlines():
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def builds(relative, number, new_line, work):
    """Lint the whole design with one line replaced."""
    rtl = work / "rtl"
    if rtl.exists():
        shutil.rmtree(rtl)
    shutil.copytree(ROOT / "rtl", rtl)
    path = work / relative
    lines = path.read_text().split("\n")
    lines[number - 1] = new_line
    path.write_text("\n".join(lines))
    files = [str(work / name) for name in (ROOT / "rtl" / "mfh_top.f").read_text().split()]
    result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                             f"-I{rtl}", "--top-module", "mfh_top"] + files,
                            capture_output=True, text=True)
    return result.returncode == 0


def feasible(taken, quota_unit, quota_class, units):
    """Whether the open quotas can still be met with the class split per unit."""
    limit = (quota_unit + 1) // 2
    low = high = 0
    for unit in units:
        control, datapath = taken[unit]["control"], taken[unit]["datapath"]
        left = quota_unit - control - datapath
        if left < 0 or control > limit or datapath > limit:
            return False
        low += max(0, left - (limit - datapath))
        high += min(left, limit - control)
    control_left = quota_class - sum(taken[unit]["control"] for unit in units)
    return low <= control_left <= high


def draw(units, total, seed, taken_lines, work):
    """One seeded shuf over every candidate line, then quotas and a fault each."""
    files = unit_files()
    entries = []
    sources = {}
    for unit in units:
        if not files[unit]:
            sys.exit(f"draw.py: no RTL found for unit {unit}")
        for path in files[unit]:
            relative = path.relative_to(ROOT).as_posix()
            sources[relative] = path.read_text()
            for number, raw, kind in candidates(path):
                if (relative, number) in taken_lines:
                    continue
                if any(op(raw, random.Random(0), sources[relative]) for op in OPERATORS.values()):
                    entries.append(f"{unit}:{kind}:{relative}:{number}")

    source = work / f"random-{seed}.bin"
    random_source(seed, source)
    rng = random.Random(seed)
    quota_unit = total // len(units)
    quota_class = total // 2
    taken = {unit: {"control": 0, "datapath": 0} for unit in units}
    rows = []
    for entry in shuf(sorted(entries), source):
        if len(rows) == total:
            break
        unit, kind, relative, number = entry.split(":")
        taken[unit][kind] += 1
        if not feasible(taken, quota_unit, quota_class, units):
            taken[unit][kind] -= 1
            continue
        raw = sources[relative].splitlines()[int(number) - 1]
        names = [name for name, op in OPERATORS.items()
                 if op(raw, random.Random(0), sources[relative])]
        rng.shuffle(names)
        for operator in names:
            new = OPERATORS[operator](raw, rng, sources[relative])
            if builds(relative, int(number), new, work):
                rows.append({"unit": unit, "class": kind, "file": relative, "line": number,
                             "operator": operator, "test": UNITS[unit][1],
                             "old": raw.strip(), "new": new.strip()})
                break
        else:
            taken[unit][kind] -= 1
    if len(rows) != total:
        sys.exit(f"draw.py: only {len(rows)} of {total} mutants could be drawn")
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--units", nargs="+", default=list(UNITS))
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", action="store_true", help="append to an existing table")
    parser.add_argument("--table", type=Path, default=TABLE)
    args = parser.parse_args()

    existing = read_table(args.table)
    if existing and not args.add:
        sys.exit("draw.py: the table exists, rows are only added with --add")
    taken_lines = {(row["file"], int(row["line"])) for row in existing}

    work = ROOT / "build" / "mutants" / "draw"
    work.mkdir(parents=True, exist_ok=True)
    rows = draw(args.units, args.count, args.seed, taken_lines, work)
    rows.sort(key=lambda row: (list(UNITS).index(row["unit"]), row["file"], int(row["line"])))

    first = len(existing) + 1
    with args.table.open("a") as table:
        if not existing:
            table.write(HEADER)
            table.write("\t".join(COLUMNS) + "\n")
        table.write(f"# draw seed {args.seed}, {args.count} rows over {' '.join(args.units)}\n")
        for offset, row in enumerate(rows):
            row["id"] = f"m{first + offset:02d}"
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    print(f"draw.py: {len(rows)} rows added to {args.table}")


if __name__ == "__main__":
    main()
