#include "egb_mask_model.h"

#include <algorithm>

namespace egb {

namespace {

std::vector<uint8_t> square_filter(const std::vector<uint8_t>& in, uint32_t width,
                                   uint32_t height, uint32_t k, bool all) {
  int radius = static_cast<int>(k / 2);
  int w = static_cast<int>(width);
  int h = static_cast<int>(height);
  std::vector<uint8_t> out(in.size(), 0);
  for (int y = 0; y < h; y++) {
    for (int x = 0; x < w; x++) {
      bool any = false;
      bool every = true;
      for (int dy = -radius; dy <= radius; dy++) {
        for (int dx = -radius; dx <= radius; dx++) {
          int yy = y + dy;
          int xx = x + dx;
          bool inside = yy >= 0 && yy < h && xx >= 0 && xx < w;
          bool set = inside && in[static_cast<size_t>(yy) * width + xx] != 0;
          any = any || set;
          every = every && set;
        }
      }
      out[static_cast<size_t>(y) * width + x] = (all ? every : any) ? 1 : 0;
    }
  }
  return out;
}

void append_bursts(std::vector<MaskBurst>& out, MaskBurst::Kind kind, uint32_t index,
                   uint64_t addr, const std::vector<uint8_t>& bytes) {
  size_t done = 0;
  while (done < bytes.size()) {
    uint64_t page_left = (4096 - (addr & 4095)) / kMaskWordBytes;
    uint64_t left = (bytes.size() - done) / kMaskWordBytes;
    uint64_t beats = std::min<uint64_t>({kMaskBurstBeats, page_left, left});
    MaskBurst burst;
    burst.kind = kind;
    burst.index = index;
    burst.addr = addr;
    burst.data.assign(bytes.begin() + done, bytes.begin() + done + beats * kMaskWordBytes);
    out.push_back(std::move(burst));
    done += beats * kMaskWordBytes;
    addr = (addr + beats * kMaskWordBytes) & kMaskAddrMask;
  }
}

}  // namespace

std::vector<uint8_t> erode(const std::vector<uint8_t>& in, uint32_t width, uint32_t height,
                           uint32_t k) {
  return square_filter(in, width, height, k, true);
}

std::vector<uint8_t> dilate(const std::vector<uint8_t>& in, uint32_t width, uint32_t height,
                            uint32_t k) {
  return square_filter(in, width, height, k, false);
}

std::vector<uint8_t> clean_mask(const std::vector<uint8_t>& raw, uint32_t width,
                                uint32_t height, uint32_t k) {
  std::vector<uint8_t> opened = dilate(erode(raw, width, height, k), width, height, k);
  return erode(dilate(opened, width, height, k), width, height, k);
}

std::vector<uint8_t> shadow_mask(const FrameConfig& cfg, const std::vector<ShadowInput>& pixels) {
  uint32_t width = cfg.engine.width;
  uint32_t height = cfg.engine.height;
  std::vector<uint8_t> shadow(pixels.size(), 0);
  if (!cfg.shadow_en) return shadow;
  std::vector<uint8_t> channel(pixels.size(), 1);
  for (size_t at = 0; at < pixels.size(); at++) {
    const ShadowInput& pixel = pixels[at];
    if (!cfg.engine.color || pixel.pad) continue;
    int64_t error = static_cast<int64_t>(pixel.chroma << 2) - static_cast<int64_t>(pixel.cmu);
    if (error < 0) error = -error;
    channel[at] = error <= static_cast<int64_t>(cfg.shadow_chroma << 2) ? 1 : 0;
  }
  for (uint32_t y = 0; y < height; y++) {
    for (uint32_t x = 0; x < width; x++) {
      size_t at = static_cast<size_t>(y) * width + x;
      if (!pixels[at].fg) continue;
      uint64_t sum_luma = 0;
      uint64_t sum_mean = 0;
      for (int dy = -1; dy <= 1; dy++) {
        for (int dx = -1; dx <= 1; dx++) {
          int64_t yy = static_cast<int64_t>(y) + dy;
          int64_t xx = static_cast<int64_t>(x) + dx;
          if (yy < 0 || yy >= height || xx < 0 || xx >= width) continue;
          const ShadowInput& near = pixels[static_cast<size_t>(yy) * width + xx];
          if (near.pad) continue;
          sum_luma += near.luma;
          sum_mean += near.mu_rank0;
        }
      }
      bool luma = cfg.shadow_lo * sum_mean <= sum_luma * 1024 &&
                  sum_luma * 1024 <= cfg.shadow_hi * sum_mean;
      uint32_t partner = x ^ 1;
      bool partner_passes = partner >= width || channel[static_cast<size_t>(y) * width + partner];
      if (luma && channel[at] && partner_passes) shadow[at] = 1;
    }
  }
  return shadow;
}

std::vector<uint8_t> morph_input(const FrameConfig& cfg, const std::vector<ShadowInput>& pixels) {
  std::vector<uint8_t> shadow = shadow_mask(cfg, pixels);
  std::vector<uint8_t> input(pixels.size(), kClassBg);
  for (size_t at = 0; at < pixels.size(); at++) {
    if (shadow[at]) {
      input[at] = kClassShadow;
    } else if (pixels[at].fg) {
      input[at] = kClassFg;
    }
  }
  return input;
}

std::vector<uint8_t> mask_classes(const std::vector<uint8_t>& input, uint32_t width,
                                  uint32_t height, uint32_t k) {
  std::vector<uint8_t> raw(input.size(), 0);
  for (size_t at = 0; at < input.size(); at++) raw[at] = input[at] == kClassFg;
  std::vector<uint8_t> classes = clean_mask(raw, width, height, k);
  for (size_t at = 0; at < classes.size(); at++) {
    if (!classes[at] && input[at] == kClassShadow) classes[at] = kClassShadow;
  }
  return classes;
}

uint64_t sendable_pixels(uint32_t width, uint32_t height, uint32_t k, uint64_t arrived) {
  uint64_t reach = 2 * k - 2;
  uint64_t count = 0;
  for (uint64_t y = 0; y < height; y++) {
    for (uint64_t x = 0; x < width; x++) {
      uint64_t last_y = std::min<uint64_t>(y + reach, height - 1);
      uint64_t last_x = std::min<uint64_t>(x + reach, width - 1);
      if (last_y * width + last_x >= arrived) return count;
      count++;
    }
  }
  return count;
}

MaskFrameGeometry mask_geometry(const FrameConfig& cfg) {
  MaskFrameGeometry geometry;
  uint32_t parity = cfg.engine.seq & 1;
  geometry.width = cfg.engine.width;
  geometry.height = cfg.engine.height;
  geometry.mask_base = cfg.mask_base[parity];
  geometry.tile_base = cfg.tile_base[parity];
  geometry.stride = cfg.mask_stride;
  return geometry;
}

std::vector<uint32_t> tile_counts(const MaskFrameGeometry& geometry,
                                  const std::vector<uint8_t>& classes, uint64_t received) {
  uint32_t columns = geometry.words_per_line();
  std::vector<uint32_t> counts(static_cast<size_t>(geometry.tile_rows()) * columns, 0);
  for (uint64_t pixel = 0; pixel < received; pixel++) {
    if (classes[pixel] != kClassFg) continue;
    uint32_t y = static_cast<uint32_t>(pixel / geometry.width);
    uint32_t x = static_cast<uint32_t>(pixel % geometry.width);
    counts[static_cast<size_t>(y / kTilePixels) * columns + x / kTilePixels]++;
  }
  return counts;
}

std::vector<MaskBurst> mask_writes(const MaskFrameGeometry& geometry,
                                   const std::vector<uint8_t>& classes, uint64_t received) {
  std::vector<MaskBurst> out;
  if (received == 0) return out;
  uint32_t width = geometry.width;
  uint32_t words = geometry.words_per_line();
  std::vector<uint32_t> counts = tile_counts(geometry, classes, received);

  auto write_row = [&](uint32_t row) {
    std::vector<uint8_t> bytes(kTileRowBytes, 0);
    for (uint32_t column = 0; column < words; column++) {
      uint32_t count = counts[static_cast<size_t>(row) * words + column];
      bytes[2 * column] = static_cast<uint8_t>(count);
      bytes[2 * column + 1] = static_cast<uint8_t>(count >> 8);
    }
    append_bursts(out, MaskBurst::kTileRow, row, geometry.row_addr(row), bytes);
  };

  for (uint32_t line = 0; line < geometry.height; line++) {
    uint64_t first = static_cast<uint64_t>(line) * width;
    if (received <= first) break;
    bool complete = received >= first + width;
    // a cut after pixel x writes the words up to the one holding x
    uint32_t last_x = complete ? width - 1 : static_cast<uint32_t>(received - first - 1);
    uint32_t line_words = complete ? words : last_x / kMaskWordPixels + 1;
    std::vector<uint8_t> bytes(static_cast<size_t>(line_words) * kMaskWordBytes, 0);
    for (uint32_t x = 0; x <= last_x; x++) {
      uint32_t value = classes[first + x] & 3;
      bytes[x / 4] |= static_cast<uint8_t>(value << (2 * (x % 4)));
    }
    append_bursts(out, MaskBurst::kLine, line, geometry.line_addr(line), bytes);
    uint32_t row = line / kTilePixels;
    bool row_end = line % kTilePixels == kTilePixels - 1 || line == geometry.height - 1;
    if (complete && row_end) {
      write_row(row);
      continue;
    }
    if (complete && received > first + width) continue;
    // a cut frame ends with the row it stopped in
    write_row(row);
    break;
  }
  return out;
}

std::array<uint32_t, kZones> zone_counts(const FrameConfig& cfg,
                                         const std::vector<uint8_t>& classes) {
  std::array<uint32_t, kZones> counts{};
  uint32_t width = cfg.engine.width;
  uint32_t height = cfg.engine.height;
  for (uint32_t y = 0; y < height; y++) {
    for (uint32_t x = 0; x < width; x++) {
      size_t pixel = static_cast<size_t>(y) * width + x;
      if (classes[pixel] != kClassFg) continue;
      for (int zone = 0; zone < kZones; zone++) {
        const Zone& rect = cfg.zone[zone];
        if (rect.enable && rect.x0 <= x && x <= rect.x1 && rect.y0 <= y && y <= rect.y1) {
          counts[zone]++;
        }
      }
    }
  }
  return counts;
}

}  // namespace egb
