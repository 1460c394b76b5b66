#ifndef EGB_VIDEO_CHECK_H
#define EGB_VIDEO_CHECK_H

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>

#include "egb_model.h"
#include "egb_top_model.h"
#include "stream_sink.h"

namespace egb {

// compares the output stream with the block model's beats. A cut model frame
// sends a prefix of whole pairs of its expected beats and completes its open
// line with padding beats, so its end is found in the stream.
class VideoCheck {
 public:
  std::function<void(const std::string&)> fail;
  // more frames can still reach the output
  std::function<bool()> more_output;
  // every beat taken from both queues
  std::function<void(const StreamBeat&, const OutBeat&)> on_beat;

  static constexpr uint32_t kPaddingData = kVoidLuma | (kVoidChroma << 10);

  void compare(std::deque<StreamBeat>& observed, std::deque<OutBeat>& expected) {
    while (!observed.empty() && !expected.empty()) {
      const StreamBeat& seen = observed.front();
      const OutBeat& want = expected.front();
      if (want.frame != frame_) {
        frame_ = want.frame;
        padding_ = false;
        closed_ = false;
        if (want.cut) cut_frames_++;
      }
      if (want.cut && want.x == 0) {
        bool ended = seen.user || closed_;
        if (want.y == 0) {
          int started = cut_started(observed, expected);
          if (started < 0) break;
          ended = started == 0;
        }
        if (ended) {
          drop_cut_frame(expected);
          continue;
        }
      }
      bool match = same_beat(seen, want);
      if (want.cut) {
        if (padding_ || want.fill) {
          match = padding_beat(seen, want);
          padding_ = true;
        } else if (!match && want.x % 2 == 0 && want.x > 0 && padding_beat(seen, want)) {
          match = true;
          padding_ = true;
        }
        if (want.last) closed_ = padding_;
      }
      if (!match && errors_++ < 5) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "output frame %" PRIu64 "%s (%u,%u): seen data 0x%06x user %d last %d,"
                      " expected 0x%06x user %d last %d",
                      want.frame, want.cut ? " (cut)" : "", want.x, want.y, seen.data, seen.user,
                      seen.last, padding_ ? kPaddingData : want.data, want.user, want.last);
        fail(text);
      }
      if (on_beat) on_beat(seen, want);
      observed.pop_front();
      expected.pop_front();
    }
  }

  // the expected beats are used up, apart from lines that a cut frame at the
  // end of the run did not send
  bool settled(const std::deque<StreamBeat>& observed, const std::deque<OutBeat>& expected) const {
    if (expected.empty()) return true;
    const OutBeat& front = expected.front();
    if (!front.cut || front.x != 0 || !observed.empty() || more_output()) return false;
    return expected.back().frame == front.frame;
  }

  // drops the lines left of a settled cut frame
  void finish(const std::deque<StreamBeat>& observed, std::deque<OutBeat>& expected) {
    if (expected.empty() || !settled(observed, expected)) return;
    drop_cut_frame(expected);
  }

  uint64_t errors() const { return errors_; }
  uint64_t cut_frames() const { return cut_frames_; }

 private:
  static bool same_beat(const StreamBeat& seen, const OutBeat& want) {
    return seen.data == want.data && seen.user == want.user && seen.last == want.last;
  }

  static bool padding_beat(const StreamBeat& seen, const OutBeat& want) {
    return seen.data == kPaddingData && !seen.user && seen.last == want.last;
  }

  // Only the first beat of a cut frame can also be the first of the next
  // frame. Then the line starts decide, because only the next frame's first
  // line starts with tuser. Returns 1 when the cut frame sent beats, 0 when
  // it sent none and -1 while the stream does not tell yet.
  int cut_started(const std::deque<StreamBeat>& observed,
                  const std::deque<OutBeat>& expected) const {
    const OutBeat& first = expected.front();
    const StreamBeat& seen = observed.front();
    if (!same_beat(seen, first)) return 0;
    const OutBeat* next = nullptr;
    uint64_t beats = 0;
    for (const OutBeat& beat : expected) {
      if (beat.frame != first.frame) {
        next = &beat;
        break;
      }
      beats++;
    }
    if (!next) return more_output() ? -1 : 1;
    if (!same_beat(seen, *next)) return 1;
    uint64_t lines = beats / first.width;
    for (uint64_t line = 1; line <= lines; line++) {
      uint64_t at = line * first.width;
      if (at >= observed.size()) return -1;
      if (observed[at].user) return 1;
    }
    return observed.size() > beats ? 0 : -1;
  }

  void drop_cut_frame(std::deque<OutBeat>& expected) {
    uint64_t frame = expected.front().frame;
    while (!expected.empty() && expected.front().frame == frame) expected.pop_front();
    padding_ = false;
    closed_ = false;
  }

  uint64_t frame_ = UINT64_MAX;
  bool padding_ = false;
  bool closed_ = false;
  uint64_t errors_ = 0;
  uint64_t cut_frames_ = 0;
};

}  // namespace egb

#endif
