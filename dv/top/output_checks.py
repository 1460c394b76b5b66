#!/usr/bin/env python3
"""Checks of a case's output video beside the comparison with the block model."""

import argparse
import math
import os
import sys

import numpy as np

MASK_MAGIC = 0x4D424745
VOID = 64 | (512 << 10)
CLASS_BG = 0
CLASS_SHADOW = 2
MARGIN_DB = 1.5
RESET_ALPHA = 0x0800
RESET_STRENGTH = 8


def case_keys(path):
    keys = {}
    with open(path) as file:
        for line in file:
            line = line.split("#", 1)[0]
            key, colon, value = line.partition(":")
            if colon and key.strip():
                keys.setdefault(key.strip(), []).append(value.strip())
    return keys


def number(keys, name, fallback):
    return int(keys[name][0], 0) if name in keys else fallback


def split_frames(words):
    """Frames from tuser, lines from tlast; beats before the first tuser are returned apart."""
    frames = []
    stray = 0
    line = []
    for word in words.tolist():
        if word & (1 << 24):
            if frames and line:
                frames[-1].append(line)
            frames.append([])
            line = []
        if not frames:
            stray += 1
            continue
        line.append(word & 0xFFFFF)
        if word & (1 << 25):
            frames[-1].append(line)
            line = []
    if frames and line:
        frames[-1].append(line)
    return frames, stray


def read_video(path):
    words = np.fromfile(path, dtype="<u4")
    output = (words >> 31).astype(bool)
    inputs, in_stray = split_frames(words[~output])
    outputs, out_stray = split_frames(words[output])
    return inputs, outputs, in_stray, out_stray


def read_masks(path):
    """Written classes of every complete model frame, by frame number."""
    masks = {}
    if not path or not os.path.exists(path):
        return masks
    data = open(path, "rb").read()
    at = 0
    while at < len(data):
        magic, frame, width, height, _ = np.frombuffer(data, "<u4", 5, at)
        if magic != MASK_MAGIC:
            raise SystemExit(f"{path}: bad record at byte {at}")
        at += 20
        pixels = int(width) * int(height)
        masks[int(frame)] = np.frombuffer(data, np.uint8, pixels, at + pixels).reshape(
            int(height), int(width))
        at += 2 * pixels
    return masks


def planes(frame):
    """Y and C of a frame whose lines all have one length."""
    if len({len(line) for line in frame}) != 1:
        raise ValueError("lines of different lengths")
    data = np.array(frame, dtype=np.int64)
    return data & 0x3FF, (data >> 10) & 0x3FF


def output_shape_errors(outputs):
    errors = []
    for index, frame in enumerate(outputs):
        lengths = {len(line) for line in frame}
        if len(lengths) > 1:
            errors.append(f"output frame {index}: lines of {sorted(lengths)} beats")
    return errors


