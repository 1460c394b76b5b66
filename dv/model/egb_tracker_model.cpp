#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>

#include "egb_model.h"

namespace egb {

namespace {

constexpr int kBins = 40;
constexpr int kBinCenter = 20;
constexpr int kLogTable = 512;

uint64_t round_half_even_div(uint64_t numerator, uint64_t denominator) {
  uint64_t quotient = numerator / denominator;
  uint64_t remainder = numerator % denominator;
  if (2 * remainder > denominator ||
      (2 * remainder == denominator && (quotient & 1))) {
    ++quotient;
  }
  return quotient;
}

}  // namespace

struct TrackerModel::State {
  Config cfg;
  bool open = false;
  uint64_t total = 0;
  uint64_t count[kBins] = {};
  uint64_t luma_sum[kBins] = {};
  uint64_t mean_sum[kBins] = {};
  int fullest = kBinCenter;
  uint64_t fullest_count = 0;
  Gain gain;

  void clear_histogram() {
    total = 0;
    for (int k = 0; k < kBins; ++k) {
      count[k] = 0;
      luma_sum[k] = 0;
      mean_sum[k] = 0;
    }
    fullest = kBinCenter;
    fullest_count = 0;
  }

  uint32_t frame_gain() const {
    if (!cfg.track_en) return kGainOne;
    uint64_t sum_count = 0;
    uint64_t sum_luma = 0;
    uint64_t sum_mean = 0;
    for (int k = fullest - 1; k <= fullest + 1; ++k) {
      if (k < 0 || k >= kBins) continue;
      sum_count += count[k];
      sum_luma += luma_sum[k];
      sum_mean += mean_sum[k];
    }
    if (sum_count == 0 || 256 * sum_count < cfg.track_majority * total) {
      return kGainOne;
    }
    uint64_t ratio = round_half_even_div(sum_luma << 14, sum_mean);
    if (ratio > 65535) ratio = 65535;
    int64_t offset = static_cast<int64_t>(ratio) - static_cast<int64_t>(kGainOne);
    if (offset < 0) offset = -offset;
    if (static_cast<uint64_t>(offset) <= cfg.track_dead) return kGainOne;
    uint64_t clamped = ratio;
    if (clamped < cfg.track_clamp_lo) clamped = cfg.track_clamp_lo;
    if (clamped > cfg.track_clamp_hi) clamped = cfg.track_clamp_hi;
    return static_cast<uint32_t>(clamped);
  }
};

TrackerModel::TrackerModel() : state_(new State) {}
TrackerModel::~TrackerModel() { delete state_; }
TrackerModel::TrackerModel(const TrackerModel& other)
    : state_(new State(*other.state_)) {}
TrackerModel& TrackerModel::operator=(const TrackerModel& other) {
  *state_ = *other.state_;
  return *this;
}

void TrackerModel::reset() { *state_ = State(); }

void TrackerModel::begin_frame(const Config& cfg) {
  state_->cfg = cfg;
  state_->open = true;
  state_->clear_histogram();
}

uint32_t TrackerModel::log2_fixed(uint32_t value) {
  static const std::array<uint32_t, kLogTable> table = [] {
    std::array<uint32_t, kLogTable> entries{};
    for (int i = 0; i < kLogTable; ++i) {
      double fraction = static_cast<double>(i) / kLogTable;
      entries[i] =
          static_cast<uint32_t>(std::lround(1024.0 * std::log2(1.0 + fraction)));
    }
    return entries;
  }();
  int lead = 9;
  while (lead > 0 && !((value >> lead) & 1U)) --lead;
  uint32_t normal = (value << (9 - lead)) & 0x3FF;
  uint32_t index = normal & (kLogTable - 1);
  return 1024U * static_cast<uint32_t>(lead) + table[index];
}

void TrackerModel::feed(const TrackSample& sample) {
  State& s = *state_;
  if (!sample.cut && sample.stable) {
    int32_t ratio = static_cast<int32_t>(log2_fixed(sample.luma)) -
                    static_cast<int32_t>(log2_fixed(sample.mu0));
    // arithmetic shift gives the floor for negative ratios
    int bin = (ratio >> 5) + kBinCenter;
    ++s.total;
    if (bin >= 0 && bin < kBins) {
      ++s.count[bin];
      s.luma_sum[bin] += sample.luma;
      s.mean_sum[bin] += sample.mu0;
      if (s.count[bin] > s.fullest_count) {
        s.fullest_count = s.count[bin];
        s.fullest = bin;
      }
    }
  }
  if (!(sample.eof || sample.cut)) return;

  Gain next;
  next.gain = s.frame_gain();
  next.fresh_line = s.gain.init_line;
  if (sample.cut) {
    // the lines the cut frame left without its gain wait for initialization
    uint32_t cut_line = sample.line;
    if (s.gain.gain != kGainOne) {
      next.init_line = cut_line;
    } else {
      next.init_line = std::max(cut_line, s.gain.init_line);
    }
  }
  s.gain = next;
  s.open = false;
  s.clear_histogram();
}

Gain TrackerModel::gain() const { return state_->gain; }

bool TrackerModel::frame_open() const { return state_->open; }

}  // namespace egb
