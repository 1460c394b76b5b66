#!/usr/bin/env python3
"""Static textured scene with Gaussian noise."""

import numpy as np

import scene_common as sc


def main():
    args = sc.parser(__doc__)
    args.add_argument("--flat", type=float, default=None,
                      help="flat luma level instead of the texture")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    luma, cb, cr = sc.background(opts.width, opts.height, rng)
    if opts.flat is not None:
        luma = np.full_like(luma, opts.flat)
    out = sc.SceneWriter(opts.out, opts.width, opts.height, opts.frames)
    for _ in range(opts.frames):
        out.frame(sc.quantize(luma, opts.noise, rng),
                  sc.quantize(sc.interleave(cb, cr), opts.chroma_noise, rng))
    out.close()


if __name__ == "__main__":
    main()
