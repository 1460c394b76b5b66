#!/usr/bin/env python3
"""Frames right after reset for the tracker reset bench, with expected gains from the fixed-point tracker model."""

import random
import sys

import tracker_model
from tracker_model import BINS, CENTER, GAIN_ONE
from tracker_stim import Writer

OUTSIDE = (200, 800)
WIDE = (0x0001, 0xFFFF)
STABLE_PAIRS = {}


def stable_pairs():
    """Every (luma, mu0) pair of 1 to 1022 by the histogram bin it lands in."""
    logs = [tracker_model.log_value(value) for value in range(1024)]
    groups = {}
    for luma in range(1, 1023):
        for mean in range(1, 1023):
            index = ((logs[luma] - logs[mean]) >> 5) + CENTER
            if 0 <= index < BINS:
                groups.setdefault(index, []).append((luma, mean))
    return groups


def edge_frame(rng, peak_bin, total):
    """Stable pixels in bins peak_bin - 1 to peak_bin + 1, one each, the rest outside the histogram.

    The pixel of peak_bin comes first, so that bin is the fullest, and the majority is met with nothing
    to spare. A stray sample counted ahead of the frame takes the fullest bin when it lands elsewhere, or
    only adds to N, and the majority then fails. One that lands in peak_bin passes it, so the pixel of
    peak_bin + 1 is given a large mu0 and the highest ratio of its bin, which moves the peak's ratio away
    from any that a stray sample of peak_bin could have.
    """
    def light(index):
        return min(STABLE_PAIRS[index], key=lambda pair: (pair[1], rng.random()))

    heavy = max(STABLE_PAIRS[peak_bin + 1], key=lambda pair: (pair[1] >= 900, pair[0] / pair[1]))
    rest = [light(peak_bin - 1), heavy] + [OUTSIDE] * (total - 3)
    rng.shuffle(rest)
    cfg = dict(en=1, maj=768 // total, dead=0, lo=WIDE[0], hi=WIDE[1])
    assert 256 * 3 == cfg["maj"] * total
    return [light(peak_bin)] + rest, cfg


def run_edge_frame(writer, rng, peak_bin, total, stray):
    """One edge frame. Its last pixel is not stable and leaves stray in the tracker's input register."""
    pairs, cfg = edge_frame(rng, peak_bin, total)
    unchanged, missed = tracker_model.stray_escapes(cfg, pairs)
    assert missed == 0, f"bin {peak_bin}: {missed} stray samples leave the gain unchanged"
    writer.config(cfg["en"], cfg["maj"], cfg["dead"], cfg["lo"], cfg["hi"])
    samples = [(0, luma, mean, True, rng.choice([0, 0, 0, 2])) for luma, mean in pairs]
    samples.append((1, stray[0], stray[1], False, 0))
    expected = writer.frame(samples, label=f"edge frame at bin {peak_bin}")
    assert expected[0] != GAIN_ONE and expected[0] == unchanged, (expected, unchanged)
    return expected


def reset(writer):
    writer.file.write("4\n")
    writer.tracker.reset()


def main():
    tracker_model.load(sys.argv[1])
    STABLE_PAIRS.update(stable_pairs())
    path = sys.argv[2]
    rng = random.Random(5)
    writer = Writer(path)

    # stray values left before each later reset: the corners, outside, and pixels of the next frame's bins
    strays = [(0, 0), (1023, 1023), (0, 1023), (1023, 0), OUTSIDE]
    peaks = [32, 3, 10, 16, 25, 36, 32, 3, 10, 16, 25, 36]
    for step in range(len(strays), len(peaks) - 1):
        follower = peaks[step + 1]
        index = follower if step % 2 else rng.choice([follower - 2, follower - 1, follower + 1, follower + 2])
        strays.append(rng.choice(STABLE_PAIRS[index]))

    # the last edge frame is followed by no reset
    strays.append(OUTSIDE)

    # the first frame starts from the power-up state, every later one from a reset in between
    frames = 0
    for step, peak_bin in enumerate(peaks):
        if step:
            reset(writer)
        total = rng.choice([48, 64, 96])
        run_edge_frame(writer, rng, peak_bin, total, strays[step])
        frames += 1

    # a plain frame after the last one, without a reset
    writer.config(1, 0, 0, *WIDE)
    writer.frame([(0, 650, 500, True, 0)] * 8, label="frame without reset")
    frames += 1

    writer.file.write(f"3 {frames} {len(peaks) - 1}\n")
    writer.file.close()
    for label, gains in writer.results:
        print(f"{label}: gain {gains[0]:#06x}")


if __name__ == "__main__":
    main()
