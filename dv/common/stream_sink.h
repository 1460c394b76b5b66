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

  // called for every beat taken; the harness checks it against the model
  std::function<void(const StreamBeat&)> on_beat;

  uint64_t beats = 0;
  uint64_t cycle = 0;
  uint64_t protocol_errors = 0;
  std::vector<LineRate> lines;

  void before_edge() {
    cycle++;
    bool valid = *port_.tvalid != 0;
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
    *port_.tready = ready && !blocked;
  }

  // tready held low while set
  bool blocked = false;

  // a reset drops a beat that was offered and not taken
  void reset() {
    held_ = false;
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
};

}  // namespace egb

#endif
