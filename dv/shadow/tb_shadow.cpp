#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_shadow_top.h"
#include "verilated.h"

namespace {

constexpr int kCharsPerPixel = 17;
// the input skid buffer takes two beats of a frame while the previous frame drains
constexpr long kHeldBeat = 2;

struct Pixel {
  uint8_t fg = 0;
  uint8_t pad = 0;
  uint16_t luma = 0;
  uint16_t chroma = 0;
  uint16_t mu = 0;
  uint16_t cb = 0;
  uint16_t cr = 0;
  uint8_t expect_fg = 0;
  uint8_t expect_shadow = 0;
};

struct Frame {
  int width = 0;
  int height = 0;
  int color = 0;
  int enable = 0;
  int lo = 0;
  int hi = 0;
  int limit = 0;
  long cut_at = -1;
  std::vector<Pixel> pixels;

  long sent_before_cut() const { return std::max(0L, cut_at - width - 1); }
};

unsigned hex_field(const std::string& text, std::size_t at, int digits) {
  unsigned value = 0;
  for (int i = 0; i < digits; ++i) {
    const char c = text[at + i];
    value <<= 4;
    if (c >= '0' && c <= '9') {
      value |= c - '0';
    } else if (c >= 'a' && c <= 'f') {
      value |= c - 'a' + 10;
    } else {
      throw std::runtime_error("bad hex digit");
    }
  }
  return value;
}

bool read_frames(const std::string& path, std::vector<Frame>& frames) {
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "cannot open %s\n", path.c_str());
    return false;
  }
  std::string line;
  try {
    while (std::getline(in, line)) {
      if (line.empty()) continue;
      std::istringstream header(line);
      std::string tag;
      Frame frame;
      header >> tag >> frame.width >> frame.height >> frame.color >> frame.enable >> frame.lo >>
          frame.hi >> frame.limit >> frame.cut_at;
      if (tag != "frame" || header.fail() || frame.width < 2 || frame.height < 2) {
        std::fprintf(stderr, "bad frame header: %s\n", line.c_str());
        return false;
      }
      frame.pixels.resize(static_cast<std::size_t>(frame.width) * frame.height);
      for (int y = 0; y < frame.height; ++y) {
        if (!std::getline(in, line) ||
            line.size() != static_cast<std::size_t>(frame.width) * kCharsPerPixel) {
          std::fprintf(stderr, "bad row %d of frame %zu\n", y, frames.size());
          return false;
        }
        for (int x = 0; x < frame.width; ++x) {
          const std::size_t at = static_cast<std::size_t>(x) * kCharsPerPixel;
          Pixel& p = frame.pixels[static_cast<std::size_t>(y) * frame.width + x];
          const unsigned flags = hex_field(line, at, 1);
          p.fg = flags & 1;
          p.pad = (flags >> 1) & 1;
          p.luma = hex_field(line, at + 1, 3);
          p.chroma = hex_field(line, at + 4, 3);
          p.mu = hex_field(line, at + 7, 3);
          p.cb = hex_field(line, at + 10, 3);
          p.cr = hex_field(line, at + 13, 3);
          const unsigned expected = hex_field(line, at + 16, 1);
          p.expect_fg = expected & 1;
          p.expect_shadow = (expected >> 1) & 1;
        }
      }
      frames.push_back(std::move(frame));
    }
  } catch (const std::exception& e) {
    std::fprintf(stderr, "%s in %s\n", e.what(), path.c_str());
    return false;
  }
  return !frames.empty();
}

struct Options {
  std::string file;
  uint32_t seed = 1;
  int valid_pct = 100;
  int ready_pct = 100;
  bool timing = false;
  uint64_t max_cycles = 200000000;
};

class Bench {
 public:
  Bench(const Options& opt, std::vector<Frame>& frames)
      : opt_(opt), frames_(frames), rng_(opt.seed) {}

  bool run();

 private:
  void tick();
  void drive_input();
  void set_snapshot(const Frame& frame, int parity);
  void spoil_snapshot(int parity);
  void check_output();
  void check_idle();
  bool fail(const char* fmt, ...);
  bool chance(int pct) { return pct >= 100 || static_cast<int>(rng_() % 100) < pct; }

  const Options& opt_;
  std::vector<Frame>& frames_;
  std::mt19937 rng_;
  VerilatedContext context_;
  Vtb_shadow_top* dut_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  int errors_ = 0;

  // input side
  std::size_t in_frame_ = 0;
  long in_pos_ = 0;
  bool in_marker_ = false;
  bool presenting_ = false;
  std::vector<uint64_t> last_beat_cycle_;
  std::vector<uint64_t> inner_stalls_;
  std::vector<uint64_t> held_beat_cycle_;

