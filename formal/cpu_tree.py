#!/usr/bin/env python3
"""Runs a command and writes the user and system CPU seconds of every process it started.

cpu_tree.py <output file> <command> [args...]

The wrapper is the subreaper of the command's processes, so a process that its parent never
reaped (a solver stopped by the CPU limit after its parent ended) is reaped here and its CPU
time counted. Processes still running when the command ends are stopped and counted too. The
output is one line, "<user> <system>", as GNU time -f "%U %S" writes it; the exit status is the
command's.
"""
import ctypes
import os
import signal
import subprocess
import sys

PR_SET_CHILD_SUBREAPER = 36


def stop_children():
    me = str(os.getpid())
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if fields[1] == me:
            try:
                os.kill(int(entry), signal.SIGKILL)
            except ProcessLookupError:
                pass


def main():
    if len(sys.argv) < 3:
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 2
    libc = ctypes.CDLL(None, use_errno=True)
    if libc.prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0) != 0:
        print("cpu_tree.py: cannot become the subreaper", file=sys.stderr)
        return 2
    child = subprocess.Popen(sys.argv[2:], start_new_session=True)
    user = system = 0.0
    code = None
    while True:
        try:
            pid, status, usage = os.wait4(-1, 0)
        except ChildProcessError:
            break
        except InterruptedError:
            continue
        user += usage.ru_utime
        system += usage.ru_stime
        if pid == child.pid:
            code = os.waitstatus_to_exitcode(status)
        if code is not None:
            # Whatever the command left running has been handed to this process: stop it, and
            # its own children come here in turn
            stop_children()
    with open(sys.argv[1], "w") as handle:
        handle.write(f"{user:.2f} {system:.2f}\n")
    if code is None:
        return 2
    return code if code >= 0 else 128 - code


if __name__ == "__main__":
    sys.exit(main())
