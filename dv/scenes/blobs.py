#!/usr/bin/env python3
"""Static background under random blobs and speckle at a drawn foreground density."""

import numpy as np

import scene_common as sc


def main():
    args = sc.parser(__doc__)
    args.add_argument("--learn", type=int, default=3,
                      help="frames of plain background first")
    args.add_argument("--density-min", type=float, default=0.05)
    args.add_argument("--density-max", type=float, default=0.6)
    args.add_argument("--speckle", type=float, default=0.2,
                      help="share of the foreground spent on single pixels")
    args.add_argument("--empty-every", type=int, default=0,
                      help="every n-th frame after the learning frames is empty")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    luma, cb, cr = sc.background(opts.width, opts.height, rng)
    out = sc.SceneWriter(opts.out, opts.width, opts.height, opts.frames)
    for frame in range(opts.frames):
        cover = np.zeros((opts.height, opts.width), dtype=bool)
        index = frame - opts.learn
        empty = index < 0 or (opts.empty_every and index % opts.empty_every == 0)
        if not empty:
            density = rng.uniform(opts.density_min, opts.density_max)
            target = density * cover.size
            speckle = rng.random(cover.shape) < density * opts.speckle
            # blobs start anywhere, so some run off the frame edges
            while np.count_nonzero(cover | speckle) < target:
                x0 = int(rng.integers(-4, opts.width))
                y0 = int(rng.integers(-4, opts.height))
                w = int(rng.integers(2, max(3, opts.width // 4)))
                h = int(rng.integers(2, max(3, opts.height // 3)))
                cover[max(0, y0):max(0, y0 + h), max(0, x0):max(0, x0 + w)] = True
            cover |= speckle
        frame_luma = np.where(cover, np.where(luma > 500, 80.0, 960.0), luma)
        frame_cb = np.where(cover, 300.0, cb)
        frame_cr = np.where(cover, 720.0, cr)
        out.frame(sc.quantize(frame_luma, opts.noise, rng),
                  sc.quantize(sc.interleave(frame_cb, frame_cr),
                              opts.chroma_noise, rng))
    out.close()


if __name__ == "__main__":
    main()
