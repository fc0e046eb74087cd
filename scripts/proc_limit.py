#!/usr/bin/env python3
"""Processor-time limit for a command and every process it starts."""

import argparse
import os
import signal
import subprocess
import sys
import time

TICKS = os.sysconf("SC_CLK_TCK")


def session_seconds(session):
    # Sum the processor time of every live process in the session, with the time of
    # the children each one has already waited for
    total = 0
    for name in os.listdir("/proc"):
        if not name.isdigit():
            continue
        try:
            with open("/proc/%s/stat" % name) as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        if int(fields[3]) == session:
            total += sum(int(value) for value in fields[11:15])
    return total / TICKS


def run(command, cwd, output, cpu_limit, wall_limit, env=None):
    """Run a command in its own session; return (code, processor seconds, reason).

    The code is None when a limit stopped the run, and the reason then names the limit.
    The processor limit counts the time of the whole session, so a loaded machine
    lengthens the run but does not end it; the wall-clock limit is only a backstop.
    """
    process = subprocess.Popen(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT,
                               env=env, start_new_session=True)
    if cpu_limit is None and wall_limit is None:
        pid, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        return process.returncode, usage.ru_utime + usage.ru_stime, None
    start = time.monotonic()
    used = 0.0
    reason = None
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, max(used, usage.ru_utime + usage.ru_stime), None
        used = max(used, session_seconds(process.pid))
        if cpu_limit is not None and used > cpu_limit:
            reason = "processor-time limit of %d s" % cpu_limit
        elif wall_limit is not None and time.monotonic() - start > wall_limit:
            reason = "wall-clock limit of %d s" % wall_limit
        if reason:
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            pid, status, usage = os.wait4(process.pid, 0)
            process.returncode = -9
            return None, max(used, usage.ru_utime + usage.ru_stime), reason
        time.sleep(1.0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cpu", type=int, required=True, help="processor seconds of the whole run")
    parser.add_argument("--wall", type=int, required=True, help="wall-clock seconds, a backstop")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("no command")
    code, seconds, reason = run(command, None, None, args.cpu, args.wall)
    if code is None:
        print("proc_limit: stopped after %.0f processor seconds by the %s: %s" %
              (seconds, reason, " ".join(command)), flush=True)
        return 124
    print("proc_limit: %.0f processor seconds: %s" % (seconds, " ".join(command)), flush=True)
    return code


if __name__ == "__main__":
    sys.exit(main())
