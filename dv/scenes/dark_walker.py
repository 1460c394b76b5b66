#!/usr/bin/env python3
"""Flat floor at luma 600 with a dark walker at luma 200 over a tenth of it."""

import numpy as np

import scene_common as sc


def main():
    args = sc.parser(__doc__)
    args.add_argument("--floor", type=float, default=600.0)
    args.add_argument("--walker", type=float, default=200.0)
    args.add_argument("--cover", type=float, default=0.10)
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    luma = np.full((opts.height, opts.width), opts.floor)
    luma += rng.uniform(-20.0, 20.0, luma.shape)
    cb = np.full_like(luma, 500.0)
    cr = np.full_like(luma, 530.0)
    walker_x = max(2, int(round(opts.width * opts.cover)))
    out = sc.SceneWriter(opts.out, opts.width, opts.height, opts.frames)
    for frame in range(opts.frames):
        frame_luma = luma.copy()
        x0 = (3 * frame) % (opts.width - walker_x + 1)
        frame_luma[:, x0:x0 + walker_x] = opts.walker
        out.frame(sc.quantize(frame_luma, opts.noise, rng),
                  sc.quantize(sc.interleave(cb, cr), opts.chroma_noise, rng))
    out.close()


if __name__ == "__main__":
    main()
