#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <limits>
#include <memory>
#include <string>
#include <vector>

#include "Vegb_engine.h"
#include "Vegb_engine___024root.h"
#include "egb_layout.h"
#include "egb_model.h"
#include "egb_scene.h"
#include "verilated.h"

#ifndef WB_CREDITS
#error "WB_CREDITS must match the engine parameter"
#endif
#ifndef OUT_CREDITS
#error "OUT_CREDITS must match the engine parameter"
#endif

namespace {

using egb::Layout;
using egb::Packed;

// Cycles from the odd pixel or cut marker being issued to each output, as in
// Microarchitecture, Pipelines and latencies, and the E of Video streams and
// frames, Minimum blanking. The cut marker keeps the offsets from a pair that
// Pixel processing, Issue and latency gives it.
constexpr uint64_t kEvenLatency = 11;
constexpr uint64_t kOddLatency = 12;
constexpr uint64_t kRecordLatency = 30;
constexpr uint64_t kCutLatency = kEvenLatency;
constexpr uint64_t kCutRecordLatency = kRecordLatency - 1;

// beats and records the engine takes ahead of their issue, as in Microarchitecture,
// Unit interfaces
constexpr size_t kSkidDepth = 2;

// outputs timed against the issue of their pair
enum Output {
  kEvenResult,
  kEvenSample,
  kOddResult,
  kOddSample,
  kPairRecord,
  kHalfResult,
  kHalfSample,
  kHalfRecord,
  kCutResult,
  kCutSample,
  kCutRecord,
  kOutputs
};

const char* output_name(int output) {
  static const char* const names[] = {
      "even result", "even sample", "odd result",  "odd sample",
      "pair record", "half result", "half sample", "half record",
      "cut result",  "cut sample",  "cut record"};
  return names[output];
}

uint64_t expected_latency(int output) {
  switch (output) {
    case kEvenResult:
    case kEvenSample:
    case kHalfResult:
    case kHalfSample:
      return kEvenLatency;
    case kOddResult:
    case kOddSample:
      return kOddLatency;
    case kPairRecord:
    case kHalfRecord:
      return kRecordLatency;
    case kCutResult:
    case kCutSample:
      return kCutLatency;
    default:
      return kCutRecordLatency;
  }
}

enum Stream { kResults, kSamples, kRecords };

constexpr uint64_t kNotTaken = std::numeric_limits<uint64_t>::max();

// port access
template <std::size_t N>
void write_port(VlWide<N>& port, const Packed& value) {
  for (std::size_t i = 0; i < N; ++i) {
    port[i] = i < value.words().size() ? value.words()[i] : 0;
  }
}
inline void write_port(QData& port, const Packed& value) {
  port = value.low64();
}
inline void write_port(IData& port, const Packed& value) {
  port = static_cast<IData>(value.low64());
}
template <std::size_t N>
Packed read_port(const VlWide<N>& port, int width) {
  Packed value(width);
  for (std::size_t i = 0; i < value.words().size() && i < N; ++i) {
    value.words()[i] = port[i];
  }
  return value;
}
inline Packed read_port(QData port, int width) {
  Packed value(width);
  value.from64(port);
  return value;
}

void set_record(Packed& value, int lsb, const egb::Record& rec,
                uint32_t reserved) {
  egb::Bits256 bits = egb::pack(rec);
  for (int i = 0; i < 4; ++i) value.set(lsb + 64 * i, 64, bits[i]);
  value.set(lsb + 252, 4, reserved);
}

egb::Record get_record(const Packed& value, int lsb) {
  egb::Bits256 bits;
  for (int i = 0; i < 4; ++i) bits[i] = value.get(lsb + 64 * i, 64);
  return egb::unpack(bits);
}

// stimulus
struct Beat {
  bool cut = false;
  egb::PixelIn pix;
  int frame = 0;
  int pair = -1;
  // the half pair that a cut marker completes
  int half_pair = -1;
};

struct Fetch {
  egb::Record rec;
  bool err = false;
  uint32_t reserved = 0;
  // pixels to freeze so that their record reaches the sort unchanged
  bool still[2] = {false, false};
  int frame = 0;
};

// the tracker's gains as the engine takes them
struct FrameGain {
  uint32_t gain = egb::kGainOne;
  uint32_t init_line = 4095;
  uint32_t fresh_line = 4095;
};

struct Frame {
  egb::Config cfg;
  FrameGain gain;
  bool parity = false;
  bool cut = false;
  Packed snap;
  uint32_t pixels = 0;
};

// expected outputs, each with the index of the pair that made it
struct ExpResult {
  egb::Result res;
  int pair;
  int pixel;
};
struct ExpSample {
  egb::TrackSample sample;
  int pair;
  int pixel;
};
struct ExpWb {
  egb::WbRec wb;
  int pair;
};

// everything a failure report needs about one pair
struct PairCase {
  int frame;
  egb::PixelIn pix[2];
  bool half = false;
  bool marker = false;
  egb::Record fetched;
  bool err = false;
  uint32_t gain = egb::kGainOne;
};

std::string describe_config(const egb::Config& c) {
  char text[320];
  std::snprintf(text, sizeof text,
                "cfg width %u color %d alpha 0x%04x fast %u k2 0x%02x T 0x%04x "
                "winit 0x%04x vinit 0x%04x vmin 0x%04x vmax 0x%04x chroma %u "
                "seq %u",
                c.width, c.color, c.alpha, c.fast_count, c.k2, c.bg_thresh,
                c.init_weight, c.init_var, c.var_min, c.var_max,
                c.chroma_thresh, c.seq);
  return text;
}

std::string describe_pix(const egb::PixModel& m) {
  char text[200];
  std::snprintf(text, sizeof text,
                "w0 %04x w1 %04x mu0 %05x var0 %04x mu1 %03x var1 %03x mu2 "
                "%03x var2 %03x",
                m.w0, m.w1, m.mu0, m.var0, m.mu1, m.var1, m.mu2, m.var2);
  return text;
}

std::string describe_record(const egb::Record& r) {
  char text[120];
  std::snprintf(text, sizeof text, " cb %04x cr %04x count %u res %u", r.cb,
                r.cr, r.count, r.reserved);
  return "[" + describe_pix(r.pix[0]) + "] [" + describe_pix(r.pix[1]) + "]" +
         text;
}

std::string describe_input(const egb::PixelIn& p) {
  char text[160];
  std::snprintf(text, sizeof text,
                "x %u line %u luma %u chroma %u pad %d init %d freeze %d sof %d "
                "eol %d eof %d",
                p.x, p.line, p.luma, p.chroma, p.pad, p.init, p.freeze, p.sof,
                p.eol, p.eof);
  return text;
}

std::string describe_result(const egb::Result& r) {
  char text[320];
  std::snprintf(text, sizeof text,
                "cut %d sof %d eol %d eof %d pad %d par %d zone %04x x %u line "
                "%u fg %d matched %d rank %u mu_match %u mu_rank0 %u near %d cb "
                "%u cr %u conf %u luma %u chroma %u",
                r.cut, r.sof, r.eol, r.eof, r.pad, r.parity, r.zone_hit, r.x,
                r.line, r.fg, r.matched, r.match_rank, r.mu_match, r.mu_rank0,
                r.near_rank0, r.cmu_cb, r.cmu_cr, r.confidence, r.luma,
                r.chroma);
  return text;
}

std::string describe_sample(const egb::TrackSample& t) {
  char text[160];
  std::snprintf(text, sizeof text,
                "sof %d eof %d cut %d stable %d parity %d line %u luma %u mu0 "
                "%u",
                t.sof, t.eof, t.cut, t.stable, t.parity, t.line, t.luma, t.mu0);
  return text;
}

std::string describe_wb(const egb::WbRec& w) {
  char text[120];
  std::snprintf(text, sizeof text, "cut %d sof %d eol %d eof %d par %d line %u ",
                w.cut, w.sof, w.eol, w.eof, w.parity, w.line);
  return text + describe_record(w.rec);
}

class Bench {
 public:
  Bench(uint64_t seed, int frames, int mode)
      : rng_(seed), seed_(seed), frame_count_(frames), mode_(mode) {}

