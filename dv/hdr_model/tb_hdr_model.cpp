#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "egb_hdr_arith.h"
#include "egb_hdr_model.h"

// The merge model on short hand-made streams. Which pixels pair, which short
// pixel has its long pixel, the clock of every output beat and the events are
// worked out from the specification for each case and written out below; the
// merged values come from the merge arithmetic.
namespace {

using egb::HdrBeat;
using egb::HdrConfig;
using egb::HdrModel;
using egb::HdrOut;
using egb::HdrPixel;
using egb::HdrSettings;

constexpr uint64_t kD = HdrModel::kDelay;

int failures = 0;

// long pixels sit below the reset knee, so a merged pixel with its long pixel
// shows the long values and one without shows the short ones
uint32_t long_data(int frame, int line, int x) {
  uint32_t luma = 100 + 20 * frame + 4 * line + x;
  uint32_t chroma = 300 + 40 * frame + 16 * line + 3 * x;
  return luma | (chroma << 10) | (0x5u << 20);
}

uint32_t short_data(int frame, int line, int x) {
  uint32_t luma = 5 + 2 * frame + line + x;
  uint32_t chroma = 700 - 8 * line - 5 * x - 30 * frame;
  return luma | (chroma << 10) | (0xAu << 20);
}

HdrPixel input(uint32_t short_beat, const uint32_t* long_beat) {
  HdrPixel pixel;
  pixel.short_y = short_beat & 0x3FF;
  pixel.short_c = (short_beat >> 10) & 0x3FF;
  if (long_beat) {
    pixel.long_y = *long_beat & 0x3FF;
    pixel.long_c = (*long_beat >> 10) & 0x3FF;
    pixel.has_long = true;
  }
  return pixel;
}

class Scenario {
 public:
  explicit Scenario(const char* name, int lines = 16, uint32_t max_width = 3840)
      : name_(name), model_(lines, max_width) {
    shadow_.enable = true;
  }

  HdrConfig& shadow() { return shadow_; }

  void long_beat(uint64_t cycle, uint32_t data, bool user, bool last) {
    add(long_, cycle, data, user, last);
  }
  void short_beat(uint64_t cycle, uint32_t data, bool user, bool last) {
    add(short_, cycle, data, user, last);
  }

  // a line of contiguous beats, or of the given clocks
  void long_line(int frame, int line, const std::vector<uint64_t>& cycles, bool start) {
    for (size_t x = 0; x < cycles.size(); x++) {
      long_beat(cycles[x], long_data(frame, line, static_cast<int>(x)), start && x == 0,
                x + 1 == cycles.size());
    }
  }
  void short_line(int frame, int line, const std::vector<uint64_t>& cycles, bool start) {
    for (size_t x = 0; x < cycles.size(); x++) {
      short_beat(cycles[x], short_data(frame, line, static_cast<int>(x)), start && x == 0,
                 x + 1 == cycles.size());
    }
  }

  // the shadow and CTRL.HOLD as seen by the clocks from the given one on
  void change(uint64_t cycle, std::function<void(HdrConfig&)> edit) {
    edits_[cycle].push_back(edit);
  }
  void hold(uint64_t cycle, bool value) { holds_[cycle] = value; }
  void reset(uint64_t cycle) { resets_.insert(cycle); }

  void expect_passed(uint64_t cycle, uint32_t data, bool user, bool last) {
    HdrOut beat;
    beat.cycle = cycle;
    beat.data = data;
    beat.user = user;
    beat.last = last;
    beat.merged = false;
    expected_.push_back(beat);
  }

  // a pair (two short beats) or a lone pixel, each with its long beat or null
  void expect_merged(uint64_t cycle, const HdrSettings& settings,
                     std::vector<std::pair<uint32_t, const uint32_t*>> pixels,
                     std::vector<std::pair<bool, bool>> marks) {
    HdrPixel inputs[2];
    uint32_t merged[2] = {};
    int count = static_cast<int>(pixels.size());
    for (int index = 0; index < count; index++) {
      inputs[index] = input(pixels[index].first, pixels[index].second);
    }
    egb::hdr_merge_pair(settings, inputs, count, merged);
    for (int index = 0; index < count; index++) {
      HdrOut beat;
      beat.cycle = cycle + index;
      beat.data = merged[index];
      beat.user = marks[index].first;
      beat.last = marks[index].second;
      beat.merged = true;
      expected_.push_back(beat);
    }
  }

  // merged frames shorter than D + 2 clocks; their outputs are not defined
  void expect_notes(size_t notes) {
    expected_notes_ = notes;
    compare_beats_ = false;
  }

  void expect_events(uint64_t start, uint64_t miss, uint64_t long_error, uint64_t unmerged,
                     uint64_t short_drop, uint64_t off_drop, uint64_t commits) {
    expected_events_ = {start, miss, long_error, unmerged, short_drop, off_drop};
    expected_commits_ = commits;
  }

  void run() {
    std::set<uint64_t> cycles;
    for (const auto& item : long_) cycles.insert(item.first);
    for (const auto& item : short_) cycles.insert(item.first);
    cycles.insert(resets_.begin(), resets_.end());
    HdrConfig shadow = shadow_;
    bool hold = false;
    auto edit = edits_.begin();
    auto held = holds_.begin();
    for (uint64_t cycle : cycles) {
      for (; edit != edits_.end() && edit->first <= cycle; ++edit) {
        for (auto& change : edit->second) change(shadow);
      }
      for (; held != holds_.end() && held->first <= cycle; ++held) hold = held->second;
      if (resets_.count(cycle)) model_.reset(cycle);
      auto found_long = long_.find(cycle);
      auto found_short = short_.find(cycle);
      const HdrBeat* long_in = found_long == long_.end() ? nullptr : &found_long->second;
      const HdrBeat* short_in = found_short == short_.end() ? nullptr : &found_short->second;
      if (long_in || short_in) model_.clock(cycle, long_in, short_in, shadow, hold);
    }
  }

