#!/usr/bin/env python3
"""Engine results and their shadow classes, by the rules of the specification."""

import argparse

import numpy as np

VOID_LUMA = 64
VOID_CHROMA = 512


def classify(frame):
    """Output fg and shadow of every pixel, from the complete frame."""
    pad = frame["pad"]
    luma = np.where(pad, 0, frame["luma"]).astype(np.int64)
    mean = np.where(pad, 0, frame["mu"]).astype(np.int64)
    height, width = pad.shape

    # window sums, positions outside the frame left out
    def box(values):
        padded = np.pad(values, 1)
        total = np.zeros_like(values)
        for dy in range(3):
            for dx in range(3):
                total += padded[dy:dy + height, dx:dx + width]
        return total

    sum_luma = box(luma)
    sum_mean = box(mean)
    luma_ok = (frame["lo"] * sum_mean <= sum_luma * 1024) & (sum_luma * 1024 <= frame["hi"] * sum_mean)

    # own channel against its mean, Cb on even x and Cr on odd x
    odd = (np.arange(width) & 1).astype(bool)[np.newaxis, :]
    channel_mean = np.where(odd, frame["cr"], frame["cb"]).astype(np.int64)
    distance = np.abs(frame["chroma"].astype(np.int64) * 4 - channel_mean)
    channel_ok = (frame["color"] == 0) | pad | (distance <= frame["limit"] * 4)
    partner_ok = np.ones_like(channel_ok)
    columns = np.arange(width)
    partners = columns ^ 1
    inside = partners < width
    partner_ok[:, columns[inside]] = channel_ok[:, partners[inside]]
    chroma_ok = channel_ok & partner_ok

    fg = frame["fg"] & ~pad
    shadow = bool(frame["enable"]) & fg & luma_ok & chroma_ok
    return fg, shadow


