"""Runs sby in a session of its own, so that a time-out also stops its solvers."""

import os
import signal
import subprocess


def stop_session(leader):
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(os.path.join("/proc", entry, "stat")) as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[3]) == leader:
            try:
                os.kill(int(entry), signal.SIGKILL)
            except OSError:
                pass


def run_sby(sby_file, folder, timeout, log):
    """Runs sby on the file in the folder with its output in log. Returns the exit code, or None
    after a time-out."""
    # sby starts every engine in a process group of its own, so on a time-out we stop the whole
    # session that sby leads, or its solvers would run on
    with open(log, "w") as handle:
        with subprocess.Popen(["sby", "-f", sby_file], cwd=folder, stdout=handle,
                              stderr=subprocess.STDOUT, start_new_session=True) as proof:
            try:
                return proof.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                stop_session(proof.pid)
                proof.wait()
                return None
