#!/usr/bin/env python3
"""Scenes for the tracker bench, with expected gains from the fixed-point tracker model."""

import math
import random
import sys

import tracker_model
from tracker_model import GAIN_ONE, LINE_NONE


class Writer:
    def __init__(self, path):
        self.file = open(path, "w")
        self.tracker = tracker_model.Tracker()
        self.parity = 0
        self.results = []

    def config(self, en, maj, dead, lo, hi):
        self.parity ^= 1
        self.file.write(f"0 {self.parity} {en} {maj} {dead} {lo} {hi}\n")
        self.pending = dict(en=en, maj=maj, dead=dead, lo=lo, hi=hi)

    def sample(self, sof, eof, cut, stable, line, luma, mean, gap):
        self.file.write(f"1 {sof} {eof} {cut} {stable} {self.parity} {line} {luma} {mean} {gap}\n")
        self.tracker.feed(sof, eof, cut, stable, self.parity, line, luma, mean)

    def frame(self, samples, cut_line=None, label=""):
        """samples: list of (line, luma, mean, stable, gap)."""
        self.tracker.begin(self.pending)
        last = len(samples) - 1
        for index, (line, luma, mean, stable, gap) in enumerate(samples):
            sof = int(index == 0)
            eof = int(index == last and cut_line is None)
            stable = int(stable and 0 < luma < 1023 and 0 < mean < 1023)
            self.sample(sof, eof, 0, stable, line, luma, mean, gap)
        if cut_line is not None:
            self.sample(0, 0, 1, 0, cut_line, 0, 0, 0)
        expected = self.tracker.gains()
        self.file.write("2 {} {} {}\n".format(*expected))
        self.results.append((label, expected))
        return expected

    def close(self):
        self.file.write("3\n")
        self.file.close()


WIDTH = 256
HEIGHT = 96
NOISE = 6.0


def scene(writer, rng, name, light, walker=None, frames=None):
    """Emulate the engine's model of a textured floor under a lighting sequence."""
    floor = [[300 + 400 * ((x * 7 + y * 13) % 64) / 63 for x in range(WIDTH)] for y in range(HEIGHT)]
    model = [row[:] for row in floor]
    gains = (GAIN_ONE, LINE_NONE, LINE_NONE)
    seen = []
    for frame_index, level in enumerate(light):
        writer.config(1, 128, 328, 0x2000, 0x7FFF)
        samples = []
        for y in range(HEIGHT):
            rescale = gains[0] / GAIN_ONE
            for x in range(WIDTH):
                model[y][x] *= rescale
                mean = min(1023, int(round(model[y][x])))
                truth = floor[y][x] * level
                if walker and walker(frame_index, x, y):
                    truth = 200
                luma = min(1023, max(0, int(round(truth + rng.gauss(0, NOISE)))))
                samples.append((y, luma, mean, True, 0))
                model[y][x] += (luma - model[y][x]) / 16
        gains = writer.frame(samples, label=f"{name} frame {frame_index}")
        seen.append(gains[0])
    return seen


def uniform(count, luma, mean, line=0):
    return [(line, luma, mean, True, 0) for _ in range(count)]