def boundary_pairs(ratio):
    """Luma and Q10.2 means whose ratio is exactly ratio/256, lo * mu == 1024 * luma."""
    pairs = []
    if ratio == 0:
        return pairs
    for luma in range(1, 1024):
        if (1024 * luma) % ratio == 0 and 1024 * luma // ratio <= 4095:
            pairs.append((luma, 1024 * luma // ratio))
    return pairs


def random_frame(rng, width, height, color, enable, lo, hi, limit):
    mu = np.zeros((height, width), dtype=np.int64)
    # background means in blocks
    for _ in range(int(rng.integers(4, 16))):
        y, x = int(rng.integers(0, height)), int(rng.integers(0, width))
        h, w = int(rng.integers(4, height)), int(rng.integers(4, max(5, width // 2)))
        mu[y:y + h, x:x + w] = int(rng.integers(0, 4096))
    mu += rng.integers(-8, 9, size=mu.shape)
    mu = np.clip(mu, 0, 4095)
    luma = np.clip((mu + 2) // 4 + rng.integers(-6, 7, size=mu.shape), 0, 1023)
    fg = rng.random(mu.shape) < rng.uniform(0.02, 0.3)

    # darker patches at random ratios, and patches on the limits of the window
    for _ in range(int(rng.integers(3, 12))):
        y, x = int(rng.integers(0, height)), int(rng.integers(0, width))
        h, w = int(rng.integers(2, 12)), int(rng.integers(2, 24))
        region = (slice(y, y + h), slice(x, x + w))
        kind = int(rng.integers(0, 4))
        if kind < 2:
            pairs = boundary_pairs(lo if kind == 0 else hi)
            if not pairs:
                continue
            edge_luma, edge_mu = pairs[int(rng.integers(0, len(pairs)))]
            luma[region] = edge_luma
            mu[region] = edge_mu
            # one LSB off on some pixels, either side
            nudge = rng.random(luma[region].shape) < 0.15
            luma[region] = np.clip(luma[region] + nudge * rng.integers(-1, 2, size=nudge.shape), 0, 1023)
            nudge = rng.random(mu[region].shape) < 0.15
            mu[region] = np.clip(mu[region] + nudge * rng.integers(-1, 2, size=nudge.shape), 0, 4095)
        elif kind == 2:
            ratio = rng.uniform(0.2, 1.2)
            luma[region] = np.clip(np.round(mu[region] * ratio / 4), 0, 1023)
        else:
            luma[region] = rng.integers(0, 1024, size=luma[region].shape)
        fg[region] = rng.random(fg[region].shape) < 0.9

    # chroma means per pair, samples near the limit
    pair_cb = rng.integers(0, 4096, size=(height, (width + 1) // 2))
    pair_cr = np.clip(pair_cb + rng.integers(-400, 401, size=pair_cb.shape), 0, 4095)
    cb = np.repeat(pair_cb, 2, axis=1)[:, :width]
    cr = np.repeat(pair_cr, 2, axis=1)[:, :width]
    odd = (np.arange(width) & 1).astype(bool)[np.newaxis, :]
    own = np.where(odd, cr, cb)
    near = rng.random(own.shape) < 0.5
    offset = np.where(near, rng.integers(4 * limit - 4, 4 * limit + 5, size=own.shape),
                      rng.integers(0, 4 * limit + 64, size=own.shape))
    offset = np.where(rng.random(own.shape) < 0.5, offset, -offset)
    chroma = np.clip((own + offset) // 4, 0, 1023)

    # padding at the ends of some lines, as the frame controller makes it
    pad = np.zeros((height, width), dtype=bool)
    for y in range(height):
        if rng.random() < 0.1:
            pad[y, int(rng.integers(1, width)):] = True
    luma = np.where(pad, VOID_LUMA, luma)
    chroma = np.where(pad, VOID_CHROMA, chroma)
    # a padding pixel is background in the engine, a few are set to show that it is masked
    fg = np.where(pad, rng.random(pad.shape) < 0.05, fg)

    return {
        "width": width, "height": height, "color": color, "enable": enable,
        "lo": lo, "hi": hi, "limit": limit,
        "pad": pad, "fg": fg, "luma": luma, "mu": mu, "chroma": chroma, "cb": cb, "cr": cr,
    }


def write_frame(out, frame, cut_at):
    fg, shadow = classify(frame)
    out.write("frame {} {} {} {} {} {} {} {}\n".format(
        frame["width"], frame["height"], frame["color"], frame["enable"], frame["lo"], frame["hi"],
        frame["limit"], cut_at))
    flags = frame["fg"].astype(int) | (frame["pad"].astype(int) << 1)
    expected = fg.astype(int) | (shadow.astype(int) << 1)
    for y in range(frame["height"]):
        row = []
        for x in range(frame["width"]):
            row.append("{:x}{:03x}{:03x}{:03x}{:03x}{:03x}{:x}".format(
                flags[y, x], frame["luma"][y, x], frame["chroma"][y, x], frame["mu"][y, x],
                frame["cb"][y, x], frame["cr"][y, x], expected[y, x]))
        out.write("".join(row) + "\n")


def random_settings(rng):
    color = int(rng.random() < 0.6)
    enable = int(rng.random() < 0.85)
    lo = int(rng.integers(0, 256))
    hi = int(rng.integers(lo, 256)) if rng.random() < 0.9 else int(rng.integers(0, 256))
    limit = int(rng.choice([0, 1, 4, 16, int(rng.integers(0, 256))]))
    return color, enable, lo, hi, limit


def cut_point(rng, width, height):
    kind = int(rng.integers(0, 4))
    if kind == 0:
        return int(rng.integers(0, width + 3))
    if kind == 1:
        return width * int(rng.integers(1, height))
    if kind == 2:
        return int(rng.integers(width * 2, width * 4))
    return int(rng.integers(1, width * height))


def write_edge_cases(out, rng):
    """Cuts around the one-line delay, back to back, and a marker with no pixel."""
    for width, height in ((64, 32), (130, 33)):
        for cut_at in (0, 1, width, width + 1, width + 2, 2 * width + 1, width * height - 1):
            frame = random_frame(rng, width, height, *random_settings(rng))
            write_frame(out, frame, cut_at)
        frame = random_frame(rng, width, height, *random_settings(rng))
        write_frame(out, frame, -1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--widths", default="64,130")
    parser.add_argument("--heights", default="32,33")
    parser.add_argument("--repeat", type=int, default=1)
    parser.add_argument("--cuts", type=int, default=3)
    parser.add_argument("--edges", action="store_true", help="the fixed cut cases only")
    parser.add_argument("--runs", default="",
                        help="width:height:count,... in this order, instead of a shuffle")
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
            width, height, count = (int(v) for v in run.split(":"))
            frames += [(width, height)] * count
        order = list(range(len(frames)))
    else:
        frames = [(w, h) for w in widths for h in heights] * args.repeat
        order = list(rng.permutation(len(frames)))
    cut_before = set(int(v) for v in rng.choice(len(frames), size=min(args.cuts, len(frames)),
                                                  replace=False))

    with open(args.out, "w", encoding="ascii") as out:
        for index in order:
            width, height = frames[index]
            if index in cut_before:
                frame = random_frame(rng, width, height, *random_settings(rng))
                write_frame(out, frame, cut_point(rng, width, height))
            frame = random_frame(rng, width, height, *random_settings(rng))
            write_frame(out, frame, -1)


if __name__ == "__main__":
    main()
