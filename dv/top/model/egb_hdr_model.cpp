#include "egb_hdr_model.h"

#include <algorithm>

namespace egb {

HdrModel::HdrModel(int lines, uint32_t max_width) : lines_(lines), max_width_(max_width) {
  reset();
}

void HdrModel::reset() {
  out.clear();
  reset(0);
}

void HdrModel::reset(uint64_t cycle) {
  while (!out.empty() && out.back().cycle >= cycle) out.pop_back();
  for (uint64_t& count : events) count = 0;
  commits_taken = 0;
  active_ = HdrConfig();
  frames_.clear();
  any_long_ = false;
  long_frame_ = 0;
  long_mode_ = Mode::kPassed;
  last_enable_ = false;
  long_x_ = 0;
  long_y_ = 0;
  long_waiting_ = Waiting();
  slots_.assign(lines_, Slot());
  claims_ = 0;
  long_slot_ = -1;
  short_state_ = ShortState::kIdle;
  short_x_ = 0;
  short_y_ = 0;
  line_matched_ = false;
  line_slot_ = -1;
  line_missed_ = false;
  short_waiting_ = Waiting();
  sent_.clear();
  any_sent_ = !out.empty();
  last_sent_ = out.empty() ? 0 : out.back().cycle;
}

size_t HdrModel::pending() const {
  return (long_waiting_.valid ? 1 : 0) + (short_waiting_.valid ? 1 : 0);
}

bool HdrModel::start_waiting(bool& short_stream, uint64_t& cycle) const {
  const Waiting* waiting = nullptr;
  if (long_waiting_.valid && long_waiting_.beat.user) waiting = &long_waiting_;
  if (short_waiting_.valid && short_waiting_.beat.user) waiting = &short_waiting_;
  if (!waiting) return false;
  short_stream = waiting == &short_waiting_;
  cycle = waiting->cycle;
  return true;
}

void HdrModel::note(uint64_t cycle, const std::string& text) {
  if (notes.size() < 100) notes.push_back("clock " + std::to_string(cycle) + ": " + text);
}

// The long beat goes first: a long start of frame in the clock of a short one
// counts as earlier, and a claim or an end of line in this clock is seen by
// the short beat as described in the line store rules.
void HdrModel::clock(uint64_t cycle, const HdrBeat* long_in, const HdrBeat* short_in,
                     const HdrConfig& shadow, bool hold) {
  sent_.clear();
  if (long_in) long_beat(cycle, *long_in, shadow, hold);
  if (short_in) short_beat(cycle, *short_in);

  std::stable_sort(sent_.begin(), sent_.end(),
                   [](const HdrOut& a, const HdrOut& b) { return a.cycle < b.cycle; });
  for (const HdrOut& beat : sent_) {
    if (any_sent_ && beat.cycle <= last_sent_) {
      note(cycle, "two output beats meet in clock " + std::to_string(beat.cycle));
    }
    any_sent_ = true;
    last_sent_ = std::max(last_sent_, beat.cycle);
    out.push_back(beat);
  }
  sent_.clear();
}

// long stream

void HdrModel::long_beat(uint64_t cycle, const HdrBeat& beat, const HdrConfig& shadow,
                         bool hold) {
  if (beat.user) {
    events[kHdrStart]++;
    if (!hold) {
      active_ = shadow;
      commits_taken++;
    }
    if (long_waiting_.valid) {
      send_passed(long_waiting_.beat, cycle + kDelay);
      long_waiting_.valid = false;
    }

    LongFrame frame;
    frame.settings = active_.settings;
    if (active_.enable) {
      frame.mode = Mode::kStored;
    } else if (last_enable_) {
      frame.mode = Mode::kDropped;
      events[kHdrOffDrop]++;
    } else {
      frame.mode = Mode::kPassed;
    }
    last_enable_ = active_.enable;
    long_frame_ = any_long_ ? long_frame_ + 1 : 0;
    any_long_ = true;
    long_mode_ = frame.mode;
    frames_[long_frame_] = frame;
    long_x_ = 0;
    long_y_ = 0;
    long_slot_ = -1;

    if (frame.mode == Mode::kPassed && short_state_ == ShortState::kMerged) end_short(cycle);

    // frames that no slot or short frame can still name
    uint64_t keep = long_frame_;
    if (short_state_ == ShortState::kMerged) keep = std::min(keep, short_long_);
    for (const Slot& slot : slots_) {
      if (slot.valid) keep = std::min(keep, slot.frame);
    }
    frames_.erase(frames_.begin(), frames_.lower_bound(keep));
  }

  switch (long_mode_) {
    case Mode::kPassed:
      if (long_x_ % 2 == 1) {
        send_passed(long_waiting_.beat, cycle + kDelay);
        send_passed(beat, cycle + kDelay + 1);
        long_waiting_.valid = false;
      } else if (beat.last) {
        send_passed(beat, cycle + kDelay + 1);
      } else {
        long_waiting_.valid = true;
        long_waiting_.beat = beat;
        long_waiting_.cycle = cycle;
      }
      break;
    case Mode::kStored:
      store(cycle, beat);
      break;
    case Mode::kDropped:
      break;
  }

  if (beat.last) {
    long_x_ = 0;
    long_y_++;
  } else {
    long_x_++;
  }
}

void HdrModel::store(uint64_t cycle, const HdrBeat& beat) {
  LongFrame& frame = frames_.at(long_frame_);

  // The error line keeps its slot, and its tlast still marks the slot ended,
  // so that only the error line rule keeps a short line from matching it.
  if (frame.error) {
    if (beat.last && long_y_ == frame.error_line) {
      slots_[long_slot_].ended = true;
      slots_[long_slot_].ended_cycle = cycle;
    }
    return;
  }
  if (long_x_ == 0) claim(long_frame_, long_y_);

  // length rule
  bool error = false;
  if (long_y_ == 0) {
    error = long_x_ >= max_width_;
  } else {
    error = long_x_ >= frame.first_length || (beat.last && long_x_ + 1 < frame.first_length);
  }
  if (error) {
    events[kHdrLongError]++;
    frame.error = true;
    frame.error_line = long_y_;
    if (beat.last) {
      slots_[long_slot_].ended = true;
      slots_[long_slot_].ended_cycle = cycle;
    }
    return;
  }

  Slot& slot = slots_[long_slot_];
  if (slot.data.size() <= long_x_) slot.data.resize(long_x_ + 1);
  slot.data[long_x_] = beat.data;
  slot.written = long_x_ + 1;
  if (beat.last) {
    slot.ended = true;
    slot.ended_cycle = cycle;
    if (long_y_ == 0) frame.first_length = long_x_ + 1;
  }
}

void HdrModel::claim(uint64_t frame, uint32_t line) {
  long_slot_ = static_cast<int>(claims_ % static_cast<uint64_t>(lines_));
  Slot& slot = slots_[long_slot_];
  if (slot.valid && !slot.matched) events[kHdrUnmerged]++;
  slot.valid = true;
  slot.frame = frame;
  slot.line = line;
  slot.claim = claims_++;
  slot.written = 0;
  slot.ended = false;
  slot.ended_cycle = 0;
  slot.matched = false;
}

// short stream

void HdrModel::short_beat(uint64_t cycle, const HdrBeat& beat) {
  if (beat.user) {
    if (short_state_ == ShortState::kMerged || short_state_ == ShortState::kEnded) {
      if (cycle - short_start_ < static_cast<uint64_t>(kDelay + 2)) {
        note(cycle, "merged short frame of " + std::to_string(cycle - short_start_) +
                        " clocks, less than D + 2");
      }
    }
    if (short_state_ == ShortState::kMerged && short_waiting_.valid) {
      send_merged(&short_waiting_, 1, cycle + kDelay);
    }
    short_waiting_.valid = false;

    auto paired = frames_.find(long_frame_);
    if (any_long_ && paired != frames_.end() && paired->second.mode == Mode::kStored) {
      short_state_ = ShortState::kMerged;
      short_long_ = long_frame_;
      short_settings_ = paired->second.settings;
      short_start_ = cycle;
    } else {
      short_state_ = ShortState::kDropped;
      events[kHdrShortDrop]++;
    }
    short_x_ = 0;
    short_y_ = 0;
  }

  if (short_state_ == ShortState::kMerged) merge_beat(cycle, beat);

  if (beat.last) {
    short_x_ = 0;
    short_y_++;
  } else {
    short_x_++;
  }
}

void HdrModel::merge_beat(uint64_t cycle, const HdrBeat& beat) {
  // match at the first beat of a line
  if (short_x_ == 0) {
    line_matched_ = false;
    line_missed_ = false;
    line_slot_ = -1;
    const LongFrame& frame = frames_.at(short_long_);
    bool below_error = !frame.error || short_y_ < frame.error_line;
    for (int index = 0; index < lines_; index++) {
      Slot& slot = slots_[index];
      if (!slot.valid || slot.frame != short_long_ || slot.line != short_y_) continue;
      if (slot.ended && slot.ended_cycle < cycle && below_error) {
        slot.matched = true;
        line_matched_ = true;
        line_slot_ = index;
        line_claim_ = slot.claim;
      }
    }
  }

  Waiting pixel;
  pixel.valid = true;
  pixel.beat = beat;
  pixel.cycle = cycle;
  pixel.pixel.short_y = beat.data & 0x3FF;
  pixel.pixel.short_c = (beat.data >> 10) & 0x3FF;
  if (line_matched_) {
    const Slot& slot = slots_[line_slot_];
    if (slot.claim == line_claim_ && short_x_ < slot.written) {
      pixel.pixel.has_long = true;
      pixel.pixel.long_y = slot.data[short_x_] & 0x3FF;
      pixel.pixel.long_c = (slot.data[short_x_] >> 10) & 0x3FF;
    }
  }
  if (!pixel.pixel.has_long && !line_missed_) {
    line_missed_ = true;
    events[kHdrMiss]++;
  }

  if (short_x_ % 2 == 1) {
    Waiting pair[2] = {short_waiting_, pixel};
    send_merged(pair, 2, cycle + kDelay);
    short_waiting_.valid = false;
  } else if (beat.last) {
    send_merged(&pixel, 1, cycle + kDelay + 1);
  } else {
    short_waiting_ = pixel;
  }
}

// a passed-through long start of frame against an open merged short frame
void HdrModel::end_short(uint64_t cycle) {
  if (short_waiting_.valid) send_merged(&short_waiting_, 1, cycle + kDelay);
  short_waiting_.valid = false;
  short_state_ = ShortState::kEnded;
  events[kHdrShortDrop]++;
}

// output

void HdrModel::send_passed(const HdrBeat& beat, uint64_t cycle) {
  HdrOut sent;
  sent.data = beat.data;
  sent.user = beat.user;
  sent.last = beat.last;
  sent.merged = false;
  sent.cycle = cycle;
  sent_.push_back(sent);
}

// a pair leaves in two clocks from the given one, a lone pixel in that clock
void HdrModel::send_merged(const Waiting* pixels, int count, uint64_t cycle) {
  HdrPixel inputs[2];
  uint32_t merged[2] = {};
  for (int index = 0; index < count; index++) inputs[index] = pixels[index].pixel;
  hdr_merge_pair(short_settings_, inputs, count, merged);
  if (on_merged) on_merged(short_settings_, inputs, count, merged);
  for (int index = 0; index < count; index++) {
    HdrOut sent;
    sent.data = merged[index];
    sent.user = pixels[index].beat.user;
    sent.last = pixels[index].beat.last;
    sent.merged = true;
    sent.cycle = cycle + index;
    sent_.push_back(sent);
  }
}

}  // namespace egb
