#!/usr/bin/env python3
# Netlist preparation for the top-level testbench

import argparse
import gzip
import re
import sys

SUFFIX = "_gate"
NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)"
MODULE = re.compile(rf"module\s+({NAME})\s*\(")
INSTANCE = re.compile(rf"\s*({NAME})\s+({NAME})\s*\(")
DECLARATION = re.compile(rf"\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?({NAME})\s*;")
PIN = re.compile(r"\s*(!?)\s*([A-Za-z_]\w*)\s*")
BRACE = re.compile(r"[{}]")


def fail(message):
    print(f"FAIL gate netlist: {message}")
    sys.exit(1)


# Liberty functions

def groups(text, kind):
    """Yield the name and body of every group of a kind (cell, pin, ff) in a Liberty text."""
    for match in re.finditer(rf"\b{kind}\s*\(\s*\"?([^\")]*)\"?\s*\)\s*\{{", text):
        depth = 1
        for brace in BRACE.finditer(text, match.end()):
            depth += 1 if brace.group(0) == "{" else -1
            if not depth:
                break
        yield match.group(1).strip(), text[match.end():brace.start()]


def attribute(body, name):
    found = re.search(rf"\b{name}\s*:\s*\"?([^\";]*)\"?\s*;", body)
    return found.group(1).strip() if found else None


def read_liberty(paths):
    """Return the output functions and the flop or latch of every cell whose outputs all have a
    function. Cells without one (the clock gates) are left out, so a netlist using them fails."""
    cells = {}
    for path in paths:
        with (gzip.open if path.endswith(".gz") else open)(path, "rt") as lib:
            text = lib.read()
        for cell, body in groups(text, "cell"):
            outputs = {}
            complete = True
            for pin, pin_body in groups(body, "pin"):
                if attribute(pin_body, "direction") == "output":
                    outputs[pin] = attribute(pin_body, "function")
                    complete = complete and outputs[pin] is not None
            if not outputs or not complete:
                continue
            storage = None
            for kind in ("ff", "latch"):
                for names, storage_body in groups(body, kind):
                    state, inverse = [name.strip() for name in names.split(",")]
                    storage = {"kind": kind, "state": state, "inverse": inverse}
                    for key in ("clocked_on", "next_state", "clear", "preset", "enable", "data_in"):
                        storage[key] = attribute(storage_body, key)
            cells[cell] = {"outputs": outputs, "storage": storage}
    return cells


def expression(function, nets):
    """Translate a Liberty function into Verilog, with each pin replaced by its net. Only NOT,
    AND and OR are taken, because Liberty ranks XOR above AND and Verilog below it."""
    if re.search(r"[^\w\s!*+()]", function) or re.search(r"[\w)]\s+[\w(!]", function):
        fail(f"function '{function}' uses an operator other than !, * and +")
    def operand(match):
        word = match.group(0)
        if word in ("0", "1"):
            return f"1'b{word}"
        if word not in nets:
            fail(f"function '{function}' reads {word}, which is not connected")
        return f"({nets[word]})"
    text = re.sub(r"[A-Za-z_]\w*|\b[01]\b", operand, function)
    return text.replace("!", "~").replace("*", "&").replace("+", "|")


def connections(statement):
    """Return the named connections of an instance, with escaped names kept whole."""
    nets = {}
    index = 0
    while True:
        start = statement.find(".", index)
        if start < 0:
            return nets
        open_at = statement.find("(", start)
        index = open_at + 1
        depth = 1
        while depth:
            if statement[index] == "\\":
                while not statement[index].isspace():
                    index += 1
                continue
            depth += {"(": 1, ")": -1}.get(statement[index], 0)
            index += 1
        net = statement[open_at + 1:index - 1].strip()
        nets[statement[start + 1:open_at].strip()] = net + " " if net.startswith("\\") else net


