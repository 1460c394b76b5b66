#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtb_dma_top.h"
#include "axi_mem.h"
#include "verilated.h"

namespace {

constexpr int REC_BYTES = 32;
constexpr int REC_WORDS = 8;
constexpr int BEAT_WORDS = 16;

using Record = std::array<uint32_t, REC_WORDS>;

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

// contents a frame writes to a record, and what memory holds before any write
Record written_record(uint64_t frame_uid, uint64_t index) {
  Record r;
  for (int w = 0; w < REC_WORDS; w++) r[w] = uint32_t(mix((frame_uid << 32) ^ (index << 4) ^ uint64_t(w)));
  return r;
}
uint8_t initial_byte(uint64_t address) { return uint8_t(mix(address ^ 0x5A5A000000000000ull)); }

std::string hexrec(const Record& r) {
  char buf[80];
  std::snprintf(buf, sizeof buf, "%08x..%08x", r[REC_WORDS - 1], r[0]);
  return buf;
}

struct FrameSpec {
  int width = 64;
  int height = 32;
  uint64_t base = 0x100000;
  long cut_after = -1;  // records popped before the cut, -1 for a whole frame
  int bypass_before = 0;  // bypass frames between this frame and the one before
};

struct CaseSpec {
  std::string name;
  std::vector<FrameSpec> frames;
  axi_mem::Config mem;
  double pop_probability = 0.8;
  int gap_min = 2;
  int gap_max = 40;
  int start_lead_max = 2;
  int engine_latency = 24;
  long reset_at_pop = -1;  // total pops before a reset in mid-traffic
  int seq_first = 0;       // sequence number of the first frame after reset
  int cut_lag = -1;        // clocks from the next start to the cut marker, -1 for either order
  int lead_frame = -1;     // frame that must issue its first read before the B of lead_burst
  long lead_burst = -1;
  bool measure_rate = false;
  uint64_t cycle_limit = 2000000;
};

enum class WriteState : uint8_t { none, data, okay, error };

struct Frame {
  FrameSpec spec;
  uint64_t uid = 0;
  int seq = 0;
  int parity = 0;
  bool geom_change = false;
  bool invalidate = false;
  long records = 0;
  long per_line = 0;
  bool started = false;
  bool cut = false;
  bool cut_sent = false;
  long popped = 0;
  long sent = 0;
  long read_next = 0;
  int start_lead = 0;
  bool half_pair_end = false;
  long write_next = 0;
  long acked = 0;
  bool end_sent = false;
  bool closed_seen = false;
  bool reset_cut = false;
  std::vector<int8_t> read_error;  // -1 not read yet
  std::vector<WriteState> write_state;
  std::vector<uint64_t> ack_cycle;
  std::vector<uint8_t> line_reported;
  long lines_reported = 0;
  uint64_t start_cycle = 0;
  uint64_t first_pop_cycle = 0;
  uint64_t line1_pop_cycle = 0;
  uint64_t last_pop_cycle = 0;

  long write_total() const { return cut ? spec.cut_after : records; }
  long whole_lines() const {
    if (!cut) return spec.height;
    return (half_pair_end ? write_total() - 1 : write_total()) / per_line;
  }
  // the line in which a cut frame was cut, if the frame wrote records of it
  long cut_line() const {
    long line = whole_lines();
    return cut && line * per_line < write_total() ? line : -1;
  }
  // a failed burst with records of the cut line reports that line with error
  bool cut_line_failed() const {
    long line = cut_line();
    if (line < 0) return false;
    for (long k = line * per_line; k < write_total(); k++) {
      if (write_state[k] == WriteState::error) return true;
    }
    return false;
  }
  long lines_expected() const { return whole_lines() + (!reset_cut && cut_line_failed() ? 1 : 0); }
  uint64_t address(long k) const { return spec.base + uint64_t(k) * REC_BYTES; }
  bool holds(uint64_t a) const { return a >= spec.base && a < address(records); }
};

struct WbSlot {
  uint64_t due = 0;
  bool cut = false;
  bool sof = false;
  bool eol = false;
  bool eof = false;
  int parity = 0;
  int line = 0;
  Record rec{};
};

struct Stats {
  long checks = 0;
  long errors = 0;
};

class Bench {
 public:
  Bench(Vtb_dma_top* top, const CaseSpec& spec, int credits, FILE* cases)
      : top_(top), spec_(spec), credits_max_(credits), cases_(cases), rng_(spec.mem.seed * 7919 + 11) {
    mem_.reset(new axi_mem::AxiMem(spec.mem));
    mem_->uninit = initial_byte;
    hook_memory();
  }

  Stats run();

 private:
  Vtb_dma_top* top_;
  CaseSpec spec_;
  int credits_max_;
  FILE* cases_;
  std::mt19937_64 rng_;
  std::unique_ptr<axi_mem::AxiMem> mem_;
  Stats stats_;
  uint64_t cycle_ = 0;
  uint64_t uid_next_ = 1;

  std::vector<Frame> frames_;
  size_t next_spec_ = 0;
  int epoch_first_ = 0;   // first frame after the last reset
  int read_frame_ = 0;    // frame the fetch reads
  int pop_frame_ = 0;     // frame the engine issues
  int write_frame_ = 0;   // frame the writeback writes
  int credits_ = 0;
  long total_pops_ = 0;
  bool reset_done_ = false;
  uint64_t last_pop_ask_ = 0;
  uint64_t start_due_ = 0;
  bool start_pending_ = false;
  bool start_prev_cut_ = false;
  uint64_t cut_due_ = 0;
  bool cut_pending_ = false;
  std::vector<WbSlot> wb_queue_;
  std::unordered_map<uint64_t, Record> acked_;
  std::unordered_map<uint64_t, int> pending_writes_;
  std::map<uint64_t, std::pair<int, long>> read_bursts_;   // burst number to frame, first record
  std::map<uint64_t, std::vector<std::pair<int, long>>> write_bursts_;
  long write_error_events_ = 0;
  long write_error_bursts_ = 0;
  long write_errors_lost_ = 0;
  bool write_error_due_ = false;
  long fence_bound_reads_ = 0;

  // drive state for the next cycle
  bool in_start_ = false;
  bool in_prev_cut_ = false;
  int in_start_frame_ = 0;
  bool in_ready_ = false;
  bool in_cut_ = false;
  bool in_snap_load_ = false;
  int in_snap_frame_ = 0;
  WbSlot in_wb_{};
  bool in_wb_valid_ = false;

  void check(bool ok, const std::string& what) {
    stats_.checks++;
    if (ok) return;
    stats_.errors++;
    static const long print_limit = std::getenv("DMA_ERROR_LIMIT") ? std::atol(std::getenv("DMA_ERROR_LIMIT")) : 30;
    if (stats_.errors <= print_limit)
      std::fprintf(stderr, "ERROR [%s] cycle %" PRIu64 ": %s\n", spec_.name.c_str(), cycle_, what.c_str());
    if (stats_.errors <= 3 && cases_)
      std::fprintf(cases_, "[dma verifier] case %s, cycle %" PRIu64 ": %s\n", spec_.name.c_str(), cycle_,
                   what.c_str());
  }

  Record expected_content(uint64_t address) const {
    auto it = acked_.find(address);
    if (it != acked_.end()) return it->second;
    Record r;
    for (int w = 0; w < REC_WORDS; w++) {
      uint32_t v = 0;
      for (int b = 0; b < 4; b++) v |= uint32_t(initial_byte(address + 4 * w + b)) << (8 * b);
      r[w] = v;
    }
    return r;
  }