class Checker:
    def __init__(self, opts):
        self.keys = case_keys(opts.case)
        self.scenes = opts.scenes
        self.inputs, self.outputs, in_stray, out_stray = read_video(opts.video)
        self.masks = read_masks(opts.mask)
        self.color = number(self.keys, "color", 1) != 0
        self.strength = number(self.keys, "denoise", RESET_STRENGTH)
        self.alpha = number(self.keys, "alpha", RESET_ALPHA)
        self.errors = output_shape_errors(self.outputs)
        if out_stray:
            self.errors.append(f"{out_stray} output beats before the first tuser")
        if in_stray:
            self.errors.append(f"{in_stray} input beats before the first tuser")
        if len(self.outputs) != len(self.inputs):
            self.errors.append(f"{len(self.outputs)} output frames for {len(self.inputs)} input "
                               "frames")
        print(f"  video dump: {len(self.inputs)} input frames, {len(self.outputs)} output frames, "
              f"{len(self.masks)} mask frames")

    def fail(self, text):
        self.errors.append(text)

    def pairs(self, first=0):
        for index in range(first, min(len(self.inputs), len(self.outputs))):
            yield index, self.inputs[index], self.outputs[index]

    # output equals input, padding where the input line was short
    def identity(self, options):
        plane = options.get("plane", "all")
        if plane not in ("all", "chroma"):
            self.fail(f"identity: unknown plane {plane}")
            return
        mask = 0xFFFFF if plane == "all" else 0xFFC00
        compared = padded = wrong = 0
        for index, source, sent in self.pairs():
            if len(sent) != len(source):
                self.fail(f"identity: frame {index} has {len(sent)} output lines, "
                          f"{len(source)} input lines")
            for y, line in enumerate(sent):
                given = source[y] if y < len(source) else []
                for x, data in enumerate(line):
                    expected = given[x] if x < len(given) else VOID
                    padded += x >= len(given)
                    compared += x < len(given)
                    if (data ^ expected) & mask:
                        if wrong < 5:
                            self.fail(f"identity: frame {index} ({x},{y}) sent 0x{data:05x}, "
                                      f"input 0x{expected:05x}")
                        wrong += 1
        what = "Y and C" if plane == "all" else "C"
        print(f"  identity of {what}: {compared} pixels compared with their input beats, "
              f"{padded} padding, {wrong} different")
        if compared == 0:
            self.fail("identity: no pixel compared")
        if wrong:
            self.fail(f"identity: {wrong} pixels differ from their input")

    # output noise on converged background against the scene's noise-free planes
    def noise(self, options):
        first = int(options["from"])
        means = np.load(os.path.join(self.scenes, options["means"] + ".npz"))
        mean_luma, mean_chroma = means["luma"], means["chroma"]
        sums = {"luma": [0.0, 0.0, 0], "chroma": [0.0, 0.0, 0]}
        frames = not_bg = 0
        for index, source, sent in self.pairs(first):
            if index not in self.masks:
                self.fail(f"noise: no mask of frame {index}")
                continue
            classes = self.masks[index]
            try:
                in_y, in_c = planes(source)
                out_y, out_c = planes(sent)
            except ValueError as error:
                self.fail(f"noise: frame {index}: {error}")
                continue
            if in_y.shape != mean_luma.shape or out_y.shape != mean_luma.shape:
                self.fail(f"noise: frame {index} is {out_y.shape}, scene {mean_luma.shape}")
                continue
            background = classes == CLASS_BG
            frames += 1
            not_bg += int(np.count_nonzero(~background))
            for name, given, out, mean in (("luma", in_y, out_y, mean_luma),
                                           ("chroma", in_c, out_c, mean_chroma)):
                sums[name][0] += float(np.sum((given - mean)[background] ** 2))
                sums[name][1] += float(np.sum((out - mean)[background] ** 2))
                sums[name][2] += int(np.count_nonzero(background))
        a = self.alpha / 65536.0
        target = 10.0 * math.log10(a / (2.0 - a))
        print(f"  noise: alpha 0x{self.alpha:04x}, strength {self.strength}, frames {first} to "
              f"{first + frames - 1}, {not_bg} pixels not background left out, target "
              f"{target:.2f} dB within {MARGIN_DB} dB")
        for name in ("luma", "chroma") if self.color else ("luma",):
            power_in, power_out, samples = sums[name]
            if samples == 0 or power_in == 0.0:
                self.fail(f"noise: no {name} sample measured")
                continue
            figure = 10.0 * math.log10(power_out / power_in) if power_out > 0 else -math.inf
            verdict = "pass" if abs(figure - target) <= MARGIN_DB else "MISS"
            print(f"  noise {'color' if self.color else 'mono'} {name}: input {power_in / samples:.2f} "
                  f"LSB2, output {power_out / samples:.3f} LSB2, {figure:.2f} dB over {samples} "
                  f"samples  {verdict}")
            if verdict != "pass":
                self.fail(f"noise: {name} {figure:.2f} dB, target {target:.2f} +- {MARGIN_DB} dB")

    # pixels of a region sent within TH of their input
    def within(self, options):
        threshold = 2 * self.strength
        first = int(options.get("from", 0))
        columns = None
        if "columns" in options:
            low, high = (int(value) for value in options["columns"].split(":"))
            columns = (low, high)
        by_class = options.get("class")
        if (columns is None) == (by_class is None):
            self.fail("within: give columns or class")
            return
        if by_class not in (None, "shadow"):
            self.fail(f"within: unknown class {by_class}")
            return
        pixels = over = frames = 0
        worst = 0
        for index, source, sent in self.pairs(first):
            try:
                in_y, in_c = planes(source)
                out_y, out_c = planes(sent)
            except ValueError as error:
                self.fail(f"within: frame {index}: {error}")
                continue
            if in_y.shape != out_y.shape:
                self.fail(f"within: frame {index} input {in_y.shape}, output {out_y.shape}")
                continue
            if columns is not None:
                region = np.zeros(in_y.shape, dtype=bool)
                region[:, columns[0]:columns[1] + 1] = True
            else:
                if index not in self.masks:
                    continue
                region = self.masks[index] == CLASS_SHADOW
            frames += 1
            offset = np.abs(out_y - in_y)
            if self.color:
                offset = np.maximum(offset, np.abs(out_c - in_c))
            offset = offset[region]
            pixels += offset.size
            over += int(np.count_nonzero(offset > threshold))
            if offset.size:
                worst = max(worst, int(offset.max()))
        where = f"columns {columns[0]} to {columns[1]}" if columns else "shadow-class pixels"
        print(f"  within: {where}, {pixels} pixels in {frames} frames from frame {first}, "
              f"TH {threshold}, worst offset {worst}, {over} beyond TH")
        if pixels == 0:
            self.fail(f"within: no pixel among the {where}")
        if over:
            self.fail(f"within: {over} pixels of the {where} sent beyond TH {threshold}")


def main():
    args = argparse.ArgumentParser(description=__doc__)
    args.add_argument("--case", required=True)
    args.add_argument("--scenes", required=True)
    args.add_argument("--video", required=True)
    args.add_argument("--mask", default="")
    opts = args.parse_args()
    checker = Checker(opts)
    checks = checker.keys.get("output_check", [])
    if not checks:
        checker.fail("the case names no output_check")
    for text in checks:
        words = text.split()
        options = dict(word.split("=", 1) for word in words[1:] if "=" in word)
        method = {"identity": checker.identity, "noise": checker.noise,
                  "within": checker.within}.get(words[0] if words else "")
        if method is None:
            checker.fail(f"unknown output_check {text}")
            continue
        method(options)
    for text in checker.errors:
        print(f"ERROR {text}")
    print(f"output check: {'FAIL' if checker.errors else 'PASS'}")
    return 1 if checker.errors else 0


if __name__ == "__main__":
    sys.exit(main())
