#!/usr/bin/env python3
"""Write a netlist with its cells replaced by assignments built from their models.

A cell whose model holds gate primitives only becomes one continuous
assignment per connected output. The gates map to bitwise operators with the
same truth tables for 0, 1 and X (no net of a mapped netlist is left at Z), so
a simulation from X sees the values it sees with the model. A flip-flop whose
model is one clocked assignment is replaced only when its model is given.
"""

import argparse
import re
import sys

GATE_OPERATORS = {
    "and": ("&", False),
    "or": ("|", False),
    "xor": ("^", False),
    "nand": ("&", True),
    "nor": ("|", True),
    "xnor": ("^", True),
}

MODULE_RE = re.compile(r"^\s*module\s+(\w+)\s*\(")
DECLARATION_RE = re.compile(r"^\s*(input|output|wire)\s+([^;]+);")
GATE_RE = re.compile(r"^\s*(and|or|xor|nand|nor|xnor|not|buf)\s*(\w+\s*)?\(([^)]*)\)\s*;")
REGISTER_PORT_RE = re.compile(r"^\s*(input|output)\s+(?:logic\s+|reg\s+|wire\s+)?([\w\s,]+?)\s*[,;]?\s*$")
REGISTER_EDGE_RE = re.compile(r"^\s*always(?:_ff)?\s*@\(posedge (\w+)\)")
REGISTER_UPDATE_RE = re.compile(r"^\s*(\w+)\s*<=\s*([^;]+);")
INSTANCE_RE = re.compile(r"^  (\w+) (\\\S+ |\w+) \($")
PIN_RE = re.compile(r"^    \.(\w+)\((.*)\),?$")


class Cell:
    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = []
        self.drivers = {}
        self.pure = True

    def add_gate(self, kind, terminals):
        output, inputs = terminals[0], terminals[1:]
        if output in self.drivers or not inputs:
            self.pure = False
            return
        if kind in ("not", "buf") and len(inputs) != 1:
            self.pure = False
            return
        self.drivers[output] = (kind, inputs)

    def expression(self, net, seen=()):
        if net in self.inputs:
            return "{" + net + "}"
        if net not in self.drivers or net in seen:
            raise ValueError(f"{self.name}: {net} has no gate driving it")
        kind, inputs = self.drivers[net]
        terms = [self.expression(term, seen + (net,)) for term in inputs]
        if kind == "buf":
            return terms[0]
        if kind == "not":
            return "~" + terms[0]
        operator, inverted = GATE_OPERATORS[kind]
        text = "(" + f" {operator} ".join(terms) + ")"
        return "~" + text if inverted else text

    def functions(self):
        return {output: self.expression(output) for output in self.outputs}


def read_models(paths):
    cells = {}
    for path in paths:
        cell = None
        skipping = None
        with open(path) as models:
            for line in models:
                stripped = line.split("//")[0].strip()
                if skipping:
                    if stripped.startswith(skipping):
                        skipping = None
                    continue
                if stripped.startswith("specify"):
                    skipping = "endspecify"
                    continue
                if stripped.startswith("primitive"):
                    skipping = "endprimitive"
                    continue
                match = MODULE_RE.match(line)
                if match:
                    cell = Cell(match.group(1))
                    continue
                if cell is None or not stripped:
                    continue
                if stripped.startswith("endmodule"):
                    if cell.pure and cell.outputs:
                        try:
                            cell.functions()
                            cells[cell.name] = cell
                        except ValueError:
                            pass
                    cell = None
                    continue
                declaration = DECLARATION_RE.match(stripped)
                gate = GATE_RE.match(stripped)
                if declaration:
                    names = [name.strip() for name in declaration.group(2).split(",")]
                    if any(not re.fullmatch(r"\w+", name) for name in names):
                        cell.pure = False
                    elif declaration.group(1) == "input":
                        cell.inputs += names
                    elif declaration.group(1) == "output":
                        cell.outputs += names
                elif gate:
                    terminals = [term.strip() for term in gate.group(3).split(",")]
                    cell.add_gate(gate.group(1), terminals)
                else:
                    cell.pure = False
    return cells


class Register:
    def __init__(self, name, inputs, clock, output, template):
        self.name = name
        self.inputs = inputs
        self.clock = clock
        self.output = output
        self.template = template


