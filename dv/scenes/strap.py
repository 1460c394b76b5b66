#!/usr/bin/env python3
"""Flat background that a vertical strap and a shadow patch enter after it has settled."""

import numpy as np

import scene_common as sc


def main():
    args = sc.parser(__doc__)
    args.add_argument("--level", type=float, default=500.0)
    args.add_argument("--at", type=int, default=60, help="first frame with the objects")
    args.add_argument("--strap", type=int, nargs=2, default=[24, 4], metavar=("X", "WIDTH"))
    args.add_argument("--strap-luma", type=float, default=800.0)
    args.add_argument("--patch", type=int, nargs=4, default=None, metavar=("X0", "Y0", "X1", "Y1"),
                      help="shadow patch, corners included")
    args.add_argument("--shade", type=float, default=0.7, help="luma factor inside the patch")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    luma = np.full((opts.height, opts.width), opts.level)
    x = np.arange(opts.width)
    chroma = np.tile(np.where(x & 1, 540.0, 480.0), (opts.height, 1))
    objects = luma.copy()
    left, size = opts.strap
    objects[:, left:left + size] = opts.strap_luma
    if opts.patch:
        x0, y0, x1, y1 = opts.patch
        objects[y0:y1 + 1, x0:x1 + 1] = opts.level * opts.shade
    out = sc.SceneWriter(opts.out, opts.width, opts.height, opts.frames)
    for frame in range(opts.frames):
        plane = objects if frame >= opts.at else luma
        out.frame(sc.quantize(plane, opts.noise, rng), sc.quantize(chroma, opts.chroma_noise, rng))
    out.close()


if __name__ == "__main__":
    main()
