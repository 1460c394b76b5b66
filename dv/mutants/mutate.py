#!/usr/bin/env python3
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import threading

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
import jobslots  # noqa: E402

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("and-or", "&&", "||"),
    ("or-and", "||", "&&"),
    ("eq-ne", "==", "!="),
    ("ne-eq", "!=", "=="),
    ("lt-le", " < ", " <= "),
    ("gt-ge", " > ", " >= "),
    ("ge-gt", " >= ", " > "),
    ("inc-dec", "+ 1'b1", "- 1'b1"),
    ("add-sub", " + ", " - "),
    ("sub-add", " - ", " + "),
    ("if-drop-not", "if (!", "if ("),
    ("if-not", "if (", "if (!"),
    ("one-zero", "1'b1", "1'b0"),
    ("zero-one", "1'b0", "1'b1"),
    ("not-drop", "!", ""),
    ("and-xor", " & ", " ^ "),
    ("or-and-bit", " | ", " & "),
]

CONTROL = re.compile(
    r"\bif\b|\bcase\b|valid|ready|state|credit|count|ptr|full|empty|last|fire|pending|busy|idle|done|cut|sof|eof|eol")
SKIP = re.compile(
    r"^\s*(//|input|output|logic|localparam|parameter|typedef|import|module|endmodule|bind|assert|assume|cover|property|"
    r"end|begin|else\s*begin|`|\)|\(|function|endfunction|genvar|for\s*\()")


