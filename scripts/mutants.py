#!/usr/bin/env python3
"""Draws one-line RTL faults (deliberate test bugs) and runs each on a copy of the RTL against its test."""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

from run_coverage import wrapper_text
from run_suite import BENCH_JOBS, failure_key, known_issues, waived

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
PROOFS = ROOT / "dv" / "mutants" / "equivalence"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fixed operator list: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
]

# Share of the 30 faults per unit (control, data), roughly by size and risk, 15 of each in all
QUOTA = {
    "host": (2, 2),
    "csr": (2, 1),
    "sched": (3, 2),
    "issue": (1, 2),
    "align": (1, 1),
    "ecc": (2, 2),
    "raim": (1, 2),
    "ras": (2, 1),
    "rebuild": (1, 2),
}

# Unit, RTL path prefix, bench that must catch its faults
UNITS = {
    "host": ("rtl/host", "host_unit"),
    "csr": ("rtl/csr", "regs_unit"),
    "sched": ("rtl/sched", "sched_unit"),
    "issue": ("rtl/issue", "issue_unit"),
    "align": ("rtl/datapath/sf_align", "issue_unit"),
    "ecc": ("rtl/datapath/sf_ecc", "ecc_unit"),
    "raim": ("rtl/datapath/sf_raim", "ecc_unit"),
    "ras": ("rtl/ras", "regs_unit"),
    "rebuild": ("rtl/rebuild", "regs_unit"),
}

BENCHES = {
    "host_unit": "dv/unit/host/run.sh",
    "regs_unit": "dv/unit/regs/run.sh",
    "sched_unit": "dv/unit/sched/run.sh",
    "issue_unit": "dv/unit/issue/run.sh",
    "ecc_unit": "dv/unit/ecc/run.sh",
    "rebuild_unit": "dv/unit/rebuild/run.sh",
}

CONTROL = re.compile(r"\b(if|case|valid|ready|state|stop|ack|req|en|busy|idle|full|empty|grant|gnt|pick|retire)\b|_valid|_ready|_state|_en\b|_q\s*<=")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|localparam|parameter|typedef|logic|genvar|for\b|\)|\()")


