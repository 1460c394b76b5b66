#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "egb_shadow_model.h"

namespace {

using egb::ClassPix;
using egb::Result;
using egb::ShadowConfig;
using egb::ShadowFrame;

constexpr int kCharsPerPixel = 17;
constexpr uint32_t kVoidLuma = 64;
constexpr uint32_t kVoidChroma = 512;

struct Frame {
  ShadowConfig cfg;
  long cut_at = -1;
  std::vector<Result> results;
  std::vector<uint8_t> given;  // expected column of a file that is rechecked
};

struct Coverage {
  long frames = 0;
  long cut_frames = 0;
  long pixels = 0;
  long shadow = 0;
  long fg = 0;
  long lo_exact = 0;
  long lo_near = 0;
  long hi_exact = 0;
  long hi_near = 0;
  long chroma_exact = 0;
  long chroma_over = 0;
  long partner_fail = 0;
  long zero_mean = 0;
  long pad = 0;
  long mono = 0;
  long disabled = 0;
};

struct Misses {
  long lo = 0;
  long hi = 0;
  long mid = 0;
};

std::mt19937 rng;

uint32_t draw(uint32_t lo, uint32_t hi) {
  return lo + static_cast<uint32_t>(rng() % (static_cast<uint64_t>(hi) - lo + 1));
}

bool chance(int pct) { return static_cast<int>(rng() % 100) < pct; }

uint32_t clip(long value, long top) { return static_cast<uint32_t>(std::clamp(value, 0L, top)); }

std::vector<int> int_list(const char* text) {
  std::vector<int> values;
  std::stringstream in(text);
  std::string item;
  while (std::getline(in, item, ',')) values.push_back(std::atoi(item.c_str()));
  return values;
}

Result& at(Frame& frame, uint32_t x, uint32_t y) {
  return frame.results[static_cast<size_t>(y) * frame.cfg.width + x];
}

// raster fields of every result
void frame_positions(Frame& frame, bool parity) {
  const uint32_t width = frame.cfg.width;
  const uint32_t height = frame.cfg.height;
  frame.results.resize(static_cast<size_t>(width) * height);
  for (uint32_t y = 0; y < height; y++) {
    for (uint32_t x = 0; x < width; x++) {
      Result& r = at(frame, x, y);
      r.x = x;
      r.line = y;
      r.sof = x == 0 && y == 0;
      r.eol = x == width - 1;
      r.eof = r.eol && y == height - 1;
      r.parity = parity;
    }
  }
}

void random_settings(ShadowConfig& cfg) {
  cfg.color = chance(70);
  cfg.enable = chance(85);
  switch (draw(0, 5)) {
    case 0:
      cfg.lo = 0x80;
      cfg.hi = 0xF3;
      cfg.chroma = 0x10;
      break;
    case 1:
      cfg.lo = draw(0, 255);
      cfg.hi = draw(0, 255);
      cfg.chroma = draw(0, 255);
      break;
    default:
      cfg.lo = draw(20, 200);
      cfg.hi = draw(cfg.lo, 255);
      cfg.chroma = draw(0, 40);
      break;
  }
}

// an 8x8 block background with objects, shadows and padding
void fill_scene(Frame& frame, bool pair_equal) {
  const uint32_t width = frame.cfg.width;
  const uint32_t height = frame.cfg.height;
  const uint32_t blocks_x = (width + 7) / 8;
  const uint32_t blocks_y = (height + 7) / 8;
  std::vector<uint32_t> base(blocks_x * blocks_y);
  std::vector<uint32_t> base_cb(base.size());
  std::vector<uint32_t> base_cr(base.size());
  for (size_t i = 0; i < base.size(); i++) {
    base[i] = chance(5) ? draw(0, 3) : draw(0, 4095);
    base_cb[i] = draw(0, 4095);
    base_cr[i] = draw(0, 4095);
  }
  std::normal_distribution<double> noise(0.0, 1.0);
  const long limit = frame.cfg.chroma;

  for (uint32_t y = 0; y < height; y++) {
    for (uint32_t x = 0; x < width; x++) {
      Result& r = at(frame, x, y);
      const size_t block = (y / 8) * blocks_x + x / 8;
      r.mu_rank0 = clip(lround(base[block] + 6 * noise(rng)), 4095);
      r.luma = clip(lround(r.mu_rank0 / 4.0 + 2 * noise(rng)), 1023);
      r.fg = chance(5);
    }
  }

  // objects and shadows, the shadow ratio spread around the window
  const int objects = static_cast<int>(draw(3, 3 + width * height / 400));
  for (int i = 0; i < objects; i++) {
    const uint32_t w = draw(2, 24);
    const uint32_t h = draw(2, 12);
    const uint32_t x0 = draw(0, width - 1);
    const uint32_t y0 = draw(0, height - 1);
    const bool shadow = chance(65);
    const double lo = frame.cfg.lo / 256.0;
    const double hi = std::max(frame.cfg.hi, frame.cfg.lo) / 256.0;
    const double ratio = lo - 0.03 + (hi - lo + 0.06) * (rng() % 10001) / 10000.0;
    const uint32_t object_luma = draw(0, 1023);
    for (uint32_t y = y0; y < std::min(height, y0 + h); y++) {
      for (uint32_t x = x0; x < std::min(width, x0 + w); x++) {
        Result& r = at(frame, x, y);
        r.fg = !chance(3);
        r.luma = shadow ? clip(lround(r.mu_rank0 / 4.0 * ratio + 0.7 * noise(rng)), 1023)
                        : clip(object_luma + lround(3 * noise(rng)), 1023);
      }
    }
  }

  // chroma near the limit, means shared by the pair or drawn per pixel
  for (uint32_t y = 0; y < height; y++) {
    for (uint32_t x = 0; x < width; x += 2) {
      const size_t block = (y / 8) * blocks_x + x / 8;
      for (uint32_t p = x; p < std::min(width, x + 2); p++) {
        Result& r = at(frame, p, y);
        const bool own_draw = !pair_equal && chance(50);
        r.cmu_cb = own_draw ? draw(0, 4095) : clip(base_cb[block] + (x & 6), 4095);
        r.cmu_cr = own_draw ? draw(0, 4095) : clip(base_cr[block] + (y & 3), 4095);
        const uint32_t mean = (p & 1) ? r.cmu_cr : r.cmu_cb;
        r.chroma = chance(15) ? draw(0, 1023)
                              : clip(lround(mean / 4.0) + static_cast<long>(draw(0, 2 * limit + 4)) -
                                         limit - 2,
                                     1023);
      }
    }
  }

  // initialized pairs
  for (uint32_t y = 0; y < height; y++) {
    for (uint32_t x = 0; x + 1 < width; x += 2) {
      if (!chance(2)) continue;
      const uint32_t cb = draw(0, 1023);
      const uint32_t cr = draw(0, 1023);
      for (uint32_t p = x; p < x + 2; p++) {
        Result& r = at(frame, p, y);
        r.fg = false;
        r.mu_rank0 = r.luma << 2;
        r.cmu_cb = cb << 2;
        r.cmu_cr = cr << 2;
      }
    }
  }

  // short lines end in padding, and a few lone padding pixels carry noise
  for (uint32_t y = 0; y < height; y++) {
    if (chance(15)) {
      const uint32_t length = chance(20) ? draw(1, 3) : draw(1, width - 1);
      for (uint32_t x = length; x < width; x++) {
        Result& r = at(frame, x, y);
        r.pad = true;
        r.fg = false;
        r.luma = kVoidLuma;
        r.chroma = kVoidChroma;
      }
    }
    for (uint32_t x = 0; x < width; x++) {
      if (chance(1)) {
        Result& r = at(frame, x, y);
        r.pad = true;
        r.fg = chance(50);
      }
    }
  }
}

// own channel error e(p) of a pixel, its mean written to both pixels of the pair
void set_channel(Frame& frame, uint32_t x, uint32_t y, int32_t error) {
  // chroma v needs 0 <= 4v - e <= 4095
  const long first = std::max(0L, static_cast<long>(std::ceil(error / 4.0)));
  const long last = std::min(1023L, static_cast<long>(std::floor((4095 + error) / 4.0)));
  if (first > last) return;
  const uint32_t chroma = draw(static_cast<uint32_t>(first), static_cast<uint32_t>(last));
  const uint32_t mean = static_cast<uint32_t>(4 * static_cast<long>(chroma) - error);
  at(frame, x, y).chroma = chroma;
  for (uint32_t p = x & ~1u; p <= (x | 1u) && p < frame.cfg.width; p++) {
    Result& r = at(frame, p, y);
    if (x & 1) {
      r.cmu_cr = mean;
    } else {
      r.cmu_cb = mean;
    }
  }
}

// neighbours darkened to about the given ratio of their mean, so that a centre can be solved
void shade_window(Frame& frame, uint32_t x, uint32_t y, uint32_t limit) {
  for (int j = -1; j <= 1; j++) {
    for (int i = -1; i <= 1; i++) {
      const long wx = static_cast<long>(x) + i;
      const long wy = static_cast<long>(y) + j;
      if (wx < 0 || wy < 0 || wx >= frame.cfg.width || wy >= frame.cfg.height) continue;
      Result& r = at(frame, wx, wy);
      r.luma = clip(lround(r.mu_rank0 * limit / 1024.0) + static_cast<long>(draw(0, 2)) - 1, 1023);
    }
  }
}

// the centre's luma and mean that put the window exactly on limit * SM = SX * 1024
bool solve_window(Frame& frame, uint32_t x, uint32_t y, uint32_t limit) {
  const uint32_t width = frame.cfg.width;
  const uint32_t height = frame.cfg.height;
  long sx = 0;
  long sm = 0;
  for (int j = -1; j <= 1; j++) {
    for (int i = -1; i <= 1; i++) {
      const long wx = static_cast<long>(x) + i;
      const long wy = static_cast<long>(y) + j;
      if ((i == 0 && j == 0) || wx < 0 || wy < 0 || wx >= width || wy >= height) continue;
      const Result& r = at(frame, wx, wy);
      if (r.pad) continue;
      sx += r.luma;
      sm += r.mu_rank0;
    }
  }
  const uint32_t start = draw(0, 4095);
  for (uint32_t step = 0; step < 4096; step++) {
    const long mean = (start + step) & 4095;
    const long product = static_cast<long>(limit) * (sm + mean);
    if (product % 1024) continue;
    const long luma = product / 1024 - sx;
    if (luma < 0 || luma > 1023) continue;
    Result& r = at(frame, x, y);
    r.mu_rank0 = static_cast<uint32_t>(mean);
    r.luma = static_cast<uint32_t>(luma);
    return true;
  }
  return false;
}

// every window at the frame edge and a spread of inner ones put on a limit
void place_targets(Frame& frame, Misses& misses) {
  const uint32_t width = frame.cfg.width;
  const uint32_t height = frame.cfg.height;
  std::vector<uint32_t> xs;
  std::vector<uint32_t> ys;
  for (uint32_t x = 0; x + 4 <= width - 1; x += 4) xs.push_back(x);
  xs.push_back(width - 1);
  for (uint32_t y = 0; y + 4 <= height - 1; y += 4) ys.push_back(y);
  ys.push_back(height - 1);
  const uint32_t mid = (frame.cfg.lo + frame.cfg.hi) / 2;
  const int32_t edge = static_cast<int32_t>(frame.cfg.chroma) * 4;

  for (uint32_t y : ys) {
    for (uint32_t x : xs) {
      Result& r = at(frame, x, y);
      if (r.pad) continue;
      const uint32_t kind = draw(0, 5);
      const int32_t sign = chance(50) ? 1 : -1;
      const int32_t offset = static_cast<int32_t>(draw(0, 2)) - 1;
      const uint32_t partner = x ^ 1u;
      r.fg = !chance(5);
      if (kind <= 1) {
        // luma on lo or hi, one LSB of luma or mean to either side
        const uint32_t limit = kind == 0 ? frame.cfg.lo : frame.cfg.hi;
        shade_window(frame, x, y, limit);
        if (!solve_window(frame, x, y, limit)) {
          misses.lo += kind == 0;
          misses.hi += kind == 1;
          continue;
        }
        switch (draw(0, 4)) {
          case 1:
            r.luma = std::min(1023u, r.luma + 1);
            break;
          case 2:
            r.luma = r.luma ? r.luma - 1 : 0;
            break;
          case 3:
            r.mu_rank0 = std::min(4095u, r.mu_rank0 + 1);
            break;
          case 4:
            r.mu_rank0 = r.mu_rank0 ? r.mu_rank0 - 1 : 0;
            break;
          default:
            break;
        }
        set_channel(frame, x, y, 0);
        if (partner < width) set_channel(frame, partner, y, 0);
      } else if (kind <= 3) {
        // own or partner channel on the chroma limit, a quarter to either side
        shade_window(frame, x, y, mid);
        if (!solve_window(frame, x, y, mid)) misses.mid++;
        const int32_t error = sign * (edge + offset);
        if (kind == 2 || partner >= width) {
          set_channel(frame, x, y, error);
          if (partner < width) set_channel(frame, partner, y, 0);
        } else {
          set_channel(frame, x, y, 0);
          set_channel(frame, partner, y, error);
        }
      } else if (kind == 4) {
        // a window of zero mean, with zero or some luma
        const bool dark = chance(50);
        for (int j = -1; j <= 1; j++) {
          for (int i = -1; i <= 1; i++) {
            const long wx = static_cast<long>(x) + i;
            const long wy = static_cast<long>(y) + j;
            if (wx < 0 || wy < 0 || wx >= width || wy >= height) continue;
            Result& w = at(frame, wx, wy);
            w.mu_rank0 = 0;
            w.luma = dark ? 0 : static_cast<uint32_t>(i == 0 && j == 0);
          }
        }
        set_channel(frame, x, y, 0);
        if (partner < width) set_channel(frame, partner, y, 0);
      } else {
        // the partner as padding, own channel on the limit
        shade_window(frame, x, y, mid);
        if (!solve_window(frame, x, y, mid)) misses.mid++;
        set_channel(frame, x, y, sign * (edge + offset));
        if (partner < width && partner > x && (y % 2)) {
          Result& p = at(frame, partner, y);
          p.pad = true;
          p.fg = false;
          p.chroma = draw(0, 1023);
        }
      }
    }
  }
}

std::vector<ClassPix> expected(const Frame& frame, std::string& error) {
  std::vector<Result> results = frame.results;
  if (frame.cut_at >= 0) results.resize(static_cast<size_t>(frame.cut_at));
  const bool parity = !results.empty() && results[0].parity;
  ShadowFrame out = egb::shadow_frame(frame.cfg, results, frame.cut_at >= 0, parity);
  error = out.error;
  return out.pixels;
}

void count(const Frame& frame, Coverage& cover) {
  std::vector<Result> results = frame.results;
  if (frame.cut_at >= 0) results.resize(static_cast<size_t>(frame.cut_at));
  ShadowFrame out = egb::shadow_frame(frame.cfg, results, frame.cut_at >= 0, false);
  cover.frames++;
  cover.cut_frames += frame.cut_at >= 0;
  cover.mono += !frame.cfg.color;
  cover.disabled += !frame.cfg.enable;
  for (size_t n = 0; n < out.pixels.size(); n++) {
    const ClassPix& pix = out.pixels[n];
    const egb::ShadowTerms& terms = out.terms[n];
    cover.pixels++;
    cover.pad += pix.pad;
    cover.shadow += pix.shadow;
    if (!pix.fg) continue;
    cover.fg++;
    const int64_t scaled = static_cast<int64_t>(terms.sx) * 1024;
    const int64_t low = static_cast<int64_t>(frame.cfg.lo) * terms.sm;
    const int64_t high = static_cast<int64_t>(frame.cfg.hi) * terms.sm;
    if (terms.sm == 0) cover.zero_mean++;
    if (terms.sm && scaled == low) cover.lo_exact++;
    if (terms.sm && std::llabs(scaled - low) <= 1024 && scaled != low) cover.lo_near++;
    if (terms.sm && scaled == high) cover.hi_exact++;
    if (terms.sm && std::llabs(scaled - high) <= 1024 && scaled != high) cover.hi_near++;
    if (frame.cfg.color) {
      const uint32_t size = static_cast<uint32_t>(std::abs(terms.error));
      cover.chroma_exact += size == frame.cfg.chroma * 4;
      cover.chroma_over += size == frame.cfg.chroma * 4 + 1;
      cover.partner_fail += terms.own_pass && !terms.partner_pass;
    }
  }
}

bool write_frames(const char* path, const std::vector<Frame>& frames) {
  FILE* out = std::fopen(path, "w");
  if (!out) {
    std::fprintf(stderr, "cannot write %s\n", path);
    return false;
  }
  for (size_t f = 0; f < frames.size(); f++) {
    const Frame& frame = frames[f];
    std::string error;
    const std::vector<ClassPix> pixels = expected(frame, error);
    if (!error.empty()) {
      std::fprintf(stderr, "frame %zu: %s\n", f, error.c_str());
      std::fclose(out);
      return false;
    }
    std::fprintf(out, "frame %u %u %d %d %u %u %u %ld\n", frame.cfg.width, frame.cfg.height,
                 frame.cfg.color, frame.cfg.enable, frame.cfg.lo, frame.cfg.hi, frame.cfg.chroma,
                 frame.cut_at);
    std::string row;
    char text[kCharsPerPixel + 1];
    for (uint32_t y = 0; y < frame.cfg.height; y++) {
      row.clear();
      for (uint32_t x = 0; x < frame.cfg.width; x++) {
        const size_t n = static_cast<size_t>(y) * frame.cfg.width + x;
        const Result& r = frame.results[n];
        unsigned expect = 0;
        if (n < pixels.size()) expect = pixels[n].fg | (pixels[n].shadow << 1);
        std::snprintf(text, sizeof text, "%x%03x%03x%03x%03x%03x%x", r.fg | (r.pad << 1), r.luma,
                      r.chroma, r.mu_rank0, r.cmu_cb, r.cmu_cr, expect);
        row += text;
      }
      std::fprintf(out, "%s\n", row.c_str());
    }
  }
  return std::fclose(out) == 0;
}

unsigned hex(const std::string& text, size_t from, int digits) {
  return static_cast<unsigned>(std::stoul(text.substr(from, digits), nullptr, 16));
}

bool read_frames(const char* path, std::vector<Frame>& frames) {
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "cannot open %s\n", path);
    return false;
  }
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty()) continue;
    std::istringstream header(line);
    std::string tag;
    Frame frame;
    int color = 0;
    int enable = 0;
    header >> tag >> frame.cfg.width >> frame.cfg.height >> color >> enable >> frame.cfg.lo >>
        frame.cfg.hi >> frame.cfg.chroma >> frame.cut_at;
    if (tag != "frame" || header.fail()) {
      std::fprintf(stderr, "bad frame header: %s\n", line.c_str());
      return false;
    }
    frame.cfg.color = color;
    frame.cfg.enable = enable;
    frame_positions(frame, frames.size() & 1);
    frame.given.resize(frame.results.size());
    for (uint32_t y = 0; y < frame.cfg.height; y++) {
      if (!std::getline(in, line) ||
          line.size() != static_cast<size_t>(frame.cfg.width) * kCharsPerPixel) {
        std::fprintf(stderr, "bad row %u of frame %zu\n", y, frames.size());
        return false;
      }
      for (uint32_t x = 0; x < frame.cfg.width; x++) {
        const size_t from = static_cast<size_t>(x) * kCharsPerPixel;
        Result& r = at(frame, x, y);
        const unsigned flags = hex(line, from, 1);
        r.fg = flags & 1;
        r.pad = (flags >> 1) & 1;
        r.luma = hex(line, from + 1, 3);
        r.chroma = hex(line, from + 4, 3);
        r.mu_rank0 = hex(line, from + 7, 3);
        r.cmu_cb = hex(line, from + 10, 3);
        r.cmu_cr = hex(line, from + 13, 3);
        frame.given[static_cast<size_t>(y) * frame.cfg.width + x] =
            static_cast<uint8_t>(hex(line, from + 16, 1));
      }
    }
    frames.push_back(std::move(frame));
  }
  return !frames.empty();
}

