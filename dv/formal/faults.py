#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
import jobslots  # noqa: E402


def read_faults(path):
    faults = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        # a fault that spans lines writes its line breaks as \n
        fields = [field.strip().replace("\\n", "\n") for field in line.split(" @@ ")]
        if len(fields) != 6:
            sys.exit(f"{path}:{number}: expected 6 fields, found {len(fields)}")
        faults.append(dict(zip(("name", "sby", "task", "rtl", "old", "new"), fields)))
    return faults


def plant(fault, root, work):
    source = root / fault["rtl"]
    text = source.read_text()
    if text.count(fault["old"]) != 1:
        raise RuntimeError(f"old text found {text.count(fault['old'])} times in {fault['rtl']}")
    work.mkdir(parents=True, exist_ok=True)
    copy = work / source.name
    copy.write_text(text.replace(fault["old"], fault["new"]))

    # the sby file names its sources from the repository root
    sby_text = (root / fault["sby"]).read_text()
    if sby_text.count(fault["rtl"] + "\n") != 1:
        raise RuntimeError(f"{fault['sby']} does not list {fault['rtl']}")
    sby_text = sby_text.replace(fault["rtl"] + "\n", str(copy.resolve()) + "\n")
    sby_copy = work / pathlib.Path(fault["sby"]).name
    sby_copy.write_text(sby_text)
    return sby_copy


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/formal/faults.txt")
    parser.add_argument("--build", default="build/formal/faults")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    build = root / args.build
    faults = read_faults(root / args.list)
    if args.names:
        faults = [fault for fault in faults if fault["name"] in args.names]
        if not faults:
            sys.exit("no fault matches")

    def check(fault):
        work = build / fault["name"]
        if work.exists():
            shutil.rmtree(work)
        try:
            sby_copy = plant(fault, root, work)
        except RuntimeError as error:
            return f"{fault['name']}: not planted, {error}", True
        run = subprocess.run(
            [args.sby, "-f", "-d", str(work / "run"), str(sby_copy), fault["task"]],
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
        )
        failed = [line for line in run.stdout.splitlines() if "failed assertion" in line]
        caught = "; ".join(line.split("summary:")[-1].strip() for line in failed)
        # sby returns 2 for a failed property, anything else is an error or a pass, except that an
        # induction proof whose step fails on an assertion returns 4, which is not a counterexample
        # from reset and is reported apart
        induction_failed = "returned FAIL for induction" in run.stdout
        if run.returncode == 2 and failed:
            return f"{fault['name']}: caught, {caught}", False
        if run.returncode == 4 and failed and induction_failed:
            return f"{fault['name']}: induction step fails, {caught}", False
        return f"{fault['name']}: NOT caught (sby exit {run.returncode})", True

    # the rows take job slots from the calling make, each row one solver
    slots = jobslots.JobSlots(args.jobs)
    missed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(slots.width, 1)) as pool:
        results = list(pool.map(lambda fault: slots.run(check, fault), faults))
    for fault, (line, miss) in zip(faults, results):
        print(line)
        if miss:
            missed.append(fault["name"])

    if missed:
        print("faults not caught: " + " ".join(missed))
        return 1
    print(f"all {len(faults)} faults made their task fail")
    return 0


if __name__ == "__main__":
    sys.exit(main())
