#include <array>
#include <cmath>
#include <cstdint>

// C entry points to a fixed-point tracker model for the stimulus scripts,
// written from the interface specification, Illumination tracker

namespace {

constexpr uint32_t kGainOne = 16384;
constexpr uint32_t kLineNone = 4095;
constexpr int kBins = 40;
constexpr int kBinCenter = 20;
constexpr int kTableBits = 9;

struct Config {
  bool enable = false;
  uint64_t majority = 0;
  uint64_t dead = 0;
  uint64_t clamp_low = kGainOne;
  uint64_t clamp_high = kGainOne;
};

struct Gains {
  uint32_t gain = kGainOne;
  uint32_t init_line = kLineNone;
};

uint64_t round_half_even_div(uint64_t numerator, uint64_t denominator) {
  uint64_t quotient = numerator / denominator;
  uint64_t remainder = numerator % denominator;
  if (2 * remainder > denominator ||
      (2 * remainder == denominator && (quotient & 1))) {
    ++quotient;
  }
  return quotient;
}

uint32_t log_fixed(uint32_t value) {
  static const std::array<uint32_t, 1 << kTableBits> table = [] {
    std::array<uint32_t, 1 << kTableBits> entries{};
    for (uint32_t i = 0; i < entries.size(); ++i) {
      entries[i] = static_cast<uint32_t>(
          std::lround(1024.0 * std::log2(1.0 + i / double(1 << kTableBits))));
    }
    return entries;
  }();
  int lead = 9;
  while (lead > 0 && !((value >> lead) & 1U)) --lead;
  uint32_t normal = (value << (9 - lead)) & 0x3FF;
  return 1024U * static_cast<uint32_t>(lead) + table[normal & 0x1FF];
}

class Tracker {
 public:
  void reset() { *this = Tracker(); }

  void begin(const Config& cfg) {
    cfg_ = cfg;
    clear();
  }

  void feed(bool eof, bool cut, bool stable, uint32_t line, uint32_t luma,
            uint32_t mean) {
    if (!cut && stable) add(luma, mean);
    if (!(eof || cut)) return;

    Gains next;
    next.gain = frame_gain();
    if (cut) {
      next.init_line = (gains_.gain != kGainOne || line >= gains_.init_line)
                           ? line
                           : gains_.init_line;
    }
    gains_ = next;
    clear();
  }

  Gains gains() const { return gains_; }

 private:
  void clear() {
    total_ = 0;
    count_.fill(0);
    luma_sum_.fill(0);
    mean_sum_.fill(0);
    fullest_ = kBinCenter;
    fullest_count_ = 0;
  }

  void add(uint32_t luma, uint32_t mean) {
    int32_t ratio = static_cast<int32_t>(log_fixed(luma)) -
                    static_cast<int32_t>(log_fixed(mean));
    // arithmetic shift gives the floor for negative ratios
    int bin = (ratio >> 5) + kBinCenter;
    ++total_;
    if (bin < 0 || bin >= kBins) return;
    ++count_[bin];
    luma_sum_[bin] += luma;
    mean_sum_[bin] += mean;
    if (count_[bin] > fullest_count_) {
      fullest_count_ = count_[bin];
      fullest_ = bin;
    }
  }

  uint32_t frame_gain() const {
    if (!cfg_.enable) return kGainOne;
    uint64_t sum_count = 0;
    uint64_t sum_luma = 0;
    uint64_t sum_mean = 0;
    for (int k = fullest_ - 1; k <= fullest_ + 1; ++k) {
      if (k < 0 || k >= kBins) continue;
      sum_count += count_[k];
      sum_luma += luma_sum_[k];
      sum_mean += mean_sum_[k];
    }
    if (sum_count == 0 || 256 * sum_count < cfg_.majority * total_) {
      return kGainOne;
    }
    uint64_t ratio = round_half_even_div(sum_luma << 14, sum_mean);
    if (ratio > 65535) ratio = 65535;
    uint64_t offset = ratio > kGainOne ? ratio - kGainOne : kGainOne - ratio;
    if (offset <= cfg_.dead) return kGainOne;
    uint64_t clamped = ratio;
    if (clamped < cfg_.clamp_low) clamped = cfg_.clamp_low;
    if (clamped > cfg_.clamp_high) clamped = cfg_.clamp_high;
    return static_cast<uint32_t>(clamped);
  }

