#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>

#include "Vegb_tracker.h"
#include "egb_layout.h"
#include "egb_model.h"
#include "egb_scene.h"
#include "verilated.h"

namespace {

using egb::Layout;
using egb::Packed;

template <std::size_t N>
void write_port(VlWide<N>& port, const Packed& value) {
  for (std::size_t i = 0; i < N; ++i) {
    port[i] = i < value.words().size() ? value.words()[i] : 0;
  }
}
template <std::size_t N>
Packed read_port(const VlWide<N>& port, int width) {
  Packed value(width);
  for (std::size_t i = 0; i < value.words().size() && i < N; ++i) {
    value.words()[i] = port[i];
  }
  return value;
}

class Bench {
 public:
  Bench(uint64_t seed, int frames) : rng_(seed), seed_(seed), frames_(frames) {}
  int run();

 private:
  void tick();
  void send(const egb::TrackSample& sample);
  void idle_cycles(int count);
  egb::Config random_config();
  void write_snap(bool parity, const egb::Config& cfg);

  egb::Rng rng_;
  uint64_t seed_;
  int frames_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vegb_tracker> dut_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  int failures_ = 0;
};

void Bench::tick() {
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);
  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);
  if (context_->gotError()) {
    context_->gotError(false);
    ++failures_;
    std::printf("FAIL seed %" PRIu64 " cycle %" PRIu64
                ": bound checker assertion failed (message above)\n",
                seed_, cycle_);
  }
  ++cycle_;
}

void Bench::send(const egb::TrackSample& s) {
  const Layout& l = egb::sample_layout();
  Packed v(l.width());
  v.set(l, "sof", s.sof);
  v.set(l, "eof", s.eof);
  v.set(l, "cut", s.cut);
  v.set(l, "stable", s.stable);
  v.set(l, "parity", s.parity);
  v.set(l, "line", s.line);
  v.set(l, "luma", s.luma);
  v.set(l, "mu0", s.mu0);
  dut_->eng_trk_valid = 1;
  dut_->eng_trk_sample = v.low64();
  tick();
  dut_->eng_trk_valid = 0;
}

void Bench::idle_cycles(int count) {
  for (int i = 0; i < count; ++i) tick();
}

egb::Config Bench::random_config() {
  egb::Config c = egb::default_config();
  c.track_en = rng_.below(8) != 0;
  if (rng_.below(2)) {
    c.track_dead = rng_.below(4) == 0 ? 0 : rng_.below(0x800);
    c.track_clamp_lo = rng_.below(0x4001);
    c.track_clamp_hi = 0x4000 + rng_.below(0xC000);
    c.track_majority = rng_.below(256);
  }
  if (rng_.below(16) == 0) {
    // out of the software contract, the clamp still has one answer
    c.track_clamp_lo = rng_.below(65536);
    c.track_clamp_hi = rng_.below(65536);
  }
  return c;
}

void Bench::write_snap(bool parity, const egb::Config& c) {
  const Layout& cfg = egb::cfg_layout();
  const Layout& snap = egb::snap_layout();
  const int width = snap.width();
  Packed both = read_port(dut_->eng_snap, 2 * width);
  const int base = parity * width + snap.lsb("cfg");
  for (int i = 0; i < width; i += 32) {
    both.set(parity * width + i, std::min(32, width - i), rng_.next());
  }
  auto put = [&](const char* name, uint64_t field) {
    both.set(base + cfg.lsb(name), cfg.field_width(name), field);
  };
  put("track_en", c.track_en);
  put("track_dead", c.track_dead);
  put("track_clamp_lo", c.track_clamp_lo);
  put("track_clamp_hi", c.track_clamp_hi);
  put("track_majority", c.track_majority);
  write_port(dut_->eng_snap, both);
}