  void hook_memory();
  void on_ar(const axi_mem::Burst& b);
  void on_r(const axi_mem::Burst& b, uint32_t beat, uint32_t resp);
  void on_w(const axi_mem::Burst& b, uint32_t beat, uint64_t addr, const uint32_t* data, uint64_t strb);
  void on_b(const axi_mem::Burst& b, uint32_t resp);

  void start_frame();
  void drive();
  void sample();
  void monitor_fence();
  long acked_lines(const Frame& fr) const;
  bool closed(const Frame& fr) const;
  bool all_closed() const;
  void do_reset(int cycles);
  bool finished() const;
  void final_checks();
  void report_rate() const;
};

void Bench::hook_memory() {
  mem_->on_ar = [this](const axi_mem::Burst& b, uint64_t) { on_ar(b); };
  mem_->on_r_beat = [this](const axi_mem::Burst& b, uint32_t beat, uint64_t, const uint32_t*, uint32_t resp,
                           bool, uint64_t) { on_r(b, beat, resp); };
  mem_->on_w_beat = [this](const axi_mem::Burst& b, uint32_t beat, uint64_t addr, const uint32_t* data,
                           uint64_t strb, bool, uint64_t) { on_w(b, beat, addr, data, strb); };
  mem_->on_b = [this](const axi_mem::Burst& b, uint32_t resp, uint64_t) { on_b(b, resp); };
}

// read burst: address order, read once, fence
void Bench::on_ar(const axi_mem::Burst& b) {
  char text[200];
  int current = read_frame_;
  auto fits = [&](int i) {
    if (i >= int(frames_.size())) return false;
    const Frame& fr = frames_[i];
    return fr.started && fr.read_next < fr.records && fr.holds(b.addr) &&
           (b.addr - fr.spec.base) / REC_BYTES == uint64_t(fr.read_next);
  };
  int f = -1;
  bool current_cut = current < int(frames_.size()) && frames_[current].cut_sent;
  if (current_cut && fits(current + 1)) f = current + 1;
  else if (fits(current)) f = current;
  else if (fits(current + 1)) f = current + 1;
  if (f < 0) {
    std::snprintf(text, sizeof text, "read burst at 0x%" PRIx64 " len %u is not the next read of any frame",
                  b.addr, b.len);
    check(false, text);
    return;
  }
  read_frame_ = f;
  Frame& fr = frames_[f];
  long first = fr.read_next;
  long count = long(b.len + 1) * 2;
  long last = std::min(fr.records, first + count) - 1;
  check(first + count <= fr.records + 1, "read burst runs past the end of the frame");
  fr.read_next = last + 1;
  read_bursts_[b.number] = {f, first};
  if (std::getenv("DMA_TRACE")) std::fprintf(stderr, "trace %" PRIu64 " AR frame %d record %ld addr 0x%" PRIx64 " len %u\n", cycle_, f, first, b.addr, b.len);

  // no write of an earlier frame to these records may be outstanding
  for (long k = first; k <= last; k++) {
    uint64_t a = fr.address(k);
    auto it = pending_writes_.find(a);
    if (it != pending_writes_.end() && it->second > 0) {
      std::snprintf(text, sizeof text,
                    "fence overtaken: frame %d reads record %ld (0x%" PRIx64 ") with a write outstanding", f, k, a);
      check(false, text);
      break;
    }
  }

  // records the previous frame still has to write
  if (f > epoch_first_) {
    const Frame& prev = frames_[f - 1];
    bool prev_closed = prev.end_sent && prev.acked == prev.sent;
    if (fr.geom_change) {
      std::snprintf(text, sizeof text, "frame %d read at record %ld after a geometry change before frame %d closed",
                    f, first, f - 1);
      check(prev_closed, text);
    } else {
      long last_line = last / fr.per_line;
      std::snprintf(text, sizeof text,
                    "frame %d read records %ld..%ld (up to line %ld) with only %ld lines of frame %d acknowledged", f,
                    first, last, last_line, acked_lines(prev), f - 1);
      check(prev_closed || acked_lines(prev) > last_line, text);
      // reads issued soon after the B they waited for show that the fence held them
      uint64_t latest = 0;
      for (long k = first; k <= last; k++) {
        uint64_t a = fr.address(k);
        if (!prev.holds(a)) continue;
        long j = long((a - prev.spec.base) / REC_BYTES);
        latest = std::max(latest, prev.ack_cycle[j]);
      }
      if (latest > 0 && cycle_ - latest <= 32) fence_bound_reads_++;
      for (long k = first; k <= last; k++) {
        uint64_t a = fr.address(k);
        if (!prev.holds(a)) continue;
        long j = long((a - prev.spec.base) / REC_BYTES);
        bool written_by_prev = !prev.end_sent || j < prev.write_total();
        bool done = j < long(prev.write_state.size()) &&
                    (prev.write_state[j] == WriteState::okay || prev.write_state[j] == WriteState::error);
        if (written_by_prev && !done) {
          std::snprintf(text, sizeof text,
                        "fence overtaken: frame %d reads record %ld before frame %d's write of it has its B", f, k,
                        f - 1);
          check(false, text);
          break;
        }
      }
    }
  }
}

void Bench::on_r(const axi_mem::Burst& b, uint32_t beat, uint32_t resp) {
  auto it = read_bursts_.find(b.number);
  if (it == read_bursts_.end()) return;
  Frame& fr = frames_[it->second.first];
  for (int half = 0; half < 2; half++) {
    long k = it->second.second + long(beat) * 2 + half;
    if (k >= fr.records) continue;
    fr.read_error[k] = resp != axi_mem::RESP_OKAY;
  }
}

// write beats: address order, written once, contents from the engine
void Bench::on_w(const axi_mem::Burst& b, uint32_t beat, uint64_t addr, const uint32_t* data, uint64_t strb) {
  char text[200];
  for (int half = 0; half < 2; half++) {
    uint64_t mask = 0xFFFFFFFFull << (32 * half);
    if ((strb & mask) == 0) continue;
    uint64_t a = (addr & ~uint64_t(63)) + 32 * half;
    if (strb != ~uint64_t(0)) {
      std::snprintf(text, sizeof text, "beat at 0x%" PRIx64 " has strobes %016" PRIx64 ", only a frame's last half beat may",
                    addr, strb);
      check(strb == 0xFFFFFFFFull, text);
    }
    int f = write_frame_;
    auto fits = [&](int i) {
      const Frame& fr = frames_[i];
      return fr.started && fr.holds(a) && (a - fr.spec.base) / REC_BYTES == uint64_t(fr.write_next);
    };
    if (f < int(frames_.size()) && !fits(f) && f + 1 < int(frames_.size()) && fits(f + 1)) f++;
    if (f >= int(frames_.size()) || !fits(f)) {
      std::snprintf(text, sizeof text, "write of 0x%" PRIx64 " (burst 0x%" PRIx64 " beat %u) is not the next write",
                    a, b.addr, beat);
      check(false, text);
      continue;
    }
    if (f != write_frame_) {
      const Frame& prev = frames_[write_frame_];
      check(prev.write_next == prev.write_total() || (prev.cut && prev.write_next == prev.spec.cut_after),
            "writes of a new frame begin before the previous frame was written");
    }
    write_frame_ = f;
    Frame& fr = frames_[f];
    long k = fr.write_next++;
    std::snprintf(text, sizeof text, "frame %d record %ld written before the engine sent it", f, k);
    check(k < fr.sent, text);
    Record got;
    for (int w = 0; w < REC_WORDS; w++) got[w] = data[half * REC_WORDS + w];
    Record want = written_record(fr.uid, k);
    std::snprintf(text, sizeof text, "frame %d record %ld written as %s, expected %s", f, k, hexrec(got).c_str(),
                  hexrec(want).c_str());
    check(got == want, text);
    if (strb == 0xFFFFFFFFull) {
      std::snprintf(text, sizeof text, "frame %d record %ld written as a half beat but is not the frame's last", f, k);
      check(fr.spec.cut_after < 0 ? k == fr.records - 1 : k == fr.spec.cut_after - 1, text);
    }
    fr.write_state[k] = WriteState::data;
    write_bursts_[b.number].push_back({f, k});
  }
}

void Bench::on_b(const axi_mem::Burst& b, uint32_t resp) {
  if (spec_.lead_frame >= 0 && b.number == uint64_t(spec_.lead_burst)) {
    char text[200];
    bool read = spec_.lead_frame < int(frames_.size()) && frames_[spec_.lead_frame].read_next > 0;
    std::snprintf(text, sizeof text, "frame %d issued no read before the B of write burst %ld", spec_.lead_frame,
                  spec_.lead_burst);
    check(read, text);
  }
  auto it = write_bursts_.find(b.number);
  if (resp != axi_mem::RESP_OKAY) {
    write_error_bursts_++;
    write_error_due_ = true;
  }
  if (it == write_bursts_.end()) return;
  for (auto& fk : it->second) {
    Frame& fr = frames_[fk.first];
    long k = fk.second;
    uint64_t a = fr.address(k);
    fr.write_state[k] = resp == axi_mem::RESP_OKAY ? WriteState::okay : WriteState::error;
    fr.ack_cycle[k] = cycle_;
    fr.acked++;
    if (resp == axi_mem::RESP_OKAY) acked_[a] = written_record(fr.uid, k);
    if (--pending_writes_[a] == 0) pending_writes_.erase(a);
  }
  write_bursts_.erase(it);
}

void Bench::start_frame() {
  Frame fr;
  fr.spec = spec_.frames[next_spec_++];
  fr.uid = uid_next_++;
  int index = int(frames_.size());
  bool after_run = index > epoch_first_ && fr.spec.bypass_before > 0;
  if (index == epoch_first_) {
    fr.seq = spec_.seq_first & 0xFF;
  } else {
    fr.seq = (frames_.back().seq + 1 + fr.spec.bypass_before) & 0xFF;
  }
  fr.parity = fr.seq & 1;
  fr.per_line = fr.spec.width / 2;
  fr.records = fr.per_line * fr.spec.height;
  fr.geom_change = index == epoch_first_ || after_run || frames_.back().spec.base != fr.spec.base ||
                   frames_.back().spec.width != fr.spec.width || frames_.back().spec.height != fr.spec.height;
  fr.invalidate = index == epoch_first_ || after_run;
  fr.read_error.assign(fr.records, -1);
  fr.write_state.assign(fr.records, WriteState::none);
  fr.ack_cycle.assign(fr.records, 0);
  fr.line_reported.assign(fr.spec.height, 0);
  fr.started = true;
  fr.start_cycle = cycle_;
  fr.start_lead = std::uniform_int_distribution<int>(0, spec_.start_lead_max)(rng_);
  bool prev_cut = index > epoch_first_ && frames_.back().cut && !after_run;
  frames_.push_back(fr);
  in_start_ = true;
  in_prev_cut_ = prev_cut;
  in_start_frame_ = index;
}

bool Bench::finished() const {
  if (next_spec_ < spec_.frames.size()) return false;
  for (size_t i = epoch_first_; i < frames_.size(); i++) {
    const Frame& fr = frames_[i];
    if (!fr.end_sent || fr.acked != fr.sent || fr.sent != fr.write_total()) return false;
    if (!fr.closed_seen) return false;
  }
  return wb_queue_.empty() && !cut_pending_;
}

// inputs for the coming clock edge
void Bench::drive() {
  // frame controller
  in_start_ = false;
  in_prev_cut_ = false;
  // as the frame controller, a frame after a bypass run waits until every earlier frame is done
  bool run_held = next_spec_ < spec_.frames.size() && spec_.frames[next_spec_].bypass_before > 0 &&
                  !(all_closed() && top_->fetch_fc_idle);
  if (start_pending_ && cycle_ >= start_due_ && next_spec_ < spec_.frames.size() && !run_held) {
    start_pending_ = false;
    start_frame();
  }
  if (frames_.size() == size_t(epoch_first_) && next_spec_ < spec_.frames.size() && !start_pending_) {
    start_frame();
  }

  // engine issue
  in_ready_ = false;
  in_cut_ = false;
  in_snap_load_ = false;
  if (pop_frame_ < int(frames_.size())) {
    Frame& fr = frames_[pop_frame_];
    long limit = fr.spec.cut_after >= 0 ? fr.spec.cut_after : fr.records;
    bool ask_now = cycle_ >= last_pop_ask_ + 2;
    double p = spec_.measure_rate ? 1.0 : spec_.pop_probability;
    if (fr.popped < limit && credits_ > 0 && ask_now && std::uniform_real_distribution<double>(0, 1)(rng_) < p) {
      in_ready_ = true;
    }
    if (fr.popped == limit && fr.spec.cut_after >= 0 && !fr.cut && !cut_pending_ && !start_pending_) {
      // a start of frame cuts this one, and the marker and the start reach the DMAs in either order
      fr.cut = true;
      cut_pending_ = true;
      start_pending_ = true;
      start_due_ = cycle_ + std::uniform_int_distribution<int>(1, 8)(rng_);
      cut_due_ = cycle_ + std::uniform_int_distribution<int>(1, 8)(rng_);
      if (spec_.cut_lag >= 0) {
        start_due_ = cycle_ + 1;
        cut_due_ = start_due_ + uint64_t(spec_.cut_lag);
      }
      if (next_spec_ >= spec_.frames.size()) check(false, "case ends with a cut frame");
    }
    if (cut_pending_ && cycle_ >= cut_due_ && credits_ > 0) {
      in_cut_ = true;
      cut_pending_ = false;
      credits_--;
      WbSlot s;
      s.due = cycle_ + spec_.engine_latency;
      s.cut = true;
      s.parity = fr.parity;
      s.line = int((fr.half_pair_end ? fr.popped - 1 : fr.popped) / fr.per_line);
      wb_queue_.push_back(s);
      fr.cut_sent = true;
      pop_frame_++;
    }
  }

  // engine to writeback
  in_wb_valid_ = false;
  if (!wb_queue_.empty() && wb_queue_.front().due <= cycle_) {
    in_wb_ = wb_queue_.front();
    in_wb_valid_ = true;
    wb_queue_.erase(wb_queue_.begin());
  }

  // apply
  top_->fc_fetch_start = in_start_;
  top_->fc_fetch_prev_cut = in_prev_cut_;
  if (in_start_) {
    const Frame& fr = frames_[in_start_frame_];
    top_->snap_width = fr.spec.width;
    top_->snap_height = fr.spec.height;
    top_->snap_base = fr.spec.base;
    top_->snap_seq = fr.seq;
    top_->snap_invalidate = fr.invalidate;
    top_->snap_geom_change = fr.geom_change;
  }
  top_->eng_fetch_ready = in_ready_;
  top_->eng_fetch_cut = in_cut_;
  top_->eng_wb_valid = in_wb_valid_;
  top_->eng_wb_cut = in_wb_valid_ && in_wb_.cut;
  top_->eng_wb_sof = in_wb_valid_ && in_wb_.sof;
  top_->eng_wb_eol = in_wb_valid_ && in_wb_.eol;
  top_->eng_wb_eof = in_wb_valid_ && in_wb_.eof;
  top_->eng_wb_parity = in_wb_.parity;
  top_->eng_wb_line = in_wb_.line;
  axi_mem::wide_set(top_->eng_wb_data, in_wb_.rec.data(), REC_WORDS);

  const axi_mem::AxiSub& o = mem_->out();
  top_->m_axi_model_awready = o.awready;
  top_->m_axi_model_wready = o.wready;
  top_->m_axi_model_bvalid = o.bvalid;
  top_->m_axi_model_bid = o.bid;
  top_->m_axi_model_bresp = o.bresp;
  top_->m_axi_model_arready = o.arready;
  top_->m_axi_model_rvalid = o.rvalid;
  top_->m_axi_model_rid = o.rid;
  axi_mem::wide_set(top_->m_axi_model_rdata, o.rdata, BEAT_WORDS);
  top_->m_axi_model_rresp = o.rresp;
  top_->m_axi_model_rlast = o.rlast;
}

// outputs before the clock edge
void Bench::sample() {
  char text[200];
  axi_mem::AxiMgr in;
  in.awvalid = top_->m_axi_model_awvalid;
  in.awid = top_->m_axi_model_awid;
  in.awaddr = top_->m_axi_model_awaddr;
  in.awlen = top_->m_axi_model_awlen;
  in.awsize = top_->m_axi_model_awsize;
  in.awburst = top_->m_axi_model_awburst;
  in.wvalid = top_->m_axi_model_wvalid;
  axi_mem::wide_get(top_->m_axi_model_wdata, in.wdata, BEAT_WORDS);
  in.wstrb = top_->m_axi_model_wstrb;
  in.wlast = top_->m_axi_model_wlast;
  in.bready = top_->m_axi_model_bready;
  in.arvalid = top_->m_axi_model_arvalid;
  in.arid = top_->m_axi_model_arid;
  in.araddr = top_->m_axi_model_araddr;
  in.arlen = top_->m_axi_model_arlen;
  in.arsize = top_->m_axi_model_arsize;
  in.arburst = top_->m_axi_model_arburst;
  in.rready = top_->m_axi_model_rready;

  // engine pop
  if (in_ready_ && top_->fetch_eng_valid) {
    Frame& fr = frames_[pop_frame_];
    long k = fr.popped++;
    total_pops_++;
    last_pop_ask_ = cycle_;
    credits_--;
    if (k == 0) {
      fr.first_pop_cycle = cycle_;
      in_snap_load_ = true;
      in_snap_frame_ = pop_frame_;
    }
    if (k == fr.per_line) fr.line1_pop_cycle = cycle_;
    fr.last_pop_cycle = cycle_;
    Record got;
    axi_mem::wide_get(top_->fetch_eng_data, got.data(), REC_WORDS);
    bool err = top_->fetch_eng_err;
    std::snprintf(text, sizeof text, "frame %d record %ld delivered before its read beat returned", pop_frame_, k);
    check(fr.read_error[k] >= 0, text);
    std::snprintf(text, sizeof text, "frame %d record %ld err %d, read response says %d", pop_frame_, k, err,
                  int(fr.read_error[k]));
    check(fr.read_error[k] < 0 || err == bool(fr.read_error[k]), text);
    if (!err) {
      Record want = expected_content(fr.address(k));
      std::snprintf(text, sizeof text, "frame %d record %ld (0x%" PRIx64 ") read as %s, expected %s", pop_frame_, k,
                    fr.address(k), hexrec(got).c_str(), hexrec(want).c_str());
      check(got == want, text);
    }
    WbSlot s;
    s.due = cycle_ + spec_.engine_latency;
    s.sof = k == 0;
    s.eol = (k % fr.per_line) == fr.per_line - 1;
    s.eof = k == fr.records - 1;
    if (fr.spec.cut_after >= 0 && k == fr.spec.cut_after - 1 && (k == fr.records - 1 || (rng_() & 1))) {
      // half pair, the cut marker follows its even pixel
      s.eol = false;
      s.eof = false;
      fr.half_pair_end = true;
    }
    s.parity = fr.parity;
    s.line = int(k / fr.per_line);
    s.rec = written_record(fr.uid, k);
    wb_queue_.push_back(s);
    // the next start may arrive while the last pixels of this frame are still on their way
    if (k == fr.records - 1 - fr.start_lead && fr.spec.cut_after < 0 && next_spec_ < spec_.frames.size()) {
      start_pending_ = true;
      start_due_ = cycle_ + (fr.start_lead > 0 ? 1 : std::uniform_int_distribution<int>(spec_.gap_min, spec_.gap_max)(rng_));
    }
    if (k == fr.records - 1 && fr.spec.cut_after < 0) pop_frame_++;
  }

  // engine to writeback bookkeeping
  if (in_wb_valid_) {
    int f = -1;
    for (size_t i = epoch_first_; i < frames_.size(); i++) {
      if (!frames_[i].end_sent) {
        f = int(i);
        break;
      }
    }
    if (f >= 0) {
      Frame& fr = frames_[f];
      if (in_wb_.cut) {
        fr.end_sent = true;
      } else {
        uint64_t a = fr.address(fr.sent);
        pending_writes_[a]++;
        fr.sent++;
        if (fr.sent == fr.records && fr.spec.cut_after < 0) fr.end_sent = true;
      }
    }
  }

  // credits
  if (top_->wb_eng_credit) {
    credits_++;
    check(credits_ <= credits_max_, "writeback returned more credits than it has entries");
  }

  // line completion
  if (top_->wb_fc_line_valid) {
    int seq = top_->line_seq;
    int line = top_->line_line;
    int f = -1;
    for (int i = int(frames_.size()) - 1; i >= epoch_first_; i--) {
      if (frames_[i].seq == seq && frames_[i].sent > 0) {
        f = i;
        break;
      }
    }
    std::snprintf(text, sizeof text, "line done for seq %d line %d matches no frame being written", seq, line);
    check(f >= 0, text);
    if (f >= 0) {
      Frame& fr = frames_[f];
      bool in_range = line < fr.spec.height;
      std::snprintf(text, sizeof text, "frame %d line done for line %d past the height", f, line);
      check(in_range, text);
      if (in_range) {
        bool all = true;
        bool error = false;
        bool cut_line = fr.end_sent && line == fr.cut_line();
        long end = cut_line ? fr.write_total() : (line + 1) * fr.per_line;
        for (long k = line * fr.per_line; k < end; k++) {
          all = all && (fr.write_state[k] == WriteState::okay || fr.write_state[k] == WriteState::error);
          error = error || fr.write_state[k] == WriteState::error;
        }
        std::snprintf(text, sizeof text, "frame %d line %d reported done before every record has its B", f, line);
        check(all, text);
        if (cut_line) {
          std::snprintf(text, sizeof text, "frame %d reported its cut line %d without a failed write", f, line);
          check(error, text);
          std::snprintf(text, sizeof text, "frame %d reported its cut line %d before its last B or after closure", f,
                        line);
          check(fr.acked == fr.sent && !fr.closed_seen, text);
        }
        std::snprintf(text, sizeof text, "frame %d line %d error flag %d, expected %d", f, line,
                      int(top_->line_error), int(error));
        check(bool(top_->line_error) == error, text);
        std::snprintf(text, sizeof text, "frame %d line %d reported before frame %d closed", f, line, f - 1);
        check(f == epoch_first_ || frames_[f - 1].closed_seen, text);
        std::snprintf(text, sizeof text, "frame %d line %d reported twice", f, line);
        check(!fr.line_reported[line], text);
        std::snprintf(text, sizeof text, "frame %d line %d reported out of order", f, line);
        check(line == fr.lines_reported, text);
        fr.line_reported[line] = 1;
        fr.lines_reported++;
      }
    }
  }

  if (top_->wb_fc_closed) {
    if (std::getenv("DMA_TRACE")) std::fprintf(stderr, "trace %" PRIu64 " closed, credits %d\n", cycle_, credits_);
    int f = -1;
    for (size_t i = epoch_first_; i < frames_.size(); i++) {
      if (!frames_[i].closed_seen) {
        f = int(i);
        break;
      }
    }
    check(f >= 0, "writeback closed a frame that was never started");
    if (f >= 0) {
      Frame& fr = frames_[f];
      std::snprintf(text, sizeof text, "frame %d closed with %ld of %ld records sent, %ld acknowledged, end %d", f,
                    fr.sent, fr.write_total(), fr.acked, int(fr.end_sent));
      check(fr.end_sent && fr.acked == fr.sent, text);
      std::snprintf(text, sizeof text, "frame %d closed after %ld line reports, expected %ld", f, fr.lines_reported,
                    fr.lines_expected());
      check(fr.lines_reported == fr.lines_expected(), text);
      fr.closed_seen = true;
    }
    // every error of the frame has its pulse by the closure
    long pulses = write_error_events_ + long(top_->ev_write_error);
    std::snprintf(text, sizeof text, "closure with %ld write error pulses for %ld error responses", pulses,
                  write_error_bursts_ - write_errors_lost_);
    check(pulses == write_error_bursts_ - write_errors_lost_, text);
  }

  // the error pulse comes in the clock after its response
  if (top_->ev_write_error) write_error_events_++;
  check(bool(top_->ev_write_error) == write_error_due_,
        "write error pulse other than in the clock after an error response");
  write_error_due_ = false;

  // fixed bus attributes
  if (top_->m_axi_model_arvalid) {
    check(top_->m_axi_model_arid == 0 && top_->m_axi_model_arlock == 0 && top_->m_axi_model_arcache == 3 &&
              top_->m_axi_model_arprot == 0 && top_->m_axi_model_arqos == 0,
          "AR attributes differ from the bus attribute table");
  }
  if (top_->m_axi_model_awvalid) {
    check(top_->m_axi_model_awid == 0 && top_->m_axi_model_awlock == 0 && top_->m_axi_model_awcache == 3 &&
              top_->m_axi_model_awprot == 0 && top_->m_axi_model_awqos == 0,
          "AW attributes differ from the bus attribute table");
  }

  monitor_fence();
  mem_->tick(in);
}

long Bench::acked_lines(const Frame& fr) const {
  long lines = 0;
  while (lines < fr.spec.height) {
    for (long k = lines * fr.per_line; k < (lines + 1) * fr.per_line; k++) {
      if (fr.write_state[k] != WriteState::okay && fr.write_state[k] != WriteState::error) {
        // a cut line reported with error counts once the frame has no write outstanding
        return lines + (closed(fr) && lines == fr.cut_line() && fr.cut_line_failed() ? 1 : 0);
      }
    }
    lines++;
  }
  return lines;
}

bool Bench::closed(const Frame& fr) const { return fr.end_sent && fr.acked == fr.sent; }

bool Bench::all_closed() const {
  for (size_t i = epoch_first_; i < frames_.size(); i++) {
    if (!closed(frames_[i]) || !frames_[i].closed_seen) return false;
  }
  return wb_queue_.empty();
}

// the fence describes the oldest frame with writes outstanding
void Bench::monitor_fence() {
  char text[200];
  int seq = top_->fence_seq;

  // reset state until the first B
  bool any_acked = false;
  for (int i = epoch_first_; i < int(frames_.size()); i++) any_acked = any_acked || frames_[i].acked > 0;
  if (!any_acked) {
    std::snprintf(text, sizeof text,
                  "fence shows seq %d, closed %d, open %d, %ld lines before the first B, expected seq 0, closed", seq,
                  int(top_->fence_closed), int(top_->fence_open), long(top_->fence_lines_done));
    check(seq == 0 && top_->fence_closed && !top_->fence_open && top_->fence_lines_done == 0, text);
  }

  int f = -1;
  for (int i = int(frames_.size()) - 1; i >= epoch_first_; i--) {
    if (frames_[i].seq == seq && frames_[i].acked > 0) {
      f = i;
      break;
    }
  }
  if (f < 0) {
    // nothing acknowledged yet in this frame, so the fence must still show an older frame
    for (int i = epoch_first_; i < int(frames_.size()); i++) {
      if (frames_[i].seq == seq && frames_[i].acked == 0 && top_->fence_open) {
        std::snprintf(text, sizeof text, "fence open on frame %d before any write of it has its B", i);
        check(false, text);
      }
    }
    return;
  }
  const Frame& fr = frames_[f];
  long lines = top_->fence_lines_done;
  long done = acked_lines(fr);
  std::snprintf(text, sizeof text, "fence says %ld lines of frame %d done, only %ld have every B", lines, f, done);
  check(lines <= done, text);
  if (top_->fence_closed) {
    std::snprintf(text, sizeof text, "fence closed for frame %d with writes outstanding or before its end", f);
    check(closed(fr), text);
  }
  for (int i = epoch_first_; i < f; i++) {
    if (!closed(frames_[i])) {
      std::snprintf(text, sizeof text, "fence moved to frame %d while frame %d has writes outstanding", f, i);
      check(false, text);
      break;
    }
  }
}

void Bench::do_reset(int cycles) {
  // an error response in the clock before the reset loses its pulse
  if (write_error_due_) write_errors_lost_++;
  write_error_due_ = false;
  top_->rst_n = 0;
  for (int i = 0; i < cycles; i++) {
    top_->clk = 0;
    top_->fc_fetch_start = 0;
    top_->eng_fetch_ready = 0;
    top_->eng_fetch_cut = 0;
    top_->eng_wb_valid = 0;
    top_->m_axi_model_arready = 0;
    top_->m_axi_model_awready = 0;
    top_->m_axi_model_wready = 0;
    top_->m_axi_model_rvalid = 0;
    top_->m_axi_model_bvalid = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }
  mem_->reset();
  pending_writes_.clear();
  read_bursts_.clear();
  write_bursts_.clear();
  wb_queue_.clear();
  // frames interrupted by the reset are finished as they stand
  for (size_t i = epoch_first_; i < frames_.size(); i++) {
    frames_[i].end_sent = true;
    frames_[i].closed_seen = true;
    frames_[i].spec.cut_after = frames_[i].sent;
    frames_[i].cut = true;
    frames_[i].reset_cut = true;
    frames_[i].acked = frames_[i].sent;
  }
  epoch_first_ = int(frames_.size());
  read_frame_ = pop_frame_ = write_frame_ = epoch_first_;
  credits_ = credits_max_;
  start_pending_ = false;
  cut_pending_ = false;
  in_ready_ = false;
  in_wb_valid_ = false;
  top_->rst_n = 1;
}

void Bench::report_rate() const {
  for (size_t i = epoch_first_; i < frames_.size(); i++) {
    const Frame& fr = frames_[i];
    if (fr.cut || fr.spec.height < 2) continue;
    double whole = double(fr.records) / double(fr.last_pop_cycle - fr.start_cycle + 1);
    double steady = double(fr.records - fr.per_line) / double(fr.last_pop_cycle - fr.line1_pop_cycle + 1);
    std::printf("  %-28s frame %zu: %.3f records/clock from start, %.3f after the first line\n",
                spec_.name.c_str(), i - epoch_first_, whole, steady);
  }
}

void Bench::final_checks() {
  char text[240];
  for (size_t i = epoch_first_; i < frames_.size(); i++) {
    const Frame& fr = frames_[i];
    long total = fr.write_total();
    std::snprintf(text, sizeof text,
                  "frame %zu (%dx%d%s): read %ld, popped %ld, written %ld, acknowledged %ld of %ld records", i,
                  fr.spec.width, fr.spec.height, fr.cut ? " cut" : "", fr.read_next, fr.popped, fr.write_next,
                  fr.acked, total);
    check(fr.popped == total && fr.write_next == total && fr.acked == total &&
              (fr.cut ? fr.read_next >= total : fr.read_next == fr.records),
          text);
    // a cut frame reports the line it was cut in only when a write of that line failed
    std::snprintf(text, sizeof text, "frame %zu: %ld lines reported done, expected %ld", i, fr.lines_reported,
                  fr.lines_expected());
    check(fr.lines_reported == fr.lines_expected(), text);
    check(fr.closed_seen, "frame never closed");
  }
  std::snprintf(text, sizeof text, "credits at the end %d, expected %d", credits_, credits_max_);
  check(credits_ == credits_max_, text);
  check(mem_->idle(), "memory still has bursts in flight at the end");
  check(top_->fetch_fc_idle, "fetch not idle at the end");
  std::snprintf(text, sizeof text, "write error events %ld, error responses %ld, %ld of them just before a reset",
                write_error_events_, write_error_bursts_, write_errors_lost_);
  check(write_error_events_ == write_error_bursts_ - write_errors_lost_, text);
  for (const auto& m : mem_->violations()) check(false, "AXI rule: " + m);
}

Stats Bench::run() {
  top_->rst_n = 0;
  do_reset(5);
  uint64_t limit = cycle_ + spec_.cycle_limit;
  uint64_t drain_end = 0;
  while (cycle_ < limit) {
    if (spec_.reset_at_pop >= 0 && !reset_done_ && total_pops_ >= spec_.reset_at_pop) {
      reset_done_ = true;
      do_reset(3 + int(rng_() % 4));
      // an access in the first cycle after reset
    }
    // a few idle clocks for trailing credits
    if (finished()) {
      if (drain_end == 0) drain_end = cycle_ + 64;
      if (cycle_ >= drain_end) break;
    }
    top_->clk = 0;
    drive();
    top_->eval();
    sample();
    if (in_snap_load_) {
      const Frame& fr = frames_[in_snap_frame_];
      top_->eng_snap_load = 1;
      top_->eng_snap_parity = fr.parity;
      top_->eng_snap_width = fr.spec.width;
      top_->eng_snap_height = fr.spec.height;
      top_->eng_snap_base = fr.spec.base;
      top_->eng_snap_seq = fr.seq;
      top_->eng_snap_geom_change = fr.geom_change;
      top_->eng_snap_invalidate = in_snap_frame_ == epoch_first_;
    } else {
      top_->eng_snap_load = 0;
    }
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }
  if (!finished()) {
    char text[200];
    std::snprintf(text, sizeof text, "case did not finish in %" PRIu64 " cycles (read frame %d, pop frame %d)",
                  spec_.cycle_limit, read_frame_, pop_frame_);
    check(false, text);
  }
  final_checks();
  const axi_mem::Counters& c = mem_->counters();
  std::printf("%-30s %s  %8" PRIu64 " cycles, %ld checks, %ld errors, AR %" PRIu64 " AW %" PRIu64
              ", outstanding max rd %zu wr %zu, error bursts rd %" PRIu64 " wr %" PRIu64 ", fence-bound reads %ld\n",
              spec_.name.c_str(), stats_.errors ? "FAIL" : "pass", cycle_, stats_.checks, stats_.errors,
              c.ar_bursts, c.aw_bursts, c.rd_outstanding_max, c.wr_outstanding_max, c.rd_errors, c.wr_errors, fence_bound_reads_);
  if (spec_.measure_rate) report_rate();
  return stats_;
}

}  // namespace

