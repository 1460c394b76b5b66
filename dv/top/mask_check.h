#ifndef EGB_MASK_CHECK_H
#define EGB_MASK_CHECK_H

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "egb_mask_model.h"
#include "egb_model.h"
#include "egb_reg_model.h"

namespace egb {

// checks the mask image, the tile table and the zone counts of every model
// frame against the mask model, burst by burst
class MaskCheck {
 public:
  std::function<void(const std::string&)> fail;
  // posts the 18 reads of one zone bank sample (ZONE_FRAME, counts, ZONE_FRAME)
  std::function<void()> request_zone_reads;
  std::string dump_path;
  uint64_t max_done_gap = 0;

  explicit MaskCheck(axi_mem::AxiMem& memory) : memory_(memory) {}

  // frames from the block model

  void frame_start(uint64_t number, const FrameConfig& cfg) {
    Frame frame;
    frame.number = number;
    frame.epoch = epoch_;
    frame.cfg = cfg;
    frame.bypass = cfg.bypass;
    frame.geometry = mask_geometry(cfg);
    frame.k = cfg.morph_5x5 ? 5 : 3;
    size_t pixels = static_cast<size_t>(cfg.engine.width) * cfg.engine.height;
    if (!frame.bypass) frame.pixels.assign(pixels, ShadowInput());
    frames_[number] = std::move(frame);
  }

  void pair(uint64_t number, const PixelIn* pixels, int count, const PairOut& out) {
    auto found = frames_.find(number);
    if (found == frames_.end()) return;
    Frame& frame = found->second;
    for (int index = 0; index < count; index++) {
      size_t at = static_cast<size_t>(pixels[index].line) * frame.geometry.width + pixels[index].x;
      if (at >= frame.pixels.size()) continue;
      const Result& result = out.res[index];
      ShadowInput& pixel = frame.pixels[at];
      pixel.pad = pixels[index].pad;
      pixel.fg = result.fg && !pixel.pad;
      pixel.luma = result.luma;
      pixel.chroma = result.chroma;
      pixel.mu_rank0 = result.mu_rank0;
      pixel.cmu = pixels[index].x % 2 ? result.cmu_cr : result.cmu_cb;
    }
  }

  void engine_end(uint64_t number, bool cut, uint64_t produced) {
    auto found = frames_.find(number);
    if (found == frames_.end()) return;
    Frame& frame = found->second;
    frame.ended = true;
    frame.cut = cut;
    frame.produced = produced;
    if (!cut) complete_[frame.epoch].push_back(number);
    dirty_ = true;
  }

  void frame_done(uint64_t number, uint64_t cycle) {
    auto found = frames_.find(number);
    if (found == frames_.end()) return;
    found->second.done_seen = true;
    found->second.done_cycle = cycle;
    if (request_zone_reads) {
      zone_after_.push_back(number);
      request_zone_reads();
    }
    dirty_ = true;
  }

  // traffic on the mask port

  void burst(const axi_mem::Burst& burst, uint64_t cycle) {
    Seen seen;
    seen.addr = burst.addr;
    seen.beats = burst.len + 1;
    seen.aw_cycle = cycle;
    seen.frame = attribute(burst.addr);
    seen.index = bursts_.size();
    by_number_[burst.number] = seen.index;
    bursts_.push_back(seen);
    if (seen.frame >= 0) {
      Frame& frame = frames_[seen.frame];
      frame.bursts.push_back(seen.index);
      for (uint32_t beat = 0; beat < seen.beats; beat++) {
        frame.words.insert((seen.addr + 16ull * beat) & kMaskAddrMask);
      }
    }
  }

  void beat(const axi_mem::Burst& burst, const uint32_t* data, uint64_t strb) {
    auto found = by_number_.find(burst.number);
    if (found == by_number_.end()) return;
    Seen& seen = bursts_[found->second];
    for (int byte = 0; byte < 16; byte++) {
      seen.data.push_back(static_cast<uint8_t>(data[byte / 4] >> (8 * (byte % 4))));
    }
    if ((strb & 0xFFFF) != 0xFFFF && strobe_errors_++ < 3) {
      char text[96];
      std::snprintf(text, sizeof text, "mask burst 0x%" PRIx64 ": wstrb 0x%04x, not all ones",
                    seen.addr, static_cast<unsigned>(strb));
      fail(text);
    }
  }

