#!/usr/bin/env python3
"""Plants faults into a known failing case and requires the runner to report it as failing."""

import argparse
import os
import re
import subprocess
import sys

from run_cases import failed_checks, known_failing

# harness options of each plant, and the check that it must fail
PLANTS = [
    ("expected", ["--plant-expected", "2", "--stop-at-failure"], "video"),
    ("watchdog", ["--plant-watchdog", "20000", "--stop-at-failure"], "watchdog"),
]


def run_plant(opts, name, plant, options, check):
    """Returns an empty string when the runner failed the planted run, else what went wrong."""
    logs = os.path.join(opts.logs, plant)
    log = os.path.join(logs, name + ".log")
    if os.path.exists(log):
        os.remove(log)
    command = [sys.executable, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                            "run_cases.py"),
               "--harness", opts.harness, "--scenes", opts.scenes, "--logs", logs,
               "--known", opts.known, "--jobs", "1", "--timeout", str(opts.timeout),
               "--harness-args=" + " ".join(options), opts.case]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    lines = result.stdout.splitlines()
    verdicts = [line for line in lines if re.match(rf"(PASS|KNOWN|FAIL) {re.escape(name)}\b", line)]
    counts = [re.fullmatch(r"(\d+) passed, (\d+) failed", line) for line in lines]
    counts = [match for match in counts if match]
    for line in verdicts:
        print(f"  {plant}: {line}")

    if len(verdicts) != 1 or len(counts) != 1:
        return "no result of the case in the runner's output"
    if not verdicts[0].startswith(f"FAIL {name}"):
        return f"the runner reported {verdicts[0].split()[0]}"
    if result.returncode == 0:
        return "the runner exited 0"
    if counts[0].group(2) != "1":
        return f"the runner counted {counts[0].group(2)} failed"
    try:
        with open(log) as file:
            checks = failed_checks(file.read())
    except OSError:
        checks = None
    if checks is None:
        return f"{log} has no summary of failed checks"
    if check not in checks:
        return f"the plant did not fail {check}: failed {' '.join(sorted(checks)) or 'none'}"
    return ""


def main():
    args = argparse.ArgumentParser(description=__doc__)
    args.add_argument("--harness", required=True)
    args.add_argument("--scenes", required=True)
    args.add_argument("--logs", required=True)
    args.add_argument("--known", required=True)
    args.add_argument("--timeout", type=int, default=600)
    args.add_argument("case")
    opts = args.parse_args()
    name = os.path.splitext(os.path.basename(opts.case))[0]
    if name not in known_failing(opts.known):
        print(f"FAIL: {name} is not in {opts.known}")
        return 1

    failed = 0
    for plant, options, check in PLANTS:
        problem = run_plant(opts, name, plant, options, check)
        if problem:
            failed += 1
            print(f"FAIL plant {plant} in {name}: {problem}")
        else:
            print(f"PASS plant {plant} in {name}: reported failing, {check} among its failed checks")
    print(f"{len(PLANTS) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
