#!/usr/bin/env python3
"""List combinational paths that cross more than one unit boundary of mfh_top."""

import argparse
import json
import re
import sys
from collections import defaultdict

# Fine-grained cells after techmap. Flops and latches cut a path, and so do
# the RAM macros. Every other cell passes each input to its output.
SEQ_TYPE = re.compile(r"^\$_(FF|DFF|DFFE|SDFF|SDFFE|SDFFCE|ALDFF|ALDFFE|DFFSR|DFFSRE|DLATCH|"
                      r"DLATCHSR|SR)_")
SYNC_RESET_TYPE = re.compile(r"^\$_SDFF")
COMB_TYPE = re.compile(r"^\$_[A-Z0-9]+_$")
IGNORED_TYPES = {"$scopeinfo"}
CLOCK_PINS = {"C", "clk", "CLK"}
ASYNC_PINS = {"R", "S", "L", "AD"}


class ReadError(Exception):
    pass


def cell_kind(cell, blackboxes):
    kind = cell["type"]
    if kind in IGNORED_TYPES:
        return "ignore"
    if kind in blackboxes:
        return "seq"
    if SEQ_TYPE.match(kind):
        return "seq"
    if COMB_TYPE.match(kind):
        return "comb"
    raise ReadError(f"cell type {kind} is neither a fine-grained gate, a flop nor a macro")


def capture_pin(cell, pin):
    """A flop or macro input that ends a data path."""
    if pin in CLOCK_PINS:
        return False
    if pin in ASYNC_PINS and not SYNC_RESET_TYPE.match(cell["type"]):
        return False
    return True


# ONE UNIT
def unit_arcs(module, blackboxes):
    """Per output bit, the input bits it depends on combinationally, whether a
    flop or macro launches into its cone, and per input bit whether it reaches a
    flop or macro."""
    inputs = []
    outputs = []
    for port, info in module["ports"].items():
        for index, bit in enumerate(info["bits"]):
            target = inputs if info["direction"] == "input" else outputs
            if info["direction"] not in ("input", "output"):
                raise ReadError(f"port {port} is {info['direction']}")
            target.append((port, index, bit))
    input_index = {bit: n for n, (_, _, bit) in enumerate(inputs) if isinstance(bit, int)}

    drivers = {}
    readers = defaultdict(list)
    comb = []
    captured_bits = set()
    for name, cell in module["cells"].items():
        kind = cell_kind(cell, blackboxes)
        if kind == "ignore":
            continue
        directions = cell.get("port_directions")
        if directions is None:
            raise ReadError(f"cell {name} has no port directions")
        for pin, bits in cell["connections"].items():
            for bit in bits:
                if not isinstance(bit, int):
                    continue
                if directions[pin] == "output":
                    drivers[bit] = (kind, name)
                elif kind == "seq":
                    if capture_pin(cell, pin):
                        captured_bits.add(bit)
                else:
                    readers[bit].append(name)
        if kind == "comb":
            ins = [b for pin, bits in cell["connections"].items() if directions[pin] == "input"
                   for b in bits if isinstance(b, int)]
            outs = [b for pin, bits in cell["connections"].items()
                    if directions[pin] == "output" for b in bits]
            comb.append((name, ins, outs))

    # Order the gates so that each comes after the gates driving it
    comb_by_name = {name: (ins, outs) for name, ins, outs in comb}
    waiting = {name: sum(1 for b in ins if drivers.get(b, ("", ""))[0] == "comb")
               for name, ins, outs in comb}
    ready = [name for name, count in waiting.items() if count == 0]
    order = []
    while ready:
        name = ready.pop()
        order.append(name)
        for bit in comb_by_name[name][1]:
            if not isinstance(bit, int):
                continue
            for reader in readers.get(bit, []):
                waiting[reader] -= 1
                if waiting[reader] == 0:
                    ready.append(reader)
    if len(order) != len(comb):
        raise ReadError(f"combinational loop, {len(comb) - len(order)} gates unordered")

    # Input bits and launch flag of every net bit, forward
    depends = {}
    launched = {}
    undriven = set()
    for bit, n in input_index.items():
        depends[bit] = 1 << n
        launched[bit] = False

    def source(bit):
        if not isinstance(bit, int):
            return 0, False
        if bit in depends:
            return depends[bit], launched[bit]
        if bit in drivers:
            return 0, True  # flop or macro output
        undriven.add(bit)  # no path starts here
        return 0, False

    for name in order:
        ins, outs = comb_by_name[name]
        mask = 0
        flag = False
        for bit in ins:
            bit_mask, bit_flag = source(bit)
            mask |= bit_mask
            flag = flag or bit_flag
        for bit in outs:
            depends[bit] = mask
            launched[bit] = flag

    # Whether a net bit reaches a capture pin, backward
    reaches = {bit: True for bit in captured_bits}
    for name in reversed(order):
        ins, outs = comb_by_name[name]
        if any(reaches.get(bit, False) for bit in outs if isinstance(bit, int)):
            for bit in ins:
                reaches[bit] = True

    arcs = {}
    for port, index, bit in outputs:
        mask, flag = source(bit)
        sources = [(inputs[n][0], inputs[n][1]) for n in range(len(inputs)) if mask >> n & 1]
        arcs[(port, index)] = (sources, flag)
    captures = {(port, index): reaches.get(bit, False) for port, index, bit in inputs}
    return arcs, captures, len(undriven)


