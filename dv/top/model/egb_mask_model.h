#ifndef EGB_MASK_MODEL_H
#define EGB_MASK_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

#include "egb_mask_class.h"
#include "egb_reg_model.h"

namespace egb {

constexpr uint32_t kMaskWordBytes = 16;
constexpr uint32_t kMaskWordPixels = 64;
constexpr uint32_t kTilePixels = 64;
constexpr uint32_t kTileRowBytes = 128;
constexpr uint32_t kMaskBurstBeats = 16;
constexpr uint64_t kMaskAddrMask = (uint64_t(1) << 40) - 1;

// square structuring element of side k, the area outside the frame is 0
std::vector<uint8_t> erode(const std::vector<uint8_t>& in, uint32_t width, uint32_t height,
                           uint32_t k);
std::vector<uint8_t> dilate(const std::vector<uint8_t>& in, uint32_t width, uint32_t height,
                            uint32_t k);
// opening then closing
std::vector<uint8_t> clean_mask(const std::vector<uint8_t>& raw, uint32_t width,
                                uint32_t height, uint32_t k);

// what the shadow classifier reads of one engine result
struct ShadowInput {
  bool fg = false;  // fg and not pad
  bool pad = false;
  uint32_t luma = 0;
  uint32_t chroma = 0;
  uint32_t mu_rank0 = 0;  // Q10.2
  uint32_t cmu = 0;       // Q10.2 mean of the pixel's own channel
};

// shadow bit of every pixel of a frame
std::vector<uint8_t> shadow_mask(const FrameConfig& cfg, const std::vector<ShadowInput>& pixels);

// classes from the morphology's input (0 background, 1 foreground and not
// shadow, 2 shadow): foreground where the cleaned mask is set, shadow where it
// is clear and the input was shadow
std::vector<uint8_t> mask_classes(const std::vector<uint8_t>& input, uint32_t width,
                                  uint32_t height, uint32_t k);

// the morphology's input of a frame, as mask_classes takes it
std::vector<uint8_t> morph_input(const FrameConfig& cfg, const std::vector<ShadowInput>& pixels);

// pixels of the final mask whose every input within 2k-2 rows and columns
// lies among the first `arrived` input pixels. The shadow window needs one
// more row and column, so with the classifier in the chain fewer are sent.
uint64_t sendable_pixels(uint32_t width, uint32_t height, uint32_t k, uint64_t arrived);

// one burst of the mask port as the writer must issue it
struct MaskBurst {
  enum Kind { kLine, kTileRow } kind = kLine;
  uint32_t index = 0;  // line or tile row
  uint64_t addr = 0;
  std::vector<uint8_t> data;  // 16 bytes per beat
  uint32_t beats() const { return static_cast<uint32_t>(data.size() / kMaskWordBytes); }
};

struct MaskFrameGeometry {
  uint32_t width = 0;
  uint32_t height = 0;
  uint64_t mask_base = 0;
  uint64_t tile_base = 0;
  uint32_t stride = 0;
  uint32_t words_per_line() const { return (width + kMaskWordPixels - 1) / kMaskWordPixels; }
  uint32_t tile_rows() const { return (height + kTilePixels - 1) / kTilePixels; }
  uint64_t line_addr(uint32_t line) const {
    return (mask_base + static_cast<uint64_t>(line) * stride) & kMaskAddrMask;
  }
  uint64_t row_addr(uint32_t row) const {
    return (tile_base + static_cast<uint64_t>(row) * kTileRowBytes) & kMaskAddrMask;
  }
};

MaskFrameGeometry mask_geometry(const FrameConfig& cfg);

// the writes of a frame of which the unit received the first `received`
// pixels of `classes`, in issue order within each line and row
std::vector<MaskBurst> mask_writes(const MaskFrameGeometry& geometry,
                                   const std::vector<uint8_t>& classes, uint64_t received);

// foreground count of every tile, row by row, from the first `received` pixels
std::vector<uint32_t> tile_counts(const MaskFrameGeometry& geometry,
                                  const std::vector<uint8_t>& classes, uint64_t received);

// foreground pixels of each zone, padding pixels included
std::array<uint32_t, kZones> zone_counts(const FrameConfig& cfg,
                                         const std::vector<uint8_t>& classes);

}  // namespace egb

#endif
