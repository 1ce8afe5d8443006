#!/usr/bin/env python3
# =============================================================================
# expand_netlist.py : standard cells of a netlist as assignments
# =============================================================================

"""Replace every standard-cell instance of a netlist by its function.

Yosys imports the cell functions and ff groups of the Liberty files. Each
cell instance becomes one continuous assignment per output, or a register
with its own always block, and other instances (design hierarchy and RAM
macros) are kept. Verilator inlines half a million small cell modules with
about three times the memory and far more time than it needs for the
equivalent assignments.
"""

from __future__ import annotations

import argparse
import gzip
import json
import re
import subprocess
import sys
from dataclasses import dataclass, field
from pathlib import Path

UNARY = {"$_NOT_": "~{A}", "$_BUF_": "{A}"}
BINARY = {
    "$_AND_":    "({A} & {B})",
    "$_OR_":     "({A} | {B})",
    "$_XOR_":    "({A} ^ {B})",
    "$_NAND_":   "~({A} & {B})",
    "$_NOR_":    "~({A} | {B})",
    "$_XNOR_":   "~({A} ^ {B})",
    "$_ANDNOT_": "({A} & ~{B})",
    "$_ORNOT_":  "({A} | ~{B})",
}
OTHER = {
    "$_MUX_":  "({S} ? {B} : {A})",
    "$_AOI3_": "~(({A} & {B}) | {C})",
    "$_OAI3_": "~(({A} | {B}) & {C})",
    "$_AOI4_": "~(({A} & {B}) | ({C} & {D}))",
    "$_OAI4_": "~(({A} | {B}) & ({C} | {D}))",
}
CONSTANTS = {"0": "1'b0", "1": "1'b1"}
FLOP = re.compile(r"^\$_(DFF|DFFSR)_([PN])([PN01]?)([PN01]?)([PN]?)_$")


# ---- Cell functions --------------------------------------------------------------


@dataclass
class Register:
    clock: str
    edge: str
    data: str
    set: str | None = None
    reset: str | None = None


@dataclass
class Cell:
    inputs: list[str]
    outputs: dict[str, str] = field(default_factory=dict)
    registers: dict[str, Register] = field(default_factory=dict)


def import_liberty(libraries: list[Path], work: Path) -> dict:
    """Run Yosys on the Liberty files and return its JSON of the cell modules."""
    work.mkdir(parents=True, exist_ok=True)
    commands = []
    for library in libraries:
        text = library
        if library.suffix == ".gz":
            text = work / library.stem
            text.write_bytes(gzip.decompress(library.read_bytes()))
        commands.append(f"read_liberty -ignore_miss_func {text}")
    cells_json = work / "cells.json"
    commands.append(f"write_json {cells_json}")
    subprocess.run(["yosys", "-q", "-p", "; ".join(commands)], check=True)
    return json.loads(cells_json.read_text())


def cell_function(module: dict) -> Cell:
    """Expressions of each output and register over the cell's pins.

    Pins appear as {PIN} placeholders and registers as {@NAME}.
    """
    drivers: dict[int, tuple[str, dict]] = {}
    for cell in module["cells"].values():
        for port, direction in cell["port_directions"].items():
            if direction == "output":
                drivers[cell["connections"][port][0]] = (port, cell)

    pins = {}
    for name, port in module["ports"].items():
        if len(port["bits"]) != 1:
            raise ValueError(f"bus port {name}")
        if port["direction"] == "input":
            pins[port["bits"][0]] = name
    result = Cell(inputs=[n for n, p in module["ports"].items() if p["direction"] == "input"])

    def expression(bit) -> str:
        if isinstance(bit, str):
            if bit not in CONSTANTS:
                raise ValueError(f"constant {bit!r}")
            return CONSTANTS[bit]
        if bit in pins:
            return "{" + pins[bit] + "}"
        if bit not in drivers:
            raise ValueError(f"undriven bit {bit}")
        port, cell = drivers[bit]
        kind = cell["type"]
        inputs = {p: cell["connections"][p][0] for p, d in cell["port_directions"].items() if d == "input"}
        if FLOP.match(kind):
            name = f"q{bit}"
            if name not in result.registers:
                # entered before its inputs, so that feedback through it ends here
                result.registers[name] = None
                result.registers[name] = register(kind, {p: expression(b) for p, b in inputs.items()})
            return "{@" + name + "}"
        template = UNARY.get(kind) or BINARY.get(kind) or OTHER.get(kind)
        if template is None:
            raise ValueError(f"cell type {kind}")
        return template.format(**{p: expression(b) for p, b in inputs.items()})

    for name, port in module["ports"].items():
        if port["direction"] == "output":
            result.outputs[name] = expression(port["bits"][0])
    return result


