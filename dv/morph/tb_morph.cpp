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

#include "Vtb_morph_top.h"
#include "verilated.h"

namespace {

struct Frame {
  int width = 0;
  int height = 0;
  int size = 3;
  long cut_at = -1;
  std::vector<uint8_t> fg;
  std::vector<uint8_t> pad;
  std::vector<uint8_t> shadow;
  std::vector<uint8_t> expected;
};

bool read_frames(const std::string& path, std::vector<Frame>& frames) {
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "cannot open %s\n", path.c_str());
    return false;
  }
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty()) continue;
    std::istringstream header(line);
    std::string tag;
    Frame frame;
    header >> tag >> frame.width >> frame.height >> frame.size >> frame.cut_at;
    if (tag != "frame" || header.fail() || frame.width < 1 || frame.height < 1 ||
        (frame.size != 3 && frame.size != 5)) {
      std::fprintf(stderr, "bad frame header: %s\n", line.c_str());
      return false;
    }
    const std::size_t pixels = static_cast<std::size_t>(frame.width) * frame.height;
    frame.fg.resize(pixels);
    frame.pad.resize(pixels);
    frame.shadow.resize(pixels);
    frame.expected.resize(pixels);
    for (int y = 0; y < frame.height; ++y) {
      if (!std::getline(in, line) || static_cast<int>(line.size()) != frame.width) {
        std::fprintf(stderr, "bad input row %d\n", y);
        return false;
      }
      for (int x = 0; x < frame.width; ++x) {
        const char c = line[x];
        const std::size_t i = static_cast<std::size_t>(y) * frame.width + x;
        if (c < '0' || c > '7') {
          std::fprintf(stderr, "bad input symbol '%c'\n", c);
          return false;
        }
        frame.fg[i] = (c - '0') & 1;
        frame.pad[i] = ((c - '0') >> 1) & 1;
        frame.shadow[i] = ((c - '0') >> 2) & 1;
      }
    }
    for (int y = 0; y < frame.height; ++y) {
      if (!std::getline(in, line) || static_cast<int>(line.size()) != frame.width) {
        std::fprintf(stderr, "bad expected row %d\n", y);
        return false;
      }
      for (int x = 0; x < frame.width; ++x) {
        if (line[x] < '0' || line[x] > '2') {
          std::fprintf(stderr, "bad expected symbol '%c'\n", line[x]);
          return false;
        }
        frame.expected[static_cast<std::size_t>(y) * frame.width + x] = line[x] - '0';
      }
    }
    frames.push_back(std::move(frame));
  }
  return !frames.empty();
}

struct Options {
  std::string file;
  uint32_t seed = 1;
  int valid_pct = 100;
  int ready_pct = 100;
  bool timing = false;
  bool idle_gap = false;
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
  void start_frame();
  void check_output();
  void check_idle();
  bool fail(const char* fmt, ...);
  bool chance(int pct) { return pct >= 100 || static_cast<int>(rng_() % 100) < pct; }

  const Options& opt_;
  std::vector<Frame>& frames_;
  std::mt19937 rng_;
  VerilatedContext context_;
  Vtb_morph_top* dut_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  int errors_ = 0;

  // input side
  std::size_t in_frame_ = 0;
  long in_pos_ = 0;
  bool in_marker_ = false;
  bool presenting_ = false;
  std::vector<uint64_t> last_beat_cycle_;
  std::vector<uint64_t> stall_cycles_;