def candidates(files):
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                line = text.rstrip("\n")
                code = line.split("//")[0]
                if not code.strip() or SKIP.match(code):
                    continue
                if not any(old in code for _, old, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                print(f"{path}\t{number}\t{kind}\t{line.strip()}")


def row_line(lines, number, old):
    """The index of a row's line, found as run_one finds it, or None."""
    index = int(number) - 1
    if index < len(lines) and lines[index].strip() == old:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    return matches[0] if len(matches) == 1 else None


def fresh(table):
    """Passes on the candidates whose line no row of the table holds."""
    drawn = set()
    if os.path.exists(table):
        for fields in load(table, []):
            path, number, old = fields[2], fields[3], fields[6]
            if not os.path.exists(path):
                continue
            with open(path) as handle:
                index = row_line(handle.readlines(), number, old)
            if index is not None:
                drawn.add((path, index + 1))
    for text in sys.stdin:
        path, number, _, _ = text.rstrip("\n").split("\t", 3)
        if (path, int(number)) not in drawn:
            sys.stdout.write(text)


def mutate(code):
    for name, old, new in OPERATORS:
        if old in code:
            return name, code.replace(old, new, 1)
    return None, code


def rows(unit, test_target, table):
    existing = []
    if os.path.exists(table):
        with open(table) as handle:
            existing = [line for line in handle if line.strip() and not line.startswith("#")]
    next_id = max([int(line.split("\t")[0][1:]) for line in existing] + [0]) + 1
    out = []
    for text in sys.stdin:
        path, number, kind, line = text.rstrip("\n").split("\t", 3)
        name, new = mutate(line)
        if name is None:
            continue
        out.append(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{name}\t{line}\t{new}\t{test_target}\n")
        next_id += 1
    header = not os.path.exists(table)
    with open(table, "a") as handle:
        if header:
            handle.write("# deliberate test bugs: each row is applied to a copy of the design, never to the product\n")
            handle.write("# id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n")
        handle.writelines(out)


def load(table, units):
    result = []
    with open(table) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if not units or fields[1] in units:
                result.append(fields)
    return result


def copy_tree(root, copy):
    for item in os.listdir(root):
        if item in ("build", ".git"):
            continue
        source = os.path.join(root, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, item))
        else:
            shutil.copy2(source, os.path.join(copy, item))


class Workspaces:
    """Copies of the tree that keep their build folder from one run to the next.

    A row's fault is taken out again after its run and the file is touched, so
    make rebuilds whatever the faulty file went into, and reuses the scenes and
    reference data that no RTL file feeds. A copy whose run was stopped is
    thrown away, because a half-written product could remain.
    """

    def __init__(self, root, build):
        self.root = root
        self.build = build
        self.free = []
        self.count = 0
        self.lock = threading.Lock()

    def take(self):
        with self.lock:
            if self.free:
                return self.free.pop()
            self.count += 1
            path = os.path.join(self.build, f"work{self.count}")
        shutil.rmtree(path, ignore_errors=True)
        os.makedirs(path)
        copy_tree(self.root, path)
        return path

    def give(self, path, keep):
        if not keep:
            shutil.rmtree(path, ignore_errors=True)
            return
        with self.lock:
            self.free.append(path)


def drop_harness_builds(copy):
    """Removes the output folders of the simulator's C++ builds.

    An incremental rebuild there was seen to stop at the link, so every run
    builds its harnesses from an empty folder and reuses only the scenes,
    reference data and programs that no RTL file feeds.
    """
    for folder, _, files in os.walk(os.path.join(copy, "build"), topdown=False):
        if any(name.startswith("V") and name.endswith(".mk") for name in files):
            shutil.rmtree(folder, ignore_errors=True)


def make_target(copy, test, log_path, fresh=True):
    """Runs make on one target in a copy; returns its status (None after the time limit),
    output and CPU seconds."""
    if fresh:
        drop_harness_builds(copy)
    # the copy's recipes are counted in the runner's own CPU time, not logged once more
    environment = {name: value for name, value in os.environ.items() if name != "CI_CPU_LOG"}
    with open(log_path, "w") as log:
        process = subprocess.Popen(["make", test, f"BUILD={os.path.join(copy, 'build')}"], cwd=copy,
                                   stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                                   env=environment)
        expired = threading.Event()

        def stop():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(1200, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
    with open(log_path) as log:
        output = log.read()
    seconds = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else os.waitstatus_to_exitcode(status)), output, seconds


def baseline(spaces, build, tests):
    """Runs every test target on the unchanged design, in turn in one copy.

    The harness builds stay from one target to the next, because the design does not
    change between them, so targets that build the same harness (the top-level ones) build
    it once.
    """
    copy = spaces.take()
    drop_harness_builds(copy)
    results = []
    whole = True
    for test in tests:
        status, output, seconds = make_target(copy, test, os.path.join(build, "baseline-" + test + ".log"),
                                              fresh=False)
        results.append((test, status == 0, output[-4000:], seconds))
        whole = whole and status is not None
    spaces.give(copy, whole)
    return results


def run_one(spaces, build, row):
    ident, unit, path, number, kind, op, old, new, test = row
    copy = spaces.take()
    target = os.path.join(copy, path)
    with open(target) as handle:
        original = handle.read()
    lines = original.splitlines(keepends=True)
    index = row_line(lines, number, old)
    if index is None:
        spaces.give(copy, True)
        return "dropped", f"{ident} {unit} line gone: {old}", 0.0
    lines[index] = lines[index].replace(old, new, 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    packages = sorted(os.path.relpath(name, copy) for name in glob.glob(os.path.join(copy, "rtl", "egb*_pkg.sv")))
    packages.remove("rtl/egb_pkg.sv")
    lint = subprocess.Popen(["slang", "--ignore-unknown-modules", "-Wnone", "rtl/egb_pkg.sv"] + packages + [path],
                            cwd=copy, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    _, lint_status, lint_usage = os.wait4(lint.pid, 0)
    lint.returncode = os.waitstatus_to_exitcode(lint_status)
    status = None
    seconds = lint_usage.ru_utime + lint_usage.ru_stime
    if lint.returncode == 0:
        status, output, make_seconds = make_target(copy, test, os.path.join(build, ident + ".log"))
        seconds += make_seconds
    with open(target, "w") as handle:
        handle.write(original)
    os.utime(target)
    spaces.give(copy, lint.returncode != 0 or status is not None)
    if lint.returncode != 0:
        return "dropped", f"{ident} {unit} does not build: {new}", seconds
    if status is None:
        return ("survived", f"{ident} {unit} {test} (wall-clock time-out, which is no kill): survived: {old} -> {new}",
                seconds)
    result = "killed" if status != 0 else "survived"
    failures = [line for line in output.splitlines() if line.startswith("FAIL ")]
    if failures and all("after the wall-clock time-out" in line for line in failures):
        result = "survived"
        test += " (every failing case reached the wall-clock time-out, which is no kill)"
    if result == "killed":
        reason = [line for line in output.splitlines()
                  if re.search(r"fail|error|mismatch|assert|watchdog", line, re.I) and not line.startswith("make")][-1:]
        test += f" ({reason[0][:120] if reason else 'no output'})"
    return result, f"{ident} {unit} {test}: {result}: {old} -> {new} [{seconds:.0f} s]", seconds


def run(table, build, units, jobs):
    root = os.getcwd()
    counts = {"killed": 0, "survived": 0, "dropped": 0, "equivalent": 0, "waived": 0, "open": 0}
    resolved = {}
    resolved_path = os.path.join(os.path.dirname(table), "resolved.tsv")
    if os.path.exists(resolved_path):
        with open(resolved_path) as handle:
            for text in handle:
                if text.strip() and not text.startswith("#"):
                    ident, how = text.rstrip("\n").split("\t", 1)
                    resolved[ident] = how
    rows = load(table, units)
    # A row proved equivalent by a proof of this run, or waived, is not simulated: the
    # proof or the waiver decides it, and a whole top-level run per row costs too long.
    settled = [row for row in rows if resolved.get(row[0], "").startswith(("equivalent", "waived"))]
    rows = [row for row in rows if row not in settled]
    # CPU seconds per row and per baseline, written as each ends
    seconds_file = open(os.path.join(build, "seconds.txt"), "w")

    def record(name, seconds, note=""):
        seconds_file.write(f"{name} {seconds} {note}".rstrip() + "\n")
        seconds_file.flush()

    for row in settled:
        how = resolved[row[0]]
        status = "waived" if how.startswith("waived") else "equivalent"
        counts[status] += 1
        record(row[0], "-", "not simulated")
        print(f"{row[0]} {row[1]} not simulated: {status}: {row[6]} -> {row[7]} ({how})", flush=True)
    # rows of the top-level targets take longest, so they start first
    rows.sort(key=lambda row: 0 if "top" in row[8] else 1)
    slots = jobslots.JobSlots(jobs)
    spaces = Workspaces(root, build)
    with concurrent.futures.ThreadPoolExecutor(max_workers=slots.width) as pool:
        # the rows start beside the baselines, and count only once every baseline passed
        tests = sorted({row[8] for row in rows})
        baselines = pool.submit(slots.run, baseline, spaces, build, tests)
        futures = [pool.submit(slots.run, run_one, spaces, build, row) for row in rows]
        failed = False
        for test, passed, log, seconds in baselines.result():
            record("baseline:" + test, f"{seconds:.1f}", "" if passed else "failed")
            if not passed:
                print(f"unmutated design fails {test}, so no mutant can be judged:\n{log}")
                failed = True
        if failed:
            for future in futures:
                future.cancel()
            return 1
        for future in futures:
            status, message, seconds = future.result()
            ident = message.split()[0]
            record(ident, f"{seconds:.1f}", status)
            if status == "survived" and ident in resolved:
                how = resolved[ident]
                status = "waived" if how.startswith("waived") else "open" if how.startswith("open") else "equivalent"
                message += f" ({resolved[ident]})"
            counts[status] += 1
            print(message, flush=True)
    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['equivalent']} proved equivalent, {counts['waived']} waived, "
          f"{counts['open']} open survivors listed as known issues, {counts['dropped']} dropped")
    return 1 if counts["survived"] else 0


if __name__ == "__main__":
    mode = sys.argv[1]
    if mode == "candidates":
        candidates(sys.argv[2:])
    elif mode == "fresh":
        fresh(sys.argv[2])
    elif mode == "rows":
        rows(sys.argv[2], sys.argv[3], sys.argv[4])
    elif mode == "run":
        sys.exit(run(sys.argv[2], sys.argv[3], sys.argv[4:], int(os.environ.get("MUTANT_JOBS", "4"))))
