#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the unit benches and the top-level suite."""
import argparse
import collections
import os
import pathlib
import re
import shutil
import stat
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET = 90.0

# Files left out of the figures, each with its reason
EXCLUDED = {
    "rtl/datapath/sf_ecc_tables_pkg.sv": "generated constant table, no logic",
}

# The unit benches call verilator themselves. A wrapper placed first on PATH adds the coverage
# options, with dv/coverage.vlt keeping the points to the RTL, and swaps each built binary for a
# script that gives every run its own data file, because a run otherwise writes coverage.dat in
# its working folder and the next run overwrites it.
COVERAGE_VLT = ROOT / "dv" / "coverage.vlt"
WRAPPER = r"""#!/usr/bin/env bash
args=("$@")
folder=obj_dir
output=
top=
for ((i = 0; i < ${#args[@]}; i++)); do
  case "${args[i]}" in
    -Mdir | --Mdir) folder=${args[i + 1]} ;;
    -o) output=${args[i + 1]} ;;
    --top-module) top=${args[i + 1]} ;;
    --lint-only) exec "REAL" "$@" ;;
  esac
done
"REAL" --coverage-line --coverage-user "CONFIG_VLT" "$@" || exit
binary="$folder/${output:-V$top}"
case "$output" in /*) binary=$output ;; esac
# A build that was up to date left the previous wrapper in place
[ "$(head -c 2 "$binary")" = "#!" ] || mv "$binary" "$binary.real"
printf '#!/bin/sh\nexec "%s.real" "$@" +verilator+coverage+file+DATA/%s.$$.dat\n' \
  "$(cd "$(dirname "$binary")" && pwd)/$(basename "$binary")" "$(basename "$binary")" > "$binary"
chmod +x "$binary"
"""


def wrapper_text(real, data):
    """The wrapper for the verilator at real, writing the runs' coverage data into data."""
    return (WRAPPER.replace("REAL", real).replace("DATA", str(data))
            .replace("CONFIG_VLT", str(COVERAGE_VLT)))


def parse(path):
    """Yields (fields, count) for every point of a Verilator coverage file."""
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if match:
            parts = [p.split("\x02", 1) for p in match.group(1).split("\x01") if p]
            yield {p[0]: p[1] for p in parts if len(p) == 2}, int(match.group(2))


def unit_of(name):
    parts = pathlib.PurePath(name).parts
    if parts[1] == "datapath":
        return pathlib.PurePath(parts[2]).stem.split("_")[1]
    return parts[1] if len(parts) > 2 else "top"


