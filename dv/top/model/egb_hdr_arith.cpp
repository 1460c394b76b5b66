#include "egb_hdr_arith.h"

namespace egb {

int64_t hdr_round_shift(__int128 value, int shift) {
  if (shift == 0) return static_cast<int64_t>(value);
  __int128 unit = static_cast<__int128>(1) << shift;
  __int128 floor = value >= 0 ? value / unit : -((-value + unit - 1) / unit);
  __int128 rest = value - floor * unit;
  __int128 half = unit / 2;
  if (rest > half || (rest == half && (floor & 1) != 0)) floor++;
  return static_cast<int64_t>(floor);
}

uint32_t hdr_gain(const uint32_t curve[65], uint32_t luma) {
  if (luma < 16) return curve[0];
  int exponent = 31 - __builtin_clz(luma);
  uint32_t fraction = (luma << (19 - exponent)) & 0x7FFFF;
  int segment = 4 * (exponent - 4) + static_cast<int>(fraction >> 17);
  int64_t position = fraction & 0x1FFFF;
  int64_t low = curve[segment];
  int64_t high = curve[segment + 1];
  __int128 value = (static_cast<__int128>(low) << 17) + position * (high - low);
  return static_cast<uint32_t>(hdr_round_shift(value, 17));
}

void hdr_merge_pair(const HdrSettings& s, const HdrPixel* pixels, int count, uint32_t* out,
                    HdrTrace* trace) {
  int64_t ratio = s.ratio;
  int64_t scaled_luma[2] = {};
  int64_t scaled_chroma[2] = {};
  int64_t weight[2] = {};

  // weights
  for (int index = 0; index < count; index++) {
    const HdrPixel& pixel = pixels[index];
    int64_t long_y = pixel.long_y;
    scaled_luma[index] = static_cast<int64_t>(pixel.short_y) * ratio;
    scaled_chroma[index] = (static_cast<int64_t>(pixel.short_c) - 512) * ratio;
    if (!pixel.has_long) {
      weight[index] = kHdrWeightOne;
      continue;
    }
    int64_t w = (long_y - static_cast<int64_t>(s.knee)) * static_cast<int64_t>(s.slope);
    w = w < 0 ? 0 : (w > kHdrWeightOne ? kHdrWeightOne : w);
    int64_t difference = 256 * long_y - scaled_luma[index];
    if (difference < 0) difference = -difference;
    if (w > 0 && w < kHdrWeightOne && difference > 256 * static_cast<int64_t>(s.ghost)) {
      w = kHdrWeightOne;
    }
    weight[index] = w;
  }
  int64_t pair_weight = weight[0];
  if (count == 2 && weight[1] > pair_weight) pair_weight = weight[1];

  // merged luma and chroma, and the gains
  int64_t luma[2] = {};
  int64_t chroma[2] = {};
  int64_t gain[2] = {};
  for (int index = 0; index < count; index++) {
    const HdrPixel& pixel = pixels[index];
    int64_t long_y = pixel.has_long ? pixel.long_y : 0;
    int64_t long_c = pixel.has_long ? static_cast<int64_t>(pixel.long_c) - 512 : 0;
    __int128 u = (static_cast<__int128>(long_y) << 20) +
                 static_cast<__int128>(weight[index]) * (scaled_luma[index] - 256 * long_y);
    __int128 v = (static_cast<__int128>(long_c) << 20) +
                 static_cast<__int128>(pair_weight) * (scaled_chroma[index] - 256 * long_c);
    luma[index] = hdr_round_shift(u, 14);
    chroma[index] = hdr_round_shift(v, 14);
    gain[index] = hdr_gain(s.curve, static_cast<uint32_t>(luma[index]));
  }
  int64_t gain_sum = count == 2 ? gain[0] + gain[1] : 2 * gain[0];

  // tone curve and packing
  for (int index = 0; index < count; index++) {
    int64_t y = hdr_round_shift(static_cast<__int128>(luma[index]) * gain[index], 22);
    int64_t c = 512 + hdr_round_shift(static_cast<__int128>(chroma[index]) * gain_sum, 23);
    y = y < 0 ? 0 : (y > 1023 ? 1023 : y);
    c = c < 0 ? 0 : (c > 1023 ? 1023 : c);
    out[index] = static_cast<uint32_t>(y) | (static_cast<uint32_t>(c) << 10);
    if (trace) {
      trace[index].weight = static_cast<uint32_t>(weight[index]);
      trace[index].pair_weight = static_cast<uint32_t>(pair_weight);
      trace[index].luma = static_cast<uint32_t>(luma[index]);
      trace[index].chroma = static_cast<int32_t>(chroma[index]);
      trace[index].gain = static_cast<uint32_t>(gain[index]);
    }
  }
}

void hdr_merge_pair(const HdrSettings& s, const HdrPixel* pixels, int count, uint32_t* out) {
  hdr_merge_pair(s, pixels, count, out, nullptr);
}

}  // namespace egb
