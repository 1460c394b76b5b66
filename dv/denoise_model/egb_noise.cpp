#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <vector>

#include "egb_denoise_model.h"
#include "egb_double_model.h"
#include "egb_model.h"
#include "egb_scene.h"
#include "egb_shadow_model.h"

namespace {

using egb::DenoiseConfig;
using egb::RealPixel;
using egb::Result;

constexpr int kFrames = 300;
constexpr int kMeasureFrames = 50;
constexpr uint32_t kAlpha = 0x0800;
constexpr double kMargin = 1.5;

// the blender model's own flag from the fetched record against the engine model's result
void check_near(bool fetched_flag, const Result& result) {
  if (fetched_flag == result.near_rank0) return;
  std::fprintf(stderr, "near_rank0 of line %u x %u: %d from the record, %d in the engine result\n",
               result.line, result.x, fetched_flag, result.near_rank0);
  std::exit(1);
}

// the square opening and closing of the morphology with the area outside the frame as background
std::vector<uint8_t> square_pass(const std::vector<uint8_t>& in, uint32_t width, uint32_t height,
                                 int radius, bool dilate) {
  std::vector<uint8_t> out(in.size(), 0);
  for (int32_t y = 0; y < static_cast<int32_t>(height); y++) {
    for (int32_t x = 0; x < static_cast<int32_t>(width); x++) {
      bool any = false;
      bool all = true;
      for (int32_t j = -radius; j <= radius; j++) {
        for (int32_t i = -radius; i <= radius; i++) {
          const int32_t wx = x + i;
          const int32_t wy = y + j;
          const bool inside = wx >= 0 && wy >= 0 && wx < static_cast<int32_t>(width) &&
                              wy < static_cast<int32_t>(height);
          const bool bit = inside && in[static_cast<size_t>(wy) * width + wx];
          any = any || bit;
          all = all && bit;
        }
      }
      out[static_cast<size_t>(y) * width + x] = dilate ? any : all;
    }
  }
  return out;
}

std::vector<uint8_t> morph_classes(const std::vector<uint8_t>& clean,
                                   const std::vector<uint8_t>& shadow, uint32_t width,
                                   uint32_t height, bool large) {
  const int r = large ? 2 : 1;
  std::vector<uint8_t> mask = square_pass(clean, width, height, r, false);
  mask = square_pass(mask, width, height, r, true);
  mask = square_pass(mask, width, height, r, true);
  mask = square_pass(mask, width, height, r, false);
  std::vector<uint8_t> classes(mask.size());
  for (size_t n = 0; n < mask.size(); n++) {
    classes[n] = mask[n] ? egb::kClassFg : shadow[n] ? egb::kClassShadow : egb::kClassBg;
  }
  return classes;
}

double floor_db(uint32_t alpha) {
  const double a = alpha / 65536.0;
  return 10.0 * std::log10(a / (2.0 - a));
}

double to_db(double ratio) { return 10.0 * std::log10(ratio); }

struct Power {
  double input = 0.0;
  double fixed = 0.0;
  double real = 0.0;
  double samples = 0.0;
  double fixed_other = 0.0;  // pixels whose class is not background
  double real_other = 0.0;
};

// luma pixels of the fixed-point chain by the way they were blended
constexpr int kPaths = 5;
const char* const kPathNames[kPaths] = {"near rank 0, slot 0", "near rank 0, slot 1 or 2",
                                        "near rank 0, unmatched", "matched, far",
                                        "filtered"};

struct NoiseFigures {
  Power luma;
  Power chroma;
  double path_pixels[kPaths] = {};
  double path_power[kPaths] = {};
};

// engine model and blender model, next to the double model and the blender in real arithmetic
NoiseFigures run_static(bool color, uint32_t strength, uint64_t seed) {
  egb::Config cfg = egb::default_config();
  egb::StaticScene scene;
  const uint32_t width = scene.width;
  const uint32_t height = scene.height;
  cfg.width = width;
  cfg.height = height;
  cfg.alpha = kAlpha;
  cfg.color = color;
  cfg.track_en = false;
  DenoiseConfig blend;
  blend.width = width;
  blend.height = height;
  blend.color = color;
  blend.strength = strength;

  egb::Rng rng(seed);
  scene.build(rng);
  const uint32_t pairs = width / 2 * height;
  const size_t total = static_cast<size_t>(width) * height;
  std::vector<egb::Record> fixed(pairs);
  std::vector<egb::DoubleRecord> real(pairs);
  std::vector<uint32_t> luma;
  std::vector<uint32_t> chroma;
  std::vector<Result> results(total);
  std::vector<uint8_t> near(total);
  std::vector<uint8_t> fg_fixed(total);
  std::vector<uint8_t> fg_real(total);
  std::vector<RealPixel> real_pixels(total);
  const std::vector<uint8_t> no_shadow(total, 0);

  NoiseFigures figures;
  for (int frame = 0; frame < kFrames; frame++) {
    cfg.seq = static_cast<uint32_t>(frame) & 0xFF;
    scene.frame(rng, luma, chroma);
    for (uint32_t line = 0; line < height; line++) {
      for (uint32_t x = 0; x < width; x += 2) {
        const uint32_t pair = line * (width / 2) + x / 2;
        egb::PixelIn pix[2];
        for (uint32_t p = 0; p < 2; p++) {
          const size_t at = static_cast<size_t>(line) * width + x + p;
          pix[p].luma = luma[at];
          pix[p].chroma = chroma[at];
          pix[p].x = x + p;
          pix[p].line = line;
          pix[p].sof = at == 0;
          pix[p].eol = x + p == width - 1;
          pix[p].eof = pix[p].eol && line == height - 1;
        }
        bool flags[2];
        for (int p = 0; p < 2; p++) {
          flags[p] = egb::near_rank0(fixed[pair], false, pix, p, egb::kGainOne);
        }
        const egb::PairOut out = egb::process_pair(cfg, pix, fixed[pair], false, egb::kGainOne);
        const egb::DoublePairOut ref = egb::double_process_pair(cfg, pix, real[pair], false, 1.0);
        fixed[pair] = out.rec;
        for (int p = 0; p < 2; p++) {
          const size_t at = static_cast<size_t>(line) * width + x + p;
          check_near(flags[p], out.res[p]);
          results[at] = out.res[p];
          near[at] = flags[p];
          fg_fixed[at] = out.res[p].fg;
          fg_real[at] = ref.res[p].fg;
          RealPixel& r = real_pixels[at];
          r.luma = pix[p].luma;
          r.chroma = pix[p].chroma;
          r.matched = ref.res[p].matched;
          r.near = ref.res[p].near_rank0;
          r.weight = ref.res[p].weight_match;
          r.mean = ref.res[p].mu_match;
          r.rank0_mean = ref.res[p].mu_rank0;
          r.cb = ref.res[p].cmu_cb;
          r.cr = ref.res[p].cmu_cr;
        }
      }
    }
    if (frame < kFrames - kMeasureFrames) continue;

    const std::vector<uint8_t> classes_fixed =
        morph_classes(fg_fixed, no_shadow, width, height, false);
    const std::vector<uint8_t> classes_real =
        morph_classes(fg_real, no_shadow, width, height, false);
    const egb::DenoiseFrame out = egb::denoise_frame(blend, results, near, classes_fixed, false);
    if (!out.error.empty()) {
      std::fprintf(stderr, "blender model: %s\n", out.error.c_str());
      std::exit(2);
    }
    const egb::RealFrame ideal = egb::denoise_frame_real(blend, real_pixels, classes_real);
    for (size_t n = 0; n < total; n++) {
      figures.luma.fixed_other += classes_fixed[n] != egb::kClassBg;
      figures.luma.real_other += classes_real[n] != egb::kClassBg;
      if (classes_fixed[n] != egb::kClassBg || classes_real[n] != egb::kClassBg) continue;
      const double mean = scene.luma_mean[n];
      figures.luma.input += (luma[n] - mean) * (luma[n] - mean);
      figures.luma.fixed += (out.beats[n].luma - mean) * (out.beats[n].luma - mean);
      figures.luma.real += (ideal.luma[n] - mean) * (ideal.luma[n] - mean);
      figures.luma.samples += 1.0;
      const Result& r = results[n];
      const int path = !near[n] ? (r.matched ? 3 : 4) : !r.matched ? 2 : r.match_rank ? 1 : 0;
      figures.path_pixels[path] += 1.0;
      figures.path_power[path] += (out.beats[n].luma - mean) * (out.beats[n].luma - mean);
      if (!color) continue;
      const double chroma_mean = scene.chroma_mean[n];
      figures.chroma.input += (chroma[n] - chroma_mean) * (chroma[n] - chroma_mean);
      const double sent = out.beats[n].chroma;
      figures.chroma.fixed += (sent - chroma_mean) * (sent - chroma_mean);
      figures.chroma.real += (ideal.chroma[n] - chroma_mean) * (ideal.chroma[n] - chroma_mean);
      figures.chroma.samples += 1.0;
    }
  }
  return figures;
}

// a 4-pixel strap at 800 and a shadow patch at 0.7 over a converged 500, 5x5 morphology
struct StrapFigures {
  long strap_pixels = 0;
  long strap_over = 0;  // sent further than TH from the input
  uint32_t strap_worst = 0;
  long strap_filtered = 0;
  long strap_not_bg = 0;
  double strap_lowest_mean = 1023.0;
  long shadow_class = 0;
  long shadow_over = 0;
  uint32_t shadow_worst = 0;
  long patch_pixels = 0;
  long patch_pulled = 0;  // nearer the unshadowed mean than the shadow's own level
  double patch_highest_mean = 0.0;
  int first_shadow_frame = -1;
  int last_shadow_frame = -1;
};

StrapFigures run_strap(uint64_t seed, int settle_frames, int object_frames) {
  constexpr uint32_t kWidth = 128;
  constexpr uint32_t kHeight = 64;
  constexpr double kBackground = 500.0;
  constexpr double kStrap = 800.0;
  constexpr double kShade = 0.7;
  constexpr uint32_t kStrapLeft = 40;
  constexpr uint32_t kStrapWidth = 4;
  constexpr uint32_t kPatchLeft = 80, kPatchRight = 111, kPatchTop = 16, kPatchBottom = 47;
  constexpr uint32_t kStrength = 15;

  egb::Config cfg = egb::default_config();
  cfg.width = kWidth;
  cfg.height = kHeight;
  cfg.alpha = kAlpha;
  cfg.color = true;
  cfg.track_en = false;
  DenoiseConfig blend;
  blend.width = kWidth;
  blend.height = kHeight;
  blend.color = true;
  blend.strength = kStrength;
  const uint32_t threshold = 2 * kStrength;
  // reset values of MODE with shadow on and of SHADOW
  const egb::ShadowConfig shadow_cfg = egb::shadow_config(kWidth, kHeight, 0x3, 0x10F380);

  egb::Rng rng(seed);
  const size_t total = static_cast<size_t>(kWidth) * kHeight;
  std::vector<egb::Record> records(total / 2);
  std::vector<Result> results(total);
  std::vector<uint8_t> near(total);
  StrapFigures f;

  for (int frame = 0; frame < settle_frames + object_frames; frame++) {
    const bool objects = frame >= settle_frames;
    cfg.seq = static_cast<uint32_t>(frame) & 0xFF;
    std::vector<uint32_t> luma(total);
    std::vector<uint32_t> chroma(total);
    for (size_t n = 0; n < total; n++) {
      const uint32_t x = n % kWidth;
      const uint32_t y = n / kWidth;
      double level = kBackground;
      if (objects && x >= kStrapLeft && x < kStrapLeft + kStrapWidth) level = kStrap;
      if (objects && x >= kPatchLeft && x <= kPatchRight && y >= kPatchTop && y <= kPatchBottom) {
        level = kBackground * kShade;
      }
      luma[n] = egb::StaticScene::quantize(level + 6.0 * rng.gauss());
      chroma[n] = egb::StaticScene::quantize((x & 1 ? 540.0 : 480.0) + 2.0 * rng.gauss());
    }
    for (uint32_t line = 0; line < kHeight; line++) {
      for (uint32_t x = 0; x < kWidth; x += 2) {
        const size_t pair = (static_cast<size_t>(line) * kWidth + x) / 2;
        egb::PixelIn pix[2];
        for (uint32_t p = 0; p < 2; p++) {
          const size_t at = static_cast<size_t>(line) * kWidth + x + p;
          pix[p].luma = luma[at];
          pix[p].chroma = chroma[at];
          pix[p].x = x + p;
          pix[p].line = line;
          pix[p].sof = at == 0;
          pix[p].eol = x + p == kWidth - 1;
          pix[p].eof = pix[p].eol && line == kHeight - 1;
        }
        bool flags[2];
        for (int p = 0; p < 2; p++) {
          flags[p] = egb::near_rank0(records[pair], false, pix, p, egb::kGainOne);
        }
        const egb::PairOut out = egb::process_pair(cfg, pix, records[pair], false, egb::kGainOne);
        records[pair] = out.rec;
        for (int p = 0; p < 2; p++) {
          check_near(flags[p], out.res[p]);
          results[static_cast<size_t>(line) * kWidth + x + p] = out.res[p];
          near[static_cast<size_t>(line) * kWidth + x + p] = flags[p];
        }
      }
    }
    if (!objects) continue;

    const egb::ShadowFrame shadow = egb::shadow_frame(shadow_cfg, results, false, false);
    if (!shadow.error.empty()) {
      std::fprintf(stderr, "shadow model: %s\n", shadow.error.c_str());
      std::exit(2);
    }
    const std::vector<uint8_t> classes =
        morph_classes(egb::morph_clean_bits(shadow, kWidth, kHeight),
                      egb::morph_shadow_bits(shadow, kWidth, kHeight), kWidth, kHeight, true);
    const egb::DenoiseFrame out = egb::denoise_frame(blend, results, near, classes, false);
    if (!out.error.empty()) {
      std::fprintf(stderr, "blender model: %s\n", out.error.c_str());
      std::exit(2);
    }

    double strap_sum = 0.0, patch_sum = 0.0;
    long strap_count = 0, patch_count = 0;
    for (size_t n = 0; n < total; n++) {
      const uint32_t x = n % kWidth;
      const uint32_t y = n / kWidth;
      const uint32_t sent = out.beats[n].luma;
      const uint32_t offset = static_cast<uint32_t>(std::abs(static_cast<int32_t>(sent) -
                                                             static_cast<int32_t>(luma[n])));
      if (x >= kStrapLeft && x < kStrapLeft + kStrapWidth) {
        f.strap_pixels++;
        f.strap_over += offset > threshold;
        f.strap_worst = std::max(f.strap_worst, offset);
        f.strap_filtered += !out.terms[n].bg;
        f.strap_not_bg += classes[n] != egb::kClassBg;
        strap_sum += sent;
        strap_count++;
      }
      const bool in_patch =
          x >= kPatchLeft && x <= kPatchRight && y >= kPatchTop && y <= kPatchBottom;
      if (classes[n] == egb::kClassShadow) {
        f.shadow_class++;
        f.shadow_over += offset > threshold;
        f.shadow_worst = std::max(f.shadow_worst, offset);
        if (f.first_shadow_frame < 0) f.first_shadow_frame = frame - settle_frames;
        f.last_shadow_frame = frame - settle_frames;
      }
      if (in_patch) {
        f.patch_pixels++;
        const double level = kBackground * kShade;
        f.patch_pulled += std::fabs(sent - kBackground) <= std::fabs(sent - level);
        patch_sum += sent;
        patch_count++;
      }
    }
    f.strap_lowest_mean = std::min(f.strap_lowest_mean, strap_sum / strap_count);
    f.patch_highest_mean = std::max(f.patch_highest_mean, patch_sum / patch_count);
  }
  return f;
}

bool within(double figure, double target) { return std::fabs(figure - target) <= kMargin; }

}  // namespace

