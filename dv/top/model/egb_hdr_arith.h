#ifndef EGB_HDR_ARITH_H
#define EGB_HDR_ARITH_H

#include <cmath>
#include <cstdint>

namespace egb {

constexpr int kHdrKnots = 65;
constexpr uint32_t kHdrWeightOne = 4096;
constexpr uint32_t kHdrRatioMin = 0x100;
constexpr uint32_t kHdrRatioMax = 0x1000;

// K[k] = round(523776 / sqrt(Y_k)) with Y_k = 2^j * (4 + m) / 16, k = 4j + m,
// decided by comparing squares so that no real rounding can flip a knot.
// Inline, so that the register model needs no other source file.
inline void hdr_reset_curve(uint32_t curve[65]) {
  const __int128 scale = static_cast<__int128>(1) << 16;
  const __int128 numerator = scale * 1023 * 2 / 128;
  for (int knot = 0; knot < kHdrKnots; knot++) {
    int exponent = knot / 4;
    int step = knot % 4;
    __int128 quarters = (static_cast<__int128>(1) << exponent) * (4 + step);
    // n <= X  <=>  n^2 * quarters <= 4 * numerator^2
    __int128 limit = 4 * numerator * numerator;
    __int128 estimate = static_cast<__int128>(
        std::floor(static_cast<double>(numerator) / std::sqrt(static_cast<double>(quarters) / 4)));
    while (estimate > 0 && estimate * estimate * quarters > limit) estimate--;
    while ((estimate + 1) * (estimate + 1) * quarters <= limit) estimate++;
    // X against n + 1/2: (2n + 1)^2 * quarters against 4 * (2 * numerator)^2
    __int128 odd = 2 * estimate + 1;
    __int128 left = odd * odd * quarters;
    __int128 right = 4 * limit;
    __int128 value = estimate;
    if (left < right || (left == right && (estimate & 1) != 0)) value++;
    curve[knot] = static_cast<uint32_t>(value);
  }
}

// values as committed, ratio already limited
struct HdrSettings {
  uint32_t ratio = 0x1000;  // Q5.8
  uint32_t knee = 0x300;
  uint32_t slope = 0x40;  // Q4.12
  uint32_t ghost = 0x100;
  uint32_t curve[65];  // Q8.16
  HdrSettings() { hdr_reset_curve(curve); }
};

// has_long clear takes the short exposure alone
struct HdrPixel {
  uint32_t short_y = 0;
  uint32_t short_c = 0;
  uint32_t long_y = 0;
  uint32_t long_c = 0;
  bool has_long = false;
};

// intermediate values of one output pixel
struct HdrTrace {
  uint32_t weight = 0;       // w after the ghost rule, Q1.12
  uint32_t pair_weight = 0;  // wp, Q1.12
  uint32_t luma = 0;         // U, Q14.6
  int32_t chroma = 0;        // V, signed Q13.6
  uint32_t gain = 0;         // G(U), Q8.16
};

// round half to even of value / 2^shift, exact for every signed value
int64_t hdr_round_shift(__int128 value, int shift);

uint32_t hdr_gain(const uint32_t curve[65], uint32_t luma);

// one pair (count 2) or a lone pixel (count 1); out[i] holds Y in 9:0 and C
// in 19:10; trace may be null
void hdr_merge_pair(const HdrSettings& s, const HdrPixel* pixels, int count, uint32_t* out,
                    HdrTrace* trace);
void hdr_merge_pair(const HdrSettings& s, const HdrPixel* pixels, int count, uint32_t* out);

}  // namespace egb

#endif
