#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "egb_denoise_model.h"

namespace {

using egb::DenoiseConfig;
using egb::DenoiseFrame;
using egb::Result;

constexpr int kStimulusChars = 22;

struct Frame {
  DenoiseConfig cfg;
  long result_cut = -1;
  long mask_cut = -1;
  std::vector<Result> results;
  std::vector<uint8_t> near;
  std::vector<uint8_t> classes;
};

struct Coverage {
  long frames = 0;
  long cut_frames = 0;
  long completions = 0;
  long mono = 0;
  long strength_zero = 0;
  long strength_full = 0;
  long pixels = 0;
  long pad = 0;
  long blended = 0;
  long chroma_blended = 0;
  long filtered_only = 0;
  long clamped = 0;
  long on_threshold = 0;
  long over_threshold = 0;
  long near_only = 0;
  long near_other = 0;
  long far_matched = 0;
  long half_trust = 0;
  long claims_broken = 0;
  long feather[13] = {};
};

std::mt19937 rng;

uint32_t draw(uint32_t lo, uint32_t hi) {
  return lo + static_cast<uint32_t>(rng() % (static_cast<uint64_t>(hi) - lo + 1));
}

bool chance(int pct) { return static_cast<int>(rng() % 100) < pct; }

uint32_t clip(long value, long top) { return static_cast<uint32_t>(std::clamp(value, 0L, top)); }

// rne(v, 2)
uint32_t round_quarter(uint32_t value) {
  const uint32_t quotient = value >> 2;
  const uint32_t remainder = value & 3;
  return quotient + (remainder > 2 || (remainder == 2 && (quotient & 1)) ? 1 : 0);
}

std::vector<int> int_list(const char* text) {
  std::vector<int> values;
  std::stringstream in(text);
  std::string item;
  while (std::getline(in, item, ',')) values.push_back(std::atoi(item.c_str()));
  return values;
}

size_t total(const Frame& frame) {
  return static_cast<size_t>(frame.cfg.width) * frame.cfg.height;
}

void frame_positions(Frame& frame, bool parity) {
  const uint32_t width = frame.cfg.width;
  const uint32_t height = frame.cfg.height;
  frame.results.assign(total(frame), Result());
  frame.near.assign(total(frame), 0);
  frame.classes.assign(total(frame), egb::kClassBg);
  for (uint32_t y = 0; y < height; y++) {
    for (uint32_t x = 0; x < width; x++) {
      Result& r = frame.results[static_cast<size_t>(y) * width + x];
      r.x = x;
      r.line = y;
      r.sof = x == 0 && y == 0;
      r.eol = x == width - 1;
      r.eof = r.eol && y == height - 1;
      r.parity = parity;
    }
  }
}

void random_settings(DenoiseConfig& cfg) {
  cfg.color = chance(70);
  switch (draw(0, 5)) {
    case 0:
      cfg.strength = 0;
      break;
    case 1:
      cfg.strength = 15;
      break;
    case 2:
      cfg.strength = 8;
      break;
    default:
      cfg.strength = draw(1, 14);
      break;
  }
}

uint32_t confidence_draw() {
  switch (draw(0, 7)) {
    case 0:
      return 127;
    case 1:
      return 128;
    case 2:
      return draw(0, 2);
    case 3:
    case 4:
      return 255;
    default:
      return draw(0, 255);
  }
}

uint32_t mean_draw(uint32_t luma) {
  static std::normal_distribution<double> noise(0.0, 1.0);
  switch (draw(0, 9)) {
    case 0:
      return draw(0, 4095);
    case 1:
      return chance(50) ? 0 : 4095;
    default:
      return clip(4 * static_cast<long>(luma) + lround(20 * noise(rng)), 4095);
  }
}

// block levels with noise around the filter threshold, or with steps of exactly TH and TH + 1
void fill_scene(Frame& frame, bool edges) {
  const uint32_t width = frame.cfg.width;
  const uint32_t height = frame.cfg.height;
  const long threshold = 2 * static_cast<long>(frame.cfg.strength);
  const uint32_t blocks_x = (width + 7) / 8;
  const uint32_t blocks_y = (height + 7) / 8;
  std::vector<long> level(blocks_x * blocks_y);
  std::vector<long> spread(level.size());
  std::vector<long> cb(level.size());
  std::vector<long> cr(level.size());
  for (size_t i = 0; i < level.size(); i++) {
    level[i] = chance(8) ? (chance(50) ? 0 : 1023) : draw(0, 1023);
    const long spreads[] = {0, 1, std::max(1L, threshold / 2), threshold + 1, 3 * threshold + 2};
    spread[i] = spreads[draw(0, 4)];
    cb[i] = draw(0, 1023);
    cr[i] = draw(0, 1023);
  }
  std::normal_distribution<double> noise(0.0, 1.0);
  auto vary = [&](long base, long amount) {
    if (edges) {
      const long steps[] = {0, threshold, -threshold, threshold + 1, -threshold - 1};
      return clip(base + steps[draw(0, 4)], 1023);
    }
    return clip(base + lround(amount * noise(rng)), 1023);
  };

  for (uint32_t y = 0; y < height; y++) {
    for (uint32_t x = 0; x < width; x += 2) {
      const size_t block = (y / 8) * blocks_x + x / 8;
      // a pair shares its chroma means
      const uint32_t mean_cb = clip(4 * cb[block] + static_cast<long>(draw(0, 8)) - 4, 4095);
      const uint32_t mean_cr = clip(4 * cr[block] + static_cast<long>(draw(0, 8)) - 4, 4095);
      const bool init = chance(2);
      for (uint32_t p = x; p < x + 2; p++) {
        const size_t at = static_cast<size_t>(y) * width + p;
        Result& r = frame.results[at];
        r.luma = vary(level[block], spread[block]);
        r.chroma = vary(p & 1 ? cr[block] : cb[block], spread[block]);
        r.cmu_cb = mean_cb;
        r.cmu_cr = mean_cr;
        r.matched = chance(75);
        r.confidence = r.matched ? confidence_draw() : 0;
        frame.near[at] = r.matched ? chance(80) : chance(50);
        r.mu_match = mean_draw(r.luma);
        // the rank-0 mean is often the matched one, as for a match in slot 0
        r.mu_rank0 = r.matched && chance(40) ? r.mu_match : mean_draw(r.luma);
        if (init) {
          r.matched = true;
          r.confidence = 255;
          r.mu_match = r.luma << 2;
          r.mu_rank0 = r.luma << 2;
          frame.near[at] = 1;
        }
      }
      if (init) {
        for (uint32_t p = x; p < x + 2; p++) {
          Result& r = frame.results[static_cast<size_t>(y) * width + p];
          r.cmu_cb = frame.results[static_cast<size_t>(y) * width + x].chroma << 2;
          r.cmu_cr = frame.results[static_cast<size_t>(y) * width + x + 1].chroma << 2;
        }
      }
    }
  }

  // objects and shadows in the classes, with scattered pixels of every class
  const int objects = static_cast<int>(draw(2, 2 + width * height / 300));
  for (int i = 0; i < objects; i++) {
    const uint32_t w = draw(1, 20);
    const uint32_t h = draw(1, 10);
    const uint32_t x0 = draw(0, width - 1);
    const uint32_t y0 = draw(0, height - 1);
    const uint8_t cls = chance(60) ? egb::kClassFg : egb::kClassShadow;
    for (uint32_t y = y0; y < std::min(height, y0 + h); y++) {
      for (uint32_t x = x0; x < std::min(width, x0 + w); x++) {
        frame.classes[static_cast<size_t>(y) * width + x] = cls;
      }
    }
  }
  for (uint8_t& cls : frame.classes) {
    if (chance(4)) cls = static_cast<uint8_t>(draw(0, 2));
  }

  // short lines end in padding, a few lone padding pixels carry other values
  for (uint32_t y = 0; y < height; y++) {
    if (chance(15)) {
      const uint32_t length = chance(20) ? draw(1, 3) : draw(1, width - 1);
      for (uint32_t x = length; x < width; x++) {
        const size_t at = static_cast<size_t>(y) * width + x;
        Result& r = frame.results[at];
        r.pad = true;
        r.luma = 64;
        r.chroma = 512;
        frame.near[at] = 0;
      }
    }
    for (uint32_t x = 0; x < width; x++) {
      const size_t at = static_cast<size_t>(y) * width + x;
      if (chance(1)) {
        frame.results[at].pad = true;
        frame.near[at] = 0;
      }
    }
  }
}

// result marker after R results and class marker after M classes, M <= R - W - 1; line_end puts
// every class marker right after the last class of a line
void cut_frame(Frame& frame, int kind, bool line_end) {
  const long w = frame.cfg.width;
  const long all = static_cast<long>(total(frame));
  const long odd = 2 * static_cast<long>(draw(0, static_cast<uint32_t>(all / 2 - w - 2))) + 1;
  if (line_end) kind = 5;
  switch (kind) {
    case 0:
      frame.result_cut = 0;
      frame.mask_cut = 0;
      break;
    case 1:
      frame.result_cut = draw(1, static_cast<uint32_t>(w + 1));
      frame.mask_cut = 0;
      break;
    case 2:
    case 3:
      // a pair just combined or just not, with the results as short as allowed
      frame.mask_cut = odd + w + 1 + (kind == 2 ? 1 : 0);
      frame.result_cut = frame.mask_cut + w + 1;
      break;
    case 4:
      frame.result_cut = all - 1;
      frame.mask_cut = all - w - 2;
      break;
    case 5:
      frame.mask_cut = w * draw(2, frame.cfg.height - 3) + (line_end ? 0 : draw(0, 2) - 1L);
      frame.result_cut = std::min(all - 1, frame.mask_cut + w + 1 + draw(0, 3 * w));
      break;
    default:
      frame.result_cut = draw(static_cast<uint32_t>(w + 1), static_cast<uint32_t>(all - 1));
      frame.mask_cut = draw(0, static_cast<uint32_t>(frame.result_cut - w - 1));
      break;
  }
  frame.mask_cut = std::min(frame.mask_cut, std::max(0L, frame.result_cut - w - 1));
}

DenoiseFrame expected(const Frame& frame) {
  const bool cut = frame.result_cut >= 0;
  std::vector<Result> results = frame.results;
  std::vector<uint8_t> near = frame.near;
  std::vector<uint8_t> classes = frame.classes;
  if (cut) {
    results.resize(static_cast<size_t>(frame.result_cut));
    near.resize(static_cast<size_t>(frame.result_cut));
    classes.resize(static_cast<size_t>(frame.mask_cut));
  }
  return egb::denoise_frame(frame.cfg, results, near, classes, cut);
}

void count(const Frame& frame, const DenoiseFrame& out, Coverage& cover) {
  cover.frames++;
  cover.cut_frames += frame.result_cut >= 0;
  cover.completions += out.beats.size() > out.pixels;
  cover.mono += !frame.cfg.color;
  cover.strength_zero += frame.cfg.strength == 0;
  cover.strength_full += frame.cfg.strength == 15;
  const int32_t width = static_cast<int32_t>(frame.cfg.width);
  const int32_t height = static_cast<int32_t>(frame.cfg.height);
  const int32_t threshold = 2 * static_cast<int32_t>(frame.cfg.strength);
  for (uint64_t n = 0; n < out.pixels; n++) {
    const Result& r = frame.results[n];
    const egb::DenoiseTerms& terms = out.terms[n];
    cover.pixels++;
    if (r.pad) {
      cover.pad++;
      continue;
    }
    // the consequences that Special pixels and settings states
    const egb::BlendBeat& beat = out.beats[n];
    bool claim = true;
    if (frame.cfg.strength == 0) claim = beat.luma == r.luma && beat.chroma == r.chroma;
    if (!frame.cfg.color) claim = claim && beat.chroma == r.chroma;
    const uint32_t target = frame.near[n] ? r.mu_rank0 : r.mu_match;
    if (frame.cfg.strength == 15 && terms.bg && terms.feather_count == 12 && terms.trust == 256) {
      claim = claim && beat.luma == std::min<uint32_t>(round_quarter(target), 1023);
    }
    cover.claims_broken += !claim;
    cover.blended += terms.bg;
    cover.chroma_blended += terms.chroma_bg && frame.cfg.color;
    cover.filtered_only += !terms.bg && terms.luma_f != r.luma;
    cover.clamped += terms.bg && terms.luma_b == 1023 && target > 4092;
    cover.near_only += terms.bg && frame.near[n] && !r.matched;
    cover.near_other += terms.bg && frame.near[n] && r.matched && r.mu_rank0 != r.mu_match &&
                        r.confidence < 128;
    cover.far_matched += terms.bg && !frame.near[n] && r.matched;
    cover.half_trust += terms.bg && !frame.near[n] && r.matched && r.confidence == 128;
    cover.feather[terms.feather_count]++;
    const int32_t x = static_cast<int32_t>(n % frame.cfg.width);
    const int32_t y = static_cast<int32_t>(n / frame.cfg.width);
    for (int32_t j = -2; j <= 2; j++) {
      for (int32_t i = -2; i <= 2; i++) {
        const int32_t wx = x + i;
        const int32_t wy = y + j;
        if (wx < 0 || wy < 0 || wx >= width || wy >= height || (i == 0 && j == 0)) continue;
        const Result& o = frame.results[static_cast<size_t>(wy) * width + wx];
        if (o.pad) continue;
        const int32_t diff = std::abs(static_cast<int32_t>(o.luma) - static_cast<int32_t>(r.luma));
        cover.on_threshold += diff == threshold && threshold > 0;
        cover.over_threshold += diff == threshold + 1;
      }
    }
  }
}

bool write_frames(const char* path, const std::vector<Frame>& frames, Coverage& cover) {
  FILE* out = std::fopen(path, "w");
  if (!out) {
    std::fprintf(stderr, "cannot write %s\n", path);
    return false;
  }
  for (size_t f = 0; f < frames.size(); f++) {
    const Frame& frame = frames[f];
    const DenoiseFrame video = expected(frame);
    if (!video.error.empty()) {
      std::fprintf(stderr, "frame %zu: %s\n", f, video.error.c_str());
      std::fclose(out);
      return false;
    }
    count(frame, video, cover);
    std::fprintf(out, "frame %u %u %d %u %ld %ld %zu\n", frame.cfg.width, frame.cfg.height,
                 frame.cfg.color, frame.cfg.strength, frame.result_cut, frame.mask_cut,
                 video.beats.size());
    std::string row;
    char text[64];
    for (uint32_t y = 0; y < frame.cfg.height; y++) {
      row.clear();
      for (uint32_t x = 0; x < frame.cfg.width; x++) {
        const size_t n = static_cast<size_t>(y) * frame.cfg.width + x;
        const Result& r = frame.results[n];
        uint32_t luma = 0;
        uint32_t chroma = 0;
        if (n < video.beats.size()) {
          luma = video.beats[n].luma;
          chroma = video.beats[n].chroma;
        }
        std::snprintf(text, sizeof text, "%x%02x%03x%03x%03x%03x%03x%03x%x%03x%03x",
                      r.pad | (r.matched << 1) | (frame.near[n] << 2), r.confidence, r.luma,
                      r.chroma, r.mu_match, r.mu_rank0, r.cmu_cb, r.cmu_cr, frame.classes[n],
                      luma, chroma);
        row += text;
      }
      std::fprintf(out, "%s\n", row.c_str());
    }
  }
  return std::fclose(out) == 0;
}

unsigned hex(const std::string& text, size_t from, int digits) {
  unsigned value = 0;
  for (int i = 0; i < digits; i++) {
    const char c = text[from + i];
    value <<= 4;
    if (c >= '0' && c <= '9') {
      value |= c - '0';
    } else if (c >= 'a' && c <= 'f') {
      value |= c - 'a' + 10;
    } else {
      throw std::runtime_error("bad hex digit");
    }
  }
  return value;
}

// a stimulus file holds the columns of the testbench's file without the expected video
bool read_frames(const char* path, std::vector<Frame>& frames) {
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "cannot open %s\n", path);
    return false;
  }
  std::string line;
  try {
    while (std::getline(in, line)) {
      if (line.empty()) continue;
      std::istringstream header(line);
      std::string tag;
      Frame frame;
      int color = 0;
      std::string rest;
      header >> tag >> frame.cfg.width >> frame.cfg.height >> color >> frame.cfg.strength >>
          frame.result_cut >> frame.mask_cut;
      const long width = frame.cfg.width;
      const bool complete = frame.result_cut == -1 && frame.mask_cut == -1;
      const bool cut = frame.result_cut >= 0 && frame.result_cut < width * frame.cfg.height &&
                       frame.mask_cut >= 0 &&
                       frame.mask_cut <= std::max(0L, frame.result_cut - width - 1);
      if (tag != "frame" || header.fail() || (header >> rest) || width < 4 || width % 2 ||
          frame.cfg.height < 4 || color < 0 || color > 1 || frame.cfg.strength > 15 ||
          !(complete || cut)) {
        std::fprintf(stderr, "bad frame header: %s\n", line.c_str());
        return false;
      }
      frame.cfg.color = color;
      frame_positions(frame, frames.size() & 1);
      for (uint32_t y = 0; y < frame.cfg.height; y++) {
        if (!std::getline(in, line) ||
            line.size() != static_cast<size_t>(frame.cfg.width) * kStimulusChars) {
          std::fprintf(stderr, "bad row %u of frame %zu\n", y, frames.size());
          return false;
        }
        for (uint32_t x = 0; x < frame.cfg.width; x++) {
          const size_t from = static_cast<size_t>(x) * kStimulusChars;
          const size_t n = static_cast<size_t>(y) * frame.cfg.width + x;
          Result& r = frame.results[n];
          const unsigned flags = hex(line, from, 1);
          r.pad = flags & 1;
          r.matched = (flags >> 1) & 1;
          frame.near[n] = (flags >> 2) & 1;
          r.confidence = hex(line, from + 1, 2);
          r.luma = hex(line, from + 3, 3);
          r.chroma = hex(line, from + 6, 3);
          r.mu_match = hex(line, from + 9, 3);
          r.mu_rank0 = hex(line, from + 12, 3);
          r.cmu_cb = hex(line, from + 15, 3);
          r.cmu_cr = hex(line, from + 18, 3);
          frame.classes[n] = static_cast<uint8_t>(hex(line, from + 21, 1));
        }
      }
      frames.push_back(std::move(frame));
    }
  } catch (const std::exception& e) {
    std::fprintf(stderr, "%s in %s\n", e.what(), path);
    return false;
  }
  return !frames.empty();
}