# TOP-LEVEL WIRING
def chains(design, top, units):
    modules = design["modules"]
    blackboxes = {name for name, module in modules.items()
                  if module.get("attributes", {}).get("blackbox")}
    top_module = modules.get(top)
    if top_module is None:
        raise ReadError(f"no module {top}")

    instances = {}
    for name, cell in top_module["cells"].items():
        if name in units:
            if cell["type"] not in modules or cell["type"] in blackboxes:
                raise ReadError(f"unit {name} is not kept as a module ({cell['type']})")
            instances[name] = cell
    missing = sorted(set(units) - set(instances))
    if missing:
        raise ReadError(f"units not found in {top}: {' '.join(missing)}")

    unit_info = {}
    for name, cell in instances.items():
        unit_info[name] = unit_arcs(modules[cell["type"]], blackboxes)

    # Glue gates of the top level and where each net bit goes
    readers = defaultdict(list)
    glue_outputs = {}
    for name, cell in top_module["cells"].items():
        if name in instances:
            module = modules[cell["type"]]
            for pin, bits in cell["connections"].items():
                direction = module["ports"][pin]["direction"]
                if direction == "input":
                    for index, bit in enumerate(bits):
                        readers[bit].append(("unit", name, pin, index))
            continue
        kind = cell_kind(cell, blackboxes) if cell["type"] not in modules else "seq"
        if kind != "comb":
            continue
        directions = cell["port_directions"]
        outs = [b for pin, bits in cell["connections"].items() if directions[pin] == "output"
                for b in bits]
        for pin, bits in cell["connections"].items():
            if directions[pin] == "input":
                for bit in bits:
                    readers[bit].append(("glue", name))
        glue_outputs[name] = outs

    load_cache = {}

    def loads(bit):
        """Unit input bits reached from a top-level net bit through glue gates."""
        if bit in load_cache:
            return load_cache[bit]
        found = set()
        stack = [bit]
        seen = set()
        while stack:
            current = stack.pop()
            if current in seen or not isinstance(current, int):
                continue
            seen.add(current)
            for reader in readers.get(current, []):
                if reader[0] == "unit":
                    found.add(reader[1:])
                else:
                    stack.extend(glue_outputs[reader[1]])
        load_cache[bit] = found
        return found

    # Feed-through arcs of every unit, from input bit to output bits
    through = defaultdict(list)
    for name, (arcs, _, _) in unit_info.items():
        for (port, index), (sources, _) in arcs.items():
            for source_port, source_index in sources:
                through[(name, source_port, source_index)].append((port, index))

    # Walk from every launched unit output bit. A path is kept at the level of
    # ports, and reported when it ends in a capturing input after at least one
    # feed-through.
    found = set()
    for name, cell in instances.items():
        arcs, _, _ = unit_info[name]
        for pin, bits in cell["connections"].items():
            for index, bit in enumerate(bits):
                if (pin, index) not in arcs or not arcs[(pin, index)][1]:
                    continue
                stack = [(bit, ((name, pin),), frozenset([(name, pin, index)]))]
                visited = set()
                while stack:
                    net, path, on_path = stack.pop()
                    for unit, in_port, in_index in loads(net):
                        hop = path + ((unit, in_port),)
                        if len(hop) > 3 and unit_info[unit][1][(in_port, in_index)]:
                            found.add(hop)
                        for out_port, out_index in through.get((unit, in_port, in_index), []):
                            key = (unit, out_port, out_index)
                            if key in on_path:
                                raise ReadError(f"combinational loop through {unit}.{out_port}")
                            state = (key, hop + ((unit, out_port),))
                            if state in visited:
                                continue
                            visited.add(state)
                            out_bit = instances[unit]["connections"][out_port][out_index]
                            stack.append((out_bit, hop + ((unit, out_port),), on_path | {key}))
    return found, unit_info


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="Yosys JSON netlist with the units kept as modules")
    parser.add_argument("--top", default="mfh_top")
    parser.add_argument("--units", nargs="+", required=True, help="unit instance names")
    parser.add_argument("--report", help="file for the full list")
    args = parser.parse_args()

    try:
        with open(args.netlist) as handle:
            design = json.load(handle)
        found, unit_info = chains(design, args.top, args.units)
    except (OSError, ValueError, KeyError, ReadError) as error:
        print(f"FAIL unit paths: {error}")
        return 1

    # Each feed-through once, with the units on either side of it
    feeds = defaultdict(lambda: (set(), set()))
    for path in found:
        for hop in range(1, len(path) - 2, 2):
            (unit, in_port), (_, out_port) = path[hop], path[hop + 1]
            sources, loads = feeds[(unit, in_port, out_port)]
            sources.add("{}.{}".format(*path[hop - 1]))
            loads.add("{}.{}".format(*path[hop + 2]))
    lines = []
    for (unit, in_port, out_port), (sources, loads) in sorted(feeds.items()):
        lines.append(f"{unit}: {in_port} -> {out_port}  from {' '.join(sorted(sources))}"
                     f"  to {' '.join(sorted(loads))}")
    if args.report:
        with open(args.report, "w") as handle:
            for path in sorted(found):
                handle.write(" -> ".join(f"{unit}.{port}" for unit, port in path) + "\n")
    for line in lines:
        print(line)
    print(f"unit paths: {len(args.units)} units, {len(feeds)} feed-throughs between units, "
          f"{len(found)} paths crossing two or more boundaries")
    return 1 if found else 0


if __name__ == "__main__":
    sys.exit(main())
