#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "egb_mask_model.h"

// random morphology inputs with the C++ model's classes, in the dump format of
// the top-level harness, so that SciPy can check the model itself
int main(int argc, char** argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: %s OUT\n", argv[0]);
    return 2;
  }
  FILE* out = std::fopen(argv[1], "wb");
  if (!out) {
    std::fprintf(stderr, "cannot write %s\n", argv[1]);
    return 2;
  }
  struct Size {
    uint32_t width;
    uint32_t height;
  };
  const Size sizes[] = {{64, 32}, {130, 32}, {130, 33}, {66, 40}, {3840, 32}, {9, 7}, {12, 12}};
  const double densities[] = {0.05, 0.2, 0.4, 0.6};
  std::mt19937 rng(5);
  uint32_t number = 0;
  for (const Size& size : sizes) {
    for (double density : densities) {
      for (uint32_t k : {3u, 5u}) {
        std::vector<uint8_t> raw(static_cast<size_t>(size.width) * size.height, 0);
        std::bernoulli_distribution noise(density * 0.3);
        for (uint8_t& pixel : raw) pixel = noise(rng);
        // blobs up to a quarter of each side, touching the edges at times
        std::uniform_int_distribution<uint32_t> x_draw(0, size.width - 1);
        std::uniform_int_distribution<uint32_t> y_draw(0, size.height - 1);
        uint64_t target = static_cast<uint64_t>(density * raw.size());
        uint64_t set = 0;
        while (set < target) {
          uint32_t x0 = x_draw(rng), y0 = y_draw(rng);
          uint32_t w = 1 + x_draw(rng) / 4, h = 1 + y_draw(rng) / 4;
          for (uint32_t y = y0; y < size.height && y < y0 + h; y++) {
            for (uint32_t x = x0; x < size.width && x < x0 + w; x++) {
              uint8_t& pixel = raw[static_cast<size_t>(y) * size.width + x];
              if (!pixel) set++;
              pixel = 1;
            }
          }
        }
        // shadow speckle and a shadow band over part of the foreground
        std::bernoulli_distribution shade(0.1);
        uint32_t band = x_draw(rng);
        for (size_t at = 0; at < raw.size(); at++) {
          uint32_t x = static_cast<uint32_t>(at % size.width);
          if (shade(rng) || (x >= band && x < band + size.width / 8)) raw[at] = 2;
        }
        std::vector<uint8_t> cleaned = egb::mask_classes(raw, size.width, size.height, k);
        uint32_t header[5] = {0x4D424745u, number++, size.width, size.height, k};
        std::fwrite(header, 4, 5, out);
        std::fwrite(raw.data(), 1, raw.size(), out);
        std::fwrite(cleaned.data(), 1, cleaned.size(), out);
      }
    }
  }
  std::fclose(out);
  std::printf("%u frames\n", number);
  return 0;
}