def candidates(unit):
    prefix, _ = UNITS[unit]
    files = sorted(p for p in ROOT.glob(prefix + "*") if p.is_file() and p.suffix == ".sv")
    files += sorted(p for p in (ROOT / prefix).glob("*.sv")) if (ROOT / prefix).is_dir() else []
    lines = []
    # Generated constant tables are not hand-written logic
    files = [p for p in files if "tables" not in p.name]
    for path in files:
        depth = 0
        for number, text in enumerate(path.read_text().splitlines(), 1):
            # Assertion macros may span lines: skip until their parentheses close
            if depth > 0 or "`SF_" in text:
                depth += text.count("(") - text.count(")")
                depth = max(depth, 0)
                continue
            if SKIP.match(text) or not text.strip():
                continue
            if any(re.search(pattern, text.split("//")[0]) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(text) else "data"
                lines.append((str(path.relative_to(ROOT)), number, text, kind))
    return lines


def locate(row, lines):
    """Line number of the row's line in lines (text without line ends), or None when it is gone.
    Edits above the line move it, and a unique identical line is the same line."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    matches = [i + 1 for i, text in enumerate(lines) if text == row["old"]]
    return matches[0] if len(matches) == 1 else None


def mutate(text, index):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS[index:] + OPERATORS[:index]:
        if re.search(pattern, code):
            new = re.sub(pattern, replacement, code, count=1)
            return new + (("//" + comment) if comment else "")
    return None


def lint_copy(copy):
    env = dict(os.environ, SF_ROOT=str(copy))
    proc = subprocess.run(["slang", "-q", "-f", str(copy / "rtl" / "sf_top.f"), "--top", "sf_top"],
                          env=env, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    return proc.returncode == 0


def draw(args):
    rows = []
    if TABLE.exists():
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))

    # No row ever leaves the table. A row whose line was rewritten stops the draw, and its fault is
    # moved by hand onto the line that now does the same job.
    next_id = 1 + max([int(r["id"]) for r in rows] or [0])
    lost = []
    for row in rows:
        path = ROOT / row["file"]
        if locate(row, path.read_text().splitlines() if path.exists() else []) is None:
            lost.append(row["id"])
    if lost:
        print(f"rows {' '.join(lost)} no longer find their line: move each fault onto the line that now "
              "does its job before drawing", file=sys.stderr)
        return 1

    # A row's line may have moved since its draw, so its text marks it as taken too
    taken = {(r["file"], r["line"]) for r in rows} | {(r["file"], r["old"]) for r in rows}
    pool = []
    for unit in UNITS:
        pool += [(unit,) + c for c in candidates(unit)
                 if (c[0], str(c[1])) not in taken and (c[0], c[2]) not in taken]
    listing = ROOT / "build" / "mutants" / "pool.txt"
    listing.parent.mkdir(parents=True, exist_ok=True)
    listing.write_text("".join(f"{i}\n" for i in range(len(pool))))
    seed = ROOT / "build" / "mutants" / "seed"
    seed.write_bytes(bytes(range(256)) * 64)
    order = subprocess.run(["shuf", "--random-source", str(seed), str(listing)],
                           capture_output=True, text=True, check=True).stdout.split()
    want = {unit: {"control": control, "data": data} for unit, (control, data) in QUOTA.items()}
    scratch = ROOT / "build" / "mutants" / "draw"

    # Every candidate fails lint if the tree itself does not pass it
    shutil.rmtree(scratch, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", scratch / "rtl")
    if not lint_copy(scratch):
        print("the unmodified RTL fails slang, so nothing can be drawn", file=sys.stderr)
        return 1
    for row in rows:
        if row["unit"] in want and want[row["unit"]][row["kind"]] > 0:
            want[row["unit"]][row["kind"]] -= 1
    for index in map(int, order):
        unit, path, number, text, kind = pool[index]
        if want[unit][kind] == 0:
            continue
        new = mutate(text, index % len(OPERATORS))
        if new is None or new == text:
            continue
        shutil.rmtree(scratch, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", scratch / "rtl")
        target = scratch / path
        content = target.read_text().splitlines(keepends=True)
        content[number - 1] = new + "\n"
        target.write_text("".join(content))
        if not lint_copy(scratch):
            continue
        rows.append({"id": str(next_id), "unit": unit, "kind": kind, "file": path, "line": str(number),
                     "old": text, "new": new, "test": UNITS[unit][1]})
        next_id += 1
        want[unit][kind] -= 1
        if not any(v for counts in want.values() for v in counts.values()):
            break
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


# Benches by build cost, so the longest start first
COST = ["top", "sched_unit", "ecc_unit", "regs_unit", "issue_unit", "host_unit", "rebuild_unit"]

# Lines that mean the test never ran, so its failure is no kill
NO_RESULT = ("Exiting due to", "No such file", "FAIL build", "make: ***", "no such run",
             "wall-clock time-out")


def run_test(copy, test, build):
    """Runs one named run of a unit bench ("sched_unit:closed_1rank"), a whole bench for a row
    not yet given its run ("sched_unit"), or one top-level test ("top:test_smoke") on the copy."""
    bench, _, name = test.partition(":")
    if bench not in BENCHES and not (bench == "top" and name):
        return "no result", f"test {test!r} names no bench\n"
    # Verilator writes source paths into the C++, so the bench is built with a relative SF_ROOT
    # from the copy's root. Every copy of a bench then writes the same C++ and takes its
    # unchanged objects from ccache.
    env = dict(os.environ, SF_ROOT=".", SF_MUTANT="1", JOBS=str(BENCH_JOBS.get(bench, 2)),
               SF_BUILD_JOBS="2", SF_TEST_JOBS="1", CCACHE_BASEDIR=str(copy),
               ECC_VECTORS=str(copy.parent / "ecc_vectors"))
    if bench == "top":
        command = ["bash", str(copy / "dv" / "run_tests.sh"), str(build), name]
    else:
        if name:
            env["RUN_ONLY"] = name
        command = ["bash", str(copy / BENCHES[bench]), str(build)]
    # The test runs in its own process group, so a time-out stops its build and runs too
    proc = subprocess.Popen(command, cwd=copy, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log = proc.communicate(timeout=3600)[0]
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        return "timeout", proc.communicate()[0]
    if proc.returncode == 0:
        return "survived", log
    # Only a bench that ran and failed counts; a build or set-up error is no kill
    summary = re.search(r"^(\d+) passed, (\d+) failed", log, re.M)
    if any(mark in log for mark in NO_RESULT):
        return "no result", log
    if summary and int(summary.group(2)) == 0:
        return "no result", log
    # A run that already fails without the fault, as a listed known issue with its own test, seed
    # and failure text, kills nothing; any other failure line is a kill
    known, _ = known_issues()
    failures = [key for key in (failure_key(bench, line) for line in log.splitlines()) if key]
    if failures and all(waived(known, key) for key in failures):
        return "survived", log
    return "killed", log


def run(args):
    waivers = {}
    waiver_file = ROOT / "dv" / "mutants" / "waivers.txt"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                waivers[key] = reason
    # Rows not yet killed that wait for a new test, listed like failing tests so CI still runs them.
    # A row with a proof file is never excused by this list, so a proof that stops passing fails.
    known = {}
    known_file = ROOT / "dv" / "mutants" / "known_survivors.txt"
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    if not coverage_builds(build):
        print("verilator is missing", file=sys.stderr)
        return 1
    shutil.rmtree(build / "ecc_vectors", ignore_errors=True)
    start = time.time()
    killed, equivalent, waived_count, known_count, bad = 0, 0, 0, 0, []
    # The whole table runs unless rows are picked by hand
    chosen = [row for row in rows if row["id"] in args.ids.split(",")] if args.ids else rows
    results = run_rows(chosen, build, args.jobs, args.keep)
    for row in chosen:
        outcome, seconds = results[row["id"]]
        number = int(row["line"])
        status = outcome
        if outcome == "killed":
            killed += 1
        elif outcome == "line gone":
            bad.append(row["id"])
        elif outcome == "equivalent":
            equivalent += 1
            status += " (proved by eqy)"
        elif outcome == "survived" and row["id"] in waivers:
            waived_count += 1
            status += f" (waived: {waivers[row['id']]})"
        elif outcome == "survived" and row["id"] in known and not (PROOFS / f"{row['id']}.eqy").exists():
            known_count += 1
            status += f" (known issue: {known[row['id']]})"
        else:
            bad.append(row["id"])
        print(f"mutant {row['id']:>2} {row['unit']:<8} {row['kind']:<7} {status:<9} {row['file']}:{number} "
              f"by {row['test']} ({seconds:.0f} s)")
    print(f"{len(chosen)} of {len(rows)} rows run: {killed} killed, {equivalent} proved equivalent, "
          f"{waived_count} waived, {known_count} known survivors, {len(bad)} not killed: "
          f"{' '.join(bad) if bad else 'none'}, {time.time() - start:.0f} s")
    return 1 if bad else 0


def coverage_builds(build):
    """Builds the copies with the coverage options of the test stage, so that they generate the
    same C++ as the unit benches' own builds and take it from ccache. Their data is thrown away."""
    real = shutil.which("verilator")
    if not real:
        return False
    data = build / "coverage"
    shutil.rmtree(data, ignore_errors=True)
    data.mkdir(parents=True)
    wrapper = build / "bin" / "verilator"
    wrapper.parent.mkdir(parents=True, exist_ok=True)
    wrapper.write_text(wrapper_text(real, data))
    wrapper.chmod(0o755)
    os.environ["PATH"] = f"{wrapper.parent}:{os.environ['PATH']}"
    return True


def run_rows(rows, build, jobs, keep):
    """Runs the rows, jobs at a time. The first row of each bench fills ccache for the others,
    so the other rows of a bench start only once it has finished."""
    first, rest = {}, {}
    for row in sorted(rows, key=lambda row: COST.index(row["test"].partition(":")[0])
                      if row["test"].partition(":")[0] in COST else len(COST)):
        bench = row["test"].partition(":")[0]
        if bench in first:
            rest[bench].append(row)
        else:
            first[bench], rest[bench] = row, []
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, jobs)) as pool:
        running = {pool.submit(one, row, build, keep): (bench, row) for bench, row in first.items()}
        while running:
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                bench, row = running.pop(future)
                results[row["id"]] = future.result()
                if row is first[bench]:
                    for other in rest[bench]:
                        running[pool.submit(one, other, build, keep)] = (bench, other)
    return results


