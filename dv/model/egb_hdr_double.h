#ifndef EGB_HDR_DOUBLE_H
#define EGB_HDR_DOUBLE_H

#include "egb_hdr_arith.h"

namespace egb {

// the merge in real arithmetic, rounded nowhere; luma is U and chroma V in
// their fixed-point units, out_y and out_c the outputs clamped but not rounded
struct HdrDoubleOut {
  double weight = 0.0;
  double pair_weight = 0.0;
  double luma = 0.0;
  double chroma = 0.0;
  double gain = 0.0;
  double out_y = 0.0;
  double out_c = 0.0;
};

// luma is the merged luma Y in codes, not U
double hdr_double_gain(const uint32_t curve[65], double luma);

void hdr_double_merge(const HdrSettings& s, const HdrPixel* pixels, int count, HdrDoubleOut* out);

}  // namespace egb

#endif
