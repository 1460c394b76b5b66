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
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtb_denoise_top.h"
#include "verilated.h"

namespace {

constexpr int kCharsPerPixel = 28;
// the result skid buffer takes two beats of a frame while the previous frame drains
constexpr long kHeldBeat = 2;

struct Pixel {
  uint8_t pad = 0;
  uint8_t matched = 0;
  uint8_t near = 0;
  uint8_t confidence = 0;
  uint16_t luma = 0;
  uint16_t chroma = 0;
  uint16_t mu = 0;
  uint16_t rank0 = 0;
  uint16_t cb = 0;
  uint16_t cr = 0;
  uint8_t cls = 0;
  uint16_t expect_luma = 0;
  uint16_t expect_chroma = 0;
};

struct Frame {
  int width = 0;
  int height = 0;
  int color = 0;
  int strength = 0;
  long result_cut = -1;
  long mask_cut = -1;
  long sent = 0;
  std::vector<Pixel> pixels;

  long pixels_total() const { return static_cast<long>(width) * height; }
  long results() const { return result_cut >= 0 ? result_cut : pixels_total(); }
  long classes() const { return mask_cut >= 0 ? mask_cut : pixels_total(); }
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
      header >> tag >> frame.width >> frame.height >> frame.color >> frame.strength >>
          frame.result_cut >> frame.mask_cut >> frame.sent;
      if (tag != "frame" || header.fail() || frame.width < 4 || frame.height < 4) {
        std::fprintf(stderr, "bad frame header: %s\n", line.c_str());
        return false;
      }
      frame.pixels.resize(static_cast<std::size_t>(frame.pixels_total()));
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
          p.pad = flags & 1;
          p.matched = (flags >> 1) & 1;
          p.near = (flags >> 2) & 1;
          p.confidence = hex_field(line, at + 1, 2);
          p.luma = hex_field(line, at + 3, 3);
          p.chroma = hex_field(line, at + 6, 3);
          p.mu = hex_field(line, at + 9, 3);
          p.rank0 = hex_field(line, at + 12, 3);
          p.cb = hex_field(line, at + 15, 3);
          p.cr = hex_field(line, at + 18, 3);
          p.cls = hex_field(line, at + 21, 1);
          p.expect_luma = hex_field(line, at + 22, 3);
          p.expect_chroma = hex_field(line, at + 25, 3);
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
  int res_pct = 100;
  int mask_pct = 100;
  int ready_pct = 100;
  bool timing = false;
  bool idle_gap = false;
  uint64_t max_cycles = 400000000;
};

class Bench {
 public:
  Bench(const Options& opt, std::vector<Frame>& frames)
      : opt_(opt), frames_(frames), rng_(opt.seed) {}

  bool run();

 private:
  void tick();
  void drive_results();
  void drive_masks();
  void set_snapshot(const Frame& frame, int parity);
  void spoil_snapshot(int parity);
  void check_output();
  void advance_output_frames();
  bool fail(const char* fmt, ...);
  bool chance(int pct) { return pct >= 100 || static_cast<int>(rng_() % 100) < pct; }

  const Options& opt_;
  std::vector<Frame>& frames_;
  std::mt19937 rng_;
  VerilatedContext context_;
  Vtb_denoise_top* dut_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  int errors_ = 0;

  // result side
  std::size_t res_frame_ = 0;
  long res_pos_ = 0;
  bool res_presenting_ = false;

  // class side
  std::size_t mask_frame_ = 0;
  long mask_pos_ = 0;
  bool mask_presenting_ = false;

  // output side
  std::size_t out_frame_ = 0;
  long out_pos_ = 0;
  bool in_line_ = false;
  std::size_t eof_pulses_ = 0;

