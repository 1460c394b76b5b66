#include "egb_denoise_model.h"

#include <algorithm>
#include <cstdlib>

namespace egb {

namespace {

constexpr uint32_t kStrengths = 16;
constexpr uint32_t kFeatherCounts = 13;
constexpr uint32_t kFilterMin = 8;
constexpr uint32_t kFilterMax = 52;
constexpr int kRadius = 2;

constexpr uint32_t kKernel[5][5] = {{1, 1, 2, 1, 1},
                                    {1, 2, 4, 2, 1},
                                    {2, 4, 8, 4, 2},
                                    {1, 2, 4, 2, 1},
                                    {1, 1, 2, 1, 1}};

int64_t round_even(int64_t value, int shift) {
  if (shift <= 0) return value;
  const int64_t quotient = value >> shift;
  const int64_t remainder = value - (quotient << shift);
  const int64_t half = int64_t{1} << (shift - 1);
  return quotient + (remainder > half || (remainder == half && (quotient & 1)) ? 1 : 0);
}

// numerator / denominator, half to even, both positive
uint32_t round_ratio(uint64_t numerator, uint64_t denominator) {
  const uint64_t quotient = numerator / denominator;
  const uint64_t twice = 2 * (numerator % denominator);
  const bool up = twice > denominator || (twice == denominator && (quotient & 1));
  return static_cast<uint32_t>(quotient + (up ? 1 : 0));
}

uint32_t trust_of(const Result& result, bool near) {
  if (near) return 256;
  return result.matched ? std::min<uint32_t>(2 * result.confidence, 256) : 0;
}

uint32_t target_of(const Result& result, bool near) {
  return near ? result.mu_rank0 : result.mu_match;
}

uint32_t channel_mean(const Result& result) {
  return (result.x & 1) ? result.cmu_cr : result.cmu_cb;
}

// min(rne(v * (65536 - w) + w * t, 18), 1023), v in 10-bit code values
uint32_t toward(uint32_t value, uint32_t weight, uint32_t target) {
  const int64_t sum = static_cast<int64_t>(value << 2) * (65536 - weight) +
                      static_cast<int64_t>(weight) * target;
  return static_cast<uint32_t>(std::min<int64_t>(round_even(sum, 18), 1023));
}

}  // namespace

uint32_t denoise_strength_weight(uint32_t strength) {
  if (strength >= kStrengths) return 0;
  return round_ratio(256 * strength, 15);
}

uint32_t denoise_reciprocal(uint32_t count) {
  if (count < kFilterMin || count > kFilterMax) return 0;
  return round_ratio(uint64_t{1} << 22, count);
}

uint32_t denoise_feather_weight(uint32_t count) {
  if (count >= kFeatherCounts) return 0;
  return round_ratio(256 * count, 12);
}

bool near_rank0(const Record& fetched, bool fetched_err, const PixelIn pix[2], int p,
                uint32_t gain) {
  if (pix[p].pad) return false;
  if (pix[0].init || pix[1].init || fetched_err || fetched.count == 0) return true;
  const PixModel& model = fetched.pix[p];
  int64_t mean = model.mu0;
  if (gain != kGainOne) {
    mean = std::min<int64_t>(round_even(mean * gain, kGainFrac), (int64_t{1} << kMu0W) - 1);
  }
  const int64_t distance = (static_cast<int64_t>(pix[p].luma) << kMu0Frac) - mean;
  return distance * distance <= (int64_t{25} * model.var0) << 11;
}

uint64_t denoise_sent_before_cut(uint32_t width, uint64_t classes) {
  // a pair waits for the class W + 1 pixels after its odd pixel, at a line end as well
  return classes > width ? (classes - width - 1) & ~uint64_t{1} : 0;
}

DenoiseFrame denoise_frame(const DenoiseConfig& cfg, const std::vector<Result>& results,
                           const std::vector<uint8_t>& near,
                           const std::vector<uint8_t>& classes, bool cut) {
  DenoiseFrame frame;
  const uint32_t width = cfg.width;
  const uint32_t height = cfg.height;
  const uint64_t total = static_cast<uint64_t>(width) * height;
  if (width == 0 || height == 0 || (width & 1) || cfg.strength >= kStrengths) {
    frame.error = "frame settings out of range";
    return frame;
  }
  if (near.size() != results.size()) {
    frame.error = "one near_rank0 flag per result needed";
    return frame;
  }
  if (cut ? results.size() >= total || classes.size() >= total
          : results.size() != total || classes.size() != total) {
    frame.error = "result or class count does not fit the frame size";
    return frame;
  }
  if (cut && !classes.empty() && classes.size() + width + 1 > results.size()) {
    frame.error = "classes run ahead of the results";
    return frame;
  }
  for (uint64_t n = 0; n < results.size(); n++) {
    if (results[n].cut || results[n].x != n % width || results[n].line != n / width) {
      frame.error = "result " + std::to_string(n) + " out of raster order";
      return frame;
    }
  }
  for (uint64_t n = 0; n < classes.size(); n++) {
    if (classes[n] > kClassShadow) {
      frame.error = "reserved class at pixel " + std::to_string(n);
      return frame;
    }
  }

  const uint32_t weight = denoise_strength_weight(cfg.strength);
  const uint32_t threshold = 2 * cfg.strength;
  const uint64_t sent = cut ? denoise_sent_before_cut(width, classes.size()) : total;
  frame.pixels = sent;
  frame.terms.resize(sent);

  // candidates and feather of every sent pixel
  for (uint64_t n = 0; n < sent; n++) {
    const Result& own = results[n];
    const int32_t x = static_cast<int32_t>(n % width);
    const int32_t y = static_cast<int32_t>(n / width);
    const uint64_t even = n & ~uint64_t{1};
    DenoiseTerms& terms = frame.terms[n];

    // background candidate
    terms.trust = trust_of(own, near[n]);
    terms.eligible = !own.pad && (own.matched || near[n]);
    terms.luma_b = toward(own.luma, weight * terms.trust, target_of(own, near[n]));
    const uint32_t pair_trust =
        std::min(trust_of(results[even], near[even]), trust_of(results[even + 1], near[even + 1]));
    terms.chroma_b =
        cfg.color ? toward(own.chroma, weight * pair_trust, channel_mean(own)) : own.chroma;

    // spatial candidate
    uint64_t luma_sum = 0;
    uint64_t chroma_sum = 0;
    terms.luma_min = own.luma;
    terms.luma_max = own.luma;
    for (int32_t j = -kRadius; j <= kRadius; j++) {
      for (int32_t i = -kRadius; i <= kRadius; i++) {
        const int32_t wx = x + i;
        const int32_t wy = y + j;
        if (wx < 0 || wy < 0 || wx >= static_cast<int32_t>(width) ||
            wy >= static_cast<int32_t>(height)) {
          continue;
        }
        const uint64_t at = static_cast<uint64_t>(wy) * width + wx;
        if (at >= results.size()) {
          frame.error = "window of pixel " + std::to_string(n) + " not received";
          return frame;
        }
        const Result& other = results[at];
        if (other.pad) continue;
        const uint32_t k = kKernel[j + kRadius][i + kRadius];
        if (static_cast<uint32_t>(std::abs(static_cast<int32_t>(other.luma) -
                                           static_cast<int32_t>(own.luma))) <= threshold) {
          terms.luma_n += k;
          luma_sum += static_cast<uint64_t>(k) * other.luma;
          terms.luma_min = std::min(terms.luma_min, other.luma);
          terms.luma_max = std::max(terms.luma_max, other.luma);
        }
        if ((i & 1) == 0 &&
            static_cast<uint32_t>(std::abs(static_cast<int32_t>(other.chroma) -
                                           static_cast<int32_t>(own.chroma))) <= threshold) {
          terms.chroma_n += k;
          chroma_sum += static_cast<uint64_t>(k) * other.chroma;
        }
      }
    }
    const int64_t luma_filtered =
        round_even(static_cast<int64_t>(luma_sum) * denoise_reciprocal(terms.luma_n), 20);
    terms.luma_f = static_cast<uint32_t>(round_even(
        static_cast<int64_t>(own.luma << 2) * (256 - weight) + weight * luma_filtered, 10));
    if (cfg.color) {
      const int64_t chroma_filtered =
          round_even(static_cast<int64_t>(chroma_sum) * denoise_reciprocal(terms.chroma_n), 20);
      terms.chroma_f = static_cast<uint32_t>(round_even(
          static_cast<int64_t>(own.chroma << 2) * (256 - weight) + weight * chroma_filtered, 10));
    } else {
      terms.chroma_f = own.chroma;
    }
    if (!own.pad && (terms.luma_f < terms.luma_min || terms.luma_f > terms.luma_max)) {
      frame.error = "filtered luma of pixel " + std::to_string(n) + " outside its window";
      return frame;
    }

    // feather window of the pair
    const int32_t left = x & ~1;
    for (int32_t j = -1; j <= 1; j++) {
      for (int32_t i = -1; i <= 2; i++) {
        const int32_t wx = left + i;
        const int32_t wy = y + j;
        if (wx < 0 || wy < 0 || wx >= static_cast<int32_t>(width) ||
            wy >= static_cast<int32_t>(height)) {
          terms.feather_count++;
          continue;
        }
        const uint64_t at = static_cast<uint64_t>(wy) * width + wx;
        if (at >= classes.size()) {
          frame.error = "classes around pixel " + std::to_string(n) + " not received";
          return frame;
        }
        terms.feather_count += classes[at] == kClassBg;
      }
    }
    terms.bg = classes[n] == kClassBg && terms.eligible;
  }

  // output beats
  frame.beats.reserve(sent + width);
  for (uint64_t n = 0; n < sent; n++) {
    DenoiseTerms& terms = frame.terms[n];
    const DenoiseTerms& partner = frame.terms[n ^ 1];
    terms.chroma_bg = terms.bg && partner.bg;
    const uint32_t feather = denoise_feather_weight(terms.feather_count);
    BlendBeat beat;
    beat.user = n == 0;
    beat.last = n % width == width - 1;
    if (results[n].pad) {
      beat.luma = kVoidLuma;
      beat.chroma = kVoidChroma;
    } else {
      beat.luma = terms.bg ? static_cast<uint32_t>(round_even(
                                 static_cast<int64_t>(terms.luma_f) * (256 - feather) +
                                     static_cast<int64_t>(terms.luma_b) * feather,
                                 8))
                           : terms.luma_f;
      beat.chroma = terms.chroma_bg ? static_cast<uint32_t>(round_even(
                                          static_cast<int64_t>(terms.chroma_f) * (256 - feather) +
                                              static_cast<int64_t>(terms.chroma_b) * feather,
                                          8))
                                    : terms.chroma_f;
    }
    frame.beats.push_back(beat);
  }

  // completion of an open line of a cut frame
  if (sent % width) {
    for (uint64_t n = sent; n % width; n++) {
      BlendBeat beat;
      beat.luma = kVoidLuma;
      beat.chroma = kVoidChroma;
      beat.last = n % width == width - 1;
      beat.fill = true;
      frame.beats.push_back(beat);
    }
  }
  return frame;
}

RealFrame denoise_frame_real(const DenoiseConfig& cfg, const std::vector<RealPixel>& pixels,
                             const std::vector<uint8_t>& classes) {
  const int32_t width = static_cast<int32_t>(cfg.width);
  const int32_t height = static_cast<int32_t>(cfg.height);
  const size_t total = static_cast<size_t>(width) * height;
  const double strength = cfg.strength / 15.0;
  const double threshold = 2.0 * cfg.strength;
  RealFrame out;
  out.luma.assign(total, static_cast<double>(kVoidLuma));
  out.chroma.assign(total, static_cast<double>(kVoidChroma));
  if (pixels.size() != total || classes.size() != total) return out;

  auto trust = [](const RealPixel& p) {
    if (p.near) return 1.0;
    return p.matched ? std::min(2.0 * p.weight, 1.0) : 0.0;
  };
  auto background = [&](size_t at) {
    const RealPixel& p = pixels[at];
    return classes[at] == kClassBg && !p.pad && (p.matched || p.near);
  };

  for (int32_t y = 0; y < height; y++) {
    for (int32_t x = 0; x < width; x++) {
      const size_t n = static_cast<size_t>(y) * width + x;
      const RealPixel& own = pixels[n];
      if (own.pad) continue;
      const size_t even = n & ~size_t{1};

      // background candidates
      const double luma_weight = strength * trust(own);
      const double target = own.near ? own.rank0_mean : own.mean;
      const double luma_b = own.luma + luma_weight * (target - own.luma);
      const double chroma_weight =
          strength * std::min(trust(pixels[even]), trust(pixels[even + 1]));
      const double chroma_mean = (x & 1) ? own.cr : own.cb;
      const double chroma_b = own.chroma + chroma_weight * (chroma_mean - own.chroma);

      // spatial candidates
      double luma_n = 0.0, luma_sum = 0.0, chroma_n = 0.0, chroma_sum = 0.0;
      for (int32_t j = -kRadius; j <= kRadius; j++) {
        for (int32_t i = -kRadius; i <= kRadius; i++) {
          const int32_t wx = x + i;
          const int32_t wy = y + j;
          if (wx < 0 || wy < 0 || wx >= width || wy >= height) continue;
          const RealPixel& other = pixels[static_cast<size_t>(wy) * width + wx];
          if (other.pad) continue;
          const double k = kKernel[j + kRadius][i + kRadius];
          if (std::abs(other.luma - own.luma) <= threshold) {
            luma_n += k;
            luma_sum += k * other.luma;
          }
          if ((i & 1) == 0 && std::abs(other.chroma - own.chroma) <= threshold) {
            chroma_n += k;
            chroma_sum += k * other.chroma;
          }
        }
      }
      const double luma_f = own.luma + strength * (luma_sum / luma_n - own.luma);
      const double chroma_f = own.chroma + strength * (chroma_sum / chroma_n - own.chroma);

      // feather
      int count = 0;
      const int32_t left = x & ~1;
      for (int32_t j = -1; j <= 1; j++) {
        for (int32_t i = -1; i <= 2; i++) {
          const int32_t wx = left + i;
          const int32_t wy = y + j;
          const bool outside = wx < 0 || wy < 0 || wx >= width || wy >= height;
          count += outside || classes[static_cast<size_t>(wy) * width + wx] == kClassBg;
        }
      }
      const double feather = count / 12.0;
      out.luma[n] = background(n) ? luma_f + feather * (luma_b - luma_f) : luma_f;
      if (!cfg.color) {
        out.chroma[n] = own.chroma;
      } else {
        const bool pair_bg = background(even) && background(even + 1);
        out.chroma[n] = pair_bg ? chroma_f + feather * (chroma_b - chroma_f) : chroma_f;
      }
    }
  }
  return out;
}

}  // namespace egb
