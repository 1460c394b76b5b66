#!/usr/bin/env python3
"""Grey textured floor on which a box is put down at one frame and left."""

import numpy as np

import scene_common as sc


def main():
    args = sc.parser(__doc__)
    args.add_argument("--at", type=int, required=True,
                      help="first frame with the box")
    args.add_argument("--box", type=int, nargs=4, required=True,
                      metavar=("X0", "Y0", "X1", "Y1"),
                      help="inclusive corners, X0 even and X1 odd")
    args.add_argument("--box-luma", type=float, default=None,
                      help="flat luma of the box; the floor's own luma if left out")
    args.add_argument("--box-cb", type=float, default=sc.CHROMA_ZERO)
    args.add_argument("--box-cr", type=float, default=sc.CHROMA_ZERO)
    opts = args.parse_args()
    x0, y0, x1, y1 = opts.box
    if x0 % 2 or not x1 % 2:
        raise SystemExit("the box must cover whole pairs")
    rng = np.random.default_rng(opts.seed)
    luma, _, _ = sc.background(opts.width, opts.height, rng, level=500.0,
                               swing=100.0)
    cb = np.full_like(luma, sc.CHROMA_ZERO)
    cr = np.full_like(luma, sc.CHROMA_ZERO)

    placed_luma = luma.copy()
    placed_cb = cb.copy()
    placed_cr = cr.copy()
    if opts.box_luma is not None:
        placed_luma[y0:y1 + 1, x0:x1 + 1] = opts.box_luma
    placed_cb[y0:y1 + 1, x0:x1 + 1] = opts.box_cb
    placed_cr[y0:y1 + 1, x0:x1 + 1] = opts.box_cr

    out = sc.SceneWriter(opts.out, opts.width, opts.height, opts.frames)
    for frame in range(opts.frames):
        if frame >= opts.at:
            frame_luma, frame_cb, frame_cr = placed_luma, placed_cb, placed_cr
        else:
            frame_luma, frame_cb, frame_cr = luma, cb, cr
        out.frame(sc.quantize(frame_luma, opts.noise, rng),
                  sc.quantize(sc.interleave(frame_cb, frame_cr),
                              opts.chroma_noise, rng))
    out.close()


if __name__ == "__main__":
    main()
