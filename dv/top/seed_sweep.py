#!/usr/bin/env python3
"""Runs top-level cases over a range of random start seeds."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

from run_cases import known_failing


def seed_list(text):
    seeds = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        seeds.extend(range(int(low), int(high or low) + 1))
    return seeds


# the case with its own seed line replaced, since a seed in the case wins over
# the command line
def write_case(case, seed, folder):
    with open(case) as file:
        lines = [line for line in file if not re.match(r"\s*seed\s*:", line)]
    lines.append(f"seed: {seed}\n")
    path = os.path.join(folder, os.path.basename(case))
    with open(path, "w") as file:
        file.writelines(lines)
    return path


def run_one(opts, case, seed):
    name = os.path.splitext(os.path.basename(case))[0]
    folder = os.path.join(opts.logs, f"seed{seed}")
    os.makedirs(folder, exist_ok=True)
    path = write_case(case, seed, folder)
    log = os.path.join(folder, name + ".log")
    command = [opts.harness, "--case", path, "--scenes", opts.scenes]
    try:
        with open(log, "w") as out:
            status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=opts.timeout).returncode
    except subprocess.TimeoutExpired:
        status = -1
    with open(log) as file:
        text = file.read()
    ok = status == 0 and text.rstrip().endswith("PASS")
    first = ""
    if not ok:
        # the harness's own error lines first, then any line that mentions an error
        lines = [line.strip() for line in text.splitlines()[1:]]
        errors = [line for line in lines if line.startswith(("ERROR", "FAIL"))]
        errors += [line for line in lines if "error" in line.lower() or "FAIL" in line]
        first = errors[0] if errors else f"exit status {status}, no error line"
        if status == -1:
            first = f"timeout after {opts.timeout} s"
    return name, seed, ok, first, log


def main():
    args = argparse.ArgumentParser(description=__doc__)
    args.add_argument("--harness", required=True)
    args.add_argument("--scenes", required=True)
    args.add_argument("--logs", required=True)
    args.add_argument("--known", default="")
    args.add_argument("--seeds", default="1-24", help="e.g. 1-24 or 1,5,9-12")
    args.add_argument("--jobs", type=int, default=4)
    args.add_argument("--timeout", type=int, default=900)
    args.add_argument("cases", nargs="+")
    opts = args.parse_args()
    known = known_failing(opts.known) if opts.known else {}
    seeds = seed_list(opts.seeds)

    jobs = [(case, seed) for seed in seeds for case in opts.cases]
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = [pool.submit(run_one, opts, case, seed) for case, seed in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, seed, ok, first, log = future.result()
            results.append((name, seed, ok, first, log))
            if not ok:
                print(f"FAIL {name} seed {seed}: {first}", flush=True)

    results.sort()
    failed = [item for item in results if not item[2]]
    unexpected = [item for item in failed if item[0] not in known]
    print(f"\n{len(opts.cases)} cases, seeds {opts.seeds}: {len(results)} runs, "
          f"{len(results) - len(failed)} passed, {len(failed)} failed")
    by_seed = {}
    for name, seed, _, first, _ in failed:
        by_seed.setdefault(seed, []).append((name, first))
    for seed in sorted(by_seed):
        print(f"seed {seed}: {len(by_seed[seed])} failing")
        for name, first in by_seed[seed]:
            note = " (known failing)" if name in known else ""
            print(f"    {name}{note}: {first}")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
