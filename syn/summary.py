#!/usr/bin/env python3
"""Cells, area and worst paths of a make synth run: summary.py <build-dir> <timing-dir> <variant>..."""

import json
import re
import sys
from collections import Counter
from pathlib import Path

WORST_ENDPOINTS = 20


def read_stat(path):
    cells = 0
    area = 0.0
    macros = Counter()
    macro_area = 0.0
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells":
            cells = int(fields[0])
        elif len(fields) == 3 and fields[2].startswith("fake") and fields[0].isdigit():
            macros[fields[2]] += int(fields[0])
            macro_area += float(fields[1])
        elif line.strip().startswith("Chip area for module"):
            area = float(fields[-1])
    return cells, area - macro_area, macros, macro_area


def unit_of(instance):
    if not instance:
        return "port"
    if "/" not in instance:
        return "top"
    name = instance.split("/", 1)[0]
    match = re.fullmatch(r"g_group\[(\d)\]\.u_(\w+)", name)
    if match:
        return f"{match.group(2)}[{match.group(1)}]"
    return name.removeprefix("u_")


def crossing(check):
    units = []
    for point in check["source_path"]:
        unit = unit_of(point["instance"])
        if not units or units[-1] != unit:
            units.append(unit)
    return units


def last_number(path):
    return float(path.read_text().split()[-1])


def main():
    out = Path(sys.argv[1])
    timing = Path(sys.argv[2])
    variants = sys.argv[3:]

    # Instances per variant, from the glue netlist
    instances = Counter()
    for line in (out / "sf_top" / "stat.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] in variants:
            instances[fields[2]] = int(fields[0])

    print("Synthesis (Yosys, ASAP7 RVT, slow corner), per unit variant")
    print(f"{'variant':<12} {'inst':>4} {'cells':>9} {'logic_um2':>11} {'macros':>7} {'macro_um2':>10}")
    total_cells = 0
    total_logic = 0.0
    total_macros = 0
    total_macro_area = 0.0
    glue_cells, glue_area, _, _ = read_stat(out / "sf_top" / "stat.txt")
    for variant in variants:
        cells, logic, macros, macro_area = read_stat(out / variant / "stat.txt")
        count = instances[variant]
        if count == 0:
            sys.exit(f"{variant} is not instantiated in sf_top")
        print(f"{variant:<12} {count:>4} {cells:>9} {logic:>11.1f} {sum(macros.values()):>7} {macro_area:>10.1f}")
        total_cells += count * cells
        total_logic += count * logic
        total_macros += count * sum(macros.values())
        total_macro_area += count * macro_area
    glue_cells -= sum(instances.values())
    total_cells += glue_cells
    total_logic += glue_area
    print(f"{'sf_top glue':<12} {1:>4} {glue_cells:>9} {glue_area:>11.1f} {0:>7} {0:>10.1f}")
    print(f"{'block':<12} {'':>4} {total_cells:>9} {total_logic:>11.1f} {total_macros:>7} {total_macro_area:>10.1f}")
    print()

    # Whole block after buffering and sizing
    counts = (timing / "counts.txt").read_text()
    print(f"Whole block in OpenROAD, unplaced ({timing.name})")
    for key in ("cells", "area_um2", "failing endpoints"):
        match = re.search(rf"^{key} (\d+)$", counts, re.MULTILINE)
        if not match:
            sys.exit(f"{key} is missing from {timing / 'counts.txt'}")
        print(f"  {key}: {match.group(1)}")
    print(f"  WNS {last_number(timing / 'wns.rpt'):.1f} ps, TNS {last_number(timing / 'tns.rpt'):.1f} ps")
    print()

    checks = json.loads((timing / "paths.json").read_text())["checks"]
    checks.sort(key=lambda check: check["slack"])
    print(f"Worst {WORST_ENDPOINTS} endpoints (slack ps, start, end, units crossed)")
    for check in checks[:WORST_ENDPOINTS]:
        print(f"  {check['slack'] * 1e12:8.1f}  {check['startpoint']}  ->  {check['endpoint']}")
        print(f"            {' > '.join(crossing(check))}")
    print()

    print(f"Worst path ending in each unit, and failing endpoints among the {len(checks)} reported")
    worst = {}
    failing = Counter()
    for check in checks:
        unit = unit_of(check["source_path"][-1]["instance"])
        worst.setdefault(unit, check)
        failing[unit] += check["slack"] < 0
    for unit, check in sorted(worst.items(), key=lambda item: item[1]["slack"]):
        print(f"  {unit:<12} {check['slack'] * 1e12:8.1f} {failing[unit]:>5}  {check['startpoint']}  ->  {check['endpoint']}")
        print(f"  {'':<12} {'':>8} {'':>5}  {' > '.join(crossing(check))}")


if __name__ == "__main__":
    main()
