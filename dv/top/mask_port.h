#ifndef EGB_MASK_PORT_H
#define EGB_MASK_PORT_H

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "case_file.h"

namespace egb {

// write-only subordinate on m_axi_mask_*, 16 bytes per beat
template <class Top>
class MaskPort {
 public:
  static constexpr int kBeatBytes = 16;

  std::function<void(const std::string&)> fail;
  // every AW taken
  std::function<void(const axi_mem::Burst&, uint64_t cycle)> on_burst;
  // every write response, with the burst it answers
  std::function<void(const axi_mem::Burst&, uint32_t resp, uint64_t cycle)> on_response;
  // every W beat once it is paired with its AW
  std::function<void(const axi_mem::Burst&, uint32_t beat, uint64_t addr, const uint32_t* data,
                     uint64_t strb, uint64_t cycle)>
      on_beat;

  // case key mask_mem: lat=LO:HI stall=P accept=N max_beats=N slverr=B,B
  // decerr=B,B block=B:CYCLES b_lat=B:CYCLES, bursts numbered from 0 over
  // the whole run
  MaskPort(const CaseFile& test, uint32_t seed) {
    auto settings = CaseFile::pairs(test.get("mask_mem"));
    axi_mem::Config mem;
    mem.data_bytes = kBeatBytes;
    mem.seed = seed * 11 + 3;
    range(settings, "lat", mem.wr_latency_min, mem.wr_latency_max, 8, 40);
    double stall = settings.count("stall") ? std::stod(settings["stall"]) : 0.3;
    mem.stall_aw = mem.stall_w = mem.stall_b = stall;
    if (settings.count("accept")) mem.wr_accept_max = std::stoul(settings["accept"]);
    mem.max_beats = settings.count("max_beats") ? std::stoul(settings["max_beats"]) : 256;
    // the block's own data, whatever the response, is what the checks compare
    mem.wr_error_updates_mem = true;
    for (const std::string& burst : list(settings, "slverr")) {
      errors_.push_back({std::stoull(burst), axi_mem::RESP_SLVERR});
    }
    for (const std::string& burst : list(settings, "decerr")) {
      errors_.push_back({std::stoull(burst), axi_mem::RESP_DECERR});
    }
    for (const auto& item : errors_) {
      axi_mem::ErrorRule rule;
      rule.write = true;
      rule.burst_number = static_cast<int64_t>(item.first);
      rule.resp = item.second;
      mem.rules.push_back(rule);
    }
    for (const std::string& text : list(settings, "b_lat")) {
      size_t colon = text.find(':');
      if (colon == std::string::npos) continue;
      axi_mem::LatencyRule rule;
      rule.write = true;
      rule.burst_number = std::stoll(text.substr(0, colon));
      rule.latency = std::stoul(text.substr(colon + 1));
      mem.latency_rules.push_back(rule);
    }
    for (const std::string& text : list(settings, "block")) {
      size_t colon = text.find(':');
      if (colon == std::string::npos) continue;
      blocks_[std::stoull(text.substr(0, colon))] = std::stoull(text.substr(colon + 1));
    }
    idle_only_ = test.get("mask_port") == "idle";
    config_ = mem;
    mem_.reset(new axi_mem::AxiMem(mem));
    hook();
  }

  axi_mem::AxiMem& memory() { return *mem_; }
  const axi_mem::AxiMem& memory() const { return *mem_; }
  uint64_t bursts() const { return bursts_total_; }
  uint64_t beats() const { return beats_total_; }
  uint64_t responses() const { return responses_total_; }
  uint64_t error_responses() const { return error_responses_; }
  uint64_t last_response_cycle() const { return last_response_cycle_; }
  uint64_t first_valid_cycle() const { return first_valid_cycle_; }
  bool idle() const { return mem_->idle(); }
  // the mask chain's reset rule: bready low in reset and high out of it
  bool bready_low_in_reset = false;

  // drops every burst in flight and keeps the memory, as the block's reset
  void reset() {
    mem_->reset();
    release_cycles_ = 0;
  }

  void drive(Top& top) const {
    const axi_mem::AxiSub& out = mem_->out();
    top.m_axi_mask_awready = out.awready;
    top.m_axi_mask_wready = out.wready;
    top.m_axi_mask_bvalid = out.bvalid;
    top.m_axi_mask_bid = out.bid;
    top.m_axi_mask_bresp = out.bresp;
  }

  // before the rising edge, with the clock low and the outputs evaluated
  void before_edge(Top& top, bool in_reset, uint64_t cycle) {
    bool aw = top.m_axi_mask_awvalid;
    bool w = top.m_axi_mask_wvalid;
    now_ = cycle;
    if (in_reset) {
      // the first cycle still shows the random start state
      if (bready_low_in_reset && cycle > 0 && top.m_axi_mask_bready &&
          reset_bready_errors_++ == 0) {
        fail("m_axi_mask_bready high in reset");
      }
      return;
    }
    if (bready_low_in_reset && release_cycles_ >= 4 && !top.m_axi_mask_bready &&
        bready_errors_++ == 0) {
      fail("m_axi_mask_bready low out of reset");
    }
    if (release_cycles_ < 2 && (aw || w) && early_errors_++ == 0) {
      fail("mask port valid in the first two cycles after the reset release");
    }
    release_cycles_++;
    if ((aw || w) && first_valid_cycle_ == 0) first_valid_cycle_ = cycle;
    if (idle_only_ && (aw || w) && idle_errors_++ == 0) fail("mask port is not idle");

    axi_mem::AxiMgr in;
    in.awvalid = aw;
    in.awid = top.m_axi_mask_awid;
    in.awaddr = top.m_axi_mask_awaddr;
    in.awlen = top.m_axi_mask_awlen;
    in.awsize = top.m_axi_mask_awsize;
    in.awburst = top.m_axi_mask_awburst;
    in.wvalid = w;
    axi_mem::wide_get(top.m_axi_mask_wdata, in.wdata, 4);
    in.wstrb = top.m_axi_mask_wstrb;
    in.wlast = top.m_axi_mask_wlast;
    in.bready = top.m_axi_mask_bready;

    if (aw) {
      auto block = blocks_.find(aw_seen_);
      if (block != blocks_.end() && !blocked_.count(aw_seen_)) {
        blocked_.insert(aw_seen_);
        mem_->pause_writes(block->second);
      }
    }
    if (aw && mem_->out().awready) {
      aw_seen_++;
      check_attributes(top);
    }
    mem_->tick(in);
    if (mem_->counters().violations != violations_) {
      violations_ = mem_->counters().violations;
      if (violation_reports_++ < 5) fail("mask port protocol: " + mem_->violations().back());
    }
  }

