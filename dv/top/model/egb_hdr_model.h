#ifndef EGB_HDR_MODEL_H
#define EGB_HDR_MODEL_H

#include <cstddef>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "egb_hdr_arith.h"

namespace egb {

// event positions in HdrModel::events, from EV_HDR_START on
enum HdrEvent : int {
  kHdrStart = 0,
  kHdrMiss = 1,
  kHdrLongError = 2,
  kHdrUnmerged = 3,
  kHdrShortDrop = 4,
  kHdrOffDrop = 5,
  kHdrEvents = 6
};

struct HdrBeat {
  uint32_t data = 0;
  bool user = false;
  bool last = false;
};

struct HdrOut {
  uint32_t data = 0;
  bool user = false;
  bool last = false;
  bool merged = false;
  uint64_t cycle = 0;
};

// the shadow with limits applied
struct HdrConfig {
  bool enable = false;
  HdrSettings settings;
};

// the HDR merge as a clock-ordered transaction model
class HdrModel {
 public:
  static constexpr int kDelay = 26;

  explicit HdrModel(int lines = 16, uint32_t max_width = 3840);

  // rst_n: everything in flight dropped, store empty, pass-through, counts
  // cleared. With a cycle, outputs that left the merge before it are kept.
  void reset();
  void reset(uint64_t cycle);

  // One call per clock in which either stream transferred a beat, in clock
  // order, with a null beat for a stream that had none. shadow and hold are
  // the HDR shadow copy and CTRL.HOLD as they stand for a commit in this clock.
  void clock(uint64_t cycle, const HdrBeat* long_beat, const HdrBeat* short_beat,
             const HdrConfig& shadow, bool hold);

  // the merged stream in order, each beat with the clock in which it leaves
  std::deque<HdrOut> out;
  uint64_t events[kHdrEvents] = {};
  uint64_t commits_taken = 0;

  // every merged pair or lone pixel with its inputs and settings
  std::function<void(const HdrSettings&, const HdrPixel* pixels, int count, const uint32_t* out)>
      on_merged;

  // beats waiting for a partner
  size_t pending() const;

  // a start of frame that waits for its partner, its stream and the clock it was transferred in
  bool start_waiting(bool& short_stream, uint64_t& cycle) const;

  // the active merge settings
  const HdrConfig& active() const { return active_; }

  // Streams that break a rule the specification leaves to the source (a
  // merged short frame shorter than D + 2 clocks), and outputs of the model
  // that would meet in one clock. Outputs after such a note are not defined.
  std::vector<std::string> notes;

 private:
  enum class Mode { kStored, kPassed, kDropped };
  enum class ShortState { kIdle, kDropped, kMerged, kEnded };

  struct LongFrame {
    Mode mode = Mode::kPassed;
    HdrSettings settings;
    uint32_t first_length = 0;
    bool error = false;
    uint32_t error_line = 0;
  };

  struct Slot {
    bool valid = false;
    uint64_t frame = 0;
    uint32_t line = 0;
    uint64_t claim = 0;
    uint32_t written = 0;
    bool ended = false;
    uint64_t ended_cycle = 0;
    bool matched = false;
    std::vector<uint32_t> data;
  };

  struct Waiting {
    bool valid = false;
    HdrBeat beat;
    HdrPixel pixel;
    uint64_t cycle = 0;
  };

  void long_beat(uint64_t cycle, const HdrBeat& beat, const HdrConfig& shadow, bool hold);
  void store(uint64_t cycle, const HdrBeat& beat);
  void claim(uint64_t frame, uint32_t line);
  void short_beat(uint64_t cycle, const HdrBeat& beat);
  void merge_beat(uint64_t cycle, const HdrBeat& beat);
  void end_short(uint64_t cycle);
  void send_passed(const HdrBeat& beat, uint64_t cycle);
  void send_merged(const Waiting* pixels, int count, uint64_t cycle);
  void note(uint64_t cycle, const std::string& text);

  int lines_;
  uint32_t max_width_;
  HdrConfig active_;

  // long stream
  std::map<uint64_t, LongFrame> frames_;
  bool any_long_ = false;
  uint64_t long_frame_ = 0;
  Mode long_mode_ = Mode::kPassed;
  bool last_enable_ = false;
  uint32_t long_x_ = 0;
  uint32_t long_y_ = 0;
  Waiting long_waiting_;
  std::vector<Slot> slots_;
  uint64_t claims_ = 0;
  int long_slot_ = -1;

  // short stream
  ShortState short_state_ = ShortState::kIdle;
  uint64_t short_long_ = 0;
  HdrSettings short_settings_;
  uint64_t short_start_ = 0;
  uint32_t short_x_ = 0;
  uint32_t short_y_ = 0;
  bool line_matched_ = false;
  int line_slot_ = -1;
  uint64_t line_claim_ = 0;
  bool line_missed_ = false;
  Waiting short_waiting_;

  // beats sent in the current call, ordered by clock before they join out
  std::vector<HdrOut> sent_;
  bool any_sent_ = false;
  uint64_t last_sent_ = 0;
};

}  // namespace egb

#endif
