#!/usr/bin/env python3
# Stitch the unit netlists into the glue netlist

import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*;")
INSTANCE = re.compile(r"^(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+|[A-Za-z_][\w$]*)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\\\S+|[\w$]+)\((.*)\),?$")
CONSTANT = re.compile(r"^\d+'[bh][0-9a-fA-F]+$")
TIE_CELLS = ("TIEHIx1_ASAP7_75t_R", "TIELOx1_ASAP7_75t_R")


def fail(message):
    print(f"FAIL gate-netlist: {message}")
    sys.exit(1)


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_modules(path, pins=False):
    """Return each module's ports, instances (type, name, connections) and the top's name."""
    modules = {}
    top = None
    current = None
    instance = None
    after_top_attribute = False
    with open(path) as netlist:
        for line in netlist:
            if line.startswith("(* top ="):
                after_top_attribute = True
                continue
            header = MODULE.match(line)
            if header:
                current = {"ports": {}, "instances": []}
                modules[plain(header.group(1))] = current
                if after_top_attribute:
                    top = plain(header.group(1))
                after_top_attribute = False
                continue
            if current is None:
                continue
            if instance is not None:
                connection = CONNECTION.match(line)
                if connection and pins:
                    instance[2][plain(connection.group(1))] = connection.group(2)
                elif line.strip() == ");":
                    instance = None
                continue
            port = PORT.match(line)
            if port:
                width = abs(int(port.group(2) or 0) - int(port.group(3) or 0)) + 1
                current["ports"][plain(port.group(4))] = (port.group(1), width)
                continue
            cell = INSTANCE.match(line)
            if cell:
                instance = (plain(cell.group(2)), plain(cell.group(4)), {})
                current["instances"].append(instance)
    return modules, top


def count_cells(modules, name, memo):
    """Return the cells, flops and macros below a module, its submodules included."""
    if name not in memo:
        totals = [0, 0, 0]
        for cell_type, _, _ in modules[name]["instances"]:
            if cell_type in modules:
                totals = [a + b for a, b in zip(totals, count_cells(modules, cell_type, memo))]
            elif cell_type.startswith("fake"):
                totals[2] += 1
            else:
                totals[0] += 1
                totals[1] += cell_type.startswith("DFF")
        memo[name] = totals
    return memo[name]


def main():
    if len(sys.argv) < 5:
        fail("usage: imd_stitch.py GLUE UNIT_STUBS OUTPUT UNIT=NETLIST...")
    glue_path, stubs_path, output_path = sys.argv[1:4]
    netlists = dict(argument.split("=", 1) for argument in sys.argv[4:])

    # Read the glue, the black boxes it left and every unit's netlist
    glue, _ = read_modules(glue_path, pins=True)
    stubs, _ = read_modules(stubs_path)
    units = {}
    for unit, path in netlists.items():
        print(f"gate-netlist: read {unit} from {path}")
        units[unit] = read_modules(path)
        if units[unit][1] is None:
            fail(f"no top module in {path}")

    # Point each black box at its unit, named after the instance (u_target is target)
    retarget = {}
    drop = {}
    for stub, stub_module in stubs.items():
        unit = stub.rsplit(".", 1)[-1].removeprefix("u_")
        if unit not in units:
            fail(f"no netlist for the black box {stub}")
        modules, top = units[unit]
        retarget[stub] = f"{unit}__{top}"
        ports = modules[top]["ports"]

        # Check every port the wiring connects against the unit netlist
        for port, (direction, width) in stub_module["ports"].items():
            if port not in ports:
                drop.setdefault(stub, set()).add(port)
            elif ports[port] != (direction, width):
                fail(f"{unit} port {port} is {ports[port][0]} [{ports[port][1]}] in the netlist "
                     f"and {direction} [{width}] in the RTL")
        for port in ports:
            if port not in stub_module["ports"]:
                fail(f"{unit} port {port} is in the netlist but not in the RTL")

    # A port the unit netlist lacks may only be tied off or left open by the glue
    for name, module in glue.items():
        ties = {net for cell_type, _, pins in module["instances"] if cell_type in TIE_CELLS
                for net in pins.values()}
        for cell_type, instance, pins in module["instances"]:
            for port in drop.get(cell_type, ()):
                bits = [bit.strip() for bit in pins.get(port, "").strip("{} ").split(",")]
                if stubs[cell_type]["ports"][port][0] == "output" and bits != [""] \
                        or not all(bit in ties or CONSTANT.match(bit) for bit in bits if bit):
                    fail(f"{name}.{instance} drives port {port}, which the unit netlist lacks")
                print(f"gate-netlist: drop {instance}.{port}, tied off or open, "
                      f"not in the {retarget[cell_type]} netlist")

    # Count cells per unit and in the glue
    glue_cells = [0, 0, 0]
    instances = {}
    for name, module in glue.items():
        for cell_type, _, _ in module["instances"]:
            if cell_type in retarget:
                instances[retarget[cell_type]] = instances.get(retarget[cell_type], 0) + 1
            elif cell_type not in glue:
                glue_cells[0] += 1
                glue_cells[1] += cell_type.startswith("DFF")
    total = list(glue_cells)
    for unit, (modules, top) in units.items():
        cells, flops, macros = count_cells(modules, top, {})
        copies = instances.get(f"{unit}__{top}", 0)
        if copies == 0:
            fail(f"the glue has no instance of {unit}")
        total = [t + copies * n for t, n in zip(total, (cells, flops, macros))]
        print(f"gate-netlist: {unit} {copies} x {cells} cells, {flops} flops, {macros} macros")
    print(f"gate-netlist: glue {glue_cells[0]} cells, {glue_cells[1]} flops")
    print(f"gate-netlist: total {total[0]} cells, {total[1]} flops, {total[2]} macros")

    # Write the glue with its black boxes retargeted, then each unit with prefixed module names
    with open(output_path, "w") as output:
        write_glue(glue_path, retarget, drop, output)
        for unit, path in netlists.items():
            write_unit(path, unit, set(units[unit][0]), output)


def write_glue(path, retarget, drop, output):
    dropped = set()
    pending = []
    with open(path) as netlist:
        for line in netlist:
            cell = INSTANCE.match(line)
            if cell and plain(cell.group(2)) in retarget:
                dropped = drop.get(plain(cell.group(2)), set())
                line = f"{cell.group(1)}{retarget[plain(cell.group(2))]}{cell.group(3)}" \
                       f"{cell.group(4)} (\n"
                pending = [line]
                continue
            if pending:
                connection = CONNECTION.match(line)
                if connection:
                    if plain(connection.group(1)) not in dropped:
                        pending.append(line.rstrip().rstrip(","))
                    continue
                if line.strip() != ");":
                    fail(f"unexpected line in a black-box instance of {path}: {line.strip()}")
                output.write(pending[0] + ",\n".join(pending[1:]) + "\n")
                pending = []
            output.write(line)


def write_unit(path, unit, names, output):
    with open(path) as netlist:
        for line in netlist:
            if line.startswith("(* top ="):
                continue
            header = MODULE.match(line)
            cell = header or INSTANCE.match(line)
            if cell:
                name = cell.group(1) if header else cell.group(2)
                if plain(name) in names:
                    escape = "\\" if name.startswith("\\") else ""
                    start, end = cell.span(1 if header else 2)
                    line = f"{line[:start]}{escape}{unit}__{plain(name)}{line[end:]}"
            output.write(line)


if __name__ == "__main__":
    main()