  // output side
  std::size_t out_frame_ = 0;
  long out_pos_ = 0;
  std::vector<uint64_t> eof_cycle_;
  long pixels_checked_ = 0;
  long shadow_pixels_ = 0;
  long cut_pixels_ = 0;
};

bool Bench::fail(const char* fmt, ...) {
  if (errors_ < 20) {
    va_list args;
    va_start(args, fmt);
    std::fprintf(stderr, "error at cycle %" PRIu64 ": ", cycle_);
    std::vfprintf(stderr, fmt, args);
    std::fprintf(stderr, "\n");
    va_end(args);
  }
  ++errors_;
  return false;
}

void Bench::tick() {
  dut_->clk = 0;
  dut_->eval();
  dut_->clk = 1;
  dut_->eval();
  context_.timeInc(1);
  ++cycle_;
}

void Bench::set_snapshot(const Frame& frame, int parity) {
  const unsigned bit = 1u << parity;
  dut_->snap_color = (dut_->snap_color & ~bit) | (frame.color ? bit : 0);
  dut_->snap_enable = (dut_->snap_enable & ~bit) | (frame.enable ? bit : 0);
  if (parity) {
    dut_->snap_width1 = frame.width;
    dut_->snap_height1 = frame.height;
    dut_->snap_lo1 = frame.lo;
    dut_->snap_hi1 = frame.hi;
    dut_->snap_limit1 = frame.limit;
  } else {
    dut_->snap_width0 = frame.width;
    dut_->snap_height0 = frame.height;
    dut_->snap_lo0 = frame.lo;
    dut_->snap_hi0 = frame.hi;
    dut_->snap_limit0 = frame.limit;
  }
}

// the unit must have copied the settings at its first beat
void Bench::spoil_snapshot(int parity) {
  const int junk = 64 + static_cast<int>(rng_() % 4000);
  const unsigned bit = 1u << parity;
  dut_->snap_color ^= bit;
  dut_->snap_enable ^= bit;
  if (parity) {
    dut_->snap_width1 = junk;
    dut_->snap_height1 = junk;
    dut_->snap_lo1 = rng_() & 0xff;
    dut_->snap_hi1 = rng_() & 0xff;
    dut_->snap_limit1 = rng_() & 0xff;
  } else {
    dut_->snap_width0 = junk;
    dut_->snap_height0 = junk;
    dut_->snap_lo0 = rng_() & 0xff;
    dut_->snap_hi0 = rng_() & 0xff;
    dut_->snap_limit0 = rng_() & 0xff;
  }
}

// the beat at the current input position, held until it is taken
void Bench::drive_input() {
  if (in_frame_ >= frames_.size()) {
    dut_->in_valid = 0;
    return;
  }
  const Frame& frame = frames_[in_frame_];
  const int parity = static_cast<int>(in_frame_ & 1);
  if (!presenting_) {
    if (!chance(opt_.valid_pct)) {
      dut_->in_valid = 0;
      return;
    }
    presenting_ = true;
    dut_->in_noise = rng_();
  }
  dut_->in_valid = 1;
  dut_->in_parity = parity;
  if (in_marker_) {
    // the engine's marker: x is the width and line the first line not completed
    dut_->in_cut = 1;
    dut_->in_sof = dut_->in_eol = dut_->in_eof = dut_->in_pad = dut_->in_fg = 0;
    dut_->in_x = frame.width;
    dut_->in_line = in_pos_ / frame.width;
    dut_->in_luma = dut_->in_chroma = 0;
    dut_->in_mu_rank0 = dut_->in_cmu_cb = dut_->in_cmu_cr = 0;
    return;
  }
  const int x = static_cast<int>(in_pos_ % frame.width);
  const int y = static_cast<int>(in_pos_ / frame.width);
  const Pixel& p = frame.pixels[in_pos_];
  dut_->in_cut = 0;
  dut_->in_sof = in_pos_ == 0;
  dut_->in_eol = x == frame.width - 1;
  dut_->in_eof = dut_->in_eol && y == frame.height - 1;
  dut_->in_x = x;
  dut_->in_line = y;
  dut_->in_fg = p.fg;
  dut_->in_pad = p.pad;
  dut_->in_luma = p.luma;
  dut_->in_chroma = p.chroma;
  dut_->in_mu_rank0 = p.mu;
  dut_->in_cmu_cb = p.cb;
  dut_->in_cmu_cr = p.cr;
  if (in_pos_ == 0) set_snapshot(frame, parity);
}

