#!/usr/bin/env python3
"""Layout figures of a make pnr run: pnr_summary.py <build-dir> <unit>... [--gate <unit>...]"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Lines of a report_checks -format end report
ENDPOINT = re.compile(r"^(\S+)(?: \(\S+\))?\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)(?: \((VIOLATED|MET)\))?$")
HEADER = re.compile(
    r"^(Endpoint\s+Delay\s+Delay\s+Slack|Required\s+Actual|-+|No paths found\."
    r"|(min|max)_delay/(hold|setup) group \S+)$"
)
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
GATE = re.compile(r"^gate reset: (\d+) unknown control outputs$", re.MULTILINE)
CELLS = re.compile(r"^\s*(?:Number of cells:\s+(\d+)|(\d+)\s+\S+\s+cells)$", re.MULTILINE)
TESTS = re.compile(r"^(\d+) passed, (\d+) failed$", re.MULTILINE)
LATENCY = re.compile(r"^(-?[\d.]+)\s+(-?[\d.]+)\s+latency$")


class ReportError(Exception):
    pass


def need(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path} is missing or empty")
    return path.read_text()


def failing(path):
    """Slack of every failing endpoint in one report. Every line must parse."""
    negative = []
    for number, line in enumerate(need(path).splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        match = ENDPOINT.match(text)
        if match:
            slack = float(match.group(4))
            if slack < 0 or match.group(5) == "VIOLATED":
                negative.append(slack)
        elif not HEADER.match(text):
            raise ReportError(f"{path}:{number}: unparsed line: {text}")
    return min(negative, default=0.0), sum(negative), len(negative)


def worst(path):
    """Slack in ps, start and end point of the worst path in a JSON report."""
    try:
        checks = json.loads(need(path))["checks"]
        check = min(checks, key=lambda check: float(check["slack"]))
        return float(check["slack"]) * 1e12, check["startpoint"], check["endpoint"]
    except (json.JSONDecodeError, KeyError, TypeError, ValueError) as error:
        raise ReportError(f"{path}: no worst path ({error})") from error


def drc_count(log):
    """Violations left by the detailed router, from the last iteration in its log."""
    counts = VIOLATIONS.findall(need(log))
    if not counts:
        raise ReportError(f"{log}: no violation count")
    return int(counts[-1])


def gate_unknowns(path):
    """Unknown control outputs after reset in the gate-level check."""
    found = GATE.findall(need(path))
    if len(found) != 1:
        raise ReportError(f"{path}: no result line")
    return int(found[0])


def resources(path):
    """Minutes and peak GB from the last line of /usr/bin/time, which follows any exit status."""
    try:
        seconds, _, memory, _ = need(path).splitlines()[-1].split()
        return float(seconds) / 60, int(memory) / 1e6
    except ValueError as error:
        raise ReportError(f"{path}: no time and memory ({error})") from error


STEP_TIME = re.compile(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$", re.MULTILINE)


def flow_resources(logs):
    """Minutes and peak GB of the flow, summed and taken over its step logs, so a rerun that
    finds every step done leaves them unchanged."""
    minutes, memory, steps = 0.0, 0.0, 0
    for log in sorted(logs.glob("[1-6]_*.log")):
        found = STEP_TIME.findall(log.read_text(errors="replace"))
        if not found:
            raise ReportError(f"{log}: no elapsed time")
        elapsed, peak = found[-1]
        seconds = 0.0
        for part in elapsed.split(":"):
            seconds = seconds * 60 + float(part)
        minutes += seconds / 60
        memory = max(memory, int(peak) / 1e6)
        steps += 1
    if not steps:
        raise ReportError(f"{logs}: no step logs")
    return minutes, memory


def smoke_result(folder):
    """test_smoke with the routed netlist in the block: passed or not, minutes and peak GB."""
    results = TESTS.findall(need(folder / "smoke.log"))
    if not results:
        raise ReportError(f"{folder / 'smoke.log'}: no test count")
    passed = int(results[-1][0]) > 0 and int(results[-1][1]) == 0
    return (passed,) + resources(folder / "smoke_resources.txt")


def latency(path):
    """Earliest and latest rising clock arrival at a leaf, in ps, from report_clock_latency."""
    for line in need(path).splitlines():
        match = LATENCY.match(line.strip())
        if match:
            return float(match.group(1)), float(match.group(2))
    raise ReportError(f"{path}: no clock latency line")


def unit_figures(base, unit, gate):
    folder = base / unit
    logs = folder / "logs" / "asap7" / unit / "base"
    figures = {"unit": unit}
    counts = {}
    for line in need(folder / "signoff" / "counts.txt").splitlines():
        name, value = line.split()
        counts[name] = int(value)
    figures["cells"] = counts["cells"]
    figures["macros"] = counts["macros"]
    figures["unrouted"] = counts["unrouted"]
    report = json.loads(need(logs / "6_report.json"))
    figures["area"] = float(report["finish__design__instance__area__stdcell"])
    figures["util"] = 100 * float(report["finish__design__instance__utilization"])
    figures["drc"] = drc_count(logs / "5_2_route.log")
    figures["minutes"], figures["memory"] = flow_resources(logs)
    for corner in CORNERS:
        for delay in ("max", "min"):
            name = folder / "signoff" / f"{corner}_{delay}"
            wns, tns, count = failing(Path(f"{name}.failing.rpt"))
            need(Path(f"{name}.worst.rpt"))
            path = worst(Path(f"{name}.json"))
            figures[f"{corner}_{delay}"] = (path[0], tns, count, path)
        figures[f"{corner}_latency"] = latency(folder / "signoff" / f"{corner}_latency.rpt")
    figures["gate"] = gate_unknowns(folder / "gate" / "gate_reset.log") if gate else None
    figures["smoke"] = smoke_result(folder) if gate else None
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--gate", nargs="*", default=[], help="units with a gate-level reset check")
    args = parser.parse_args()
    base = Path(args.build)
    rows = []
    status = 0
    for unit in args.units:
        try:
            rows.append(unit_figures(base, unit, unit in args.gate))
        except (ReportError, KeyError, ValueError) as error:
            print(f"{unit}: FAIL, {error}")
            status = 1

    header = (
        f"{'Piece':<16} {'Cells':>7} {'Macros':>6} {'Area um2':>9} {'Util %':>6} {'Open':>4} "
        f"{'DRC':>4} {'WC WNS':>8} {'WC TNS':>9} {'WC hold':>8} {'BC WNS':>8} {'BC TNS':>9} "
        f"{'BC hold':>8} {'WC clock':>11} {'BC clock':>11} {'Min':>5} {'GB':>5}"
    )
    print(header)
    for row in rows:
        line = f"{row['unit']:<16} {row['cells']:>7} {row['macros']:>6} {row['area']:>9.1f} "
        line += f"{row['util']:>6.1f} {row['unrouted']:>4} {row['drc']:>4} "
        for corner in CORNERS:
            setup = row[f"{corner}_max"]
            hold = row[f"{corner}_min"]
            line += f"{setup[0]:>8.1f} {setup[1]:>9.1f} {hold[0]:>8.1f} "
        for corner in CORNERS:
            early, late = row[f"{corner}_latency"]
            line += f"{f'{early:.0f}-{late:.0f}':>11} "
        line += f"{row['minutes']:>5.0f} {row['memory']:>5.1f}"
        print(line)

    # Worst paths and pass or fail against the sign-off rule
    for row in rows:
        clean = row["unrouted"] == 0 and row["drc"] == 0
        for corner in CORNERS:
            for delay, check in (("max", "setup"), ("min", "hold")):
                slack, tns, count, path = row[f"{corner}_{delay}"]
                print(f"{row['unit']} {corner} {check}: {path[0]:.1f} ps from {path[1]} to {path[2]}")
                if count or slack < 0:
                    clean = False
                    print(f"{row['unit']} {corner} {check}: {count} failing endpoints")
        if row["gate"] is None:
            print(f"{row['unit']} gate-level reset: not run")
            print(f"{row['unit']} test_smoke with the routed netlist: not run")
            clean = False
        else:
            print(f"{row['unit']} gate-level reset: {row['gate']} unknown control outputs")
            passed, minutes, memory = row["smoke"]
            print(f"{row['unit']} test_smoke with the routed netlist: {'passed' if passed else 'FAILED'}, "
                  f"build and run {minutes:.0f} min and {memory:.1f} GB")
            clean = clean and row["gate"] == 0 and passed
        print(f"{row['unit']}: {'pass' if clean else 'FAIL'}")
        if not clean:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