void print_coverage(const char* name, const Coverage& c) {
  std::printf(
      "%s: %ld frames (%ld cut, %ld completed, %ld mono, %ld strength 0, %ld strength 15), %ld "
      "pixels sent, %ld padding\n"
      "  background blend %ld (chroma %ld, near rank 0 unmatched %ld, near rank 0 matched "
      "elsewhere %ld, matched far %ld, confidence 128 far %ld, clamped %ld), spatial only %ld\n"
      "  window neighbours exactly TH away %ld, TH + 1 away %ld, stated outputs missed %ld\n"
      "  feather counts:",
      name, c.frames, c.cut_frames, c.completions, c.mono, c.strength_zero, c.strength_full,
      c.pixels, c.pad, c.blended, c.chroma_blended, c.near_only, c.near_other, c.far_matched,
      c.half_trust, c.clamped,
      c.filtered_only, c.on_threshold, c.over_threshold, c.claims_broken);
  for (long q : c.feather) std::printf(" %ld", q);
  std::printf("\n");
}

bool covered(const Coverage& c, bool cuts) {
  bool all = c.mono && c.strength_zero && c.strength_full && c.pad && c.blended &&
             c.chroma_blended && c.near_only && c.near_other && c.far_matched && c.half_trust &&
             c.clamped && c.filtered_only &&
             c.on_threshold && c.over_threshold;
  for (long q : c.feather) all = all && q;
  if (cuts) all = all && c.cut_frames && c.completions;
  return all;
}

