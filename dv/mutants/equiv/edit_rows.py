#!/usr/bin/env python3
import os
import sys


def read_rows(table):
    rows = {}
    with open(table) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            rows[fields[0]] = fields
    return rows


def edit(folder, row):
    ident, _, path, number, _, _, old, new, _ = row
    target = os.path.join(folder, os.path.basename(path))
    with open(target) as handle:
        lines = handle.readlines()

    # the row's line number, else the one line that matches, as the mutant runner does
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            sys.exit(f"{ident}: line not found in {target}")
        index = matches[0]
    if new == old:
        sys.exit(f"{ident}: the row changes nothing")
    lines[index] = lines[index].replace(old, new, 1)

    with open(target, "w") as handle:
        handle.writelines(lines)
    print(f"{ident}: {target}:{index + 1}: {new}")


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: edit_rows.py FOLDER TABLE ID [ID ...]")
    folder, table = sys.argv[1:3]
    rows = read_rows(table)
    for ident in sys.argv[3:]:
        if ident not in rows:
            sys.exit(f"{ident} is not in {table}")
        edit(folder, rows[ident])


if __name__ == "__main__":
    main()