void Bench::check_output() {
  if (!(dut_->out_valid && dut_->out_ready)) return;
  if (out_frame_ >= frames_.size()) {
    fail("output beat after the last frame");
    return;
  }
  const Frame& frame = frames_[out_frame_];
  const int parity = static_cast<int>(out_frame_ & 1);
  if (dut_->out_parity != parity) fail("frame %zu: parity %d", out_frame_, dut_->out_parity);
  if (dut_->out_cut) {
    if (frame.cut_at < 0) {
      fail("frame %zu: cut marker in a complete frame at pixel %ld", out_frame_, out_pos_);
    } else if (out_pos_ != frame.sent_before_cut()) {
      fail("frame %zu: cut marker after %ld pixels, %ld due (cut at %ld)", out_frame_, out_pos_,
           frame.sent_before_cut(), frame.cut_at);
    }
    if (dut_->out_sof || dut_->out_eol || dut_->out_eof || dut_->out_pad || dut_->out_x ||
        dut_->out_line || dut_->out_fg || dut_->out_shadow) {
      fail("frame %zu: cut marker with fields set", out_frame_);
    }
    ++out_frame_;
    out_pos_ = 0;
    return;
  }
  const long pixels = static_cast<long>(frame.width) * frame.height;
  if (out_pos_ >= (frame.cut_at >= 0 ? frame.sent_before_cut() : pixels)) {
    fail("frame %zu: pixel %ld beyond what is due", out_frame_, out_pos_);
    return;
  }
  const int x = static_cast<int>(out_pos_ % frame.width);
  const int y = static_cast<int>(out_pos_ / frame.width);
  const bool eol = x == frame.width - 1;
  const bool eof = eol && y == frame.height - 1;
  const Pixel& p = frame.pixels[out_pos_];
  if (dut_->out_x != x || dut_->out_line != y) {
    fail("frame %zu: pixel (%d, %d) where (%d, %d) was due", out_frame_, dut_->out_x,
         dut_->out_line, x, y);
  }
  if (dut_->out_sof != (out_pos_ == 0) || dut_->out_eol != eol || dut_->out_eof != eof ||
      dut_->out_pad != p.pad) {
    fail("frame %zu: flags sof %d eol %d eof %d pad %d at (%d, %d)", out_frame_, dut_->out_sof,
         dut_->out_eol, dut_->out_eof, dut_->out_pad, x, y);
  }
  if (dut_->out_fg != p.expect_fg || dut_->out_shadow != p.expect_shadow) {
    fail("frame %zu (%dx%d color %d enable %d lo %d hi %d limit %d): fg %d shadow %d at (%d, %d), "
         "expected %d %d",
         out_frame_, frame.width, frame.height, frame.color, frame.enable, frame.lo, frame.hi,
         frame.limit, dut_->out_fg, dut_->out_shadow, x, y, p.expect_fg, p.expect_shadow);
  }
  if (frame.cut_at >= 0) ++cut_pixels_;
  shadow_pixels_ += dut_->out_shadow;
  ++pixels_checked_;
  ++out_pos_;
  if (eof) {
    if (frame.cut_at >= 0) fail("frame %zu: end of frame in a cut frame", out_frame_);
    eof_cycle_[out_frame_] = cycle_;
    ++out_frame_;
    out_pos_ = 0;
  }
}

// idle only once every taken beat has left
void Bench::check_idle() {
  if (!dut_->idle) return;
  const bool open_input = in_pos_ != 0 || in_marker_;
  if (open_input || out_frame_ != in_frame_) {
    fail("idle with input frame %zu at %ld and output frame %zu at %ld", in_frame_, in_pos_,
         out_frame_, out_pos_);
  }
}