  void response(const axi_mem::Burst& burst, uint32_t resp, uint64_t cycle) {
    auto found = by_number_.find(burst.number);
    if (found == by_number_.end()) return;
    Seen& seen = bursts_[found->second];
    seen.responded = true;
    seen.resp = resp;
    seen.b_cycle = cycle;
    if (seen.frame >= 0) {
      Frame& frame = frames_[seen.frame];
      frame.last_b_cycle = std::max(frame.last_b_cycle, cycle);
      for (uint32_t beat = 0; beat < seen.beats; beat++) {
        last_writer_[(seen.addr + 16ull * beat) & kMaskAddrMask] = seen.frame;
      }
    }
  }

  // APB samples of the readable zone bank, in the order they were posted
  void zone_word(uint32_t value) {
    zone_words_.push_back(value);
    if (zone_words_.size() < kZones + 2) return;
    ZoneRead read;
    read.epoch = epoch_;
    read.after = zone_after_.empty() ? 0 : zone_after_.front();
    read.frame_before = zone_words_.front();
    read.frame_after = zone_words_.back();
    std::copy(zone_words_.begin() + 1, zone_words_.begin() + 1 + kZones, read.counts.begin());
    zone_words_.clear();
    if (read.frame_before != read.frame_after) {
      // the bank swapped between the reads, so they are repeated
      retried_++;
      request_zone_reads();
      return;
    }
    if (!zone_after_.empty()) zone_after_.erase(zone_after_.begin());
    zone_reads_.push_back(read);
    dirty_ = true;
  }

  void reset() {
    for (auto& item : frames_) {
      Frame& frame = item.second;
      if (frame.evaluated || frame.bypass) continue;
      if (!frame.done_seen || !frame.ended) {
        frame.dropped = true;
        dropped_++;
      }
    }
    epoch_++;
    zone_words_.clear();
    zone_after_.clear();
    writer_ = frames_.empty() ? 0 : frames_.rbegin()->first + 1;
    dirty_ = true;
  }

  void poll() {
    if (!dirty_) return;
    dirty_ = false;
    for (auto& item : frames_) {
      Frame& frame = item.second;
      if (frame.evaluated || frame.dropped || frame.bypass) continue;
      if (!frame.ended || !frame.done_seen) continue;
      evaluate(frame);
    }
    for (ZoneRead& read : zone_reads_) {
      if (!read.checked) check_zone_read(read);
    }
  }

  // complete frames since reset, and the zone counts that the readable bank
  // holds after the first k of them (zero before the first)
  size_t complete_frames() const {
    auto found = complete_.find(0);
    return found == complete_.end() ? 0 : found->second.size();
  }

  bool bank_after(size_t k, std::array<uint32_t, kZones>& zones) const {
    zones.fill(0);
    if (k == 0) return true;
    if (k > complete_frames()) return false;
    auto found = frames_.find(complete_.at(0)[k - 1]);
    if (found == frames_.end() || !found->second.zones_ready) return false;
    zones = found->second.zones;
    return true;
  }

  // The block has drained, so every frame has raised FRAME_DONE. A merged
  // FRAME_DONE leaves the numbering short, and the last frames are then
  // compared without their FRAME_DONE timing.
  void final_checks() {
    for (auto& item : frames_) {
      Frame& frame = item.second;
      if (frame.bypass || frame.dropped || !frame.ended || frame.done_seen) continue;
      frame.done_seen = true;
      frame.done_assumed = true;
      frame.done_cycle = UINT64_MAX;
      assumed_++;
    }
    dirty_ = true;
    poll();
    uint64_t left = 0;
    for (const auto& item : frames_) {
      const Frame& frame = item.second;
      if (frame.bypass) {
        if (!frame.bursts.empty()) fail("mask writes for bypass frame " + std::to_string(frame.number));
        continue;
      }
      if (!frame.evaluated && !frame.dropped) left++;
    }
    if (left) fail(std::to_string(left) + " model frames were never compared on the mask port");
    uint64_t zone_left = 0;
    for (const ZoneRead& read : zone_reads_) {
      if (!read.checked) zone_left++;
    }
    if (zone_left) fail(std::to_string(zone_left) + " zone bank reads could not be compared");
    if (compared_complete_ + compared_cut_ == 0) fail("no frame compared on the mask port");
    if (stray_) fail(std::to_string(stray_) + " mask bursts outside every frame's image and table");
    std::printf("  mask check: %" PRIu64 " complete and %" PRIu64 " cut frames compared, %" PRIu64
                " bursts, %" PRIu64 " bytes; %" PRIu64 " frames dropped by reset, %" PRIu64
                " compared after the run without their FRAME_DONE\n",
                compared_complete_, compared_cut_, bursts_checked_, bytes_checked_, dropped_,
                assumed_);
    std::printf("  mask check: %zu zone bank reads compared (%" PRIu64 " repeated on a swap,"
                " %" PRIu64 " foreground pixels in all), largest gap from the last mask"
                " response to FRAME_DONE seen %" PRIu64 " cycles\n",
                zone_reads_.size(), retried_, zone_total_, done_gap_);
    if (dump_) std::fclose(dump_);
  }