  // output side
  std::size_t out_frame_ = 0;
  long out_pos_ = 0;
  std::vector<uint64_t> eof_cycle_;
  long pixels_checked_ = 0;
  long shadow_pixels_ = 0;
  long cut_pixels_ = 0;
  long lone_markers_ = 0;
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

// the beat at the current input position, held until it is taken
void Bench::drive_input() {
  if (in_frame_ >= frames_.size()) {
    dut_->in_valid = 0;
    return;
  }
  const Frame& frame = frames_[in_frame_];
  const int parity = static_cast<int>(in_frame_ & 1);
  if (!presenting_) {
    if (opt_.idle_gap && in_pos_ == 0 && !dut_->idle) {
      dut_->in_valid = 0;
      return;
    }
    if (!chance(opt_.valid_pct)) {
      dut_->in_valid = 0;
      return;
    }
    presenting_ = true;
  }
  dut_->in_valid = 1;
  dut_->in_parity = parity;
  if (in_pos_ == 0) {
    set_snapshot(frame, parity);
  }
  if (in_marker_) {
    dut_->in_cut = 1;
    dut_->in_sof = dut_->in_eol = dut_->in_eof = dut_->in_pad = dut_->in_fg = 0;
    dut_->in_shadow = 0;
    dut_->in_x = dut_->in_line = 0;
    return;
  }
  const int x = static_cast<int>(in_pos_ % frame.width);
  const int y = static_cast<int>(in_pos_ / frame.width);
  dut_->in_cut = 0;
  dut_->in_sof = in_pos_ == 0;
  dut_->in_eol = x == frame.width - 1;
  dut_->in_eof = dut_->in_eol && y == frame.height - 1;
  dut_->in_x = x;
  dut_->in_line = y;
  dut_->in_fg = frame.fg[in_pos_];
  dut_->in_pad = frame.pad[in_pos_];
  dut_->in_shadow = frame.shadow[in_pos_];
}

// the engine's slot of the frame's parity, as it stands at the frame's first beat
void Bench::set_snapshot(const Frame& frame, int parity) {
  const unsigned seq = static_cast<unsigned>(in_frame_ & 0xff);
  if (parity) {
    dut_->snap_width1 = frame.width;
    dut_->snap_height1 = frame.height;
    dut_->snap_seq1 = seq;
  } else {
    dut_->snap_width0 = frame.width;
    dut_->snap_height0 = frame.height;
    dut_->snap_seq0 = seq;
  }
  dut_->snap_5x5 = (dut_->snap_5x5 & ~(1u << parity)) | ((frame.size == 5) << parity);
}

// a frame cut at pixel 0 is a cut marker alone
void Bench::start_frame() {
  in_pos_ = 0;
  in_marker_ = in_frame_ < frames_.size() && frames_[in_frame_].cut_at == 0;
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
    }
    if (dut_->out_sof || dut_->out_eol || dut_->out_eof || dut_->out_x || dut_->out_line ||
        dut_->out_cls) {
      fail("frame %zu: cut marker with fields set", out_frame_);
    }
    if (frame.cut_at == 0) ++lone_markers_;
    ++out_frame_;
    out_pos_ = 0;
    return;
  }
  if (out_pos_ >= static_cast<long>(frame.width) * frame.height) {
    fail("frame %zu: pixel beyond the frame", out_frame_);
    return;
  }
  const int x = static_cast<int>(out_pos_ % frame.width);
  const int y = static_cast<int>(out_pos_ / frame.width);
  const bool eol = x == frame.width - 1;
  const bool eof = eol && y == frame.height - 1;
  if (dut_->out_x != x || dut_->out_line != y) {
    fail("frame %zu: pixel (%d, %d) where (%d, %d) was due", out_frame_, dut_->out_x,
         dut_->out_line, x, y);
  }
  if (dut_->out_sof != (out_pos_ == 0) || dut_->out_eol != eol || dut_->out_eof != eof) {
    fail("frame %zu: flags sof %d eol %d eof %d at (%d, %d)", out_frame_, dut_->out_sof,
         dut_->out_eol, dut_->out_eof, x, y);
  }
  const int cls = frame.expected[out_pos_];
  if (dut_->out_cls != cls) {
    fail("frame %zu (%dx%d, %dx%d): class %d at (%d, %d), expected %d", out_frame_, frame.width,
         frame.height, frame.size, frame.size, dut_->out_cls, x, y, cls);
  }
  // a pixel of a cut frame must depend on delivered input only
  if (frame.cut_at >= 0) {
    const int reach = 2 * frame.size - 2;
    const int last_x = std::min(x + reach, frame.width - 1);
    const int last_y = std::min(y + reach, frame.height - 1);
    if (static_cast<long>(last_y) * frame.width + last_x >= frame.cut_at) {
      fail("frame %zu: pixel (%d, %d) sent though its window was cut at %ld", out_frame_, x, y,
           frame.cut_at);
    }
    ++cut_pixels_;
  }
  if (dut_->out_cls == 2) ++shadow_pixels_;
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
  if (in_pos_ != 0 || out_frame_ != in_frame_) {
    fail("idle with input frame %zu at %ld and output frame %zu at %ld", in_frame_, in_pos_,
         out_frame_, out_pos_);
  }
}

