#!/usr/bin/env python3
"""Runs top-level cases through the harness and sums up the results."""

import argparse
import concurrent.futures
import os
import shlex
import signal
import subprocess
import sys
import threading

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
import jobslots  # noqa: E402


# the harness's exit status when a check failed and the run ended normally
CHECK_FAILED = 1
SUMMARY = "FAILED CHECKS:"


def known_failing(path):
    """Case name to the one check that it is expected to fail and the reason."""
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as file:
        for line in file:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"{path}: {fields[0]} needs a check name and a reason")
            known[fields[0]] = (fields[1], fields[2])
    return known


def failed_checks(text):
    """The check names of the harness's summary line, or None when the run printed none."""
    for line in reversed(text.splitlines()):
        if line.startswith(SUMMARY):
            names = line[len(SUMMARY):].split()
            return set() if names == ["none"] else set(names)
    return None


def known_verdict(check, status, checks, output_status):
    """Why a listed case is not a known failure, or an empty string when it is."""
    if output_status:
        return "output_check failed"
    if status == -1:
        return "ended after the wall-clock time-out"
    if status != CHECK_FAILED:
        return f"exit status {status}, crash or abort"
    if checks is None:
        return "no summary of failed checks, assertion stop, crash or abort"
    if checks != {check}:
        return f"failed {' '.join(sorted(checks)) or 'none'}"
    return ""


def case_costs(path):
    """Seconds of simulation per case from an earlier run, used to start the longest first."""
    costs = {}
    if path and os.path.exists(path):
        with open(path) as file:
            for line in file:
                fields = line.split("#", 1)[0].split()
                if len(fields) == 2:
                    costs[fields[0]] = float(fields[1])
    return costs


def run_timed(command, log, timeout):
    """Runs command with its output in log and returns its status and CPU seconds."""
    with open(log, "w") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    seconds = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        with open(log, "a") as out:
            out.write(f"\nwall-clock time-out after {timeout} s\n")
        return -1, seconds
    return process.returncode, seconds


def output_checks(case):
    with open(case) as file:
        return any(line.split("#", 1)[0].partition(":")[0].strip() == "output_check"
                   for line in file)


def main():
    args = argparse.ArgumentParser(description=__doc__)
    args.add_argument("--harness", required=True)
    args.add_argument("--scenes", required=True)
    args.add_argument("--logs", required=True)
    args.add_argument("--known", default="")
    args.add_argument("--timeout", type=int, default=600)
    args.add_argument("--checker", default=os.path.join(os.path.dirname(__file__), "output_checks.py"),
                      help="runs a case's output_check lines on its video and mask dumps")
    args.add_argument("--jobs", type=int, default=int(os.environ.get("CASE_JOBS", "4")),
                      help="cases run at once without a jobserver of make (CASE_JOBS, 4 by default)")
    args.add_argument("--costs", default=os.path.join(os.path.dirname(__file__), "case_costs.txt"),
                      help="seconds per case of an earlier run, longest started first")
    args.add_argument("--coverage", action="store_true",
                      help="write coverage data beside each log")
    args.add_argument("--mask-dump", action="store_true",
                      help="write the raw and written masks beside each log")
    args.add_argument("--video", choices=["denoise", "input"],
                      help="expected video of model frames, the case's own choice by default")
    args.add_argument("--harness-args", default="",
                      help="further options of the harness, e.g. '--plant-expected 2'")
    args.add_argument("cases", nargs="+")
    opts = args.parse_args()
    known = known_failing(opts.known) if opts.known else {}
    os.makedirs(opts.logs, exist_ok=True)
    passed, failed, expected = [], [], []

    def run(case):
        name = os.path.splitext(os.path.basename(case))[0]
        log = os.path.join(opts.logs, name + ".log")
        command = [opts.harness, "--case", case, "--scenes", opts.scenes]
        if opts.coverage:
            command += ["--coverage", os.path.join(opts.logs, name + ".dat")]
        if opts.video:
            command += ["--video", opts.video]
        if opts.mask_dump:
            command += ["--mask-dump", os.path.join(opts.logs, name + ".mask")]
        command += shlex.split(opts.harness_args)
        checked = output_checks(case)
        video = os.path.join(opts.logs, name + ".video")
        mask = os.path.join(opts.logs, name + ".mask")
        if checked and not opts.mask_dump:
            command += ["--mask-dump", mask]
        if checked:
            command += ["--video-dump", video]
        for path in (video, mask):
            if os.path.exists(path):
                os.remove(path)
        status, seconds = run_timed(command, log, opts.timeout)
        with open(log) as file:
            checks = failed_checks(file.read())

        # a known failure must also pass its output checks
        output_status = 0
        if checked and (status == 0 or (name in known and checks == {known[name][0]})):
            with open(log, "a") as out:
                result = subprocess.run([sys.executable, opts.checker, "--case", case,
                                         "--scenes", opts.scenes, "--video", video,
                                         "--mask", mask],
                                        stdout=out, stderr=subprocess.STDOUT)
            output_status = result.returncode
        if status == 0:
            status = output_status
        with open(log) as file:
            text = file.read()
        return name, log, status, text, seconds, checks, output_status

    # cases share the job slots of make, longest first, and their results are
    # printed in the order given
    slots = jobslots.JobSlots(opts.jobs)
    costs = case_costs(opts.costs)
    order = sorted(opts.cases, key=lambda case: -costs.get(
        os.path.splitext(os.path.basename(case))[0], float("inf")))
    with concurrent.futures.ThreadPoolExecutor(max_workers=slots.width) as pool:
        futures = {case: pool.submit(slots.run, run, case) for case in order}
        results = [futures[case].result() for case in opts.cases]
    with open(os.path.join(opts.logs, "seconds.txt"), "w") as file:
        for name, _, _, _, seconds, _, _ in results:
            file.write(f"{name} {seconds:.1f}\n")
    for name, log, status, text, _, checks, output_status in results:
        ok = status == 0 and text.rstrip().endswith("PASS")
        verdict = ""
        if not ok and name in known:
            verdict = known_verdict(known[name][0], status, checks, output_status)
        if ok:
            passed.append(name)
            note = " (listed as failing, now passes)" if name in known else ""
            print(f"PASS {name}{note}")
        elif name in known and not verdict:
            expected.append(name)
            print(f"KNOWN {name} [{known[name][0]}]: {known[name][1]}")
        elif name in known:
            failed.append(name)
            print(f"FAIL {name} ({verdict}, listed as failing {known[name][0]} alone, see {log})")
        else:
            failed.append(name)
            timeout = " after the wall-clock time-out" if status == -1 else ""
            print(f"FAIL {name}{timeout} (see {log})")
        for line in text.splitlines():
            if line.startswith("  ") or line.startswith("ERROR"):
                print("    " + line.strip())
    if expected:
        print(f"{len(expected)} known failing, excluded: {' '.join(expected)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