 private:
  struct Frame {
    uint64_t number = 0;
    uint64_t epoch = 0;
    FrameConfig cfg;
    bool bypass = false;
    MaskFrameGeometry geometry;
    uint32_t k = 3;
    std::vector<ShadowInput> pixels;
    bool ended = false;
    bool cut = false;
    uint64_t produced = 0;
    bool done_seen = false;
    bool done_assumed = false;
    uint64_t done_cycle = 0;
    bool evaluated = false;
    bool dropped = false;
    std::vector<size_t> bursts;
    std::set<uint64_t> words;
    uint64_t last_b_cycle = 0;
    bool zones_ready = false;
    std::array<uint32_t, kZones> zones{};
  };

  struct Seen {
    size_t index = 0;
    uint64_t addr = 0;
    uint32_t beats = 0;
    uint64_t aw_cycle = 0;
    int64_t frame = -1;
    std::vector<uint8_t> data;
    bool responded = false;
    uint32_t resp = 0;
    uint64_t b_cycle = 0;
  };

  struct ZoneRead {
    uint64_t epoch = 0;
    uint64_t after = 0;
    uint32_t frame_before = 0;
    uint32_t frame_after = 0;
    std::array<uint32_t, kZones> counts{};
    bool checked = false;
  };

  // word address to (line or row, word), or false outside the frame's writes
  static bool locate(const MaskFrameGeometry& geometry, uint64_t addr, bool& row,
                     uint32_t& index, uint32_t& word) {
    uint64_t offset = (addr - geometry.tile_base) & kMaskAddrMask;
    if (offset < static_cast<uint64_t>(geometry.tile_rows()) * kTileRowBytes) {
      row = true;
      index = static_cast<uint32_t>(offset / kTileRowBytes);
      word = static_cast<uint32_t>(offset % kTileRowBytes / 16);
      return true;
    }
    if (geometry.stride == 0) return false;
    offset = (addr - geometry.mask_base) & kMaskAddrMask;
    uint64_t line = offset / geometry.stride;
    uint64_t within = offset % geometry.stride;
    if (line >= geometry.height || within >= 16ull * geometry.words_per_line()) return false;
    row = false;
    index = static_cast<uint32_t>(line);
    word = static_cast<uint32_t>(within / 16);
    return true;
  }

  bool fits(const Frame& frame, uint64_t addr) const {
    if (frame.bypass || frame.dropped || frame.evaluated || frame.done_seen) return false;
    bool row;
    uint32_t index, word;
    if (!locate(frame.geometry, addr, row, index, word)) return false;
    if (frame.ended && frame.cut) {
      // a cut frame writes no line past its last sendable pixel, and nothing
      // without one, so a merged FRAME_DONE cannot leave it open to later bursts
      uint64_t reach = cut_reach(frame);
      if (reach == 0) return false;
      uint32_t last_line = static_cast<uint32_t>((reach - 1) / frame.geometry.width);
      if (index > (row ? last_line / kTilePixels : last_line)) return false;
    }
    return !frame.words.count(addr);
  }

  // the most pixels the morphology can pass of a cut frame
  static uint64_t cut_reach(const Frame& frame) {
    return sendable_pixels(frame.geometry.width, frame.geometry.height, frame.k, frame.produced);
  }

  // writes of one frame follow those of the frame before, so a burst goes to
  // the oldest open frame whose image or table holds its first word
  int64_t attribute(uint64_t addr) {
    for (auto found = frames_.lower_bound(writer_); found != frames_.end(); ++found) {
      Frame& frame = found->second;
      if (!fits(frame, addr)) continue;
      writer_ = frame.number;
      return static_cast<int64_t>(frame.number);
    }
    if (stray_++ < 3) {
      char text[96];
      std::snprintf(text, sizeof text, "mask burst at 0x%" PRIx64 " belongs to no open frame",
                    addr);
      fail(text);
    }
    return -1;
  }

