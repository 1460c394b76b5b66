#ifndef EGB_SHADOW_MODEL_H
#define EGB_SHADOW_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

#include "egb_model.h"

namespace egb {

// settings that the classifier copies at the first beat of a frame
struct ShadowConfig {
  uint32_t width = 0;
  uint32_t height = 0;
  bool color = false;
  bool enable = true;
  uint32_t lo = 0x80;      // Q0.8
  uint32_t hi = 0xF3;      // Q0.8
  uint32_t chroma = 0x10;  // 10-bit code values
};

// from the frame size and the MODE and SHADOW register words
ShadowConfig shadow_config(uint32_t width, uint32_t height, uint32_t mode, uint32_t shadow);

// egb_class_t
struct ClassPix {
  bool cut = false;
  bool sof = false;
  bool eol = false;
  bool eof = false;
  bool pad = false;
  bool parity = false;
  uint32_t x = 0;
  uint32_t line = 0;
  bool fg = false;
  bool shadow = false;
};
bool operator==(const ClassPix& a, const ClassPix& b);

// the tests behind one output pixel
struct ShadowTerms {
  uint32_t sx = 0;
  uint32_t sm = 0;
  bool luma_pass = false;
  bool own_pass = false;
  bool partner_pass = false;
  int32_t error = 0;  // e(p), Q10.2
};

// what the unit sends for one frame
struct ShadowFrame {
  std::vector<ClassPix> pixels;
  std::vector<ShadowTerms> terms;
  bool cut = false;
  ClassPix marker;
  std::string error;
};

// results holds the frame's pixels in raster order as the engine issued
// them, W * H of them, or fewer when cut is set (a cut marker followed them).
// parity is the frame's, for the marker.
ShadowFrame shadow_frame(const ShadowConfig& cfg, const std::vector<Result>& results, bool cut,
                         bool parity);

// pixels of a cut frame that leave before its marker, of `taken` results
uint64_t shadow_sent_before_cut(uint32_t width, uint64_t taken);

// the morphology's input bits over the whole frame, 0 where nothing was sent
std::vector<uint8_t> morph_clean_bits(const ShadowFrame& frame, uint32_t width, uint32_t height);
std::vector<uint8_t> morph_shadow_bits(const ShadowFrame& frame, uint32_t width,
                                       uint32_t height);

}  // namespace egb

#endif