  int run();

 private:
  // stimulus
  egb::Config random_config(int frame, uint32_t width);
  FrameGain random_gain(uint32_t height);
  Fetch random_fetch(const egb::Config& cfg, const egb::PixelIn pix[2]);
  void coarse_order_case(const egb::Config& cfg, egb::PixModel& m);
  uint32_t pick_luma();
  void build();
  Packed make_snap(const egb::Config& cfg);

  // bench
  void drive();
  void sample();
  void fail(const std::string& what);
  void report_pair(int pair);
  void report_last_issue();
  void write_snap(int index);
  egb::Result get_result(const Packed& value);
  egb::TrackSample get_sample(const Packed& value);
  egb::WbRec get_wb(const Packed& value);
  int output_kind(int pair, int pixel, Stream stream) const;
  void check_latency(int pair, int pixel, Stream stream);
  void report_latency();

  egb::Rng rng_;
  uint64_t seed_;
  int frame_count_;
  int mode_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vegb_engine> dut_;

  std::vector<Frame> frames_;
  std::vector<Beat> beats_;
  std::vector<Fetch> fetches_;
  std::vector<PairCase> pairs_;
  std::deque<ExpResult> exp_results_;
  std::deque<ExpSample> exp_samples_;
  std::deque<ExpWb> exp_wbs_;
  uint32_t exp_read_errors_ = 0;

  // stimulus coverage, every bin must be reached
  enum Bin {
    kMatchRank0,
    kMatchRank1,
    kMatchRank2,
    kNoMatchReplace,
    kNoMatchFrozen,
    kInitFlag,
    kInitErr,
    kInitCount0,
    kInitPadding,
    kFrozen,
    kPadding,
    kFastRate,
    kGainAbove,
    kGainBelow,
    kInitLine,
    kFreshBefore,
    kFreshInside,
    kFreshBeyond,
    kFreshEmpty,
    kColorPair,
    kMonoPair,
    kChromaForeground,
    kStable,
    kHalfPair,
    kCutAfterOdd,
    kCutAtLineEnd,
    kWeightsPastOne,
    kLumaZero,
    kLumaMax,
    kSortCoarse,
    kSortClamp,
    kNearUnmatched,
    kFarMatched,
    kBins
  };
  uint64_t cover_[kBins] = {};
  static const char* bin_name(int bin);
  void cover_pair(const Frame& frame, const PairCase& pc,
                  const egb::PairOut& out);
  uint32_t exp_cuts_ = 0;

  size_t beat_index_ = 0;
  size_t fetch_index_ = 0;
  // beat at the head of the engine's input skid, the next to be issued
  size_t issue_index_ = 0;
  // cut markers before each frame, and records of a cut frame past its marker
  std::vector<uint32_t> cuts_before_frame_;
  bool stale_valid_ = false;
  uint64_t stale_offered_ = 0;
  bool beat_valid_ = false;
  bool fetch_valid_ = false;
  int gap_run_ = 0;
  int fetch_gap_run_ = 0;

  // credit return delays
  std::deque<uint64_t> wb_returns_;
  std::deque<uint64_t> out_returns_;
  int wb_held_ = 0;
  int out_held_ = 0;

  // tracker side
  bool trk_ready_ = true;
  int trk_wait_ = 0;
  int frames_ended_ = 0;
  int frames_started_ = 0;
  int pending_frame_end_ = 0;

  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  int failures_ = 0;
  uint32_t seen_read_errors_ = 0;
  uint32_t seen_fetch_cuts_ = 0;
  uint32_t issued_cuts_ = 0;
  uint64_t issued_beats_ = 0;
  uint64_t seen_results_ = 0;
  uint64_t pop_mismatches_ = 0;
  uint64_t last_final_issue_ = 0;
  uint64_t refused_ = 0;
  uint64_t refused_sof_ = 0;
  uint64_t refused_ready_ = 0;
  uint64_t refused_marker_ = 0;

  std::vector<size_t> pairs_before_beat_;

  // cycle in which each pair's odd pixel or cut marker was taken, and for a
  // half pair the first cycle its marker was offered
  std::vector<uint64_t> taken_;
  struct LatencyRange {
    uint64_t count = 0;
    uint64_t low = kNotTaken;
    uint64_t high = 0;
  };
  LatencyRange latency_[kOutputs];

