#include <cstdint>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "egb_mask_model.h"

// the mask model's shadow classifier against the frames and classes of the
// classifier's own NumPy reference (one header line per frame, then one line
// of 17 hex digits per pixel: flags, luma, chroma, mean, Cb mean, Cr mean,
// expected fg and shadow)
int main(int argc, char** argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: %s FRAMES\n", argv[0]);
    return 2;
  }
  std::ifstream file(argv[1]);
  if (!file) {
    std::fprintf(stderr, "cannot read %s\n", argv[1]);
    return 2;
  }
  uint64_t frames = 0, pixels = 0, shadows = 0, differences = 0;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream header(line);
    std::string word;
    int64_t width, height, color, enable, lo, hi, limit, cut;
    if (!(header >> word >> width >> height >> color >> enable >> lo >> hi >> limit >> cut) ||
        word != "frame") {
      std::fprintf(stderr, "bad header: %s\n", line.c_str());
      return 2;
    }
    egb::FrameConfig cfg;
    cfg.engine.width = static_cast<uint32_t>(width);
    cfg.engine.height = static_cast<uint32_t>(height);
    cfg.engine.color = color != 0;
    cfg.shadow_en = enable != 0;
    cfg.shadow_lo = static_cast<uint32_t>(lo);
    cfg.shadow_hi = static_cast<uint32_t>(hi);
    cfg.shadow_chroma = static_cast<uint32_t>(limit);
    std::vector<egb::ShadowInput> inputs(static_cast<size_t>(width) * height);
    std::vector<uint32_t> expected(inputs.size());
    for (int64_t y = 0; y < height; y++) {
      if (!std::getline(file, line) || line.size() != static_cast<size_t>(17 * width)) {
        std::fprintf(stderr, "frame %llu: short line %lld\n",
                     static_cast<unsigned long long>(frames), static_cast<long long>(y));
        return 2;
      }
      for (int64_t x = 0; x < width; x++) {
        auto field = [&line, x](int at, int digits) {
          return static_cast<uint32_t>(std::stoul(line.substr(17 * x + at, digits), nullptr, 16));
        };
        uint32_t flags = field(0, 1);
        egb::ShadowInput& input = inputs[static_cast<size_t>(y) * width + x];
        input.pad = (flags >> 1) & 1;
        input.fg = (flags & 1) && !input.pad;
        input.luma = field(1, 3);
        input.chroma = field(4, 3);
        input.mu_rank0 = field(7, 3);
        input.cmu = x % 2 ? field(13, 3) : field(10, 3);
        expected[static_cast<size_t>(y) * width + x] = field(16, 1);
      }
    }
    std::vector<uint8_t> shadow = egb::shadow_mask(cfg, inputs);
    for (size_t at = 0; at < inputs.size(); at++) {
      uint32_t mine = (inputs[at].fg ? 1u : 0u) | (shadow[at] ? 2u : 0u);
      if (mine != expected[at] && differences++ < 5) {
        std::printf("frame %llu (%lldx%lld) x %zu line %zu: model fg %u shadow %u, reference fg %u"
                    " shadow %u\n",
                    static_cast<unsigned long long>(frames), static_cast<long long>(width),
                    static_cast<long long>(height), at % width, at / width, mine & 1, mine >> 1,
                    expected[at] & 1, expected[at] >> 1);
      }
      shadows += shadow[at];
    }
    pixels += inputs.size();
    frames++;
  }
  std::printf("shadow classes: %llu frames, %llu pixels, %llu shadow, %llu differ\n",
              static_cast<unsigned long long>(frames), static_cast<unsigned long long>(pixels),
              static_cast<unsigned long long>(shadows),
              static_cast<unsigned long long>(differences));
  return differences || frames == 0 || shadows == 0 ? 1 : 0;
}
