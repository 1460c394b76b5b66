#!/usr/bin/env python3
"""Static scene of flat chroma whose Cb level steps once and stays."""

import numpy as np

import scene_common as sc


def main():
    args = sc.parser(__doc__)
    args.add_argument("--cb", type=float, default=sc.CHROMA_ZERO)
    args.add_argument("--cr", type=float, default=sc.CHROMA_ZERO)
    args.add_argument("--step", default=None,
                      help="FRAME:LEVEL, the Cb level from that frame on")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    luma, _, _ = sc.background(opts.width, opts.height, rng)
    step_frame, step_level = opts.frames, opts.cb
    if opts.step:
        frame, level = opts.step.split(":")
        step_frame, step_level = int(frame), float(level)

    shape = (opts.height, opts.width)
    out = sc.SceneWriter(opts.out, opts.width, opts.height, opts.frames)
    for frame in range(opts.frames):
        cb_level = step_level if frame >= step_frame else opts.cb
        cb = np.full(shape, cb_level)
        cr = np.full(shape, opts.cr)
        out.frame(sc.quantize(luma, opts.noise, rng),
                  sc.quantize(sc.interleave(cb, cr), opts.chroma_noise, rng))
    out.close()


if __name__ == "__main__":
    main()
