#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vegb_hdr_merge.h"
#include "Vegb_hdr_merge___024root.h"
#include "egb_hdr_arith.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kStages = 20;
constexpr int kKnots = 65;
constexpr int kCfgWidth = 1614;
constexpr uint32_t kRatioMin = 0x100;
constexpr uint32_t kRatioMax = 0x1000;
constexpr int64_t kWeightOne = 4096;

struct Settings {
  uint32_t ratio = 0x1000;
  uint32_t knee = 0x300;
  uint32_t slope = 0x40;
  uint32_t ghost = 0x100;
  std::array<uint32_t, kKnots> curve{};
};

struct Pair {
  bool pass = false;
  bool lone = false;
  int cfg_sel = 0;
  std::array<bool, 2> has_long{true, true};
  std::array<uint32_t, 2> short_pix{};
  std::array<uint32_t, 2> long_pix{};
};

uint32_t pixel(uint32_t luma, uint32_t chroma) { return (chroma << 10) | luma; }
uint32_t luma_of(uint32_t pix) { return pix & 0x3FF; }
uint32_t chroma_of(uint32_t pix) { return (pix >> 10) & 0x3FF; }

// expected words: passed-through pixels as the port contract states, the rest from the
// reference of the merge arithmetic
std::array<uint32_t, 2> expected_words(const Settings& settings, const Pair& pair,
                                       egb::HdrTrace* trace = nullptr) {
  if (pair.pass) return {pair.short_pix[0], pair.short_pix[1]};
  egb::HdrSettings model_settings;
  model_settings.ratio = settings.ratio;
  model_settings.knee = settings.knee;
  model_settings.slope = settings.slope;
  model_settings.ghost = settings.ghost;
  for (int knot = 0; knot < kKnots; ++knot) model_settings.curve[knot] = settings.curve[knot];
  egb::HdrPixel pixels[2];
  for (int index = 0; index < 2; ++index) {
    pixels[index].short_y = luma_of(pair.short_pix[index]);
    pixels[index].short_c = chroma_of(pair.short_pix[index]);
    pixels[index].long_y = luma_of(pair.long_pix[index]);
    pixels[index].long_c = chroma_of(pair.long_pix[index]);
    pixels[index].has_long = pair.has_long[index];
  }
  uint32_t words[2] = {0, 0};
  egb::hdr_merge_pair(model_settings, pixels, pair.lone ? 1 : 2, words, trace);
  return {words[0], words[1]};
}

// Blend weight and merged luma of one pixel, used only to steer the stimulus toward corners.
// No expected value or count comes from here.
int64_t steer_weight(const Settings& settings, uint32_t short_luma, uint32_t long_luma,
                     bool has_long) {
  if (!has_long) return kWeightOne;
  int64_t weight = (int64_t(long_luma) - int64_t(settings.knee)) * int64_t(settings.slope);
  weight = std::clamp<int64_t>(weight, 0, kWeightOne);
  int64_t gap = int64_t(short_luma) * settings.ratio - 256 * int64_t(long_luma);
  if (weight > 0 && weight < kWeightOne && std::llabs(gap) > 256 * int64_t(settings.ghost)) {
    weight = kWeightOne;
  }
  return weight;
}

int64_t steer_luma(const Settings& settings, uint32_t short_luma, uint32_t long_luma,
                   bool has_long) {
  int64_t weight = steer_weight(settings, short_luma, long_luma, has_long);
  int64_t scaled = int64_t(short_luma) * settings.ratio;
  int64_t sum = (int64_t(long_luma) << 20) + weight * (scaled - 256 * int64_t(long_luma));
  int64_t floor_value = sum >> 14;
  int64_t rest = sum & ((1 << 14) - 1);
  if (rest > (1 << 13) || (rest == (1 << 13) && (floor_value & 1))) ++floor_value;
  return floor_value;
}

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint32_t below(uint32_t limit) { return uint32_t(engine_() % limit); }
  uint32_t range(uint32_t low, uint32_t high) { return low + below(high - low + 1); }
  bool chance(int percent) { return below(100) < uint32_t(percent); }
  uint32_t bits(int width) { return uint32_t(engine_()) & ((1u << width) - 1); }
  template <typename T>
  const T& pick(const std::vector<T>& values) {
    return values[below(uint32_t(values.size()))];
  }

 private:
  std::mt19937_64 engine_;
};

enum class CurveKind { kRandom, kReset, kUnity, kFalling, kAlternate, kZero, kFull, kFlat, kSteep };
constexpr int kCurveKinds = 9;
enum class PlanKind { kRandom, kGhost, kLuma, kChromaEnds, kKneeEnds };

const char* plan_name(PlanKind kind) {
  switch (kind) {
    case PlanKind::kRandom:
      return "random";
    case PlanKind::kGhost:
      return "ghost";
    case PlanKind::kLuma:
      return "luma";
    case PlanKind::kChromaEnds:
      return "chroma ends";
    case PlanKind::kKneeEnds:
      return "knee ends";
  }
  return "?";
}

std::array<uint32_t, kKnots> reset_curve() {
  uint32_t knots[kKnots];
  egb::hdr_reset_curve(knots);
  std::array<uint32_t, kKnots> curve{};
  std::copy(knots, knots + kKnots, curve.begin());
  return curve;
}