bool Bench::run() {
  dut_ = new Vtb_morph_top(&context_);
  last_beat_cycle_.assign(frames_.size(), 0);
  stall_cycles_.assign(frames_.size(), 0);
  eof_cycle_.assign(frames_.size(), 0);

  dut_->rst_n = 0;
  dut_->in_valid = 0;
  dut_->out_ready = 0;
  dut_->snap_5x5 = 0;
  start_frame();
  for (int i = 0; i < 3; ++i) tick();
  dut_->rst_n = 1;
  tick();
  if (!dut_->idle) fail("not idle after reset");

  while (out_frame_ < frames_.size() && cycle_ < opt_.max_cycles && errors_ < 20) {
    drive_input();
    dut_->out_ready = chance(opt_.ready_pct);
    dut_->clk = 0;
    dut_->eval();
    const bool in_take = dut_->in_valid && dut_->in_ready;
    if (dut_->in_valid && !dut_->in_ready && in_frame_ < frames_.size()) {
      ++stall_cycles_[in_frame_];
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
      if (in_pos_ == 0 && !in_marker_) {
        // the unit must have copied the settings, so spoil them
        const int junk = 64 + static_cast<int>(rng_() % 4000);
        if (parity) {
          dut_->snap_width1 = junk;
          dut_->snap_height1 = junk;
        } else {
          dut_->snap_width0 = junk;
          dut_->snap_height0 = junk;
        }
        dut_->snap_5x5 ^= 1u << parity;
      }
      if (in_marker_) {
        last_beat_cycle_[in_frame_] = cycle_;
        ++in_frame_;
        start_frame();
      } else {
        ++in_pos_;
        if (frame.cut_at >= 0 && in_pos_ == frame.cut_at) {
          in_marker_ = true;
        } else if (in_pos_ == static_cast<long>(frame.width) * frame.height) {
          last_beat_cycle_[in_frame_] = cycle_;
          ++in_frame_;
          start_frame();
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

  // drain and blanking against the specification
  if (opt_.timing) {
    for (std::size_t f = 0; f < frames_.size(); ++f) {
      const Frame& frame = frames_[f];
      if (frame.cut_at >= 0) continue;
      const long r = (frame.size - 1) / 2;
      const uint64_t drain = eof_cycle_[f] - last_beat_cycle_[f];
      const long drain_limit = (2 * frame.size - 2) * frame.width + 400;
      std::printf("frame %zu %dx%d %dx%d: drain %" PRIu64 " clocks", f, frame.width,
                  frame.height, frame.size, frame.size, drain);
      if (opt_.idle_gap) {
        std::printf(" (limit %ld)", drain_limit);
        if (static_cast<long>(drain) > drain_limit) fail("frame %zu drains too slowly", f);
      }
      const bool same_next = f + 1 < frames_.size() && frames_[f + 1].width == frame.width &&
                             frames_[f + 1].size == frame.size && frames_[f + 1].cut_at < 0;
      if (!opt_.idle_gap && f + 1 < frames_.size()) {
        const long stall_limit = r * frame.width + 400;
        std::printf(", next frame held off %" PRIu64 " clocks", stall_cycles_[f + 1]);
        if (same_next) {
          std::printf(" (limit %ld)", stall_limit);
          if (static_cast<long>(stall_cycles_[f + 1]) > stall_limit) {
            fail("frame %zu held off too long", f + 1);
          }
        }
      }
      std::printf("\n");
    }
  }

  dut_->final();
  delete dut_;
  std::printf("%zu frames, %ld pixels checked (%ld shadow, %ld of cut frames), %ld cut markers "
              "alone, %" PRIu64 " cycles, %d errors\n",
              frames_.size(), pixels_checked_, shadow_pixels_, cut_pixels_, lone_markers_, cycle_,
              errors_);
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
