#!/usr/bin/env python3
"""Static textured scene with Gaussian noise."""

import numpy as np

import scene_common as sc


def main():
    args = sc.parser(__doc__)
    args.add_argument("--flat", type=float, default=None,
                      help="flat luma level instead of the texture")
    args.add_argument("--means", default=None,
                      help="also write the noise-free luma and chroma planes (NumPy .npz)")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    luma, cb, cr = sc.background(opts.width, opts.height, rng)
    if opts.flat is not None:
        luma = np.full_like(luma, opts.flat)
    chroma = sc.interleave(cb, cr)
    if opts.means:
        with open(opts.means, "wb") as file:
            np.savez(file, luma=luma, chroma=chroma)
    out = sc.SceneWriter(opts.out, opts.width, opts.height, opts.frames)
    for _ in range(opts.frames):
        out.frame(sc.quantize(luma, opts.noise, rng),
                  sc.quantize(chroma, opts.chroma_noise, rng))
    out.close()


if __name__ == "__main__":
    main()
