#ifndef EGB_STREAM_SINK_H
#define EGB_STREAM_SINK_H

#include <cstdint>
#include <functional>
#include <random>
#include <vector>

namespace egb {

struct StreamBeat {
  uint32_t data = 0;
  bool user = false;
  bool last = false;
  uint64_t cycle = 0;
};

// axi4-stream sink with random tready; also measures the rate of every line
class StreamSink {
 public:
  struct Port {
    const uint8_t* tvalid;
    uint8_t* tready;
    const uint32_t* tdata;
    const uint8_t* tuser;
    const uint8_t* tlast;
  };

  // ready_clocks counts the clocks with tready high after the first beat, up
  // to and including the tlast beat
  struct LineRate {
    uint64_t beats = 0;
    uint64_t first = 0;
    uint64_t last = 0;
    uint64_t ready_clocks = 0;
    bool interrupted = false;
  };

  StreamSink(const Port& port, uint32_t seed) : port_(port), rng_(seed) {
    *port_.tready = 1;
  }

  // probability of tready low in a cycle, in percent
  void set_stall(unsigned percent) { stall_percent_ = percent; }

  // tready low in the clocks where (clock + phase) % period < low
  void set_pattern(uint32_t period, uint32_t low, uint32_t phase) {
    period_ = period;
    low_ = low;
    phase_ = phase;
  }

  // Single-clock deassertions aimed at beats: tready is lowered in the first
  // clock in which such a beat is valid, and the beat is taken in the next
  // clock unless the other patterns hold tready low there.
  enum Pulse : unsigned {
    kPulseLineFirst = 1,
    kPulseLineLast = 2,
    kPulseFrameFirst = 4,
    kPulseFrameLast = 8
  };
  unsigned pulse_at = 0;
  // lines of a frame, for the frame's last beat
  uint32_t frame_lines = 0;
  uint64_t pulses[4] = {};

  // called for every beat taken; the harness checks it against the model
  std::function<void(const StreamBeat&)> on_beat;

  uint64_t beats = 0;
  uint64_t cycle = 0;
  uint64_t protocol_errors = 0;
  std::vector<LineRate> lines;

  void before_edge() {
    cycle++;
    bool valid = *port_.tvalid != 0;
    if (valid && pulse_at && !pulsed_ && *port_.tready) {
      bool last = *port_.tlast != 0;
      bool hit[4] = {!in_line_, last, *port_.tuser != 0,
                     last && frame_lines != 0 && frame_line_ + 1 == frame_lines};
      bool any = false;
      for (int kind = 0; kind < 4; kind++) {
        if ((pulse_at >> kind & 1u) && hit[kind]) {
          pulses[kind]++;
          any = true;
        }
      }
      if (any) {
        *port_.tready = 0;
        pulsed_ = true;
      }
    }
    if (in_line_ && *port_.tready) lines.back().ready_clocks++;

    // a beat once offered must stay until taken
    if (held_ && (!valid || *port_.tdata != held_data_ ||
                  (*port_.tuser != 0) != held_user_ ||
                  (*port_.tlast != 0) != held_last_)) {
      protocol_errors++;
    }
    held_ = false;
    if (!valid) return;
    if (!*port_.tready) {
      held_ = true;
      held_data_ = *port_.tdata;
      held_user_ = *port_.tuser != 0;
      held_last_ = *port_.tlast != 0;
      return;
    }
    StreamBeat beat;
    beat.data = *port_.tdata;
    beat.user = *port_.tuser != 0;
    beat.last = *port_.tlast != 0;
    beat.cycle = cycle;
    beats++;
    pulsed_ = false;
    if (beat.user) frame_line_ = 0;
    if (beat.last) frame_line_++;
    if (!in_line_) {
      lines.push_back(LineRate());
      lines.back().first = cycle;
      in_line_ = true;
    }
    lines.back().beats++;
    lines.back().last = cycle;
    if (beat.last) in_line_ = false;
    if (on_beat) on_beat(beat);
  }

  void after_edge() {
    bool ready = stall_percent_ == 0 || (rng_() % 100) >= stall_percent_;
    if (period_ && (clock_ + phase_) % period_ < low_) ready = false;
    clock_++;
    *port_.tready = ready && !blocked;
  }

  // tready held low while set
  bool blocked = false;

  // a reset drops a beat that was offered and not taken
  void reset() {
    held_ = false;
    pulsed_ = false;
    frame_line_ = 0;
    if (in_line_) lines.back().interrupted = true;
    in_line_ = false;
  }

 private:
  Port port_;
  std::mt19937 rng_;
  unsigned stall_percent_ = 0;
  bool held_ = false;
  uint32_t held_data_ = 0;
  bool held_user_ = false;
  bool held_last_ = false;
  bool in_line_ = false;
  uint32_t period_ = 0;
  uint32_t low_ = 0;
  uint32_t phase_ = 0;
  uint64_t clock_ = 0;
  bool pulsed_ = false;
  uint32_t frame_line_ = 0;
};

}  // namespace egb

#endif
