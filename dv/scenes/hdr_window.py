#!/usr/bin/env python3
"""Room with a bright window that clips the long exposure, crossed by a walker."""

import numpy as np

import hdr_common as hc
import scene_common as sc


def window_weight(width, height, box, edge):
    """1 inside the window, falling to 0 over edge pixels at its border."""
    x0, y0, x1, y1 = box
    y, x = np.mgrid[0:height, 0:width]
    inside = np.minimum(np.minimum(x - x0, x1 - 1 - x), np.minimum(y - y0, y1 - 1 - y))
    return np.clip((inside + 1) / edge, 0.0, 1.0)


def main():
    args = hc.parser(__doc__)
    args.add_argument("--window", type=float, default=6000.0,
                      help="window radiance in long-exposure codes")
    args.add_argument("--sun", type=float, default=20000.0,
                      help="radiance of a spot in the window that clips both exposures")
    args.add_argument("--walker", type=float, default=800.0,
                      help="walker radiance, inside the blend of the reset knee")
    args.add_argument("--shift", type=int, default=2,
                      help="pixels the walker moves between the long and the short exposure")
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    width, height = opts.width, opts.height

    luma, cb, cr = sc.background(width, height, rng, level=420.0, swing=150.0)
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    box = (width * 3 // 8, height // 8, width * 5 // 8, height * 5 // 8)
    weight = window_weight(width, height, box, max(3, min(width, height) // 8))
    glow = opts.window * (1.0 + 0.25 * np.sin(x / 5.0 + y / 3.0))
    luma = luma * (1.0 - weight) + glow * weight
    cb = cb + 0.10 * glow * weight
    cr = cr - 0.05 * glow * weight
    sun = max(1, min(width, height) // 16)
    sun_x, sun_y = (box[0] + box[2]) // 2, (box[1] + box[3]) // 2
    luma[sun_y:sun_y + sun, sun_x:sun_x + sun] = opts.sun

    size_x = max(4, width // 6) & ~1
    size_y = max(4, height // 4)
    top = height * 3 // 8
    body = opts.walker + rng.uniform(-60.0, 60.0, (size_y, size_x))
    travel = (width + size_x) / max(1, opts.frames - 1)

    def place(planes, left):
        frame_luma, frame_cb, frame_cr = (plane.copy() for plane in planes)
        first, last = max(0, left), min(width, left + size_x)
        if first < last:
            cols = slice(first - left, last - left)
            frame_luma[top:top + size_y, first:last] = body[:, cols]
            frame_cb[top:top + size_y, first:last] = sc.CHROMA_ZERO - 80.0
            frame_cr[top:top + size_y, first:last] = sc.CHROMA_ZERO + 100.0
        return frame_luma, frame_cb, frame_cr

    out = hc.PairWriter(opts.out, width, height, opts.frames)
    for frame in range(opts.frames):
        left = int(round(frame * travel)) - size_x
        out.radiance(place((luma, cb, cr), left), opts, rng,
                     short_planes=place((luma, cb, cr), left + opts.shift))
    out.close()


if __name__ == "__main__":
    main()
