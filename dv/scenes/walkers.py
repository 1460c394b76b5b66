#!/usr/bin/env python3
"""Static background crossed by bright and dark rectangles."""

import numpy as np

import scene_common as sc


def main():
    args = sc.parser(__doc__)
    args.add_argument("--walkers", type=int, default=3)
    opts = args.parse_args()
    rng = np.random.default_rng(opts.seed)
    luma, cb, cr = sc.background(opts.width, opts.height, rng)
    size_x = max(4, opts.width // 6)
    size_y = max(4, opts.height // 4)
    walkers = []
    for index in range(opts.walkers):
        walkers.append({
            "x": rng.uniform(0, opts.width),
            "y": rng.uniform(0, opts.height - size_y),
            "speed": rng.uniform(1.0, 4.0) * (1 if index % 2 else -1),
            "luma": 900.0 if index % 2 else 120.0,
            "cb": rng.uniform(300, 700),
            "cr": rng.uniform(300, 700),
        })
    out = sc.SceneWriter(opts.out, opts.width, opts.height, opts.frames)
    for _ in range(opts.frames):
        frame_luma, frame_cb, frame_cr = luma.copy(), cb.copy(), cr.copy()
        for walker in walkers:
            x0 = int(walker["x"]) % opts.width
            y0 = int(walker["y"])
            x1 = min(opts.width, x0 + size_x)
            frame_luma[y0:y0 + size_y, x0:x1] = walker["luma"]
            frame_cb[y0:y0 + size_y, x0:x1] = walker["cb"]
            frame_cr[y0:y0 + size_y, x0:x1] = walker["cr"]
            walker["x"] += walker["speed"]
        out.frame(sc.quantize(frame_luma, opts.noise, rng),
                  sc.quantize(sc.interleave(frame_cb, frame_cr),
                              opts.chroma_noise, rng))
    out.close()


if __name__ == "__main__":
    main()
