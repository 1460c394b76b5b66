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
    if overflow is None or backlog is None:
        return None
    behind = "fell behind the input" in log
    other = status != 0 and not behind and int(overflow.group(1)) == 0
    return {
        "overflow": int(overflow.group(1)),
        "growth": int(backlog.group(3)) - int(backlog.group(1)),
        "level": int(overflow.group(1)) == 0 and not behind,
        "other": other,
    }


def sweep(opts, case):
    name = os.path.splitext(os.path.basename(case))[0]
    with open(case) as file:
        text = file.read()
    table = int(case_value(text, "vblank"))
    rows = []
    for vblank in range(table, -1, -1):
        result = run(opts.harness, opts.scenes, opts.logs, name, text, vblank, opts.timeout)
        rows.append((vblank, result))
        if result is None or not result["level"] or result["other"]:
            break
    return name, table, rows


def main():
    args = argparse.ArgumentParser(description=__doc__)
    args.add_argument("--harness", required=True)
    args.add_argument("--scenes", required=True)
    args.add_argument("--logs", required=True)
    args.add_argument("--timeout", type=int, default=1200)
    args.add_argument("--jobs", type=int, default=int(os.environ.get("CASE_JOBS", "4")))
    args.add_argument("cases", nargs="+")
    opts = args.parse_args()
    os.makedirs(opts.logs, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        results = list(pool.map(lambda case: sweep(opts, case), opts.cases))
    status = 0
    for name, table, rows in results:
        for vblank, result in rows:
            if result is None:
                print(f"{name}: vblank {vblank}: no overflow count or backlog in the log")
                status = 1
                continue
            print(f"{name}: vblank {vblank}: overflow {result['overflow']},"
                  f" backlog growth {result['growth']}"
                  f"{'' if result['level'] else ', falls behind'}"
                  f"{', other failure (see log)' if result['other'] else ''}")
        level = [vblank for vblank, result in rows
                 if result is not None and result["level"] and not result["other"]]
        if not level or level[0] != table:
            print(f"{name}: the table value of {table} lines is not enough")
            status = 1
        elif rows[-1][1] is not None and rows[-1][1]["other"]:
            print(f"{name}: measurement stopped by a failure other than overflow")
            status = 1
        else:
            print(f"{name}: table {table} lines, measured minimum {min(level)} lines")
    return status


if __name__ == "__main__":
    sys.exit(main())
