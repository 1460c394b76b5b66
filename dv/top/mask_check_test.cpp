#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "mask_check.h"

// the mask checker fed with the model's own writes must pass, and with each
// planted fault must fail
namespace {

struct Run {
  uint64_t failures = 0;
  std::vector<std::string> messages;
};

using Edit = std::function<void(std::vector<egb::MaskBurst>&)>;

Run run(uint32_t width, uint32_t height, uint32_t k, uint64_t produced, uint64_t sent,
        const Edit& edit, uint32_t seed) {
  Run result;
  axi_mem::Config config;
  config.data_bytes = 16;
  axi_mem::AxiMem memory(config);
  egb::MaskCheck check(memory);
  check.fail = [&result](const std::string& text) {
    result.failures++;
    if (result.messages.size() < 3) result.messages.push_back(text);
  };

  egb::FrameConfig cfg;
  cfg.engine.width = width;
  cfg.engine.height = height;
  cfg.engine.seq = 1;
  cfg.morph_5x5 = k == 5;
  cfg.mask_base[1] = 0x20000FE0;
  cfg.tile_base[1] = 0x38000FC0;
  cfg.mask_stride = 16 * ((width + 63) / 64) + 32;
  check.frame_start(7, cfg);

  std::mt19937 rng(seed);
  std::bernoulli_distribution draw(0.45);
  std::vector<uint8_t> raw(static_cast<size_t>(width) * height, 0);
  for (uint64_t pixel = 0; pixel < produced; pixel += 2) {
    egb::PixelIn pixels[2];
    egb::PairOut out;
    for (int index = 0; index < 2; index++) {
      pixels[index].x = static_cast<uint32_t>((pixel + index) % width);
      pixels[index].line = static_cast<uint32_t>((pixel + index) / width);
      out.res[index].fg = draw(rng);
      if (pixel + index < produced) raw[pixel + index] = out.res[index].fg;
    }
    check.pair(7, pixels, pixel + 1 < produced ? 2 : 1, out);
  }
  bool cut = produced < raw.size();
  check.engine_end(7, cut, produced);

  std::vector<uint8_t> classes = egb::clean_mask(raw, width, height, k);
  std::vector<egb::MaskBurst> bursts = egb::mask_writes(egb::mask_geometry(cfg), classes, sent);
  if (edit) edit(bursts);
  uint64_t cycle = 100;
  for (size_t number = 0; number < bursts.size(); number++) {
    axi_mem::Burst burst;
    burst.write = true;
    burst.number = number;
    burst.addr = bursts[number].addr;
    burst.len = bursts[number].beats() - 1;
    check.burst(burst, cycle++);
    for (uint32_t beat = 0; beat < bursts[number].beats(); beat++) {
      uint32_t words[4] = {};
      for (int byte = 0; byte < 16; byte++) {
        words[byte / 4] |= static_cast<uint32_t>(bursts[number].data[16 * beat + byte])
                           << (8 * (byte % 4));
      }
      check.beat(burst, words, 0xFFFF);
    }
    memory.write_bytes(burst.addr, bursts[number].data.data(), bursts[number].data.size());
    check.response(burst, axi_mem::RESP_OKAY, cycle++);
  }
  check.frame_done(7, cycle + 10);
  check.poll();
  return result;
}

}  // namespace

int main() {
  int errors = 0;
  auto expect = [&errors](const char* name, const Run& result, bool pass) {
    bool ok = pass ? result.failures == 0 : result.failures != 0;
    std::printf("%s %s: %llu failures\n", ok ? "ok  " : "BAD ", name,
                static_cast<unsigned long long>(result.failures));
    for (const std::string& text : result.messages) std::printf("     %s\n", text.c_str());
    if (!ok) errors++;
  };
  const uint64_t full = 130 * 70;
  expect("complete 3x3", run(130, 70, 3, full, full, nullptr, 1), true);
  expect("complete 5x5", run(130, 70, 5, full, full, nullptr, 2), true);
  expect("cut in a line", run(130, 70, 3, 40 * 130 + 77, 35 * 130 + 60, nullptr, 3), true);
  expect("cut at a word end", run(130, 70, 3, 40 * 130 + 77, 35 * 130 + 64, nullptr, 4), true);
  expect("cut at a line end", run(130, 70, 5, 60 * 130, 52 * 130, nullptr, 5), true);
  expect("cut at the tile row", run(130, 70, 3, 68 * 130, 64 * 130, nullptr, 6), true);
  expect("cut with nothing sent", run(130, 70, 5, 300, 0, nullptr, 7), true);
  expect("cut beyond the reach", run(130, 70, 3, 40 * 130, 38 * 130, nullptr, 8), false);
  expect("flipped pixel", run(130, 70, 3, full, full, [](std::vector<egb::MaskBurst>& b) {
    b[5].data[3] ^= 0x4;
  }, 9), false);
  expect("missing line", run(130, 70, 3, full, full, [](std::vector<egb::MaskBurst>& b) {
    b.erase(b.begin() + 4);
  }, 10), false);
  expect("row before its line", run(130, 70, 3, full, full, [](std::vector<egb::MaskBurst>& b) {
    for (size_t index = 1; index < b.size(); index++) {
      if (b[index].kind == egb::MaskBurst::kTileRow) {
        std::swap(b[index], b[index - 1]);
        break;
      }
    }
  }, 11), false);
  expect("tile count off by one", run(130, 70, 3, full, full, [](std::vector<egb::MaskBurst>& b) {
    for (auto& burst : b) {
      if (burst.kind == egb::MaskBurst::kTileRow) {
        burst.data[0] ^= 1;
        break;
      }
    }
  }, 12), false);
  expect("burst merged across a page", run(130, 70, 3, full, full,
                                           [](std::vector<egb::MaskBurst>& b) {
    for (size_t index = 0; index + 1 < b.size(); index++) {
      if (b[index].kind == egb::MaskBurst::kLine && b[index + 1].kind == egb::MaskBurst::kLine &&
          b[index].index == b[index + 1].index) {
        b[index].data.insert(b[index].data.end(), b[index + 1].data.begin(),
                             b[index + 1].data.end());
        b.erase(b.begin() + index + 1);
        break;
      }
    }
  }, 13), false);
  expect("stray word past the cut", run(130, 70, 3, 40 * 130 + 77, 35 * 130 + 10,
                                        [](std::vector<egb::MaskBurst>& b) {
    b.back().data[0] ^= 0x10;
  }, 14), false);
  std::printf("%d of 14 checker runs wrong\n", errors);
  return errors ? 1 : 0;
}