std::array<uint32_t, kKnots> make_curve(Rng& rng, CurveKind kind) {
  std::array<uint32_t, kKnots> curve = reset_curve();
  for (int knot = 0; knot < kKnots; ++knot) {
    double position = std::ldexp(1.0 + (knot % 4) / 4.0, knot / 4 + 4);
    switch (kind) {
      case CurveKind::kRandom:
        curve[knot] = rng.bits(24);
        break;
      case CurveKind::kReset:
        break;
      case CurveKind::kUnity:
        curve[knot] = 0x10000;
        break;
      case CurveKind::kFalling:
        curve[knot] = 0xFFFFFF - uint32_t(knot) * 0x3F000 - rng.bits(12);
        break;
      case CurveKind::kAlternate:
        curve[knot] = (knot % 2) ? 0xFFFFFF : 0;
        break;
      case CurveKind::kZero:
        curve[knot] = 0;
        break;
      case CurveKind::kFull:
        curve[knot] = 0xFFFFFF;
        break;
      case CurveKind::kFlat: {
        // Y_out near a random share of full scale at every U, so one code of U or V shows
        double share = 0.25 + 0.75 * rng.below(1 << 16) / 65536.0;
        double gain = 4194304.0 * 1023.0 * share / position;
        curve[knot] = uint32_t(std::min(gain, double(0xFFFFFF)));
        break;
      }
      case CurveKind::kSteep:
        curve[knot] = rng.range(1u << 21, 1u << 23);
        break;
    }
  }
  return curve;
}

// settings of one copy and the pairs drawn for it
struct Plan {
  PlanKind kind = PlanKind::kRandom;
  Settings settings;
  std::vector<std::array<uint32_t, 2>> luma_cases;  // short and long luma
  std::vector<bool> luma_has_long;
};

// merged luma values worth hitting: 0, the end of the range that takes knot 0, the knots and
// their neighbours, and the largest values
std::vector<int64_t> luma_targets() {
  // U = 1,047,552 needs Ys = 1023 at R = 16, and any weight below one then takes U down to
  // 1,047,312 or less
  std::vector<int64_t> targets = {0, 1, 15, 1047312, 1047552};
  for (int exponent = 4; exponent < 20; ++exponent) {
    for (int quarter = 0; quarter < 4; ++quarter) {
      int64_t start = (int64_t(4 + quarter) << exponent) / 4;
      for (int64_t offset = -1; offset <= 1; ++offset) {
        int64_t value = start + offset;
        if (value >= 0 && value <= 1047552) targets.push_back(value);
      }
    }
  }
  std::sort(targets.begin(), targets.end());
  targets.erase(std::unique(targets.begin(), targets.end()), targets.end());
  return targets;
}

uint32_t draw_ratio(Rng& rng) {
  switch (rng.below(6)) {
    case 0:
      return kRatioMin;
    case 1:
      return kRatioMax;
    case 2:
      return rng.range(kRatioMin, kRatioMax - 1) | 1;
    case 3:
      return 0x100u << rng.below(5);
    default:
      return rng.range(kRatioMin, kRatioMax);
  }
}

uint32_t draw_slope(Rng& rng) {
  switch (rng.below(7)) {
    case 0:
      return 0;
    case 1:
      return 1;
    case 2:
      return 0xFFFF;
    case 3:
      return 1u << rng.below(16);
    case 4:
      return rng.range(1, 256);
    default:
      return rng.bits(16);
  }
}

uint32_t draw_ghost(Rng& rng) {
  switch (rng.below(5)) {
    case 0:
      return 0;
    case 1:
      return 0x3FFF;
    case 2:
      return rng.range(0, 64);
    default:
      return rng.bits(14);
  }
}

