#!/usr/bin/env python3
# Expand standard cells into their models' primitives

import re
import sys

MODULE = re.compile(r"^\s*module\s+(\w+)\s*\(")
DECLARATION = re.compile(r"^\s*(input|output|wire|reg)\s+([\w\s,]+);")
GATE = re.compile(r"^\s*(\w+)\s*\(([^()]*)\);\s*$")
INSTANCE = re.compile(r"^\s+(\w+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")


def fail(message):
    print(f"FAIL inline: {message}")
    sys.exit(1)


def read_models(paths):
    """Return each cell's pins, internal wires and gates, leaving out its timing section."""
    models = {}
    for path in paths:
        cell = None
        timing = False
        with open(path) as library:
            for line in library:
                text = line.strip()
                header = MODULE.match(line)
                declaration = DECLARATION.match(line)
                gate = GATE.match(line)
                if header:
                    cell = {"pins": [], "outputs": [], "wires": [], "gates": []}
                    models[header.group(1)] = cell
                    timing = False
                elif cell is None:
                    continue
                elif text == "endmodule":
                    cell = None
                elif text == "// Timing":
                    timing = True
                elif timing or not text or text.startswith(("//", "`")):
                    continue
                elif declaration:
                    kind, names = declaration.groups()
                    names = [name.strip() for name in names.split(",")]
                    cell["pins" if kind in ("input", "output") else "wires"].extend(names)
                    if kind == "output":
                        cell["outputs"].extend(names)
                elif gate:
                    terminals = [terminal.strip() for terminal in gate.group(2).split(",")]
                    cell["gates"].append((gate.group(1), terminals))
                else:
                    fail(f"unparsed line in {path}: {text}")
    for cell in models.values():
        simplify(cell)
    return models


def simplify(cell):
    """Drop the gates that cannot change a simulation with a known clock, to save memory."""
    # Tie off the clock checks, whose outputs leave X only when the clock goes unknown
    ties = {gate[1][0]: "1'bx" for gate in cell["gates"] if gate[0].endswith("_err")}
    cell["gates"] = [(gate, [ties.get(t, t) for t in terminals])
                     for gate, terminals in cell["gates"] if not gate.endswith("_err")]

    # Drive an output straight from the gate behind its buffer, if nothing else reads that net
    for gate, terminals in list(cell["gates"]):
        if gate != "buf" or terminals[0] not in cell["outputs"]:
            continue
        inner = terminals[1]
        uses = [g for g in cell["gates"] if inner in g[1]]
        if inner in cell["wires"] and len(uses) == 2 and any(g[1][0] == inner for g in uses):
            cell["gates"].remove((gate, terminals))
            for index, (other, others) in enumerate(cell["gates"]):
                cell["gates"][index] = (other, [terminals[0] if t == inner else t for t in others])


def expand(models, cell_type, number, pins, output):
    """Write one cell's gates, with its pins' nets and its own internal wires."""
    model = models[cell_type]
    names = {"notifier": "1'bx", "1'b0": "1'b0", "1'b1": "1'b1", "1'bx": "1'bx"}
    for pin in model["pins"]:
        net = pins.get(pin, "").strip()
        names[pin] = net + " " if net.startswith("\\") else net
    for wire in model["wires"]:
        if wire.startswith("delayed_"):
            names[wire] = names[wire.removeprefix("delayed_")]
    gates = []
    for gate, terminals in model["gates"]:
        for terminal in terminals:
            if not names.get(terminal):
                names[terminal] = f"_cell{number}_{terminal}"
                output.write(f"  wire {names[terminal]};\n")
        gates.append(f"  {gate} ({', '.join(names[t] for t in terminals)});\n")
    output.writelines(gates)


def main():
    if len(sys.argv) < 4:
        fail("usage: imd_inline.py NETLIST OUTPUT CELL_MODELS...")
    netlist_path, output_path = sys.argv[1:3]
    models = read_models(sys.argv[3:])
    print(f"inline: {len(models)} cell models read")

    # Replace every instance of a modelled cell and drop the attributes, leave modules and macros
    expanded = 0
    with open(netlist_path) as netlist, open(output_path, "w") as output:
        cell = None
        for line in netlist:
            if cell is not None:
                connection = CONNECTION.match(line)
                if connection:
                    cell[1][connection.group(1)] = connection.group(2)
                elif line.strip() == ");":
                    expand(models, cell[0], expanded, cell[1], output)
                    expanded += 1
                    cell = None
                else:
                    fail(f"unexpected line in a cell instance: {line.strip()}")
                continue
            if ATTRIBUTE.match(line):
                continue
            instance = INSTANCE.match(line)
            if instance and instance.group(1) in models:
                cell = (instance.group(1), {})
                continue
            output.write(line)
    print(f"inline: {expanded} cells expanded")


if __name__ == "__main__":
    main()
