#!/usr/bin/env python3
"""Static scene from a mono source, neutral chroma, then from a color source."""

import numpy as np

import scene_common as sc


def main():
    args = sc.parser(__doc__)
    args.add_argument("--switch", type=int, required=True,
                      help="first frame with color")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    luma, cb, cr = sc.background(opts.width, opts.height, rng)
    neutral = np.full_like(luma, sc.CHROMA_ZERO)
    out = sc.SceneWriter(opts.out, opts.width, opts.height, opts.frames)
    for frame in range(opts.frames):
        if frame >= opts.switch:
            chroma = sc.interleave(cb, cr)
        else:
            chroma = neutral
        out.frame(sc.quantize(luma, opts.noise, rng),
                  sc.quantize(chroma, opts.chroma_noise, rng))
    out.close()


if __name__ == "__main__":
    main()
