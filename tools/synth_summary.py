#!/usr/bin/env python3
"""Per-unit cells, area, macros and worst setup slack from the reports of tools/synth.tcl."""

import re
import sys
from collections import defaultdict

UNITS = {
    "u_regs": "mnc_regs",
    "u_fault": "mnc_fault",
    "u_dma": "mnc_dma",
    "u_ratrec": "mnc_ratrec",
    "u_sched": "mnc_sched",
    "u_dec": "mnc_dec",
    "u_crc": "mnc_crc",
    "g_codec.u_crc_attach": "mnc_crc_attach",
    "g_codec.u_enc": "mnc_enc",
    "g_codec.u_ratmatch": "mnc_ratmatch",
}
CODEC_UNITS = {"mnc_crc_attach", "mnc_enc", "mnc_ratmatch"}
# kept units inside a kept unit, by the path below it
INNER_UNITS = {
    ("u_fault", "g_enc.u_enc"): "mnc_fault_enc",
}
# the codec top wraps mnc_top, which is flattened into it
TOP_PREFIX = {
    "mnc_top": "",
    "mnc_top_codec": "u_top.",
}
MACRO_PREFIX = "RM_IHPSG13_"


def read_cells(path):
    modules = {}
    name = None
    in_subs = False
    for line in open(path):
        header = re.match(r"^=== (.+) ===", line)
        if header:
            name = header.group(1)
            in_subs = False
            if name == "design hierarchy":
                name = None
                continue
            modules[name] = {"cells": 0, "area": 0.0, "macros": defaultdict(int), "subs": {}}
            continue
        if name is None:
            continue
        total = re.match(r"^\s+(\d+)\s+([\d.]+)\s+cells$", line)
        if total:
            modules[name]["cells"] = int(total.group(1))
            modules[name]["area"] = float(total.group(2))
            continue
        if re.match(r"^\s+\d+\s+-\s+submodules$", line):
            in_subs = True
            continue
        sub = re.match(r"^\s+(\d+)\s+-\s+(\S+)$", line)
        if in_subs and sub:
            modules[name]["subs"][sub.group(2)] = int(sub.group(1))
            continue
        cell = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
        if cell and cell.group(3).startswith(MACRO_PREFIX):
            modules[name]["macros"][cell.group(3)] += int(cell.group(1))
    return modules


def totals(modules, name):
    module = modules[name]
    cells = module["cells"]
    area = module["area"]
    macros = defaultdict(int, module["macros"])
    for sub, count in module["subs"].items():
        sub_cells, sub_area, sub_macros = totals(modules, sub)
        cells += count * sub_cells
        area += count * sub_area
        for macro, number in sub_macros.items():
            macros[macro] += count * number
    return cells, area, macros


def read_macro_areas(path):
    areas = {}
    for line in open(path):
        cell = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(" + MACRO_PREFIX + r"\S+)$", line)
        if cell:
            areas[cell.group(3)] = float(cell.group(2)) / int(cell.group(1))
    return areas


def unit_of(endpoint, top):
    if top not in TOP_PREFIX:
        return top
    prefix = TOP_PREFIX[top]
    if not endpoint.startswith(prefix):
        return top
    parts = endpoint[len(prefix):].split("/")
    if len(parts) > 2 and (parts[0], parts[1]) in INNER_UNITS:
        return INNER_UNITS[(parts[0], parts[1])]
    return UNITS.get(parts[0], top)


def read_slacks(path, top):
    worst = {}
    failing = defaultdict(int)
    for line in open(path):
        found = re.match(r"^Endpoint (\S+), slack (-?[\d.]+)(, from (\S+))?", line)
        if not found:
            continue
        endpoint = found.group(1)
        slack = float(found.group(2))
        unit = unit_of(endpoint, top)
        if slack < 0:
            failing[unit] += 1
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, found.group(4) or "", endpoint)
    return worst, failing


def main():
    folder = sys.argv[1]
    top = sys.argv[2] if len(sys.argv) > 2 else "mnc_top"
    modules = read_cells(folder + "/cells.rpt")
    macro_area = read_macro_areas(folder + "/cells.rpt")
    worst, failing = read_slacks(folder + "/endpoints.rpt", top)
    if not modules or not worst:
        sys.exit("no cells or no endpoints in the reports of " + folder)

    print(f"{'unit':<16}{'cells':>10}{'area um2':>14}{'macros':>8}{'macro um2':>14}{'worst ns':>10}{'failing':>9}")
    # a run of one unit reports that unit alone, with every endpoint its own. The encode units
    # exist in the codec build only, and a unit inside another is counted in both rows.
    if top == "mnc_top_codec":
        units = list(UNITS.values()) + list(INNER_UNITS.values()) + [top]
    elif top in TOP_PREFIX:
        units = [unit for unit in UNITS.values() if unit not in CODEC_UNITS] + [top]
    else:
        units = [top]
    for unit in units:
        if unit not in modules:
            sys.exit("no cell report for " + unit)
        cells, area, macros = totals(modules, unit)
        macro_count = sum(macros.values())
        macro_um2 = sum(macro_area[m] * n for m, n in macros.items())
        slack = worst.get(unit, (float("nan"), "", ""))[0]
        print(f"{unit:<16}{cells:>10}{area:>14.0f}{macro_count:>8}{macro_um2:>14.0f}{slack:>10.3f}{failing[unit]:>9}")
    print()
    _, _, macros = totals(modules, top)
    for macro, count in sorted(macros.items()):
        print(f"{macro:<36}{count:>6}{macro_area[macro]:>14.0f}{count * macro_area[macro]:>14.0f}")
    print()
    for unit, (slack, start, end) in sorted(worst.items(), key=lambda item: item[1][0]):
        print(f"{unit:<16}{slack:>10.3f}  {start} -> {end}")


if __name__ == "__main__":
    main()