  void check() {
    int before = failures;
    size_t count = compare_beats_ ? std::max(expected_.size(), model_.out.size()) : 0;
    for (size_t index = 0; index < count; index++) {
      if (index >= model_.out.size()) {
        fail("missing beat " + describe(expected_[index]));
        continue;
      }
      if (index >= expected_.size()) {
        fail("extra beat " + describe(model_.out[index]));
        continue;
      }
      const HdrOut& seen = model_.out[index];
      const HdrOut& want = expected_[index];
      if (seen.cycle != want.cycle || seen.data != want.data || seen.user != want.user ||
          seen.last != want.last || seen.merged != want.merged) {
        fail("beat " + std::to_string(index) + ": " + describe(seen) + ", expected " +
             describe(want));
      }
    }
    static const char* const names[egb::kHdrEvents] = {"HDR_START",    "HDR_MISS",
                                                      "HDR_LONG_ERROR", "HDR_UNMERGED",
                                                      "HDR_SHORT_DROP", "HDR_OFF_DROP"};
    for (int event = 0; event < egb::kHdrEvents; event++) {
      if (model_.events[event] != expected_events_[event]) {
        fail(std::string(names[event]) + " " + std::to_string(model_.events[event]) +
             ", expected " + std::to_string(expected_events_[event]));
      }
    }
    if (model_.commits_taken != expected_commits_) {
      fail("HDR_FRAME_COUNT " + std::to_string(model_.commits_taken) + ", expected " +
           std::to_string(expected_commits_));
    }
    if (model_.pending() != 0) fail(std::to_string(model_.pending()) + " pixels still waiting");
    if (model_.notes.size() != expected_notes_) {
      for (const std::string& text : model_.notes) fail("note: " + text);
      fail(std::to_string(model_.notes.size()) + " notes, expected " +
           std::to_string(expected_notes_));
    }
    std::printf("%s %s: %zu beats\n", failures == before ? "PASS" : "FAIL", name_,
                model_.out.size());
  }

  HdrModel& model() { return model_; }

 private:
  static void add(std::map<uint64_t, HdrBeat>& stream, uint64_t cycle, uint32_t data, bool user,
                  bool last) {
    HdrBeat beat;
    beat.data = data;
    beat.user = user;
    beat.last = last;
    stream[cycle] = beat;
  }

  static std::string describe(const HdrOut& beat) {
    char text[96];
    std::snprintf(text, sizeof text, "clock %llu data 0x%06X user %d last %d merged %d",
                  static_cast<unsigned long long>(beat.cycle), beat.data, beat.user, beat.last,
                  beat.merged);
    return text;
  }

  void fail(const std::string& text) {
    failures++;
    std::printf("  FAIL %s: %s\n", name_, text.c_str());
  }

