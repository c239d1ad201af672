#!/usr/bin/env python3
# Netlist wrapper for the top-level testbench

import argparse
import re
import sys

SUFFIX = "_gate"
MODULE = re.compile(r"module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


def fail(message):
    print(f"FAIL gate wrapper: {message}")
    sys.exit(1)


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def rtl_header(path, module):
    """Return the module's header up to the end of its port list, and the port names."""
    text = strip_comments(open(path).read())
    match = re.search(rf"\bmodule\s+{module}\b", text)
    if not match:
        fail(f"no module {module} in {path}")

    # Find the semicolon that follows the last parenthesized group of the header
    depth = 0
    groups = []
    start = None
    for index in range(match.end(), len(text)):
        char = text[index]
        if char == "(":
            if depth == 0:
                start = index
            depth += 1
        elif char == ")":
            depth -= 1
            if depth == 0:
                groups.append((start + 1, index))
        elif char == ";" and depth == 0 and groups:
            header = re.sub(r"\n\s*(?=\n)", "", text[match.start():index + 1])
            ports = port_names(text[groups[-1][0]:groups[-1][1]])
            return header, ports
    fail(f"no end of the port list of {module} in {path}")


def port_names(port_list):
    """Split an ANSI port list at top-level commas and take the last name of each item."""
    items = []
    depth = 0
    current = ""
    for char in port_list:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == "," and depth == 0:
            items.append(current)
            current = ""
        else:
            current += char
    items.append(current)
    names = []
    for item in items:
        item = re.sub(r"(\s*\[[^\]]*\])+\s*$", "", item.strip())
        found = re.search(r"([A-Za-z_][A-Za-z0-9_$]*)\s*$", item)
        if not found:
            fail(f"cannot read the port '{item.strip()}'")
        names.append(found.group(1))
    return names


def rename_netlist(paths, top, output):
    """Copy the netlists with every module renamed, and return the top's ports."""
    modules = set()
    for path in paths:
        with open(path) as netlist:
            for line in netlist:
                if line.startswith("module "):
                    modules.add(MODULE.match(line).group(1))
    if top not in modules:
        fail(f"no module {top} in {' '.join(paths)}")

    # Rename definitions and instances, and read the top's port declarations
    ports = []
    in_top = False
    declaration = re.compile(r"\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\S+)\s*;")
    with open(output, "w") as out:
        for path in paths:
            with open(path) as netlist:
                for line in netlist:
                    if line.startswith("module "):
                        name = MODULE.match(line).group(1)
                        in_top = name == top
                        line = line.replace(name, name + SUFFIX, 1)
                    elif line.startswith("endmodule"):
                        in_top = False
                    else:
                        words = line.split(None, 1)
                        if words and words[0] in modules:
                            line = line.replace(words[0], words[0] + SUFFIX, 1)
                        elif in_top:
                            found = declaration.match(line)
                            if found:
                                msb, lsb = found.group(2), found.group(3)
                                width = abs(int(msb) - int(lsb)) + 1 if msb else 1
                                ports.append((found.group(4), found.group(1), width))
                    out.write(line)
    return ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True, help="RTL file of the module")
    parser.add_argument("--module", required=True)
    parser.add_argument("--netlist", required=True, nargs="+")
    parser.add_argument("--out-netlist", required=True)
    parser.add_argument("--out-wrapper", required=True)
    args = parser.parse_args()

    header, rtl_ports = rtl_header(args.rtl, args.module)
    print(f"gate wrapper: rename the modules of {' '.join(args.netlist)}")
    netlist_ports = rename_netlist(args.netlist, args.module, args.out_netlist)

    # Compare the port names. Widths are checked when Verilator elaborates the wrapper, which
    # the testbench build turns into an error with -Werror-USERERROR.
    netlist_names = [port[0] for port in netlist_ports]
    missing = [name for name in rtl_ports if name not in netlist_names]
    extra = [name for name in netlist_names if name not in rtl_ports]
    if missing or extra:
        fail(f"{args.module} ports missing from the netlist {missing}, not in the RTL {extra}")

    lines = [f"// {args.module} netlist in the RTL module's header", "", "`default_nettype none", "",
             header, ""]
    lines.append("  // Check the widths of the RTL ports against the netlist")
    for name, _, width in netlist_ports:
        lines += [f"  if ($bits({name}) != {width}) begin : g_width_{name}",
                  f"    $error(\"{args.module}.{name} is %0d bits in the RTL, {width} in the netlist\","
                  f" $bits({name}));",
                  "  end"]
    lines += ["", f"  {args.module}{SUFFIX} u_gate ("]
    lines += [f"    .{name}({name})," for name in netlist_names]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", "", "endmodule", "", "`default_nettype wire", ""]
    with open(args.out_wrapper, "w") as out:
        out.write("\n".join(lines))
    print(f"gate wrapper: {args.module} with {len(netlist_ports)} ports in {args.out_wrapper}")


if __name__ == "__main__":
    main()
