#!/usr/bin/env python3
# =============================================================================
# control_tree.py : clock and clear pins reached through buffers alone
# =============================================================================
"""Checks that every clock, clear and preset pin of a netlist is driven from
its source through buffers and inverters alone."""

import argparse
import re
import sys

# -----------------------------------------------------------------------------
# Cells of the ASAP7 library
# -----------------------------------------------------------------------------
ONE_INPUT_CELL = re.compile(r"^(BUF|INV|HB|CKINV)\w*_ASAP7_75t_[RLS]$")
TIE_CELL = re.compile(r"^TIE(HI|LO)\w*_ASAP7_75t_[RLS]$")
FLOP_CELL = re.compile(r"^(DFF|SDF|DHL|DLL|ICG)\w*_ASAP7_75t_[RLS]$")
CELL_OUTPUTS = {"Y", "QN", "Q", "H", "L", "GCLK", "SN", "CON"}

# Pins that must see no pulse the source lacks
CONTROL_PINS = {"CLK", "RESETN", "SETN"}

MODULE = re.compile(r"\bmodule\s+(\\\S+\s|[\w$]+)\s*(?:\((.*?)\))?\s*;(.*?)\bendmodule\b", re.S)
PORTS = re.compile(r"^(input|output|inout)\s+(?:wire\s+)?(?:\[[^\]]+\]\s*)?(.*)$", re.S)
ASSIGN = re.compile(r"^assign\s+(\\\S+\s|\S+)\s*=\s*(\\\S+\s|\S+)$", re.S)
INSTANCE = re.compile(r"^(\\\S+\s|[\w$]+)\s+(?:#\s*\(.*?\)\s*)?(\\\S+\s|[\w$\[\]\.]+)\s*\((.*)\)$", re.S)
PIN = re.compile(r"\.(\\\S+\s|\w+)\s*\(\s*((?:[^()]|\([^()]*\))*?)\s*\)")


def fail(message):
    print(f"control_tree: {message}")
    sys.exit(1)


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
class Module:
    def __init__(self, name):
        self.name = name
        self.inputs = set()
        self.outputs = set()
        self.instances = {}
        self.drivers = {}


def read_netlist(path):
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    text = re.sub(r"\(\*.*?\*\)", " ", text, flags=re.S)

    modules = {}
    aliases = {}
    for found in MODULE.finditer(text):
        module = Module(found.group(1).strip())
        aliases[module.name] = {}
        for statement in found.group(3).split(";"):
            statement = " ".join(statement.split())
            if not statement or statement.startswith(("wire ", "reg ", "supply0 ", "supply1 ")):
                continue
            ports = PORTS.match(statement)
            if ports:
                names = {name.strip() for name in ports.group(2).split(",")}
                (module.inputs if ports.group(1) == "input" else module.outputs).update(names)
                continue
            assign = ASSIGN.match(statement)
            if assign:
                aliases[module.name][assign.group(1).strip()] = assign.group(2).strip()
                continue
            instance = INSTANCE.match(statement)
            if not instance:
                fail(f"{path}: unparsed statement in {module.name}: {statement[:200]}")
            pins = {pin.strip(): net.strip() for pin, net in PIN.findall(instance.group(3))}
            module.instances[instance.group(2).strip()] = (instance.group(1).strip(), pins)
        modules[module.name] = module
    if not modules:
        fail(f"{path}: no module found")

    for module in modules.values():
        for name, (cell, pins) in module.instances.items():
            for pin, net in pins.items():
                if (cell in modules and pin in modules[cell].outputs) or \
                   (cell not in modules and pin in CELL_OUTPUTS):
                    module.drivers[net] = (cell, name, pin)
        for net, source in aliases[module.name].items():
            module.drivers[net] = ("assign", net, source)
    return modules


# -----------------------------------------------------------------------------
# Tracing
# -----------------------------------------------------------------------------
# A frame is a module and the pins of its instance in the frame above.
def trace(modules, frames, net, path):
    for _ in range(1000):
        module, parent_pins = frames[-1]
        if net in ("1'h1", "1'h0", "1'b1", "1'b0"):
            return f"constant {net}"
        if net in module.inputs:
            if parent_pins is None:
                return f"input {net}"
            if net not in parent_pins:
                fail(f"{path}: port {net} of {module.name} is not connected")
            frames = frames[:-1]
            net = parent_pins[net]
            continue
        if net not in module.drivers:
            fail(f"{path}: net {net} of {module.name} has no driver")
        cell, name, pin = module.drivers[net]
        if cell == "assign":
            net = pin
            continue
        pins = module.instances[name][1]
        if cell in modules:
            frames = frames + [(modules[cell], pins)]
            net = pin
            continue
        where = "/".join([module.name, name])
        if TIE_CELL.match(cell):
            return f"tie cell {cell}"
        if FLOP_CELL.match(cell):
            return f"flop {where}"
        if ONE_INPUT_CELL.match(cell):
            net = pins["A"]
            continue
        fail(f"{path}: reached through {cell} {where}, a cell of several inputs")
    fail(f"{path}: no source within 1000 steps")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--macro", nargs="*", default=[])
    parser.add_argument("--macro-clock", default="clk")
    args = parser.parse_args()

    modules = read_netlist(args.netlist)
    if args.top not in modules:
        fail(f"top module {args.top} is not in {args.netlist}")

    # Every instance of a kept module is walked on its own, so each pin is
    # traced in the place where it sits.
    sources = {}
    pins_checked = 0
    stack = [([(modules[args.top], None)], args.top)]
    while stack:
        frames, path = stack.pop()
        module = frames[-1][0]
        for name, (cell, pins) in module.instances.items():
            if cell in modules:
                stack.append((frames + [(modules[cell], pins)], f"{path}/{name}"))
                continue
            if FLOP_CELL.match(cell):
                wanted = CONTROL_PINS
            elif cell in args.macro:
                wanted = {args.macro_clock}
            else:
                continue
            for pin in sorted(wanted & set(pins)):
                source = trace(modules, frames, pins[pin], f"{path}/{name}.{pin}")
                pins_checked += 1
                sources.setdefault((pin, source), 0)
                sources[(pin, source)] += 1

    if pins_checked == 0:
        fail("no clock or clear pin was found")
    for (pin, source), count in sorted(sources.items()):
        print(f"control_tree: {pin:<7} {count:>7} pins from {source}")
    print(f"control_tree: {pins_checked} control pins reached through buffers and inverters alone")


if __name__ == "__main__":
    main()