def directed_frames(writer):
    """Boundaries of every exact comparison in the tracker rules."""
    wide = (0x0001, 0xFFFF)

    # a cut under a gain other than one starts the init line at the cut
    writer.config(1, 0, 0, 0x4001, 0x4001)
    expected = writer.frame(uniform(200, 666, 512), label="gain 4001")
    assert expected == (0x4001, LINE_NONE, LINE_NONE), expected
    writer.config(1, 0, 0, 0x0001, 0x6000)
    expected = writer.frame(uniform(200, 760, 500, line=60), cut_line=50, label="cut under 4001")
    assert expected == (0x6000, 50, LINE_NONE), expected
    writer.config(0, 0, 0, *wide)
    expected = writer.frame(uniform(150, 520, 400, line=10), cut_line=70, label="cut below, tracking off")
    assert expected == (GAIN_ONE, 70, 50), expected

    # cuts under a gain of one keep the lower of the two lines, and the fresh
    # line follows the init line the frame used
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(uniform(150, 500, 500, line=10), cut_line=30, label="cut above, gain one")
    assert expected == (GAIN_ONE, 70, 70), expected
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(uniform(150, 500, 500, line=80), cut_line=95, label="cut below, gain one")
    assert expected == (GAIN_ONE, 95, 70), expected
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(uniform(150, 500, 500, line=80), cut_line=95, label="cut at the line, gain one")
    assert expected == (GAIN_ONE, 95, 95), expected

    # a gain measured in a cut frame, then a cut above the init line under that gain
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(uniform(150, 700, 500, line=3), cut_line=5, label="gain from a cut frame")
    assert expected[0] != GAIN_ONE and expected[1:] == (95, 95), expected
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(uniform(100, 700, 500, line=1), cut_line=2, label="cut above, under a gain")
    assert expected[0] != GAIN_ONE and expected[1:] == (2, 95), expected
    writer.config(1, 0, 0, *wide)
    expected = writer.frame([], cut_line=0, label="cut before the first pixel")
    assert expected == (GAIN_ONE, 0, 2), expected

    # a complete frame clears the line, after which a cut under a gain of one sets none
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(uniform(100, 500, 500), label="complete")
    assert expected == (GAIN_ONE, LINE_NONE, 0), expected
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(uniform(100, 500, 500, line=10), cut_line=10, label="cut, nothing missed")
    assert expected == (GAIN_ONE, LINE_NONE, LINE_NONE), expected
    writer.config(1, 0, 0, 0xFFFF, 0xFFFF)
    expected = writer.frame(uniform(100, 700, 500, line=3), cut_line=4095, label="cut at the last line")
    assert expected == (0xFFFF, LINE_NONE, LINE_NONE), expected
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(uniform(100, 500, 500), cut_line=4094, label="cut under the format limit")
    assert expected == (GAIN_ONE, 4094, LINE_NONE), expected
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(uniform(100, 500, 500), label="back to one")
    assert expected == (GAIN_ONE, LINE_NONE, 4094), expected

    # quotient 21299.5 exactly, rounded to even
    tie = uniform(39, 666, 512) + uniform(25, 665, 512)
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(tie, label="divider tie")
    assert expected[0] == 21300, expected
    writer.config(1, 0, 21300 - 16384, *wide)
    expected = writer.frame(tie, label="upper dead band edge")
    assert expected[0] == 16384, expected
    writer.config(1, 0, 21300 - 16384 - 1, *wide)
    expected = writer.frame(tie, label="just past the upper edge")
    assert expected[0] == 21300, expected

    low = uniform(64, 358, 512)
    writer.config(1, 0, 0, *wide)
    low_gain = writer.frame(low, label="low ratio")[0]
    writer.config(1, 0, 16384 - low_gain, *wide)
    expected = writer.frame(low, label="lower dead band edge")
    assert expected[0] == 16384, expected
    writer.config(1, 0, 16384 - low_gain - 1, *wide)
    expected = writer.frame(low, label="just past the lower edge")
    assert expected[0] == low_gain, expected

    # majority exactly met, then missed by one pixel (200/800 is out of range)
    writer.config(1, 128, 0, *wide)
    expected = writer.frame(uniform(128, 650, 500) + uniform(128, 200, 800), label="majority met")
    assert expected[0] != 16384, expected
    writer.config(1, 128, 0, *wide)
    expected = writer.frame(uniform(127, 650, 500) + uniform(129, 200, 800), label="majority missed")
    assert expected[0] == 16384, expected

    # equal counts in two separate bins, the first to reach the count wins
    mixed = []
    for _ in range(50):
        mixed += uniform(1, 650, 500) + uniform(1, 400, 500)
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(mixed, label="tie, high bin first")
    assert expected[0] > 16384, expected
    mixed = []
    for _ in range(50):
        mixed += uniform(1, 400, 500) + uniform(1, 650, 500)
    writer.config(1, 0, 0, *wide)
    expected = writer.frame(mixed, label="tie, low bin first")
    assert expected[0] < 16384, expected

    # edge bins, where one neighbour does not exist
    writer.config(1, 0, 0, *wide)
    writer.frame(uniform(20, 650, 1000) + uniform(5, 660, 1000), label="bin 0")
    writer.config(1, 0, 0, *wide)
    writer.frame(uniform(20, 920, 600) + uniform(5, 900, 600), label="bin 39")

    # no stable pixel at all, and a frame of one out-of-range pixel
    writer.config(1, 0, 0, *wide)
    writer.frame([(0, 500, 500, False, 0)] * 10, label="nothing stable")
    writer.config(1, 0, 0, *wide)
    writer.frame(uniform(1, 100, 1000), label="out of range only")