Plan make_plan(Rng& rng, PlanKind kind) {
  Plan plan;
  plan.kind = kind;
  Settings& settings = plan.settings;
  settings.ratio = draw_ratio(rng);
  settings.knee = rng.chance(20) ? (rng.chance(50) ? 0 : 1023) : rng.bits(10);
  settings.slope = draw_slope(rng);
  settings.ghost = draw_ghost(rng);
  settings.curve = make_curve(rng, CurveKind(rng.below(kCurveKinds)));

  switch (kind) {
    case PlanKind::kRandom:
      break;
    case PlanKind::kKneeEnds:
      settings.knee = rng.chance(50) ? 0 : 1023;
      settings.slope = rng.chance(50) ? 0xFFFF : rng.range(0, 1);
      break;
    case PlanKind::kChromaEnds:
      settings.ratio = rng.chance(70) ? kRatioMax : draw_ratio(rng);
      break;
    case PlanKind::kGhost: {
      // a blend window of some width and every pair whose gap lies next to the threshold
      settings.slope = rng.range(4, 512);
      settings.knee = rng.range(0, 900);
      settings.ratio = rng.chance(30) ? (0x100u << rng.below(5)) : rng.range(kRatioMin, kRatioMax);
      // the threshold puts one pair exactly on it or one code above it
      uint32_t window = std::min<uint32_t>(1023 - settings.knee, 4096 / settings.slope + 1);
      int64_t margin_wanted = rng.below(2);
      if (margin_wanted == 1) settings.ratio = std::min(settings.ratio | 1, kRatioMax - 1);
      for (int attempt = 0; attempt < 4096; ++attempt) {
        uint32_t short_luma = rng.bits(10);
        uint32_t long_luma = std::min<uint32_t>(settings.knee + 1 + rng.below(window), 1023);
        int64_t gap = std::llabs(int64_t(short_luma) * settings.ratio - 256 * int64_t(long_luma));
        if (gap % 256 == margin_wanted || attempt == 4095) {
          settings.ghost = uint32_t(std::min<int64_t>(gap / 256, 0x3FFF));
          break;
        }
      }
      for (uint32_t long_value = settings.knee + 1;
           long_value <= std::min<uint32_t>(1023, settings.knee + window); ++long_value) {
        for (uint32_t short_value = 0; short_value < 1024; ++short_value) {
          int64_t value = int64_t(short_value) * settings.ratio - 256 * int64_t(long_value);
          int64_t margin = std::llabs(value) - 256 * int64_t(settings.ghost);
          if (margin >= -1 && margin <= 1) {
            plan.luma_cases.push_back({short_value, long_value});
            plan.luma_has_long.push_back(true);
          }
        }
      }
      break;
    }
    case PlanKind::kLuma: {
      // small knees and steep slopes reach U below 16, large ratios the top segments
      // K = 0 and Yl = 1 give w = S and, at Ys = 0, U = round(64 - S / 64)
      if (rng.chance(30)) {
        settings.knee = 0;
        std::vector<int64_t> small;
        for (int64_t target : luma_targets()) {
          if (target > 0 && target < 64) small.push_back(target);
        }
        settings.slope =
            rng.chance(80) ? uint32_t(64 * (64 - rng.pick(small))) : rng.range(1, 4095);
        settings.ghost = rng.range(1, 0x3FFF);
      } else {
        settings.knee = rng.range(0, 1023);
        settings.slope = rng.chance(50) ? rng.range(1, 64) : draw_slope(rng);
      }
      if (rng.chance(50)) settings.ratio = rng.chance(50) ? kRatioMax : rng.range(3000, kRatioMax);
      // w = 4095 at Yl = Ys = 1023 and R = 16, the largest U below 1,047,552
      if (rng.chance(10)) {
        settings.knee = 1022;
        settings.slope = 4095;
        settings.ghost = 0x3FFF;
        settings.ratio = kRatioMax;
      }
      // a ratio that takes some short luma alone exactly to one of the upper targets
      if (rng.chance(60)) {
        std::vector<int64_t> upper;
        for (int64_t target : luma_targets()) {
          if (target >= 65536) upper.push_back(target);
        }
        int64_t target = rng.pick(upper);
        for (int attempt = 0; attempt < 64; ++attempt) {
          int64_t short_value = rng.range(uint32_t((4 * target + 4095) / 4096), 1023);
          int64_t ratio = (4 * target + short_value / 2) / short_value;
          if (ratio < kRatioMin || ratio > kRatioMax) continue;
          Settings trial = settings;
          trial.ratio = uint32_t(ratio);
          if (steer_luma(trial, uint32_t(short_value), 0, false) == target) {
            settings.ratio = uint32_t(ratio);
            break;
          }
        }
      }
      const std::vector<int64_t> targets = luma_targets();
      std::vector<int> found(targets.size(), 0);
      for (int has_long = 0; has_long < 2; ++has_long) {
        for (uint32_t long_value = 0; long_value < (has_long ? 1024u : 1u); ++long_value) {
          for (uint32_t short_value = 0; short_value < 1024; ++short_value) {
            int64_t luma = steer_luma(settings, short_value, long_value, has_long);
            auto hit = std::lower_bound(targets.begin(), targets.end(), luma);
            if (hit == targets.end() || *hit != luma) continue;
            int& hits = found[hit - targets.begin()];
            if (hits >= 4) continue;
            ++hits;
            plan.luma_cases.push_back({short_value, long_value});
            plan.luma_has_long.push_back(has_long != 0);
          }
        }
      }
      break;
    }
  }
  return plan;
}

Pair draw_pair(Rng& rng, const Plan& plan, int cfg_sel) {
  Pair pair;
  pair.cfg_sel = cfg_sel;
  pair.pass = rng.chance(5);
  pair.lone = rng.chance(8);
  for (int index = 0; index < 2; ++index) {
    pair.has_long[index] = !rng.chance(15);
    pair.short_pix[index] = rng.bits(20);
    pair.long_pix[index] = rng.bits(20);
  }
  switch (plan.kind) {
    case PlanKind::kRandom:
      break;
    case PlanKind::kKneeEnds:
      for (int index = 0; index < 2; ++index) {
        if (rng.chance(50)) {
          uint32_t luma = rng.pick(std::vector<uint32_t>{0, 1, 1022, 1023});
          pair.long_pix[index] = pixel(luma, chroma_of(pair.long_pix[index]));
        }
      }
      break;
    case PlanKind::kChromaEnds:
      for (int index = 0; index < 2; ++index) {
        uint32_t chroma = rng.pick(std::vector<uint32_t>{0, 1, 511, 512, 513, 1022, 1023});
        pair.short_pix[index] = pixel(luma_of(pair.short_pix[index]), chroma);
        if (rng.chance(50)) pair.has_long[index] = false;
        if (rng.chance(30)) {
          pair.long_pix[index] = pixel(luma_of(pair.long_pix[index]), rng.chance(50) ? 0 : 1023);
        }
      }
      break;
    case PlanKind::kGhost:
    case PlanKind::kLuma:
      if (!plan.luma_cases.empty()) {
        for (int index = 0; index < 2; ++index) {
          if (!rng.chance(80)) continue;
          size_t choice = rng.below(uint32_t(plan.luma_cases.size()));
          const auto& lumas = plan.luma_cases[choice];
          pair.short_pix[index] = pixel(lumas[0], chroma_of(pair.short_pix[index]));
          pair.long_pix[index] = pixel(lumas[1], chroma_of(pair.long_pix[index]));
          pair.has_long[index] = plan.luma_has_long[choice];
        }
      }
      break;
  }
  return pair;
}