def report(merged):
    # Points of several instances of one module are one point, covered if any instance covered it
    points = collections.defaultdict(int)
    for fields, count in parse(merged):
        name = fields.get("f", "")
        if name.startswith(str(ROOT) + "/"):
            name = name[len(str(ROOT)) + 1:]
        name = re.sub(r"^.*?/(rtl/)", r"\1", name)
        if not name.startswith("rtl/") or name in EXCLUDED:
            continue
        kind = fields.get("page", "").split("/")[0]
        points[(kind, name, fields.get("l"), fields.get("n"), fields.get("o"), fields.get("S"))] += count

    # A source line counts once, hit when any line or branch point spanning it was hit
    lines = collections.defaultdict(int)
    table = collections.defaultdict(lambda: collections.Counter())
    missed_covers = []
    for (kind, name, line, _, comment, spans), count in points.items():
        unit = unit_of(name)
        if kind == "v_user":
            if count == 0:
                missed_covers.append(f"{name}:{line} {comment}")
        else:
            for span in (spans or line or "0").split(","):
                first, _, last = span.partition("-")
                for number in range(int(first), int(last or first) + 1):
                    lines[(unit, name, number)] = max(lines[(unit, name, number)], count)
        if kind in ("v_branch", "v_user"):
            table[unit][kind + "_all"] += 1
            table[unit][kind + "_hit"] += count > 0
    for (unit, _, _), count in lines.items():
        table[unit]["v_line_all"] += 1
        table[unit]["v_line_hit"] += count > 0

    def share(counter, kind):
        total = counter[kind + "_all"]
        return (100.0 * counter[kind + "_hit"] / total) if total else 100.0

    print(f"{'unit':<10} {'lines':>14} {'branches':>14} {'cover points':>14}")
    total = collections.Counter()
    for unit in sorted(table):
        counter = table[unit]
        total.update(counter)
        print(f"{unit:<10} " + " ".join(
            f"{counter[k + '_hit']:>6}/{counter[k + '_all']:<5} {share(counter, k):5.1f}%"
            for k in ("v_line", "v_branch", "v_user")))
    print(f"{'all':<10} " + " ".join(
        f"{total[k + '_hit']:>6}/{total[k + '_all']:<5} {share(total, k):5.1f}%"
        for k in ("v_line", "v_branch", "v_user")))
    for name, reason in EXCLUDED.items():
        print(f"excluded: {name} ({reason})")

    # A file that no run reached has no points at all, so it would drop out of the figures.
    # Only files with always blocks are checked, because Verilator gives continuous assignments,
    # instances and package functions no points of their own.
    reached = {name for (_, name, _) in lines}
    unreached = [str(path.relative_to(ROOT)) for path in sorted((ROOT / "rtl").rglob("*.sv"))
                 if str(path.relative_to(ROOT)) not in reached | set(EXCLUDED)
                 and re.search(r"\balways(_ff|_comb|_latch)?\b", path.read_text())]
    for name in unreached:
        print(f"no coverage point reached: {name}")
    for point in sorted(missed_covers):
        print(f"cover point never hit: {point}")

    # Misses listed as known issues (coverage/lines, coverage/branches, coverage/<file>.<point>)
    # are reported and do not fail
    known = known_issues()
    short = [k for k in ("v_line", "v_branch") if share(total, k) < TARGET]
    names = {"v_line": "lines", "v_branch": "branches"}
    misses = [f"coverage/{names[k]}" for k in short]
    misses += [f"coverage/{pathlib.PurePath(point.split(':')[0]).stem}.{point.split()[-1]}"
               for point in missed_covers]
    misses += [f"coverage/{pathlib.PurePath(name).stem}" for name in unreached]
    for miss in misses:
        if miss in known:
            print(f"known issue: {miss} ({known[miss]})")
    unknown = [miss for miss in misses if miss not in known]
    if misses:
        print(f"coverage below target: {len(short)} figures under {TARGET:.0f}%, "
              f"{len(missed_covers)} cover points never hit, {len(unreached)} files not reached, "
              f"{len(unknown)} of the misses not listed")
    return 1 if unknown else 0


def known_issues():
    known = {}
    path = ROOT / "dv" / "tests" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            name, _, reason = line.strip().partition(" ")
            if name.startswith("coverage/"):
                known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", help="units, top or one suite of run_suite.py")
    parser.add_argument("--report-only", action="store_true")
    parser.add_argument("--no-report", action="store_true",
                        help="run the benches and tests only, exit with their result")
    # Instrumented builds and runs are slower than plain ones
    parser.add_argument("--time-scale", type=float, default=2.0, help="factor on the suites' time limits")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    merged = build / "coverage.dat"

    # A partial run replaces only its own part of the data
    data = build / "data" / (args.only or "")

    if not args.report_only:
        real = shutil.which("verilator")
        if not real or not shutil.which("verilator_coverage"):
            print("verilator or verilator_coverage is missing", file=sys.stderr)
            return 1
        shutil.rmtree(data, ignore_errors=True)
        data.mkdir(parents=True)
        only = ["--time-scale", str(args.time_scale)] + (["--only", args.only] if args.only else [])
        wrapper = build / "bin" / (args.only or "all") / "verilator"
        wrapper.parent.mkdir(parents=True, exist_ok=True)
        wrapper.write_text(wrapper_text(real, data))
        wrapper.chmod(wrapper.stat().st_mode | stat.S_IXUSR | stat.S_IXGRP | stat.S_IXOTH)

        # Coverage builds share no objects with the plain ones
        env = dict(os.environ, PATH=f"{wrapper.parent}:{os.environ['PATH']}",
                   CCACHE_DIR=str(build / "ccache"))
        start = time.time()
        suite = subprocess.run([sys.executable, str(ROOT / "scripts" / "run_suite.py"),
                                "--build", str(build), "--jobs", str(args.jobs)] + only, env=env, cwd=ROOT)
        print(f"benches and tests: exit {suite.returncode}, {time.time() - start:.0f} s")
        if args.no_report:
            return suite.returncode

    files = sorted((build / "data").rglob("*.dat"))
    if not files:
        print("no coverage data was written", file=sys.stderr)
        return 1
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(build / "coverage.info"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    print(f"{len(files)} runs merged into {merged.relative_to(build.parent)}")
    return report(merged)


if __name__ == "__main__":
    sys.exit(main())
