"""A command run with its log, a wall-clock limit and the processor time of everything it started."""
import os
import signal
import subprocess
import threading
import time


def run_timed(command, log, timeout, environment=None, cwd=None):
    """Exit code (None on time-out), wall seconds and processor seconds of the command and its children."""
    start = time.time()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        expired = threading.Event()

        def expire():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire) if timeout else None
        if timer:
            timer.start()
        # the usage covers every process below the command that was waited for
        _, status, usage = os.wait4(process.pid, 0)
        if timer:
            timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), time.time() - start, cpu