int Bench::run() {
  context_ = std::make_unique<VerilatedContext>();
  context_->fatalOnError(false);
  dut_ = std::make_unique<Vegb_tracker>(context_.get());
  egb::TrackerModel model;
  model.reset();

  dut_->rst_n = 0;
  dut_->eng_trk_valid = 0;
  idle_cycles(4);
  dut_->rst_n = 1;
  idle_cycles(3);

  const Layout& gain_layout = egb::gain_layout();
  uint64_t samples = 0;
  int applied = 0;
  int init_lines = 0;
  int kept_lines = 0;
  int fresh_lines = 0;
  for (int f = 0; f < frames_; ++f) {
    const bool parity = f & 1;
    egb::Config cfg = random_config();
    // exact ratios put the quotient on the dead band's edge
    const bool exact = rng_.below(8) == 0;
    const uint32_t quarters = 3 + rng_.below(4);
    if (exact) {
      cfg.track_en = true;
      cfg.track_majority = 0;
      cfg.track_clamp_lo = 0;
      cfg.track_clamp_hi = 0xFFFF;
      const uint32_t offset = quarters > 4 ? (quarters - 4) * 4096
                                           : (4 - quarters) * 4096;
      cfg.track_dead = offset + rng_.below(3) - 1;
      if (offset == 0) cfg.track_dead = rng_.below(2);
    }
    write_snap(parity, cfg);
    model.begin_frame(cfg);

    // a scene: a share of pixels follow one ratio, the rest scatter
    const uint32_t width = 2 + 2 * rng_.below(40);
    const uint32_t height = 1 + rng_.below(6);
    const uint32_t total = width * height;
    uint32_t last = total - 1;
    const bool cut = total > 1 && rng_.below(4) == 0;
    if (cut) last = rng_.below(total - 1);
    const double ratio = rng_.below(3) == 0 ? 1.0 : 0.6 + 0.9 * rng_.uniform();
    const uint32_t follow = rng_.below(101);
    for (uint32_t i = 0; i <= last; ++i) {
      egb::TrackSample s;
      s.parity = parity;
      s.sof = i == 0;
      s.eof = i == total - 1;
      s.line = i / width;
      s.mu0 = 1 + rng_.below(1022);
      if (exact) {
        s.mu0 = 4 * (1 + rng_.below(150));
        s.luma = s.mu0 / 4 * quarters;
      } else if (rng_.below(100) < follow) {
        double luma = s.mu0 * ratio + 3.0 * rng_.gauss();
        s.luma = egb::StaticScene::quantize(luma);
      } else {
        s.luma = rng_.below(1024);
      }
      s.stable = rng_.below(10) != 0 && s.luma != 0 && s.luma != 1023 &&
                 s.mu0 != 0 && s.mu0 != 1023;
      if (exact) {
        s.stable = true;
      } else if (rng_.below(50) == 0) {
        // unstable samples carry values outside the log table's range
        s.stable = false;
        s.luma = rng_.below(2) ? 0 : 1023;
      }
      model.feed(s);
      send(s);
      ++samples;
      if (rng_.below(6) == 0) idle_cycles(1 + rng_.below(3));
    }
    uint32_t cut_line = egb::kNoInitLine;
    if (cut) {
      egb::TrackSample marker;
      marker.cut = true;
      marker.parity = parity;
      const uint32_t line = last / width;
      marker.line = (last % width == width - 1) ? line + 1 : line;
      cut_line = marker.line;
      model.feed(marker);
      send(marker);
    }

    // the gains of the frame
    int wait = 0;
    while (dut_->trk_eng_ready && wait < 4) {
      tick();
      ++wait;
    }
    ++checks_;
    if (dut_->trk_eng_ready) {
      ++failures_;
      std::printf("FAIL seed %" PRIu64 " frame %d: trk_eng_ready stayed high\n",
                  seed_, f);
    }
    wait = 0;
    while (!dut_->trk_eng_ready && wait < 400) {
      tick();
      ++wait;
    }
    ++checks_;
    if (!dut_->trk_eng_ready) {
      ++failures_;
      std::printf("FAIL seed %" PRIu64 " frame %d: trk_eng_ready stayed low\n",
                  seed_, f);
    }
    Packed value(gain_layout.width());
    value.from64(dut_->trk_eng_gain);
    egb::Gain seen;
    seen.gain = value.get(gain_layout, "gain");
    seen.init_line = value.get(gain_layout, "init_line");
    seen.fresh_line = value.get(gain_layout, "fresh_line");
    const egb::Gain expected = model.gain();
    if (expected.gain != egb::kGainOne) ++applied;
    if (expected.init_line != egb::kNoInitLine) ++init_lines;
    if (expected.fresh_line < expected.init_line) ++fresh_lines;
    // a cut under a gain of one that kept the line of an earlier cut
    if (cut && expected.init_line != egb::kNoInitLine &&
        expected.init_line != cut_line) {
      ++kept_lines;
    }
    checks_ += 2;
    if (!(seen == expected) || dut_->trk_regs_gain != expected.gain) {
      ++failures_;
      if (failures_ <= 10) {
        std::printf(
            "FAIL seed %" PRIu64 " frame %d (%ux%u, %s after %u samples, "
            "ratio %.3f, %u%% follow, track_en %d dead %04x clamp %04x..%04x "
            "majority %u): expected gain %04x init line %u fresh line %u, "
            "seen %04x init line %u fresh line %u regs %04x\n",
            seed_, f, width, height, cut ? "cut" : "complete", last + 1, ratio,
            follow, cfg.track_en, cfg.track_dead, cfg.track_clamp_lo,
            cfg.track_clamp_hi, cfg.track_majority, expected.gain,
            expected.init_line, expected.fresh_line, seen.gain,
            seen.init_line, seen.fresh_line,
            static_cast<unsigned>(dut_->trk_regs_gain));
      }
    }
    idle_cycles(static_cast<int>(rng_.below(3)));
  }
  dut_->final();
  std::printf("tracker model seed %" PRIu64 ": %d frames, %" PRIu64
              " samples, %d gains other than one, %d init lines, %d kept from an"
              " earlier cut, %d fresh lines below the init line, %" PRIu64
              " checks, %d failures\n",
              seed_, frames_, samples, applied, init_lines, kept_lines,
              fresh_lines, checks_, failures_);
  if (applied == 0 || init_lines == 0 || kept_lines == 0 || fresh_lines == 0) {
    std::printf("FAIL: the stimulus reached no applied gain, no init line, no"
                " init line kept from an earlier cut or no fresh line below"
                " the init line\n");
    return 1;
  }
  return failures_ == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int frames = 300;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) {
      seed = std::strtoull(argv[i] + 6, nullptr, 0);
    }
    if (std::strncmp(argv[i], "+frames=", 8) == 0) {
      frames = std::atoi(argv[i] + 8);
    }
  }
  Bench bench(seed, frames);
  return bench.run();
}
