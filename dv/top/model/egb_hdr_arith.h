#ifndef EGB_HDR_ARITH_H
#define EGB_HDR_ARITH_H

#include <cstdint>

namespace egb {

constexpr int kHdrKnots = 65;
constexpr uint32_t kHdrWeightOne = 4096;
constexpr uint32_t kHdrRatioMin = 0x100;
constexpr uint32_t kHdrRatioMax = 0x1000;

void hdr_reset_curve(uint32_t curve[65]);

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
  uint32_t luma = 0;         // U, Q14.2
  int32_t chroma = 0;        // V, signed Q13.2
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
