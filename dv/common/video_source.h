#ifndef EGB_VIDEO_SOURCE_H
#define EGB_VIDEO_SOURCE_H

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

namespace egb {

// one input beat and the idle cycles ahead of it
struct VideoBeat {
  uint32_t data = 0;
  bool user = false;
  bool last = false;
  uint32_t gap = 0;
  // offered until taken, for accesses right after reset
  bool wait_ready = false;
};

inline uint32_t video_data(uint32_t luma, uint32_t chroma) {
  return (luma & 0x3FF) | ((chroma & 0x3FF) << 10);
}

// line and frame timing in clocks, blanking included
struct VideoTiming {
  uint32_t line_clocks = 0;  // 0 means active width plus hblank
  uint32_t hblank = 16;
  uint32_t vblank_lines = 4;
};

// 4k30 reference timing at 360 mhz
inline VideoTiming reference_timing() {
  VideoTiming timing;
  timing.line_clocks = 5333;
  timing.hblank = 5333 - 3840;
  timing.vblank_lines = 2250 - 2160;
  return timing;
}

// stream damage applied while a frame is laid out
struct VideoFault {
  enum Kind {
    kShortLine,     // line ends after length beats
    kLongLine,      // line carries length beats
    kMissingLast,   // line ends without tlast
    kExtraLines,    // length more lines after the last one
    kTruncate,      // frame stops after length beats of line
    kTruncateLast,  // as kTruncate, with tlast on the last beat sent
    kUserMidLine    // tuser on beat length of line, starting a new frame
  };
  Kind kind;
  uint32_t line = 0;
  uint32_t length = 0;
};

// a frame of 4:2:2 samples, chroma already interleaved cb/cr by x
struct VideoFrame {
  uint32_t width = 0;
  uint32_t height = 0;
  std::vector<uint16_t> luma;
  std::vector<uint16_t> chroma;
  uint32_t at(uint32_t x, uint32_t y) const {
    return video_data(luma[y * width + x], chroma[y * width + x]);
  }
};

// the beats of a frame line by line, with its faults applied; a truncated
// frame ends with the line it stops in
inline std::vector<std::vector<VideoBeat>> lay_out_frame(const VideoFrame& frame,
                                                         const std::vector<VideoFault>& faults) {
  std::vector<std::vector<VideoBeat>> lines;
  uint32_t count = frame.height;
  for (const VideoFault& fault : faults) {
    if (fault.kind == VideoFault::kExtraLines) count += fault.length;
  }
  bool first = true;
  for (uint32_t y = 0; y < count; y++) {
    uint32_t length = frame.width;
    bool with_last = true;
    bool stop = false;
    int32_t user_at = -1;
    for (const VideoFault& fault : faults) {
      if (fault.line != y) continue;
      switch (fault.kind) {
        case VideoFault::kShortLine:
        case VideoFault::kLongLine:
          length = fault.length;
          break;
        case VideoFault::kMissingLast:
          with_last = false;
          break;
        case VideoFault::kTruncate:
          length = fault.length;
          with_last = false;
          stop = true;
          break;
        case VideoFault::kTruncateLast:
          length = fault.length;
          stop = true;
          break;
        case VideoFault::kUserMidLine:
          user_at = static_cast<int32_t>(fault.length);
          break;
        default:
          break;
      }
    }
    uint32_t source_y = y < frame.height ? y : frame.height - 1;
    lines.emplace_back();
    for (uint32_t x = 0; x < length; x++) {
      VideoBeat beat;
      uint32_t source_x = x < frame.width ? x : frame.width - 1;
      beat.data = frame.at(source_x, source_y);
      beat.user = first || static_cast<int32_t>(x) == user_at;
      beat.last = with_last && x + 1 == length;
      first = false;
      lines.back().push_back(beat);
    }
    if (stop) break;
  }
  return lines;
}

// axi4-stream source that never waits: the isp cannot be stalled, so a beat
// offered while tready is low is lost and counted
class VideoSource {
 public:
  struct Port {
    uint8_t* tvalid;
    const uint8_t* tready;
    uint32_t* tdata;
    uint8_t* tuser;
    uint8_t* tlast;
  };

  explicit VideoSource(const Port& port) : port_(port) { drive_idle(); }

  void push(const VideoBeat& beat) {
    queue_.push_back(beat);
    pushed_++;
  }
  size_t pending() const { return queue_.size(); }
  bool idle() const { return queue_.empty() && !valid_; }

  // beats are numbered in the order pushed; a flush skips the numbers it drops
  uint64_t pushed() const { return pushed_; }
  uint64_t last_user() const { return last_user_; }
  // beats numbered below this were transferred or lost
  uint64_t done_below() const { return done_below_; }

  // called when a beat from the queue is first put on the port, with its number
  std::function<void(uint64_t, const VideoBeat&)> on_offer;
  // idle clocks between the two beats of a pixel pair, drawn for every pair
  std::function<uint32_t()> pair_gap;

  // beats actually accepted, in order, for the reference model
  std::vector<VideoBeat> accepted;
  uint64_t lost = 0;
  uint64_t sent = 0;
  uint64_t frames_started = 0;

  void flush() {
    queue_.clear();
    valid_ = false;
    repeat_ = false;
    offered_ = pushed_;
    done_below_ = pushed_;
    drive_idle();
  }

  void before_edge() {
    if (!valid_) return;
    if (*port_.tready) {
      accepted.push_back(current_);
      if (current_.user) frames_started++;
    } else if (current_.wait_ready) {
      repeat_ = true;
      return;
    } else {
      lost++;
    }
    sent++;
    done_below_ = current_index_ + 1;
  }

