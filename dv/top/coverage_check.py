#!/usr/bin/env python3
"""Check the top-level coverage against the required figures.

Line and branch figures come from the lcov file that verilator_coverage
writes. A branch is a BRDA record, which it writes for every coverage point
of a line that holds more than one: the two arms of an if (an if without else
in a clocked block included), the two arms of a conditional operator, and the
blocks of one line. Records of the same line, block and arm from different
instances are merged, and a line or branch is covered when it was reached at
least once, as lcov counts them. The BRH total that verilator_coverage writes
counts a branch only from 10 hits on, so it is printed beside the figure but
not checked. Cover points come from the merged coverage data, where every
cover property of the cover module is a user point.
"""

import argparse
import fnmatch
import os
import re
import sys

REQUIRED_PERCENT = 90.0


class CoverageError(Exception):
    pass


def design_file(path, root):
    """Return the path relative to root if it is design RTL, else None."""
    relative = os.path.relpath(os.path.abspath(os.path.join(root, path)), root)
    if fnmatch.fnmatch(relative, "rtl/*.sv") and "/" not in relative[len("rtl/"):]:
        return relative
    return None


def read_info(path, root):
    """Line and branch counts of the design files, keyed by file and line."""
    lines = {}
    branches = {}
    summary = {"BRF": 0, "BRH": 0}
    current = None
    with open(path) as file:
        for number, text in enumerate(file, 1):
            text = text.strip()
            if not text or text.startswith("TN:"):
                continue
            where = f"{path}:{number}"
            if text.startswith("SF:"):
                if current is not None:
                    raise CoverageError(f"{where}: SF before end_of_record")
                current = design_file(text[3:], root) or ""
                if current:
                    lines.setdefault(current, {})
                    branches.setdefault(current, {})
                continue
            if current is None:
                raise CoverageError(f"{where}: record outside a file: {text}")
            if text == "end_of_record":
                current = None
                continue
            match = re.fullmatch(r"DA:(\d+),(\d+)(,.*)?", text)
            if match:
                if current:
                    line = int(match.group(1))
                    lines[current][line] = lines[current].get(line, 0) + int(match.group(2))
                continue
            match = re.fullmatch(r"BRDA:(\d+),([^,]+),([^,]+),(\d+|-)", text)
            if match:
                if current:
                    key = (int(match.group(1)), match.group(2), match.group(3))
                    count = 0 if match.group(4) == "-" else int(match.group(4))
                    branches[current][key] = branches[current].get(key, 0) + count
                continue
            match = re.fullmatch(r"(BRF|BRH):(\d+)", text)
            if match:
                if current:
                    summary[match.group(1)] += int(match.group(2))
                continue
            raise CoverageError(f"{where}: unexpected record: {text}")
    if current is not None:
        raise CoverageError(f"{path}: last file has no end_of_record")
    return lines, branches, summary


def read_exclusions(path):
    """Entries 'FILE:FIRST[-LAST] reason', one a line, '#' starts a comment."""
    entries = []
    with open(path) as file:
        for number, text in enumerate(file, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)", text)
            if not match:
                raise CoverageError(f"{path}:{number}: not FILE:LINE[-LINE] followed by a reason")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            if last < first:
                raise CoverageError(f"{path}:{number}: line range runs backwards")
            entries.append((match.group(1), first, last, match.group(4)))
    return entries


