#!/usr/bin/env python3
"""Static background crossed by a moving shadow that keeps its chroma."""

import numpy as np

import scene_common as sc


def main():
    args = sc.parser(__doc__)
    args.add_argument("--depth", type=float, default=0.6,
                      help="luma factor inside the shadow")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    luma, cb, cr = sc.background(opts.width, opts.height, rng)
    size_x = max(4, opts.width // 4)
    out = sc.SceneWriter(opts.out, opts.width, opts.height, opts.frames)
    for frame in range(opts.frames):
        frame_luma = luma.copy()
        x0 = (2 * frame) % opts.width
        frame_luma[:, x0:x0 + size_x] *= opts.depth
        out.frame(sc.quantize(frame_luma, opts.noise, rng),
                  sc.quantize(sc.interleave(cb, cr), opts.chroma_noise, rng))
    out.close()


if __name__ == "__main__":
    main()