def make_copy(row, copy, parts=("rtl", "dv", "scripts", "sw")):
    """Copies the tree and applies the row's fault; False when its line is gone."""
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for part in parts:
        shutil.copytree(ROOT / part, copy / part)
    target = copy / row["file"]
    content = target.read_text().splitlines(keepends=True)
    number = locate(row, [text.rstrip("\n") for text in content])
    if number is None:
        return False
    content[number - 1] = row["new"] + "\n"
    target.write_text("".join(content))
    return True


def one(row, build, keep):
    start = time.time()
    copy = build / f"m{row['id']}"
    if not make_copy(row, copy):
        return "line gone", 0
    outcome, log = run_test(copy, row["test"], copy / "build")
    (build / f"m{row['id']}.log").write_text(log)
    # A survivor with an equivalence proof counts once the proof passes on this copy
    if outcome == "survived" and (PROOFS / f"{row['id']}.eqy").exists():
        if prove_copy(row, copy, build) == "proved":
            outcome = "equivalent"
    if not keep:
        shutil.rmtree(copy, ignore_errors=True)
    return outcome, time.time() - start


def prove_copy(row, copy, build, jobs=2):
    """Runs the row's eqy proof of the faulty copy against the tree; returns proved or failed."""
    text = (PROOFS / f"{row['id']}.eqy").read_text()
    config = build / f"m{row['id']}.eqy"
    config.write_text(text.replace("@GOLD@", str(ROOT)).replace("@GATE@", str(copy)))
    work = build / f"m{row['id']}_eqy"
    shutil.rmtree(work, ignore_errors=True)
    proc = subprocess.Popen(["eqy", "-f", "-j", str(jobs), "-d", str(work), str(config)], cwd=build,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True, env=dict(os.environ, TMPDIR="/tmp"))
    try:
        log = proc.communicate(timeout=3600)[0]
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        log = proc.communicate()[0] + "\ntime-out\n"
    (build / f"m{row['id']}.eqy.log").write_text(log)
    return "proved" if proc.returncode == 0 and "DONE (PASS" in log else "failed"


def prove(args):
    """Runs the equivalence proofs alone, each on its own faulty copy of the RTL."""
    with open(TABLE) as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}
    ids = args.ids.split(",") if args.ids else sorted((p.stem for p in PROOFS.glob("*.eqy")), key=int)
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    failed = []
    for key in ids:
        start = time.time()
        row = rows.get(key)
        copy = build / f"m{key}"
        if row is None or not (PROOFS / f"{key}.eqy").exists() or not make_copy(row, copy, ("rtl",)):
            outcome = "no row, proof or line"
        else:
            outcome = prove_copy(row, copy, build, args.jobs)
        if outcome != "proved":
            failed.append(key)
        print(f"mutant {key:>2} {outcome} by eqy ({time.time() - start:.0f} s)")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    r = sub.add_parser("run")
    r.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    r.add_argument("--jobs", type=int, default=2)
    r.add_argument("--keep", action="store_true")
    r.add_argument("--ids", help="comma-separated rows to run, all if none")
    p = sub.add_parser("prove")
    p.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    p.add_argument("--jobs", type=int, default=2)
    p.add_argument("--ids", help="comma-separated rows to prove, all with a proof if none")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main() or 0)
