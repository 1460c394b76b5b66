#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <vector>

#include "egb_double_model.h"
#include "egb_model.h"
#include "egb_scene.h"

namespace {

constexpr int kFrames = 300;
constexpr int kMeasureFrames = 50;
constexpr double kBiasTarget = 0.25;
constexpr double kDisagreeTarget = 0.2;

struct Figures {
  double bias = 0.0;
  double bias_abs = 0.0;
  double disagree = 0.0;
  double rank_change = 0.0;
  double fg_fixed = 0.0;
  double fg_double = 0.0;
};

Figures run(uint32_t alpha, bool color, uint64_t seed) {
  egb::Config cfg = egb::default_config();
  egb::StaticScene scene;
  cfg.width = scene.width;
  cfg.height = scene.height;
  cfg.alpha = alpha;
  cfg.color = color;
  cfg.track_en = false;

  egb::Rng rng(seed);
  scene.build(rng);
  const uint32_t pairs = scene.width / 2 * scene.height;
  std::vector<egb::Record> fixed(pairs);
  std::vector<egb::DoubleRecord> real(pairs);
  std::vector<uint32_t> luma;
  std::vector<uint32_t> chroma;

  Figures f;
  double samples = 0.0;
  for (int frame = 0; frame < kFrames; ++frame) {
    cfg.seq = static_cast<uint32_t>(frame) & 0xFF;
    scene.frame(rng, luma, chroma);
    const bool measure = frame >= kFrames - kMeasureFrames;
    for (uint32_t line = 0; line < scene.height; ++line) {
      for (uint32_t x = 0; x < scene.width; x += 2) {
        const uint32_t pair = line * (scene.width / 2) + x / 2;
        egb::PixelIn pix[2];
        for (uint32_t p = 0; p < 2; ++p) {
          const uint32_t index = line * scene.width + x + p;
          pix[p].luma = luma[index];
          pix[p].chroma = chroma[index];
          pix[p].x = x + p;
          pix[p].line = line;
        }
        egb::PairOut out =
            egb::process_pair(cfg, pix, fixed[pair], false, egb::kGainOne);
        egb::DoublePairOut ref =
            egb::double_process_pair(cfg, pix, real[pair], false, 1.0);
        fixed[pair] = out.rec;
        if (!measure) continue;
        for (int p = 0; p < 2; ++p) {
          double mean_fixed = out.rec.pix[p].mu0 / 256.0;
          double mean_real = real[pair].pix[p].mean[0];
          double bias = mean_fixed - mean_real;
          f.bias += bias;
          f.bias_abs += std::fabs(bias);
          if (std::fabs(bias) > 3.0) f.rank_change += 1.0;
          if (out.res[p].fg != ref.res[p].fg) f.disagree += 1.0;
          if (out.res[p].fg) f.fg_fixed += 1.0;
          if (ref.res[p].fg) f.fg_double += 1.0;
          samples += 1.0;
        }
      }
    }
  }
  f.bias /= samples;
  f.bias_abs /= samples;
  f.disagree *= 100.0 / samples;
  f.rank_change *= 100.0 / samples;
  f.fg_fixed *= 100.0 / samples;
  f.fg_double *= 100.0 / samples;
  return f;
}

}  // namespace

int main(int argc, char** argv) {
  bool check = false;
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--check") == 0) check = true;
  }
  const uint32_t alphas[] = {0x1000, 0x0800, 0x0100, 0x0040};
  const char* names[] = {"1/16", "1/32", "1/256", "1/1024"};
  int misses = 0;
  std::printf(
      "static scene %ux%u, noise 6 LSB, k2 6.25, %d frames, last %d measured\n",
      egb::StaticScene().width, egb::StaticScene().height, kFrames,
      kMeasureFrames);
  std::printf("%-6s %-7s %10s %10s %10s %9s %9s %9s  %s\n", "mode", "alpha",
              "bias", "|bias|", "disagree%", "fg_fix%", "fg_dbl%", "rank%",
              "verdict");
  for (int c = 0; c < 2; ++c) {
    const bool color = c == 1;
    for (int i = 0; i < 4; ++i) {
      Figures f = run(alphas[i], color, 20261220 + i);
      bool pass = std::fabs(f.bias) <= kBiasTarget &&
                  f.disagree <= kDisagreeTarget;
      if (!pass) ++misses;
      std::printf("%-6s %-7s %+10.4f %10.4f %10.4f %9.3f %9.3f %9.3f  %s\n",
                  color ? "color" : "mono", names[i], f.bias, f.bias_abs,
                  f.disagree, f.fg_fixed, f.fg_double, f.rank_change,
                  pass ? "pass" : "MISS");
    }
  }
  std::printf("targets: |bias| <= %.2f LSB, disagreement <= %.1f%%; %d missed\n",
              kBiasTarget, kDisagreeTarget, misses);
  return (check && misses) ? 1 : 0;
}