// cases
namespace {

const uint64_t BASE_A = 0x0010000000ull;
const uint64_t BASE_ODD = 0x023456AFC0ull;   // 64-byte aligned, 64 bytes below a 4 KB boundary
const uint64_t BASE_B = 0x0300001A40ull;

axi_mem::Config memory(uint64_t seed, uint32_t rd_min, uint32_t rd_max, uint32_t wr_min, uint32_t wr_max,
                       double stall) {
  axi_mem::Config c;
  c.data_bytes = 64;
  c.seed = seed;
  c.rd_latency_min = rd_min;
  c.rd_latency_max = rd_max;
  c.wr_latency_min = wr_min;
  c.wr_latency_max = wr_max;
  c.stall_aw = c.stall_w = c.stall_b = c.stall_ar = c.stall_r = stall;
  c.strobe_granule = REC_BYTES;
  return c;
}

// bursts of a frame region as both units split it
long bursts_for(uint64_t base, long records) {
  long beats = (records + 1) / 2;
  uint64_t address = base;
  long count = 0;
  while (beats > 0) {
    long room = long((4096 - (address & 4095)) / 64);
    long take = std::min<long>(std::min<long>(16, room), beats);
    address += uint64_t(take) * 64;
    beats -= take;
    count++;
  }
  return count;
}

axi_mem::LatencyRule hold_write(long burst, uint32_t cycles) {
  axi_mem::LatencyRule r;
  r.write = true;
  r.burst_number = burst;
  r.latency = cycles;
  return r;
}

std::vector<FrameSpec> repeat(int count, int width, int height, uint64_t base) {
  std::vector<FrameSpec> v;
  for (int i = 0; i < count; i++) v.push_back(FrameSpec{width, height, base, -1});
  return v;
}

void append(std::vector<FrameSpec>& to, const std::vector<FrameSpec>& from) {
  to.insert(to.end(), from.begin(), from.end());
}

std::vector<CaseSpec> function_cases() {
  std::vector<CaseSpec> v;
  CaseSpec c;

  c = CaseSpec();
  c.name = "fence_64x32";
  c.frames = repeat(6, 64, 32, BASE_A);
  c.mem = memory(1, 8, 30, 2000, 3000, 0.0);
  c.pop_probability = 1.0;
  c.gap_min = c.gap_max = 2;
  v.push_back(c);

  c = CaseSpec();
  c.name = "widths_66_130";
  c.frames = repeat(3, 66, 32, BASE_ODD);
  append(c.frames, repeat(2, 130, 32, BASE_ODD));
  c.mem = memory(2, 20, 200, 20, 300, 0.1);
  v.push_back(c);

  c = CaseSpec();
  c.name = "width_3840";
  c.frames = repeat(3, 3840, 4, BASE_ODD);
  c.mem = memory(3, 20, 300, 20, 300, 0.1);
  v.push_back(c);

  c = CaseSpec();
  c.name = "odd_70x33";
  c.frames = repeat(3, 70, 33, BASE_B);
  c.mem = memory(4, 10, 100, 10, 150, 0.2);
  v.push_back(c);

  c = CaseSpec();
  c.name = "cut_frames";
  c.frames = repeat(1, 64, 32, BASE_A);
  c.frames.push_back(FrameSpec{64, 32, BASE_A, 5 * 32});
  c.frames.push_back(FrameSpec{64, 32, BASE_A, -1});
  c.frames.push_back(FrameSpec{64, 32, BASE_A, 5 * 32 + 16});
  c.frames.push_back(FrameSpec{64, 32, BASE_A, -1});
  c.frames.push_back(FrameSpec{64, 32, BASE_A, 6 * 32 - 1});
  c.frames.push_back(FrameSpec{64, 32, BASE_A, -1});
  c.frames.push_back(FrameSpec{130, 32, BASE_A, 7 * 65 + 30});
  c.frames.push_back(FrameSpec{64, 32, BASE_A, -1});
  c.mem = memory(5, 20, 200, 50, 400, 0.1);
  v.push_back(c);

  c = CaseSpec();
  c.name = "geometry_change";
  c.frames = repeat(2, 64, 32, BASE_A);
  append(c.frames, repeat(1, 130, 32, BASE_A));
  append(c.frames, repeat(1, 130, 32, BASE_B));
  append(c.frames, repeat(1, 64, 40, BASE_B));
  append(c.frames, repeat(1, 64, 40, BASE_B));
  c.mem = memory(6, 10, 60, 200, 500, 0.0);
  c.gap_min = c.gap_max = 2;
  v.push_back(c);

  c = CaseSpec();
  c.name = "write_slverr";
  c.frames = repeat(3, 64, 32, BASE_A);
  c.mem = memory(7, 10, 100, 10, 100, 0.1);
  c.mem.rules.push_back(axi_mem::ErrorRule{true, 5, 0, 0, axi_mem::RESP_SLVERR});
  v.push_back(c);

  c = CaseSpec();
  c.name = "read_slverr_decerr";
  c.frames = repeat(3, 66, 32, BASE_ODD);
  c.mem = memory(8, 10, 100, 10, 100, 0.1);
  c.mem.rules.push_back(axi_mem::ErrorRule{false, 3, 0, 0, axi_mem::RESP_SLVERR});
  c.mem.rules.push_back(axi_mem::ErrorRule{false, 40, 0, 0, axi_mem::RESP_DECERR});
  v.push_back(c);

  c = CaseSpec();
  c.name = "reset_mid_traffic";
  c.frames = repeat(4, 64, 32, BASE_A);
  c.mem = memory(9, 20, 200, 50, 300, 0.1);
  c.reset_at_pop = 1500;
  v.push_back(c);

  // directed cases of the ordering rules
  c = CaseSpec();
  c.name = "rule1_first_b_held";
  c.frames = repeat(3, 64, 8, BASE_A);
  c.mem = memory(21, 10, 30, 10, 30, 0.0);
  c.mem.latency_rules.push_back(hold_write(bursts_for(BASE_A, 256), 4000));
  c.gap_min = c.gap_max = 2;
  v.push_back(c);

  c = CaseSpec();
  c.name = "rule2_cut_early";
  c.frames = repeat(1, 64, 32, BASE_A);
  c.frames.push_back(FrameSpec{64, 32, BASE_A, 2});
  append(c.frames, repeat(2, 64, 32, BASE_A));
  c.mem = memory(22, 600, 700, 5, 10, 0.0);
  v.push_back(c);

  c = CaseSpec();
  c.name = "rule3_straddle";
  c.frames = repeat(1, 66, 8, BASE_A);
  c.frames.push_back(FrameSpec{66, 8, BASE_A, 33 + 20});
  append(c.frames, repeat(2, 66, 8, BASE_A));
  c.mem = memory(23, 10, 40, 10, 40, 0.0);
  c.mem.latency_rules.push_back(hold_write(bursts_for(BASE_A, 264) + bursts_for(BASE_A, 53) - 1, 3000));
  c.gap_min = c.gap_max = 2;
  v.push_back(c);

  c = CaseSpec();
  c.name = "rule4_base_moved";
  c.frames = repeat(1, 64, 8, BASE_A);
  c.frames.push_back(FrameSpec{64, 8, BASE_A, 32 + 10});
  append(c.frames, repeat(2, 64, 8, BASE_A + 64));
  c.mem = memory(24, 10, 40, 10, 40, 0.0);
  c.mem.latency_rules.push_back(hold_write(bursts_for(BASE_A, 256) + bursts_for(BASE_A, 42) - 1, 3000));
  c.gap_min = c.gap_max = 2;
  v.push_back(c);

  c = CaseSpec();
  c.name = "rule5_fence_stays";
  c.frames = repeat(3, 64, 8, BASE_A);
  c.mem = memory(25, 10, 40, 10, 40, 0.0);
  c.mem.latency_rules.push_back(hold_write(bursts_for(BASE_A, 256) - 1, 3000));
  c.gap_min = c.gap_max = 2;
  v.push_back(c);

  c = CaseSpec();
  c.name = "rule6_cut_drops_reads";
  c.frames = repeat(1, 64, 32, BASE_A);
  c.frames.push_back(FrameSpec{64, 32, BASE_A, 5 * 32 + 7});
  append(c.frames, repeat(2, 64, 32, BASE_B));
  c.mem = memory(26, 500, 700, 10, 40, 0.0);
  v.push_back(c);

  c = CaseSpec();
  c.name = "rule7_cut_after_last";
  c.frames = repeat(1, 64, 8, BASE_A);
  c.frames.push_back(FrameSpec{64, 8, BASE_A, 256});
  append(c.frames, repeat(2, 64, 8, BASE_A));
  c.mem = memory(27, 10, 100, 10, 100, 0.1);
  v.push_back(c);

  // a failed burst with records of the line a frame was cut in reports that line with error
  c = CaseSpec();
  c.name = "cut_line_error_last";
  c.frames = repeat(2, 64, 32, BASE_A);
  c.frames.push_back(FrameSpec{64, 32, BASE_A, 17 * 32 + 5});
  append(c.frames, repeat(1, 64, 32, BASE_A));
  c.mem = memory(37, 10, 100, 10, 100, 0.1);
  c.mem.rules.push_back(axi_mem::ErrorRule{
      true, 2 * bursts_for(BASE_A, 1024) + bursts_for(BASE_A, 17 * 32 + 5) - 1, 0, 0, axi_mem::RESP_SLVERR});
  v.push_back(c);

  // the cut ends the frame at the end of a 16-beat burst, so a marker follows the failed burst
  c = CaseSpec();
  c.name = "cut_line_error_marker";
  c.frames = repeat(2, 66, 32, BASE_A);
  c.frames.push_back(FrameSpec{66, 32, BASE_A, 16 * 33 + 16});
  append(c.frames, repeat(1, 66, 32, BASE_A));
  c.mem = memory(38, 10, 100, 10, 100, 0.1);
  c.mem.rules.push_back(axi_mem::ErrorRule{
      true, 2 * bursts_for(BASE_A, 1056) + bursts_for(BASE_A, 16 * 33 + 16) - 1, 0, 0, axi_mem::RESP_DECERR});
  v.push_back(c);

  // the burst that ends line 15 and begins the cut line fails, the frame's last burst succeeds
  c = CaseSpec();
  c.name = "cut_line_error_earlier";
  c.frames = repeat(2, 66, 32, BASE_A);
  c.frames.push_back(FrameSpec{66, 32, BASE_A, 16 * 33 + 22});
  append(c.frames, repeat(1, 66, 32, BASE_A));
  c.mem = memory(39, 10, 100, 10, 100, 0.1);
  c.mem.rules.push_back(axi_mem::ErrorRule{
      true, 2 * bursts_for(BASE_A, 1056) + bursts_for(BASE_A, 16 * 33 + 22) - 2, 0, 0, axi_mem::RESP_SLVERR});
  v.push_back(c);

  // a complete frame that ends on a half beat reports no line past its last when its last burst fails
  c = CaseSpec();
  c.name = "frame_end_error_odd";
  c.frames = repeat(3, 70, 33, BASE_B);
  c.mem = memory(40, 10, 100, 10, 100, 0.1);
  c.mem.rules.push_back(axi_mem::ErrorRule{true, bursts_for(BASE_B, 35 * 33) - 1, 0, 0, axi_mem::RESP_SLVERR});
  v.push_back(c);

  // a bypass run leaves the fence on the frame before it, with a sequence number
  // that equals (255), leads (128) or trails by one (256) the frame after the run
  for (int run : {255, 128, 256}) {
    c = CaseSpec();
    c.name = "rule11_bypass_run_" + std::to_string(run);
    c.frames = repeat(1, 64, 8, BASE_A);
    c.frames.push_back(FrameSpec{64, 8, BASE_A, -1, run});
    append(c.frames, repeat(2, 64, 8, BASE_A));
    c.mem = memory(35, 10, 30, 10, 30, 0.0);
    c.mem.latency_rules.push_back(hold_write(bursts_for(BASE_A, 256), 4000));
    c.gap_min = c.gap_max = 2;
    v.push_back(c);
  }

  c = CaseSpec();
  c.name = "rule9_short_blanking";
  c.frames = repeat(4, 64, 8, BASE_A);
  c.mem = memory(29, 10, 40, 1500, 2500, 0.0);
  c.gap_min = c.gap_max = 2;
  v.push_back(c);

  // start-up states and the line release
  c = CaseSpec();
  c.name = "seq_wrap_after_reset";
  c.frames = repeat(4, 64, 8, BASE_A);
  c.mem = memory(32, 10, 30, 10, 30, 0.0);
  c.mem.latency_rules.push_back(hold_write(0, 3000));
  c.gap_min = c.gap_max = 2;
  c.seq_first = 254;
  c.cycle_limit = 100000;
  v.push_back(c);

  c = CaseSpec();
  c.name = "cut_first_frame";
  c.frames.push_back(FrameSpec{64, 8, BASE_A, 100});
  append(c.frames, repeat(2, 64, 8, BASE_A));
  c.mem = memory(33, 10, 40, 10, 40, 0.0);
  c.cut_lag = 40;
  c.cycle_limit = 100000;
  v.push_back(c);

  // A cut model frame, a bypass frame and a model frame that is cut after all its reads were
  // issued. The start of the frame after it arrives before that cut, and must wait for it rather
  // than take the cut of the frame before the bypass frame.
  c = CaseSpec();
  c.name = "rule12_stale_cut";
  c.frames = repeat(1, 64, 8, BASE_A);
  c.frames.push_back(FrameSpec{64, 8, BASE_A, 100});
  c.frames.push_back(FrameSpec{64, 8, BASE_B, 250, 1});
  append(c.frames, repeat(2, 64, 8, BASE_B));
  c.mem = memory(36, 10, 40, 10, 40, 0.0);
  c.cut_lag = 40;
  c.cycle_limit = 100000;
  v.push_back(c);

  c = CaseSpec();
  c.name = "fence_line_release";
  c.frames = repeat(3, 64, 8, BASE_A);
  c.mem = memory(34, 10, 30, 10, 30, 0.0);
  c.mem.latency_rules.push_back(hold_write(1, 3000));
  c.gap_min = c.gap_max = 2;
  c.lead_frame = 1;
  c.lead_burst = 1;
  c.cycle_limit = 100000;
  v.push_back(c);

  c = CaseSpec();
  c.name = "random_errors";
  c.frames = repeat(2, 66, 32, BASE_ODD);
  c.frames.push_back(FrameSpec{66, 32, BASE_ODD, 10 * 33 + 5});
  append(c.frames, repeat(2, 66, 32, BASE_ODD));
  c.mem = memory(30, 20, 300, 20, 300, 0.2);
  c.mem.rd_error_rate = 0.05;
  c.mem.wr_error_rate = 0.05;
  v.push_back(c);

  c = CaseSpec();
  c.name = "reset_under_stress";
  c.frames = repeat(4, 130, 32, BASE_ODD);
  c.mem = memory(31, 144, 720, 144, 720, 0.3);
  c.reset_at_pop = 3000;
  v.push_back(c);

  c = CaseSpec();
  c.name = "stress";
  c.frames = repeat(4, 64, 32, BASE_A);
  append(c.frames, repeat(2, 130, 32, BASE_ODD));
  c.mem = memory(10, 144, 720, 144, 720, 0.3);
  v.push_back(c);
  return v;
}

std::vector<CaseSpec> rate_cases() {
  std::vector<CaseSpec> v;
  CaseSpec c;
  c.frames = repeat(3, 3840, 4, BASE_ODD);
  c.measure_rate = true;
  c.gap_min = c.gap_max = 2;

  c.name = "rate_stress_144_720";
  c.mem = memory(11, 144, 720, 144, 720, 0.3);
  v.push_back(c);
  c.name = "rate_constant_684";
  c.mem = memory(12, 684, 684, 684, 684, 0.0);
  v.push_back(c);
  c.name = "rate_constant_720";
  c.mem = memory(13, 720, 720, 720, 720, 0.0);
  v.push_back(c);
  return v;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string set = "all";
  std::string only;
  uint64_t seed = 1;
  int credits = 0;
  const char* cases_path = nullptr;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a == "--set" && i + 1 < argc) set = argv[++i];
    else if (a == "--case" && i + 1 < argc) only = argv[++i];
    else if (a == "--seed" && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
    else if (a == "--credits" && i + 1 < argc) credits = std::atoi(argv[++i]);
    else if (a == "--cases" && i + 1 < argc) cases_path = argv[++i];
  }
  if (credits <= 0) {
    std::fprintf(stderr, "dma: --credits N is required\n");
    return 2;
  }
  FILE* cases = cases_path ? std::fopen(cases_path, "a") : nullptr;

  std::vector<CaseSpec> list;
  if (set == "all" || set == "function") list = function_cases();
  if (set == "all" || set == "rate") {
    auto r = rate_cases();
    list.insert(list.end(), r.begin(), r.end());
  }

  auto top = std::make_unique<Vtb_dma_top>();
  long errors = 0;
  long checks = 0;
  int failed = 0;
  for (const auto& spec : list) {
    if (!only.empty() && spec.name != only) continue;
    CaseSpec seeded = spec;
    seeded.mem.seed = spec.mem.seed + (seed - 1) * 1000;
    Bench bench(top.get(), seeded, credits, cases);
    Stats s = bench.run();
    errors += s.errors;
    checks += s.checks;
    if (s.errors) failed++;
  }
  top->final();
  if (cases) std::fclose(cases);
  std::printf("dma: %zu cases, %d failed, %ld checks, %ld errors\n", list.size(), failed, checks, errors);
  return errors ? 1 : 0;
}
