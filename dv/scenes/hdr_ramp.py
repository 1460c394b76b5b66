#!/usr/bin/env python3
"""Long and short codes swept against each other over their whole range."""

import numpy as np

import hdr_common as hc
import scene_common as sc


def sweep(count, low, high):
    return np.rint(np.linspace(low, high, count)).astype(np.int64)


def main():
    args = hc.parser(__doc__)
    args.add_argument("--spread", type=int, default=32,
                      help="largest offset of the matched short luma, in short codes")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    width, height = opts.width, opts.height
    lines = opts.frames * ((height + 3) // 4)

    ramp = np.rint(np.arange(width) * sc.PIX_MAX / (width - 1)).astype(np.int64)
    offset = sweep(lines, -opts.spread, opts.spread)
    chroma_offset = sweep(lines, 3 * opts.spread // 4, -3 * opts.spread // 4)
    level = sweep(lines, 0, sc.PIX_MAX)

    def clip(values):
        return np.clip(values, 0, sc.PIX_MAX).astype("<u2")

    def matched(long_codes, step):
        return np.rint(long_codes / opts.ratio) + step

    def matched_chroma(long_codes, step):
        return sc.CHROMA_ZERO + np.rint((long_codes - sc.CHROMA_ZERO) / opts.ratio) + step

    out = hc.PairWriter(opts.out, width, height, opts.frames)
    for frame in range(opts.frames):
        planes = [np.zeros((height, width), np.int64) for _ in range(4)]
        long_luma, long_chroma, short_luma, short_chroma = planes
        for y in range(height):
            kind = y % 4
            index = frame * ((height + 3) // 4) + y // 4
            phase = (ramp + 311 * index) % (sc.PIX_MAX + 1)
            if kind == 0:
                # rising ramp, matched short offset through the ghost threshold
                long_luma[y] = ramp
                short_luma[y] = matched(ramp, offset[index])
                long_chroma[y] = phase
                short_chroma[y] = matched_chroma(phase, chroma_offset[index])
            elif kind == 1:
                # rising ramp against one short value per line
                long_luma[y] = ramp
                short_luma[y] = level[index]
                long_chroma[y] = sc.PIX_MAX - phase
                short_chroma[y] = level[lines - 1 - index]
            elif kind == 2:
                # falling ramp, so pairs cross the knee the other way
                long_luma[y] = sc.PIX_MAX - ramp
                short_luma[y] = matched(long_luma[y], offset[lines - 1 - index])
                long_chroma[y] = phase
                short_chroma[y] = matched_chroma(phase, -chroma_offset[index])
            else:
                # random, half of it around the reset knee
                knee = rng.random(width) < 0.5
                long_luma[y] = np.where(knee, rng.integers(736, 865, width),
                                        rng.integers(0, sc.PIX_MAX + 1, width))
                wild = rng.random(width) < 0.25
                short_luma[y] = np.where(
                    wild, rng.integers(0, sc.PIX_MAX + 1, width),
                    np.rint(long_luma[y] / opts.ratio + rng.normal(0.0, 16.0, width)))
                long_chroma[y] = rng.integers(0, sc.PIX_MAX + 1, width)
                short_chroma[y] = np.where(
                    wild, rng.integers(0, sc.PIX_MAX + 1, width),
                    matched_chroma(long_chroma[y], np.rint(rng.normal(0.0, 8.0, width))))
        out.codes(*(clip(plane) for plane in planes))
    out.close()


if __name__ == "__main__":
    main()
