#include "egb_top_model.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "egb_denoise_model.h"
#include "egb_mask_model.h"

namespace egb {

Bits256 words_to_bits(const uint32_t* words) {
  Bits256 bits{};
  for (int index = 0; index < 4; index++) {
    bits[index] = static_cast<uint64_t>(words[2 * index]) |
                  (static_cast<uint64_t>(words[2 * index + 1]) << 32);
  }
  return bits;
}

std::string bits_hex(const Bits256& bits) {
  char text[80];
  std::snprintf(text, sizeof text, "%016llx_%016llx_%016llx_%016llx",
                static_cast<unsigned long long>(bits[3]),
                static_cast<unsigned long long>(bits[2]),
                static_cast<unsigned long long>(bits[1]),
                static_cast<unsigned long long>(bits[0]));
  return text;
}

TopModel::TopModel() {
  garbage = [](uint64_t) { return Bits256{}; };
  reset();
}

void TopModel::reset() {
  beats_.clear();
  commits_.clear();
  frames_.clear();
  pending_.clear();
  in_flight_.clear();
  out.clear();
  for (uint64_t& count : events) count = 0;
  phase_ = Phase::kIdle;
  open_ = false;
  extra_seen_ = false;
  x_ = 0;
  y_ = 0;
  seq_ = 0;
  epoch_first_ = next_frame_;
  released_next_ = next_frame_;
  first_model_ = true;
  last_bypass_ = false;
  last_model_merged_ = false;
  zone_carry_ = 0;
  map_.assign(kMapLines, 1);
  last_invalidate_ = next_frame_;
  tracker_.reset();
}

void TopModel::error(const std::string& text) {
  if (errors.size() < 200) errors.push_back(text);
}

void TopModel::push_beat(const InBeat& beat) { beats_.push_back(beat); }

void TopModel::push_commit(const FrameConfig& cfg, bool held) {
  commits_.emplace_back(cfg, held);
}

void TopModel::on_read(uint64_t addr, uint32_t resp) {
  Pending item;
  item.kind = Pending::kRead;
  item.addr = addr;
  item.resp = resp;
  pending_.push_back(item);
}

void TopModel::on_write(uint64_t addr, const Bits256& data) {
  Pending item;
  item.kind = Pending::kWrite;
  item.addr = addr;
  item.data = data;
  pending_.push_back(item);
}

void TopModel::on_write_resp(const std::vector<uint64_t>& addrs,
                             uint32_t resp) {
  Pending item;
  item.kind = Pending::kResp;
  item.addrs = addrs;
  item.resp = resp;
  pending_.push_back(item);
}

void TopModel::advance() {
  bool progress = true;
  while (progress) {
    progress = false;
    while (step_controller()) progress = true;
    while (step_memory()) progress = true;
    Frame* frame = engine_frame();
    uint64_t total = 0;
    if (frame && frame->engine_started && pairs_known(*frame, total) &&
        frame->pairs_done == total) {
      engine_end(*frame);
      progress = true;
    }
  }
  release();
  // retire frames that have nothing left to answer
  while (!frames_.empty()) {
    Frame& front = frames_.front();
    if (!front.ended || (!front.bypass && !front.engine_done)) break;
    bool waiting = false;
    for (const auto& item : in_flight_) {
      if (item.second.frame == &front) waiting = true;
    }
    if (waiting) break;
    if (on_retire) on_retire(front.number);
    frames_.pop_front();
  }
}

bool TopModel::writes_pending() const {
  if (!pending_.empty() || !in_flight_.empty()) return true;
  for (const Frame& frame : frames_) {
    if (!frame.bypass && !frame.engine_done) return true;
  }
  return false;
}

// frame controller

bool TopModel::step_controller() {
  if (beats_.empty()) return false;
  InBeat beat = beats_.front();
  if (beat.held_start) {
    beats_.pop_front();
    if (open_) {
      events[kEvCutFrame]++;
      end_frame(true);
      phase_ = Phase::kIdle;
    }
    return true;
  }
  if (beat.user) {
    if (commits_.empty()) return false;
    beats_.pop_front();
    if (open_) {
      events[kEvCutFrame]++;
      end_frame(true);
    }
    auto commit = commits_.front();
    commits_.pop_front();
    start_frame(commit.first, commit.second, beat.merged);
    phase_ = Phase::kLine;
    x_ = 0;
    y_ = 0;
  } else {
    beats_.pop_front();
    switch (phase_) {
      case Phase::kIdle:
        return true;
      case Phase::kDone:
        if (!extra_seen_) {
          extra_seen_ = true;
          events[kEvExtraLine]++;
        }
        return true;
      case Phase::kDoneDropLong:
        if (beat.last) phase_ = Phase::kDone;
        return true;
      case Phase::kDropLong:
        if (beat.last) phase_ = Phase::kLine;
        return true;
      case Phase::kLine:
        break;
    }
  }

  const Frame& frame = frames_.back();
  uint32_t width = frame.cfg.engine.width;
  uint32_t height = frame.cfg.engine.height;
  produce(beat.data & 0x3FF, (beat.data >> 10) & 0x3FF, false);
  bool end_of_line = x_ == width - 1;
  if (!end_of_line && beat.last) {
    events[kEvShortLine]++;
    while (x_ < width - 1) {
      x_++;
      produce(kVoidLuma, kVoidChroma, true);
    }
    end_of_line = true;
  } else if (end_of_line && !beat.last) {
    events[kEvLongLine]++;
  }
  if (!end_of_line) {
    x_++;
    return true;
  }
  bool long_line = !beat.last;
  bool last_line = y_ == height - 1;
  x_ = 0;
  y_++;
  if (last_line) {
    end_frame(false);
    phase_ = long_line ? Phase::kDoneDropLong : Phase::kDone;
  } else {
    phase_ = long_line ? Phase::kDropLong : Phase::kLine;
  }
  return true;
}

void TopModel::start_frame(const FrameConfig& cfg, bool held, bool merged) {
  (void)held;
  events[kEvFrameStart]++;
  Frame frame;
  frame.number = next_frame_++;
  frame.cfg = cfg;
  frame.seq = seq_;
  frame.cfg.engine.seq = seq_;
  seq_ = (seq_ + 1) & 0xFF;
  frame.bypass = cfg.bypass;
  frame.merged = merged;
  if (!frame.bypass) {
    const Config& now = cfg.engine;
    const Config& before = last_model_cfg_.engine;
    bool geometry = now.width != before.width ||
                    now.height != before.height ||
                    cfg.model_base != last_model_cfg_.model_base;
    frame.geom_change = first_model_ || last_bypass_ || geometry;
    frame.invalidate = frame.geom_change || cfg.model_reset ||
                       now.color != before.color || merged != last_model_merged_;
    frame.zone_pending = zone_carry_ | cfg.zone_reset;
    first_model_ = false;
    last_model_cfg_ = cfg;
    last_model_merged_ = merged;
  } else {
    zone_carry_ |= cfg.zone_reset;
  }
  last_bypass_ = frame.bypass;
  frame.line_acks.assign(cfg.engine.height, 0);
  frame.line_error.assign(cfg.engine.height, 0);
  frames_.push_back(frame);
  if (on_frame_start) on_frame_start(frame.number, frame.cfg);
  open_ = true;
  extra_seen_ = false;
}

void TopModel::produce(uint32_t luma, uint32_t chroma, bool pad) {
  Frame& frame = frames_.back();
  uint32_t width = frame.cfg.engine.width;
  uint32_t height = frame.cfg.engine.height;
  Pixel pixel;
  pixel.x = x_;
  pixel.y = y_;
  pixel.luma = luma;
  pixel.chroma = chroma;
  pixel.pad = pad;
  frame.pixels.push_back(pixel);

  if (frame.bypass || video_input) {
    OutBeat beat;
    beat.data = (luma & 0x3FF) | ((chroma & 0x3FF) << 10);
    beat.user = x_ == 0 && y_ == 0;
    beat.last = x_ == width - 1;
    beat.frame = frame.number;
    beat.x = x_;
    beat.y = y_;
    beat.width = width;
    frame.video.push_back(beat);
  }

  if (x_ == width - 1 && !frame.bypass) {
    for (int zone = 0; zone < kZones; zone++) {
      const Zone& rect = frame.cfg.zone[zone];
      uint32_t last = rect.y1 < height - 1 ? rect.y1 : height - 1;
      if (rect.enable && y_ == last) frame.zone_passed |= 1u << zone;
    }
  }
}

void TopModel::end_frame(bool cut) {
  Frame& frame = frames_.back();
  uint32_t width = frame.cfg.engine.width;
  frame.ended = true;
  frame.cut = cut;
  open_ = false;
  frames_ended_++;
  bool input_video = frame.bypass || video_input;
  if (cut) {
    const Pixel& last = frame.pixels.back();
    frame.cut_line = last.x == width - 1 ? last.y + 1 : last.y;
    for (uint32_t x = last.x + 1; x < width && input_video; x++) {
      OutBeat beat;
      beat.data = kVoidLuma | (kVoidChroma << 10);
      beat.last = x == width - 1;
      beat.frame = frame.number;
      beat.x = x;
      beat.y = last.y;
      beat.width = width;
      frame.video.push_back(beat);
    }
  }
  if (input_video) frame.video_done = true;
  if (!frame.bypass) zone_carry_ = frame.zone_pending & ~frame.zone_passed;
  mark_cut_line(frame);
}

// engine, writeback and memory

TopModel::Frame* TopModel::engine_frame() {
  for (Frame& frame : frames_) {
    if (!frame.bypass && !frame.engine_done) return &frame;
  }
  return nullptr;
}

bool TopModel::pairs_known(Frame& frame, uint64_t& total) {
  if (!frame.ended) return false;
  total = (frame.pixels.size() + 1) / 2;
  return true;
}

Bits256 TopModel::fetch(uint64_t addr) const {
  auto found = image_.find(addr);
  if (found != image_.end()) return found->second;
  return garbage(addr);
}

Bits256 TopModel::image(uint64_t addr) const { return fetch(addr); }

void TopModel::engine_begin(Frame& frame) {
  frame.engine_started = true;
  if (frame.invalidate) {
    map_.assign(kMapLines, 1);
    last_invalidate_ = frame.number;
  }
  tracker_.begin_frame(frame.cfg.engine);
}

PixelIn TopModel::pixel_in(const Frame& frame, const Pixel& pixel) const {
  const Config& cfg = frame.cfg.engine;
  PixelIn in;
  in.luma = pixel.luma;
  in.chroma = pixel.chroma;
  in.pad = pixel.pad;
  in.x = pixel.x;
  in.line = pixel.y;
  in.sof = pixel.x == 0 && pixel.y == 0;
  in.eol = pixel.x == cfg.width - 1;
  in.eof = in.eol && pixel.y == cfg.height - 1;
  in.parity = frame.seq & 1;
  uint32_t hit = 0;
  bool freeze = false;
  for (int zone = 0; zone < kZones; zone++) {
    const Zone& rect = frame.cfg.zone[zone];
    if (rect.enable && rect.x0 <= pixel.x && pixel.x <= rect.x1 &&
        rect.y0 <= pixel.y && pixel.y <= rect.y1) {
      hit |= 1u << zone;
      if (rect.freeze) freeze = true;
    }
  }
  in.zone_hit = hit;
  in.freeze = freeze;
  in.init = map_[pixel.y] || (hit & frame.zone_pending) != 0;
  return in;
}

PairOut TopModel::engine_pair(Frame& frame, uint64_t pair) {
  const Config& cfg = frame.cfg.engine;
  uint64_t addr = frame.cfg.model_base + 32 * pair;
  Record fetched = unpack(fetch(addr));
  auto resp = read_resp_.find(addr);
  bool err = resp != read_resp_.end() && resp->second != kRespOkay;
  const Pixel& even = frame.pixels[2 * pair];
  uint32_t gain = gain_for_line(frame_gain_, even.y);
  PairOut result;
  if (2 * pair + 1 < frame.pixels.size()) {
    PixelIn pixels[2] = {pixel_in(frame, even),
                         pixel_in(frame, frame.pixels[2 * pair + 1])};
    // the hooks see the pair initialized as the engine initializes it
    if (init_for_line(frame_gain_, even.y)) pixels[0].init = true;
    result = process_pair(cfg, pixels, fetched, err, frame_gain_);
    frame.results.push_back(result.res[0]);
    frame.results.push_back(result.res[1]);
    tracker_.feed(result.trk[0]);
    tracker_.feed(result.trk[1]);
    if (on_pair) on_pair(frame.number, cfg, pixels, 2, pair, result, gain);
  } else {
    PixelIn pixel = pixel_in(frame, even);
    if (init_for_line(frame_gain_, even.y)) pixel.init = true;
    result = process_half_pair(cfg, pixel, fetched, err, frame_gain_);
    frame.results.push_back(result.res[0]);
    tracker_.feed(result.trk[0]);
    if (on_pair) on_pair(frame.number, cfg, &pixel, 1, pair, result, gain);
  }
  if (result.read_error) events[kEvReadError]++;
  return result;
}

void TopModel::engine_end(Frame& frame) {
  if (frame.cut) {
    PixelIn marker;
    marker.parity = frame.seq & 1;
    marker.line = frame.cut_line;
    tracker_.feed(cut_sample(marker));
  }
  frame.engine_done = true;
  if (!video_input) blend(frame);
  if (on_engine_end) on_engine_end(frame.number, frame.cut, frame.pixels.size());
  gain_after[frame.number] = tracker_.gain();
  model_frames_done_++;
}

// output video

// shadow classes, morphology and blender of a model frame. A cut frame gets
// the beats of the most classes the chain can pass before its marker, since
// the shadow classifier holds W + 1 pixels and the morphology its window.
void TopModel::blend(Frame& frame) {
  const FrameConfig& cfg = frame.cfg;
  uint32_t width = cfg.engine.width;
  uint32_t height = cfg.engine.height;
  uint64_t total = static_cast<uint64_t>(width) * height;
  uint64_t received = frame.results.size();
  frame.video_done = true;

  std::vector<ShadowInput> pixels(total);
  std::vector<uint8_t> near(received, 0);
  for (uint64_t n = 0; n < received && n < total; n++) {
    const Result& result = frame.results[n];
    ShadowInput& pixel = pixels[n];
    pixel.pad = result.pad;
    pixel.fg = result.fg && !result.pad;
    pixel.luma = result.luma;
    pixel.chroma = result.chroma;
    pixel.mu_rank0 = result.mu_rank0;
    pixel.cmu = n % width % 2 ? result.cmu_cr : result.cmu_cb;
    near[n] = result.near_rank0;
  }
  uint32_t k = cfg.morph_5x5 ? 5 : 3;
  std::vector<uint8_t> classes = mask_classes(morph_input(cfg, pixels), width, height, k);
  if (frame.cut) {
    uint64_t shadow_sent = received > width + 1 ? received - width - 1 : 0;
    uint64_t reach = sendable_pixels(width, height, k, shadow_sent);
    classes.resize(std::min(reach, shadow_sent));
  }

  DenoiseConfig blend_cfg;
  blend_cfg.width = width;
  blend_cfg.height = height;
  blend_cfg.color = cfg.engine.color;
  blend_cfg.strength = cfg.denoise_strength;
  DenoiseFrame sent = denoise_frame(blend_cfg, frame.results, near, classes, frame.cut);
  if (!sent.error.empty()) {
    error("frame " + std::to_string(frame.number) + ": blender model: " + sent.error);
    return;
  }
  for (uint64_t index = 0; index < sent.beats.size(); index++) {
    const BlendBeat& video = sent.beats[index];
    OutBeat beat;
    beat.data = (video.luma & 0x3FF) | ((video.chroma & 0x3FF) << 10);
    beat.user = video.user;
    beat.last = video.last;
    beat.frame = frame.number;
    beat.x = static_cast<uint32_t>(index % width);
    beat.y = static_cast<uint32_t>(index / width);
    beat.width = width;
    beat.cut = frame.cut;
    beat.fill = video.fill;
    frame.video.push_back(beat);
  }
}

// beats go out in frame order, whichever frame's output was formed first
void TopModel::release() {
  for (Frame& frame : frames_) {
    if (frame.number < released_next_) continue;
    while (!frame.video.empty()) {
      out.push_back(frame.video.front());
      frame.video.pop_front();
    }
    if (!frame.video_done) break;
    released_next_ = frame.number + 1;
  }
}

bool TopModel::write_record(uint64_t addr, const Bits256& data) {
  Frame* frame = engine_frame();
  if (!frame) return false;
  uint64_t total = 0;
  bool known = pairs_known(*frame, total);
  uint64_t pair = frame->pairs_done;
  if (known && pair >= total) return false;
  if (!known && 2 * pair + 1 >= frame->pixels.size()) return false;
  if (!frame->engine_started) {
    frame_gain_ = tracker_.gain();
    engine_begin(*frame);
  }

  PairOut result = engine_pair(*frame, pair);
  Bits256 expected = pack(result.rec);
  uint64_t expected_addr = frame->cfg.model_base + 32 * pair;
  uint32_t line = frame->pixels[2 * pair].y;
  frame->pairs_done++;
  checked_records++;
  if (addr != expected_addr || data != expected) {
    std::ostringstream text;
    text << "frame " << frame->number << " pair " << pair << " (line " << line
         << " x " << frame->pixels[2 * pair].x << "): write of 0x" << std::hex
         << addr << " expected 0x" << expected_addr << std::dec
         << "\n  seen     " << bits_hex(data) << "\n  expected "
         << bits_hex(expected);
    error(text.str());
  }
  auto earlier = in_flight_.find(addr);
  if (earlier != in_flight_.end()) {
    std::ostringstream text;
    text << "frame " << frame->number << " wrote 0x" << std::hex << addr << std::dec
         << " before the write of frame " << earlier->second.frame->number
         << " to it was answered";
    error(text.str());
  }
  Written written;
  written.frame = frame;
  written.line = line;
  written.data = expected;
  in_flight_[addr] = written;
  return true;
}

void TopModel::response(const std::vector<uint64_t>& addrs, uint32_t resp) {
  if (resp != kRespOkay) events[kEvWriteError]++;
  for (uint64_t addr : addrs) {
    auto found = in_flight_.find(addr);
    if (found == in_flight_.end()) {
      std::ostringstream text;
      text << "write response for 0x" << std::hex << addr
           << " that the model did not expect";
      error(text.str());
      continue;
    }
    Written written = found->second;
    in_flight_.erase(found);
    Frame& frame = *written.frame;
    if (resp == kRespOkay) {
      image_[addr] = written.data;
    } else {
      frame.line_error[written.line] = 1;
    }
    frame.line_acks[written.line]++;
    if (frame.line_acks[written.line] == frame.cfg.engine.width / 2) {
      if (frame.line_error[written.line]) {
        map_[written.line] = 1;
      } else if (frame.number >= last_invalidate_) {
        map_[written.line] = 0;
      }
    }
    if (resp != kRespOkay) mark_cut_line(frame);
  }
}

// The line a frame was cut in is reported only when a write of one of its
// records failed, and then with error. The error can come before or after the
// cut.
void TopModel::mark_cut_line(const Frame& frame) {
  if (frame.bypass || !frame.cut) return;
  if (frame.cut_line >= frame.line_error.size()) return;
  if (frame.line_error[frame.cut_line]) map_[frame.cut_line] = 1;
}

bool TopModel::step_memory() {
  if (pending_.empty()) return false;
  Pending& item = pending_.front();
  switch (item.kind) {
    case Pending::kRead:
      // memory shows a write only from its response on, so this read was stale
      if (in_flight_.count(item.addr)) {
        std::ostringstream text;
        text << "read of 0x" << std::hex << item.addr << std::dec
             << " before the write of frame " << in_flight_[item.addr].frame->number
             << " to it was answered";
        error(text.str());
      }
      read_resp_[item.addr] = item.resp;
      break;
    case Pending::kWrite:
      if (!write_record(item.addr, item.data)) return false;
      break;
    case Pending::kResp:
      response(item.addrs, item.resp);
      break;
  }
  pending_.pop_front();
  return true;
}

}  // namespace egb