def random_frames(writer, rng, count):
    for frame_index in range(count):
        en = int(rng.random() > 0.1)
        maj = rng.choice([0, 64, 128, 200, 255, rng.randrange(256)])
        dead = rng.choice([0, 1, 200, 328, rng.randrange(4096)])
        lo = rng.choice([0x2000, 0x3000, rng.randrange(1 << 16)])
        hi = rng.choice([0x7FFF, 0x5000, 0xFFFF, rng.randrange(1 << 16)])
        writer.config(en, maj, dead, lo, hi)
        size = rng.choice([1, 2, 5, 40, 300, 2000])
        center = rng.uniform(0.5, 1.9)
        spread = rng.choice([0.0, 0.01, 0.05, 0.3])
        samples = []
        lines = rng.randrange(1, 200)
        for index in range(size):
            mean = rng.randrange(0, 1024) if rng.random() < 0.05 else rng.randrange(1, 1023)
            if rng.random() < 0.2:
                luma = rng.randrange(0, 1024)
            else:
                luma = int(round(mean * center * math.exp(rng.gauss(0, spread))))
            luma = min(1023, max(0, luma))
            gap = 0 if rng.random() < 0.8 else rng.randrange(1, 4)
            samples.append((index * lines // size, luma, mean, rng.random() < 0.9, gap))
        cut_line = rng.randrange(0, 300) if rng.random() < 0.3 else None
        writer.frame(samples, cut_line, label=f"random {frame_index}")


def main():
    tracker_model.load(sys.argv[1])
    path = sys.argv[2]
    rng = random.Random(11)
    writer = Writer(path)
    checks = []

    static = scene(writer, rng, "static", [1.0] * 4)
    checks.append(("static gain is one", all(g == GAIN_ONE for g in static)))

    up = scene(writer, rng, "step +30%", [1.0, 1.0, 1.3, 1.3, 1.3])
    checks.append(("+30% followed in one frame", abs(up[2] / GAIN_ONE - 1.3) < 0.02
                   and up[0] == up[1] == up[3] == up[4] == GAIN_ONE))

    down = scene(writer, rng, "step -30%", [1.0, 1.0, 0.7, 0.7, 0.7])
    checks.append(("-30% followed in one frame", abs(down[2] / GAIN_ONE - 0.7) < 0.02
                   and down[0] == down[1] == down[3] == down[4] == GAIN_ONE))

    def walker(frame_index, x, y):
        left = (frame_index * 37) % WIDTH
        return (x - left) % WIDTH < WIDTH // 10

    walk = scene(writer, rng, "dark walker 10%", [1.0] * 4, walker=walker)
    checks.append(("dark walker moves no gain", all(g == GAIN_ONE for g in walk)))

    directed_frames(writer)
    random_frames(writer, rng, 400)
    writer.close()

    for label, gains in writer.results[:18]:
        print(f"{label}: gain {gains[0]:#06x} ({gains[0] / GAIN_ONE:.4f})")
    failed = [name for name, ok in checks if not ok]
    for name, ok in checks:
        print(f"{'PASS' if ok else 'FAIL'}: {name}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