// port packing, word 0 holding bits 31:0
template <typename Words>
void put_bits(Words& words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) {
      words[position / 32] |= mask;
    } else {
      words[position / 32] &= ~mask;
    }
  }
}

// egb_hdr_cfg_t: enable, ratio, knee, slope, ghost, curve[64:0], the first field at the MSB
void put_settings(Vegb_hdr_merge& top, int copy, const Settings& settings) {
  int base = copy * kCfgWidth;
  for (int knot = 0; knot < kKnots; ++knot) {
    put_bits(top.ctrl_merge_cfg, base + 24 * knot, 24, settings.curve[knot]);
  }
  put_bits(top.ctrl_merge_cfg, base + 1560, 14, settings.ghost);
  put_bits(top.ctrl_merge_cfg, base + 1574, 16, settings.slope);
  put_bits(top.ctrl_merge_cfg, base + 1590, 10, settings.knee);
  put_bits(top.ctrl_merge_cfg, base + 1600, 13, settings.ratio);
  put_bits(top.ctrl_merge_cfg, base + 1613, 1, 1);
}

// egb_hdr_pair_t: pass, lone, cfg_sel, has_long[1:0], short_pix[1:0], long_pix[1:0]
void put_pair(Vegb_hdr_merge& top, const Pair& pair) {
  put_bits(top.ctrl_merge_pair, 0, 20, pair.long_pix[0]);
  put_bits(top.ctrl_merge_pair, 20, 20, pair.long_pix[1]);
  put_bits(top.ctrl_merge_pair, 40, 20, pair.short_pix[0]);
  put_bits(top.ctrl_merge_pair, 60, 20, pair.short_pix[1]);
  put_bits(top.ctrl_merge_pair, 80, 1, pair.has_long[0]);
  put_bits(top.ctrl_merge_pair, 81, 1, pair.has_long[1]);
  put_bits(top.ctrl_merge_pair, 82, 1, pair.cfg_sel);
  put_bits(top.ctrl_merge_pair, 83, 1, pair.lone);
  put_bits(top.ctrl_merge_pair, 84, 1, pair.pass);
}

struct Pending {
  uint64_t clock;
  Pair pair;
  std::array<uint32_t, 2> expected;
  std::string label;
  std::array<egb::HdrTrace, 2> trace;
};

struct Counts {
  uint64_t pairs = 0;
  uint64_t checked_pixels = 0;
  uint64_t mismatches = 0;
  uint64_t inner_checks = 0;
  uint64_t inner_mismatches = 0;
  uint64_t timing_errors = 0;
  uint64_t pass = 0;
  uint64_t lone = 0;
  uint64_t no_long = 0;
  uint64_t weight_zero = 0;
  uint64_t weight_one = 0;
  uint64_t weight_between = 0;
  uint64_t ghost_at = 0;
  uint64_t ghost_above = 0;
  uint64_t copy_changes = 0;
  uint64_t directed = 0;
  uint64_t chroma_low = 0;
  uint64_t chroma_high = 0;
  uint64_t pair_weight_raised = 0;
  std::map<int64_t, uint64_t> luma_hits;
  std::map<std::string, uint64_t> plans;
};

