#!/usr/bin/env python3
"""Cells, area, slack and run resources of a make synth run: summary.py <build-dir> <variant>..."""

import json
import re
import sys
from collections import Counter
from pathlib import Path

WORST_ENDPOINTS = 20
PER_MODULE = ("sf_sched", "sf_host")
ENDPOINT_LINE = re.compile(r"^(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)")


def need(path):
    if not path.is_file() or path.stat().st_size == 0:
        sys.exit(f"{path} is missing")
    return path.read_text()


def read_stat(path):
    cells = 0
    area = 0.0
    macros = 0
    macro_area = 0.0
    for line in need(path).splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells":
            cells = int(fields[0])
        elif len(fields) == 3 and fields[2].startswith("fake") and fields[0].isdigit():
            macros += int(fields[0])
            macro_area += float(fields[1])
        elif line.strip().startswith("Chip area for module"):
            area = float(fields[-1])
    return cells, area - macro_area, macros, macro_area


def read_counts(path):
    text = need(path)
    values = {}
    for key in ("cells", "area_um2"):
        match = re.search(rf"^{key} ([\d.]+)$", text, re.MULTILINE)
        if not match:
            sys.exit(f"{key} is missing from {path}")
        values[key] = float(match.group(1))
    return int(values["cells"]), values["area_um2"]


def module_cells(path):
    """Mapped cells of each submodule type of a unit before flattening, excluding the cells of its
    own submodules, summed over its instances."""
    totals = Counter()
    instances = Counter()
    module = None
    for line in need(path).splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1)
            module = None if name == "design hierarchy" else name.partition("$")[0]
            if module:
                instances[module] += 1
                totals[module] += 0
            continue
        match = re.match(r"^\s+(\d+)\s+(?:[\d.eE+-]+\s+)?cells$", line)
        if module and match:
            totals[module] += int(match.group(1))
            module = None
    if not totals:
        sys.exit(f"{path} holds no module")
    return totals, instances


def last_number(path):
    return float(need(path).split()[-1])


def failing_endpoints(path):
    endpoints = []
    if path.is_file():
        for line in path.read_text().splitlines():
            match = ENDPOINT_LINE.match(line)
            if match:
                endpoints.append((match.group(1), float(match.group(5))))
    elif not path.parent.is_dir():
        sys.exit(f"{path} is missing")
    return endpoints


def resources(path):
    fields = need(path).split()
    if len(fields) != 4 or fields[1] != "s":
        sys.exit(f"{path} does not hold a time and a peak memory")
    return f"{float(fields[0]) / 60:6.1f} min {int(fields[2]) / 1048576:5.1f} GB"


def unit_of(pin):
    parts = pin.split("/")
    if len(parts) == 1:
        return "port"
    instance = parts[0]
    if len(parts) == 2 and not re.fullmatch(r"(g_group\[\d\]\.)?u_\w+", instance):
        return "top"
    match = re.fullmatch(r"g_group\[(\d)\]\.u_(\w+)", instance)
    if match:
        return f"{match.group(2)}[{match.group(1)}]"
    return instance.removeprefix("u_")


def crossing(check):
    units = []
    for point in check["source_path"]:
        unit = unit_of(point["instance"] + "/pin" if point["instance"] else "port")
        if not units or units[-1] != unit:
            units.append(unit)
    return units


