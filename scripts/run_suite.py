#!/usr/bin/env python3
"""Runs the unit benches and the top-level tests and sums up their results."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

# name, kind, command (build folder appended), time limit in seconds, longest first
SUITES = [
    ("top", "top", ["bash", "dv/run_tests.sh"], 7200),
    ("sched_unit", "units", ["bash", "dv/unit/sched/run.sh"], 1800),
    ("ecc_unit", "units", ["bash", "dv/unit/ecc/run.sh"], 1800),
    ("regs_unit", "units", ["bash", "dv/unit/regs/run.sh"], 1200),
    ("issue_unit", "units", ["bash", "dv/unit/issue/run.sh"], 1200),
    ("dimm_unit", "units", ["bash", "dv/unit/dimm/run.sh"], 1200),
    ("host_unit", "units", ["bash", "dv/unit/host/run.sh"], 1200),
    ("rebuild_unit", "units", ["bash", "dv/unit/rebuild/run.sh"], 600),
    ("refresh_unit", "units", ["bash", "dv/unit/refresh/run.sh"], 600),
]

# Build jobs per bench. The scheduler bench passes JOBS to Verilator, which then also groups its
# C++ into that many files. Eight groups let a mutant copy take most of its objects from ccache.
BENCH_JOBS = {"sched_unit": 8}

RESULT = re.compile(r"^(PASS|FAIL)\s*:?\s+(\S+)")
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed")
# A top-level result line: name, seed, seconds and the failure text
TOP_RESULT = re.compile(r"^(PASS|FAIL) (\S+) seed (\d+) \(\d+ s\)(?:: (.*))?$")
# A listed failure: "top/<test> seed <n>: <failure text>" or "<bench>/<run>: <failure text>"
KNOWN_LINE = re.compile(r"^(\S+?/\S+?)(?: seed (\d+))?: (.+)$")


def known_issues(path=ROOT / "dv" / "tests" / "known_issues.txt"):
    """Listed test failures, keyed by (suite/test, seed or None), each with its failure text.

    Coverage misses in the same file are read by run_coverage.py and skipped here. A line that
    names a test but does not parse fails the suite, so a waiver never widens by a typo.
    """
    known, bad = {}, []
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#") or line.startswith("coverage/"):
                continue
            match = KNOWN_LINE.match(line)
            if not match:
                bad.append(line)
                continue
            known[(match.group(1), match.group(2))] = match.group(3).strip()
    return known, bad


def failure_key(suite, line):
    """(suite/test, seed, failure text) of a FAIL line, or None for any other line."""
    match = TOP_RESULT.match(line)
    if match:
        if match.group(1) != "FAIL":
            return None
        return f"{suite}/{match.group(2)}", match.group(3), (match.group(4) or "").strip()
    match = RESULT.match(line)
    if not match or match.group(1) != "FAIL":
        return None
    rest = line[match.end():].strip().lstrip(":").strip()
    return f"{suite}/{match.group(2)}", None, rest


def waived(known, key):
    """A failure is waived only by the entry of its own test and seed with its own text."""
    test, seed, text = key
    listed = known.get((test, seed))
    if listed is None:
        return None
    if text == listed or text == "TEST FAILED: " + listed:
        return listed
    return None


def self_check():
    """Checks the waiver matching against fixed cases, so a looser match fails CI."""
    known = {("top/test_row_hammer", "6"): "OwedWithinLimit of group 1 rank 0"}
    cases = [
        ("FAIL test_row_hammer seed 6 (90 s): TEST FAILED: OwedWithinLimit of group 1 rank 0", True),
        ("FAIL test_row_hammer seed 13 (812 s): TEST FAILED: DIMM activation count passed RAA.MMT",
         False),
        ("FAIL test_row_hammer seed 6 (90 s): TEST FAILED: DIMM activation count passed RAA.MMT",
         False),
        ("FAIL test_row_hammer seed 6 (1200 s): wall-clock time-out after 1200 s", False),
        ("FAIL test_row_hammer_alert seed 6 (90 s): TEST FAILED: OwedWithinLimit of group 1 rank 0",
         False),
        ("PASS test_row_hammer seed 6 (90 s)", False),
    ]
    wrong = 0
    for line, expected in cases:
        key = failure_key("top", line)
        got = key is not None and waived(known, key) is not None
        if got != expected:
            wrong += 1
            print(f"waiver check: {'waived' if got else 'not waived'} but expected "
                  f"{'waived' if expected else 'not waived'}: {line}")
    _, bad = known_issues()
    for line in bad:
        print(f"waiver check: line of known_issues.txt does not parse: {line}")
    print(f"waiver check: {len(cases) - wrong} of {len(cases)} cases as expected, "
          f"{len(bad)} lines of the list that do not parse")
    return 1 if wrong or bad else 0


def run(suite, build, jobs, scale, nice):
    name, kind, command, limit = suite
    limit *= scale
    folder = build / name
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "suite.log"
    # The top-level model is the longest build, and its runs fill every core once it is built.
    # Verilator writes source paths into the C++, so SF_ROOT is given relative to the root, as
    # for the mutant copies, whose builds then take the unchanged objects from ccache.
    env = dict(os.environ, JOBS=str(BENCH_JOBS.get(name, 2)), SF_BUILD_JOBS="2", SF_ROOT=".")
    if name == "top":
        env.update(SF_BUILD_JOBS=str(jobs), SF_TEST_JOBS=str(jobs))
    elif nice:
        command = ["nice", "-n", "10"] + command
    start = time.time()
    # A suite runs in its own process group, so a time-out stops its builds and runs too
    with open(log, "w") as out:
        proc = subprocess.Popen(command + [str(folder)], cwd=ROOT, stdout=out, env=env,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = "timeout"
    return name, code, log, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", choices=["units"] + [s[0] for s in SUITES])
    parser.add_argument("--time-scale", type=float, default=1.0, help="factor on every time limit")
    parser.add_argument("--self-check", action="store_true",
                        help="check the known-issue matching and the list's lines, run nothing")
    args = parser.parse_args()
    if args.self_check:
        return self_check()
    build = pathlib.Path(args.build)
    suites = [s for s in SUITES if args.only in (None, s[0], s[1])]
    known, bad = known_issues()
    if bad:
        for line in bad:
            print(f"known_issues.txt: line does not parse: {line}")
        return 1

    # The top-level suite is the longest path, so it starts at once and the unit benches share
    # the rest of the pool at a lower priority. A bench runs its runs one at a time, so there are
    # as many bench workers as cores.
    passed, failed, known_failed = 0, [], []
    top = any(s[1] == "top" for s in suites)
    workers = top + max(1, min(len(suites) - top, args.jobs))
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        for name, code, log, seconds in pool.map(lambda s: run(s, build, args.jobs, args.time_scale, top), suites):
            text = log.read_text(errors="replace").splitlines()
            summary = [SUMMARY.match(line) for line in text]
            summary = [m for m in summary if m]
            print(f"== {name}: exit {code}, {seconds:.0f} s, log {log.relative_to(build)}")
            for line in text:
                if not RESULT.match(line):
                    continue
                key = failure_key(name, line)
                if key is None:
                    passed += 1
                    continue
                test = key[0] + (f" seed {key[1]}" if key[1] else "")
                if waived(known, key):
                    known_failed.append(test)
                    print(f"   known issue: {test} ({key[2]})")
                else:
                    failed.append(test)
                    print(f"   FAIL {test}: {key[2]}")
            # A suite that stopped without its summary, or whose exit disagrees with its lines, fails
            suite_failed = [t for t in failed if t.startswith(name + "/")]
            if not summary or code == "timeout":
                failed.append(f"{name}/(no summary or time-out)")
                print(f"   FAIL {name}: no summary line or time-out")
            elif code != 0 and not suite_failed and not any(t.startswith(name + "/") for t in known_failed):
                failed.append(f"{name}/(exit {code})")
                print(f"   FAIL {name}: exit {code}")

    if known_failed:
        print(f"{len(known_failed)} failing tests are listed known issues: " + ", ".join(known_failed))
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