def cell_verilog(spec, statement, instance):
    """Return the assignments and the process that replace one cell instance."""
    nets = connections(statement)
    lines = []
    values = nets
    storage = spec["storage"]
    if storage:
        state = "\\" + instance.strip().lstrip("\\") + "__state "
        values = dict(nets)
        values[storage["state"]] = state
        values[storage["inverse"]] = f"~{state}"
        lines.append(f"  reg {state};")
        if storage["kind"] == "ff":
            clock = PIN.fullmatch(storage["clocked_on"])
            events = [("negedge " if clock.group(1) else "posedge ") + nets[clock.group(2)]]
            branches = []
            for key, value in (("clear", "1'b0"), ("preset", "1'b1")):
                if storage[key]:
                    found = PIN.fullmatch(storage[key])
                    if not found:
                        fail(f"asynchronous {key} '{storage[key]}' is not a single pin")
                    net = nets[found.group(2)]
                    if not re.fullmatch(r"1'[bh][01]", net):
                        events.append(("negedge " if found.group(1) else "posedge ") + net)
                    branches.append(f"if ({expression(storage[key], nets)}) {state} <= {value};")
            lines.append(f"  always @({' or '.join(events)})")
            branches.append(f"{state} <= {expression(storage['next_state'], nets)};")
            lines.append("    " + "\n    else ".join(branches))
        else:
            lines.append("  always @*")
            lines.append(f"    if ({expression(storage['enable'], nets)}) "
                         f"{state} = {expression(storage['data_in'], nets)};")
    for pin, function in spec["outputs"].items():
        if nets.get(pin):
            lines.append(f"  assign {nets[pin]} = {expression(function, values)};")
    return "\n".join(lines) + "\n"


# Netlist

def prepare_netlist(paths, top, cells, output):
    """Copy the netlists with every module renamed and every cell written as its function.
    Return the top's ports, each module's cell count and the modules it instantiates."""
    modules = {}
    for path in paths:
        with open(path) as netlist:
            for line in netlist:
                if line.startswith("module "):
                    name = MODULE.match(line).group(1).strip()
                    modules[name] = plain_name(name, modules.values())
    if top not in modules:
        fail(f"no module {top} in {' '.join(paths)}")

    ports = []
    counts = {}
    children = {}
    module = None
    statement = None
    out = open(output, "w")
    for path in paths:
        with open(path) as netlist:
            for line in netlist:
                # Collect a cell instance up to its semicolon
                if statement is not None:
                    statement += line
                    if statement.rstrip().endswith(";"):
                        out.write(cell_verilog(cells[cell], statement, instance))
                        statement = None
                    continue

                if line.startswith("module "):
                    module = MODULE.match(line).group(1).strip()
                    counts[module] = 0
                    children[module] = []
                    out.write(line.replace(module, modules[module], 1))
                    continue
                found = INSTANCE.match(line)
                if found and found.group(1) in cells:
                    cell, instance = found.group(1), found.group(2)
                    counts[module] += 1
                    statement = line[found.end():]
                    if statement.rstrip().endswith(";"):
                        out.write(cell_verilog(cells[cell], statement, instance))
                        statement = None
                    continue
                if found and found.group(1).strip() in modules:
                    child = found.group(1).strip()
                    children[module].append(child)
                    line = line.replace(child, modules[child], 1)
                elif module == top:
                    found = DECLARATION.match(line)
                    if found:
                        msb, lsb = found.group(2), found.group(3)
                        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
                        ports.append((found.group(4).strip(), width))
                out.write(line)
        if statement is not None:
            fail(f"{path} ends inside the instance {instance}")
    out.close()
    return ports, counts, children, modules


def plain_name(name, taken):
    """Return a module name without the escaped characters of slang's instance paths, because
    Verilator matches a hierarchical block to its instances by the plain name."""
    base = re.sub(r"\W", "_", name.lstrip("\\")) + SUFFIX
    candidate = base
    number = 0
    while candidate in taken:
        number += 1
        candidate = f"{base}_{number}"
    return candidate


def total_cells(module, counts, children, memo):
    if module not in memo:
        memo[module] = counts[module] + sum(total_cells(child, counts, children, memo)
                                            for child in children[module])
    return memo[module]


# RTL header