  // timing of the frame boundaries
  std::vector<uint64_t> res_held_;
  std::vector<uint64_t> res_last_;
  std::vector<uint64_t> mask_first_;
  std::vector<uint64_t> mask_last_;
  std::vector<uint64_t> mask_ready_;
  std::vector<uint64_t> eof_beat_;
  std::vector<uint64_t> inner_stalls_;
  long beats_checked_ = 0;
  long lines_checked_ = 0;
  long blended_ = 0;
  std::size_t gate_starts_ = 0;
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
  if (parity) {
    dut_->snap_width1 = frame.width;
    dut_->snap_height1 = frame.height;
    dut_->snap_strength1 = frame.strength;
  } else {
    dut_->snap_width0 = frame.width;
    dut_->snap_height0 = frame.height;
    dut_->snap_strength0 = frame.strength;
  }
}

// the unit must have copied the settings at its first result beat
void Bench::spoil_snapshot(int parity) {
  const int junk = 64 + 2 * static_cast<int>(rng_() % 2000);
  const unsigned bit = 1u << parity;
  dut_->snap_color ^= bit;
  if (parity) {
    dut_->snap_width1 = junk;
    dut_->snap_height1 = junk;
    dut_->snap_strength1 = rng_() & 15;
  } else {
    dut_->snap_width0 = junk;
    dut_->snap_height0 = junk;
    dut_->snap_strength0 = rng_() & 15;
  }
}

void Bench::drive_results() {
  if (res_frame_ >= frames_.size()) {
    dut_->res_valid = 0;
    return;
  }
  const Frame& frame = frames_[res_frame_];
  const int parity = static_cast<int>(res_frame_ & 1);
  if (opt_.idle_gap && res_pos_ == 0 && !res_presenting_ && !dut_->idle) {
    dut_->res_valid = 0;
    return;
  }
  if (!res_presenting_) {
    if (!chance(opt_.res_pct)) {
      dut_->res_valid = 0;
      return;
    }
    res_presenting_ = true;
    dut_->res_noise = rng_() & 0x7ffff;
  }
  dut_->res_valid = 1;
  dut_->res_parity = parity;
  if (res_pos_ == 0) set_snapshot(frame, parity);
  if (res_pos_ >= frame.results()) {
    // the engine's marker: x is the width and line the first line not completed
    dut_->res_cut = 1;
    dut_->res_sof = dut_->res_eol = dut_->res_eof = dut_->res_pad = 0;
    dut_->res_matched = dut_->res_near = 0;
    dut_->res_x = frame.width;
    dut_->res_line = res_pos_ / frame.width;
    dut_->res_confidence = 0;
    dut_->res_luma = dut_->res_chroma = 0;
    dut_->res_mu_match = dut_->res_mu_rank0 = dut_->res_cmu_cb = dut_->res_cmu_cr = 0;
    return;
  }
  const int x = static_cast<int>(res_pos_ % frame.width);
  const int y = static_cast<int>(res_pos_ / frame.width);
  const Pixel& p = frame.pixels[res_pos_];
  dut_->res_cut = 0;
  dut_->res_sof = res_pos_ == 0;
  dut_->res_eol = x == frame.width - 1;
  dut_->res_eof = dut_->res_eol && y == frame.height - 1;
  dut_->res_x = x;
  dut_->res_line = y;
  dut_->res_pad = p.pad;
  dut_->res_matched = p.matched;
  dut_->res_near = p.near;
  dut_->res_confidence = p.confidence;
  dut_->res_luma = p.luma;
  dut_->res_chroma = p.chroma;
  dut_->res_mu_match = p.mu;
  dut_->res_mu_rank0 = p.rank0;
  dut_->res_cmu_cb = p.cb;
  dut_->res_cmu_cr = p.cr;
}

void Bench::drive_masks() {
  if (mask_frame_ >= frames_.size()) {
    dut_->mask_valid = 0;
    return;
  }
  const Frame& frame = frames_[mask_frame_];
  // a class follows the results it depends on, as the shadow classifier's order guarantees
  const bool marker = mask_pos_ >= frame.classes();
  const bool caused = res_frame_ > mask_frame_ ||
                      (res_frame_ == mask_frame_ && !marker && res_pos_ >= mask_pos_ + frame.width + 2);
  if (!mask_presenting_ && !caused) {
    dut_->mask_valid = 0;
    return;
  }
  if (!mask_presenting_) {
    if (!chance(opt_.mask_pct)) {
      dut_->mask_valid = 0;
      return;
    }
    mask_presenting_ = true;
  }
  dut_->mask_valid = 1;
  dut_->mask_parity = static_cast<int>(mask_frame_ & 1);
  if (mask_pos_ >= frame.classes()) {
    dut_->mask_cut = 1;
    dut_->mask_sof = dut_->mask_eol = dut_->mask_eof = 0;
    dut_->mask_x = dut_->mask_line = dut_->mask_cls = 0;
    return;
  }
  const int x = static_cast<int>(mask_pos_ % frame.width);
  const int y = static_cast<int>(mask_pos_ / frame.width);
  dut_->mask_cut = 0;
  dut_->mask_sof = mask_pos_ == 0;
  dut_->mask_eol = x == frame.width - 1;
  dut_->mask_eof = dut_->mask_eol && y == frame.height - 1;
  dut_->mask_x = x;
  dut_->mask_line = y;
  dut_->mask_cls = frame.pixels[mask_pos_].cls;
}

// frames that send no beat are done as soon as the frames before them are
void Bench::advance_output_frames() {
  while (out_frame_ < frames_.size() && out_pos_ >= frames_[out_frame_].sent) {
    ++out_frame_;
    out_pos_ = 0;
  }
}

void Bench::check_output() {
  if (in_line_ && !dut_->out_tvalid) {
    fail("frame %zu: no beat in the middle of a line at pixel %ld", out_frame_, out_pos_);
  }
  if (dut_->out_eof) {
    ++eof_pulses_;
    if (eof_pulses_ > out_frame_) {
      fail("end of frame pulse %zu before the beats of its frame were sent", eof_pulses_);
    }
  }
  if (!(dut_->out_tvalid && dut_->out_tready)) return;
  advance_output_frames();
  if (out_frame_ >= frames_.size()) {
    fail("output beat after the last frame");
    return;
  }
  const Frame& frame = frames_[out_frame_];
  const int x = static_cast<int>(out_pos_ % frame.width);
  const Pixel& p = frame.pixels[out_pos_];
  const unsigned luma = dut_->out_tdata & 0x3ff;
  const unsigned chroma = (dut_->out_tdata >> 10) & 0x3ff;
  if ((dut_->out_tdata >> 20) != 0) fail("frame %zu: tdata bits 23:20 set", out_frame_);
  if (dut_->out_tuser != (out_pos_ == 0) || dut_->out_tlast != (x == frame.width - 1)) {
    fail("frame %zu: tuser %d tlast %d at pixel %ld", out_frame_, dut_->out_tuser,
         dut_->out_tlast, out_pos_);
  }
  if (luma != p.expect_luma || chroma != p.expect_chroma) {
    fail("frame %zu (%dx%d color %d strength %d): Y %u C %u at (%d, %ld), expected %u %u",
         out_frame_, frame.width, frame.height, frame.color, frame.strength, luma, chroma, x,
         out_pos_ / frame.width, p.expect_luma, p.expect_chroma);
  }
  if (luma != p.luma || chroma != p.chroma) ++blended_;
  if (out_pos_ + 1 == frame.sent) eof_beat_[out_frame_] = cycle_;
  ++beats_checked_;
  in_line_ = !dut_->out_tlast;
  if (dut_->out_tlast) ++lines_checked_;
  ++out_pos_;
  last_progress_ = cycle_;
}

bool Bench::run() {
  dut_ = new Vtb_denoise_top(&context_);
  res_held_.assign(frames_.size(), 0);
  res_last_.assign(frames_.size(), 0);
  mask_first_.assign(frames_.size(), 0);
  mask_last_.assign(frames_.size(), 0);
  mask_ready_.assign(frames_.size(), 0);
  eof_beat_.assign(frames_.size(), 0);
  inner_stalls_.assign(frames_.size(), 0);
  dut_->rst_n = 0;
  dut_->res_valid = 0;
  dut_->mask_valid = 0;
  dut_->out_tready = 0;
  for (int i = 0; i < 3; ++i) tick();
  dut_->rst_n = 1;
  tick();
  if (!dut_->idle) fail("not idle after reset");

  while (cycle_ < opt_.max_cycles && errors_ < 20) {
    advance_output_frames();
    if (out_frame_ >= frames_.size() && eof_pulses_ >= frames_.size()) break;
    drive_results();
    drive_masks();
    dut_->out_tready = chance(opt_.ready_pct);
    dut_->clk = 0;
    dut_->eval();
    const bool res_take = dut_->res_valid && dut_->res_ready;
    const bool mask_take = dut_->mask_valid && dut_->mask_ready;
    if (dut_->res_valid && !dut_->res_ready && res_frame_ < frames_.size() &&
        res_pos_ > kHeldBeat) {
      ++inner_stalls_[res_frame_];
    }
    // the first clock after a frame's last class at which the class side, behind its skid
    // buffer, would take the next frame's first class
    if (mask_frame_ > 0 && mask_frame_ < frames_.size() && mask_pos_ <= kHeldBeat &&
        mask_ready_[mask_frame_] == 0 && dut_->mask_inner_ready &&
        (dut_->mask_skid_empty || dut_->mask_inner_first)) {
      mask_ready_[mask_frame_] = cycle_;
    }
    check_output();
    // idle only once every frame taken on both inputs has left the port
    if (dut_->idle && (res_pos_ != 0 || mask_pos_ != 0 || res_frame_ != mask_frame_ ||
                       eof_pulses_ != mask_frame_)) {
      fail("idle with frames in flight: results in frame %zu at %ld, classes in frame %zu at %ld, "
           "%zu frames ended",
           res_frame_, res_pos_, mask_frame_, mask_pos_, eof_pulses_);
    }
    // boundary times are the clocks of the takes, so every figure counts from one take to the next
    const uint64_t take_cycle = cycle_;
    tick();
    // the settings are copied at a frame's first result beat, its sof or a cut marker
    const bool frame_start = res_take && res_pos_ == 0;
    if (dut_->gate_start != frame_start) {
      fail("gate start %d after a result take %d at position %ld of frame %zu", dut_->gate_start,
           res_take, res_pos_, res_frame_);
    }
    if (dut_->gate_start) ++gate_starts_;
    if (res_take) {
      res_presenting_ = false;
      const Frame& frame = frames_[res_frame_];
      if (res_pos_ == 0) spoil_snapshot(static_cast<int>(res_frame_ & 1));
      if (res_pos_ == kHeldBeat) res_held_[res_frame_] = take_cycle;
      res_last_[res_frame_] = take_cycle;
      if (res_pos_ >= frame.results() || res_pos_ + 1 == frame.pixels_total()) {
        ++res_frame_;
        res_pos_ = 0;
      } else {
        ++res_pos_;
      }
    }
    if (mask_take) {
      mask_presenting_ = false;
      const Frame& frame = frames_[mask_frame_];
      if (mask_pos_ == 0) mask_first_[mask_frame_] = take_cycle;
      mask_last_[mask_frame_] = take_cycle;
      if (mask_pos_ >= frame.classes() || mask_pos_ + 1 == frame.pixels_total()) {
        ++mask_frame_;
        mask_pos_ = 0;
      } else {
        ++mask_pos_;
      }
    }
    if (res_take || mask_take) last_progress_ = cycle_;
    if (cycle_ - last_progress_ > 2000000) {
      fail("no progress for two million clocks");
      break;
    }
  }

  if (out_frame_ < frames_.size() || eof_pulses_ != frames_.size()) {
    fail("stopped in output frame %zu at pixel %ld, results in frame %zu, classes in frame %zu, "
         "%zu end of frame pulses",
         out_frame_, out_pos_, res_frame_, mask_frame_, eof_pulses_);
  }
  for (int i = 0; i < 16 && errors_ == 0; ++i) {
    dut_->res_valid = 0;
    dut_->mask_valid = 0;
    dut_->out_tready = 1;
    tick();
    if (dut_->out_tvalid || dut_->out_eof || dut_->gate_start) fail("output after the last frame");
  }
  if (errors_ == 0 && !dut_->idle) fail("not idle at the end");
  if (errors_ == 0 && gate_starts_ != frames_.size()) {
    fail("%zu gate start pulses for %zu frames", gate_starts_, frames_.size());
  }

  // drain and hold-off figures of the specification, both inputs and the port running freely
  if (opt_.timing) {
    int eof_checked = 0;
    int gaps_checked = 0;
    for (std::size_t f = 0; f < frames_.size(); ++f) {
      const Frame& frame = frames_[f];
      if (frame.result_cut >= 0 || frame.mask_cut >= 0) continue;
      const long width = frame.width;
      if (inner_stalls_[f] != 0) {
        fail("frame %zu: %" PRIu64 " results after the first two held off", f, inner_stalls_[f]);
      }
      // the bound holds for a frame whose classes find the output done with the frame before
      const uint64_t drain = eof_beat_[f] - mask_last_[f];
      const bool alone = f == 0 || eof_beat_[f - 1] < mask_first_[f];
      std::printf("frame %zu %dx%d: end of frame beat %" PRIu64 " clocks after the last class",
                  f, frame.width, frame.height, drain);
      if (alone) {
        std::printf(" (limit %ld)", 2 * width + 64);
        if (static_cast<long>(drain) > 2 * width + 64) fail("frame %zu: end of frame too late", f);
        ++eof_checked;
      }
      if (f + 1 < frames_.size() && !opt_.idle_gap && res_held_[f + 1] != 0) {
        const uint64_t res_gap = res_held_[f + 1] - res_last_[f];
        const uint64_t mask_gap = mask_ready_[f + 1] - mask_last_[f];
        std::printf(", next results after %" PRIu64 " (limit %ld), next classes after %" PRIu64
                    " (limit %ld)",
                    res_gap, 2 * width + 32, mask_gap, width + 32);
        if (static_cast<long>(res_gap) > 2 * width + 32) fail("frame %zu: results held too long", f + 1);
        if (mask_ready_[f + 1] == 0 || static_cast<long>(mask_gap) > width + 32) {
          fail("frame %zu: classes held too long", f + 1);
        }
        ++gaps_checked;
      }
      std::printf("\n");
    }
    // a run that measured nothing has not checked the figures
    if (eof_checked == 0 || (!opt_.idle_gap && gaps_checked == 0)) {
      fail("no frame boundary measured: %d end of frame and %d hold-off figures", eof_checked,
           gaps_checked);
    }
  }

  dut_->final();
  delete dut_;
  std::printf("%zu frames, %ld beats and %ld lines checked (%ld changed by the blend), %" PRIu64
              " cycles, %d errors\n",
              frames_.size(), beats_checked_, lines_checked_, blended_, cycle_, errors_);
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
    } else if (std::strncmp(arg, "+res=", 5) == 0) {
      opt.res_pct = std::atoi(arg + 5);
    } else if (std::strncmp(arg, "+mask=", 6) == 0) {
      opt.mask_pct = std::atoi(arg + 6);
    } else if (std::strncmp(arg, "+ready=", 7) == 0) {
      opt.ready_pct = std::atoi(arg + 7);
    } else if (std::strcmp(arg, "+timing") == 0) {
      opt.timing = true;
    } else if (std::strcmp(arg, "+idle_gap") == 0) {
      opt.idle_gap = true;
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