def read_points(path, source):
    """Counts of the cover module's user points, summed over instances."""
    counts = {}
    with open(path) as file:
        header = file.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise CoverageError(f"{path}: not a coverage data file")
        for number, text in enumerate(file, 2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise CoverageError(f"{path}:{number}: unexpected line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if fields.get("t") != "user":
                continue
            if os.path.basename(fields.get("f", "")) != os.path.basename(source):
                continue
            name = fields.get("o")
            if not name:
                raise CoverageError(f"{path}:{number}: cover point without a name")
            counts[name] = counts.get(name, 0) + int(match.group(2))
    return counts


def source_points(path):
    """Labels of the cover property statements in the cover module."""
    with open(path) as file:
        text = re.sub(r"//[^\n]*", "", file.read())
    names = re.findall(r"(\w+)\s*:\s*cover\s+property\b", text)
    if len(names) != len(re.findall(r"\bcover\s+property\b", text)):
        raise CoverageError(f"{path}: every cover property needs a label")
    return names


def percent(hit, total):
    return 100.0 * hit / total


def main():
    args = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    args.add_argument("--info", required=True, help="lcov file of the merged run")
    args.add_argument("--points", required=True, help="merged coverage data")
    args.add_argument("--cover-source", required=True, help="the cover module")
    args.add_argument("--exclude", required=True, help="exclusion list")
    args.add_argument("--logs", required=True, help="folder of the per-case data")
    args.add_argument("--known", required=True, help="cases known to fail")
    args.add_argument("--root", default=".", help="repository root")
    args.add_argument("cases", nargs="+", help="the case files of the run")
    opts = args.parse_args()
    root = os.path.abspath(opts.root)
    failures = []

    try:
        # every case of the run left its data, unless it is known to fail
        known = set()
        with open(opts.known) as file:
            for text in file:
                if text.strip() and not text.startswith("#"):
                    known.add(text.split()[0])
        missing = []
        for case in opts.cases:
            name = os.path.splitext(os.path.basename(case))[0]
            if not os.path.isfile(os.path.join(opts.logs, name + ".dat")):
                missing.append(name)
        for name in missing:
            if name in known:
                print(f"no data from {name}, a known failing case")
            else:
                failures.append(f"no coverage data from case {name}")
        print(f"{len(opts.cases) - len(missing)} of {len(opts.cases)} cases left coverage data")

        lines, branches, summary = read_info(opts.info, root)
        exclusions = read_exclusions(opts.exclude)
        names = source_points(opts.cover_source)
        points = read_points(opts.points, opts.cover_source)
    except (OSError, CoverageError) as error:
        print(f"FAIL: {error}")
        return 1

    if not lines:
        print(f"FAIL: no design file in {opts.info}")
        return 1

    # exclusions
    if exclusions:
        print("exclusions:")
    else:
        print("exclusions: none")
    excluded = set()
    for path, first, last, reason in exclusions:
        if path not in lines:
            failures.append(f"exclusion names {path}, which has no coverage data")
            continue
        found = [line for line in range(first, last + 1) if line in lines[path]]
        if not found:
            failures.append(f"exclusion {path}:{first}-{last} holds no coverage point")
        span = f"{first}" if first == last else f"{first}-{last}"
        print(f"  {path}:{span} ({len(found)} lines) {reason}")
        excluded.update((path, line) for line in range(first, last + 1))

    # line and branch figures, in total and by file
    total = {"lines": [0, 0], "branches": [0, 0]}
    below = []
    for path in sorted(lines):
        kept_lines = [count for line, count in lines[path].items()
                      if (path, line) not in excluded]
        kept_branches = [count for key, count in branches[path].items()
                         if (path, key[0]) not in excluded]
        figures = {}
        for kind, counts in (("lines", kept_lines), ("branches", kept_branches)):
            hit = sum(1 for count in counts if count > 0)
            total[kind][0] += hit
            total[kind][1] += len(counts)
            if counts:
                figures[kind] = (hit, len(counts))
        low = [f"{percent(*value):.1f}% of {value[1]} {kind}" for kind, value in figures.items()
               if percent(*value) < REQUIRED_PERCENT]
        if low:
            below.append(f"  {path}: {', '.join(low)}")

    for kind in ("lines", "branches"):
        hit, count = total[kind]
        if count == 0:
            failures.append(f"no {kind} in the design files")
            continue
        value = percent(hit, count)
        print(f"{kind}: {value:.1f}% ({hit} of {count}), required {REQUIRED_PERCENT:.0f}%")
        if value < REQUIRED_PERCENT:
            failures.append(f"{kind} at {value:.1f}%, below {REQUIRED_PERCENT:.0f}%")
    if summary["BRF"]:
        print(f"branches hit 10 times or more (BRH of verilator_coverage, not checked): "
              f"{percent(summary['BRH'], summary['BRF']):.1f}% "
              f"({summary['BRH']} of {summary['BRF']} records, before merging)")
    print(f"files below {REQUIRED_PERCENT:.0f}%:" if below else
          f"files below {REQUIRED_PERCENT:.0f}%: none")
    for text in below:
        print(text)

    # cover points
    if not names:
        failures.append(f"no cover point in {opts.cover_source}")
    print(f"cover points ({len(names)}):")
    for name in names:
        if name not in points:
            print(f"  {name:40s} missing from the data")
            failures.append(f"cover point {name} missing from the data")
            continue
        note = "" if points[name] > 0 else "  never reached"
        print(f"  {name:40s} {points[name]:>12d}{note}")
        if points[name] == 0:
            failures.append(f"cover point {name} never reached")
    for name in sorted(set(points) - set(names)):
        failures.append(f"cover point {name} in the data but not in {opts.cover_source}")

    for text in failures:
        print(f"FAIL: {text}")
    print("coverage: FAIL" if failures else "coverage: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