def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def rtl_header(path, module):
    """Return the module's header up to the end of its port list, and its port names."""
    text = strip_comments(open(path).read())
    match = re.search(rf"\bmodule\s+{module}\b", text)
    if not match:
        fail(f"no module {module} in {path}")

    # End at the semicolon after the header's last parenthesized group
    depth = 0
    group = None
    for index in range(match.end(), len(text)):
        char = text[index]
        if char == "(":
            if depth == 0:
                start = index + 1
            depth += 1
        elif char == ")":
            depth -= 1
            if depth == 0:
                group = (start, index)
        elif char == ";" and depth == 0 and group:
            header = re.sub(r"\n\s*(?=\n)", "", text[match.start():index + 1])
            return header, port_names(text[group[0]:group[1]])
    fail(f"no end of the port list of {module} in {path}")


def port_names(port_list):
    """Split an ANSI port list at its top-level commas and take the name of each item."""
    items = [""]
    depth = 0
    for char in port_list:
        depth += {"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(char, 0)
        if char == "," and depth == 0:
            items.append("")
        else:
            items[-1] += char
    names = []
    for item in items:
        item = re.sub(r"(\s*\[[^\]]*\])+\s*$", "", item.strip())
        found = re.search(r"([A-Za-z_][\w$]*)\s*$", item)
        if not found:
            fail(f"cannot read the port '{item}'")
        names.append(found.group(1))
    return names


def write_wrapper(path, module, netlist_module, header, ports):
    lines = [f"// {module} netlist under the RTL module's header", "", "`default_nettype none", "",
             header, "", "  // Check the RTL port widths against the netlist"]
    for name, width in ports:
        lines += [f"  if ($bits({name}) != {width}) begin : g_width_{name}",
                  f"    $error(\"{module}.{name} is %0d bits in the RTL and {width} in the netlist\","
                  f" $bits({name}));",
                  "  end"]
    lines += ["", f"  {netlist_module} u_gate ("]
    lines += [f"    .{name}({name})," for name, _ in ports]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", "", "endmodule", "", "`default_nettype wire", ""]
    with open(path, "w") as out:
        out.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True, help="RTL file of the module")
    parser.add_argument("--module", required=True)
    parser.add_argument("--netlist", required=True, nargs="+")
    parser.add_argument("--liberty", required=True, nargs="+")
    parser.add_argument("--out-netlist", required=True)
    parser.add_argument("--out-wrapper", required=True)
    parser.add_argument("--out-config", required=True, help="Verilator configuration file")
    parser.add_argument("--block-cells", type=int, default=20000,
                        help="cells from which a module is verilated on its own")
    args = parser.parse_args()

    cells = read_liberty(args.liberty)
    print(f"gate netlist: {len(cells)} cell functions from {len(args.liberty)} Liberty files")
    header, rtl_ports = rtl_header(args.rtl, args.module)
    print(f"gate netlist: write {' '.join(args.netlist)} with each cell as its function")
    ports, counts, children, names = prepare_netlist(args.netlist, args.module, cells,
                                                     args.out_netlist)

    # Compare the port names. Widths are compared when Verilator elaborates the wrapper, which
    # the testbench build turns into an error with -Werror-USERERROR.
    netlist_names = [name for name, _ in ports]
    missing = [name for name in rtl_ports if name not in netlist_names]
    extra = [name for name in netlist_names if name not in rtl_ports]
    if missing or extra:
        fail(f"{args.module} ports missing from the netlist {missing}, not in the RTL {extra}")
    write_wrapper(args.out_wrapper, args.module, names[args.module], header, ports)

    # Verilate the netlist's top and every large module as hierarchical blocks, each of them once
    # however often it is instantiated, which bounds Verilator's memory by the largest block
    memo = {}
    blocks = [module for module in counts if module == args.module or
              total_cells(module, counts, children, memo) >= args.block_cells]
    with open(args.out_config, "w") as out:
        out.write("`verilator_config\n")
        for module in blocks:
            out.write(f"hier_block -module \"{names[module]}\"\n")
    total = total_cells(args.module, counts, children, memo)
    print(f"gate netlist: {args.module} holds {total} cells, verilated as {len(blocks)} blocks")
    for module in blocks:
        print(f"gate netlist: block {names[module]} of {total_cells(module, counts, children, memo)}"
              f" cells, {counts[module]} of its own")


if __name__ == "__main__":
    main()
