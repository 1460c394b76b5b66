#!/usr/bin/env python3
"""Patches of saturated color under illumination steps at given frames."""

import numpy as np

import scene_common as sc

# Cb and Cr offsets from neutral of the patch colors
PALETTE = [(-110, 240), (-240, 110), (240, -110), (110, -240),
           (-180, -180), (180, 180), (200, -200), (-200, 200)]


def main():
    args = sc.parser(__doc__)
    args.add_argument("--step", action="append", default=[],
                      help="FRAME:FACTOR, e.g. 8:1.3; factors multiply")
    args.add_argument("--patch", type=int, default=8,
                      help="patch size in pixels, even")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    shape = (opts.height, opts.width)
    y, x = np.mgrid[0:opts.height, 0:opts.width]
    index = (x // opts.patch + 3 * (y // opts.patch)) % len(PALETTE)
    offsets = np.array(PALETTE, dtype=np.float64)
    cb = sc.CHROMA_ZERO + offsets[index, 0]
    cr = sc.CHROMA_ZERO + offsets[index, 1]
    luma = 380.0 + 40.0 * index + rng.uniform(-20.0, 20.0, shape)

    steps = {}
    for text in opts.step:
        frame, factor = text.split(":")
        steps[int(frame)] = float(factor)
    light = 1.0
    out = sc.SceneWriter(opts.out, opts.width, opts.height, opts.frames)
    for frame in range(opts.frames):
        light *= steps.get(frame, 1.0)
        frame_luma, frame_cb, frame_cr = sc.scale_light(luma, cb, cr, light)
        out.frame(sc.quantize(frame_luma, opts.noise, rng),
                  sc.quantize(sc.interleave(frame_cb, frame_cr),
                              opts.chroma_noise, rng))
    out.close()


if __name__ == "__main__":
    main()
