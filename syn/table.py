#!/usr/bin/env python3
"""Print the per-unit synthesis table from the flow's reports."""

import re
import sys
from pathlib import Path

TOPS = {
    "req_agent": "imd_req_agent",
    "target": "imd_target",
    "req_router": "imd_router",
    "rsp_router": "imd_rsp_router",
    "ctrl": "imd_ctrl",
    "scope": "imd_scope",
    "txbar": "imd_txbar",
    "bulk": "imd_bulk",
    "mcast": "imd_mcast_unit",
    "cbar": "imd_cbar",
    "atomic": "imd_atomic",
    "target_banks": "imd_target_banks",
    "target_ingress": "imd_target_ingress_unit",
    "target_flit_ordered": "imd_target_flit",
    "target_flit_bulk": "imd_target_flit_bulk",
    "target_flit_own": "imd_target_flit_own",
    "target_rsp_ordered": "imd_target_rsp",
    "target_rsp_own": "imd_target_rsp_own",
    "target_bulk": "imd_target_bulk",
    "target_arb": "imd_target_arb",
    "target_core": "imd_target_core",
    "target_merge": "imd_target_merge",
    "target_lrsp_slots": "imd_target_lrsp_slots",
    "target_lrsp_lanes": "imd_target_lrsp_lanes",
    "target_warp": "imd_target_warp",
    "target_warp_load": "imd_target_warp_load",
    "target_warp_head": "imd_target_warp_head",
    "target_warp_picks": "imd_target_warp_picks",
}
MACRO = re.compile(r"fake(?:ram7|regfile)_(\d+)x(\d+)$")
# Instances of each unit in the default build, for the sum over the block. The multicast stage
# sits inside the request router. A target has four local response lane groups and four warp
# bank offer parts, and the parts sit inside the whole target when it is listed.
SMS = 16
INSTANCES = {"req_agent": SMS, "target": SMS, "bulk": SMS, "scope": SMS, "req_router": 1,
             "rsp_router": 1, "ctrl": 1, "cbar": 1, "mcast": 0}
PART_INSTANCES = {"target_lrsp_lanes": 4 * SMS, "target_warp_picks": 4 * SMS}
FLOP = re.compile(r"^(DFF|ASYNC_DFF)")
ROW = re.compile(r"^\s+(\d+)\s+(?:[\d.]+(?:E[+-]\d+)?|-)\s+(\S+)$")


def fail(message):
    print(f"FAIL synth table: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def cell_totals(stat, top):
    """Return the leaf cell counts of the whole unit, by cell type."""
    if "=== design hierarchy ===" in stat:
        section = stat.split("=== design hierarchy ===", 1)[1]
        # Skip the per-module table; the totals follow the second header
        parts = section.split("Count including submodules.")
        if len(parts) < 3:
            fail(f"no hierarchy totals for {top}")
        section = parts[2]
    else:
        match = re.search(rf"=== \\?{re.escape(top)} ===(.*?)(?:\n=== |\Z)", stat, re.S)
        if not match:
            fail(f"no statistics section for {top}")
        section = match.group(1)
    counts = {}
    total = None
    started = False
    for line in section.splitlines():
        row = ROW.match(line)
        if not row:
            if started and line.strip():
                break
            continue
        number, name = int(row.group(1)), row.group(2)
        if name == "cells":
            total = number
            started = True
        elif started:
            if name in ("submodules",):
                break
            counts[name] = number
    if total is None or not counts:
        fail(f"no cell counts for {top}")
    return total, counts


def timing(text, unit):
    slack = re.search(r"^worst slack max (-?[\d.]+)", text, re.M)
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    if not (slack and start and end):
        fail(f"no setup path in the timing report of {unit}")
    return float(slack.group(1)), start.group(1), end.group(1)


def main():
    work = Path(sys.argv[1])
    units = sys.argv[2:]
    print("make synth, ASAP7 slow corner, 1.875 ns clock, data pins only")
    print(f"| {'Unit':<12} | {'Instances':>9} | {'Cells':>9} | {'Flops':>7} | {'RAM bits':>9} "
          f"| {'Slack (ps)':>10} | Worst setup path |")
    print(f"|{'-' * 14}|{'-' * 11}|{'-' * 11}|{'-' * 9}|{'-' * 11}|{'-' * 12}|---|")
    sums = [0, 0, 0]
    for unit in units:
        reports = work / "reports" / "asap7" / "imd" / unit
        top = TOPS.get(unit)
        if top is None:
            fail(f"unknown unit {unit}")
        total, counts = cell_totals(read(reports / "synth_stat.txt"), top)
        flops = sum(n for name, n in counts.items() if FLOP.match(name))
        ram_bits = 0
        macros = 0
        for name, number in counts.items():
            macro = MACRO.match(name)
            if macro:
                macros += number
                ram_bits += number * int(macro.group(1)) * int(macro.group(2))
        slack, start, end = timing(read(reports / "synth_timing.txt"), unit)
        if unit in INSTANCES:
            count = INSTANCES[unit]
        elif "target" in units:
            count = 0
        else:
            count = PART_INSTANCES.get(unit, SMS)
        for index, value in enumerate((total - macros, flops, ram_bits)):
            sums[index] += count * value
        print(f"| {unit:<12} | {count if count else 'inside':>9} | {total - macros:>9,} | {flops:>7,} "
              f"| {ram_bits:>9,} | {slack:>10.1f} | {start} to {end} |")
    print(f"| {'block':<12} | {'':>9} | {sums[0]:>9,} | {sums[1]:>7,} | {sums[2]:>9,} | {'':>10} "
          f"| units listed, each times its instances |")


if __name__ == "__main__":
    main()
