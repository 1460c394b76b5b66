#include "egb_shadow_model.h"

#include <cstdlib>

namespace egb {

ShadowConfig shadow_config(uint32_t width, uint32_t height, uint32_t mode, uint32_t shadow) {
  ShadowConfig cfg;
  cfg.width = width;
  cfg.height = height;
  cfg.color = mode & 1;
  cfg.enable = (mode >> 1) & 1;
  cfg.lo = shadow & 0xFF;
  cfg.hi = (shadow >> 8) & 0xFF;
  cfg.chroma = (shadow >> 16) & 0xFF;
  return cfg;
}

bool operator==(const ClassPix& a, const ClassPix& b) {
  return a.cut == b.cut && a.sof == b.sof && a.eol == b.eol && a.eof == b.eof &&
         a.pad == b.pad && a.parity == b.parity && a.x == b.x && a.line == b.line &&
         a.fg == b.fg && a.shadow == b.shadow;
}

uint64_t shadow_sent_before_cut(uint32_t width, uint64_t taken) {
  return taken > width + 1u ? taken - width - 1 : 0;
}

namespace {

uint32_t luma_term(const Result& result) { return result.pad ? 0 : result.luma; }
uint32_t mean_term(const Result& result) { return result.pad ? 0 : result.mu_rank0; }

int32_t chroma_error(const Result& result) {
  const int32_t mean = (result.x & 1) ? result.cmu_cr : result.cmu_cb;
  return static_cast<int32_t>(result.chroma << 2) - mean;
}

bool channel_pass(const ShadowConfig& cfg, const Result& result) {
  if (!cfg.color || result.pad) return true;
  return static_cast<uint32_t>(std::abs(chroma_error(result))) <= (cfg.chroma << 2);
}

}  // namespace

ShadowFrame shadow_frame(const ShadowConfig& cfg, const std::vector<Result>& results, bool cut,
                         bool parity) {
  ShadowFrame frame;
  frame.cut = cut;
  frame.marker.cut = true;
  frame.marker.parity = parity;

  const uint32_t width = cfg.width;
  const uint32_t height = cfg.height;
  const uint64_t total = static_cast<uint64_t>(width) * height;
  const uint64_t taken = results.size();
  if (width == 0 || height == 0) {
    frame.error = "empty frame size";
    return frame;
  }
  if (cut ? taken >= total : taken != total) {
    frame.error = "result count does not fit the frame size";
    return frame;
  }
  for (uint64_t n = 0; n < taken; n++) {
    if (results[n].cut || results[n].x != n % width || results[n].line != n / width) {
      frame.error = "result " + std::to_string(n) + " out of raster order";
      return frame;
    }
  }

  const uint64_t sent = cut ? shadow_sent_before_cut(width, taken) : total;
  frame.pixels.reserve(sent);
  frame.terms.reserve(sent);
  for (uint64_t n = 0; n < sent; n++) {
    const Result& own = results[n];
    const int32_t x = static_cast<int32_t>(n % width);
    const int32_t y = static_cast<int32_t>(n / width);
    ShadowTerms terms;

    // window sums
    for (int32_t j = -1; j <= 1; j++) {
      for (int32_t i = -1; i <= 1; i++) {
        const int32_t wx = x + i;
        const int32_t wy = y + j;
        if (wx < 0 || wy < 0 || wx >= static_cast<int32_t>(width) ||
            wy >= static_cast<int32_t>(height)) {
          continue;
        }
        const uint64_t at = static_cast<uint64_t>(wy) * width + wx;
        if (at >= taken) {
          frame.error = "window of pixel " + std::to_string(n) + " not received";
          return frame;
        }
        terms.sx += luma_term(results[at]);
        terms.sm += mean_term(results[at]);
      }
    }

    // luma ratio
    const uint64_t scaled = static_cast<uint64_t>(terms.sx) * 1024;
    terms.luma_pass = static_cast<uint64_t>(cfg.lo) * terms.sm <= scaled &&
                      scaled <= static_cast<uint64_t>(cfg.hi) * terms.sm;

    // chroma of the pixel and its partner
    terms.error = chroma_error(own);
    terms.own_pass = channel_pass(cfg, own);
    const uint32_t partner_x = static_cast<uint32_t>(x) ^ 1u;
    terms.partner_pass = true;
    if (partner_x < width) {
      const uint64_t at = static_cast<uint64_t>(y) * width + partner_x;
      if (at >= taken) {
        frame.error = "partner of pixel " + std::to_string(n) + " not received";
        return frame;
      }
      terms.partner_pass = channel_pass(cfg, results[at]);
    }

    ClassPix pix;
    pix.sof = own.sof;
    pix.eol = own.eol;
    pix.eof = own.eof;
    pix.pad = own.pad;
    pix.parity = own.parity;
    pix.x = own.x;
    pix.line = own.line;
    pix.fg = own.fg && !own.pad;
    pix.shadow =
        cfg.enable && pix.fg && terms.luma_pass && terms.own_pass && terms.partner_pass;
    frame.pixels.push_back(pix);
    frame.terms.push_back(terms);
  }
  return frame;
}

std::vector<uint8_t> morph_clean_bits(const ShadowFrame& frame, uint32_t width,
                                      uint32_t height) {
  std::vector<uint8_t> bits(static_cast<size_t>(width) * height, 0);
  for (size_t n = 0; n < frame.pixels.size() && n < bits.size(); n++) {
    const ClassPix& pix = frame.pixels[n];
    bits[n] = pix.fg && !pix.shadow && !pix.pad;
  }
  return bits;
}

std::vector<uint8_t> morph_shadow_bits(const ShadowFrame& frame, uint32_t width,
                                       uint32_t height) {
  std::vector<uint8_t> bits(static_cast<size_t>(width) * height, 0);
  for (size_t n = 0; n < frame.pixels.size() && n < bits.size(); n++) {
    const ClassPix& pix = frame.pixels[n];
    bits[n] = pix.shadow && !pix.pad;
  }
  return bits;
}

}  // namespace egb
