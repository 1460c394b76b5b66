#ifndef EGB_DENOISE_MODEL_H
#define EGB_DENOISE_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

#include "egb_mask_class.h"
#include "egb_model.h"

namespace egb {

// settings that the blender copies at the first result of a frame
struct DenoiseConfig {
  uint32_t width = 0;
  uint32_t height = 0;
  bool color = false;
  uint32_t strength = 8;
};

// tables of the blender
uint32_t denoise_strength_weight(uint32_t strength);  // S[s], Q0.8
uint32_t denoise_reciprocal(uint32_t count);          // R[n], 0 outside 8..52
uint32_t denoise_feather_weight(uint32_t count);      // FE[q], Q0.8

// near_rank0 of pixel p of a pair, from the record as fetched and the gain
// of the pair
bool near_rank0(const Record& fetched, bool fetched_err, const PixelIn pix[2], int p,
                uint32_t gain);

// one beat of m_axis_video
struct BlendBeat {
  uint32_t luma = 0;
  uint32_t chroma = 0;
  bool user = false;
  bool last = false;
  bool fill = false;  // completion beat of a cut frame
};

// the values behind one sent pixel
struct DenoiseTerms {
  bool eligible = false;
  bool bg = false;
  bool chroma_bg = false;
  uint32_t trust = 0;      // c, Q0.8
  uint32_t luma_b = 0;     // B_y
  uint32_t chroma_b = 0;   // B_c
  uint32_t luma_f = 0;     // F_y
  uint32_t chroma_f = 0;   // F_c
  uint32_t luma_n = 0;     // N of the luma filter
  uint32_t chroma_n = 0;   // N of the chroma filter
  uint32_t luma_min = 0;   // smallest and largest luma that took part
  uint32_t luma_max = 0;
  uint32_t feather_count = 0;  // q
};

// what the unit sends for one frame
struct DenoiseFrame {
  std::vector<BlendBeat> beats;  // pixels in raster order, then completion
  std::vector<DenoiseTerms> terms;
  uint64_t pixels = 0;  // pixels sent before the completion beats
  std::string error;
};

// results holds the frame's results in raster order as taken before the
// result marker (W * H of them for a complete frame), near their near_rank0
// flags, and classes the clean classes taken before the class marker.
DenoiseFrame denoise_frame(const DenoiseConfig& cfg, const std::vector<Result>& results,
                           const std::vector<uint8_t>& near,
                           const std::vector<uint8_t>& classes, bool cut);

// pixels of a cut frame that are sent before the completion, of `classes`
// classes taken
uint64_t denoise_sent_before_cut(uint32_t width, uint64_t classes);

// one pixel of the engine's results in real arithmetic
struct RealPixel {
  double luma = 0.0;
  double chroma = 0.0;
  bool pad = false;
  bool matched = false;
  bool near = false;
  double weight = 0.0;  // weight of the matched component, 0 to 1
  double mean = 0.0;    // mu_match in LSB
  double rank0_mean = 0.0;
  double cb = 512.0;    // chroma means in LSB
  double cr = 512.0;
};

struct RealFrame {
  std::vector<double> luma;
  std::vector<double> chroma;
};

// the blend of a complete frame without rounding, strength and feather as
// fractions of one
RealFrame denoise_frame_real(const DenoiseConfig& cfg, const std::vector<RealPixel>& pixels,
                             const std::vector<uint8_t>& classes);

}  // namespace egb

#endif