def register(kind: str, pins: dict[str, str]) -> Register:
    match = FLOP.match(kind)
    family, clock, first, second, _ = match.groups()
    edge = "posedge" if clock == "P" else "negedge"
    if family == "DFF" and not first:
        return Register(pins["C"], edge, pins["D"])
    if family == "DFFSR":
        set_level = pins["S"] if first == "P" else f"~{pins['S']}"
        reset_level = pins["R"] if second == "P" else f"~{pins['R']}"
        return Register(pins["C"], edge, pins["D"], set=set_level, reset=reset_level)
    raise ValueError(f"register type {kind}")


# ---- Netlist rewrite ---------------------------------------------------------------


INSTANCE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\($")
PIN = re.compile(r"^\s*\.([A-Za-z0-9_]+)\((.*)\),?$")


class Expander:
    def __init__(self, cells: dict[str, Cell], output) -> None:
        self.cells = cells
        self.output = output
        self.count = 0
        self.used: dict[str, int] = {}
        self.async_nets: dict[str, str] = {}

    def instance(self, kind: str, connections: dict[str, str]) -> None:
        cell = self.cells[kind]
        self.used[kind] = self.used.get(kind, 0) + 1
        unknown = set(connections) - set(cell.inputs) - set(cell.outputs)
        if unknown:
            raise ValueError(f"{kind}: no pin {', '.join(sorted(unknown))}")
        nets = {}
        for pin in cell.inputs:
            net = connections.get(pin, "").strip()
            if not net:
                raise ValueError(f"{kind}: input {pin} unconnected")
            nets[pin] = f"({net} )" if net.startswith("\\") else net

        names = {}
        for name in cell.registers:
            self.count += 1
            names[name] = f"gate_q{self.count}"

        def fill(text: str) -> str:
            text = re.sub(r"\{@(\w+)\}", lambda m: names[m.group(1)], text)
            return re.sub(r"\{(\w+)\}", lambda m: nets[m.group(1)], text)

        write = self.output.write
        for name, flop in cell.registers.items():
            state = names[name]
            clock = f"{flop.edge} {fill(flop.clock)}"
            write(f"  reg {state};\n")
            if flop.set is None:
                write(f"  always @({clock})\n    {state} <= {fill(flop.data)};\n")
                continue
            # one shared net per distinct set or reset level, so that the
            # simulator groups every register on a reset tree under one trigger
            set_net = self.async_net(fill(flop.set))
            reset_net = self.async_net(fill(flop.reset))
            write(f"  always @({clock} or posedge {set_net} or posedge {reset_net})\n"
                  f"    if ({reset_net}) {state} <= 1'b0;\n"
                  f"    else if ({set_net}) {state} <= 1'b1;\n"
                  f"    else {state} <= {fill(flop.data)};\n")
        for pin, function in cell.outputs.items():
            net = connections.get(pin, "").strip()
            if net:
                write(f"  assign {net} = {fill(function)};\n")

    def async_net(self, level: str) -> str:
        name = self.async_nets.get(level)
        if name is None:
            name = f"gate_async{len(self.async_nets)}"
            self.async_nets[level] = name
            self.output.write(f"  wire {name} = {level};\n")
        return name

    def rewrite(self, lines) -> None:
        pending: list[str] = []
        block: list[str] | None = None
        kind = ""
        for line in lines:
            if block is not None:
                block.append(line)
                if line.strip() == ");":
                    self.instance(kind, self.connections(block))
                    block = None
                continue
            if line.startswith("module "):
                self.async_nets = {}
            stripped = line.strip()
            if stripped.startswith("(*") and stripped.endswith("*)"):
                pending.append(line)
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) in self.cells:
                kind = match.group(1)
                block = []
                pending = []
                continue
            self.output.writelines(pending)
            pending = []
            self.output.write(line)
        if block is not None:
            raise ValueError(f"netlist ends inside an instance of {kind}")

    @staticmethod
    def connections(block: list[str]) -> dict[str, str]:
        result = {}
        for line in block[:-1]:
            match = PIN.match(line)
            if not match:
                raise ValueError(f"unparsed pin line {line.rstrip()!r}")
            result[match.group(1)] = match.group(2)
        return result


