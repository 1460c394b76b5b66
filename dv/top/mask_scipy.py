#!/usr/bin/env python3
"""Compares written masks with SciPy's opening and closing of the raw masks.

Each input file holds records of one complete frame: five little-endian
32-bit words ("EGBM", frame number, width, height, k), then the morphology's
input (one byte per pixel in raster order: 0 background, 1 foreground and not
shadow, 2 shadow) and the mask as written (class codes, 255 where no word was
written). The expected class is foreground where the opening and closing of
the input's foreground is set, shadow where it is clear and the input was
shadow, and background elsewhere.
"""

import argparse
import os
import sys

import numpy as np
from scipy import ndimage

MAGIC = 0x4D424745


def frames(path):
    data = open(path, "rb").read()
    at = 0
    while at < len(data):
        if len(data) - at < 20:
            raise ValueError(f"{path}: truncated header at byte {at}")
        magic, number, width, height, k = np.frombuffer(data, "<u4", 5, at)
        if magic != MAGIC:
            raise ValueError(f"{path}: bad record at byte {at}")
        at += 20
        pixels = int(width) * int(height)
        if len(data) - at < 2 * pixels:
            raise ValueError(f"{path}: truncated frame {number}")
        raw = np.frombuffer(data, np.uint8, pixels, at).reshape(height, width)
        written = np.frombuffer(data, np.uint8, pixels, at + pixels).reshape(height, width)
        at += 2 * pixels
        yield int(number), int(k), raw, written


def classes(raw, k):
    square = np.ones((k, k), dtype=bool)
    opened = ndimage.binary_opening(raw == 1, structure=square, border_value=0)
    closed = ndimage.binary_closing(opened, structure=square, border_value=0)
    return np.where(closed, 1, np.where(raw == 2, 2, 0)).astype(np.uint8)


def known_failing(path):
    known = {}
    with open(path) as file:
        for line in file:
            line = line.split("#", 1)[0].strip()
            if line:
                # name, the check that the case fails, then the reason
                fields = line.split(None, 2)
                known[fields[0]] = fields[-1] if len(fields) == 3 else ""
    return known


def main():
    args = argparse.ArgumentParser(description=__doc__)
    args.add_argument("--known", help="cases expected to fail, one per line with the reason")
    args.add_argument("dumps", nargs="+")
    opts = args.parse_args()
    known = known_failing(opts.known) if opts.known else {}
    failed = 0
    excluded = 0
    total = 0
    for path in opts.dumps:
        name = os.path.splitext(os.path.basename(path))[0]
        try:
            records = list(frames(path))
        except (OSError, ValueError) as error:
            print(f"FAIL {path}: {error}")
            failed += 1
            continue
        if not records:
            print(f"FAIL {path}: no frame")
            failed += 1
            continue
        bad = 0
        for number, k, raw, written in records:
            if k not in (3, 5):
                print(f"  {path}: frame {number}: k is {k}")
                bad += 1
                continue
            expected = classes(raw, k)
            missing = np.count_nonzero(written == 255)
            wrong = np.argwhere((written != expected) & (written != 255))
            if missing or len(wrong):
                bad += 1
                where = ""
                if len(wrong):
                    y, x = wrong[0]
                    where = (f", first at x {x} line {y}: written {written[y, x]},"
                             f" SciPy {expected[y, x]}")
                print(f"  {path}: frame {number} ({raw.shape[1]}x{raw.shape[0]}, {k}x{k}):"
                      f" {len(wrong)} pixels differ, {missing} not written{where}")
        total += len(records)
        if bad and name in known:
            print(f"KNOWN {path}: {len(records)} frames, {bad} differ ({known[name]})")
            excluded += 1
            continue
        status = "PASS" if bad == 0 else "FAIL"
        print(f"{status} {path}: {len(records)} frames, {bad} differ")
        failed += bad != 0
    if excluded:
        print(f"{excluded} known failing, excluded")
    print(f"{len(opts.dumps) - failed - excluded} passed, {failed} failed")
    return 1 if failed or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