int usage() {
  std::fprintf(stderr,
               "usage: denoise_model_stim --out FILE (--seed N --widths A,B --heights A,B "
               "--repeat N --cuts N [--edges] [--line-end-cuts] | --stimulus FILE)\n");
  return 2;
}

}  // namespace

int main(int argc, char** argv) {
  const char* out = nullptr;
  const char* stimulus = nullptr;
  std::vector<int> widths{64};
  std::vector<int> heights{32};
  int repeat = 1;
  int cuts = 0;
  bool edges = false;
  bool line_end = false;
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    const bool more = i + 1 < argc;
    if (!std::strcmp(argv[i], "--out") && more) {
      out = argv[++i];
    } else if (!std::strcmp(argv[i], "--stimulus") && more) {
      stimulus = argv[++i];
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
    } else if (!std::strcmp(argv[i], "--line-end-cuts")) {
      line_end = true;
    } else {
      return usage();
    }
  }
  if (!out) return usage();
  rng.seed(seed);
  std::vector<Frame> frames;
  Coverage cover;

  if (stimulus) {
    if (!read_frames(stimulus, frames)) return 2;
    if (!write_frames(out, frames, cover)) return 1;
    print_coverage(stimulus, cover);
    if (cover.claims_broken) {
      std::fprintf(stderr, "outputs that Special pixels and settings states were missed\n");
      return 1;
    }
    return 0;
  }

  for (int r = 0; r < repeat; r++) {
    for (int width : widths) {
      for (int height : heights) {
        Frame frame;
        frame.cfg.width = width;
        frame.cfg.height = height;
        random_settings(frame.cfg);
        if (edges) {
          // every strength in turn, mono on every fourth frame
          frame.cfg.strength = frames.size() % 16;
          frame.cfg.color = frames.size() % 4 != 3;
        }
        frame_positions(frame, false);
        fill_scene(frame, edges);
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
    frame_positions(frame, false);
    fill_scene(frame, edges);
    cut_frame(frame, c % 8, line_end);
    frames.insert(frames.begin() + static_cast<long>(place), std::move(frame));
  }
  for (size_t f = 0; f < frames.size(); f++) {
    for (Result& r : frames[f].results) r.parity = f & 1;
  }
  if (!write_frames(out, frames, cover)) return 1;
  print_coverage(out, cover);
  if (cover.claims_broken) {
    std::fprintf(stderr, "outputs that Special pixels and settings states were missed\n");
    return 1;
  }
  if (edges && !covered(cover, cuts > 0)) {
    std::fprintf(stderr, "a boundary kind has no pixel\n");
    return 1;
  }
  return 0;
}