  // records the engine may have issued once the beat at its skid head is issued
  size_t popped_limit() const {
    return issue_index_ < pairs_before_beat_.size() ? pairs_before_beat_[issue_index_]
                                                    : fetches_.size();
  }
};

uint32_t Bench::pick_luma() {
  uint32_t roll = rng_.below(100);
  if (roll < 8) return 0;
  if (roll < 16) return 1023;
  if (roll < 20) return 1 + rng_.below(2);
  if (roll < 24) return 1021 + rng_.below(2);
  return rng_.below(1024);
}

egb::Config Bench::random_config(int frame, uint32_t width) {
  egb::Config c = egb::default_config();
  c.width = width;
  c.seq = static_cast<uint32_t>(frame) & 0xFF;
  c.color = rng_.below(2);
  const uint32_t alphas[] = {0x0040, 0x0100, 0x0800, 0x1000, 0x0000, 0xFFFF};
  c.alpha = rng_.below(4) == 0 ? rng_.below(65536) : alphas[rng_.below(6)];
  const uint32_t fasts[] = {0, 1, 2, 16, 63};
  c.fast_count = rng_.below(3) == 0 ? rng_.below(64) : fasts[rng_.below(5)];
  const uint32_t k2s[] = {0x64, 0x00, 0xFF, 0x10, 0x19};
  c.k2 = rng_.below(3) == 0 ? rng_.below(256) : k2s[rng_.below(5)];
  const uint32_t thresholds[] = {0xB333, 0x0000, 0xFFFF, 0x8000, 0x0001};
  c.bg_thresh =
      rng_.below(3) == 0 ? rng_.below(65536) : thresholds[rng_.below(5)];
  const uint32_t weights[] = {0x0CCD, 0x0000, 0xFFFF, 0x0001};
  c.init_weight =
      rng_.below(3) == 0 ? rng_.below(65536) : weights[rng_.below(4)];
  if (rng_.below(4) == 0) {
    c.init_var = rng_.below(32768);
    c.var_min = rng_.below(32768);
    c.var_max = rng_.below(32768);
  } else if (rng_.below(3) == 0) {
    c.var_min = rng_.below(2) ? 0 : 0x7FFF;
    c.var_max = rng_.below(2) ? 0x7FFF : rng_.below(32768);
    c.init_var = rng_.below(32768);
  } else {
    c.var_min = 0x20 + rng_.below(0x200);
    c.var_max = 0x4000 + rng_.below(0x3FFF);
    c.init_var = c.var_min + rng_.below(c.var_max - c.var_min + 1);
  }
  const uint32_t chromas[] = {0x190, 0, 0x1FFFFF, 25};
  c.chroma_thresh =
      rng_.below(3) == 0 ? rng_.below(1 << 21) : chromas[rng_.below(4)];
  c.track_en = rng_.below(2);
  return c;
}

FrameGain Bench::random_gain(uint32_t height) {
  FrameGain g;
  uint32_t roll = rng_.below(10);
  auto any_gain = [&]() -> uint32_t {
    uint32_t kind = rng_.below(5);
    if (kind == 0) return 0x4000 + 1 + rng_.below(0x2000);
    if (kind == 1) return 0x2000 + rng_.below(0x2000);
    if (kind == 2) return rng_.below(65536);
    if (kind == 3) return rng_.below(2) ? 0xFFFF : 0;
    return egb::kGainOne;
  };
  if (roll < 4) {
    // gain one
  } else if (roll < 7) {
    g.gain = any_gain();
  } else {
    g.gain = any_gain();
    g.init_line = rng_.below(4) == 0 ? 4095 : rng_.below(height + 1);
  }

  // fresh lines before, at and past the init line
  uint32_t fresh = rng_.below(5);
  if (fresh == 1) {
    g.fresh_line = rng_.below(height + 1);
  } else if (fresh >= 2) {
    g.fresh_line = rng_.below(std::min(g.init_line, height) + 1);
  }
  return g;
}

Fetch Bench::random_fetch(const egb::Config& cfg, const egb::PixelIn pix[2]) {
  Fetch f;
  uint32_t roll = rng_.below(100);
  f.err = roll < 5;
  f.reserved = rng_.below(16);
  uint32_t count_roll = rng_.below(100);
  if (count_roll < 6) {
    f.rec.count = 0;
  } else if (count_roll < 40) {
    f.rec.count = 1 + rng_.below(std::max<uint32_t>(cfg.fast_count, 1));
    if (f.rec.count > 63) f.rec.count = 63;
  } else if (count_roll < 55) {
    f.rec.count = 63;
  } else {
    f.rec.count = 1 + rng_.below(63);
  }
  auto near = [&](uint32_t centre, uint32_t spread, uint32_t limit) {
    int64_t value = static_cast<int64_t>(centre) +
                    static_cast<int64_t>(rng_.below(2 * spread + 1)) -
                    static_cast<int64_t>(spread);
    if (value < 0) value = 0;
    if (value > limit) value = limit;
    return static_cast<uint32_t>(value);
  };
  for (int p = 0; p < 2; ++p) {
    egb::PixModel& m = f.rec.pix[p];
    const uint32_t luma = pix[p].luma;
    uint32_t kind = rng_.below(12);
    // weights
    switch (rng_.below(9)) {
      case 0:
        m.w0 = 0xFFFF;
        m.w1 = 0;
        break;
      case 1:
        m.w0 = 0;
        m.w1 = 0;
        break;
      case 2:
        m.w0 = rng_.below(65536);
        m.w1 = 0xFFFF - m.w0;
        break;
      case 3:
        m.w0 = 0xFFFF - rng_.below(4);
        m.w1 = rng_.below(4);
        break;
      case 4:
        // sum past one, slot 2 taken as empty
        m.w0 = 0x8000 + rng_.below(0x8000);
        m.w1 = 0x8000 + rng_.below(0x8000);
        break;
      case 5:
        m.w0 = 0x5555;
        m.w1 = 0x5555;
        break;
      default:
        m.w0 = 0x8000 + rng_.below(0x8000);
        m.w1 = rng_.below(0xFFFF - m.w0 + 1);
        break;
    }
    // means and variances
    if (kind < 5) {
      m.mu0 = near(luma << 8, 0x1800, (1 << 18) - 1);
      m.mu1 = near(luma << 2, 0x30, 4095);
      m.mu2 = near(luma << 2, 0x30, 4095);
    } else if (kind < 7) {
      m.mu0 = rng_.below(2) ? 0 : (1 << 18) - 1;
      m.mu1 = rng_.below(2) ? 0 : 4095;
      m.mu2 = rng_.below(2) ? 0 : 4095;
    } else {
      m.mu0 = rng_.below(1 << 18);
      m.mu1 = rng_.below(4096);
      m.mu2 = rng_.below(4096);
    }
    uint32_t var_kind = rng_.below(6);
    if (var_kind == 0) {
      m.var0 = cfg.var_min;
      m.var1 = cfg.var_min >> 5;
      m.var2 = cfg.var_max >> 5;
    } else if (var_kind == 1) {
      m.var0 = cfg.var_max;
      m.var1 = cfg.var_max >> 5;
      m.var2 = cfg.var_min >> 5;
    } else if (var_kind == 2) {
      m.var0 = rng_.below(2) ? 0 : 0x7FFF;
      m.var1 = rng_.below(2) ? 0 : 1023;
      m.var2 = rng_.below(2) ? 0 : 1023;
    } else {
      m.var0 = rng_.below(0x4000);
      m.var1 = rng_.below(1024);
      m.var2 = rng_.below(1024);
    }
    if (kind == 11) {
      // equal keys in slots 1 and 2
      m.mu2 = m.mu1;
      m.var2 = m.var1;
      m.w1 = (0xFFFF - m.w0) / 2;
    }
    if (kind == 10) {
      // slot 0 and slot 1 equal after widening
      m.mu0 = m.mu1 << 6;
      m.var0 = m.var1 << 5;
    }
    if (kind == 9) {
      // slot 0 on the edge of the match window, d = 16 k2 m and
      // V = 2 k2 m^2 give e = t << 7 exactly
      const uint32_t k2 = std::max<uint32_t>(cfg.k2, 1);
      uint32_t step = 1 + rng_.below(8);
      while (step > 1 && (2 * k2 * step * step > 0x7FFF ||
                          16 * k2 * step > (luma << 8))) {
        --step;
      }
      const uint32_t distance = 16 * k2 * step;
      if (2 * k2 * step * step <= 0x7FFF && distance <= (luma << 8)) {
        m.mu0 = (luma << 8) - distance;
        m.var0 = 2 * k2 * step * step + rng_.below(3) - 1;
        if (m.var0 > 0x7FFF) m.var0 = 0x7FFF;
      }
    }
    if (kind == 8) {
      // slot 0 weight on the background threshold
      int64_t weight = static_cast<int64_t>(cfg.bg_thresh) + rng_.below(3) - 1;
      m.w0 = static_cast<uint32_t>(std::min<int64_t>(std::max<int64_t>(weight, 0), 0xFFFF));
      m.w1 = rng_.below(0xFFFF - m.w0 + 1);
    }
    if (rng_.below(8) == 0) {
      coarse_order_case(cfg, m);
      f.still[p] = rng_.below(2);
    }
  }
  f.rec.cb = rng_.below(4) == 0 ? rng_.below(16384)
                                : near(pix[0].chroma << 4, 0x200, 16383);
  f.rec.cr = rng_.below(4) == 0 ? rng_.below(16384)
                                : near(pix[1].chroma << 4, 0x200, 16383);
  if (rng_.below(8) == 0) {
    // chroma distance on the threshold when it is a square
    uint32_t root = 0;
    while ((root + 1) * (root + 1) <= cfg.chroma_thresh && root < 1023) ++root;
    int64_t cb = (static_cast<int64_t>(pix[0].chroma) << 4) - 16 * root +
                 rng_.below(3) - 1;
    if (cb >= 0 && cb <= 16383) {
      f.rec.cb = static_cast<uint32_t>(cb);
      f.rec.cr = pix[1].chroma << 4;
    }
  }
  return f;
}

// Weights and variances whose order is decided by the rounding and the
// clamps of slots 1 and 2: a sort on the working variances would swap two of
// these slots, the sort on the coarse variances keeps them.
void Bench::coarse_order_case(const egb::Config& cfg, egb::PixModel& m) {
  const uint32_t vfloor = std::max<uint32_t>(cfg.var_min, 1);
  const uint32_t floor2 = std::min<uint32_t>((vfloor + 31) >> 5, 1023);
  const uint32_t ceil2 = std::max<uint32_t>(cfg.var_max >> 5, floor2);
  const int64_t low = vfloor;
  const int64_t high = std::max<uint32_t>(cfg.var_max, vfloor);
  // the coarse variance the slots share
  uint32_t level;
  bool example = false;
  switch (rng_.below(6)) {
    case 0:
    case 1:
      level = floor2;
      break;
    case 2:
    case 3:
      level = ceil2;
      break;
    case 4:
      // the example of 10.40 and 10.31 when the limits allow it
      example = floor2 <= 10 && ceil2 >= 10;
      level = example ? 10 : floor2 + rng_.below(ceil2 - floor2 + 1);
      break;
    default:
      level = floor2 + rng_.below(ceil2 - floor2 + 1);
      break;
  }
  // a stored slot 1 or 2 value at the level or one step beside it
  auto coarse = [&]() {
    int64_t value = static_cast<int64_t>(level) + rng_.below(3) - 1;
    return static_cast<uint32_t>(std::min<int64_t>(std::max<int64_t>(value, 0), 1023));
  };
  // a slot 0 value that rounds to the level, or to a neighbour that the
  // limits clamp back to it
  auto fine = [&]() {
    int64_t value = 32 * static_cast<int64_t>(level) + rng_.below(33) - 16;
    if (rng_.below(3) == 0) {
      const int64_t step = rng_.below(32);
      value = rng_.below(2) ? low + step : high - step;
    }
    return static_cast<uint32_t>(std::min<int64_t>(std::max<int64_t>(value, 0), 0x7FFF));
  };
  switch (rng_.below(3)) {
    case 0: {
      // slots 0 and 1 of equal weight
      m.w0 = 1 + rng_.below(0x7FFF);
      m.w1 = m.w0 + (rng_.below(4) == 0 ? rng_.below(3) : 0);
      m.var0 = example ? (rng_.below(2) ? 333 : 330) : fine();
      m.var1 = example ? 10 : coarse();
      m.var2 = coarse();
      break;
    }
    case 1: {
      // slots 1 and 2 of equal weight, w0 odd so that w2 = w1
      m.w0 = 1 + 2 * rng_.below(0x7FFF);
      m.w1 = (0xFFFF - m.w0) / 2;
      m.var0 = fine();
      m.var1 = coarse();
      m.var2 = coarse();
      break;
    }
    default:
      // three equal weights
      m.w0 = 0x5555;
      m.w1 = 0x5555;
      m.var0 = example ? (rng_.below(2) ? 333 : 330) : fine();
      m.var1 = coarse();
      m.var2 = coarse();
      break;
  }
}

Packed Bench::make_snap(const egb::Config& c) {
  const Layout& cfg = egb::cfg_layout();
  const Layout& snap = egb::snap_layout();
  Packed value(snap.width());
  // fields the engine does not use carry random values
  for (int i = 0; i < snap.width(); i += 32) {
    value.set(i, std::min(32, snap.width() - i), rng_.next());
  }
  const int base = snap.lsb("cfg");
  auto put = [&](const char* name, uint64_t field) {
    value.set(base + cfg.lsb(name), cfg.field_width(name), field);
  };
  put("width", c.width);
  put("height", c.height);
  put("color", c.color);
  put("bypass", 0);
  put("alpha", c.alpha);
  put("fast_count", c.fast_count);
  put("k2", c.k2);
  put("bg_thresh", c.bg_thresh);
  put("init_weight", c.init_weight);
  put("init_var", c.init_var);
  put("var_min", c.var_min);
  put("var_max", c.var_max);
  put("chroma_thresh", c.chroma_thresh);
  put("track_en", c.track_en);
  put("track_dead", c.track_dead);
  put("track_clamp_lo", c.track_clamp_lo);
  put("track_clamp_hi", c.track_clamp_hi);
  put("track_majority", c.track_majority);
  value.set(snap, "seq", c.seq);
  return value;
}

void Bench::build() {
  for (int f = 0; f < frame_count_; ++f) {
    Frame frame;
    uint32_t width = 2 + 2 * rng_.below(mode_ == 1 ? 4 : 12);
    uint32_t height = 1 + rng_.below(mode_ == 1 ? 3 : 5);
    if (rng_.below(20) == 0) width = 64 + 2 * rng_.below(40);
    frame.cfg = random_config(f, width);
    frame.cfg.height = height;
    frame.gain = random_gain(height);
    frame.parity = f & 1;
    frame.snap = make_snap(frame.cfg);
    const uint32_t total = width * height;
    uint32_t last = total - 1;
    if (rng_.below(4) == 0 && total > 1) {
      frame.cut = true;
      last = rng_.below(total - 1);
    }
    frame.pixels = last + 1;
    frames_.push_back(frame);

    // pixels of the frame
    std::vector<egb::PixelIn> pixels;
    std::vector<bool> line_init(height);
    std::vector<uint32_t> pad_from(height, width);
    for (uint32_t y = 0; y < height; ++y) {
      line_init[y] = rng_.below(10) == 0;
      if (rng_.below(5) == 0) pad_from[y] = rng_.below(width);
    }
    for (uint32_t i = 0; i <= last; ++i) {
      egb::PixelIn p;
      p.x = i % width;
      p.line = i / width;
      p.sof = i == 0;
      p.eol = p.x == width - 1;
      p.eof = i == total - 1;
      p.parity = frame.parity;
      p.pad = p.x >= pad_from[p.line];
      p.init = line_init[p.line] || rng_.below(30) == 0;
      p.freeze = rng_.below(10) == 0;
      p.zone_hit = rng_.below(65536);
      if (p.pad) {
        p.luma = egb::kVoidLuma;
        p.chroma = egb::kVoidChroma;
      } else {
        p.luma = pick_luma();
        p.chroma = pick_luma();
      }
      pixels.push_back(p);
    }

    // pairs through the model
    for (uint32_t i = 0; i <= last; i += 2) {
      PairCase pc;
      pc.frame = f;
      pc.pix[0] = pixels[i];
      pc.half = i + 1 > last;
      if (!pc.half) {
        pc.pix[1] = pixels[i + 1];
      } else {
        pc.pix[1] = pixels[i];
        pc.pix[1].luma = egb::kVoidLuma;
        pc.pix[1].chroma = egb::kVoidChroma;
        pc.pix[1].pad = true;
      }
      // keep the matching pixel near the record of a pair
      Fetch fetch = random_fetch(frame.cfg, pc.pix);
      fetch.frame = f;
      for (int p = 0; p < (pc.half ? 1 : 2); ++p) {
        if (fetch.still[p] && !pc.pix[p].pad) {
          pc.pix[p].freeze = true;
          pixels[i + p].freeze = true;
        }
      }
      if (rng_.below(3) == 0 && !pc.pix[0].pad) {
        pc.pix[0].luma = std::min<uint32_t>(fetch.rec.pix[0].mu1 >> 2, 1023);
        pixels[i].luma = pc.pix[0].luma;
      }
      pc.fetched = fetch.rec;
      pc.err = fetch.err;
      egb::Gain frame_gain;
      frame_gain.gain = frame.gain.gain;
      frame_gain.init_line = frame.gain.init_line;
      frame_gain.fresh_line = frame.gain.fresh_line;
      pc.gain = egb::gain_for_line(frame_gain, pc.pix[0].line);
      const int pair_index = static_cast<int>(pairs_.size());
      pairs_.push_back(pc);
      fetches_.push_back(fetch);

      // a line at or beyond the init line is initialized like a pixel with init
      egb::PixelIn model_pix[2] = {pc.pix[0], pc.pix[1]};
      if (pc.pix[0].line >= frame.gain.init_line) {
        model_pix[0].init = true;
        model_pix[1].init = true;
      }
      egb::PairOut out =
          pc.half ? egb::process_half_pair(frame.cfg, model_pix[0], fetch.rec,
                                           fetch.err, pc.gain)
                  : egb::process_pair(frame.cfg, model_pix, fetch.rec,
                                      fetch.err, pc.gain);
      if (out.read_error) ++exp_read_errors_;
      cover_pair(frame, pc, out);
      const int produced = pc.half ? 1 : 2;
      for (int p = 0; p < produced; ++p) {
        exp_results_.push_back({out.res[p], pair_index, p});
        exp_samples_.push_back({out.trk[p], pair_index, p});
        Beat beat;
        beat.pix = pc.pix[p];
        beat.frame = f;
        beat.pair = pair_index;
        beats_.push_back(beat);
      }
      exp_wbs_.push_back({out.wb, pair_index});
    }

    if (frame.cut) {
      // the marker carries the first line the frame did not complete
      Beat marker;
      marker.cut = true;
      marker.frame = f;
      marker.pix.parity = frame.parity;
      marker.pix.line = pixels[last].line + (pixels[last].eol ? 1 : 0);
      PairCase pc;
      pc.frame = f;
      pc.marker = true;
      pc.pix[0] = marker.pix;
      const int pair_index = static_cast<int>(pairs_.size());
      if (pairs_.back().half) marker.half_pair = pair_index - 1;
      marker.pair = pair_index;
      beats_.push_back(marker);
      pairs_.push_back(pc);
      exp_results_.push_back({egb::cut_result(frame.cfg, marker.pix), pair_index, 0});
      exp_samples_.push_back({egb::cut_sample(marker.pix), pair_index, 0});
      exp_wbs_.push_back({egb::cut_wb(marker.pix), pair_index});
      ++exp_cuts_;
      if (pixels[last].x & 1) ++cover_[kCutAfterOdd];
      if (pixels[last].eol) ++cover_[kCutAtLineEnd];
    }
  }
  taken_.assign(pairs_.size(), kNotTaken);
  size_t evens = 0;
  for (const Beat& beat : beats_) {
    pairs_before_beat_.push_back(evens);
    if (!beat.cut && (beat.pix.x & 1) == 0) ++evens;
  }
}

const char* Bench::bin_name(int bin) {
  static const char* const names[] = {
      "match0",    "match1",     "match2",     "replace",    "nomatch_frozen",
      "init_flag", "init_err",   "init_count0", "init_pad",  "frozen",
      "padding",   "fast_rate",  "gain_above", "gain_below", "init_line",
      "fresh_before", "fresh_inside", "fresh_beyond", "fresh_empty",
      "color",     "mono",       "chroma_fg",  "stable",     "half_pair",
      "cut_odd",   "cut_eol",    "weights_past_one", "luma0",  "luma1023",
      "sort_coarse", "sort_clamp", "near_unmatched", "far_matched"};
  return names[bin];
}

void Bench::cover_pair(const Frame& frame, const PairCase& pc,
                       const egb::PairOut& out) {
  const bool line_init = pc.pix[0].line >= frame.gain.init_line;
  const bool init = pc.pix[0].init || pc.pix[1].init || line_init || pc.err ||
                    pc.fetched.count == 0;
  if (pc.pix[0].init || pc.pix[1].init) ++cover_[kInitFlag];
  if (pc.err) ++cover_[kInitErr];
  if (pc.fetched.count == 0) ++cover_[kInitCount0];
  if (init && (pc.pix[0].pad || pc.pix[1].pad)) ++cover_[kInitPadding];
  if (pc.half) ++cover_[kHalfPair];
  if (pc.gain > egb::kGainOne) ++cover_[kGainAbove];
  if (pc.gain < egb::kGainOne) ++cover_[kGainBelow];
  if (line_init && !pc.pix[0].init && !pc.pix[1].init) ++cover_[kInitLine];

  // pairs around the fresh lines under a gain other than one
  const uint32_t line = pc.pix[0].line;
  const FrameGain& g = frame.gain;
  const bool other_init = pc.pix[0].init || pc.pix[1].init || pc.err ||
                          pc.fetched.count == 0;
  if (g.gain != egb::kGainOne && !other_init && g.fresh_line < g.init_line) {
    if (line < g.fresh_line) ++cover_[kFreshBefore];
    if (line >= g.fresh_line && line < g.init_line) ++cover_[kFreshInside];
    if (line >= g.init_line) ++cover_[kFreshBeyond];
  }
  if (g.gain != egb::kGainOne && !other_init && g.fresh_line >= g.init_line &&
      g.fresh_line < frame.cfg.height && line < g.init_line) {
    ++cover_[kFreshEmpty];
  }
  ++cover_[frame.cfg.color ? kColorPair : kMonoPair];
  if (!init && pc.fetched.count < frame.cfg.fast_count &&
      egb::fast_rate(pc.fetched.count) > frame.cfg.alpha) {
    ++cover_[kFastRate];
  }
  const int produced = pc.half ? 1 : 2;
  for (int p = 0; p < produced; ++p) {
    const egb::PixelIn& pix = pc.pix[p];
    const egb::Result& r = out.res[p];
    if (pix.freeze) ++cover_[kFrozen];
    if (pix.pad) ++cover_[kPadding];
    if (pix.luma == 0) ++cover_[kLumaZero];
    if (pix.luma == 1023) ++cover_[kLumaMax];
    if (out.trk[p].stable) ++cover_[kStable];
    // written records that are out of order when slot 0 is read at full
    // precision, and those where the clamp of slot 0 decided the order
    const egb::PixModel& written = out.wb.rec.pix[p];
    const uint64_t w0 = written.w0;
    const uint64_t w1 = written.w1;
    if (w1 != 0 && w1 * w1 * written.var0 > w0 * w0 * (uint64_t{written.var1} << 5)) {
      ++cover_[kSortCoarse];
      const uint32_t vfloor = std::max<uint32_t>(frame.cfg.var_min, 1);
      const int64_t floor2 = std::min<uint32_t>((vfloor + 31) >> 5, 1023);
      const int64_t ceil2 = frame.cfg.var_max >> 5;
      const int64_t rounded = egb::rne(written.var0, 5);
      if (rounded < floor2 || rounded > ceil2) ++cover_[kSortClamp];
    }
    if (static_cast<uint64_t>(pc.fetched.pix[p].w0) + pc.fetched.pix[p].w1 >
        egb::kWeightOne) {
      ++cover_[kWeightsPastOne];
    }
    if (init) continue;
    if (!pix.pad && !r.matched && r.near_rank0) ++cover_[kNearUnmatched];
    if (!pix.pad && r.matched && !r.near_rank0) ++cover_[kFarMatched];
    if (r.matched) {
      ++cover_[kMatchRank0 + r.match_rank];
    } else if (pix.pad || pix.freeze) {
      ++cover_[kNoMatchFrozen];
    } else {
      ++cover_[kNoMatchReplace];
    }
  }
  if (!init && frame.cfg.color && !pc.half && out.res[0].fg &&
      out.res[0].matched && !pc.pix[0].pad && !pc.pix[1].pad) {
    ++cover_[kChromaForeground];
  }
}

egb::Result Bench::get_result(const Packed& v) {
  const Layout& l = egb::result_layout();
  egb::Result r;
  r.cut = v.get(l, "cut");
  r.sof = v.get(l, "sof");
  r.eol = v.get(l, "eol");
  r.eof = v.get(l, "eof");
  r.pad = v.get(l, "pad");
  r.parity = v.get(l, "parity");
  r.zone_hit = v.get(l, "zone_hit");
  r.x = v.get(l, "x");
  r.line = v.get(l, "line");
  r.fg = v.get(l, "fg");
  r.matched = v.get(l, "matched");
  r.match_rank = v.get(l, "match_rank");
  r.mu_match = v.get(l, "mu_match");
  r.mu_rank0 = v.get(l, "mu_rank0");
  r.near_rank0 = v.get(l, "near_rank0");
  r.cmu_cb = v.get(l, "cmu_cb");
  r.cmu_cr = v.get(l, "cmu_cr");
  r.confidence = v.get(l, "confidence");
  r.luma = v.get(l, "luma");
  r.chroma = v.get(l, "chroma");
  return r;
}

egb::TrackSample Bench::get_sample(const Packed& v) {
  const Layout& l = egb::sample_layout();
  egb::TrackSample t;
  t.sof = v.get(l, "sof");
  t.eof = v.get(l, "eof");
  t.cut = v.get(l, "cut");
  t.stable = v.get(l, "stable");
  t.parity = v.get(l, "parity");
  t.line = v.get(l, "line");
  t.luma = v.get(l, "luma");
  t.mu0 = v.get(l, "mu0");
  return t;
}

egb::WbRec Bench::get_wb(const Packed& v) {
  const Layout& l = egb::wb_layout();
  egb::WbRec w;
  w.cut = v.get(l, "cut");
  w.sof = v.get(l, "sof");
  w.eol = v.get(l, "eol");
  w.eof = v.get(l, "eof");
  w.parity = v.get(l, "parity");
  w.line = v.get(l, "line");
  w.rec = get_record(v, l.lsb("rec"));
  return w;
}

int Bench::output_kind(int pair, int pixel, Stream stream) const {
  const PairCase& pc = pairs_[pair];
  if (pc.marker) {
    return stream == kResults ? kCutResult
                              : (stream == kSamples ? kCutSample : kCutRecord);
  }
  if (stream == kRecords) return pc.half ? kHalfRecord : kPairRecord;
  if (pc.half) return stream == kResults ? kHalfResult : kHalfSample;
  if (pixel == 0) return stream == kResults ? kEvenResult : kEvenSample;
  return stream == kResults ? kOddResult : kOddSample;
}

void Bench::check_latency(int pair, int pixel, Stream stream) {
  const int kind = output_kind(pair, pixel, stream);
  ++checks_;
  if (taken_[pair] == kNotTaken) {
    fail(std::string(output_name(kind)) + " before its pair was taken");
    report_pair(pair);
    return;
  }
  const uint64_t latency = cycle_ - taken_[pair];
  LatencyRange& range = latency_[kind];
  ++range.count;
  range.low = std::min(range.low, latency);
  range.high = std::max(range.high, latency);
  if (latency != expected_latency(kind)) {
    char text[120];
    std::snprintf(text, sizeof text,
                  "%s %" PRIu64 " cycles after issue, expected %" PRIu64,
                  output_name(kind), latency, expected_latency(kind));
    fail(text);
    report_pair(pair);
  }
}

// every kind must have been timed
void Bench::report_latency() {
  std::printf("latency:");
  for (int kind = 0; kind < kOutputs; ++kind) {
    const LatencyRange& range = latency_[kind];
    std::printf(" %s", output_name(kind));
    if (range.count == 0) {
      ++failures_;
      std::printf(" (UNTIMED)");
      continue;
    }
    std::printf(" %" PRIu64 "..%" PRIu64, range.low, range.high);
  }
  std::printf("\n");
}

void Bench::fail(const std::string& what) {
  ++failures_;
  if (failures_ <= 12) {
    std::printf("FAIL seed %" PRIu64 " cycle %" PRIu64 ": %s\n", seed_, cycle_,
                what.c_str());
  }
}

void Bench::report_pair(int index) {
  if (failures_ > 12) return;
  const PairCase& pc = pairs_[index];
  const Frame& frame = frames_[pc.frame];
  std::printf("  frame %d parity %d cut %d gain %04x init line %u fresh line %u"
              " used %04x\n",
              pc.frame, frame.parity, frame.cut, frame.gain.gain,
              frame.gain.init_line, frame.gain.fresh_line, pc.gain);
  std::printf("  %s\n", describe_config(frame.cfg).c_str());
  if (pc.marker) {
    std::printf("  cut marker line %u\n", pc.pix[0].line);
    return;
  }
  std::printf("  even %s\n", describe_input(pc.pix[0]).c_str());
  std::printf("  odd  %s%s\n", describe_input(pc.pix[1]).c_str(),
              pc.half ? " (half pair)" : "");
  std::printf("  fetched err %d %s\n", pc.err,
              describe_record(pc.fetched).c_str());
}

// the pair of the beat issued last, for assertion reports
void Bench::report_last_issue() {
  if (beat_index_ == 0) return;
  const Beat& beat = beats_[beat_index_ - 1];
  if (beat.cut) {
    std::printf("  last issue: cut marker of frame %d\n", beat.frame);
    return;
  }
  std::printf("  last issue: frame %d %s\n", beat.frame,
              describe_input(beat.pix).c_str());
}

// the frame controller commits a frame's snapshot into its parity's slot
void Bench::write_snap(int index) {
  const Frame& frame = frames_[index];
  const int width = egb::snap_layout().width();
  Packed both = read_port(dut_->fc_snap, 2 * width);
  for (int i = 0; i < width; i += 32) {
    const int bits = std::min(32, width - i);
    both.set(frame.parity * width + i, bits, frame.snap.get(i, bits));
  }
  write_port(dut_->fc_snap, both);
}

void Bench::drive() {
  Vegb_engine& d = *dut_;

  // frame controller beats with random gaps
  if (!beat_valid_ && beat_index_ < beats_.size()) {
    if (gap_run_ > 0) {
      --gap_run_;
    } else if (rng_.below(100) < (mode_ == 2 ? 2 : 15)) {
      gap_run_ = rng_.below(rng_.below(8) == 0 ? 40 : 4);
    } else {
      beat_valid_ = true;
      const Beat& beat = beats_[beat_index_];
      if (beat.pix.sof) write_snap(beat.frame);
    }
  }
  d.fc_eng_valid = beat_valid_;
  if (beat_valid_) {
    const Beat& beat = beats_[beat_index_];
    const Layout& l = egb::pix_layout();
    Packed v(l.width());
    v.set(l, "cut", beat.cut);
    v.set(l, "sof", beat.pix.sof);
    v.set(l, "eol", beat.pix.eol);
    v.set(l, "eof", beat.pix.eof);
    v.set(l, "pad", beat.pix.pad);
    v.set(l, "init", beat.pix.init);
    v.set(l, "freeze", beat.pix.freeze);
    v.set(l, "zone_hit", beat.pix.zone_hit);
    v.set(l, "parity", beat.pix.parity);
    v.set(l, "x", beat.pix.x);
    v.set(l, "line", beat.pix.line);
    v.set(l, "luma", beat.pix.luma);
    v.set(l, "chroma", beat.pix.chroma);
    write_port(d.fc_eng_pix, v);
  }

  // As the fetch does, records of the frame after a cut are offered only after
  // eng_fetch_cut, and until then random records past the cut may be offered,
  // which the engine must drop.
  const bool fetch_behind_cut =
      fetch_index_ < fetches_.size() &&
      cuts_before_frame_[fetches_[fetch_index_].frame] > seen_fetch_cuts_;
  if (!fetch_behind_cut) stale_valid_ = false;
  if (!fetch_valid_ && fetch_behind_cut) {
    if (!stale_valid_ && rng_.below(100) < 30) {
      stale_valid_ = true;
      ++stale_offered_;
      const Layout& l = egb::fetch_layout();
      Packed v(l.width());
      v.set(l, "err", rng_.below(2));
      set_record(v, l.lsb("rec"), random_fetch(frames_[0].cfg, pairs_[0].pix).rec, 0);
      write_port(d.fetch_eng_rec, v);
    }
  } else if (!fetch_valid_ && fetch_index_ < fetches_.size()) {
    if (fetch_gap_run_ > 0) {
      --fetch_gap_run_;
    } else if (rng_.below(100) < (mode_ == 2 ? 2 : 25)) {
      fetch_gap_run_ = rng_.below(rng_.below(6) == 0 ? 60 : 5);
    } else {
      fetch_valid_ = true;
    }
  }
  if (fetch_valid_) stale_valid_ = false;
  d.fetch_eng_valid = fetch_valid_ || stale_valid_;
  if (fetch_valid_) {
    const Layout& l = egb::fetch_layout();
    const Fetch& f = fetches_[fetch_index_];
    Packed v(l.width());
    v.set(l, "err", f.err);
    set_record(v, l.lsb("rec"), f.rec, f.reserved);
    write_port(d.fetch_eng_rec, v);
  }

  // credits return one per cycle at most
  d.wb_eng_credit = 0;
  if (!wb_returns_.empty() && wb_returns_.front() <= cycle_) {
    wb_returns_.pop_front();
    d.wb_eng_credit = 1;
    --wb_held_;
  }
  d.out_eng_credit = 0;
  if (!out_returns_.empty() && out_returns_.front() <= cycle_) {
    out_returns_.pop_front();
    d.out_eng_credit = 1;
    --out_held_;
  }

  // tracker: busy after each frame end, then the next frame's gains
  if (!trk_ready_) {
    if (trk_wait_ > 0) {
      --trk_wait_;
    } else {
      trk_ready_ = true;
      const int next = frames_ended_;
      if (next < frame_count_) {
        const Layout& l = egb::gain_layout();
        Packed v(l.width());
        v.set(l, "gain", frames_[next].gain.gain);
        v.set(l, "init_line", frames_[next].gain.init_line);
        v.set(l, "fresh_line", frames_[next].gain.fresh_line);
        write_port(d.trk_eng_gain, v);
      }
    }
  }
  d.trk_eng_ready = trk_ready_;
}

void Bench::sample() {
  Vegb_engine& d = *dut_;

  // frame controller handshake, into the engine's input skid
  if (d.fc_eng_valid && !d.fc_eng_ready) {
    const Beat& beat = beats_[beat_index_];
    ++refused_;
    if (beat.pix.sof) {
      ++refused_sof_;
    } else if (beat.cut || (beat.pix.x & 1) || d.fetch_eng_valid) {
      ++refused_ready_;
      if (beat.cut) ++refused_marker_;
    }
  }
  if (d.fc_eng_valid && d.fc_eng_ready) {
    ++issued_beats_;
    ++beat_index_;
    beat_valid_ = false;
    ++checks_;
    if (beat_index_ > issue_index_ + kSkidDepth) {
      fail("frame controller beat taken with the input skid full");
    }
  }

  // issue from the skid heads
  const Vegb_engine___024root& root = *d.rootp;
  const bool skid_valid = root.egb_engine__DOT__fc_skid_valid;
  const bool skid_take = root.egb_engine__DOT__fc_skid_take;
  const bool record_drop = root.egb_engine__DOT__fetch_skid_drop;
  const bool record_issue =
      root.egb_engine__DOT__fetch_skid_valid && root.egb_engine__DOT__fetch_skid_take &&
      !record_drop;
  if (skid_valid && issue_index_ < beats_.size()) {
    // a half pair enters when its marker reaches the skid head, and the marker
    // itself may then wait for credits, so the pair is timed from here
    const Beat& head = beats_[issue_index_];
    if (head.half_pair >= 0 && taken_[head.half_pair] == kNotTaken) {
      taken_[head.half_pair] = cycle_;
    }
  }
  if (skid_take && issue_index_ < beats_.size()) {
    const Beat& beat = beats_[issue_index_];
    const bool even_pixel = !beat.cut && (beat.pix.x & 1) == 0;
    ++checks_;
    if (beat.pix.sof) {
      if (!trk_ready_) fail("first pixel of a frame issued while trk_eng_ready is low");
      if (frames_started_ != frames_ended_) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "frame %d: first pixel issued while the last sample of "
                      "frame %d (its final beat issued at cycle %" PRIu64
                      ") has not reached the tracker; gain %04x, init line %u "
                      "would be latched",
                      beat.frame, beat.frame - 1, last_final_issue_,
                      frames_[beat.frame - 1].gain.gain,
                      frames_[beat.frame - 1].gain.init_line);
        fail(text);
      }
      ++frames_started_;
      // the next frame's commit may come as soon as this frame has started
      if (beat.frame + 1 < frame_count_ && rng_.below(2)) {
        write_snap(beat.frame + 1);
      }
    }
    ++checks_;
    if (even_pixel != record_issue) {
      // reported once, with the count at the end
      if (pop_mismatches_++ == 0) {
        char text[160];
        std::snprintf(text, sizeof text,
                      "record issue %d does not coincide with issue of %s pixel "
                      "x %u line %u",
                      record_issue, beat.cut ? "marker" : (even_pixel ? "even" : "odd"),
                      beat.pix.x, beat.pix.line);
        fail(text);
      }
    }
    if (beat.cut) {
      ++issued_cuts_;
      taken_[beat.pair] = cycle_;
    } else if (beat.pix.x & 1) {
      taken_[beat.pair] = cycle_;
    }
    if (beat.cut || beat.pix.eof) last_final_issue_ = cycle_;
    ++issue_index_;
  } else if (skid_take) {
    ++checks_;
    fail("beat issued that was never taken");
  } else if (record_issue) {
    ++checks_;
    if (pop_mismatches_++ == 0) fail("record issued without a pixel issue");
  }
  if (d.fetch_eng_valid && d.fetch_eng_ready && fetch_valid_ &&
      fetch_index_ >= popped_limit() + kSkidDepth) {
    ++checks_;
    fail("fetch record taken more than the skid ahead of its pair");
  }
  if (d.fetch_eng_valid && d.fetch_eng_ready) {
    if (fetch_valid_) ++fetch_index_;
    fetch_valid_ = false;
    stale_valid_ = false;
  }

  if (d.eng_fetch_cut) {
    ++seen_fetch_cuts_;
    ++checks_;
    if (seen_fetch_cuts_ > issued_cuts_) fail("eng_fetch_cut before its marker was issued");
  }
  if (d.eng_regs_read_error) ++seen_read_errors_;

  // writeback records
  if (d.eng_wb_valid) {
    egb::WbRec seen = get_wb(read_port(d.eng_wb_rec, egb::wb_layout().width()));
    ++wb_held_;
    ++checks_;
    if (wb_held_ > WB_CREDITS) fail("writeback record without a credit");
    uint64_t delay = rng_.below(4) == 0 ? rng_.below(60) : rng_.below(4);
    if (mode_ == 2) delay = 0;
    uint64_t when = cycle_ + 1 + delay;
    if (!wb_returns_.empty() && wb_returns_.back() >= when) {
      when = wb_returns_.back() + 1;
    }
    wb_returns_.push_back(when);
    if (exp_wbs_.empty()) {
      fail("unexpected writeback record " + describe_wb(seen));
    } else {
      const ExpWb exp = exp_wbs_.front();
      exp_wbs_.pop_front();
      check_latency(exp.pair, 0, kRecords);
      ++checks_;
      if (!(seen == exp.wb)) {
        fail("writeback record mismatch");
        if (failures_ <= 12) {
          std::printf("  expected %s\n  seen     %s\n",
                      describe_wb(exp.wb).c_str(), describe_wb(seen).c_str());
        }
        report_pair(exp.pair);
      }
    }
  }

  // results
  if (d.eng_out_valid) {
    egb::Result seen =
        get_result(read_port(d.eng_out_result, egb::result_layout().width()));
    ++out_held_;
    ++seen_results_;
    ++checks_;
    if (out_held_ > OUT_CREDITS) fail("result without a credit");
    uint64_t delay = rng_.below(4) == 0 ? rng_.below(40) : rng_.below(3);
    if (mode_ == 2) delay = 0;
    uint64_t when = cycle_ + 1 + delay;
    if (!out_returns_.empty() && out_returns_.back() >= when) {
      when = out_returns_.back() + 1;
    }
    out_returns_.push_back(when);
    if (exp_results_.empty()) {
      fail("unexpected result " + describe_result(seen));
    } else {
      const ExpResult exp = exp_results_.front();
      exp_results_.pop_front();
      check_latency(exp.pair, exp.pixel, kResults);
      ++checks_;
      if (!(seen == exp.res)) {
        fail("result mismatch");
        if (failures_ <= 12) {
          std::printf("  expected %s\n  seen     %s\n",
                      describe_result(exp.res).c_str(),
                      describe_result(seen).c_str());
        }
        report_pair(exp.pair);
      }
    }
  }

  // tracker samples
  if (d.eng_trk_valid) {
    egb::TrackSample seen =
        get_sample(read_port(d.eng_trk_sample, egb::sample_layout().width()));
    if (exp_samples_.empty()) {
      fail("unexpected tracker sample " + describe_sample(seen));
    } else {
      const ExpSample exp = exp_samples_.front();
      exp_samples_.pop_front();
      check_latency(exp.pair, exp.pixel, kSamples);
      ++checks_;
      if (!(seen == exp.sample)) {
        fail("tracker sample mismatch");
        if (failures_ <= 12) {
          std::printf("  expected %s\n  seen     %s\n",
                      describe_sample(exp.sample).c_str(),
                      describe_sample(seen).c_str());
        }
        report_pair(exp.pair);
      }
    }
    if (seen.eof || seen.cut) {
      // engine snapshot of the ending frame
      const int index = frames_ended_;
      if (index < frame_count_) {
        const Frame& frame = frames_[index];
        const int width = egb::snap_layout().width();
        Packed snaps = read_port(d.eng_snap, 2 * width);
        bool same = true;
        for (int i = 0; i < width; ++i) {
          if (snaps.get(frame.parity * width + i, 1) != frame.snap.get(i, 1)) {
            same = false;
            break;
          }
        }
        ++checks_;
        if (!same) fail("eng_snap of the ending frame differs from fc_snap");
      }
      ++frames_ended_;
      trk_ready_ = false;
      trk_wait_ = mode_ == 2 ? 0 : static_cast<int>(rng_.below(90));
    }
  }

  // idle means nothing in flight
  if (d.eng_fc_idle && issued_beats_ != seen_results_ &&
      !(d.fc_eng_valid && d.fc_eng_ready)) {
    ++checks_;
    fail("eng_fc_idle high with beats in flight");
  }
}

