"""Shared helpers for the two-exposure scenes of the HDR merge."""

import numpy as np

import scene_common as sc


def parser(description):
    args = sc.parser(description)
    args.add_argument("--ratio", type=float, default=16.0,
                      help="exposure ratio of long to short")
    return args


def short_path(path):
    """NAME.raw holds the long exposure and NAME.short.raw the short one."""
    if path.endswith(".raw"):
        return path[:-len(".raw")] + ".short.raw"
    return path + ".short"


def expose(luma, cb, cr, scale, opts, rng):
    """One exposure of a radiance image given in long-exposure code units.

    The chroma planes are offsets from neutral in the same units, so they
    shrink with the exposure like the luma.
    """
    chroma = sc.interleave(cb, cr) - sc.CHROMA_ZERO
    return (sc.quantize(luma * scale, opts.noise, rng),
            sc.quantize(sc.CHROMA_ZERO + chroma * scale, opts.chroma_noise, rng))


class PairWriter:
    def __init__(self, path, width, height, frames):
        self.long = sc.SceneWriter(path, width, height, frames)
        self.short = sc.SceneWriter(short_path(path), width, height, frames)

    def radiance(self, long_planes, opts, rng, short_planes=None):
        """Both exposures of a frame; short_planes is the scene as the short
        exposure saw it, when something moved between the two."""
        if short_planes is None:
            short_planes = long_planes
        self.long.frame(*expose(*long_planes, 1.0, opts, rng))
        self.short.frame(*expose(*short_planes, 1.0 / opts.ratio, opts, rng))

    def codes(self, long_luma, long_chroma, short_luma, short_chroma):
        self.long.frame(long_luma, long_chroma)
        self.short.frame(short_luma, short_chroma)

    def close(self):
        self.long.close()
        self.short.close()
