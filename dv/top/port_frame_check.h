#ifndef EGB_PORT_FRAME_CHECK_H
#define EGB_PORT_FRAME_CHECK_H

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>

#include "stream_sink.h"

namespace egb {

// Frame and line structure of the output stream, without the block model.
// Every frame starts with tuser on the first beat of a line, every line has
// exactly the frame's width with tlast on its last beat only, and a frame has
// its height in lines, or fewer when the next start of frame cuts it. A cut
// frame that sends no beat leaves no trace at the port, so the frame size can
// change only after sync(), at a point where every started frame is done.
class PortFrameCheck {
 public:
  std::function<void(const std::string&)> fail;

  // one call for every frame started in the block, in order
  void frame_started(uint32_t width, uint32_t height) {
    if (!sized_) {
      width_ = width;
      height_ = height;
      sized_ = true;
    } else if (resize_ok_) {
      width_ = width;
      height_ = height;
    } else if (width != width_ || height != height_) {
      error("frame " + std::to_string(started_) + " changes the frame size, which the port check"
            " cannot follow");
    }
    resize_ok_ = false;
    started_++;
  }

  // every started frame is done: the open frame must be whole
  void sync() {
    if (line_beats_ != 0) {
      error("output frame " + std::to_string(frames_ - 1) + " stops inside line " +
            std::to_string(lines_));
    }
    close_frame(true);
    open_ = false;
    lines_ = 0;
    line_beats_ = 0;
    frames_ = started_;
    resize_ok_ = true;
  }

  void beat(const StreamBeat& seen) {
    if (seen.user) {
      if (line_beats_ != 0) {
        error("start of frame at beat " + std::to_string(line_beats_) + " of line " +
              std::to_string(lines_) + " of output frame " + std::to_string(frames_ - 1));
      }
      close_frame(false);
      frames_++;
      seen_++;
      open_ = true;
      lines_ = 0;
      line_beats_ = 0;
      if (frames_ > started_) {
        error("output frame " + std::to_string(frames_ - 1) + " starts with " +
              std::to_string(started_) + " frames started");
      }
    } else if (!open_) {
      error("output beat at cycle " + std::to_string(seen.cycle) + " outside a frame");
      return;
    } else if (lines_ >= height_ && line_beats_ == 0) {
      error("output frame " + std::to_string(frames_ - 1) + " has a beat after its last line");
      return;
    }
    beats_++;
    line_beats_++;
    if (line_beats_ < width_ && seen.last) {
      error("output frame " + std::to_string(frames_ - 1) + " line " + std::to_string(lines_) +
            " ends after " + std::to_string(line_beats_) + " of " + std::to_string(width_) +
            " beats");
    }
    if (line_beats_ == width_ && !seen.last) {
      error("output frame " + std::to_string(frames_ - 1) + " line " + std::to_string(lines_) +
            " has no tlast on beat " + std::to_string(width_));
    }
    if (seen.last || line_beats_ == width_) {
      line_beats_ = 0;
      lines_++;
    }
  }

  // the last frame must be whole
  void finish() {
    if (line_beats_ != 0) {
      error("output frame " + std::to_string(frames_ - 1) + " ends inside line " +
            std::to_string(lines_));
    }
    close_frame(true);
    open_ = false;
  }

  // frames cut by reset are left unchecked
  void reset() {
    open_ = false;
    lines_ = 0;
    line_beats_ = 0;
    frames_ = started_;
  }

  void report() const {
    std::printf("  output port frames %" PRIu64 " of %" PRIu64 " started, %" PRIu64
                " cut, %" PRIu64 " lines, %" PRIu64 " beats, %" PRIu64 " errors\n",
                seen_, started_, cut_, whole_lines_, beats_, errors_);
  }

  uint64_t frames() const { return seen_; }
  uint64_t cut() const { return cut_; }
  uint64_t errors() const { return errors_; }

 private:
  void close_frame(bool last) {
    if (!open_) return;
    whole_lines_ += lines_;
    if (lines_ >= height_) return;
    if (last) {
      error("the last output frame has " + std::to_string(lines_) + " of " +
            std::to_string(height_) + " lines");
    } else {
      cut_++;
    }
  }

  void error(const std::string& text) {
    if (errors_++ < 5 && fail) fail(text);
  }

  uint32_t width_ = 0;
  uint32_t height_ = 0;
  uint64_t started_ = 0;
  uint64_t frames_ = 0;
  uint64_t seen_ = 0;
  uint64_t cut_ = 0;
  uint64_t beats_ = 0;
  uint64_t whole_lines_ = 0;
  uint64_t errors_ = 0;
  uint64_t lines_ = 0;
  uint64_t line_beats_ = 0;
  bool open_ = false;
  bool sized_ = false;
  bool resize_ok_ = false;
};

}  // namespace egb

#endif
