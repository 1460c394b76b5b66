#ifndef EGB_SCENE_H
#define EGB_SCENE_H

#include <cmath>
#include <cstdint>
#include <vector>

namespace egb {

// xoshiro256** with a splitmix64 seed, so scenes repeat on every host
class Rng {
 public:
  explicit Rng(uint64_t seed) {
    for (uint64_t& word : state_) {
      seed += 0x9E3779B97F4A7C15ULL;
      uint64_t z = seed;
      z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
      z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
      word = z ^ (z >> 31);
    }
  }

  uint64_t next() {
    const uint64_t result = rotl(state_[1] * 5, 7) * 9;
    const uint64_t t = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= t;
    state_[3] = rotl(state_[3], 45);
    return result;
  }

  // uniform in [0, 1)
  double uniform() { return static_cast<double>(next() >> 11) * 0x1.0p-53; }

  uint32_t below(uint32_t bound) {
    return static_cast<uint32_t>((next() >> 32) * bound >> 32);
  }

  // Box-Muller, one value per call
  double gauss() {
    if (have_spare_) {
      have_spare_ = false;
      return spare_;
    }
    double u1 = 0.0;
    do {
      u1 = uniform();
    } while (u1 <= 0.0);
    const double u2 = uniform();
    const double radius = std::sqrt(-2.0 * std::log(u1));
    spare_ = radius * std::sin(2.0 * M_PI * u2);
    have_spare_ = true;
    return radius * std::cos(2.0 * M_PI * u2);
  }

 private:
  static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }
  uint64_t state_[4];
  bool have_spare_ = false;
  double spare_ = 0.0;
};

// static scene: a fixed mean per pixel plus Gaussian noise each frame
struct StaticScene {
  uint32_t width = 128;
  uint32_t height = 64;
  double noise_sigma = 6.0;
  std::vector<double> luma_mean;
  std::vector<double> chroma_mean;  // Cb on even x, Cr on odd x

  // luma means spread over 32..991, chroma near neutral
  void build(Rng& rng) {
    luma_mean.assign(width * height, 0.0);
    chroma_mean.assign(width * height, 512.0);
    for (uint32_t i = 0; i < width * height; ++i) {
      luma_mean[i] = 32.0 + 959.0 * rng.uniform();
      chroma_mean[i] = 448.0 + 128.0 * rng.uniform();
    }
    // a pair shares its chroma background
    for (uint32_t i = 0; i + 1 < width * height; i += 2) {
      chroma_mean[i + 1] = 448.0 + 128.0 * rng.uniform();
    }
  }

  static uint32_t quantize(double value) {
    double rounded = std::nearbyint(value);
    if (rounded < 0.0) rounded = 0.0;
    if (rounded > 1023.0) rounded = 1023.0;
    return static_cast<uint32_t>(rounded);
  }

  void frame(Rng& rng, std::vector<uint32_t>& luma,
             std::vector<uint32_t>& chroma) const {
    luma.resize(width * height);
    chroma.resize(width * height);
    for (uint32_t i = 0; i < width * height; ++i) {
      luma[i] = quantize(luma_mean[i] + noise_sigma * rng.gauss());
      chroma[i] = quantize(chroma_mean[i] + noise_sigma * rng.gauss());
    }
  }
};

}  // namespace egb

#endif
