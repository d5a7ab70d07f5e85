import argparse
import os
import subprocess
import sys
import time

SCRIPTS = ("arrival_time.py", "detection.py", "false_alarm.py", "capture.py", "impl_loss.py",
           "slips.py", "derivative_bias.py", "soft_bound.py")


def main():
    parser = argparse.ArgumentParser(description="run every model measurement")
    parser.add_argument("--full", action="store_true")
    args = parser.parse_args()
    here = os.path.dirname(os.path.abspath(__file__))
    passed = failed = 0
    for script in SCRIPTS:
        command = [sys.executable, os.path.join(here, script)]
        if args.full and script != "derivative_bias.py":
            command.append("--full")
        start = time.time()
        result = subprocess.run(command, cwd=here)
        print(f"-- {script}: exit {result.returncode}, {time.time() - start:.0f} s\n", flush=True)
        if result.returncode == 0:
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