class Bench {
 public:
  Bench(uint64_t seed, VerilatedContext* context)
      : rng_(seed), context_(context), top_(std::make_unique<Vegb_hdr_merge>(context)) {}

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->ctrl_merge_valid = 0;
    for (int copy = 0; copy < 2; ++copy) put_settings(*top_, copy, copies_[copy]);
    for (int cycle = 0; cycle < 4; ++cycle) tick();
    top_->rst_n = 1;
    tick();
  }

  void set_copy(int copy, const Settings& settings) {
    copies_[copy] = settings;
    put_settings(*top_, copy, settings);
    ++counts_.copy_changes;
  }

  // one clock with or without a pair
  void step(const Pair* pair, const std::string& label) {
    if (pair) {
      top_->ctrl_merge_valid = 1;
      put_pair(*top_, *pair);
      const Settings& settings = copies_[pair->cfg_sel];
      std::array<egb::HdrTrace, 2> trace;
      std::array<uint32_t, 2> expected = expected_words(settings, *pair, trace.data());
      pending_.push_back({clock_, *pair, expected, label, trace});
      count_pair(settings, *pair, trace.data());
      last_sel_clock_[pair->cfg_sel] = clock_;
    } else {
      // idle inputs carry noise, which no stage may take
      Pair noise;
      noise.pass = rng_.chance(50);
      noise.lone = rng_.chance(50);
      noise.cfg_sel = int(rng_.below(2));
      for (int index = 0; index < 2; ++index) {
        noise.has_long[index] = rng_.chance(50);
        noise.short_pix[index] = rng_.bits(20);
        noise.long_pix[index] = rng_.bits(20);
      }
      top_->ctrl_merge_valid = 0;
      put_pair(*top_, noise);
    }
    tick();
  }

  // a copy may change only when no pair that selects it is inside the merge
  bool copy_idle(int copy) const {
    return last_sel_clock_[copy] < 0 || clock_ > uint64_t(last_sel_clock_[copy]) + kStages;
  }

  void drain() {
    for (int cycle = 0; cycle < kStages + 2; ++cycle) step(nullptr, "");
  }

  Rng& rng() { return rng_; }
  Counts& counts() { return counts_; }
  bool empty() const { return pending_.empty(); }

 private:
  void tick() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++clock_;
    if (top_->rst_n) {
      check_inner();
      check_output();
    }
  }

  // Weights, merged values and gains in their stage registers against the reference's trace,
  // so that a fault that the outputs hide (a gain off by one, say) still shows. The pair of
  // clock c is in the stage k registers after edge c + k - 1.
  void check_inner() {
    const Vegb_hdr_merge___024root& root = *top_->rootp;
    for (const Pending& entry : pending_) {
      if (entry.pair.pass) continue;
      uint64_t stage = clock_ - entry.clock;
      for (int index = 0; index < (entry.pair.lone ? 1 : 2); ++index) {
        const egb::HdrTrace& trace = entry.trace[index];
        switch (stage) {
          case 4:
            compare_inner(entry, index, "weight",
                          (root.egb_hdr_merge__DOT__weight_s4 >> (13 * index)) & 0x1FFF,
                          trace.weight);
            break;
          case 5:
            if (index == 0) {
              compare_inner(entry, index, "pair weight", root.egb_hdr_merge__DOT__pair_weight_s5,
                            trace.pair_weight);
            }
            break;
          case 7:
            compare_inner(entry, index, "merged luma",
                          (root.egb_hdr_merge__DOT__merged_luma_s7 >> (20 * index)) & 0xFFFFF,
                          trace.luma);
            break;
          case 8:
            compare_inner(entry, index, "merged chroma",
                          (root.egb_hdr_merge__DOT__merged_chroma_s8 >> (20 * index)) & 0xFFFFF,
                          uint32_t(trace.chroma) & 0xFFFFF);
            break;
          case 14:
            compare_inner(entry, index, "gain",
                          (root.egb_hdr_merge__DOT__curve_merge_gain_s14 >> (24 * index)) &
                              0xFFFFFF,
                          trace.gain);
            break;
          default:
            break;
        }
      }
    }
  }

  void compare_inner(const Pending& entry, int index, const char* what, uint64_t seen,
                     uint32_t expected) {
    ++counts_.inner_checks;
    if (seen == expected) return;
    ++counts_.inner_mismatches;
    if (counts_.inner_mismatches <= 20) {
      std::printf("ERROR: %s %s of pixel %d of the pair at clock %" PRIu64
                  ": seen 0x%" PRIx64 ", expected 0x%x\n",
                  entry.label.c_str(), what, index, entry.clock, seen, expected);
    }
  }

  // the output seen after edge n belongs to clock n + 1
  void check_output() {
    if (!top_->merge_ctrl_valid) {
      if (!pending_.empty() && pending_.front().clock + kStages < clock_) {
        report_timing("missing output");
        pending_.pop_front();
      }
      return;
    }
    if (pending_.empty()) {
      report_timing("output without a pair");
      return;
    }
    Pending entry = pending_.front();
    pending_.pop_front();
    if (entry.clock + kStages != clock_) {
      report_timing("output at the wrong clock");
    }
    uint64_t data = top_->merge_ctrl_data;
    for (int index = 0; index < (entry.pair.lone ? 1 : 2); ++index) {
      uint32_t seen = uint32_t((data >> (24 * index)) & 0xFFFFFF);
      ++counts_.checked_pixels;
      if (seen != entry.expected[index]) {
        ++counts_.mismatches;
        if (counts_.mismatches <= 20) report_mismatch(entry, index, seen);
      }
    }
  }

  void report_timing(const char* what) {
    ++counts_.timing_errors;
    if (counts_.timing_errors <= 10) {
      std::printf("ERROR: %s at clock %" PRIu64 "\n", what, clock_);
    }
  }

  void report_mismatch(const Pending& entry, int index, uint32_t seen) {
    const Pair& pair = entry.pair;
    std::printf("ERROR: %s pixel %d of the pair at clock %" PRIu64 ": seen Y %u C %u (0x%06x), "
                "expected Y %u C %u (0x%06x)\n",
                entry.label.c_str(), index, entry.clock, seen & 0x3FF, (seen >> 10) & 0x3FF, seen,
                entry.expected[index] & 0x3FF, (entry.expected[index] >> 10) & 0x3FF,
                entry.expected[index]);
    std::printf("  pair: pass %d lone %d sel %d has_long %d%d short Y %u C %u / Y %u C %u "
                "long Y %u C %u / Y %u C %u\n",
                pair.pass, pair.lone, pair.cfg_sel, pair.has_long[0], pair.has_long[1],
                luma_of(pair.short_pix[0]), chroma_of(pair.short_pix[0]),
                luma_of(pair.short_pix[1]), chroma_of(pair.short_pix[1]),
                luma_of(pair.long_pix[0]), chroma_of(pair.long_pix[0]), luma_of(pair.long_pix[1]),
                chroma_of(pair.long_pix[1]));
    const Settings& used = entry_settings_.at(entry.clock);
    std::printf("  settings: ratio 0x%x knee %u slope 0x%x ghost %u knots %06x %06x ... %06x\n",
                used.ratio, used.knee, used.slope, used.ghost, used.curve[0], used.curve[1],
                used.curve[64]);
  }

  // classes of the stimulus, and the merged values that the reference traced
  void count_pair(const Settings& settings, const Pair& pair, const egb::HdrTrace* trace) {
    ++counts_.pairs;
    entry_settings_[clock_] = settings;
    if (entry_settings_.size() > 4 * kStages) entry_settings_.erase(entry_settings_.begin());
    if (pair.pass) {
      ++counts_.pass;
      return;
    }
    if (pair.lone) ++counts_.lone;
    for (int index = 0; index < (pair.lone ? 1 : 2); ++index) {
      uint32_t short_luma = luma_of(pair.short_pix[index]);
      uint32_t long_luma = luma_of(pair.long_pix[index]);
      if (!pair.has_long[index]) {
        ++counts_.no_long;
      } else {
        int64_t raw = (int64_t(long_luma) - int64_t(settings.knee)) * int64_t(settings.slope);
        if (raw <= 0) {
          ++counts_.weight_zero;
        } else if (raw >= kWeightOne) {
          ++counts_.weight_one;
        } else {
          ++counts_.weight_between;
          int64_t gap = int64_t(short_luma) * settings.ratio - 256 * int64_t(long_luma);
          int64_t margin = std::llabs(gap) - 256 * int64_t(settings.ghost);
          if (margin == 0) ++counts_.ghost_at;
          if (margin == 1) ++counts_.ghost_above;
        }
      }
      ++counts_.luma_hits[trace[index].luma];
      if (trace[index].chroma == -524288) ++counts_.chroma_low;
      if (trace[index].chroma == 523264) ++counts_.chroma_high;
      if (trace[index].pair_weight > trace[index].weight) ++counts_.pair_weight_raised;
    }
  }

  Rng rng_;
  VerilatedContext* context_;
  std::unique_ptr<Vegb_hdr_merge> top_;
  std::array<Settings, 2> copies_{};
  std::map<uint64_t, Settings> entry_settings_;
  std::deque<Pending> pending_;
  std::array<int64_t, 2> last_sel_clock_{-1, -1};
  uint64_t clock_ = 0;
  Counts counts_;
};

