#pragma once

// Call once per clock with the clock low: drive out() onto the model, eval,
// pass the manager's outputs to tick(), then raise the clock. Outputs never
// depend on the same cycle's manager signals. reset() forgets every burst in
// flight and keeps the memory.

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace axi_mem {

constexpr int MAX_DATA_WORDS = 16;
constexpr uint32_t RESP_OKAY = 0;
constexpr uint32_t RESP_EXOKAY = 1;
constexpr uint32_t RESP_SLVERR = 2;
constexpr uint32_t RESP_DECERR = 3;
constexpr uint32_t BURST_INCR = 1;

// manager to subordinate
struct AxiMgr {
  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0;
  uint32_t awsize = 0;
  uint32_t awburst = BURST_INCR;
  bool wvalid = false;
  uint32_t wdata[MAX_DATA_WORDS] = {};
  uint64_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint32_t arlen = 0;
  uint32_t arsize = 0;
  uint32_t arburst = BURST_INCR;
  bool rready = false;
};

// subordinate to manager
struct AxiSub {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rid = 0;
  uint32_t rdata[MAX_DATA_WORDS] = {};
  uint32_t rresp = 0;
  bool rlast = false;
};

// wide signal helpers, work on VlWide or any indexable word array
template <class W>
inline void wide_get(const W& wide, uint32_t* words, int count) {
  for (int i = 0; i < count; i++) words[i] = wide[i];
}
template <class W>
inline void wide_set(W& wide, const uint32_t* words, int count) {
  for (int i = 0; i < count; i++) wide[i] = words[i];
}

// error injection rule, burst_number >= 0 selects by count, else by address
struct ErrorRule {
  bool write = false;
  int64_t burst_number = -1;
  uint64_t addr_lo = 0;
  uint64_t addr_hi = 0;
  uint32_t resp = RESP_SLVERR;
};

// fixed latency for one burst, by its number since construction
struct LatencyRule {
  bool write = false;
  int64_t burst_number = 0;
  uint32_t latency = 0;
};

struct Config {
  int data_bytes = 64;
  uint64_t seed = 1;
  // latency in cycles, from AR accept to the first R beat and from the
  // last W beat (or AW, whichever is later) to B
  uint32_t rd_latency_min = 1;
  uint32_t rd_latency_max = 1;
  uint32_t wr_latency_min = 1;
  uint32_t wr_latency_max = 1;
  // probability of holding a ready low or delaying a new valid, per cycle
  double stall_aw = 0.0;
  double stall_w = 0.0;
  double stall_b = 0.0;
  double stall_ar = 0.0;
  double stall_r = 0.0;
  // bursts the subordinate takes before it holds arready or awready low
  size_t rd_accept_max = 64;
  size_t wr_accept_max = 64;
  size_t w_buffer_max = 256;
  // random error injection
  double rd_error_rate = 0.0;
  double wr_error_rate = 0.0;
  std::vector<ErrorRule> rules;
  std::vector<LatencyRule> latency_rules;
  // -1 marks every beat of an erroring read burst, else that beat only
  int rd_error_beat = -1;
  bool wr_error_updates_mem = false;
  // an erroring write burst leaves the complement of its strobed bytes
  bool wr_error_inverts = false;
  // read data sampled at AR accept; write data lands when B is sent
  bool rd_sample_at_accept = true;
  bool wr_visible_at_b = true;
  // rule checks on the manager
  uint32_t max_beats = 16;
  bool require_aligned = true;
  bool require_full_size = true;
  int strobe_granule = 1;
  bool allow_w_before_aw = true;
  bool stop_on_violation = false;
  bool verbose = false;
};

struct Burst {
  bool write = false;
  uint64_t number = 0;
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t len = 0;
  uint32_t size = 0;
  uint64_t accept_cycle = 0;
  uint64_t ready_cycle = 0;
  uint32_t resp = RESP_OKAY;
  uint32_t beats_done = 0;
  std::vector<uint8_t> data;
  std::vector<uint8_t> strobes;
};

struct Counters {
  uint64_t ar_bursts = 0;
  uint64_t r_beats = 0;
  uint64_t aw_bursts = 0;
  uint64_t w_beats = 0;
  uint64_t b_resps = 0;
  uint64_t rd_errors = 0;
  uint64_t wr_errors = 0;
  size_t rd_outstanding = 0;
  size_t wr_outstanding = 0;
  size_t rd_outstanding_max = 0;
  size_t wr_outstanding_max = 0;
  uint64_t violations = 0;
};

class AxiMem {
 public:
  // scoreboard hooks
  std::function<void(const Burst&, uint64_t)> on_ar;
  std::function<void(const Burst&, uint32_t beat, uint64_t addr,
                     const uint32_t* data, uint32_t resp, bool last, uint64_t)>
      on_r_beat;
  std::function<void(const Burst&, uint64_t)> on_aw;
  std::function<void(const Burst&, uint32_t beat, uint64_t addr,
                     const uint32_t* data, uint64_t strb, bool last, uint64_t)>
      on_w_beat;
  std::function<void(const Burst&, uint32_t resp, uint64_t)> on_b;
  // contents of bytes never written
  std::function<uint8_t(uint64_t)> uninit = [](uint64_t) { return uint8_t(0); };

  explicit AxiMem(const Config& config) : cfg_(config), rng_(config.seed) {
    words_ = cfg_.data_bytes / 4;
    size_log2_ = 0;
    while ((1 << size_log2_) < cfg_.data_bytes) size_log2_++;
    drive_next();
  }

  Config& config() { return cfg_; }
  const AxiSub& out() const { return out_; }
  const Counters& counters() const { return cnt_; }
  const std::vector<std::string>& violations() const { return messages_; }
  uint64_t cycle() const { return cycle_; }
  size_t rd_pending() const { return rd_q_.size(); }
  size_t wr_pending() const { return aw_q_.size() + b_q_.size(); }
  bool idle() const { return rd_q_.empty() && aw_q_.empty() && b_q_.empty() && w_q_.empty(); }

  void reset() {
    rd_q_.clear();
    aw_q_.clear();
    w_q_.clear();
    b_q_.clear();
    out_ = AxiSub();
    prev_ = AxiMgr();
    prev_sub_ = AxiSub();
    cnt_.rd_outstanding = 0;
    cnt_.wr_outstanding = 0;
    drive_next();
  }

  // memory access
  uint8_t read_byte(uint64_t addr) const {
    auto it = pages_.find(addr >> 12);
    if (it == pages_.end() || !it->second->valid[addr & 0xFFF]) return uninit(addr);
    return it->second->bytes[addr & 0xFFF];
  }
  void write_byte(uint64_t addr, uint8_t value) {
    auto& page = pages_[addr >> 12];
    if (!page) page.reset(new Page());
    page->bytes[addr & 0xFFF] = value;
    page->valid[addr & 0xFFF] = 1;
  }
  void read_bytes(uint64_t addr, uint8_t* dst, size_t n) const {
    for (size_t i = 0; i < n; i++) dst[i] = read_byte(addr + i);
  }
  void write_bytes(uint64_t addr, const uint8_t* src, size_t n) {
    for (size_t i = 0; i < n; i++) write_byte(addr + i, src[i]);
  }
  bool written(uint64_t addr) const {
    auto it = pages_.find(addr >> 12);
    return it != pages_.end() && it->second->valid[addr & 0xFFF];
  }
  // marks bytes as never written, so a later read sees uninit() again
  void forget(uint64_t addr, size_t n) {
    for (size_t i = 0; i < n; i++) {
      auto it = pages_.find((addr + i) >> 12);
      if (it != pages_.end()) it->second->valid[(addr + i) & 0xFFF] = 0;
    }
  }

  // holds awready and wready low for the next cycles
  void pause_writes(uint64_t cycles) { write_pause_until_ = cycle_ + 1 + cycles; }
  bool writes_paused() const { return cycle_ < write_pause_until_; }

  // one clock edge
  void tick(const AxiMgr& in) {
    check_stable(in);

    if (out_.arready && in.arvalid) accept_ar(in);
    if (out_.rvalid && in.rready) retire_r();
    if (out_.awready && in.awvalid) accept_aw(in);
    if (out_.wready && in.wvalid) accept_w(in);
    if (out_.bvalid && in.bready) retire_b();
    match_writes();

    prev_ = in;
    prev_sub_ = out_;
    cycle_++;
    drive_next();
  }

  void violation(const std::string& text) {
    cnt_.violations++;
    if (messages_.size() < 64) messages_.push_back(text);
    std::fprintf(stderr, "axi_mem: cycle %llu: %s\n",
                 static_cast<unsigned long long>(cycle_), text.c_str());
    if (cfg_.stop_on_violation) std::abort();
  }

 private:
  struct Page {
    std::array<uint8_t, 4096> bytes{};
    std::array<uint8_t, 4096> valid{};
  };

  struct WBeat {
    uint32_t data[MAX_DATA_WORDS];
    uint64_t strb;
    bool last;
  };

  Config cfg_;
  std::mt19937_64 rng_;
  int words_ = 16;
  uint32_t size_log2_ = 6;
  uint64_t cycle_ = 0;
  uint64_t rd_number_ = 0;
  uint64_t wr_number_ = 0;
  uint64_t write_pause_until_ = 0;
  AxiSub out_;
  AxiMgr prev_;
  AxiSub prev_sub_;
  Counters cnt_;
  std::vector<std::string> messages_;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
  std::deque<Burst> rd_q_;
  std::deque<Burst> aw_q_;
  std::deque<WBeat> w_q_;
  std::deque<Burst> b_q_;

  bool chance(double p) {
    if (p <= 0.0) return false;
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p;
  }
  uint32_t latency(bool write, uint64_t number) {
    for (const auto& r : cfg_.latency_rules) {
      if (r.write == write && uint64_t(r.burst_number) == number) return r.latency;
    }
    return write ? draw(cfg_.wr_latency_min, cfg_.wr_latency_max) : draw(cfg_.rd_latency_min, cfg_.rd_latency_max);
  }
  uint32_t draw(uint32_t lo, uint32_t hi) {
    if (hi <= lo) return lo;
    return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_);
  }
  uint64_t beat_addr(const Burst& b, uint32_t beat) const {
    uint64_t bytes = uint64_t(1) << b.size;
    uint64_t aligned = b.addr & ~(bytes - 1);
    return beat == 0 ? b.addr : aligned + beat * bytes;
  }
  std::string hex(uint64_t v) const {
    char buf[32];
    std::snprintf(buf, sizeof buf, "0x%llx", static_cast<unsigned long long>(v));
    return buf;
  }

  // manager holds valid and payload until ready
  void check_stable(const AxiMgr& in) {
    if (prev_.arvalid && !prev_sub_.arready) {
      if (!in.arvalid) violation("arvalid dropped before arready");
      else if (in.araddr != prev_.araddr || in.arlen != prev_.arlen ||
               in.arsize != prev_.arsize || in.arburst != prev_.arburst ||
               in.arid != prev_.arid)
        violation("AR payload changed while waiting");
    }
    if (prev_.awvalid && !prev_sub_.awready) {
      if (!in.awvalid) violation("awvalid dropped before awready");
      else if (in.awaddr != prev_.awaddr || in.awlen != prev_.awlen ||
               in.awsize != prev_.awsize || in.awburst != prev_.awburst ||
               in.awid != prev_.awid)
        violation("AW payload changed while waiting");
    }
    if (prev_.wvalid && !prev_sub_.wready) {
      bool same = in.wstrb == prev_.wstrb && in.wlast == prev_.wlast;
      for (int i = 0; i < words_; i++) same = same && in.wdata[i] == prev_.wdata[i];
      if (!in.wvalid) violation("wvalid dropped before wready");
      else if (!same) violation("W payload changed while waiting");
    }
  }

  bool check_burst(const char* ch, uint64_t addr, uint32_t len, uint32_t size,
                   uint32_t burst) {
    bool ok = true;
    std::string where = std::string(ch) + " " + hex(addr) + " len " + std::to_string(len);
    if (burst != BURST_INCR) { violation(where + ": burst type not INCR"); ok = false; }
    if (len + 1 > cfg_.max_beats) { violation(where + ": too many beats"); ok = false; }
    if (cfg_.require_full_size && size != size_log2_) { violation(where + ": size not full width"); ok = false; }
    if (size > size_log2_) { violation(where + ": size wider than bus"); ok = false; }
    uint64_t bytes = uint64_t(1) << size;
    if (cfg_.require_aligned && (addr & (bytes - 1))) { violation(where + ": unaligned"); ok = false; }
    uint64_t first = addr & ~(bytes - 1);
    uint64_t end = first + (uint64_t(len) + 1) * bytes - 1;
    if ((first >> 12) != (end >> 12)) { violation(where + ": crosses 4 KB"); ok = false; }
    return ok;
  }

  uint32_t pick_error(bool write, uint64_t number, uint64_t addr, uint64_t bytes) {
    for (const auto& r : cfg_.rules) {
      if (r.write != write) continue;
      if (r.burst_number >= 0) {
        if (uint64_t(r.burst_number) == number) return r.resp;
      } else if (addr < r.addr_hi && addr + bytes > r.addr_lo) {
        return r.resp;
      }
    }
    if (chance(write ? cfg_.wr_error_rate : cfg_.rd_error_rate))
      return chance(0.5) ? RESP_SLVERR : RESP_DECERR;
    return RESP_OKAY;
  }

  void accept_ar(const AxiMgr& in) {
    check_burst("AR", in.araddr, in.arlen, in.arsize, in.arburst);
    Burst b;
    b.number = rd_number_++;
    b.id = in.arid;
    b.addr = in.araddr;
    b.len = std::min<uint32_t>(in.arlen, 255);
    b.size = std::min<uint32_t>(in.arsize, size_log2_);
    b.accept_cycle = cycle_;
    b.ready_cycle = cycle_ + latency(false, b.number);
    uint64_t bytes = (uint64_t(b.len) + 1) << b.size;
    b.resp = pick_error(false, b.number, b.addr, bytes);
    if (b.resp != RESP_OKAY) cnt_.rd_errors++;
    if (cfg_.rd_sample_at_accept) sample_read(b);
    cnt_.ar_bursts++;
    cnt_.rd_outstanding++;
    cnt_.rd_outstanding_max = std::max(cnt_.rd_outstanding_max, cnt_.rd_outstanding);
    if (cfg_.verbose)
      std::fprintf(stderr, "axi_mem: %llu AR %s len %u\n", (unsigned long long)cycle_,
                   hex(b.addr).c_str(), b.len);
    if (on_ar) on_ar(b, cycle_);
    rd_q_.push_back(std::move(b));
  }

  void sample_read(Burst& b) {
    b.data.assign(size_t(b.len + 1) * cfg_.data_bytes, 0);
    for (uint32_t i = 0; i <= b.len; i++) {
      uint64_t lane0 = beat_addr(b, i) & ~uint64_t(cfg_.data_bytes - 1);
      read_bytes(lane0, &b.data[size_t(i) * cfg_.data_bytes], cfg_.data_bytes);
    }
  }

  void retire_r() {
    Burst& b = rd_q_.front();
    uint32_t beat = b.beats_done;
    cnt_.r_beats++;
    if (on_r_beat) on_r_beat(b, beat, beat_addr(b, beat), out_.rdata, out_.rresp, out_.rlast, cycle_);
    b.beats_done++;
    if (b.beats_done > b.len) {
      rd_q_.pop_front();
      cnt_.rd_outstanding--;
    }
  }

  void accept_aw(const AxiMgr& in) {
    check_burst("AW", in.awaddr, in.awlen, in.awsize, in.awburst);
    Burst b;
    b.write = true;
    b.number = wr_number_++;
    b.id = in.awid;
    b.addr = in.awaddr;
    b.len = std::min<uint32_t>(in.awlen, 255);
    b.size = std::min<uint32_t>(in.awsize, size_log2_);
    b.accept_cycle = cycle_;
    uint64_t bytes = (uint64_t(b.len) + 1) << b.size;
    b.resp = pick_error(true, b.number, b.addr, bytes);
    if (b.resp != RESP_OKAY) cnt_.wr_errors++;
    b.data.assign(size_t(b.len + 1) * cfg_.data_bytes, 0);
    b.strobes.assign(size_t(b.len + 1) * cfg_.data_bytes, 0);
    cnt_.aw_bursts++;
    cnt_.wr_outstanding++;
    cnt_.wr_outstanding_max = std::max(cnt_.wr_outstanding_max, cnt_.wr_outstanding);
    if (cfg_.verbose)
      std::fprintf(stderr, "axi_mem: %llu AW %s len %u\n", (unsigned long long)cycle_,
                   hex(b.addr).c_str(), b.len);
    if (on_aw) on_aw(b, cycle_);
    aw_q_.push_back(std::move(b));
  }

  void accept_w(const AxiMgr& in) {
    if (aw_q_.empty() && !cfg_.allow_w_before_aw) violation("W beat before its AW");
    WBeat w;
    std::copy(in.wdata, in.wdata + MAX_DATA_WORDS, w.data);
    w.strb = in.wstrb;
    w.last = in.wlast;
    cnt_.w_beats++;
    w_q_.push_back(w);
  }

  // pair buffered W beats with the oldest open AW
  void match_writes() {
    while (!w_q_.empty()) {
      Burst* open = nullptr;
      for (auto& b : aw_q_) {
        if (b.beats_done <= b.len) { open = &b; break; }
      }
      if (!open) return;
      WBeat w = w_q_.front();
      w_q_.pop_front();
      Burst& b = *open;
      uint32_t beat = b.beats_done;
      uint64_t addr = beat_addr(b, beat);
      std::string where = "W " + hex(b.addr) + " beat " + std::to_string(beat);
      if (w.last != (beat == b.len)) violation(where + ": wlast " + (w.last ? "early" : "missing"));
      check_strobes(where, b, addr, w.strb);
      uint64_t lane0 = addr & ~uint64_t(cfg_.data_bytes - 1);
      for (int i = 0; i < cfg_.data_bytes; i++) {
        uint8_t byte = uint8_t(w.data[i / 4] >> (8 * (i % 4)));
        size_t at = size_t(beat) * cfg_.data_bytes + i;
        b.data[at] = byte;
        b.strobes[at] = uint8_t((w.strb >> i) & 1);
        if (!cfg_.wr_visible_at_b && ((w.strb >> i) & 1) && lands(b))
          write_byte(lane0 + i, stored(b, byte));
      }
      if (on_w_beat) on_w_beat(b, beat, addr, w.data, w.strb, w.last, cycle_);
      b.beats_done++;
      if (b.beats_done > b.len) {
        b.ready_cycle = cycle_ + latency(true, b.number);
      }
    }
  }

  void check_strobes(const std::string& where, const Burst& b, uint64_t addr, uint64_t strb) {
    uint64_t bytes = uint64_t(1) << b.size;
    uint64_t lane_lo = addr & uint64_t(cfg_.data_bytes - 1);
    uint64_t lane_hi = (addr & ~(bytes - 1) & uint64_t(cfg_.data_bytes - 1)) + bytes;
    for (int i = 0; i < cfg_.data_bytes; i++) {
      bool on = (strb >> i) & 1;
      if (on && (uint64_t(i) < lane_lo || uint64_t(i) >= lane_hi)) {
        violation(where + ": strobe outside active lanes");
        return;
      }
    }
    int g = cfg_.strobe_granule;
    if (g > 1) {
      for (int i = 0; i < cfg_.data_bytes; i += g) {
        uint64_t mask = (g >= 64) ? ~uint64_t(0) : ((uint64_t(1) << g) - 1);
        uint64_t part = (strb >> i) & mask;
        if (part != 0 && part != mask) {
          violation(where + ": partial strobes within a " + std::to_string(g) + "-byte granule");
          return;
        }
      }
    }
    if (strb == 0) violation(where + ": empty strobes");
  }

  bool lands(const Burst& b) const {
    return b.resp == RESP_OKAY || cfg_.wr_error_updates_mem || cfg_.wr_error_inverts;
  }
  uint8_t stored(const Burst& b, uint8_t byte) const {
    return b.resp != RESP_OKAY && cfg_.wr_error_inverts ? uint8_t(~byte) : byte;
  }

  void retire_b() {
    Burst b = std::move(b_q_.front());
    b_q_.pop_front();
    cnt_.b_resps++;
    cnt_.wr_outstanding--;
    if (cfg_.wr_visible_at_b && lands(b)) {
      for (uint32_t beat = 0; beat <= b.len; beat++) {
        uint64_t lane0 = beat_addr(b, beat) & ~uint64_t(cfg_.data_bytes - 1);
        for (int i = 0; i < cfg_.data_bytes; i++) {
          size_t at = size_t(beat) * cfg_.data_bytes + i;
          if (b.strobes[at]) write_byte(lane0 + i, stored(b, b.data[at]));
        }
      }
    }
    if (on_b) on_b(b, b.resp, cycle_);
  }

  void drive_next() {
    // a presented R or B beat stays until taken
    bool r_hold = out_.rvalid && !(prev_sub_.rvalid && prev_.rready);
    bool b_hold = out_.bvalid && !(prev_sub_.bvalid && prev_.bready);

    // completed write bursts move to B in order
    while (!aw_q_.empty() && aw_q_.front().beats_done > aw_q_.front().len) {
      Burst b = std::move(aw_q_.front());
      aw_q_.pop_front();
      b_q_.push_back(std::move(b));
    }

    AxiSub next;
    next.arready = rd_q_.size() < cfg_.rd_accept_max && !chance(cfg_.stall_ar);
    size_t open_writes = aw_q_.size() + b_q_.size();
    next.awready = open_writes < cfg_.wr_accept_max && !chance(cfg_.stall_aw);
    next.wready = w_q_.size() < cfg_.w_buffer_max && !chance(cfg_.stall_w);
    if (writes_paused()) next.awready = next.wready = false;

    if (r_hold) {
      std::copy(out_.rdata, out_.rdata + MAX_DATA_WORDS, next.rdata);
      next.rvalid = true;
      next.rid = out_.rid;
      next.rresp = out_.rresp;
      next.rlast = out_.rlast;
    } else if (!rd_q_.empty() && rd_q_.front().ready_cycle <= cycle_ && !chance(cfg_.stall_r)) {
      Burst& b = rd_q_.front();
      uint32_t beat = b.beats_done;
      if (!cfg_.rd_sample_at_accept && beat == 0) sample_read(b);
      for (int w = 0; w < words_; w++) {
        uint32_t v = 0;
        for (int k = 0; k < 4; k++)
          v |= uint32_t(b.data[size_t(beat) * cfg_.data_bytes + 4 * w + k]) << (8 * k);
        next.rdata[w] = v;
      }
      next.rvalid = true;
      next.rid = b.id;
      bool hit = cfg_.rd_error_beat < 0 || uint32_t(cfg_.rd_error_beat) == beat;
      next.rresp = hit ? b.resp : RESP_OKAY;
      next.rlast = beat == b.len;
    }

    if (b_hold) {
      next.bvalid = true;
      next.bid = out_.bid;
      next.bresp = out_.bresp;
    } else if (!b_q_.empty() && b_q_.front().ready_cycle <= cycle_ && !chance(cfg_.stall_b)) {
      next.bvalid = true;
      next.bid = b_q_.front().id;
      next.bresp = b_q_.front().resp;
    }
    out_ = next;
  }
};

}  // namespace axi_mem
