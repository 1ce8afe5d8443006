#!/usr/bin/env python3
# =============================================================================
# port_budgets.py : port budgets of logic across unit boundaries
# =============================================================================

import collections
import json
import re
import sys

# Cells that end a combinational path: flops and RAM arrays
SEQUENTIAL = ("$dff", "$adff", "$sdff", "$aldff", "$dffsr", "$dffe", "$adffe", "$sdffe",
              "$sdffce", "$ff", "$mem")

# Flop pins that are no data input
CONTROL_PINS = {"CLK", "ARST", "SET", "CLR", "AD", "ALOAD"}


def read_budgets(sdc_path):
    """Period, default delays and the budget rows of the constraint file."""
    text = open(sdc_path).read()
    figures = {}
    for name in ("clock_period", "input_max", "output_max"):
        match = re.search(rf"^set\s+{name}\s+(\d+)\s*$", text, re.M)
        if not match:
            sys.exit(f"port_budgets: FAIL no '{name}' in {sdc_path}")
        figures[name] = int(match.group(1))
    match = re.search(r"^set\s+port_budgets\s+\{(.*?)^\}", text, re.M | re.S)
    if not match:
        sys.exit(f"port_budgets: FAIL no port_budgets table in {sdc_path}")
    budgets = {}
    for number, line in enumerate(match.group(1).splitlines()):
        line = line.split("#")[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 3 or not fields[2].isdigit() or not re.search(r"_[io]$", fields[1]):
            sys.exit(f"port_budgets: FAIL unparsed budget row '{line}'")
        key = (fields[0], fields[1])
        if key in budgets:
            sys.exit(f"port_budgets: FAIL budget row '{line}' given twice")
        budgets[key] = int(fields[2])
    return figures, budgets


def memory_read_clocked(cell, pin, index):
    """Whether a read port pin of a RAM array belongs to a clocked read port."""
    parameters = cell["parameters"]
    ports = int(parameters["RD_PORTS"], 2)
    enables = parameters["RD_CLK_ENABLE"][::-1]
    width = len(cell["connections"][pin]) // max(ports, 1)
    return enables[min(index // max(width, 1), ports - 1)] == "1"


def sequential(cell, pin, index):
    """Whether a cell pin ends or starts a path: a flop, a RAM write or a clocked read."""
    kind = cell["type"]
    if kind.startswith("$mem"):
        return not pin.startswith("RD_") or memory_read_clocked(cell, pin, index)
    return kind.startswith(SEQUENTIAL)


def classify(module):
    """Per port bit: True where logic or a feed-through stands behind it."""
    drivers = {}
    sinks = collections.defaultdict(list)
    for cell in module["cells"].values():
        directions = cell.get("port_directions", {})
        for pin, bits in cell["connections"].items():
            for index, bit in enumerate(bits):
                if isinstance(bit, str):
                    continue
                if directions.get(pin) == "output":
                    drivers[bit] = sequential(cell, pin, index)
                elif pin not in CONTROL_PINS:
                    sinks[bit].append(sequential(cell, pin, index))
    ports = module["ports"]
    inputs = {b for p in ports.values() if p["direction"] == "input" for b in p["bits"]}
    outputs = {b for p in ports.values() if p["direction"] == "output" for b in p["bits"]}
    outbound = {}
    inbound = {}
    for name, port in ports.items():
        for index, bit in enumerate(port["bits"]):
            if isinstance(bit, str):
                continue
            if port["direction"] == "output":
                outbound[(name, index)] = bit in inputs or drivers.get(bit) is False
            else:
                inbound[(name, index)] = bit in outputs or not all(sinks.get(bit, []))
    return outbound, inbound


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: port_budgets.py DESIGN.json CONSTRAINT.sdc TOP")
    design_path, sdc_path, top_name = sys.argv[1:]
    figures, budgets = read_budgets(sdc_path)
    period = figures["clock_period"]
    modules = json.load(open(design_path))["modules"]
    top = modules[top_name]

    # unit of each instance, and the bits behind its ports
    units = {}
    for name, cell in top["cells"].items():
        if cell["type"] not in modules:
            print(f"port_budgets: FAIL cell {name} ({cell['type']}) in {top_name} is no unit")
            return 1
        units[name] = (cell["type"].split("$")[0], classify(modules[cell["type"]]))

    drivers = {}
    sinks = collections.defaultdict(list)
    for name, cell in top["cells"].items():
        for port, bits in cell["connections"].items():
            for index, bit in enumerate(bits):
                if isinstance(bit, str):
                    continue
                if cell["port_directions"][port] == "output":
                    drivers[bit] = (name, port, index)
                else:
                    sinks[bit].append((name, port, index))

    # boundaries with logic on both sides
    boundaries = collections.Counter()
    for bit, (source, port, index) in drivers.items():
        if not units[source][1][0].get((port, index)):
            continue
        for sink, sink_port, sink_index in sinks.get(bit, []):
            if units[sink][1][1].get((sink_port, sink_index)):
                boundaries[(units[source][0], port, units[sink][0], sink_port)] += 1

    used = set()
    status = 0
    for (source, port, sink, sink_port), count in sorted(boundaries.items()):
        output_delay = budgets.get((source, port), figures["output_max"])
        input_delay = budgets.get((sink, sink_port), figures["input_max"])
        used.update({(source, port), (sink, sink_port)})
        total = output_delay + input_delay
        verdict = "pass" if total >= period else "FAIL"
        if total < period:
            status = 1
        print(f"port_budgets: {verdict} {source}.{port} -> {sink}.{sink_port} ({count} bits): "
              f"output {output_delay} + input {input_delay} = {total} ps, period {period} ps")
    for key in sorted(set(budgets) - used):
        print(f"port_budgets: FAIL budget row {key[0]} {key[1]} names no boundary with logic on both sides")
        status = 1
    print(f"port_budgets: {'pass' if status == 0 else 'FAIL'} {len(boundaries)} boundaries with logic on both sides")
    return status


if __name__ == "__main__":
    sys.exit(main())
