#!/usr/bin/env python3
"""Prints the CPU seconds of a make ci run per target, per top-level case and per planted fault.

Every figure comes from the run that just ended: the recipe lines that the shell wrapper logged,
the seconds files of the case runner and of the fault runner. A figure that the run did not
write is printed as missing.
"""

import argparse
import os
import re
import sys

MISSING = "missing"


def clock(text):
    """Seconds of a time printed by the shell's times, such as 1m2.500000s."""
    match = re.fullmatch(r"(\d+)m([\d.]+)s", text)
    if not match:
        raise ValueError(text)
    return 60 * int(match.group(1)) + float(match.group(2))


def recipe_seconds(path):
    seconds, failed, bad = {}, set(), 0
    if not os.path.exists(path):
        return seconds, failed, bad
    with open(path) as file:
        for line in file:
            fields = line.split()
            try:
                target, user, system, status = fields
                value = clock(user) + clock(system)
            except ValueError:
                bad += 1
                continue
            seconds[target] = seconds.get(target, 0.0) + value
            if status != "0":
                failed.add(target)
    return seconds, failed, bad


def database(path):
    """Prerequisites of every target and the targets that have a recipe, from make -p."""
    prerequisites, recipes = {}, set()
    if not os.path.exists(path):
        return prerequisites, recipes
    in_files = False
    target = None
    with open(path, errors="replace") as file:
        for line in file:
            if line.startswith("# Files"):
                in_files = True
                continue
            if line.startswith("# files hash-table stats"):
                in_files = False
                continue
            if not in_files:
                continue
            if line.startswith("\t"):
                if target:
                    recipes.add(target)
                continue
            if not line.strip() or line.startswith("#"):
                if not line.strip():
                    target = None
                continue
            match = re.match(r"^([^\s:=#][^:=]*?)::?(?!=)\s*(.*)$", line.rstrip("\n"))
            if not match or re.match(r"^\S+\s*:\s*\S+\s*:?=", line):
                target = None
                continue
            target = match.group(1).strip()
            words = match.group(2).replace("|", " ").split()
            prerequisites.setdefault(target, []).extend(words)
    return prerequisites, recipes


def reachable(goal, prerequisites):
    seen, stack = set(), [goal]
    while stack:
        name = stack.pop()
        if name in seen:
            continue
        seen.add(name)
        stack.extend(prerequisites.get(name, []))
    return seen


def cell(value):
    return MISSING if value is None else f"{value:.1f}"


def table(title, header, rows, total=None):
    print()
    print(title)
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    widths[0] = max(widths[0], len("total"))
    for row in [header] + rows:
        print("  " + "  ".join(str(value).ljust(widths[i]) if i == 0 else str(value).rjust(widths[i])
                               for i, value in enumerate(row)))
    if total is not None:
        print("  " + "  ".join(str(value).ljust(widths[i]) if i == 0 else str(value).rjust(widths[i])
                               for i, value in enumerate(total)))


def sort_key(value):
    return -1.0 if value is None else value


def short(name, build):
    return name[len(build) + 1:] if build and name.startswith(build + "/") else name


def target_tables(opts):
    seconds, failed, bad = recipe_seconds(opts.recipes)
    prerequisites, recipes = database(opts.database)
    owner = {}
    goals = []
    for goal in opts.goals:
        names = reachable(goal, prerequisites) if prerequisites else set()
        goals.append((goal, names))
        for name in names:
            owner.setdefault(name, goal)

    rows = []
    for goal, names in goals:
        expected = sorted(name for name in names if name in recipes and owner[name] == goal)
        shared = sorted(name for name in names if name in recipes and owner[name] != goal)
        measured = [seconds[name] for name in expected if name in seconds]
        absent = [name for name in expected if name not in seconds]
        value = sum(measured) if measured and not absent and prerequisites else None
        note = ""
        if not prerequisites:
            note = "no make database"
        elif absent:
            note = f"{len(absent)} of {len(expected)} recipes not run"
        elif shared:
            note = "without " + ", ".join(sorted({owner[name] for name in shared})) + "'s share"
        if goal in failed or any(name in failed for name in expected):
            note = (note + "; " if note else "") + "failed"
        rows.append((goal, value, note))
    rows.sort(key=lambda row: -sort_key(row[1]))
    measured_total = sum(seconds.values())
    total = ("total of every recipe", f"{measured_total:.1f}", "")
    table("CPU seconds per make ci target, each recipe counted under the first target that needs it",
          ("target", "CPU s", ""), [(goal, cell(value), note) for goal, value, note in rows], total)

    detail = [(short(name, opts.build), owner.get(name, "other"), seconds.get(name))
              for name in set(seconds) | {name for name in owner if name in recipes}]
    detail.sort(key=lambda row: (-sort_key(row[2]), row[0]))
    table("CPU seconds per recipe",
          ("recipe", "under", "CPU s"),
          [(name, goal, cell(value)) for name, goal, value in detail],
          ("total", "", f"{measured_total:.1f}"))
    if bad:
        print(f"  {bad} unreadable lines in {opts.recipes}")
    return measured_total