def read_registers(paths):
    registers = {}
    for path in paths:
        with open(path) as models:
            text = models.read()
        for name, body in re.findall(r"^\s*module\s+(\w+)(.*?)^\s*endmodule", text, re.M | re.S):
            inputs, outputs, edges, updates = [], [], [], []
            for line in body.splitlines():
                line = line.split("//")[0]
                port = REGISTER_PORT_RE.match(line)
                if port:
                    names = [item.strip() for item in port.group(2).split(",") if item.strip()]
                    (inputs if port.group(1) == "input" else outputs).extend(names)
                edges += REGISTER_EDGE_RE.findall(line)
                updates += REGISTER_UPDATE_RE.findall(line)
            if len(edges) != 1 or len(updates) != 1 or len(outputs) != 1:
                continue
            output, expression = updates[0]
            if output != outputs[0] or edges[0] not in inputs:
                continue
            template = re.sub(r"\b(\w+)\b", lambda match: "{" + match.group(1) + "}"
                              if match.group(1) in inputs else match.group(1), expression.strip())
            registers[name] = Register(name, inputs, edges[0], output, template)
    return registers


def substitute(template, connections):
    return re.sub(r"\{(\w+)\}", lambda match: "(" + connections[match.group(1)] + ")", template)


def inline(netlist, out, cells, registers):
    functions = {name: cell.functions() for name, cell in cells.items()}
    counts = {}
    lines = iter(netlist)
    for line in lines:
        match = INSTANCE_RE.match(line.rstrip("\n"))
        if not match or (match.group(1) not in cells and match.group(1) not in registers):
            out.write(line)
            continue
        cell_type, instance = match.groups()
        block = [line]
        connections = {}
        for pin_line in lines:
            block.append(pin_line)
            if pin_line.strip() == ");":
                break
            pin = PIN_RE.match(pin_line.rstrip("\n"))
            if not pin:
                raise ValueError(f"unexpected line in {instance}: {pin_line.strip()}")
            connections[pin.group(1)] = pin.group(2)

        # A register becomes a variable of its own, named after the instance,
        # because the net on its output may be a bit of a port.
        if cell_type in registers:
            register = registers[cell_type]
            if any(not connections.get(name, "").strip() for name in register.inputs):
                out.writelines(block)
                continue
            state = "\\" + instance.lstrip("\\").rstrip() + ".state "
            clock = connections[register.clock]
            out.write(f"  reg {state};\n")
            out.write(f"  always @(posedge {clock}) {state} <= {substitute(register.template, connections)};\n")
            if connections.get(register.output, "").strip():
                out.write(f"  assign {connections[register.output]} = {state};\n")
            counts[cell_type] = counts.get(cell_type, 0) + 1
            continue

        # an instance with a pin left open keeps its model
        cell = cells[cell_type]
        if any(not connections.get(name, "").strip() for name in cell.inputs):
            out.writelines(block)
            continue
        for output, template in functions[cell_type].items():
            target = connections.get(output, "").strip()
            if target:
                out.write(f"  assign {connections[output]} = {substitute(template, connections)};\n")
        counts[cell_type] = counts.get(cell_type, 0) + 1
    return counts


def write_check(path, cells, counts):
    with open(path, "w") as check:
        for name in sorted(set(counts) & set(cells)):
            cell = cells[name]
            ports = ", ".join(cell.inputs + cell.outputs)
            declarations = f"  input {', '.join(cell.inputs)};\n  output {', '.join(cell.outputs)};\n"
            pins = ", ".join(f".{port}({port})" for port in cell.inputs + cell.outputs)
            check.write(f"module gold_{name} ({ports});\n{declarations}  {name} cell ({pins});\nendmodule\n\n")
            check.write(f"module gate_{name} ({ports});\n{declarations}")
            connections = {port: port for port in cell.inputs}
            for output, template in cell.functions().items():
                check.write(f"  assign {output} = {substitute(template, connections)};\n")
            check.write("endmodule\n\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--models", nargs="+", required=True, help="cell model files")
    parser.add_argument("--registers", nargs="*", default=[],
                        help="flip-flop models of one clocked assignment each, inlined as well")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--check", help="pairs of modules, each replaced cell type against its assignments")
    args = parser.parse_args()

    cells = read_models(args.models)
    registers = read_registers(args.registers)
    with open(args.netlist) as netlist, open(args.out, "w") as out:
        counts = inline(netlist, out, cells, registers)
    if args.check:
        write_check(args.check, cells, counts)
    print(f"inline_cells: {sum(counts.values())} instances of {len(counts)} cell types replaced, "
          f"{len(cells)} cell and {len(registers)} flip-flop models read")
    return 0


if __name__ == "__main__":
    sys.exit(main())