int main(int argc, char** argv) {
  bool check = false;
  bool noise = true;
  bool strap_scene = true;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--check")) {
      check = true;
    } else if (!std::strcmp(argv[i], "--noise")) {
      strap_scene = false;
    } else if (!std::strcmp(argv[i], "--strap")) {
      noise = false;
    } else {
      std::fprintf(stderr, "usage: egb_noise [--check] [--noise | --strap]\n");
      return 2;
    }
  }
  const double target = floor_db(kAlpha);
  int misses = 0;

  if (noise) {
    std::printf("static scene %ux%u, noise 6 LSB, alpha 1/32, %d frames, last %d measured, "
                "3x3 morphology\n",
                egb::StaticScene().width, egb::StaticScene().height, kFrames, kMeasureFrames);
    std::printf("output noise power on background relative to the input's, EMA floor %.2f dB, "
                "target within %.1f dB\n",
                target, kMargin);
    std::printf("%-6s %-8s %-6s %10s %10s %10s %10s  %s\n", "mode", "strength", "plane", "fixed dB",
                "double dB", "input LSB2", "not bg %", "verdict");
    const uint32_t strengths[] = {15, 8};
    for (uint32_t strength : strengths) {
      for (int c = 0; c < 2; c++) {
        const bool color = c == 1;
        const NoiseFigures figures = run_static(color, strength, 20261220 + 7 * c + strength);
        const Power* planes[] = {&figures.luma, &figures.chroma};
        const char* names[] = {"luma", "chroma"};
        for (int plane = 0; plane < (color ? 2 : 1); plane++) {
          const Power& power = *planes[plane];
          const double fixed_db = to_db(power.fixed / power.input);
          const double real_db = to_db(power.real / power.input);
          const double not_bg =
              100.0 * std::max(figures.luma.fixed_other, figures.luma.real_other) /
              (kMeasureFrames * static_cast<double>(egb::StaticScene().width) *
               egb::StaticScene().height);
          const bool targeted = strength == 15;
          const bool pass =
              within(fixed_db, target) && within(real_db, target) && power.samples > 0;
          if (targeted && !pass) misses++;
          std::printf("%-6s %-8u %-6s %10.2f %10.2f %10.2f %10.3f  %s\n", color ? "color" : "mono",
                      strength, names[plane], fixed_db, real_db, power.input / power.samples,
                      not_bg,
                      targeted ? (pass ? "pass" : "MISS") : "no target");
        }
        if (strength != 15) continue;
        for (int path = 0; path < kPaths; path++) {
          std::printf("  %-6s luma, %-24s %7.3f%% of pixels, %6.1f%% of the output power\n",
                      color ? "color" : "mono", kPathNames[path],
                      100.0 * figures.path_pixels[path] / figures.luma.samples,
                      100.0 * figures.path_power[path] / figures.luma.fixed);
        }
      }
    }

  }

  if (strap_scene) {
    const int settle = 200;
    const int objects = 150;
    const StrapFigures strap = run_strap(20261221, settle, objects);
    std::printf("\nstrap 4 pixels wide at 800 and shadow patch at 0.7 over a converged 500, 5x5 "
                "morphology, strength 15 (TH 30), %d frames after %d\n",
                objects, settle);
    const bool strap_pass = strap.strap_pixels > 0 && strap.strap_over == 0;
    std::printf("strap: %ld pixels, %ld sent further than TH from the input (worst %u), %ld took "
                "the spatial candidate, %ld not background by class, lowest frame mean %.1f  %s\n",
                strap.strap_pixels, strap.strap_over, strap.strap_worst, strap.strap_filtered,
                strap.strap_not_bg, strap.strap_lowest_mean, strap_pass ? "pass" : "MISS");
    const bool shadow_pass =
        strap.shadow_class > 0 && strap.shadow_over == 0 && strap.patch_pulled == 0;
    std::printf("shadow: %ld shadow-class pixels in frames %d to %d, %ld sent further than TH "
                "from the input (worst %u); patch %ld pixels, %ld nearer 500 than 350, highest "
                "frame mean %.1f  %s\n",
                strap.shadow_class, strap.first_shadow_frame, strap.last_shadow_frame,
                strap.shadow_over, strap.shadow_worst, strap.patch_pixels, strap.patch_pulled,
                strap.patch_highest_mean, shadow_pass ? "pass" : "MISS");
    misses += !strap_pass + !shadow_pass;
  }
  std::printf("%d missed\n", misses);
  return (check && misses) ? 1 : 0;
}
