#!/usr/bin/env python3
"""Layout table of the 4-SM, 64 KiB build."""

import json
import re
import sys
from pathlib import Path

from table import MACRO, cell_totals

CORNERS = ("WC", "BC")
TOP = re.compile(r"Chip area for top module '\\(\S+)'|^=== (\S+) ===$", re.M)
NETS = re.compile(r"^nets (\d+) routed (\d+)$")
CORNER = re.compile(r"^corner (\S+) setup_ws (-?[\d.]+) setup_tns (-?[\d.]+) hold_ws (-?[\d.]+)$")
SKEW = re.compile(r"^clock_skew BC (-?[\d.]+)$")
ALLOWANCE = re.compile(r"^set unit_skew ([\d.]+)$", re.M)


class Missing(Exception):
    """A report of a unit is missing or unreadable."""


def fail(message):
    raise Missing(message)


def metric(path, key):
    if not path.is_file():
        fail(f"missing report {path}")
    data = json.loads(path.read_text())
    if key not in data:
        fail(f"no {key} in {path}")
    return data[key]


def cells(path):
    if not path.is_file():
        fail(f"missing report {path}")
    stat = path.read_text()
    tops = TOP.findall(stat)
    if not tops:
        fail(f"no top module in {path}")
    top = tops[-1][0] or tops[-1][1]
    total, counts = cell_totals(stat, top)
    macros = sum(n for name, n in counts.items() if MACRO.match(name))
    return total - macros, macros


def corners(path):
    if not path.is_file():
        fail(f"missing report {path}")
    nets = None
    skew = None
    slack = {}
    for line in path.read_text().splitlines():
        if NETS.match(line):
            nets = tuple(int(n) for n in NETS.match(line).groups())
        elif CORNER.match(line):
            name, *values = CORNER.match(line).groups()
            slack[name] = tuple(float(v) for v in values)
        elif SKEW.match(line):
            skew = float(SKEW.match(line).group(1))
        else:
            fail(f"cannot parse '{line}' in {path}")
    missing = [c for c in CORNERS if c not in slack]
    if nets is None or skew is None or missing:
        fail(f"no net count, clock skew or corner {' '.join(missing)} in {path}")
    return nets, skew, slack


def skew_allowance():
    sdc = Path(__file__).with_name("imd.sdc")
    found = ALLOWANCE.search(sdc.read_text())
    if not found:
        print(f"FAIL pnr table: no unit_skew in {sdc}")
        sys.exit(1)
    return float(found.group(1))


def failed_row(unit, reason):
    """A table row for a unit without figures."""
    return f"| {unit} |" + " |" * 13 + f" FAIL: {reason} |"


def row(work, unit, allowance):
    """One unit's table row and whether it passes."""
    logs = work / "logs" / "asap7" / "imd" / unit
    reports = work / "reports" / "asap7" / "imd" / unit
    if not (work / "finished" / unit).is_file():
        return failed_row(unit, f"layout did not finish, see make pnr-{unit}"), False
    logic, macros = cells(reports / "synth_stat.txt")
    drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    area = metric(logs / "6_report.json", "finish__design__core__area")
    utilization = metric(logs / "6_report.json", "finish__design__instance__utilization")
    (nets, routed), skew, slack = corners(reports / "6_corners.rpt")
    good = routed == nets and drc == 0 and skew <= allowance and all(
        slack[c][0] >= 0 and slack[c][2] >= 0 for c in CORNERS)
    timing = " | ".join(f"{slack[c][0]:.1f} | {slack[c][1]:.1f} | {slack[c][2]:.1f}" for c in CORNERS)
    return (f"| {unit} | {logic:,} | {macros} | {routed:,} of {nets:,} | {drc} | {timing} "
            f"| {skew:.1f} | {area:,.0f} | {100 * utilization:.1f}% | {'pass' if good else 'FAIL'} |"), good


def main():
    work = Path(sys.argv[1])
    allowance = skew_allowance()
    print("make pnr, 4 SMs with 64 KiB, ASAP7 at 1.875 ns, slack in ps at the WC and BC corners")
    print(f"clock skew at BC against the allowance of {allowance:.1f} ps in syn/imd.sdc")
    print("| Unit | Cells | Macros | Nets routed | DRC | WC WNS | WC TNS | WC hold | BC WNS | BC TNS "
          "| BC hold | BC clock skew | Core area (um2) | Utilization | Result |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|")
    failed = False
    for unit in sys.argv[2:]:
        try:
            line, good = row(work, unit, allowance)
        except Missing as missing:
            line, good = failed_row(unit, missing), False
        failed |= not good
        print(line)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
