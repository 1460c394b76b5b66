#!/usr/bin/env python3
import sys


def find_row(table, ident):
    with open(table) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == ident:
                return fields
    sys.exit(f"{ident} is not in {table}")


def main():
    table, ident, output = sys.argv[1:4]
    # FROM TO after the output: a control fault, FROM replaced by TO in the row's line
    swap = sys.argv[4:6]
    _, _, path, number, _, _, old, new, _ = find_row(table, ident)
    if swap:
        if swap[0] not in old:
            sys.exit(f"{ident}: '{swap[0]}' is not in the line")
        new = old.replace(swap[0], swap[1], 1)

    with open(path) as handle:
        lines = handle.readlines()

    # same rule as the mutant runner: the row's line number, else the one line that matches
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            sys.exit(f"{ident}: line not found in {path}")
        index = matches[0]
    lines[index] = lines[index].replace(old, new, 1)
    if new == old:
        sys.exit(f"{ident}: the fault changes nothing")

    with open(output, "w") as handle:
        handle.writelines(lines)
    print(f"{ident}: {path}:{index + 1}: {new}")


if __name__ == "__main__":
    main()