bool Bench::run() {
  dut_ = new Vtb_shadow_top(&context_);
  last_beat_cycle_.assign(frames_.size(), 0);
  inner_stalls_.assign(frames_.size(), 0);
  held_beat_cycle_.assign(frames_.size(), 0);
  eof_cycle_.assign(frames_.size(), 0);

  dut_->rst_n = 0;
  dut_->in_valid = 0;
  dut_->out_ready = 0;
  for (int i = 0; i < 3; ++i) tick();
  dut_->rst_n = 1;
  tick();
  if (!dut_->idle) fail("not idle after reset");

  while (out_frame_ < frames_.size() && cycle_ < opt_.max_cycles && errors_ < 20) {
    if (in_frame_ < frames_.size() && frames_[in_frame_].cut_at == 0 && in_pos_ == 0) {
      in_marker_ = true;
    }
    drive_input();
    dut_->out_ready = chance(opt_.ready_pct);
    dut_->clk = 0;
    dut_->eval();
    const bool in_take = dut_->in_valid && dut_->in_ready;
    if (dut_->in_valid && !dut_->in_ready && in_frame_ < frames_.size() && in_pos_ > kHeldBeat) {
      ++inner_stalls_[in_frame_];
    }
    const bool out_take = dut_->out_valid && dut_->out_ready;
    check_output();
    tick();
    if (out_take) last_progress_ = cycle_;
    if (cycle_ - last_progress_ > 1000000) {
      fail("no output for a million clocks");
      break;
    }
    if (in_take) {
      presenting_ = false;
      const Frame& frame = frames_[in_frame_];
      const int parity = static_cast<int>(in_frame_ & 1);
      if (in_pos_ == 0 && !in_marker_) spoil_snapshot(parity);
      if (in_pos_ == kHeldBeat) held_beat_cycle_[in_frame_] = cycle_;
      if (in_marker_) {
        in_marker_ = false;
        last_beat_cycle_[in_frame_] = cycle_;
        ++in_frame_;
        in_pos_ = 0;
      } else {
        ++in_pos_;
        if (frame.cut_at >= 0 && in_pos_ == frame.cut_at) {
          in_marker_ = true;
        } else if (in_pos_ == static_cast<long>(frame.width) * frame.height) {
          last_beat_cycle_[in_frame_] = cycle_;
          ++in_frame_;
          in_pos_ = 0;
        }
      }
    }
    check_idle();
  }

  if (out_frame_ < frames_.size()) {
    fail("stopped in output frame %zu at pixel %ld, input frame %zu", out_frame_, out_pos_,
         in_frame_);
  }
  for (int i = 0; i < 8 && errors_ == 0; ++i) {
    dut_->in_valid = 0;
    dut_->out_ready = 1;
    tick();
    if (dut_->out_valid) fail("output beat after the last frame");
  }
  if (errors_ == 0 && !dut_->idle) fail("not idle at the end");

  // drain and blanking against the specification, with both streams running freely
  if (opt_.timing) {
    for (std::size_t f = 0; f < frames_.size(); ++f) {
      const Frame& frame = frames_[f];
      const long limit = frame.width + 32;
      if (inner_stalls_[f] != 0) {
        fail("frame %zu: %" PRIu64 " beats after the first two held off", f, inner_stalls_[f]);
      }
      if (frame.cut_at >= 0) continue;
      const uint64_t drain = eof_cycle_[f] - last_beat_cycle_[f];
      std::printf("frame %zu %dx%d: drain %" PRIu64 " clocks (limit %ld)", f, frame.width,
                  frame.height, drain, limit);
      if (static_cast<long>(drain) > limit) fail("frame %zu drains too slowly", f);
      if (f + 1 < frames_.size() && held_beat_cycle_[f + 1] != 0) {
        const uint64_t gap = held_beat_cycle_[f + 1] - last_beat_cycle_[f];
        std::printf(", next frame's third beat taken after %" PRIu64 " clocks (limit %ld)", gap,
                    limit);
        if (static_cast<long>(gap) > limit) fail("frame %zu held off too long", f + 1);
      }
      std::printf("\n");
    }
  }

  dut_->final();
  delete dut_;
  std::printf("%zu frames, %ld pixels checked (%ld shadow, %ld of cut frames), %" PRIu64
              " cycles, %d errors\n",
              frames_.size(), pixels_checked_, shadow_pixels_, cut_pixels_, cycle_, errors_);
  return errors_ == 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options opt;
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    if (std::strncmp(arg, "+verilator+", 11) == 0) continue;
    if (std::strncmp(arg, "+file=", 6) == 0) {
      opt.file = arg + 6;
    } else if (std::strncmp(arg, "+seed=", 6) == 0) {
      opt.seed = static_cast<uint32_t>(std::strtoul(arg + 6, nullptr, 0));
    } else if (std::strncmp(arg, "+valid=", 7) == 0) {
      opt.valid_pct = std::atoi(arg + 7);
    } else if (std::strncmp(arg, "+ready=", 7) == 0) {
      opt.ready_pct = std::atoi(arg + 7);
    } else if (std::strcmp(arg, "+timing") == 0) {
      opt.timing = true;
    } else {
      std::fprintf(stderr, "unknown argument %s\n", arg);
      return 2;
    }
  }
  std::vector<Frame> frames;
  if (opt.file.empty() || !read_frames(opt.file, frames)) {
    std::fprintf(stderr, "no frames read\n");
    return 2;
  }
  Bench bench(opt, frames);
  return bench.run() ? 0 : 1;
}