def main():
    out = Path(sys.argv[1])
    variants = sys.argv[2:]
    timing = out / "timing"
    models = re.findall(r"^read_liberty \S+/(\w+)/model\.lib$", need(timing / "timing.tcl"), re.MULTILINE)

    # Instances per variant, from the glue netlist
    instances = Counter()
    for line in need(out / "sf_top" / "stat.txt").splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] in variants:
            instances[fields[2]] = int(fields[0])

    print("Units alone: Yosys cells, then after port buffers and repair_design, internal paths only")
    print(
        f"{'variant':<11} {'inst':>4} {'yosys':>9} {'cells':>9} {'logic_um2':>10} {'macros':>6}"
        f" {'WNS_ps':>8} {'TNS_ps':>12} {'failing':>8}"
    )
    total_cells = 0
    total_logic = 0.0
    total_macros = 0
    total_macro_area = 0.0
    for variant in variants:
        count = instances[variant]
        if count == 0:
            sys.exit(f"{variant} is not instantiated in sf_top")
        yosys_cells, _, macros, macro_area = read_stat(out / variant / "stat.txt")
        cells, area = read_counts(out / variant / "counts.txt")
        unit_timing = out / variant / "timing"
        wns = last_number(unit_timing / "wns.rpt")
        tns = last_number(unit_timing / "tns.rpt")
        failing = len(failing_endpoints(unit_timing / "failing.rpt"))
        print(
            f"{variant:<11} {count:>4} {yosys_cells:>9} {cells:>9} {area - macro_area:>10.0f} {macros:>6}"
            f" {wns:>8.1f} {tns:>12.1f} {failing:>8}"
        )
        total_cells += count * cells
        total_logic += count * (area - macro_area)
        total_macros += count * macros
        total_macro_area += count * macro_area
    glue_cells, glue_area, _, _ = read_stat(out / "sf_top" / "stat.txt")
    glue_cells -= sum(instances.values())
    total_cells += glue_cells
    total_logic += glue_area
    print(f"{'sf_top glue':<11} {1:>4} {glue_cells:>9} {glue_cells:>9} {glue_area:>10.0f} {0:>6}")
    print(
        f"{'block':<11} {'':>4} {'':>9} {total_cells:>9} {total_logic:>10.0f} {total_macros:>6}"
        f"  ({total_macro_area:.0f} um2 of macros)"
    )
    print()

    # Whole block
    endpoints = failing_endpoints(timing / "failing.rpt")
    print("Whole block in OpenSTA, port budgets on sf_top only")
    if models:
        print(f"  through timing models: {', '.join(models)}")
    wns = last_number(timing / "wns.rpt")
    tns = last_number(timing / "tns.rpt")
    print(f"  WNS {wns:.1f} ps, TNS {tns:.1f} ps")
    print(f"  failing endpoints: {len(endpoints)}")
    if models:
        failing = len(endpoints)
        for model in models:
            unit_timing = out / model / "timing"
            wns = min(wns, last_number(unit_timing / "wns.rpt"))
            tns += instances[model] * last_number(unit_timing / "tns.rpt")
            failing += instances[model] * len(failing_endpoints(unit_timing / "failing.rpt"))
        print("  with the register-to-register paths inside the models added from their own runs:")
        print(f"  WNS {wns:.1f} ps, TNS {tns:.1f} ps, failing endpoints {failing}")
    print()

    print("Failing endpoints of the block by the unit they end in (count, worst slack ps, TNS ps)")
    by_unit = {}
    for endpoint, slack in endpoints:
        unit = unit_of(endpoint)
        count, worst, total = by_unit.get(unit, (0, 0.0, 0.0))
        by_unit[unit] = (count + 1, min(worst, slack), total + slack)
    for unit, (count, worst, total) in sorted(by_unit.items(), key=lambda item: item[1][1]):
        print(f"  {unit:<12} {count:>7} {worst:>9.1f} {total:>13.1f}")
    print()

    checks = json.loads(need(timing / "paths.json"))["checks"]
    checks.sort(key=lambda check: check["slack"])
    print(f"Worst {WORST_ENDPOINTS} endpoints of the block (slack ps, start, end, units crossed)")
    for check in checks[:WORST_ENDPOINTS]:
        print(f"  {check['slack'] * 1e12:8.1f}  {check['startpoint']}  ->  {check['endpoint']}")
        print(f"            {' > '.join(crossing(check))}")
    print()

    for variant in PER_MODULE:
        if variant not in variants:
            continue
        totals, counts = module_cells(out / variant / "stat_modules.txt")
        print(f"Yosys cells of {variant} per submodule type, own cells without those of its submodules")
        print(f"  {'module':<24} {'inst':>5} {'cells':>9}")
        for module, cells in sorted(totals.items(), key=lambda item: -item[1]):
            print(f"  {module:<24} {counts[module]:>5} {cells:>9}")
        print()

    print("Time and peak memory of each step")
    print(f"  {'variant':<11} {'Yosys':>17}   {'OpenROAD repair':>17}   {'OpenSTA':>17}")
    for variant in variants:
        steps = [resources(out / variant / name) for name in ("resources.txt", "repair_resources.txt", "timing_resources.txt")]
        print(f"  {variant:<11} {steps[0]:>17}   {steps[1]:>17}   {steps[2]:>17}")
    print(f"  {'sf_top glue':<11} {resources(out / 'sf_top' / 'resources.txt'):>17}")
    print(f"  {'block':<11} {'':>17}   {'':>17}   {resources(timing / 'resources.txt'):>17}")


if __name__ == "__main__":
    main()
