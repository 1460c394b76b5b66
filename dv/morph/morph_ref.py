#!/usr/bin/env python3
"""Masks with shadow bits and their cleaned classes, by SciPy, for the morphology testbench."""

import argparse

import numpy as np
from scipy import ndimage


def cleaned(mask, size):
    structure = np.ones((size, size), dtype=bool)
    opened = ndimage.binary_opening(mask, structure=structure, border_value=0)
    return ndimage.binary_closing(opened, structure=structure, border_value=0)


def classes(fg, pad, shadow, size):
    """Class codes: 1 foreground where cleaned, 2 shadow, 0 background."""
    expected = cleaned(fg & ~pad & ~shadow, size)
    return np.where(expected, 1, np.where(shadow & ~pad, 2, 0))


def random_shadow(rng, fg):
    """Shadow bits, mostly in patches over foreground, a few anywhere."""
    height, width = fg.shape
    shadow = np.zeros_like(fg)
    if rng.random() < 0.3:
        return shadow
    for _ in range(int(rng.integers(1, 8))):
        h = int(rng.integers(2, max(3, height // 2)))
        w = int(rng.integers(2, max(3, width // 3)))
        y = int(rng.integers(0, height))
        x = int(rng.integers(0, width))
        shadow[y:y + h, x:x + w] = True
    shadow &= fg | (rng.random(fg.shape) < 0.05)
    return shadow


def random_mask(rng, width, height):
    density = rng.uniform(0.05, 0.60)
    fg = rng.random((height, width)) < density * 0.5
    # blobs, so that the opening keeps something
    while fg.mean() < density:
        h = int(rng.integers(2, max(3, height // 2)))
        w = int(rng.integers(2, max(3, width // 4)))
        y = int(rng.integers(0, height))
        x = int(rng.integers(0, width))
        fg[y:y + h, x:x + w] = True
        holes = rng.random((height, width)) < 0.03
        fg &= ~holes
    pad = np.zeros((height, width), dtype=bool)
    for y in range(height):
        if rng.random() < 0.1:
            pad[y, int(rng.integers(1, width)):] = True
    return fg, pad


def write_frame(out, fg, pad, size, cut_at, shadow=None):
    """Input digits hold fg in bit 0, pad in bit 1 and shadow in bit 2."""
    height, width = fg.shape
    if shadow is None:
        shadow = np.zeros_like(fg)
    expected = classes(fg, pad, shadow, size)
    out.write(f"frame {width} {height} {size} {cut_at}\n")
    digits = fg.astype(int) | (pad.astype(int) << 1) | (shadow.astype(int) << 2)
    for y in range(height):
        out.write("".join(str(v) for v in digits[y]) + "\n")
    for y in range(height):
        out.write("".join(str(v) for v in expected[y]) + "\n")


def cut_point(rng, width, height):
    kind = int(rng.integers(0, 4))
    if kind == 0:
        return int(rng.integers(1, width))
    if kind == 1:
        return width * int(rng.integers(1, height))
    if kind == 2:
        return int(rng.integers(width * 8, width * 12))
    return int(rng.integers(1, width * height))


def write_marker(out, rng, widths, heights):
    """A frame cut before its first pixel, sent as a cut marker alone."""
    width = int(rng.choice(widths))
    height = int(rng.choice(heights))
    size = int(rng.choice([3, 5]))
    none = np.zeros((height, width), dtype=bool)
    write_frame(out, none, none, size, 0)


def write_edge_cases(out, rng):
    # frames whose window rows outside the frame must not count as set
    def top_set(width, height, rows):
        fg, pad = random_mask(rng, width, height)
        fg[:rows] = True
        pad[:rows] = False
        return fg, pad

    full = np.ones((33, 130), dtype=bool)
    none = np.zeros((33, 130), dtype=bool)
    write_frame(out, *top_set(130, 33, 10), 5, -1)
    write_frame(out, full, none, 5, 20 * 130 + 17)
    write_frame(out, *top_set(130, 33, 10), 5, -1)
    write_frame(out, full[:32, :65], none[:32, :65], 3, 10 * 65)
    write_frame(out, *top_set(65, 32, 6), 3, -1)
    write_frame(out, full[:32, :64], none[:32, :64], 5, -1)
    write_frame(out, full, none, 3, -1)
    write_frame(out, full, none, 5, 30 * 130)
    write_frame(out, *top_set(130, 33, 10), 3, -1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--widths", default="64,65,130")
    parser.add_argument("--heights", default="32,33")
    parser.add_argument("--repeat", type=int, default=1)
    parser.add_argument("--cuts", type=int, default=4)
    parser.add_argument("--markers", type=int, default=0,
                        help="frames sent as a cut marker alone, in runs of one to three")
    parser.add_argument("--edges", action="store_true", help="the fixed edge cases only")
    parser.add_argument("--runs", default="",
                        help="width:height:size:count,... in this order, instead of a shuffle")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    if args.edges:
        with open(args.out, "w", encoding="ascii") as out:
            write_edge_cases(out, rng)
        return
    widths = [int(v) for v in args.widths.split(",")]
    heights = [int(v) for v in args.heights.split(",")]
    if args.runs:
        frames = []
        for run in args.runs.split(","):
            width, height, size, count = (int(v) for v in run.split(":"))
            frames += [(width, height, size)] * count
        order = list(range(len(frames)))
    else:
        frames = [(w, h, k) for w in widths for h in heights for k in (3, 5)] * args.repeat
        order = list(rng.permutation(len(frames)))
    cut_before = set(int(v) for v in rng.choice(len(frames), size=min(args.cuts, len(frames)),
                                                  replace=False))
    # runs of markers before a frame or after the last one, the first run right after reset
    marker_runs = {}
    if args.markers:
        marker_runs[order[0]] = 1
        placed = 1
        while placed < args.markers:
            run = min(int(rng.integers(1, 4)), args.markers - placed)
            slot = int(rng.integers(0, len(frames) + 1))
            marker_runs[slot] = marker_runs.get(slot, 0) + run
            placed += run

    with open(args.out, "w", encoding="ascii") as out:
        for index in order:
            for _ in range(marker_runs.get(index, 0)):
                write_marker(out, rng, widths, heights)
            width, height, size = frames[index]
            if index in cut_before:
                fg, pad = random_mask(rng, width, height)
                # a full cut frame leaves set lines behind in the buffers
                if rng.random() < 0.5:
                    fg[:] = True
                write_frame(out, fg, pad, size, cut_point(rng, width, height),
                            random_shadow(rng, fg))
                if args.markers and rng.random() < 0.5:
                    write_marker(out, rng, widths, heights)
            fg, pad = random_mask(rng, width, height)
            write_frame(out, fg, pad, size, -1, random_shadow(rng, fg))
        for _ in range(marker_runs.get(len(frames), 0)):
            write_marker(out, rng, widths, heights)


if __name__ == "__main__":
    main()