// Cases worked out by hand from the merge arithmetic of the specification. Most take knots of
// gain one (0x010000), under which Y_out = round(U / 64) and C_out = 512 + round(V / 64).
struct HandCase {
  const char* name;
  Settings settings;
  Pair pair;
  uint32_t luma;
  uint32_t chroma;
};

std::vector<HandCase> hand_cases() {
  std::vector<HandCase> cases;
  Settings unity;
  unity.curve.fill(0x10000);
  auto add = [&](const char* name, uint32_t ratio, uint32_t knee, uint32_t slope, uint32_t ghost,
                 bool has_long, uint32_t short_pix, uint32_t long_pix, uint32_t luma,
                 uint32_t chroma) {
    HandCase hand;
    hand.name = name;
    hand.settings = unity;
    hand.settings.ratio = ratio;
    hand.settings.knee = knee;
    hand.settings.slope = slope;
    hand.settings.ghost = ghost;
    hand.pair.has_long = {has_long, has_long};
    hand.pair.short_pix = {short_pix, short_pix};
    hand.pair.long_pix = {long_pix, long_pix};
    hand.luma = luma;
    hand.chroma = chroma;
    cases.push_back(hand);
  };
  // no long pixel, R = 1: U = 64 Ys and V = 64 (Cs - 512), so the short pixel returns
  add("short alone, R 1.0", 0x100, 0, 0, 0, false, pixel(0, 0), pixel(0, 0), 0, 0);
  add("short alone, R 1.0", 0x100, 0, 0, 0, false, pixel(1023, 1023), pixel(5, 5), 1023, 1023);
  add("short alone, R 1.0", 0x100, 0, 0, 0, false, pixel(321, 700), pixel(9, 9), 321, 700);
  // long luma at the knee: w = 0, so the long pixel returns
  add("long alone, w 0", 0x1000, 600, 0xFFFF, 0, true, pixel(1000, 3), pixel(600, 77), 600, 77);
  add("long alone, w 0", 0x0A00, 1023, 0x40, 0, true, pixel(4, 1000), pixel(1023, 1023), 1023,
      1023);
  // (Yl - K) * S = 4096: w = 4096, the short pixel at R = 1 returns
  add("short by slope, w 4096", 0x100, 100, 0x1000, 0, true, pixel(77, 400), pixel(101, 900), 77,
      400);
  // R = 2, K = 500, S = 1/64, Yl = 532: w = 2048, A = 153,600, U = 36,224, Y = 566;
  // Cs = 600, Cl = 520: B = 45,056, V = 5888, C = 512 + 92
  add("half blend", 0x200, 500, 0x40, 0x3FFF, true, pixel(300, 600), pixel(532, 520), 566, 604);
  // R = 1.5, no long pixel: U = 96 Ys and V = 96 (Cs - 512), and Y_out = round(1.5 Ys) and
  // C_out = 512 + round(1.5 (Cs - 512)), each rounded half to even
  add("half to even", 0x180, 0, 0, 0, false, pixel(1, 513), pixel(0, 0), 2, 514);
  add("half to even", 0x180, 0, 0, 0, false, pixel(3, 515), pixel(0, 0), 4, 516);
  add("half to even", 0x180, 0, 0, 0, false, pixel(5, 511), pixel(0, 0), 8, 510);
  add("half to even", 0x180, 0, 0, 0, false, pixel(7, 509), pixel(0, 0), 10, 508);
  // R = 1, K = 0, S = 1/4096 (w = Yl), T = 4, Yl = 100: Ys = 95 gives |D| = 1280 > 1024 and
  // the short pixel; Ys = 96 gives |D| = 1024, w = 100, U = round(6393.75) = 6394, Y = 100
  add("ghost above", 0x100, 0, 1, 4, true, pixel(95, 512), pixel(100, 512), 95, 512);
  add("ghost at", 0x100, 0, 1, 4, true, pixel(96, 512), pixel(100, 512), 100, 512);

  // gain 64 (0x400000), R = 258/256, no long pixel: U = round(64.5 Ys) and
  // V = round(64.5 (Cs - 512)), Y_out = U and C_out = 512 + V
  Settings gain64 = unity;
  gain64.curve.fill(0x400000);
  const std::vector<std::array<uint32_t, 4>> half_cases = {{1, 513, 64, 576}, {3, 509, 194, 318}};
  for (const auto& values : half_cases) {
    HandCase hand;
    hand.name = "merged values half to even";
    hand.settings = gain64;
    hand.settings.ratio = 258;
    hand.pair.has_long = {false, false};
    hand.pair.short_pix = {pixel(values[0], values[1]), pixel(values[0], values[1])};
    hand.luma = values[2];
    hand.chroma = values[3];
    cases.push_back(hand);
  }

  // K0 of gain 64, the rest of gain one; K = 0, Yl = 1, Ys = 0: U = round(64 - w / 64), so
  // w = 3136 gives U = 15, which takes K0 alone, and Y = 15; w = 3008 gives U = 17 in
  // segment 0 at t = 2^15, G = K0 + (K1 - K0) / 4 = 3,162,112 and Y = round(12.82) = 13
  Settings first = unity;
  first.curve[0] = 0x400000;
  for (const auto& values : std::vector<std::array<uint32_t, 2>>{{3136, 15}, {3008, 13}}) {
    HandCase hand;
    hand.name = "below and in the first segment";
    hand.settings = first;
    hand.settings.knee = 0;
    hand.settings.slope = values[0];
    hand.settings.ghost = 1;
    hand.pair.short_pix = {pixel(0, 512), pixel(0, 512)};
    hand.pair.long_pix = {pixel(1, 512), pixel(1, 512)};
    hand.luma = values[1];
    hand.chroma = 512;
    cases.push_back(hand);
  }

  // K24 of gain 2 (at Y = 16) and K25 of gain 4 (at Y = 20); Ys = 18 and Cs = 522 at R = 1,
  // no long pixel: U = 1152, halfway along segment 24, G = 196,608 (gain 3), Y = 54 and
  // C = 512 + 30
  HandCase curve_case;
  curve_case.name = "interpolated knot";
  curve_case.settings = unity;
  curve_case.settings.ratio = 0x100;
  curve_case.settings.curve[24] = 0x20000;
  curve_case.settings.curve[25] = 0x40000;
  curve_case.pair.has_long = {false, false};
  curve_case.pair.short_pix = {pixel(18, 522), pixel(18, 522)};
  curve_case.luma = 54;
  curve_case.chroma = 542;
  cases.push_back(curve_case);

  // the reset curve takes U = 1,047,552 (Ys = 1023 at R = 16, no long pixel) to segment 63 at
  // t = 130,048, between K63 = 4,375 and K64 = 4,092: G = round(4,375 - 130,048 * 283 / 2^17)
  // = round(4,094.21) = 4,094, and Y = round(1,047,552 * 4,094 / 2^22) = round(1,022.50)
  // = 1,023
  HandCase reset_case;
  reset_case.name = "reset curve top";
  reset_case.settings.curve = reset_curve();
  reset_case.settings.ratio = 0x1000;
  reset_case.pair.has_long = {false, false};
  reset_case.pair.short_pix = {pixel(1023, 512), pixel(1023, 512)};
  reset_case.luma = 1023;
  reset_case.chroma = 512;
  cases.push_back(reset_case);
  return cases;
}

