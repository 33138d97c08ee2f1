#!/usr/bin/env python3
"""Layout figures of a make pnr run: pnr_summary.py <build-dir> <unit>..."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
ENDPOINT_LINE = re.compile(r"^(\S+)(?: \(\S+\))?\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)")


def need(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise FileNotFoundError(f"{path} is missing")
    return path.read_text()


def failing(path):
    """Worst slack and total negative slack over the failing endpoints of one report."""
    negative = []
    for line in need(path).splitlines():
        match = ENDPOINT_LINE.match(line.strip())
        if match and (float(match.group(4)) < 0 or "VIOLATED" in line):
            negative.append(float(match.group(4)))
    return min(negative, default=0.0), sum(negative), len(negative)


def worst(path):
    """Slack, start and end point of the worst path in a JSON report."""
    text = need(path)
    try:
        checks = json.loads(text).get("checks", [])
    except json.JSONDecodeError:
        checks = []
    if not checks:
        return None
    check = min(checks, key=lambda check: float(check["slack"]))
    return float(check["slack"]) * 1e12, check["startpoint"], check["endpoint"]


def drc_count(path):
    if not path.is_file():
        return 0
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def unit_figures(base, unit):
    folder = base / unit
    logs = folder / "logs" / "asap7" / unit / "base"
    figures = {"unit": unit}
    counts = dict(line.split() for line in need(folder / "signoff" / "counts.txt").splitlines())
    figures["cells"] = int(counts["cells"])
    figures["macros"] = int(counts["macros"])
    figures["unrouted"] = int(counts["unrouted"])
    report = json.loads(need(logs / "6_report.json"))
    figures["area"] = report.get("finish__design__instance__area__stdcell", 0.0)
    figures["util"] = 100 * report.get("finish__design__instance__utilization", 0.0)
    figures["drc"] = drc_count(folder / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt")
    seconds, memory = need(folder / "resources.txt").split()[0::2]
    figures["minutes"] = float(seconds) / 60
    figures["memory"] = int(memory) / 1e6
    for corner in CORNERS:
        for delay in ("max", "min"):
            name = folder / "signoff" / f"{corner}_{delay}"
            wns, tns, count = failing(Path(f"{name}.failing.rpt"))
            path = worst(Path(f"{name}.json"))
            figures[f"{corner}_{delay}"] = (path[0] if path else wns, tns, count, path)
    return figures


def main():
    base = Path(sys.argv[1])
    rows = []
    status = 0
    for unit in sys.argv[2:]:
        try:
            rows.append(unit_figures(base, unit))
        except (FileNotFoundError, KeyError, ValueError) as error:
            print(f"{unit}: {error}")
            status = 1

    header = (
        f"{'Unit':<11} {'Cells':>7} {'Area um2':>9} {'Util %':>6} {'Open':>4} {'DRC':>4} "
        f"{'WC WNS':>8} {'WC TNS':>9} {'WC hold':>8} {'BC WNS':>8} {'BC TNS':>9} {'BC hold':>8} "
        f"{'Min':>5} {'GB':>5}"
    )
    print(header)
    for row in rows:
        line = f"{row['unit']:<11} {row['cells']:>7} {row['area']:>9.1f} {row['util']:>6.1f} "
        line += f"{row['unrouted']:>4} {row['drc']:>4} "
        for corner in CORNERS:
            setup = row[f"{corner}_max"]
            hold = row[f"{corner}_min"]
            line += f"{setup[0]:>8.1f} {setup[1]:>9.1f} {hold[0]:>8.1f} "
        line += f"{row['minutes']:>5.0f} {row['memory']:>5.1f}"
        print(line)

    # Worst paths and pass or fail against the sign-off rule
    for row in rows:
        clean = row["unrouted"] == 0 and row["drc"] == 0
        for corner in CORNERS:
            for delay, check in (("max", "setup"), ("min", "hold")):
                slack, tns, count, path = row[f"{corner}_{delay}"]
                if path:
                    print(f"{row['unit']} {corner} {check}: {path[0]:.1f} ps from {path[1]} to {path[2]}")
                if count:
                    clean = False
                    print(f"{row['unit']} {corner} {check}: {count} failing endpoints")
        print(f"{row['unit']}: {'pass' if clean else 'FAIL'}")
        if not clean:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
