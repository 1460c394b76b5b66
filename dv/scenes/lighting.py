#!/usr/bin/env python3
"""Static scene with illumination steps at given frames."""

import numpy as np

import scene_common as sc


def main():
    args = sc.parser(__doc__)
    args.add_argument("--step", action="append", default=[],
                      help="FRAME:FACTOR, e.g. 8:1.3; factors multiply")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    luma, cb, cr = sc.background(opts.width, opts.height, rng, level=420.0,
                                 swing=120.0)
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