def case_table(opts):
    runs = []
    for name, folder, cases in opts.cases:
        path = os.path.join(folder, "seconds.txt")
        figures = {}
        if os.path.exists(path):
            with open(path) as file:
                for line in file:
                    fields = line.split()
                    if len(fields) == 2:
                        figures[fields[0]] = float(fields[1])
        names = [os.path.splitext(os.path.basename(case))[0] for case in cases.split()]
        runs.append((name, names, figures))
    cases = sorted({case for _, names, _ in runs for case in names})
    rows = []
    for case in cases:
        values = []
        for _, names, figures in runs:
            values.append(figures.get(case) if case in names else "")
        known = [value for value in values if value != ""]
        total = None if any(value is None for value in known) else sum(known)
        rows.append((case, values, total))
    rows.sort(key=lambda row: (-sort_key(row[2]), row[0]))
    sums = []
    for index, (_, names, figures) in enumerate(runs):
        values = [row[1][index] for row in rows if row[1][index] != ""]
        sums.append(None if any(value is None for value in values) else sum(values))
    overall = None if any(value is None for value in sums) else sum(sums)
    table("CPU seconds per top-level case run",
          ("case",) + tuple(name for name, _, _ in runs) + ("all",),
          [(case,) + tuple("" if value == "" else cell(value) for value in values) + (cell(total),)
           for case, values, total in rows],
          ("total",) + tuple(cell(value) for value in sums) + (cell(overall),))


def mutant_table(opts):
    figures, notes = {}, {}
    if os.path.exists(opts.mutants):
        with open(opts.mutants) as file:
            for line in file:
                fields = line.rstrip("\n").split(" ", 2)
                if len(fields) < 2:
                    continue
                figures[fields[0]] = None if fields[1] == "-" else float(fields[1])
                notes[fields[0]] = fields[2] if len(fields) > 2 else ""
    rows = []
    with open(opts.mutant_table) as file:
        for line in file:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            ident, unit, test = fields[0], fields[1], fields[8]
            if ident in figures:
                rows.append((ident, unit, test, figures[ident], notes[ident]))
            else:
                rows.append((ident, unit, test, None, ""))
    for name in sorted(figures):
        if name.startswith("baseline:"):
            test = name.split(":", 1)[1]
            rows.append(("baseline", "", test, figures[name], notes[name]))
    rows.sort(key=lambda row: (-sort_key(row[3]) if row[4] != "not simulated" else 1.0, row[0]))
    measured = [row[3] for row in rows if row[3] is not None]
    absent = [row for row in rows if row[3] is None and row[4] != "not simulated"]
    total = f"{sum(measured):.1f}" + (f" ({len(absent)} missing)" if absent else "")
    table("CPU seconds per planted-fault row, its make run in a copy of the tree",
          ("row", "unit", "test", "CPU s", ""),
          [(ident, unit, test, "" if note == "not simulated" else cell(value),
            note) for ident, unit, test, value, note in rows],
          ("total", "", "", total, ""))


def main():
    args = argparse.ArgumentParser(description=__doc__)
    args.add_argument("--recipes", required=True, help="the shell wrapper's log")
    args.add_argument("--database", required=True, help="make -p of the run's goals")
    args.add_argument("--build", default="", help="build folder, left off the names")
    args.add_argument("--goals", nargs="+", required=True)
    args.add_argument("--cases", nargs=3, action="append", default=[],
                      metavar=("RUN", "FOLDER", "CASES"),
                      help="a case runner's name, its log folder and its cases")
    args.add_argument("--mutants", required=True, help="the fault runner's seconds file")
    args.add_argument("--mutant-table", required=True)
    args.add_argument("--whole", help="user and system time of the whole run, as times prints them")
    opts = args.parse_args()
    print()
    print("CPU time of make ci")
    target_tables(opts)
    case_table(opts)
    mutant_table(opts)
    if opts.whole:
        user, system = opts.whole.split()
        print()
        print(f"whole run, make included: {clock(user) + clock(system):.1f} CPU seconds")
    return 0


if __name__ == "__main__":
    sys.exit(main())
