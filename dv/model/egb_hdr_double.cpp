#include "egb_hdr_double.h"

#include <algorithm>
#include <cmath>

namespace egb {

// four linear segments per octave of Y from 0.25, the gain held flat below
double hdr_double_gain(const uint32_t curve[65], double luma) {
  if (luma < 0.25) return curve[0];
  int exponent = 0;
  double mantissa = std::frexp(luma, &exponent);
  exponent -= 1;
  double quarters = (2.0 * mantissa - 1.0) * 4.0;
  int step = static_cast<int>(std::floor(quarters));
  int segment = 4 * (exponent + 2) + step;
  double position = quarters - step;
  if (segment >= kHdrKnots - 1) return curve[kHdrKnots - 1];
  double low = curve[segment];
  double high = curve[segment + 1];
  return low + position * (high - low);
}

void hdr_double_merge(const HdrSettings& s, const HdrPixel* pixels, int count, HdrDoubleOut* out) {
  const double one = kHdrWeightOne;
  double ratio = s.ratio / 256.0;

  // weights as fractions of one
  double weight[2] = {};
  for (int index = 0; index < count; index++) {
    const HdrPixel& pixel = pixels[index];
    if (!pixel.has_long) {
      weight[index] = 1.0;
      continue;
    }
    double w = (static_cast<double>(pixel.long_y) - s.knee) * (s.slope / one);
    w = std::min(std::max(w, 0.0), 1.0);
    double difference = std::fabs(static_cast<double>(pixel.long_y) - pixel.short_y * ratio);
    if (w > 0.0 && w < 1.0 && difference > s.ghost) w = 1.0;
    weight[index] = w;
  }
  double pair_weight = count == 2 ? std::max(weight[0], weight[1]) : weight[0];

  // merged values in luma codes, then in the units of U and V
  double gain[2] = {};
  for (int index = 0; index < count; index++) {
    const HdrPixel& pixel = pixels[index];
    double long_y = pixel.has_long ? pixel.long_y : 0.0;
    double long_c = pixel.has_long ? pixel.long_c - 512.0 : 0.0;
    double short_y = pixel.short_y * ratio;
    double short_c = (pixel.short_c - 512.0) * ratio;
    double luma = long_y + weight[index] * (short_y - long_y);
    double chroma = long_c + pair_weight * (short_c - long_c);
    out[index].weight = weight[index];
    out[index].pair_weight = pair_weight;
    out[index].luma = 64.0 * luma;
    out[index].chroma = 64.0 * chroma;
    gain[index] = hdr_double_gain(s.curve, luma);
    out[index].gain = gain[index];
  }
  double gain_sum = count == 2 ? gain[0] + gain[1] : 2.0 * gain[0];

  for (int index = 0; index < count; index++) {
    double y = out[index].luma * gain[index] / 4194304.0;
    double c = 512.0 + out[index].chroma * gain_sum / 8388608.0;
    out[index].out_y = std::min(std::max(y, 0.0), 1023.0);
    out[index].out_c = std::min(std::max(c, 0.0), 1023.0);
  }
}

}  // namespace egb
