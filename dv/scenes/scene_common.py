"""Shared helpers for the synthetic scenes."""

import argparse
import struct

import numpy as np

MAGIC = b"EGBS"
PIX_MAX = 1023
CHROMA_ZERO = 512


def parser(description):
    args = argparse.ArgumentParser(description=description)
    args.add_argument("--width", type=int, default=64)
    args.add_argument("--height", type=int, default=32)
    args.add_argument("--frames", type=int, default=16)
    args.add_argument("--noise", type=float, default=6.0)
    args.add_argument("--chroma-noise", type=float, default=2.0)
    args.add_argument("--seed", type=int, default=1)
    args.add_argument("--out", required=True)
    return args


def background(width, height, rng, level=480.0, swing=180.0):
    """Smooth texture with a chroma tint per quadrant."""
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    luma = (level + swing * np.sin(x / 7.0) * np.cos(y / 5.0)
            + rng.uniform(-40.0, 40.0, (height, width)))
    cb = CHROMA_ZERO + 60.0 * np.where(x < width / 2, 1.0, -1.0)
    cr = CHROMA_ZERO + 40.0 * np.where(y < height / 2, -1.0, 1.0)
    return luma, cb, cr


def interleave(cb, cr):
    """Cb on even x, Cr on odd x."""
    chroma = np.empty_like(cb)
    chroma[:, 0::2] = cb[:, 0::2]
    chroma[:, 1::2] = cr[:, 1::2]
    return chroma


def quantize(plane, noise, rng):
    if noise > 0:
        plane = plane + rng.normal(0.0, noise, plane.shape)
    return np.clip(np.rint(plane), 0, PIX_MAX).astype("<u2")


class SceneWriter:
    def __init__(self, path, width, height, frames):
        if width % 2:
            raise SystemExit("width must be even")
        self.file = open(path, "wb")
        self.file.write(MAGIC + struct.pack("<III", width, height, frames))
        self.width = width
        self.height = height
        self.left = frames

    def frame(self, luma, chroma):
        if self.left == 0:
            raise SystemExit("more frames than announced")
        assert luma.shape == (self.height, self.width)
        assert chroma.shape == (self.height, self.width)
        self.file.write(luma.astype("<u2").tobytes())
        self.file.write(chroma.astype("<u2").tobytes())
        self.left -= 1

    def close(self):
        if self.left:
            raise SystemExit("fewer frames than announced")
        self.file.close()


def scale_light(luma, cb, cr, factor):
    """Illumination change scales luma and the chroma offsets."""
    return (luma * factor, CHROMA_ZERO + (cb - CHROMA_ZERO) * factor,
            CHROMA_ZERO + (cr - CHROMA_ZERO) * factor)