  void after_edge() {
    if (repeat_) {
      repeat_ = false;
      return;
    }
    valid_ = false;
    if (!queue_.empty()) {
      VideoBeat& head = queue_.front();
      if (head.gap > 0) {
        head.gap--;
      } else {
        current_ = head;
        current_index_ = offered_++;
        queue_.pop_front();
        valid_ = true;
        if (on_offer) on_offer(current_index_, current_);
      }
    }
    if (valid_) {
      *port_.tvalid = 1;
      *port_.tdata = current_.data;
      *port_.tuser = current_.user;
      *port_.tlast = current_.last;
    } else {
      drive_idle();
    }
  }

  // lay out one frame with blanking and faults; the returned value is the
  // number of clocks the frame takes
  uint64_t push_frame(const VideoFrame& frame, const VideoTiming& timing,
                      const std::vector<VideoFault>& faults = {}) {
    uint32_t line_clocks = timing.line_clocks
                               ? timing.line_clocks
                               : frame.width + timing.hblank;
    uint64_t clocks = 0;
    uint32_t gap = pending_gap_;
    pending_gap_ = 0;
    for (const std::vector<VideoBeat>& line : lay_out_frame(frame, faults)) {
      uint32_t length = static_cast<uint32_t>(line.size());
      uint32_t inserted = 0;
      for (uint32_t x = 0; x < length; x++) {
        VideoBeat beat = line[x];
        beat.gap = gap;
        gap = 0;
        if ((x & 1) && pair_gap) {
          uint32_t extra = pair_gap();
          beat.gap += extra;
          inserted += extra;
        }
        if (beat.user) last_user_ = pushed_;
        push(beat);
      }
      clocks += line_clocks;
      uint32_t used = length < line_clocks ? length : line_clocks;
      // gaps inside pairs come out of the line's blanking where it has room
      uint32_t spare = line_clocks - used;
      gap += spare - (inserted < spare ? inserted : spare);
    }
    gap += timing.vblank_lines * line_clocks;
    clocks += timing.vblank_lines * line_clocks;
    pending_gap_ = gap;
    return clocks;
  }

  // beats without tuser, as seen before the first start of frame
  void push_stray(uint32_t count, uint32_t data = 0x80040) {
    for (uint32_t index = 0; index < count; index++) {
      VideoBeat beat;
      beat.data = data;
      beat.gap = pending_gap_;
      pending_gap_ = 0;
      beat.last = index + 1 == count;
      push(beat);
    }
  }

  // idle clocks ahead of the next beat
  void push_idle(uint32_t clocks) { pending_gap_ += clocks; }
  void clear_idle() { pending_gap_ = 0; }

 private:
  void drive_idle() {
    *port_.tvalid = 0;
    *port_.tdata = 0;
    *port_.tuser = 0;
    *port_.tlast = 0;
  }

  Port port_;
  std::deque<VideoBeat> queue_;
  VideoBeat current_;
  bool valid_ = false;
  bool repeat_ = false;
  uint32_t pending_gap_ = 0;
  uint64_t pushed_ = 0;
  uint64_t offered_ = 0;
  uint64_t current_index_ = 0;
  uint64_t done_below_ = 0;
  uint64_t last_user_ = UINT64_MAX;
};

// axi4-stream source whose beats are placed at given clock edges, for a
// stream timed against another one; it never waits either
class TimedVideoSource {
 public:
  explicit TimedVideoSource(const VideoSource::Port& port) : port_(port) { drive_idle(); }

  // edges must not decrease; a beat placed at an edge already past goes out
  // at once and is counted as late
  void push_at(uint64_t edge, const VideoBeat& beat) {
    queue_.push_back({edge, beat});
    if (edge > last_edge_) last_edge_ = edge;
  }
  bool idle() const { return queue_.empty() && !valid_; }
  uint64_t last_edge() const { return last_edge_; }

  std::vector<VideoBeat> accepted;
  std::vector<uint64_t> accepted_edges;
  uint64_t lost = 0;
  uint64_t late = 0;

  void flush() {
    queue_.clear();
    valid_ = false;
    repeat_ = false;
    drive_idle();
  }

  // edge is the number of the edge that comes next
  void before_edge(uint64_t edge) {
    if (!valid_) return;
    if (*port_.tready) {
      accepted.push_back(current_);
      accepted_edges.push_back(edge);
    } else if (current_.wait_ready) {
      repeat_ = true;
      return;
    } else {
      lost++;
    }
  }

  void after_edge(uint64_t next_edge) {
    if (repeat_) {
      repeat_ = false;
      return;
    }
    valid_ = false;
    if (!queue_.empty() && queue_.front().first <= next_edge) {
      if (queue_.front().first < next_edge) late++;
      current_ = queue_.front().second;
      queue_.pop_front();
      valid_ = true;
    }
    if (valid_) {
      *port_.tvalid = 1;
      *port_.tdata = current_.data;
      *port_.tuser = current_.user;
      *port_.tlast = current_.last;
    } else {
      drive_idle();
    }
  }

 private:
  void drive_idle() {
    *port_.tvalid = 0;
    *port_.tdata = 0;
    *port_.tuser = 0;
    *port_.tlast = 0;
  }

  VideoSource::Port port_;
  std::deque<std::pair<uint64_t, VideoBeat>> queue_;
  VideoBeat current_;
  bool valid_ = false;
  bool repeat_ = false;
  uint64_t last_edge_ = 0;
};

}  // namespace egb

#endif
