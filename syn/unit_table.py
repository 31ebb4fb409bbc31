#!/usr/bin/env python3
# =============================================================================
# unit_table.py : per-unit figures of a hierarchical synthesis
# =============================================================================
"""Sums the per-module statistics of a hierarchical Yosys netlist by unit.

Arguments: the flow's synth_stat.txt, the RAM report of ram_bits.py and an
OpenSTA endpoint list (report_checks -format end). Each kept module is named
after its instance path (fzo_top.u_tx.u_hpoh...), so its unit is the first
instance below the top, and the top's own instances count as the top. An
input with nothing to read fails the script.
"""

import re
import sys
from collections import defaultdict

UNITS = {
    "u_rx_frm": "fzo_rx_frm", "u_rx_soh": "fzo_rx_soh", "u_rx_hpi": "fzo_rx_hpi",
    "u_rx_lpi": "fzo_rx_lpi", "u_rx_hpm": "fzo_rx_hpm", "u_rx_lpm": "fzo_rx_lpm",
    "u_es": "fzo_es", "u_dcpm": "fzo_dcpm", "u_tx": "fzo_tx", "u_host": "fzo_host",
}
SCOPES = ("g_lpi", "g_lpm")


def unit_of(path):
    """Unit of an instance path given from below the top, or '' for the top."""
    parts = [p for p in re.split(r"[./]", path) if p]
    while parts and parts[0] in SCOPES:
        parts = parts[1:]
    if not parts:
        return ""
    # Other instances of the top (reset synchronizers, glue) count as the top
    return UNITS.get(parts[0], "")


def read_stat(path):
    cells = defaultdict(int)
    flops = defaultdict(int)
    macros = defaultdict(int)
    macro_bits = defaultdict(int)
    module = None
    for line in open(path):
        head = re.match(r"=== (.+) ===", line)
        if head:
            name = head.group(1)
            if name == "design hierarchy":
                module = None
                continue
            inst = name.split("$", 1)[1] if "$" in name else ""
            module = unit_of(inst.removeprefix("fzo_top").lstrip("."))
            continue
        if module is None:
            continue
        row = re.match(r"\s+(\d+)\s+\S+\s+(\S+)$", line)
        if not row:
            continue
        count, kind = int(row.group(1)), row.group(2)
        if kind.endswith("_ASAP7_75t_R"):
            cells[module] += count
            if re.match(r"(DFF|SDF|ASYNC_DFF)", kind):
                flops[module] += count
        elif kind.startswith("fake"):
            cells[module] += count
            macros[module] += count
            depth, width = re.search(r"_(\d+)x(\d+)$", kind).groups()
            macro_bits[module] += count * int(depth) * int(width)
    if not cells:
        sys.exit("unit_table: no cells read from " + path)
    return cells, flops, macros, macro_bits


def read_ram(path):
    used = defaultdict(int)
    for line in open(path):
        fields = line.split()
        if not fields or fields[0] == "total":
            continue
        shape = re.match(r"(\d+)x(\d+)$", fields[2])
        if not shape:
            sys.exit("unit_table: unparsed RAM line: " + line.strip())
        used[unit_of(fields[0].removeprefix("fzo_top"))] += int(shape.group(1)) * int(shape.group(2))
    return used


def read_slack(path):
    worst = {}
    for line in open(path):
        fields = line.split()
        if fields and fields[-1] in ("(MET)", "(VIOLATED)"):
            fields = fields[:-1]
        if len(fields) < 4 or not re.match(r"-?\d+(\.\d+)?$", fields[-1]):
            continue
        if "/" not in fields[0]:
            continue
        unit = unit_of(fields[0].rsplit("/", 1)[0])
        slack = float(fields[-1])
        worst[unit] = min(worst.get(unit, slack), slack)
    if not worst:
        sys.exit("unit_table: no endpoints read from " + path)
    return worst


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: unit_table.py SYNTH_STAT RAM_REPORT STA_ENDPOINTS")
    cells, flops, macros, macro_bits = read_stat(sys.argv[1])
    used = read_ram(sys.argv[2])
    worst = read_slack(sys.argv[3])
    print(f"{'Unit':<12} {'Cells':>9} {'Flops':>8} {'Macros':>6} {'Bits used':>10} "
          f"{'Bits avail':>10} {'Setup WC':>9}")
    for unit in list(UNITS.values()) + [""]:
        name = unit or "top glue"
        slack = f"{worst[unit]:.0f}" if unit in worst else "-"
        print(f"{name:<12} {cells[unit]:>9} {flops[unit]:>8} {macros[unit]:>6} "
              f"{used[unit]:>10} {macro_bits[unit]:>10} {slack:>9}")
    print(f"{'total':<12} {sum(cells.values()):>9} {sum(flops.values()):>8} "
          f"{sum(macros.values()):>6} {sum(used.values()):>10} {sum(macro_bits.values()):>10} "
          f"{min(worst.values()):>9.0f}")


if __name__ == "__main__":
    main()
