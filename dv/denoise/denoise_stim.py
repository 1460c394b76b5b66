#!/usr/bin/env python3
"""Engine results, clean classes and cut points for the denoise blender's testbench.

The file holds stimulus alone. The blender model's program adds the expected video.
"""

import argparse
import sys

import numpy as np

VOID_LUMA = 64
VOID_CHROMA = 512
CLASS_BG, CLASS_FG, CLASS_SHADOW = 0, 1, 2


def random_frame(rng, width, height, color, strength):
    # background means in blocks, luma around them with noise
    mean = np.full((height, width), int(rng.integers(200, 900)), dtype=np.int64)
    for _ in range(int(rng.integers(3, 10))):
        y, x = int(rng.integers(0, height)), int(rng.integers(0, width))
        h, w = int(rng.integers(3, height)), int(rng.integers(3, max(4, width // 2)))
        mean[y:y + h, x:x + w] = int(rng.integers(0, 1024))
    noise = rng.normal(0, float(rng.choice([1.5, 4, 12])), size=mean.shape)
    luma = np.clip(np.round(mean + noise), 0, 1023).astype(np.int64)
    mu = np.clip(mean * 4 + rng.integers(-6, 7, size=mean.shape), 0, 4095)

    # a mean at the top of the range now and then, for the clamp of the background candidate
    top = rng.random(mean.shape) < 0.01
    mu = np.where(top, 4095 - rng.integers(0, 3, size=mean.shape), mu)
    luma = np.where(top, 1023, luma)

    chroma_mean = np.full((height, width), int(rng.integers(300, 700)), dtype=np.int64)
    for _ in range(int(rng.integers(2, 6))):
        y, x = int(rng.integers(0, height)), int(rng.integers(0, width))
        h, w = int(rng.integers(3, height)), int(rng.integers(3, max(4, width // 2)))
        chroma_mean[y:y + h, x:x + w] = int(rng.integers(0, 1024))
    chroma = np.clip(np.round(chroma_mean + rng.normal(0, 5, size=mean.shape)), 0, 1023)
    chroma = chroma.astype(np.int64)
    pair_cb = np.clip(chroma_mean[:, 0::2] * 4 + rng.integers(-20, 21, size=(height, width // 2)),
                      0, 4095)
    pair_cr = np.clip(chroma_mean[:, 1::2] * 4 + rng.integers(-20, 21, size=(height, width // 2)),
                      0, 4095)
    cb = np.repeat(pair_cb, 2, axis=1)
    cr = np.repeat(pair_cr, 2, axis=1)

    # foreground and shadow blobs with luma of their own
    cls = np.zeros((height, width), dtype=np.int64)
    matched = rng.random(mean.shape) < 0.85
    for _ in range(int(rng.integers(2, 8))):
        y, x = int(rng.integers(0, height)), int(rng.integers(0, width))
        h, w = int(rng.integers(2, 14)), int(rng.integers(2, 30))
        region = (slice(y, y + h), slice(x, x + w))
        kind = CLASS_FG if rng.random() < 0.6 else CLASS_SHADOW
        cls[region] = kind
        if kind == CLASS_FG:
            luma[region] = np.clip(int(rng.integers(0, 1024))
                                   + rng.integers(-8, 9, size=luma[region].shape), 0, 1023)
        else:
            luma[region] = np.clip(np.round(luma[region] * rng.uniform(0.4, 0.9)), 0, 1023)
        matched[region] = rng.random(matched[region].shape) < 0.2

    # thin straps that the opening would remove, background class and matched to nothing
    for _ in range(int(rng.integers(0, 3))):
        x = int(rng.integers(0, width - 4))
        luma[:, x:x + 4] = np.clip(800 + rng.integers(-5, 6, size=(height, 4)), 0, 1023)
        matched[:, x:x + 4] = False
    cls = np.where(rng.random(cls.shape) < 0.02, rng.integers(0, 3, size=cls.shape), cls)

    near = rng.random(mean.shape) < np.where(matched, 0.6, 0.5)
    conf = np.where(rng.random(mean.shape) < 0.6, rng.integers(128, 256, size=mean.shape),
                    rng.integers(0, 256, size=mean.shape))
    conf = np.where(matched, conf, 0)

    # a match in slot 1 or 2 has a mean of its own, slot 0 and no match give the rank-0 mean
    other_slot = matched & (rng.random(mean.shape) < 0.4)
    rank0 = np.where(other_slot, np.clip(mu + rng.integers(-400, 401, size=mean.shape), 0, 4095),
                     mu)
    rank0 = np.where(other_slot & (rng.random(mean.shape) < 0.02),
                     rng.choice([0, 4095], size=mean.shape), rank0)

    # padding at the ends of some lines, as the frame controller makes it
    pad = np.zeros((height, width), dtype=bool)
    for y in range(height):
        if rng.random() < 0.1:
            pad[y, int(rng.integers(1, width)):] = True
    luma = np.where(pad, VOID_LUMA, luma)
    chroma = np.where(pad, VOID_CHROMA, chroma)
    matched = matched & ~pad
    near = near & ~pad
    conf = np.where(pad, 0, conf)
    rank0 = np.where(pad, mu, rank0)

    return {
        "width": width, "height": height, "color": color, "strength": strength,
        "pad": pad, "matched": matched, "near": near, "conf": conf, "luma": luma,
        "chroma": chroma, "mu": mu, "rank0": rank0, "cb": cb, "cr": cr, "cls": cls,
    }


def write_frame(out, frame, result_cut, mask_cut):
    width, height = frame["width"], frame["height"]
    out.write("frame {} {} {} {} {} {}\n".format(width, height, frame["color"],
                                                 frame["strength"], result_cut, mask_cut))
    flags = (frame["pad"].astype(int) | (frame["matched"].astype(int) << 1)
             | (frame["near"].astype(int) << 2))
    for y in range(height):
        row = []
        for x in range(width):
            row.append("{:x}{:02x}{:03x}{:03x}{:03x}{:03x}{:03x}{:03x}{:x}".format(
                flags[y, x], frame["conf"][y, x], frame["luma"][y, x], frame["chroma"][y, x],
                frame["mu"][y, x], frame["rank0"][y, x], frame["cb"][y, x], frame["cr"][y, x],
                frame["cls"][y, x]))
        out.write("".join(row) + "\n")


def cut_points(rng, width, height):
    """A result marker after n results and a class marker no later than n - W - 1."""
    kind = int(rng.integers(0, 5))
    if kind == 0:
        return 0, 0
    if kind == 1:
        result_cut = width * int(rng.integers(3, height))
    elif kind == 2:
        result_cut = width * int(rng.integers(3, height)) + int(rng.integers(1, width))
    elif kind == 3:
        result_cut = width * int(rng.integers(3, height)) + width - 1
    else:
        result_cut = int(rng.integers(0, width * height))
    limit = max(0, result_cut - width - 1)
    choice = int(rng.integers(0, 4))
    if choice == 0:
        mask_cut = limit
    elif choice == 1:
        mask_cut = max(0, limit - 5 * width - int(rng.integers(0, 400)))
    elif choice == 2:
        mask_cut = max(0, (limit // width) * width + 1)
    else:
        mask_cut = int(rng.integers(0, limit + 1))
    return result_cut, min(mask_cut, limit)


def write_edge_cases(out, rng):
    """Cuts that end the output at the start, middle and end of a line, each followed by a
    complete frame, and runs of cut frames back to back."""
    for width, height in ((64, 32), (130, 33)):
        cases = [(0, 0), (5 * width, 0)]

        # results cut before the first candidate, or at it, and no class
        cases += [(1, 0), (width + 23, 0), (2 * width + 2, 0), (2 * width + 3, 0)]

        # the pair with odd pixel n is combined once class n + W + 1 has been taken
        for line in (3, 7):
            for combined in (line * width, line * width + 2 * (width // 4), line * width + width - 2):
                mask_cut = combined + width + 2
                cases.append((mask_cut + width + 1 + int(rng.integers(0, 3 * width)), mask_cut))
        cases.append((width * height - 1, width * height - width - 2))

        for number, (result_cut, mask_cut) in enumerate(cases):
            strength = (0, 7, 15)[number % 3]
            frame = random_frame(rng, width, height, number % 2, strength)
            write_frame(out, frame, result_cut, mask_cut)
            frame = random_frame(rng, width, height, (number + 1) % 2, 15 - strength)
            write_frame(out, frame, -1, -1)

        # cut frames back to back, the first ending in an open line, the others without a class
        mask_cut = 4 * width + width // 2 + 2
        runs = [[(mask_cut + width + 31, mask_cut), (width + 23, 0), (1, 0), (2 * width + 3, 0)],
                [(7 * width, 5 * width + 2), (2 * width + 2, 0), (width + 23, 0)]]
        for number, run in enumerate(runs):
            for result_cut, mask_cut in run + [(-1, -1)]:
                frame = random_frame(rng, width, height, number % 2, (0, 7, 15)[number % 3])
                write_frame(out, frame, result_cut, mask_cut)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--widths", default="64,130")
    parser.add_argument("--heights", default="32,33")
    parser.add_argument("--repeat", type=int, default=1)
    parser.add_argument("--cuts", type=int, default=3)
    parser.add_argument("--strengths", default="0,7,15")
    parser.add_argument("--edges", action="store_true", help="the fixed cut cases only")
    parser.add_argument("--runs", default="",
                        help="width:height:count,... in this order and without cuts")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    if args.edges:
        with open(args.out, "w", encoding="ascii") as out:
            write_edge_cases(out, rng)
        return 0

    if args.runs:
        with open(args.out, "w", encoding="ascii") as out:
            number = 0
            for run in args.runs.split(","):
                width, height, count = (int(v) for v in run.split(":"))
                for _ in range(count):
                    strength = (0, 7, 15)[number % 3]
                    write_frame(out, random_frame(rng, width, height, number % 2, strength), -1, -1)
                    number += 1
        return 0

    widths = [int(v) for v in args.widths.split(",")]
    heights = [int(v) for v in args.heights.split(",")]
    strengths = [int(v) for v in args.strengths.split(",")]
    frames = [(w, h) for w in widths for h in heights] * args.repeat
    order = list(rng.permutation(len(frames)))
    cut_before = set(int(v) for v in rng.choice(len(frames), size=min(args.cuts, len(frames)),
                                                  replace=False))
    with open(args.out, "w", encoding="ascii") as out:
        for number, index in enumerate(order):
            width, height = frames[index]
            color = int(rng.random() < 0.6)
            if index in cut_before:
                strength = int(rng.choice(strengths))
                frame = random_frame(rng, width, height, int(rng.random() < 0.6), strength)
                write_frame(out, frame, *cut_points(rng, width, height))
            strength = strengths[number % len(strengths)]
            frame = random_frame(rng, width, height, color, strength)
            write_frame(out, frame, -1, -1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
