#!/usr/bin/env python3
"""Scene lit from dark to well past the long exposure's clip, under illumination steps."""

import numpy as np

import hdr_common as hc
import scene_common as sc


def main():
    args = hc.parser(__doc__)
    args.add_argument("--step", action="append", default=[],
                      help="FRAME:FACTOR, e.g. 8:1.3; factors multiply")
    args.add_argument("--bright", type=float, default=12.0,
                      help="radiance gain of the lit right part over the rest")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    luma, cb, cr = sc.background(opts.width, opts.height, rng, level=420.0, swing=120.0)

    # lit part over the right 40%, behind a soft edge that crosses the blend
    x = np.arange(opts.width, dtype=np.float64)
    ramp = np.clip((x / opts.width - 0.4) / 0.2, 0.0, 1.0)
    gain = 1.0 + (opts.bright - 1.0) * ramp[np.newaxis, :]
    luma, cb, cr = sc.scale_light(luma, cb, cr, gain)

    steps = {}
    for text in opts.step:
        frame, factor = text.split(":")
        steps[int(frame)] = float(factor)
    light = 1.0
    out = hc.PairWriter(opts.out, opts.width, opts.height, opts.frames)
    for frame in range(opts.frames):
        light *= steps.get(frame, 1.0)
        out.radiance(sc.scale_light(luma, cb, cr, light), opts, rng)
    out.close()


if __name__ == "__main__":
    main()