def expand(netlist: Path, libraries: list[Path], output: Path, work: Path) -> dict[str, int]:
    """Write output from netlist and return the count of each cell type replaced."""
    modules = import_liberty(libraries, work)["modules"]
    cells = {}
    for name, module in modules.items():
        try:
            cells[name] = cell_function(module)
        except ValueError as error:
            # a cell the design does not use may stay unsupported
            cells[name] = error
    with open(netlist) as source, open(output, "w") as target:
        expander = Expander(_Checked(cells), target)
        expander.rewrite(source)
    return expander.used


class _Checked(dict):
    """Cell table that raises when the netlist uses an unsupported cell."""

    def __getitem__(self, name: str) -> Cell:
        value = super().__getitem__(name)
        if isinstance(value, ValueError):
            raise ValueError(f"netlist uses {name}, which cannot be expanded: {value}")
        return value


# ---- Check of the expansion -------------------------------------------------------


def check_cells(libraries: list[Path], kinds: list[str], work: Path, depth: int = 16) -> str | None:
    """Prove each expanded cell equal to Yosys's own model of its Liberty cell.

    Both sides run on one global clock (clk2fflogic), so asynchronous set and
    reset are compared as well, from equal zero state over depth steps.
    Returns None when every cell type is proved, or else the reason.
    """
    modules = import_liberty(libraries, work)["modules"]
    cells = {kind: cell_function(modules[kind]) for kind in kinds}
    wrappers = work / "expanded_cells.v"
    with open(wrappers, "w") as target:
        expander = Expander(cells, target)
        for kind in kinds:
            ports = list(modules[kind]["ports"])
            target.write(f"module gate_{kind}({', '.join(ports)});\n")
            for name, port in modules[kind]["ports"].items():
                target.write(f"  {port['direction']} {name};\n")
            expander.async_nets = {}
            expander.instance(kind, {name: name for name in ports})
            target.write("endmodule\n")

    texts = [library for library in work.glob("*.lib")]
    texts += [library for library in libraries if library.suffix != ".gz"]
    script = [f"read_liberty -ignore_miss_func {library}" for library in texts]
    script += [f"read_verilog {wrappers}", "proc", "clk2fflogic"]
    for kind in kinds:
        script += [f"log checking {kind}",
                   f"miter -equiv -flatten -make_assert {kind} gate_{kind} miter_{kind}",
                   f"sat -verify -prove-asserts -set-init-zero -seq {depth} miter_{kind}"]
    result = subprocess.run(["yosys", "-p", "; ".join(script)], capture_output=True, text=True)
    log = work / "check_cells.log"
    log.write_text(result.stdout + result.stderr)
    checked = result.stdout.count("SAT proof finished - no model found: SUCCESS!")
    if result.returncode != 0 or checked != len(kinds):
        return f"{checked} of {len(kinds)} cell types proved, see {log}"
    return None


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist", type=Path)
    parser.add_argument("output", type=Path)
    parser.add_argument("--liberty", type=Path, nargs="+", required=True)
    arguments = parser.parse_args()
    used = expand(arguments.netlist, arguments.liberty, arguments.output, arguments.output.parent)
    print(f"expanded {sum(used.values())} cells of {len(used)} types")
    return 0


if __name__ == "__main__":
    sys.exit(main())