  // differences between the bursts of a frame and the expected ones
  std::vector<std::string> compare(const Frame& frame, const std::vector<MaskBurst>& expected) {
    std::vector<std::string> errors;
    std::map<uint64_t, size_t> by_addr;
    for (size_t index = 0; index < expected.size(); index++) by_addr[expected[index].addr] = index;
    std::vector<uint8_t> used(expected.size(), 0);
    std::map<uint32_t, uint32_t> line_bursts_left;
    for (const MaskBurst& burst : expected) {
      if (burst.kind == MaskBurst::kLine) line_bursts_left[burst.index]++;
    }
    int64_t last_line = -1;
    uint64_t last_addr = 0;
    int64_t last_row = -1;
    char text[200];
    for (size_t position : frame.bursts) {
      const Seen& seen = bursts_[position];
      auto found = by_addr.find(seen.addr);
      if (found == by_addr.end() || used[found->second]) {
        std::snprintf(text, sizeof text, "unexpected burst at 0x%" PRIx64 ", %u beats", seen.addr,
                      seen.beats);
        errors.push_back(text);
        continue;
      }
      const MaskBurst& want = expected[found->second];
      used[found->second] = 1;
      const char* kind = want.kind == MaskBurst::kLine ? "line" : "tile row";
      if (seen.beats != want.beats()) {
        std::snprintf(text, sizeof text, "%s %u burst at 0x%" PRIx64 ": %u beats, expected %u",
                      kind, want.index, seen.addr, seen.beats, want.beats());
        errors.push_back(text);
      } else if (seen.data.size() != want.data.size()) {
        std::snprintf(text, sizeof text, "%s %u burst at 0x%" PRIx64 ": %zu of %zu bytes seen",
                      kind, want.index, seen.addr, seen.data.size(), want.data.size());
        errors.push_back(text);
      } else if (seen.data != want.data) {
        size_t at = 0;
        while (seen.data[at] == want.data[at]) at++;
        std::snprintf(text, sizeof text,
                      "%s %u burst at 0x%" PRIx64 ": byte %zu is 0x%02x, expected 0x%02x", kind,
                      want.index, seen.addr, at, seen.data[at], want.data[at]);
        errors.push_back(text);
      }
      // lines in order, each row behind the last line it covers
      if (want.kind == MaskBurst::kLine) {
        if (static_cast<int64_t>(want.index) < last_line ||
            (static_cast<int64_t>(want.index) == last_line && seen.addr <= last_addr)) {
          std::snprintf(text, sizeof text, "line %u burst at 0x%" PRIx64 " out of order",
                        want.index, seen.addr);
          errors.push_back(text);
        }
        last_line = want.index;
        last_addr = seen.addr;
        line_bursts_left[want.index]--;
      } else {
        uint32_t end_line = std::min(kTilePixels * want.index + kTilePixels - 1,
                                     frame.geometry.height - 1);
        bool line_done = line_bursts_left.count(end_line) == 0 || line_bursts_left[end_line] == 0;
        if (static_cast<int64_t>(want.index) < last_row || !line_done) {
          std::snprintf(text, sizeof text, "tile row %u at 0x%" PRIx64 " out of order", want.index,
                        seen.addr);
          errors.push_back(text);
        }
        last_row = std::max<int64_t>(last_row, want.index);
      }
    }
    for (size_t index = 0; index < expected.size(); index++) {
      if (used[index]) continue;
      const MaskBurst& want = expected[index];
      std::snprintf(text, sizeof text, "missing %s %u burst at 0x%" PRIx64 ", %u beats",
                    want.kind == MaskBurst::kLine ? "line" : "tile row", want.index, want.addr,
                    want.beats());
      errors.push_back(text);
    }
    return errors;
  }

