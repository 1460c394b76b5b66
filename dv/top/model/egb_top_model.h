#ifndef EGB_TOP_MODEL_H
#define EGB_TOP_MODEL_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "egb_model.h"
#include "egb_reg_model.h"

namespace egb {

constexpr uint32_t kMapLines = 2160;
constexpr uint32_t kRespOkay = 0;

struct InBeat {
  uint32_t data = 0;
  bool user = false;
  bool last = false;
  // the HDR merge's mark, taken with the start of frame
  bool merged = false;
  // a start of frame that waits in the HDR merge for its partner: it cuts the
  // open frame and starts none
  bool held_start = false;
};

struct OutBeat {
  uint32_t data = 0;
  bool user = false;
  bool last = false;
  uint64_t frame = 0;
  uint32_t x = 0;
  uint32_t y = 0;
  uint32_t width = 0;
  // a cut model frame sends a prefix of these beats, ending with the line it
  // completes; fill marks the completion beyond the longest prefix
  bool cut = false;
  bool fill = false;
};

// block-level transaction model: frame controller, line map, zones, engine,
// tracker, model memory image, output stream and event counts
class TopModel {
 public:
  // contents of a record that was never written
  std::function<Bits256(uint64_t)> garbage;

  // every pair as the engine processes it, for the accuracy figures
  std::function<void(uint64_t frame, const Config& cfg, const PixelIn* pixels,
                     int count, uint64_t pair, const PairOut& out,
                     uint32_t gain)>
      on_pair;

  // a frame whose output was produced and whose writes were all answered
  std::function<void(uint64_t frame)> on_retire;

  // mask chain hooks: a frame taken by the controller, and the engine's end
  // of a model frame with the number of pixels it produced
  std::function<void(uint64_t frame, const FrameConfig& cfg)> on_frame_start;
  std::function<void(uint64_t frame, bool cut, uint64_t pixels)> on_engine_end;

  // model frames send their input pixels instead of the blender's output
  bool video_input = false;

  TopModel();

  // rst_n; frames in flight are dropped and the memory image is kept
  void reset();

  // inputs, in the order the block saw them
  void push_beat(const InBeat& beat);
  void push_commit(const FrameConfig& cfg, bool held);
  void on_read(uint64_t addr, uint32_t resp);
  void on_write(uint64_t addr, const Bits256& data);
  void on_write_resp(const std::vector<uint64_t>& addrs, uint32_t resp);

  // runs the model as far as its inputs allow
  void advance();

  // outputs
  std::deque<OutBeat> out;
  uint64_t events[kEvents] = {};
  std::vector<std::string> errors;
  uint64_t checked_records = 0;

  // gains after each model frame, by frame number
  std::map<uint64_t, Gain> gain_after;
  Gain current_gain() const { return tracker_.gain(); }

  // record image as the memory must hold it once all writes are answered
  Bits256 image(uint64_t addr) const;
  const std::unordered_map<uint64_t, Bits256>& written() const {
    return image_;
  }

  // state for the checks at the end of a test
  bool writes_pending() const;
  bool beats_pending() const { return !beats_.empty(); }
  uint64_t frames_started() const { return next_frame_; }
  uint64_t frames_ended() const { return frames_ended_; }
  uint64_t commits_pending() const { return commits_.size(); }
  uint64_t model_frames_checked() const { return model_frames_done_; }
  // a started frame has beats still to be put into out
  bool video_pending() const { return released_next_ < next_frame_; }
  // frame number of each started frame in this reset epoch
  uint64_t first_frame_of_epoch() const { return epoch_first_; }

 private:
  struct Pixel {
    uint32_t x = 0;
    uint32_t y = 0;
    uint32_t luma = 0;
    uint32_t chroma = 0;
    bool pad = false;
  };

  struct Frame {
    uint64_t number = 0;
    FrameConfig cfg;
    uint32_t seq = 0;
    bool bypass = false;
    bool merged = false;
    bool invalidate = false;
    bool geom_change = false;
    uint32_t zone_pending = 0;
    uint32_t zone_passed = 0;
    std::vector<Pixel> pixels;
    bool ended = false;
    bool cut = false;
    uint32_t cut_line = 0;
    // engine side
    uint64_t pairs_done = 0;
    bool engine_started = false;
    bool engine_done = false;
    std::vector<uint32_t> line_acks;
    std::vector<uint8_t> line_error;
    // output side
    std::vector<Result> results;
    std::deque<OutBeat> video;
    bool video_done = false;
  };

  struct Pending {
    enum Kind { kRead, kWrite, kResp } kind;
    uint64_t addr = 0;
    uint32_t resp = 0;
    Bits256 data{};
    std::vector<uint64_t> addrs;
  };

  struct Written {
    Frame* frame = nullptr;
    uint32_t line = 0;
    Bits256 data{};
  };

  void error(const std::string& text);
  bool step_controller();
  void start_frame(const FrameConfig& cfg, bool held, bool merged);
  void end_frame(bool cut);
  void produce(uint32_t luma, uint32_t chroma, bool pad);
  void blend(Frame& frame);
  void release();
  bool step_memory();
  bool write_record(uint64_t addr, const Bits256& data);
  void response(const std::vector<uint64_t>& addrs, uint32_t resp);
  void mark_cut_line(const Frame& frame);
  Frame* engine_frame();
  bool pairs_known(Frame& frame, uint64_t& total);
  void engine_begin(Frame& frame);
  void engine_end(Frame& frame);
  PairOut engine_pair(Frame& frame, uint64_t pair);
  PixelIn pixel_in(const Frame& frame, const Pixel& pixel) const;
  Bits256 fetch(uint64_t addr) const;

  // controller state
  enum class Phase { kIdle, kLine, kDropLong, kDone, kDoneDropLong };
  std::deque<InBeat> beats_;
  std::deque<std::pair<FrameConfig, bool>> commits_;
  Phase phase_ = Phase::kIdle;
  bool open_ = false;
  bool extra_seen_ = false;
  uint32_t x_ = 0;
  uint32_t y_ = 0;
  uint32_t seq_ = 0;
  uint64_t next_frame_ = 0;
  uint64_t frames_ended_ = 0;
  uint64_t released_next_ = 0;
  uint64_t epoch_first_ = 0;
  bool first_model_ = true;
  bool last_bypass_ = false;
  FrameConfig last_model_cfg_;
  bool last_model_merged_ = false;
  uint32_t zone_carry_ = 0;
  std::deque<Frame> frames_;

  // engine and memory state
  std::deque<Pending> pending_;
  std::unordered_map<uint64_t, uint32_t> read_resp_;
  std::unordered_map<uint64_t, Bits256> image_;
  std::unordered_map<uint64_t, Written> in_flight_;
  std::vector<uint8_t> map_;
  uint64_t last_invalidate_ = 0;
  TrackerModel tracker_;
  Gain frame_gain_;
  uint64_t model_frames_done_ = 0;
};

Bits256 words_to_bits(const uint32_t* words);
std::string bits_hex(const Bits256& bits);

}  // namespace egb

#endif