  void report() const {
    const axi_mem::Counters& count = mem_->counters();
    std::printf("  mask port: bursts %" PRIu64 ", beats %" PRIu64 ", responses %" PRIu64
                " (%" PRIu64 " errors), most outstanding %zu\n",
                count.aw_bursts, count.w_beats, count.b_resps, error_responses_,
                count.wr_outstanding_max);
  }

  void final_checks() {
    if (mem_->counters().violations) fail("mask port protocol violations");
    uint64_t wanted = 0;
    for (const auto& item : errors_) {
      if (item.first < mem_->counters().aw_bursts) wanted++;
    }
    if (wanted != error_responses_) {
      fail("mask port injected " + std::to_string(wanted) + " error responses, answered " +
           std::to_string(error_responses_));
    }
  }

 private:
  void hook() {
    // callbacks carry the harness cycle, which runs on through reset
    mem_->on_w_beat = [this](const axi_mem::Burst& burst, uint32_t beat, uint64_t addr,
                             const uint32_t* data, uint64_t strb, bool, uint64_t) {
      beats_total_++;
      if (on_beat) on_beat(burst, beat, addr, data, strb, now_);
    };
    mem_->on_aw = [this](const axi_mem::Burst& burst, uint64_t) {
      bursts_total_++;
      if (on_burst) on_burst(burst, now_);
    };
    mem_->on_b = [this](const axi_mem::Burst& burst, uint32_t resp, uint64_t) {
      responses_total_++;
      last_response_cycle_ = now_;
      if (resp != axi_mem::RESP_OKAY) error_responses_++;
      if (on_response) on_response(burst, resp, now_);
    };
  }

  void check_attributes(Top& top) {
    if (top.m_axi_mask_awid != 0 || top.m_axi_mask_awsize != 4 ||
        top.m_axi_mask_awburst != axi_mem::BURST_INCR || top.m_axi_mask_awlock != 0 ||
        top.m_axi_mask_awcache != 3 || top.m_axi_mask_awprot != 0 ||
        top.m_axi_mask_awqos != 0 || (top.m_axi_mask_awaddr & 15) != 0) {
      if (attribute_errors_++ < 3) {
        char text[160];
        std::snprintf(text, sizeof text,
                      "mask AW attributes: addr 0x%" PRIx64 " id %u size %u burst %u lock %u"
                      " cache %u prot %u qos %u",
                      static_cast<uint64_t>(top.m_axi_mask_awaddr), top.m_axi_mask_awid,
                      top.m_axi_mask_awsize, top.m_axi_mask_awburst, top.m_axi_mask_awlock,
                      top.m_axi_mask_awcache, top.m_axi_mask_awprot, top.m_axi_mask_awqos);
        fail(text);
      }
    }
  }

  static void range(std::map<std::string, std::string>& settings, const std::string& key,
                    uint32_t& low, uint32_t& high, uint32_t low_default, uint32_t high_default) {
    low = low_default;
    high = high_default;
    if (!settings.count(key)) return;
    std::string text = settings[key];
    size_t colon = text.find(':');
    low = std::stoul(text.substr(0, colon));
    high = colon == std::string::npos ? low : std::stoul(text.substr(colon + 1));
  }

  static std::vector<std::string> list(std::map<std::string, std::string>& settings,
                                       const std::string& key) {
    std::vector<std::string> items;
    if (!settings.count(key)) return items;
    std::string text = settings[key];
    size_t start = 0;
    while (start <= text.size()) {
      size_t comma = text.find(',', start);
      if (comma == std::string::npos) comma = text.size();
      if (comma > start) items.push_back(text.substr(start, comma - start));
      start = comma + 1;
    }
    return items;
  }

  axi_mem::Config config_;
  std::unique_ptr<axi_mem::AxiMem> mem_;
  std::vector<std::pair<uint64_t, uint32_t>> errors_;
  std::map<uint64_t, uint64_t> blocks_;
  std::set<uint64_t> blocked_;
  bool idle_only_ = false;
  uint64_t release_cycles_ = 0;
  uint64_t now_ = 0;
  uint64_t reset_bready_errors_ = 0;
  uint64_t bready_errors_ = 0;
  uint64_t aw_seen_ = 0;
  uint64_t violations_ = 0;
  uint64_t violation_reports_ = 0;
  uint64_t early_errors_ = 0;
  uint64_t idle_errors_ = 0;
  uint64_t attribute_errors_ = 0;
  uint64_t bursts_total_ = 0;
  uint64_t beats_total_ = 0;
  uint64_t responses_total_ = 0;
  uint64_t error_responses_ = 0;
  uint64_t last_response_cycle_ = 0;
  uint64_t first_valid_cycle_ = 0;
};

}  // namespace egb

#endif