// cut positions around the one-line delay, the line ends and the last line
long cut_position(const Frame& frame, int index) {
  const long w = frame.cfg.width;
  const long total = w * frame.cfg.height;
  const long special[] = {0,         1,         w - 1,         w,         w + 1,
                          w + 2,     2 * w + 1, 2 * w + 2,     total / 2, total - w - 2,
                          total - w, total - 2, total - w - 1, total - 1};
  const int count = sizeof special / sizeof special[0];
  if (index < count) return special[index];
  return static_cast<long>(draw(0, static_cast<uint32_t>(total - 1)));
}

void print_coverage(const char* name, const Coverage& c) {
  std::printf(
      "%s: %ld frames (%ld cut, %ld mono, %ld shadow off), %ld pixels, %ld padding, %ld fg, "
      "%ld shadow\n"
      "  fg windows: lo exact %ld, lo within one luma LSB %ld, hi exact %ld, hi within one luma "
      "LSB %ld, zero mean %ld\n"
      "  fg chroma: on the limit %ld, a quarter over %ld, partner failing alone %ld\n",
      name, c.frames, c.cut_frames, c.mono, c.disabled, c.pixels, c.pad, c.fg, c.shadow,
      c.lo_exact, c.lo_near, c.hi_exact, c.hi_near, c.zero_mean, c.chroma_exact, c.chroma_over,
      c.partner_fail);
}