  void evaluate(Frame& frame) {
    frame.evaluated = true;
    uint32_t width = frame.geometry.width;
    uint32_t height = frame.geometry.height;
    std::vector<uint8_t> input = morph_input(frame.cfg, frame.pixels);
    std::vector<uint8_t> classes = mask_classes(input, width, height, frame.k);
    uint64_t total = static_cast<uint64_t>(width) * height;
    std::vector<MaskBurst> expected;
    std::vector<std::string> errors;
    if (!frame.cut) {
      expected = mask_writes(frame.geometry, classes, total);
      errors = compare(frame, expected);
      compared_complete_++;
    } else {
      uint64_t reach = sendable_pixels(width, height, frame.k, frame.produced);
      bool matched = false;
      std::vector<std::string> best;
      // the longest prefix that fits is reported, since trailing background
      // makes several fit
      std::vector<uint64_t> candidates = cut_candidates(frame);
      for (auto candidate_at = candidates.rbegin(); candidate_at != candidates.rend();
           ++candidate_at) {
        uint64_t candidate = *candidate_at;
        if (candidate > reach) continue;
        std::vector<MaskBurst> trial = mask_writes(frame.geometry, classes, candidate);
        std::vector<std::string> trial_errors = compare(frame, trial);
        if (trial_errors.empty()) {
          matched = true;
          expected = trial;
          std::printf("  mask frame %" PRIu64 " cut: %" PRIu64 " of %" PRIu64
                      " input pixels, %" PRIu64 " sendable, the writes fit the first %" PRIu64 "\n",
                      frame.number, frame.produced, total, reach, candidate);
          break;
        }
        if (best.empty() || trial_errors.size() < best.size()) best = trial_errors;
      }
      if (!matched) {
        errors = best;
        if (errors.empty()) {
          errors.push_back("the writes fit no prefix of the frame within " +
                           std::to_string(reach) + " pixels");
        }
      }
      compared_cut_++;
    }
    char text[200];
    for (size_t index = 0; index < errors.size() && index < 6; index++) {
      std::snprintf(text, sizeof text, "mask frame %" PRIu64 " (%ux%u, %ux%u, %s): %s",
                    frame.number, width, height, frame.k, frame.k, frame.cut ? "cut" : "complete",
                    errors[index].c_str());
      fail(text);
    }
    if (errors.size() > 6) {
      fail("mask frame " + std::to_string(frame.number) + ": " + std::to_string(errors.size()) +
           " differences in all");
    }
    for (size_t position : frame.bursts) {
      const Seen& seen = bursts_[position];
      bursts_checked_++;
      bytes_checked_ += seen.data.size();
      if (!seen.responded || seen.b_cycle >= frame.done_cycle) {
        std::snprintf(text, sizeof text,
                      "mask frame %" PRIu64 ": FRAME_DONE seen at cycle %" PRIu64
                      " before the response to the burst at 0x%" PRIx64,
                      frame.number, frame.done_cycle, seen.addr);
        fail(text);
        break;
      }
    }
    if (!frame.bursts.empty() && !frame.done_assumed) {
      uint64_t gap = frame.done_cycle - frame.last_b_cycle;
      done_gap_ = std::max(done_gap_, gap);
      if (max_done_gap_checked() && gap > max_done_gap) {
        std::snprintf(text, sizeof text,
                      "mask frame %" PRIu64 ": FRAME_DONE seen %" PRIu64
                      " cycles after the last mask response",
                      frame.number, gap);
        fail(text);
      }
    }
    check_image(frame, expected);
    if (frame.cut) return;
    frame.zones = zone_counts(frame.cfg, classes);
    frame.zones_ready = true;
    dump(frame, input);
  }

  bool max_done_gap_checked() const { return max_done_gap != 0; }

  // the last mask line written fixes the cut to one word of that line
  std::vector<uint64_t> cut_candidates(const Frame& frame) const {
    std::vector<uint64_t> candidates;
    int64_t last_line = -1;
    uint32_t last_word = 0;
    for (size_t position : frame.bursts) {
      const Seen& seen = bursts_[position];
      for (uint32_t beat = 0; beat < seen.beats; beat++) {
        bool row;
        uint32_t index, word;
        if (!locate(frame.geometry, seen.addr + 16ull * beat, row, index, word) || row) continue;
        if (static_cast<int64_t>(index) > last_line) {
          last_line = index;
          last_word = word;
        } else if (static_cast<int64_t>(index) == last_line) {
          last_word = std::max(last_word, word);
        }
      }
    }
    if (last_line < 0) {
      candidates.push_back(0);
      return candidates;
    }
    uint64_t first = static_cast<uint64_t>(last_line) * frame.geometry.width;
    for (uint64_t next = 64ull * last_word + 1; next <= 64ull * last_word + 64; next++) {
      if (next <= frame.geometry.width) candidates.push_back(first + next);
    }
    return candidates;
  }

