#!/usr/bin/env python3
# Pulse gate check

import argparse
import gzip
import re
import sys
from pathlib import Path

EOP_PORT = "dl_eop_i"
PWM_PORT = "ps_pwm_o"
PHASES = 8

IDENTIFIER = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
NET = rf"{IDENTIFIER}(?:\s*\[\d+\])?"
INSTANCE = re.compile(rf"^({IDENTIFIER})\s+({IDENTIFIER})\s*\((.*)\)$", re.S)
CONNECTION = re.compile(rf"\.({IDENTIFIER})\s*\(\s*({NET})?\s*\)")
ASSIGN = re.compile(rf"^assign\s+({NET})\s*=\s*({NET})$")
BRACE = re.compile(r"[{}]")
DECLARATION = re.compile(r"^(input|output|inout|wire|supply0|supply1)\b")


class Cell:
    def __init__(self):
        self.inputs = set()
        self.outputs = set()
        self.buffer = False
        self.sequential = False


def open_text(path):
    if path.suffix == ".gz":
        return gzip.open(path, "rt")
    return open(path)


def read_liberty(paths):
    """Pin directions, buffers and registers of every cell in the libraries."""
    cells = {}
    for path in paths:
        with open_text(path) as handle:
            text = handle.read()
        for match in re.finditer(r"\bcell\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{", text):
            start = match.end()
            depth = 1
            index = len(text)
            for brace in BRACE.finditer(text, start):
                depth += 1 if brace.group() == "{" else -1
                if depth == 0:
                    index = brace.start()
                    break
            body = text[start:index]
            cell = Cell()
            functions = {}
            for pin in re.finditer(r"\bpin\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{", body):
                pin_body = body[pin.end():body.find("}", pin.end())]
                direction = re.search(r"direction\s*:\s*\"?(\w+)", pin_body)
                if not direction:
                    continue
                if direction.group(1) == "output":
                    cell.outputs.add(pin.group(1))
                    function = re.search(r"function\s*:\s*\"([^\"]*)\"", pin_body)
                    if function:
                        functions[pin.group(1)] = function.group(1).strip()
                else:
                    cell.inputs.add(pin.group(1))
            cell.sequential = bool(re.search(r"\b(ff|latch|statetable)\s*\(", body))
            cell.buffer = (len(cell.inputs) == 1 and len(cell.outputs) == 1
                           and list(functions.values()) == [next(iter(cell.inputs))])
            cells[match.group(1)] = cell
    return cells


def normal(net):
    net = net.strip()
    if net.startswith("\\"):
        net = net[1:]
    return re.sub(r"\s+", "", net)


def read_netlist(path, cells):
    """Driver and readers of every net of the single module in the netlist."""
    text = path.read_text()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    drivers = {}
    readers = {}
    modules = 0
    problems = []
    for raw in text.split(";"):
        statement = " ".join(raw.split())
        if not statement:
            continue
        if statement.startswith("module "):
            modules += 1
            continue
        if statement.startswith("endmodule"):
            statement = statement[len("endmodule"):].strip()
            if statement.startswith("module "):
                modules += 1
            continue
        if DECLARATION.match(statement):
            continue
        assign = ASSIGN.match(statement)
        if assign:
            target, source = normal(assign.group(1)), normal(assign.group(2))
            drivers[target] = ("assign", None, source)
            readers.setdefault(source, []).append(("assign", None, target))
            continue
        instance = INSTANCE.match(statement)
        if not instance:
            problems.append(f"statement not understood: {statement[:80]!r}")
            continue
        kind, name = instance.group(1), normal(instance.group(2))
        if kind not in cells:
            problems.append(f"cell {name} is a {kind}, which no library holds")
            continue
        cell = cells[kind]
        for pin, net in CONNECTION.findall(instance.group(3)):
            if not net:
                continue
            net = normal(net)
            if pin in cell.outputs:
                drivers[net] = (kind, name, pin)
            elif pin in cell.inputs:
                readers.setdefault(net, []).append((kind, name, pin))
    if modules != 1:
        problems.append(f"{modules} modules where one flat module was expected")
    return drivers, readers, problems


def main():
    parser = argparse.ArgumentParser(description="Check that each phase's pulse gate is one cell.")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--lib", type=Path, action="append", required=True)
    parser.add_argument("--allow-buffers", action="store_true",
                        help="let buffers stand at the ports, as layout places them")
    args = parser.parse_args()

    print(f"pulse gate: reading {len(args.lib)} libraries")
    cells = read_liberty(args.lib)
    print(f"pulse gate: reading {args.netlist}")
    drivers, readers, problems = read_netlist(args.netlist, cells)
    for problem in problems:
        print(f"pulse gate: {problem}")
    failed = bool(problems)

    # Collect the input nets of each instance
    inputs_of = {}
    for net, loads in readers.items():
        for kind, name, pin in loads:
            if name is not None:
                inputs_of.setdefault(name, []).append((pin, net))

    def through_buffers(net, buffers):
        # Step back over buffers and plain assigns to the net that really drives
        while net in drivers:
            kind, name, pin = drivers[net]
            if kind == "assign":
                net = pin
                continue
            if not cells[kind].buffer:
                break
            buffers.append(name)
            net = inputs_of[name][0][1]
        return net

    def reaches(net, target, seen):
        # Search the combinational fan-in of a net for the target net
        stack = [net]
        while stack:
            net = stack.pop()
            if net == target:
                return True
            if net in seen or net not in drivers:
                continue
            seen.add(net)
            kind, name, pin = drivers[net]
            if kind == "assign":
                stack.append(pin)
            elif not cells[kind].sequential:
                stack.extend(source for _, source in inputs_of.get(name, []))
        return False

    for phase in range(PHASES):
        eop = f"{EOP_PORT}[{phase}]"
        pwm = f"{PWM_PORT}[{phase}]"
        buffers = []
        gate_net = through_buffers(pwm, buffers)
        if gate_net not in drivers or drivers[gate_net][0] == "assign":
            print(f"pulse gate: phase {phase}: {pwm} is not driven by a cell FAILED")
            failed = True
            continue
        kind, gate, _ = drivers[gate_net]
        eop_pins = []
        other_pins = []
        for pin, net in inputs_of.get(gate, []):
            front = []
            if through_buffers(net, front) == eop:
                eop_pins.append(pin)
                buffers.extend(front)
            else:
                other_pins.append((pin, net))
        seen = set()
        loops_back = [pin for pin, net in other_pins if reaches(net, eop, seen)]
        if not eop_pins:
            verdict = f"{kind} {gate} does not read {eop} FAILED"
        elif loops_back:
            verdict = f"{kind} {gate} also reads {eop} through logic on {', '.join(loops_back)} FAILED"
        elif buffers and not args.allow_buffers:
            verdict = f"{len(buffers)} buffers beside {kind} {gate} FAILED"
        else:
            verdict = f"one cell, {kind} {gate}, {eop} on {', '.join(eop_pins)}"
            if buffers:
                verdict += f", {len(buffers)} port buffers"
            verdict += " ok"
        failed |= verdict.endswith("FAILED")
        print(f"pulse gate: phase {phase}: {verdict}")

    print("pulse gate: FAILED" if failed else "pulse gate: every phase has a one-cell gate")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