  const char* name_;
  HdrModel model_;
  HdrConfig shadow_;
  std::map<uint64_t, HdrBeat> long_;
  std::map<uint64_t, HdrBeat> short_;
  std::map<uint64_t, std::vector<std::function<void(HdrConfig&)>>> edits_;
  std::map<uint64_t, bool> holds_;
  std::set<uint64_t> resets_;
  std::vector<HdrOut> expected_;
  std::vector<uint64_t> expected_events_ = std::vector<uint64_t>(egb::kHdrEvents, 0);
  uint64_t expected_commits_ = 0;
  size_t expected_notes_ = 0;
  bool compare_beats_ = true;
};

using Marks = std::vector<std::pair<bool, bool>>;
const Marks kFirstPair = {{true, false}, {false, false}};
const Marks kPair = {{false, false}, {false, false}};
const Marks kLastPair = {{false, false}, {false, true}};
const Marks kLoneLast = {{false, true}};
const Marks kLone = {{false, false}};

// stagger of one line at four pixels, with a gap inside one merged pair: short
// line y starts a line after long line y ended, so every pixel has its long one
void stagger_one_line() {
  Scenario run("stagger of one line, width 4");
  HdrSettings reset;
  uint32_t longs[3][4];
  for (int line = 0; line < 3; line++) {
    uint64_t start = 10 + 8 * line;
    run.long_line(0, line, {start, start + 1, start + 2, start + 3}, line == 0);
    for (int x = 0; x < 4; x++) longs[line][x] = long_data(0, line, x);
  }
  run.short_line(0, 0, {18, 19, 20, 21}, true);
  run.short_line(0, 1, {26, 27, 28, 29}, false);
  // gap of three clocks inside the first pair of line 2
  run.short_line(0, 2, {34, 38, 39, 40}, false);

  // pairs leave at the second beat's clock plus D, and one clock later
  run.expect_merged(19 + kD, reset,
                    {{short_data(0, 0, 0), &longs[0][0]}, {short_data(0, 0, 1), &longs[0][1]}},
                    kFirstPair);
  run.expect_merged(21 + kD, reset,
                    {{short_data(0, 0, 2), &longs[0][2]}, {short_data(0, 0, 3), &longs[0][3]}},
                    kLastPair);
  run.expect_merged(27 + kD, reset,
                    {{short_data(0, 1, 0), &longs[1][0]}, {short_data(0, 1, 1), &longs[1][1]}},
                    kPair);
  run.expect_merged(29 + kD, reset,
                    {{short_data(0, 1, 2), &longs[1][2]}, {short_data(0, 1, 3), &longs[1][3]}},
                    kLastPair);
  run.expect_merged(38 + kD, reset,
                    {{short_data(0, 2, 0), &longs[2][0]}, {short_data(0, 2, 1), &longs[2][1]}},
                    kPair);
  run.expect_merged(40 + kD, reset,
                    {{short_data(0, 2, 2), &longs[2][2]}, {short_data(0, 2, 3), &longs[2][3]}},
                    kLastPair);
  run.expect_events(1, 0, 0, 0, 0, 0, 1);
  run.run();
  run.check();
}

// width 3: the third pixel of a line is lone with tlast; the second short
// frame cuts the first inside a line, and the cut pixel keeps the settings of
// its own frame though it leaves after the next frame started
void lone_pixels() {
  Scenario run("lone pixels at an odd line end and at a cut");
  HdrSettings first;
  HdrSettings second;
  second.knee = 0;
  run.change(30, [](HdrConfig& cfg) { cfg.settings.knee = 0; });

  run.long_line(0, 0, {10, 11, 12}, true);
  run.long_line(0, 1, {20, 21, 22}, false);
  run.long_line(1, 0, {40, 41, 42}, true);
  run.long_line(1, 1, {50, 51, 52}, false);
  run.short_line(0, 0, {15, 16, 17}, true);
  run.short_beat(25, short_data(0, 1, 0), false, false);
  run.short_line(1, 0, {45, 46, 47}, true);
  run.short_line(1, 1, {55, 56, 57}, false);

  uint32_t l00 = long_data(0, 0, 0), l01 = long_data(0, 0, 1), l02 = long_data(0, 0, 2);
  uint32_t l10 = long_data(0, 1, 0);
  uint32_t m00 = long_data(1, 0, 0), m01 = long_data(1, 0, 1), m02 = long_data(1, 0, 2);
  uint32_t m10 = long_data(1, 1, 0), m11 = long_data(1, 1, 1), m12 = long_data(1, 1, 2);
  run.expect_merged(16 + kD, first,
                    {{short_data(0, 0, 0), &l00}, {short_data(0, 0, 1), &l01}}, kFirstPair);
  run.expect_merged(17 + kD + 1, first, {{short_data(0, 0, 2), &l02}}, kLoneLast);
  run.expect_merged(45 + kD, first, {{short_data(0, 1, 0), &l10}}, kLone);
  run.expect_merged(46 + kD, second,
                    {{short_data(1, 0, 0), &m00}, {short_data(1, 0, 1), &m01}}, kFirstPair);
  run.expect_merged(47 + kD + 1, second, {{short_data(1, 0, 2), &m02}}, kLoneLast);
  run.expect_merged(56 + kD, second,
                    {{short_data(1, 1, 0), &m10}, {short_data(1, 1, 1), &m11}}, kPair);
  run.expect_merged(57 + kD + 1, second, {{short_data(1, 1, 2), &m12}}, kLoneLast);
  run.expect_events(2, 0, 0, 0, 0, 0, 2);
  run.run();
  run.check();
}

// HDR off: long beats before the first start of frame and a passed-through
// frame with gaps inside and between pairs leave as they came, and a waiting
// pixel leaves D clocks after the start of frame that cuts it; short beats
// before the first short start of frame are dropped without a count
void passed_gaps() {
  Scenario run("passed-through beats with gaps");
  run.shadow().enable = false;
  run.long_beat(2, 0x7A0011, false, false);
  run.long_beat(3, 0x7A0022, false, false);
  run.long_beat(4, 0x7A0033, false, true);
  run.short_beat(5, 0x123456, false, false);
  run.short_beat(6, 0x123457, false, true);
  run.long_beat(10, long_data(0, 0, 0), true, false);
  run.long_beat(14, long_data(0, 0, 1), false, false);
  run.long_beat(15, long_data(0, 0, 2), false, true);
  run.long_beat(20, long_data(0, 1, 0), false, false);
  run.long_beat(21, long_data(0, 1, 1), false, false);
  run.long_beat(30, long_data(0, 1, 2), false, true);
  run.long_beat(32, long_data(0, 2, 0), false, false);
  run.long_beat(40, long_data(1, 0, 0), true, false);
  run.long_beat(41, long_data(1, 0, 1), false, true);
  run.short_beat(12, short_data(0, 0, 0), true, false);
  run.short_beat(13, short_data(0, 0, 1), false, true);

  run.expect_passed(3 + kD, 0x7A0011, false, false);
  run.expect_passed(3 + kD + 1, 0x7A0022, false, false);
  run.expect_passed(4 + kD + 1, 0x7A0033, false, true);
  run.expect_passed(14 + kD, long_data(0, 0, 0), true, false);
  run.expect_passed(14 + kD + 1, long_data(0, 0, 1), false, false);
  run.expect_passed(15 + kD + 1, long_data(0, 0, 2), false, true);
  run.expect_passed(21 + kD, long_data(0, 1, 0), false, false);
  run.expect_passed(21 + kD + 1, long_data(0, 1, 1), false, false);
  run.expect_passed(30 + kD + 1, long_data(0, 1, 2), false, true);
  run.expect_passed(40 + kD, long_data(0, 2, 0), false, false);
  run.expect_passed(41 + kD, long_data(1, 0, 0), true, false);
  run.expect_passed(41 + kD + 1, long_data(1, 0, 1), false, true);
  run.expect_events(2, 0, 0, 0, 1, 0, 2);
  run.run();
  run.check();
}

// four slots, width 2: the short frame stops after two of six lines, so the
// next frame's claims find four unmatched lines; its first short line starts
// in the clock its long line ends, so it has no long pixels (HDR_MISS), and
// that long line is reported when a third frame claims its slot
void missing_short_lines() {
  Scenario run("missing short lines with four slots", 4);
  HdrSettings reset;
  for (int line = 0; line < 6; line++) {
    run.long_line(0, line, {10u + 4 * line, 11u + 4 * line}, line == 0);
  }
  run.short_line(0, 0, {16, 17}, true);
  run.short_line(0, 1, {20, 21}, false);
  for (int line = 0; line < 4; line++) {
    run.long_line(1, line, {50u + 4 * line, 51u + 4 * line}, line == 0);
  }
  run.short_line(1, 0, {51, 52}, true);
  run.short_line(1, 1, {56, 57}, false);
  run.short_line(1, 2, {60, 61}, false);
  run.short_line(1, 3, {64, 65}, false);
  run.long_line(2, 0, {80, 81}, true);

  uint32_t l[2][2] = {{long_data(0, 0, 0), long_data(0, 0, 1)},
                      {long_data(0, 1, 0), long_data(0, 1, 1)}};
  uint32_t m[4][2];
  for (int line = 0; line < 4; line++) {
    for (int x = 0; x < 2; x++) m[line][x] = long_data(1, line, x);
  }
  run.expect_merged(17 + kD, reset,
                    {{short_data(0, 0, 0), &l[0][0]}, {short_data(0, 0, 1), &l[0][1]}},
                    {{true, false}, {false, true}});
  run.expect_merged(21 + kD, reset,
                    {{short_data(0, 1, 0), &l[1][0]}, {short_data(0, 1, 1), &l[1][1]}}, kLastPair);
  run.expect_merged(52 + kD, reset,
                    {{short_data(1, 0, 0), nullptr}, {short_data(1, 0, 1), nullptr}},
                    {{true, false}, {false, true}});
  run.expect_merged(57 + kD, reset,
                    {{short_data(1, 1, 0), &m[1][0]}, {short_data(1, 1, 1), &m[1][1]}}, kLastPair);
  run.expect_merged(61 + kD, reset,
                    {{short_data(1, 2, 0), &m[2][0]}, {short_data(1, 2, 1), &m[2][1]}}, kLastPair);
  run.expect_merged(65 + kD, reset,
                    {{short_data(1, 3, 0), &m[3][0]}, {short_data(1, 3, 1), &m[3][1]}}, kLastPair);
  // claims 6 to 9 find long lines 2 to 5 of frame 0, claim 10 line 0 of frame 1
  run.expect_events(3, 1, 0, 5, 0, 0, 3);
  run.run();
  run.check();
}

// HDR turned off: the first long frame with enable clear is dropped whole, its
// short frame is dropped, and the next pair of frames is passed through and
// dropped
void hdr_off() {
  Scenario run("HDR turned off");
  HdrSettings reset;
  run.change(20, [](HdrConfig& cfg) { cfg.enable = false; });
  run.long_line(0, 0, {10, 11}, true);
  run.long_line(0, 1, {14, 15}, false);
  run.short_line(0, 0, {13, 14}, true);
  run.short_line(0, 1, {17, 18}, false);
  run.long_line(1, 0, {40, 41}, true);
  run.long_line(1, 1, {44, 45}, false);
  run.short_line(1, 0, {43, 44}, true);
  run.short_line(1, 1, {47, 48}, false);
  run.long_line(2, 0, {70, 71}, true);
  run.long_line(2, 1, {74, 75}, false);
  run.short_line(2, 0, {73, 74}, true);
  run.short_line(2, 1, {77, 78}, false);

  uint32_t l[2][2] = {{long_data(0, 0, 0), long_data(0, 0, 1)},
                      {long_data(0, 1, 0), long_data(0, 1, 1)}};
  run.expect_merged(14 + kD, reset,
                    {{short_data(0, 0, 0), &l[0][0]}, {short_data(0, 0, 1), &l[0][1]}},
                    {{true, false}, {false, true}});
  run.expect_merged(18 + kD, reset,
                    {{short_data(0, 1, 0), &l[1][0]}, {short_data(0, 1, 1), &l[1][1]}}, kLastPair);
  run.expect_passed(71 + kD, long_data(2, 0, 0), true, false);
  run.expect_passed(71 + kD + 1, long_data(2, 0, 1), false, true);
  run.expect_passed(75 + kD, long_data(2, 1, 0), false, false);
  run.expect_passed(75 + kD + 1, long_data(2, 1, 1), false, true);
  run.expect_events(3, 0, 0, 0, 2, 1, 3);
  run.run();
  run.check();
}

// HDR turned on while a short frame paired with a passed-through long frame
// runs: its tail, which arrives after the next long frame started stored, is
// still dropped, and the next short frame is merged
void hdr_on_mid_frame() {
  Scenario run("HDR turned on mid short frame");
  HdrSettings reset;
  run.shadow().enable = false;
  run.change(16, [](HdrConfig& cfg) { cfg.enable = true; });
  run.long_line(0, 0, {10, 11}, true);
  run.long_line(0, 1, {14, 15}, false);
  run.short_line(0, 0, {13, 14}, true);
  run.short_line(0, 1, {17, 18}, false);
  run.short_line(0, 2, {41, 42}, false);
  run.long_line(1, 0, {40, 41}, true);
  run.long_line(1, 1, {44, 45}, false);
  run.short_line(1, 0, {43, 44}, true);
  run.short_line(1, 1, {47, 48}, false);

  uint32_t m[2][2] = {{long_data(1, 0, 0), long_data(1, 0, 1)},
                      {long_data(1, 1, 0), long_data(1, 1, 1)}};
  run.expect_passed(11 + kD, long_data(0, 0, 0), true, false);
  run.expect_passed(11 + kD + 1, long_data(0, 0, 1), false, true);
  run.expect_passed(15 + kD, long_data(0, 1, 0), false, false);
  run.expect_passed(15 + kD + 1, long_data(0, 1, 1), false, true);
  run.expect_merged(44 + kD, reset,
                    {{short_data(1, 0, 0), &m[0][0]}, {short_data(1, 0, 1), &m[0][1]}},
                    {{true, false}, {false, true}});
  run.expect_merged(48 + kD, reset,
                    {{short_data(1, 1, 0), &m[1][0]}, {short_data(1, 1, 1), &m[1][1]}}, kLastPair);
  run.expect_events(2, 0, 0, 0, 1, 0, 2);
  run.run();
  run.check();
}

// long line length errors: an early tlast on line 2 of the first frame, and a
// line 1 one beat too long in the second; the short lines from the error line
// on are merged short alone, each with HDR_MISS
void long_line_errors() {
  Scenario run("long line length errors");
  HdrSettings reset;
  run.long_line(0, 0, {10, 11, 12, 13}, true);
  run.long_line(0, 1, {20, 21, 22, 23}, false);
  run.long_line(0, 2, {30, 31, 32}, false);
  run.long_line(0, 3, {40, 41, 42, 43}, false);
  run.long_line(1, 0, {55, 56, 57, 58}, true);
  run.long_line(1, 1, {65, 66, 67, 68, 69}, false);
  for (int line = 0; line < 4; line++) {
    uint64_t start = 15 + 10 * line;
    run.short_line(0, line, {start, start + 1, start + 2, start + 3}, line == 0);
  }
  run.short_line(1, 0, {60, 61, 62, 63}, true);
  run.short_line(1, 1, {70, 71, 72, 73}, false);

  uint32_t l[2][4];
  uint32_t m[4];
  for (int x = 0; x < 4; x++) {
    l[0][x] = long_data(0, 0, x);
    l[1][x] = long_data(0, 1, x);
    m[x] = long_data(1, 0, x);
  }
  for (int line = 0; line < 4; line++) {
    uint64_t start = 15 + 10 * line;
    const uint32_t* a = line < 2 ? &l[line][0] : nullptr;
    const uint32_t* b = line < 2 ? &l[line][1] : nullptr;
    const uint32_t* c = line < 2 ? &l[line][2] : nullptr;
    const uint32_t* d = line < 2 ? &l[line][3] : nullptr;
    run.expect_merged(start + 1 + kD, reset,
                      {{short_data(0, line, 0), a}, {short_data(0, line, 1), b}},
                      line == 0 ? kFirstPair : kPair);
    run.expect_merged(start + 3 + kD, reset,
                      {{short_data(0, line, 2), c}, {short_data(0, line, 3), d}}, kLastPair);
  }
  run.expect_merged(61 + kD, reset,
                    {{short_data(1, 0, 0), &m[0]}, {short_data(1, 0, 1), &m[1]}}, kFirstPair);
  run.expect_merged(63 + kD, reset,
                    {{short_data(1, 0, 2), &m[2]}, {short_data(1, 0, 3), &m[3]}}, kLastPair);
  run.expect_merged(71 + kD, reset,
                    {{short_data(1, 1, 0), nullptr}, {short_data(1, 1, 1), nullptr}}, kPair);
  run.expect_merged(73 + kD, reset,
                    {{short_data(1, 1, 2), nullptr}, {short_data(1, 1, 3), nullptr}}, kLastPair);
  run.expect_events(2, 3, 2, 0, 0, 0, 2);
  run.run();
  run.check();
}

// with a MAX_WIDTH of 4 the first line's fifth beat (beat number 4) arrives
// without an earlier tlast: nothing of the frame is matched
void first_line_too_long() {
  Scenario run("first long line reaching MAX_WIDTH", 16, 4);
  HdrSettings reset;
  run.long_line(0, 0, {10, 11, 12, 13, 14}, true);
  run.long_line(0, 1, {20, 21}, false);
  run.short_line(0, 0, {18, 19}, true);
  run.short_line(0, 1, {28, 29}, false);
  run.expect_merged(19 + kD, reset,
                    {{short_data(0, 0, 0), nullptr}, {short_data(0, 0, 1), nullptr}},
                    {{true, false}, {false, true}});
  run.expect_merged(29 + kD, reset,
                    {{short_data(0, 1, 0), nullptr}, {short_data(0, 1, 1), nullptr}}, kLastPair);
  run.expect_events(1, 2, 1, 0, 0, 0, 1);
  run.run();
  run.check();
}

// MAX_WIDTH of 4: a first line of exactly four beats with tlast is stored, and
// one of four beats without tlast, cut by the next long start of frame, is no
// length error but leaves its slot not ended, so its short line misses
void first_line_at_max_width() {
  Scenario run("first long line of exactly MAX_WIDTH", 16, 4);
  HdrSettings reset;
  run.long_line(0, 0, {10, 11, 12, 13}, true);
  run.long_line(0, 1, {20, 21, 22, 23}, false);
  run.short_line(0, 0, {16, 17, 18, 19}, true);
  run.short_line(0, 1, {26, 27, 28, 29}, false);
  for (uint64_t x = 0; x < 4; x++) run.long_beat(60 + x, long_data(1, 0, x), x == 0, false);
  run.short_line(1, 0, {66, 67, 68, 69}, true);
  run.long_line(2, 0, {110, 111, 112, 113}, true);
  run.short_line(2, 0, {116, 117, 118, 119}, true);

  uint32_t l[2][4];
  uint32_t n[4];
  for (int x = 0; x < 4; x++) {
    l[0][x] = long_data(0, 0, x);
    l[1][x] = long_data(0, 1, x);
    n[x] = long_data(2, 0, x);
  }
  run.expect_merged(17 + kD, reset,
                    {{short_data(0, 0, 0), &l[0][0]}, {short_data(0, 0, 1), &l[0][1]}}, kFirstPair);
  run.expect_merged(19 + kD, reset,
                    {{short_data(0, 0, 2), &l[0][2]}, {short_data(0, 0, 3), &l[0][3]}}, kLastPair);
  run.expect_merged(27 + kD, reset,
                    {{short_data(0, 1, 0), &l[1][0]}, {short_data(0, 1, 1), &l[1][1]}}, kPair);
  run.expect_merged(29 + kD, reset,
                    {{short_data(0, 1, 2), &l[1][2]}, {short_data(0, 1, 3), &l[1][3]}}, kLastPair);
  run.expect_merged(67 + kD, reset,
                    {{short_data(1, 0, 0), nullptr}, {short_data(1, 0, 1), nullptr}}, kFirstPair);
  run.expect_merged(69 + kD, reset,
                    {{short_data(1, 0, 2), nullptr}, {short_data(1, 0, 3), nullptr}}, kLastPair);
  run.expect_merged(117 + kD, reset,
                    {{short_data(2, 0, 0), &n[0]}, {short_data(2, 0, 1), &n[1]}}, kFirstPair);
  run.expect_merged(119 + kD, reset,
                    {{short_data(2, 0, 2), &n[2]}, {short_data(2, 0, 3), &n[3]}}, kLastPair);
  run.expect_events(3, 1, 0, 0, 0, 0, 3);
  run.run();
  run.check();
}

// Two slots, width 4. Line 1 of the first long frame ends early and line 1 of
// the second runs one beat long; both error lines keep their slots, ended by
// their tlast before their short lines start, so only the error line rule
// leaves those short lines without long pixels. The second frame's claim of
// slot 1 finds the first frame's error line unmatched (HDR_UNMERGED).
void error_line_slot_ended() {
  Scenario run("ended slots of length error lines, two slots", 2);
  HdrSettings reset;
  run.long_line(0, 0, {10, 11, 12, 13}, true);
  run.long_line(0, 1, {20, 21}, false);
  run.long_line(0, 2, {30, 31, 32, 33}, false);
  run.long_line(1, 0, {50, 51, 52, 53}, true);
  run.long_line(1, 1, {60, 61, 62, 63, 64}, false);
  run.short_line(0, 0, {15, 16, 17, 18}, true);
  run.short_line(0, 1, {25, 26, 27, 28}, false);
  run.short_line(0, 2, {35, 36, 37, 38}, false);
  run.short_line(1, 0, {55, 56, 57, 58}, true);
  run.short_line(1, 1, {66, 67, 68, 69}, false);

  uint32_t l[4];
  uint32_t m[4];
  for (int x = 0; x < 4; x++) {
    l[x] = long_data(0, 0, x);
    m[x] = long_data(1, 0, x);
  }
  run.expect_merged(16 + kD, reset,
                    {{short_data(0, 0, 0), &l[0]}, {short_data(0, 0, 1), &l[1]}}, kFirstPair);
  run.expect_merged(18 + kD, reset,
                    {{short_data(0, 0, 2), &l[2]}, {short_data(0, 0, 3), &l[3]}}, kLastPair);
  for (int line = 1; line < 3; line++) {
    uint64_t start = 15 + 10 * line;
    run.expect_merged(start + 1 + kD, reset,
                      {{short_data(0, line, 0), nullptr}, {short_data(0, line, 1), nullptr}},
                      kPair);
    run.expect_merged(start + 3 + kD, reset,
                      {{short_data(0, line, 2), nullptr}, {short_data(0, line, 3), nullptr}},
                      kLastPair);
  }
  run.expect_merged(56 + kD, reset,
                    {{short_data(1, 0, 0), &m[0]}, {short_data(1, 0, 1), &m[1]}}, kFirstPair);
  run.expect_merged(58 + kD, reset,
                    {{short_data(1, 0, 2), &m[2]}, {short_data(1, 0, 3), &m[3]}}, kLastPair);
  run.expect_merged(67 + kD, reset,
                    {{short_data(1, 1, 0), nullptr}, {short_data(1, 1, 1), nullptr}}, kPair);
  run.expect_merged(69 + kD, reset,
                    {{short_data(1, 1, 2), nullptr}, {short_data(1, 1, 3), nullptr}}, kLastPair);
  run.expect_events(2, 3, 2, 1, 0, 0, 2);
  run.run();
  run.check();
}

// A stored frame of 16 lines fills the ring, HDR stays off for 127 long frames
// (the first dropped, the rest passed through), and the next stored frame is
// the 128th long frame after it. That frame stores lines 0 and 1, its line 2 is
// cut by the next long start of frame, and the next frame's line 0 takes slot
// 3. Short lines 4 and 5 then find lines 4 and 5 of the first stored frame in
// their slots, whose number differs because only stored frames are counted:
// they miss, as do lines 2 and 3. No short frame comes while HDR is off, so the
// first passed-through frame ends the open merged short frame (HDR_SHORT_DROP).
void stored_frames_apart() {
  Scenario run("stored frames 128 long frames apart");
  HdrSettings reset;
  uint32_t first[16][2];
  for (int line = 0; line < 16; line++) {
    uint64_t start = 10 + 4 * line;
    run.long_line(0, line, {start, start + 1}, line == 0);
    run.short_line(0, line, {start + 3, start + 4}, line == 0);
    for (int x = 0; x < 2; x++) first[line][x] = long_data(0, line, x);
  }
  for (int line = 0; line < 16; line++) {
    uint64_t second = 14 + 4 * line;
    run.expect_merged(second + kD, reset,
                      {{short_data(0, line, 0), &first[line][0]},
                       {short_data(0, line, 1), &first[line][1]}},
                      {{line == 0, false}, {false, true}});
  }

  run.change(80, [](HdrConfig& cfg) { cfg.enable = false; });
  for (uint32_t frame = 1; frame < 128; frame++) {
    uint64_t start = 100 + 10 * (frame - 1);
    uint32_t data = 0x300000 | (frame << 4);
    run.long_beat(start, data, true, false);
    run.long_beat(start + 1, data | 1, false, true);
    if (frame > 1) {
      run.expect_passed(start + 1 + kD, data, true, false);
      run.expect_passed(start + 2 + kD, data | 1, false, true);
    }
  }

  run.change(1380, [](HdrConfig& cfg) { cfg.enable = true; });
  run.long_line(1, 0, {1400, 1401}, true);
  run.long_line(1, 1, {1404, 1405}, false);
  run.long_beat(1408, long_data(1, 2, 0), false, false);
  run.long_line(2, 0, {1412, 1413}, true);
  uint32_t again[2][2] = {{long_data(1, 0, 0), long_data(1, 0, 1)},
                          {long_data(1, 1, 0), long_data(1, 1, 1)}};
  for (int line = 0; line < 6; line++) {
    uint64_t start = 1403 + 4 * line;
    run.short_line(1, line, {start, start + 1}, line == 0);
    const uint32_t* a = line < 2 ? &again[line][0] : nullptr;
    const uint32_t* b = line < 2 ? &again[line][1] : nullptr;
    run.expect_merged(start + 1 + kD, reset,
                      {{short_data(1, line, 0), a}, {short_data(1, line, 1), b}},
                      {{line == 0, false}, {false, true}});
  }
  run.expect_events(130, 4, 0, 0, 1, 1, 130);
  run.run();
  run.check();
}

// CTRL.HOLD at long starts of frame: the first commit is held, so the long
// frame is passed through with HDR still off; the third is held after the
// knee changed, so its short frame merges with the settings of the second
void hold_at_long_start() {
  Scenario run("hold at the long start of frame");
  HdrSettings reset;
  run.hold(0, true);
  run.hold(20, false);
  run.change(60, [](HdrConfig& cfg) { cfg.settings.knee = 0; });
  run.hold(65, true);
  run.long_line(0, 0, {10, 11}, true);
  run.short_line(0, 0, {13, 14}, true);
  run.long_line(1, 0, {40, 41}, true);
  run.short_line(1, 0, {43, 44}, true);
  run.long_line(2, 0, {70, 71}, true);
  run.short_line(2, 0, {73, 74}, true);

  uint32_t m[2] = {long_data(1, 0, 0), long_data(1, 0, 1)};
  uint32_t n[2] = {long_data(2, 0, 0), long_data(2, 0, 1)};
  run.expect_passed(11 + kD, long_data(0, 0, 0), true, false);
  run.expect_passed(11 + kD + 1, long_data(0, 0, 1), false, true);
  run.expect_merged(44 + kD, reset,
                    {{short_data(1, 0, 0), &m[0]}, {short_data(1, 0, 1), &m[1]}},
                    {{true, false}, {false, true}});
  run.expect_merged(74 + kD, reset,
                    {{short_data(2, 0, 0), &n[0]}, {short_data(2, 0, 1), &n[1]}},
                    {{true, false}, {false, true}});
  run.expect_events(3, 0, 0, 0, 1, 0, 1);
  run.run();
  run.check();
}

// a passed-through long frame starting while a merged short frame is open
// ends it: the waiting pixel leaves D clocks after that long start of frame,
// the short beat of that clock and the rest are dropped
void passed_frame_ends_merged() {
  Scenario run("passed-through long frame ends an open merged frame");
  HdrSettings reset;
  run.change(25, [](HdrConfig& cfg) { cfg.enable = false; });
  run.long_line(0, 0, {10, 11, 12, 13}, true);
  run.long_line(0, 1, {20, 21, 22, 23}, false);
  run.long_line(1, 0, {30, 31, 32, 33}, true);
  run.long_line(2, 0, {40, 41, 42, 43}, true);
  run.short_line(0, 0, {15, 16, 17, 18}, true);
  run.short_line(0, 1, {25, 26, 27, 40}, false);
  run.short_beat(41, short_data(0, 2, 0), false, false);
  run.short_beat(42, short_data(0, 2, 1), false, true);
  run.short_line(1, 0, {45, 46}, true);

  uint32_t l[2][4];
  for (int x = 0; x < 4; x++) {
    l[0][x] = long_data(0, 0, x);
    l[1][x] = long_data(0, 1, x);
  }
  run.expect_merged(16 + kD, reset,
                    {{short_data(0, 0, 0), &l[0][0]}, {short_data(0, 0, 1), &l[0][1]}}, kFirstPair);
  run.expect_merged(18 + kD, reset,
                    {{short_data(0, 0, 2), &l[0][2]}, {short_data(0, 0, 3), &l[0][3]}}, kLastPair);
  run.expect_merged(26 + kD, reset,
                    {{short_data(0, 1, 0), &l[1][0]}, {short_data(0, 1, 1), &l[1][1]}}, kPair);
  run.expect_merged(40 + kD, reset, {{short_data(0, 1, 2), &l[1][2]}}, kLone);
  run.expect_passed(41 + kD, long_data(2, 0, 0), true, false);
  run.expect_passed(41 + kD + 1, long_data(2, 0, 1), false, false);
  run.expect_passed(43 + kD, long_data(2, 0, 2), false, false);
  run.expect_passed(43 + kD + 1, long_data(2, 0, 3), false, true);
  run.expect_events(3, 0, 0, 0, 2, 1, 3);
  run.run();
  run.check();
}

// two slots, width 4: long lines 2 and 3 claim the slots of lines 0 and 1
// while those short lines arrive. A short pixel after the claim has no long
// pixel, though the new line has written that position, and a short line
// whose first beat comes in the clock of the claim is not matched, so that
// claim finds long line 1 unmatched (HDR_UNMERGED).
void claim_during_short_line() {
  Scenario run("claims while short lines arrive, two slots", 2);
  HdrSettings reset;
  for (int line = 0; line < 4; line++) {
    uint64_t start = 10 + 4 * line;
    run.long_line(0, line, {start, start + 1, start + 2, start + 3}, line == 0);
  }
  run.short_line(0, 0, {15, 19, 20, 21}, true);
  run.short_line(0, 1, {22, 23, 24, 25}, false);
  run.short_line(0, 2, {26, 27, 28, 29}, false);
  run.short_line(0, 3, {30, 31, 32, 33}, false);

  uint32_t l[4][4];
  for (int line = 0; line < 4; line++) {
    for (int x = 0; x < 4; x++) l[line][x] = long_data(0, line, x);
  }
  run.expect_merged(19 + kD, reset,
                    {{short_data(0, 0, 0), &l[0][0]}, {short_data(0, 0, 1), nullptr}}, kFirstPair);
  run.expect_merged(21 + kD, reset,
                    {{short_data(0, 0, 2), nullptr}, {short_data(0, 0, 3), nullptr}}, kLastPair);
  run.expect_merged(23 + kD, reset,
                    {{short_data(0, 1, 0), nullptr}, {short_data(0, 1, 1), nullptr}}, kPair);
  run.expect_merged(25 + kD, reset,
                    {{short_data(0, 1, 2), nullptr}, {short_data(0, 1, 3), nullptr}}, kLastPair);
  for (int line = 2; line < 4; line++) {
    uint64_t start = 26 + 4 * (line - 2);
    run.expect_merged(start + 1 + kD, reset,
                      {{short_data(0, line, 0), &l[line][0]},
                       {short_data(0, line, 1), &l[line][1]}},
                      kPair);
    run.expect_merged(start + 3 + kD, reset,
                      {{short_data(0, line, 2), &l[line][2]},
                       {short_data(0, line, 3), &l[line][3]}},
                      kLastPair);
  }
  run.expect_events(1, 2, 0, 1, 0, 0, 1);
  run.run();
  run.check();
}

// a slot is matched by the frame and line it holds: line 1 of the second
// short frame finds line 1 of the first long frame in its slot and is not
// matched, and a third short frame merges the second long frame's line again
void tags_and_repeats() {
  Scenario run("slot tags and a long frame merged twice");
  HdrSettings reset;
  run.long_line(0, 0, {10, 11}, true);
  run.long_line(0, 1, {14, 15}, false);
  run.short_line(0, 0, {13, 14}, true);
  run.short_line(0, 1, {17, 18}, false);
  run.long_line(1, 0, {40, 41}, true);
  run.short_line(1, 0, {43, 44}, true);
  run.short_line(1, 1, {47, 48}, false);
  run.short_line(2, 0, {73, 74}, true);

  uint32_t l[2][2] = {{long_data(0, 0, 0), long_data(0, 0, 1)},
                      {long_data(0, 1, 0), long_data(0, 1, 1)}};
  uint32_t m[2] = {long_data(1, 0, 0), long_data(1, 0, 1)};
  const Marks whole = {{true, false}, {false, true}};
  run.expect_merged(14 + kD, reset,
                    {{short_data(0, 0, 0), &l[0][0]}, {short_data(0, 0, 1), &l[0][1]}}, whole);
  run.expect_merged(18 + kD, reset,
                    {{short_data(0, 1, 0), &l[1][0]}, {short_data(0, 1, 1), &l[1][1]}}, kLastPair);
  run.expect_merged(44 + kD, reset,
                    {{short_data(1, 0, 0), &m[0]}, {short_data(1, 0, 1), &m[1]}}, whole);
  run.expect_merged(48 + kD, reset,
                    {{short_data(1, 1, 0), nullptr}, {short_data(1, 1, 1), nullptr}}, kLastPair);
  run.expect_merged(74 + kD, reset,
                    {{short_data(2, 0, 0), &m[0]}, {short_data(2, 0, 1), &m[1]}}, whole);
  run.expect_events(2, 1, 0, 0, 0, 0, 2);
  run.run();
  run.check();
}

// a merged short frame of 7 clocks breaks the D + 2 rule: the model notes it
// and its outputs are not compared
void short_frame_too_short() {
  Scenario run("merged short frame shorter than D + 2");
  run.long_line(0, 0, {10, 11}, true);
  run.short_line(0, 0, {13, 14}, true);
  run.short_line(1, 0, {20, 21}, true);
  run.short_line(2, 0, {60, 61}, true);
  run.expect_notes(1);
  run.expect_events(1, 0, 0, 0, 0, 0, 1);
  run.run();
  run.check();
}

// reset drops the waiting pixel and empties the store; afterwards the long
// stream is passed through and a short frame with no long frame since reset
// is dropped
void reset_in_flight() {
  Scenario run("reset with a pixel waiting");
  run.long_line(0, 0, {10, 11}, true);
  run.long_line(0, 1, {14, 15}, false);
  run.short_beat(16, short_data(0, 0, 0), true, false);
  run.reset(20);
  run.short_line(1, 0, {22, 23}, true);
  run.long_beat(25, long_data(1, 0, 0), false, false);
  run.long_beat(26, long_data(1, 0, 1), false, true);
  run.expect_passed(26 + kD, long_data(1, 0, 0), false, false);
  run.expect_passed(26 + kD + 1, long_data(1, 0, 1), false, true);
  run.expect_events(0, 0, 0, 0, 1, 0, 0);
  run.run();
  run.check();
}

}  // namespace

int main() {
  stagger_one_line();
  lone_pixels();
  passed_gaps();
  missing_short_lines();
  hdr_off();
  hdr_on_mid_frame();
  long_line_errors();
  first_line_too_long();
  first_line_at_max_width();
  error_line_slot_ended();
  stored_frames_apart();
  hold_at_long_start();
  claim_during_short_line();
  tags_and_repeats();
  short_frame_too_short();
  passed_frame_ends_merged();
  reset_in_flight();
  std::printf("merge model scenarios: %s\n", failures ? "FAIL" : "pass");
  return failures ? 1 : 0;
}