  Config cfg_;
  Gains gains_;
  uint64_t total_ = 0;
  std::array<uint64_t, kBins> count_{};
  std::array<uint64_t, kBins> luma_sum_{};
  std::array<uint64_t, kBins> mean_sum_{};
  int fullest_ = kBinCenter;
  uint64_t fullest_count_ = 0;
};

Config tracker_config(int enable, uint32_t majority, uint32_t dead,
                      uint32_t clamp_low, uint32_t clamp_high) {
  Config cfg;
  cfg.enable = enable != 0;
  cfg.majority = majority;
  cfg.dead = dead;
  cfg.clamp_low = clamp_low;
  cfg.clamp_high = clamp_high;
  return cfg;
}

}  // namespace

extern "C" {

void* egb_trk_new() { return new Tracker(); }

void egb_trk_delete(void* model) { delete static_cast<Tracker*>(model); }

void egb_trk_reset(void* model) { static_cast<Tracker*>(model)->reset(); }

void egb_trk_begin(void* model, int enable, uint32_t majority, uint32_t dead,
                   uint32_t clamp_low, uint32_t clamp_high) {
  static_cast<Tracker*>(model)->begin(
      tracker_config(enable, majority, dead, clamp_low, clamp_high));
}

void egb_trk_feed(void* model, int sof, int eof, int cut, int stable,
                  int parity, uint32_t line, uint32_t luma, uint32_t mean) {
  (void)sof;
  (void)parity;
  static_cast<Tracker*>(model)->feed(eof != 0, cut != 0, stable != 0, line,
                                     luma, mean);
}

void egb_trk_gain(const void* model, uint32_t* gains) {
  Gains gain = static_cast<const Tracker*>(model)->gains();
  gains[0] = gain.gain;
  gains[1] = gain.init_line;
}

uint32_t egb_trk_log(uint32_t value) { return log_fixed(value); }

// Counts the stray stable samples, one of every 10-bit luma and mu0 counted
// ahead of a frame of stable samples, after which the frame's gain equals
// the gain without the stray, which is returned in unchanged_gain. A stray
// value of 0 is logged as 0, as the tracker's leading-one search gives it.
uint64_t egb_trk_stray_escapes(int enable, uint32_t majority, uint32_t dead,
                               uint32_t clamp_low, uint32_t clamp_high,
                               int count, const uint32_t* luma,
                               const uint32_t* mean,
                               uint32_t* unchanged_gain) {
  const Config cfg =
      tracker_config(enable, majority, dead, clamp_low, clamp_high);

  Tracker clean;
  clean.begin(cfg);
  for (int i = 0; i < count; ++i) clean.feed(false, false, true, 0, luma[i], mean[i]);
  clean.feed(true, false, false, 0, 0, 0);
  const uint32_t unchanged = clean.gains().gain;
  *unchanged_gain = unchanged;

  Tracker start;
  start.begin(cfg);
  Tracker model;
  uint64_t escapes = 0;
  for (uint32_t stray_luma = 0; stray_luma < 1024; ++stray_luma) {
    for (uint32_t stray_mean = 0; stray_mean < 1024; ++stray_mean) {
      model = start;
      model.feed(false, false, true, 0, stray_luma, stray_mean);
      for (int i = 0; i < count; ++i) {
        model.feed(false, false, true, 0, luma[i], mean[i]);
      }
      model.feed(true, false, false, 0, 0, 0);
      if (model.gains().gain == unchanged) ++escapes;
    }
  }
  return escapes;
}

}  // extern "C"
