#!/usr/bin/env python3
"""Lowers the vertical blanking of each blanking case line by line and reports
the least number of lines at which the input neither overflows nor falls
behind."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys


def case_value(text, key):
    found = re.search(rf"^{key}:\s*(\S+)", text, re.M)
    if not found:
        sys.exit(f"case has no {key}")
    return found.group(1)


def run(harness, scenes, logs, name, text, vblank, timeout):
    body = re.sub(r"^vblank:.*$", f"vblank: {vblank}", text, flags=re.M)
    # overflow is the measurement here, so the stream is not compared
    body += "compare: 0\nallow_overflow: 1\n"
    path = os.path.join(logs, f"{name}_v{vblank}.case")
    with open(path, "w") as file:
        file.write(body)
    try:
        result = subprocess.run([harness, "--case", path, "--scenes", scenes],
                                capture_output=True, text=True, timeout=timeout)
        log, status = result.stdout, result.returncode
    except subprocess.TimeoutExpired:
        log, status = "", -1
    with open(path[:-5] + ".log", "w") as file:
        file.write(log)
    overflow = re.search(r"^  event 2 count (\d+)$", log, re.M)
    backlog = re.search(r"frame 1 (-?\d+), last (-?\d+), highest (-?\d+)", log)
    if overflow is None or backlog is None or status < 0:
        return None
    behind = "fell behind the input" in log
    # without the comparison the drain does not wait for the output, so late
    # beats are expected; any other error stops the measurement
    errors = [line for line in log.splitlines() if line.startswith("ERROR")
              and "fell behind the input" not in line
              and "output beats after the last frame" not in line]
    other = bool(errors) or not log.rstrip().endswith(("PASS", "FAIL"))
    return {
        "overflow": int(overflow.group(1)),
        "growth": int(backlog.group(3)) - int(backlog.group(1)),
        "level": int(overflow.group(1)) == 0 and not behind,
        "other": other,
    }


def entry(case, depth):
    name = os.path.splitext(os.path.basename(case))[0]
    with open(case) as file:
        text = file.read()
    table = int(case_value(text, "vblank"))
    return name, text, table, list(range(table, max(table - depth, 0) - 1, -1))


def main():
    args = argparse.ArgumentParser(description=__doc__)
    args.add_argument("--harness", required=True)
    args.add_argument("--scenes", required=True)
    args.add_argument("--logs", required=True)
    args.add_argument("--timeout", type=int, default=1200)
    args.add_argument("--jobs", type=int, default=int(os.environ.get("CASE_JOBS", "4")))
    args.add_argument("--depth", type=int, default=6,
                      help="lines below the table value tried at most")
    args.add_argument("cases", nargs="+")
    opts = args.parse_args()
    os.makedirs(opts.logs, exist_ok=True)
    entries = [entry(case, opts.depth) for case in opts.cases]
    # every run is independent, so all of them share the pool, longest first
    runs = [(name, text, vblank) for name, text, _, values in entries for vblank in values]
    runs.sort(key=lambda item: -int(case_value(item[1], "width")))
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        done = pool.map(lambda item: run(opts.harness, opts.scenes, opts.logs, *item,
                                         opts.timeout), runs)
        results = {(name, vblank): result for (name, _, vblank), result in zip(runs, done)}
    status = 0
    for name, _, table, values in entries:
        level = None
        broken = False
        for vblank in values:
            result = results[(name, vblank)]
            if result is None:
                print(f"{name}: vblank {vblank}: no overflow count or backlog in the log")
                broken = True
                break
            print(f"{name}: vblank {vblank}: overflow {result['overflow']},"
                  f" backlog growth {result['growth']}"
                  f"{'' if result['level'] else ', falls behind'}"
                  f"{', other failure (see log)' if result['other'] else ''}")
            if result["other"]:
                broken = True
                break
            if not result["level"]:
                break
            level = vblank
        if level is None or broken:
            print(f"{name}: table {table} lines, not level at the table value or not measured")
            status = 1
        elif level == values[-1] and values[-1] > 0:
            print(f"{name}: table {table} lines, level down to {level} lines, the lowest tried")
        else:
            print(f"{name}: table {table} lines, measured minimum {level} lines")
    return status


if __name__ == "__main__":
    sys.exit(main())