  // memory words that this frame wrote last must hold its data
  void check_image(const Frame& frame, const std::vector<MaskBurst>& expected) {
    uint64_t differences = 0;
    for (const MaskBurst& burst : expected) {
      for (size_t byte = 0; byte < burst.data.size(); byte++) {
        uint64_t addr = (burst.addr + byte) & kMaskAddrMask;
        auto writer = last_writer_.find(addr & ~uint64_t(15));
        if (writer == last_writer_.end() || writer->second != static_cast<int64_t>(frame.number)) {
          continue;
        }
        if (memory_.read_byte(addr) != burst.data[byte] && differences++ == 0) {
          char text[120];
          std::snprintf(text, sizeof text,
                        "mask frame %" PRIu64 ": memory byte 0x%" PRIx64 " differs from the model",
                        frame.number, addr);
          fail(text);
        }
      }
    }
  }

  void check_zone_read(ZoneRead& read) {
    uint32_t index = read.frame_before;
    const std::vector<uint64_t>& complete = complete_[read.epoch];
    // every complete frame up to the one whose FRAME_DONE led to the read
    uint64_t least = 0;
    for (uint64_t number : complete) {
      if (number <= read.after) least++;
    }
    std::array<uint32_t, kZones> want{};
    if (index > 0) {
      if (index > complete.size()) return;
      auto found = frames_.find(complete[index - 1]);
      if (found == frames_.end() || !found->second.zones_ready) return;
      want = found->second.zones;
    }
    read.checked = true;
    for (uint32_t count : read.counts) zone_total_ += count;
    char text[160];
    if (index < least) {
      std::snprintf(text, sizeof text,
                    "ZONE_FRAME reads %u after FRAME_DONE of frame %" PRIu64
                    ", %" PRIu64 " complete frames by then",
                    index, read.after, least);
      fail(text);
    }
    for (int zone = 0; zone < kZones; zone++) {
      if (read.counts[zone] != want[zone] && zone_errors_++ < 5) {
        std::snprintf(text, sizeof text,
                      "ZONE_COUNT %d of complete frame %u reads %u, model %u", zone, index,
                      read.counts[zone], want[zone]);
        fail(text);
      }
    }
  }

  // morphology input and written mask of a complete frame, for SciPy
  void dump(const Frame& frame, const std::vector<uint8_t>& input) {
    if (dump_path.empty()) return;
    if (!dump_) dump_ = std::fopen(dump_path.c_str(), "wb");
    if (!dump_) {
      fail("cannot write " + dump_path);
      dump_path.clear();
      return;
    }
    uint32_t width = frame.geometry.width;
    uint32_t height = frame.geometry.height;
    std::vector<uint8_t> written(input.size(), 0xFF);
    for (size_t position : frame.bursts) {
      const Seen& seen = bursts_[position];
      for (uint32_t beat = 0; beat < seen.beats && 16 * beat < seen.data.size(); beat++) {
        bool row;
        uint32_t line, word;
        if (!locate(frame.geometry, seen.addr + 16ull * beat, row, line, word) || row) continue;
        for (uint32_t slot = 0; slot < kMaskWordPixels; slot++) {
          uint32_t x = word * kMaskWordPixels + slot;
          if (x >= width) break;
          uint8_t byte = seen.data[16 * beat + slot / 4];
          written[static_cast<size_t>(line) * width + x] = (byte >> (2 * (slot % 4))) & 3;
        }
      }
    }
    uint32_t header[5] = {0x4D424745u, static_cast<uint32_t>(frame.number), width, height,
                          frame.k};
    std::fwrite(header, 4, 5, dump_);
    std::fwrite(input.data(), 1, input.size(), dump_);
    std::fwrite(written.data(), 1, written.size(), dump_);
  }

  axi_mem::AxiMem& memory_;
  std::map<uint64_t, Frame> frames_;
  std::vector<Seen> bursts_;
  std::map<uint64_t, size_t> by_number_;
  std::map<uint64_t, int64_t> last_writer_;
  std::map<uint64_t, std::vector<uint64_t>> complete_;
  std::vector<uint32_t> zone_words_;
  std::vector<uint64_t> zone_after_;
  std::vector<ZoneRead> zone_reads_;
  uint64_t writer_ = 0;
  uint64_t epoch_ = 0;
  bool dirty_ = false;
  FILE* dump_ = nullptr;
  uint64_t strobe_errors_ = 0;
  uint64_t stray_ = 0;
  uint64_t dropped_ = 0;
  uint64_t assumed_ = 0;
  uint64_t retried_ = 0;
  uint64_t zone_errors_ = 0;
  uint64_t compared_complete_ = 0;
  uint64_t compared_cut_ = 0;
  uint64_t bursts_checked_ = 0;
  uint64_t bytes_checked_ = 0;
  uint64_t done_gap_ = 0;
  uint64_t zone_total_ = 0;
};

}  // namespace egb

#endif