int usage() {
  std::fprintf(stderr,
               "usage: shadow_model_stim --out FILE --seed N (--widths A,B --heights A,B "
               "--repeat N --cuts N [--pair-means] | --edges | --recheck FILE)\n");
  return 2;
}

}  // namespace

int main(int argc, char** argv) {
  const char* out = nullptr;
  const char* recheck = nullptr;
  std::vector<int> widths{64};
  std::vector<int> heights{32};
  int repeat = 1;
  int cuts = 0;
  bool edges = false;
  bool pair_means = false;
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    const bool more = i + 1 < argc;
    if (!std::strcmp(argv[i], "--out") && more) {
      out = argv[++i];
    } else if (!std::strcmp(argv[i], "--recheck") && more) {
      recheck = argv[++i];
    } else if (!std::strcmp(argv[i], "--seed") && more) {
      seed = static_cast<uint32_t>(std::strtoul(argv[++i], nullptr, 0));
    } else if (!std::strcmp(argv[i], "--widths") && more) {
      widths = int_list(argv[++i]);
    } else if (!std::strcmp(argv[i], "--heights") && more) {
      heights = int_list(argv[++i]);
    } else if (!std::strcmp(argv[i], "--repeat") && more) {
      repeat = std::atoi(argv[++i]);
    } else if (!std::strcmp(argv[i], "--cuts") && more) {
      cuts = std::atoi(argv[++i]);
    } else if (!std::strcmp(argv[i], "--edges")) {
      edges = true;
    } else if (!std::strcmp(argv[i], "--pair-means")) {
      pair_means = true;
    } else {
      return usage();
    }
  }
  if (!out) return usage();
  rng.seed(seed);
  std::vector<Frame> frames;
  Coverage cover;

  if (recheck) {
    // the expected column of another reference against this model
    if (!read_frames(recheck, frames)) return 2;
    long differ = 0;
    for (size_t f = 0; f < frames.size(); f++) {
      std::string error;
      const std::vector<ClassPix> pixels = expected(frames[f], error);
      if (!error.empty()) {
        std::fprintf(stderr, "frame %zu: %s\n", f, error.c_str());
        return 2;
      }
      for (size_t n = 0; n < pixels.size(); n++) {
        const unsigned mine = pixels[n].fg | (pixels[n].shadow << 1);
        if (mine == frames[f].given[n]) continue;
        if (differ++ < 10) {
          std::fprintf(stderr, "%s frame %zu pixel (%u, %u): file %u, model %u\n", recheck, f,
                       pixels[n].x, pixels[n].line, frames[f].given[n], mine);
        }
      }
      count(frames[f], cover);
    }
    print_coverage(recheck, cover);
    if (!write_frames(out, frames)) return 2;
    std::printf("%ld pixels where the file's expected class differs from the model\n", differ);
    return 0;
  }

  if (edges) {
    // every setting kind, mono and shadow off included, on even and odd widths
    const uint32_t sizes[][2] = {{64, 32}, {130, 33}, {65, 32}, {64, 33}, {130, 32}, {66, 33}};
    Misses misses;
    for (int f = 0; f < 24; f++) {
      Frame frame;
      frame.cfg.width = sizes[f % 6][0];
      frame.cfg.height = sizes[f % 6][1];
      random_settings(frame.cfg);
      frame.cfg.color = f % 4 != 3;
      frame.cfg.enable = f % 8 != 7;
      switch (f % 6) {
        case 2:
          frame.cfg.hi = frame.cfg.lo;
          break;
        case 4:
          frame.cfg.chroma = f % 12 == 4 ? 0 : 255;
          break;
        default:
          break;
      }
      if (f == 5) {
        frame.cfg.lo = draw(100, 255);
        frame.cfg.hi = draw(0, frame.cfg.lo - 1);
      }
      frame_positions(frame, f & 1);
      fill_scene(frame, true);
      place_targets(frame, misses);
      frames.push_back(std::move(frame));
    }
    for (const Frame& frame : frames) count(frame, cover);
    print_coverage(out, cover);
    std::printf("  targets left unsolved: %ld on lo, %ld on hi, %ld at mid\n", misses.lo,
                misses.hi, misses.mid);
    if (!cover.lo_exact || !cover.hi_exact || !cover.lo_near || !cover.hi_near ||
        !cover.chroma_exact || !cover.chroma_over || !cover.partner_fail || !cover.zero_mean ||
        !cover.shadow) {
      std::fprintf(stderr, "a boundary kind has no pixel\n");
      return 1;
    }
  } else {
    for (int r = 0; r < repeat; r++) {
      for (int width : widths) {
        for (int height : heights) {
          Frame frame;
          frame.cfg.width = width;
          frame.cfg.height = height;
          random_settings(frame.cfg);
          frame_positions(frame, frames.size() & 1);
          fill_scene(frame, pair_means || chance(50));
          frames.push_back(std::move(frame));
        }
      }
    }
    // cut frames among the complete ones, never last
    for (int c = 0; c < cuts; c++) {
      const size_t place = rng() % frames.size();
      Frame frame;
      frame.cfg.width = widths[rng() % widths.size()];
      frame.cfg.height = heights[rng() % heights.size()];
      random_settings(frame.cfg);
      frame.results.clear();
      frame_positions(frame, false);
      fill_scene(frame, true);
      frame.cut_at = cut_position(frame, static_cast<int>(draw(0, 19)));
      frames.insert(frames.begin() + static_cast<long>(place),
                    std::move(frame));
    }
    for (size_t f = 0; f < frames.size(); f++) {
      for (Result& r : frames[f].results) r.parity = f & 1;
      count(frames[f], cover);
    }
    print_coverage(out, cover);
  }
  return write_frames(out, frames) ? 0 : 1;
}