uint64_t plusarg(const char* name, uint64_t fallback) {
  const char* match = Verilated::commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name + "=";
  if (match && std::strncmp(match, prefix.c_str(), prefix.size()) == 0) {
    return std::strtoull(match + prefix.size(), nullptr, 0);
  }
  return fallback;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = plusarg("seed", 1);
  uint64_t rounds = plusarg("rounds", 400);
  uint64_t gap_percent = plusarg("gaps", 20);

  Bench bench(seed, context.get());
  bench.reset();
  Rng& rng = bench.rng();
  int failures = 0;

  // hand-worked cases, each checked against the numbers above and the reference alike
  std::vector<HandCase> hands = plusarg("hand", 1) ? hand_cases() : std::vector<HandCase>{};
  for (const HandCase& hand : hands) {
    Pair pair = hand.pair;
    uint32_t word = pixel(hand.luma, hand.chroma);
    std::array<uint32_t, 2> model = expected_words(hand.settings, pair);
    if (model[0] != word) {
      std::printf("ERROR: reference gives Y %u C %u for hand case %s, worked out Y %u C %u\n",
                  model[0] & 0x3FF, (model[0] >> 10) & 0x3FF, hand.name, hand.luma, hand.chroma);
      ++failures;
    }
    bench.set_copy(0, hand.settings);
    bench.step(&pair, std::string("hand case ") + hand.name);
    bench.drain();
    ++bench.counts().directed;
  }

  std::array<Plan, 2> plans = {make_plan(rng, PlanKind::kRandom),
                               make_plan(rng, PlanKind::kRandom)};
  bench.set_copy(0, plans[0].settings);
  bench.set_copy(1, plans[1].settings);
  const std::vector<PlanKind> kinds = {PlanKind::kRandom, PlanKind::kRandom, PlanKind::kGhost,
                                       PlanKind::kLuma,   PlanKind::kLuma,   PlanKind::kChromaEnds,
                                       PlanKind::kKneeEnds};

  for (uint64_t round = 0; round < rounds; ++round) {
    int copy = int(round % 2);
    // pairs of the other copy only, until every pair of this copy has left
    while (!bench.copy_idle(copy)) {
      if (rng.chance(int(gap_percent))) {
        bench.step(nullptr, "");
      } else {
        Pair pair = draw_pair(rng, plans[1 - copy], 1 - copy);
        bench.step(&pair, plan_name(plans[1 - copy].kind));
      }
    }
    plans[copy] = make_plan(rng, rng.pick(kinds));
    bench.set_copy(copy, plans[copy].settings);
    ++bench.counts().plans[plan_name(plans[copy].kind)];
    uint32_t length = rng.range(20, 600);
    for (uint32_t index = 0; index < length; ++index) {
      if (rng.chance(int(gap_percent))) {
        bench.step(nullptr, "");
        continue;
      }
      int sel = rng.chance(60) ? copy : 1 - copy;
      if (index == 0) sel = copy;
      Pair pair = draw_pair(rng, plans[sel], sel);
      bench.step(&pair, plan_name(plans[sel].kind));
    }
  }
  bench.drain();

#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  const Counts& counts = bench.counts();
  std::vector<int64_t> targets = luma_targets();
  int targets_hit = 0;
  for (int64_t target : targets) {
    if (counts.luma_hits.count(target)) ++targets_hit;
  }
  std::printf("hdr merge seed %" PRIu64 ": %" PRIu64 " pairs (%" PRIu64 " hand cases), %" PRIu64
              " pixels compared, %" PRIu64 " mismatches, %" PRIu64 " timing errors, %" PRIu64
              " inner values compared, %" PRIu64 " mismatches\n",
              seed, counts.pairs, counts.directed, counts.checked_pixels, counts.mismatches,
              counts.timing_errors, counts.inner_checks, counts.inner_mismatches);
  std::printf("  pass %" PRIu64 ", lone %" PRIu64 ", without long %" PRIu64 ", w 0 %" PRIu64
              ", w 4096 %" PRIu64 ", w between %" PRIu64 ", ghost margin 0 %" PRIu64
              ", margin 1 %" PRIu64 ", copy changes %" PRIu64 "\n",
              counts.pass, counts.lone, counts.no_long, counts.weight_zero, counts.weight_one,
              counts.weight_between, counts.ghost_at, counts.ghost_above, counts.copy_changes);
  std::printf("  merged luma targets hit %d of %zu (U 0: %" PRIu64 ", 15: %" PRIu64
              ", 1047552: %" PRIu64 ")\n",
              targets_hit, targets.size(), counts.luma_hits.count(0) ? counts.luma_hits.at(0) : 0,
              counts.luma_hits.count(15) ? counts.luma_hits.at(15) : 0,
              counts.luma_hits.count(1047552) ? counts.luma_hits.at(1047552) : 0);
  std::printf("  merged chroma -524288: %" PRIu64 ", 523264: %" PRIu64
              ", pair weight above the pixel's own: %" PRIu64 "\n",
              counts.chroma_low, counts.chroma_high, counts.pair_weight_raised);
  for (int64_t target : targets) {
    if (!counts.luma_hits.count(target)) {
      std::printf("  merged luma %" PRId64 " not reached\n", target);
    }
  }
  for (const auto& plan : counts.plans) {
    std::printf("  plan %s: %" PRIu64 " rounds\n", plan.first.c_str(), plan.second);
  }
  if (counts.mismatches || counts.timing_errors || counts.inner_mismatches || failures ||
      !bench.empty() || counts.inner_checks == 0) {
    std::printf("FAIL\n");
    return 1;
  }
  if (counts.ghost_at == 0 || counts.ghost_above == 0 || counts.chroma_low == 0 ||
      counts.chroma_high == 0 || targets_hit < int(targets.size()) / 2) {
    std::printf("FAIL: corners not reached\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