int Bench::run() {
  build();
  cuts_before_frame_.assign(frame_count_ + 1, 0);
  for (const Beat& beat : beats_) {
    if (beat.cut) ++cuts_before_frame_[beat.frame + 1];
  }
  for (int f = 1; f <= frame_count_; ++f) cuts_before_frame_[f] += cuts_before_frame_[f - 1];
  context_ = std::make_unique<VerilatedContext>();
  context_->fatalOnError(false);
  dut_ = std::make_unique<Vegb_engine>(context_.get());
  Vegb_engine& d = *dut_;

  d.clk = 0;
  d.rst_n = 0;
  d.fc_eng_valid = 0;
  d.fetch_eng_valid = 0;
  d.wb_eng_credit = 0;
  d.out_eng_credit = 0;
  d.trk_eng_ready = 1;
  {
    const Layout& l = egb::gain_layout();
    Packed v(l.width());
    v.set(l, "gain", frames_[0].gain.gain);
    v.set(l, "init_line", frames_[0].gain.init_line);
    v.set(l, "fresh_line", frames_[0].gain.fresh_line);
    write_port(d.trk_eng_gain, v);
  }
  for (int i = 0; i < 4; ++i) {
    d.clk = 0;
    d.eval();
    d.clk = 1;
    d.eval();
  }
  d.clk = 0;
  d.eval();
  d.rst_n = 1;
  d.eval();

  const uint64_t limit = 200000 + 60ULL * beats_.size();
  uint64_t quiet = 0;
  while (cycle_ < limit) {
    d.clk = 0;
    drive();
    d.eval();
    sample();
    context_->timeInc(1);
    d.clk = 1;
    d.eval();
    context_->timeInc(1);
    if (context_->gotError()) {
      // a bound assertion fired at this edge
      context_->gotError(false);
      ++checks_;
      fail("bound checker assertion failed (message above)");
      report_last_issue();
    }
    ++cycle_;
    const bool done = beat_index_ >= beats_.size() && exp_results_.empty() &&
                      exp_samples_.empty() && exp_wbs_.empty();
    if (done && ++quiet > 200) break;
    if (failures_ > 200) break;
  }

  const uint64_t beats = beats_.size();
  if (beat_index_ < beats_.size()) {
    char text[160];
    std::snprintf(text, sizeof text, "timeout: %zu of %" PRIu64 " beats issued",
                  beat_index_, beats);
    fail(text);
  }
  if (!exp_results_.empty() || !exp_samples_.empty() || !exp_wbs_.empty()) {
    char text[160];
    std::snprintf(text, sizeof text,
                  "missing outputs: %zu results, %zu samples, %zu records",
                  exp_results_.size(), exp_samples_.size(), exp_wbs_.size());
    fail(text);
  }
  ++checks_;
  if (seen_read_errors_ != exp_read_errors_) {
    char text[100];
    std::snprintf(text, sizeof text, "read_error events %u, expected %u",
                  seen_read_errors_, exp_read_errors_);
    fail(text);
  }
  ++checks_;
  if (seen_fetch_cuts_ != exp_cuts_) {
    char text[100];
    std::snprintf(text, sizeof text, "eng_fetch_cut pulses %u, expected %u",
                  seen_fetch_cuts_, exp_cuts_);
    fail(text);
  }
  ++checks_;
  if (!d.eng_fc_idle) fail("eng_fc_idle low after the last output");
  ++checks_;
  if (exp_cuts_ != 0 && stale_offered_ == 0) fail("no record past a cut was offered");
  ++checks_;
  if (fetch_index_ != fetches_.size()) {
    char text[100];
    std::snprintf(text, sizeof text, "%zu of %zu fetch records popped",
                  fetch_index_, fetches_.size());
    fail(text);
  }
  if (pop_mismatches_) {
    char text[120];
    std::snprintf(text, sizeof text,
                  "%" PRIu64 " fetch pops not in the cycle of an even pixel issue",
                  pop_mismatches_);
    fail(text);
  }
  d.final();

  std::printf("coverage:");
  for (int bin = 0; bin < kBins; ++bin) {
    std::printf(" %s %" PRIu64, bin_name(bin), cover_[bin]);
    if (cover_[bin] == 0) {
      ++failures_;
      std::printf(" (UNREACHED)");
    }
  }
  std::printf("\n");
  report_latency();
  std::printf("issue: %" PRIu64 " beats in %" PRIu64 " cycles, %" PRIu64
              " cycles with a beat offered and refused, %" PRIu64
              " of them on a first pixel, %" PRIu64
              " on another beat whose record was there (%" PRIu64
              " cut markers)\n",
              issued_beats_, cycle_, refused_, refused_sof_, refused_ready_,
              refused_marker_);

  std::printf(
      "seed %" PRIu64 " mode %d: %d frames, %" PRIu64 " beats, %zu pairs, %" PRIu64
      " cycles, %" PRIu64 " checks, %u read errors, %u cuts, %d failures\n",
      seed_, mode_, frame_count_, beats, fetches_.size(), cycle_, checks_,
      exp_read_errors_, exp_cuts_, failures_);
  return failures_ == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int frames = 400;
  int mode = 0;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+frames=", 8) == 0) frames = std::atoi(argv[i] + 8);
    if (std::strncmp(argv[i], "+mode=", 6) == 0) mode = std::atoi(argv[i] + 6);
  }
  Bench bench(seed, frames, mode);
  return bench.run();
}
