#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vegb_top.h"
#include "apb_driver.h"
#include "axi_mem.h"
#include "case_file.h"
#include "egb_double_model.h"
#include "egb_hdr_double.h"
#include "egb_hdr_model.h"
#include "egb_model.h"
#include "egb_reg_model.h"
#include "egb_top_model.h"
#include "mask_check.h"
#include "mask_port.h"
#include "port_frame_check.h"
#include "scene_file.h"
#include "stream_sink.h"
#include "svdpi.h"
#include "verilated.h"
#include "video_check.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "video_source.h"

// called by the probe bound into the frame controller, once for every beat
// that the input FIFO drops
extern "C" void egb_overflow_drop();

namespace {
uint64_t probe_drops = 0;
}

void egb_overflow_drop() { probe_drops++; }

// called by the probe bound into the register file at every edge that loads
// the readable zone bank
extern "C" void egb_zone_swap();

namespace {
uint64_t probe_swaps = 0;
}

void egb_zone_swap() { probe_swaps++; }

// called by the probe bound into the merge once at the start and then for every beat it sends
// to the frame controller
extern "C" void egb_hdr_probe_bound();
extern "C" void egb_hdr_beat(unsigned int data, svBit user, svBit last, svBit merged);

namespace {
bool hdr_probe_bound = false;
struct MergeBeat {
  uint32_t data;
  bool user;
  bool last;
  bool merged;
};
std::vector<MergeBeat> hdr_probe_beats;
}  // namespace

void egb_hdr_probe_bound() { hdr_probe_bound = true; }

void egb_hdr_beat(unsigned int data, svBit user, svBit last, svBit merged) {
  hdr_probe_beats.push_back({data, user != 0, last != 0, merged != 0});
}

namespace egb {
namespace {

constexpr uint32_t kIdValue = 0x45474253;
constexpr uint32_t kRecordBytes = 32;

uint64_t mix64(uint64_t value) {
  value ^= value >> 33;
  value *= 0xff51afd7ed558ccdULL;
  value ^= value >> 33;
  value *= 0xc4ceb9fe1a85ec53ULL;
  value ^= value >> 33;
  return value;
}

// memory that was never written holds a repeatable pattern
uint8_t garbage_byte(uint64_t addr) {
  return static_cast<uint8_t>(mix64(addr >> 3) >> (8 * (addr & 7)));
}

Bits256 garbage_record(uint64_t addr) {
  uint32_t words[8];
  for (int word = 0; word < 8; word++) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; byte++) {
      value |= static_cast<uint32_t>(garbage_byte(addr + 4 * word + byte))
               << (8 * byte);
    }
    words[word] = value;
  }
  uint32_t full[16] = {};
  std::copy(words, words + 8, full);
  return words_to_bits(full);
}

struct ScheduledFault {
  uint32_t frame;
  VideoFault fault;
};

bool hdr_register(uint32_t addr) {
  addr &= 0xFFC;
  return (addr >= kRegHdrCtrl && addr <= kRegHdrGhost) ||
         (addr >= kRegHdrCurve && addr <= reg_hdr_curve(kHdrKnots - 1));
}

const char* const kHdrEventNames[kHdrEvents] = {"start",      "miss",       "long_error",
                                                "unmerged",   "short_drop", "off_drop"};

// short-stream damage of one frame: the input faults, or a frame or line left
// out, or a frame sent twice
struct ShortFault {
  enum Kind { kStream, kDropFrame, kExtraFrame, kDropLine };
  uint32_t frame = 0;
  Kind kind = kStream;
  VideoFault fault{};
  uint32_t line = 0;
};

// the short stream's timing against the long stream
struct HdrDrive {
  bool on = false;
  uint32_t stagger = 0;
  uint32_t offset = 0;
  bool own_hblank = false;
  uint32_t hblank = 0;
  bool own_vblank = false;
  uint32_t vblank = 0;
  uint32_t short_gap = 0;
  uint32_t long_gap = 0;
};

// a short frame waiting for its long frame's first beat
struct ShortFrame {
  uint32_t number = 0;
  uint64_t long_index = 0;
  VideoFrame frame;
  std::vector<VideoFault> faults;
  std::set<uint32_t> drop_lines;
  bool drop = false;
  bool extra = false;
  uint32_t line_clocks = 0;
};

// a knot's gain as Q8.16, rounded half to even
uint32_t knot_gain(double gain) {
  double scaled = std::nearbyint(gain * 65536.0);
  if (scaled < 0.0) return 0;
  return scaled > 16777215.0 ? 0xFFFFFF : static_cast<uint32_t>(scaled);
}

// merged luma of a knot, 0.25 to 16,384
double knot_luma(int knot) { return std::ldexp(1.0 + (knot % 4) / 4.0, knot / 4 - 2); }

// thrown by fail() to end a run at its first failed check
struct StopRun {};

class Bench {
 public:
  Bench(const CaseFile& test, const std::string& scenes, uint32_t seed,
        int argc, char** argv)
      : test_(test), seed_(seed), rng_(seed), gap_rng_(seed * 17 + 3) {
    context_.reset(new VerilatedContext);
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed));
    top_.reset(new Vegb_top(context_.get()));

    axi_mem::Config mem;
    mem.data_bytes = 64;
    mem.seed = seed * 7 + 1;
    auto settings = CaseFile::pairs(test.get("mem"));
    range(settings, "rd_lat", mem.rd_latency_min, mem.rd_latency_max, 8, 40);
    range(settings, "wr_lat", mem.wr_latency_min, mem.wr_latency_max, 8, 40);
    double stall = settings.count("stall") ? std::stod(settings["stall"]) : 0.0;
    mem.stall_ar = mem.stall_aw = mem.stall_w = stall;
    mem.stall_r = mem.stall_b = stall;
    if (settings.count("accept")) {
      mem.rd_accept_max = std::stoul(settings["accept"]);
      mem.wr_accept_max = std::stoul(settings["accept"]);
    }
    for (const std::string& burst : list(settings, "rd_err")) {
      axi_mem::ErrorRule rule;
      rule.burst_number = std::stoll(burst);
      rule.resp = axi_mem::RESP_SLVERR;
      mem.rules.push_back(rule);
    }
    for (const std::string& burst : list(settings, "wr_err")) {
      axi_mem::ErrorRule rule;
      rule.write = true;
      rule.burst_number = std::stoll(burst);
      rule.resp = axi_mem::RESP_SLVERR;
      mem.rules.push_back(rule);
    }
    if (settings.count("rd_decerr")) {
      for (const std::string& burst : list(settings, "rd_decerr")) {
        axi_mem::ErrorRule rule;
        rule.burst_number = std::stoll(burst);
        rule.resp = axi_mem::RESP_DECERR;
        mem.rules.push_back(rule);
      }
    }
    configure_failed_writes(settings, mem);
    read_latency_max_ = mem.rd_latency_max;
    mem_.reset(new axi_mem::AxiMem(mem));
    mem_->uninit = garbage_byte;
    model_.garbage = garbage_record;
    hook_memory();
    hook_failed_writes();
    hook_mask_port();
    hook_frame_kinds();
    for (const std::string& word : CaseFile::words(test.get("zone_swap_reads"))) {
      int zone = std::stoi(word);
      if (zone < 0 || zone >= kZones) fail("zone_swap_reads takes zones 0 to 15: " + word);
      swap_zones_.push_back(zone);
    }
    if (!swap_zones_.empty() && (!mask_check_ || test.has("reset") || test.has("fault"))) {
      fail("zone_swap_reads needs mask: check, and no reset or input fault");
    }

    ApbDriver::Port apb;
    apb.psel = &top_->apb_psel;
    apb.penable = &top_->apb_penable;
    apb.pwrite = &top_->apb_pwrite;
    apb.paddr = &top_->apb_paddr;
    apb.pwdata = &top_->apb_pwdata;
    apb.pstrb = &top_->apb_pstrb;
    apb.pprot = &top_->apb_pprot;
    apb.prdata = &top_->apb_prdata;
    apb.pready = &top_->apb_pready;
    apb.pslverr = &top_->apb_pslverr;
    apb_.reset(new ApbDriver(apb));
    apb_->on_done = [this](const ApbDriver::Transfer& transfer) {
      apb_done(transfer);
    };

    VideoSource::Port video;
    video.tvalid = &top_->s_axis_video_tvalid;
    video.tready = &top_->s_axis_video_tready;
    video.tdata = &top_->s_axis_video_tdata;
    video.tuser = &top_->s_axis_video_tuser;
    video.tlast = &top_->s_axis_video_tlast;
    video_.reset(new VideoSource(video));
    video_->on_offer = [this](uint64_t index, const VideoBeat& beat) { long_offered(index, beat); };

    VideoSource::Port short_port;
    short_port.tvalid = &top_->s_axis_short_tvalid;
    short_port.tready = &top_->s_axis_short_tready;
    short_port.tdata = &top_->s_axis_short_tdata;
    short_port.tuser = &top_->s_axis_short_tuser;
    short_port.tlast = &top_->s_axis_short_tlast;
    short_.reset(new TimedVideoSource(short_port));

    StreamSink::Port sink;
    sink.tvalid = &top_->m_axis_video_tvalid;
    sink.tready = &top_->m_axis_video_tready;
    sink.tdata = &top_->m_axis_video_tdata;
    sink.tuser = &top_->m_axis_video_tuser;
    sink.tlast = &top_->m_axis_video_tlast;
    sink_.reset(new StreamSink(sink, seed * 13 + 5));
    sink_->set_stall(static_cast<unsigned>(test.number("out_stall", 0)));
    parse_out_ready(test.get("out_ready"));
    port_check_on_ = test.has("tail") || test.number("port_check", 0) != 0;
    port_check_.fail = [this](const std::string& text) { fail(text, "output_port"); };
    sink_->on_beat = [this](const StreamBeat& beat) {
      observed_.push_back(beat);
      if (port_check_on_) port_check_.beat(beat);
      dump_video(true, beat.data, beat.user, beat.last);
      // kept without the model comparison too, for the blanking sweep
      if (beat.user) {
        output_starts_.push_back(cycle_);
        backlog_.push_back(static_cast<int64_t>(fc_beats_at(cycle_ + 1)) -
                           static_cast<int64_t>(sink_->beats - 1));
      }
    };

    std::string scene = test.get("scene");
    if (scene.empty()) {
      fail("case names no scene");
    } else {
      std::string message;
      if (!load_scene(scenes + "/" + scene + ".raw", scene_, message)) fail(message);
    }
    parse_hdr(scenes + "/" + scene + ".short.raw");
    max_cycles_ = static_cast<uint64_t>(test.number("max_cycles", 3000000));
    progress_limit_ = static_cast<uint64_t>(test.number("progress_clocks", 200000));
    if (test.get("kind") != "registers") {
      poll_interval_ = static_cast<uint64_t>(test.number("counter_poll", 10000));
    }
    compare_ = test.number("compare", 1) != 0;
    idle_done_ = test.number("idle_done", 0) != 0;
    std::string video_path = test.get("video");
    for (int index = 1; index + 1 < argc; index++) {
      if (std::string(argv[index]) == "--video") video_path = argv[index + 1];
    }
    if (video_path == "input") {
      model_.video_input = true;
    } else if (!video_path.empty() && video_path != "denoise") {
      fail("video must be denoise or input");
    }
    timing_.hblank = static_cast<uint32_t>(test.number("hblank", 16));
    timing_.vblank_lines = static_cast<uint32_t>(test.number("vblank", 4));
    timing_.line_clocks = static_cast<uint32_t>(test.number("line_clocks", 0));
    for (const std::string& text : test.all("fault")) parse_fault(text);
    for (const std::string& text : test.all("short_fault")) parse_short_fault(text);

    model_.on_retire = [this](uint64_t frame) { retired_next_ = frame + 1; };
    hook_video_check();
    if (test.has("accuracy")) hook_accuracy();
    if (test.has("bypass_idle")) hook_bypass();
    if (test.has("mask_fg")) hook_mask();
    hook_mask_pairs();
    hook_hdr_rounding();

    // start from a falling rst_n so that the asynchronous reset is seen
    top_->clk = 0;
    top_->rst_n = 1;
    top_->m_axis_video_tready = 1;
    drive_memory();
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() {
    top_->final();
    if (video_dump_) std::fclose(video_dump_);
#if VM_COVERAGE
    if (!coverage_path_.empty()) context_->coveragep()->write(coverage_path_.c_str());
#endif
  }

  std::string coverage_path_;

  int run();

 private:
  // clocking

  void drive_memory() {
    const axi_mem::AxiSub& out = mem_->out();
    top_->m_axi_model_awready = out.awready;
    top_->m_axi_model_wready = out.wready;
    top_->m_axi_model_bvalid = out.bvalid;
    top_->m_axi_model_bid = out.bid;
    top_->m_axi_model_bresp = out.bresp;
    top_->m_axi_model_arready = out.arready;
    top_->m_axi_model_rvalid = out.rvalid;
    top_->m_axi_model_rid = out.rid;
    top_->m_axi_model_rresp = out.rresp;
    top_->m_axi_model_rlast = out.rlast;
    axi_mem::wide_set(top_->m_axi_model_rdata, out.rdata, 16);
    mask_port_->drive(*top_);
  }

  axi_mem::AxiMgr sample_memory() {
    axi_mem::AxiMgr in;
    in.awvalid = top_->m_axi_model_awvalid;
    in.awid = top_->m_axi_model_awid;
    in.awaddr = top_->m_axi_model_awaddr;
    in.awlen = top_->m_axi_model_awlen;
    in.awsize = top_->m_axi_model_awsize;
    in.awburst = top_->m_axi_model_awburst;
    in.wvalid = top_->m_axi_model_wvalid;
    axi_mem::wide_get(top_->m_axi_model_wdata, in.wdata, 16);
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
    return in;
  }

  void tick() {
    drive_memory();
    top_->clk = 0;
    top_->eval();

    check_ports();
    check_model_port_use();
    apb_->before_edge();
    size_t accepted = video_->accepted.size();
    video_->before_edge();
    bool taken = video_->accepted.size() != accepted;
    size_t short_accepted = short_->accepted.size();
    short_->before_edge(cycle_ + 1);
    bool short_taken = short_->accepted.size() != short_accepted;
    if (block_left_ > 0 && --block_left_ == 0) sink_->blocked = false;
    if (sink_->beats != block_beats_) {
      block_beats_ = sink_->beats;
      for (const std::string& text : test_.all("out_block_beat")) {
        auto words = CaseFile::words(text);
        if (words.size() != 2 || std::stoull(words[0]) != block_beats_) continue;
        block_left_ = std::stoull(words[1]);
        sink_->blocked = true;
        std::printf("  output blocked after beat %" PRIu64 " for %" PRIu64 " clocks\n",
                    block_beats_, block_left_);
      }
    }
    if (!in_reset_) sink_->before_edge();
    if (!in_reset_) {
      axi_mem::AxiMgr in = sample_memory();
      if (in.arvalid && mem_->out().arready) ar_check(in);
      if (in.awvalid && mem_->out().awready) aw_check(in);
      mem_->tick(in);
    }
    mask_port_->before_edge(*top_, in_reset_, cycle_);

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
    if (probe_swaps != swap_seen_) {
      swap_seen_ = probe_swaps;
      swap_edges_.push_back(cycle_);
    }

    cut_at_held_start();
    settle_input_beats(taken, short_taken);
    apb_->after_edge();
    video_->after_edge();
    short_->after_edge(cycle_ + 1);
    sink_->after_edge();
    if (!in_reset_) service_irq();
    model_.advance();
    if (mask_check_) mask_check_->poll();
    compare_output();
    track_frame_done();
    poll_counters();
    swap_read_stream();
    if (cycle_ >= max_cycles_ && !timed_out_) {
      timed_out_ = true;
      fail("watchdog: no completion after " + std::to_string(cycle_) + " cycles", "watchdog");
      report_counter_poll();
    }
    check_progress();
  }

  // The counters are read at every FRAME_DONE and every counter_poll clocks
  // while the run goes on, because once a watchdog has stopped the run no
  // register read is answered and the overflow of that run would go unseen.
  void poll_counters() {
    if (in_reset_ || timed_out_ || poll_open_ || apb_->busy()) return;
    if (!poll_due_ && (poll_interval_ == 0 || cycle_ < poll_next_)) return;
    poll_due_ = false;
    poll_open_ = true;
    poll_next_ = cycle_ + poll_interval_;
    poll_started_ = cycle_;
    for (int event = kEvOverflow; event <= kEvMaskError; event++) {
      apb_->post(false, reg_counter(event), 0, 0xF, kTagPoll);
    }
    apb_->post(false, kRegDoneCount, 0, 0xF, kTagPoll);
    apb_->post(false, kRegFrameCount, 0, 0xF, kTagPoll);
  }

  void poll_done(const ApbDriver::Transfer& transfer) {
    if (transfer.addr == kRegDoneCount) {
      done_count_read(transfer.rdata, cycle_);
      return;
    }
    if (transfer.addr == kRegFrameCount) {
      poll_frames_ = transfer.rdata;
      poll_open_ = false;
      poll_cycle_ = poll_started_;
      polled_ = true;
      if (poll_counts_[kEvOverflow] == 0 && poll_reading_[kEvOverflow] != 0) {
        std::printf("  OVERFLOW first read as %u by the poll at cycle %" PRIu64 "\n",
                    poll_reading_[kEvOverflow], poll_started_);
      }
      std::copy(poll_reading_, poll_reading_ + kEvents, poll_counts_);
      return;
    }
    for (int event = kEvOverflow; event <= kEvMaskError; event++) {
      if (transfer.addr == reg_counter(event)) poll_reading_[event] = transfer.rdata;
    }
  }

  void report_counter_poll() {
    if (!polled_) {
      std::printf("  no counter read was answered before the watchdog\n");
      return;
    }
    static const char* const names[kEvents] = {
        "", "", "OVERFLOW", "SHORT_LINE", "LONG_LINE", "EXTRA_LINE",
        "CUT_FRAME", "READ_ERROR", "WRITE_ERROR", "MASK_ERROR"};
    std::string text;
    for (int event = kEvOverflow; event <= kEvMaskError; event++) {
      text += std::string(" ") + names[event] + " " + std::to_string(poll_counts_[event]);
    }
    std::printf("  counters last read at cycle %" PRIu64 ", %" PRIu64
                " cycles before the watchdog:%s, FRAME_COUNT %u, DONE_COUNT %" PRIu64 "\n",
                poll_cycle_, cycle_ - poll_cycle_, text.c_str(), poll_frames_, done_count_);
    if (poll_counts_[kEvOverflow] != 0) {
      std::printf("  the input FIFO overflowed before the watchdog: OVERFLOW %u\n",
                  poll_counts_[kEvOverflow]);
    }
  }

  // out_ready: period=N low=L phase=P for a fixed pattern of tready, and the
  // words line_first, line_last, frame_first and frame_last for one clock of
  // tready low at such beats
  void parse_out_ready(const std::string& text) {
    if (text.empty()) return;
    static const char* const kinds[4] = {"line_first", "line_last", "frame_first", "frame_last"};
    uint32_t period = 0, low = 0, phase = 0;
    for (const auto& item : CaseFile::pairs(text)) {
      bool known = false;
      for (int kind = 0; kind < 4; kind++) {
        if (item.first != kinds[kind]) continue;
        sink_->pulse_at |= 1u << kind;
        known = true;
      }
      if (item.first == "period") {
        period = static_cast<uint32_t>(std::stoul(item.second));
      } else if (item.first == "low") {
        low = static_cast<uint32_t>(std::stoul(item.second));
      } else if (item.first == "phase") {
        phase = static_cast<uint32_t>(std::stoul(item.second));
      } else if (!known) {
        fail("out_ready takes period, low, phase, line_first, line_last, frame_first and"
             " frame_last: " + text);
      }
    }
    if (period != 0 && (low == 0 || low >= period)) fail("out_ready needs 0 < low < period");
    sink_->set_pattern(period, low, phase);
    sink_->frame_lines = static_cast<uint32_t>(test_.number("height", 32));
  }

  // every kind of single-clock deassertion asked for must have hit a beat
  void check_out_ready() {
    static const char* const kinds[4] = {"first beat of a line", "last beat of a line",
                                         "first beat of a frame", "last beat of a frame"};
    for (int kind = 0; kind < 4; kind++) {
      if (!(sink_->pulse_at >> kind & 1u)) continue;
      std::printf("  tready low for one clock at the %s: %" PRIu64 " times\n", kinds[kind],
                  sink_->pulses[kind]);
      if (sink_->pulses[kind] == 0) fail(std::string("tready was never lowered at the ") + kinds[kind]);
    }
    if (!test_.has("overflow_max")) return;
    uint64_t limit = static_cast<uint64_t>(test_.number("overflow_max"));
    std::printf("  input beats dropped %" PRIu64 ", allowed %" PRIu64 "\n", overflow_dropped_, limit);
    if (overflow_dropped_ > limit) {
      fail("the input FIFO dropped " + std::to_string(overflow_dropped_) + " beats");
    }
  }

  // out_block: tready held low for a number of clocks from a beat at the
  // frame controller's input, given by frame and beat from its start of
  // frame. The beat is seen after its edge, so the first clock of the count
  // is taken here, and a start of frame keeps the cycle ahead of that edge,
  // as the output's starts do.
  void block_output(bool user) {
    if (user) {
      input_frame_++;
      input_beat_ = 0;
      input_starts_.push_back(cycle_ - 1);
    } else {
      input_beat_++;
    }
    for (const std::string& text : test_.all("out_block")) {
      auto words = CaseFile::words(text);
      if (words.size() != 3) {
        fail("out_block needs a frame, a beat and a number of clocks: " + text);
        continue;
      }
      if (static_cast<int64_t>(std::stoll(words[0])) != input_frame_ ||
          std::stoull(words[1]) != input_beat_) {
        continue;
      }
      block_left_ = std::stoull(words[2]);
      std::printf("  output blocked at input frame %" PRId64 " beat %" PRIu64 " for %" PRIu64
                  " clocks\n", input_frame_, input_beat_, block_left_);
      sink_->blocked = true;
      if (block_left_ > 0 && --block_left_ == 0) sink_->blocked = false;
    }
  }

  // output progress: ready clocks without a beat taken while the model holds
  // expected beats; the run ends as at the cycle watchdog so that a dead port
  // fails in clocks
  void check_progress() {
    if (in_reset_ || progress_limit_ == 0 || timed_out_) return;
    // a frame left open by dropped beats may hold its last lines until the
    // tail's start of frame ends it
    if (recovery_wait_) {
      progress_clocks_ = 0;
      return;
    }
    if (sink_->beats != progress_beats_ || model_.out.empty()) {
      progress_beats_ = sink_->beats;
      progress_clocks_ = 0;
      return;
    }
    if (!top_->m_axis_video_tready) return;
    if (++progress_clocks_ < progress_limit_) return;
    timed_out_ = true;
    fail("output watchdog: no beat taken in " + std::to_string(progress_clocks_) +
         " clocks with tready high while the model expects " + std::to_string(model_.out.size()) +
         " more", "output_watchdog");
    report_counter_poll();
  }

  template <class Predicate>
  bool wait_for(Predicate done, uint64_t limit, const char* what) {
    uint64_t start = cycle_;
    while (!done()) {
      if (timed_out_) return false;
      if (cycle_ - start > limit) {
        fail(std::string("timeout waiting for ") + what, "timeout");
        return false;
      }
      tick();
    }
    return true;
  }

  // port rules checked every cycle

  void check_ports() {
    // before the first edge an asynchronous reset from a random start state is
    // only seen by the simulator at the first edge, so that cycle is skipped
    if (in_reset_ && cycle_ > 0) {
      if (top_->s_axis_video_tready || top_->s_axis_short_tready || top_->apb_pready ||
          top_->m_axis_video_tvalid || top_->m_axi_model_arvalid ||
          top_->m_axi_model_awvalid || top_->m_axi_model_wvalid ||
          top_->m_axi_model_rready || top_->m_axi_model_bready ||
          top_->m_axi_mask_awvalid || top_->m_axi_mask_wvalid) {
        if (reset_errors_++ == 0) {
          char text[180];
          std::snprintf(text, sizeof text,
                        "a port is active in reset: tready %d short tready %d pready %d tvalid %d"
                        " ar %d aw %d w %d rready %d bready %d mask %d %d %d",
                        top_->s_axis_video_tready, top_->s_axis_short_tready, top_->apb_pready,
                        top_->m_axis_video_tvalid,
                        top_->m_axi_model_arvalid, top_->m_axi_model_awvalid,
                        top_->m_axi_model_wvalid, top_->m_axi_model_rready,
                        top_->m_axi_model_bready, top_->m_axi_mask_awvalid,
                        top_->m_axi_mask_wvalid, top_->m_axi_mask_bready);
          // every case reports it, the reset cases fail on it
          if (test_.get("reset_ports", "report") == "check") {
            fail(text);
          } else {
            std::printf("  note: %s\n", text);
          }
        }
      }
      return;
    }
    if (in_reset_) return;
    if (release_cycles_ > 3 && !top_->s_axis_video_tready) {
      if (tready_errors_++ == 0) fail("s_axis_video_tready low out of reset");
    }
    if (release_cycles_ > 3 && !top_->s_axis_short_tready) {
      if (short_tready_errors_++ == 0) fail("s_axis_short_tready low out of reset");
    }
    release_cycles_++;
  }

  void ar_check(const axi_mem::AxiMgr& in) {
    if (in.arid != 0 || in.arsize != 6 || in.arburst != 1 ||
        top_->m_axi_model_arlock != 0 || (in.araddr & 63) != 0 ||
        top_->m_axi_model_arcache != 3 || top_->m_axi_model_arprot != 0 ||
        top_->m_axi_model_arqos != 0) {
      fail("model AR attributes", "model_port");
    }
    // reads of one frame rise through the model, a new frame starts lower
    if (in.araddr <= last_read_addr_) read_frames_++;
    last_read_addr_ = in.araddr + 64 * static_cast<uint64_t>(in.arlen);
  }

  void aw_check(const axi_mem::AxiMgr& in) {
    if (in.awid != 0 || in.awsize != 6 || in.awburst != 1 ||
        top_->m_axi_model_awlock != 0 || (in.awaddr & 63) != 0 ||
        top_->m_axi_model_awcache != 3 || top_->m_axi_model_awprot != 0 ||
        top_->m_axi_model_awqos != 0) {
      fail("model AW attributes", "model_port");
    }
  }

  void hook_memory() {
    mem_->on_r_beat = [this](const axi_mem::Burst&, uint32_t, uint64_t addr,
                             const uint32_t*, uint32_t resp, bool, uint64_t) {
      model_.on_read(addr, resp);
      model_.on_read(addr + kRecordBytes, resp);
    };
    mem_->on_w_beat = [this](const axi_mem::Burst&, uint32_t, uint64_t addr,
                             const uint32_t* data, uint64_t strb, bool, uint64_t) {
      uint64_t low = strb & 0xFFFFFFFFull;
      uint64_t high = strb >> 32;
      if ((low != 0 && low != 0xFFFFFFFFull) || (high != 0 && high != 0xFFFFFFFFull) ||
          (low == 0 && high != 0)) {
        fail("model write strobes are not whole records", "model_port");
      }
      uint32_t words[16] = {};
      if (low) {
        std::copy(data, data + 8, words);
        model_.on_write(addr, words_to_bits(words));
      }
      if (high) {
        std::copy(data + 8, data + 16, words);
        model_.on_write(addr + kRecordBytes, words_to_bits(words));
      }
    };
    mem_->on_b = [this](const axi_mem::Burst& burst, uint32_t resp, uint64_t) {
      std::vector<uint64_t> addrs;
      for (uint32_t beat = 0; beat <= burst.len; beat++) {
        uint64_t addr = burst.addr + 64ull * beat;
        size_t at = static_cast<size_t>(beat) * 64;
        if (burst.strobes[at]) addrs.push_back(addr);
        if (burst.strobes[at + 32]) addrs.push_back(addr + kRecordBytes);
      }
      model_.on_write_resp(addrs, resp);
    };
  }

  void hook_mask_port() {
    mask_port_.reset(new MaskPort<Vegb_top>(test_, seed_));
    mask_port_->fail = [this](const std::string& text) { fail(text, "mask_port"); };
    mask_port_->on_response = [this](const axi_mem::Burst& burst, uint32_t resp,
                                     uint64_t cycle) {
      if (resp != axi_mem::RESP_OKAY) model_.events[kEvMaskError]++;
      if (mask_check_) mask_check_->response(burst, resp, cycle);
    };
    if (test_.get("mask") != "check") return;
    mask_port_->bready_low_in_reset = true;
    mask_check_.reset(new MaskCheck(mask_port_->memory()));
    mask_check_->fail = [this](const std::string& text) { fail(text, "mask"); };
    mask_check_->max_done_gap = static_cast<uint64_t>(test_.number("done_gap_max", 0));
    mask_check_->request_zone_reads = [this] {
      apb_->post(false, kRegZoneFrame, 0, 0xF, kTagZone);
      for (int zone = 0; zone < kZones; zone++) {
        apb_->post(false, kRegZoneCount + 4 * zone, 0, 0xF, kTagZone);
      }
      apb_->post(false, kRegZoneFrame, 0, 0xF, kTagZone);
    };
    mask_port_->on_burst = [this](const axi_mem::Burst& burst, uint64_t cycle) {
      mask_check_->burst(burst, cycle);
    };
    mask_port_->on_beat = [this](const axi_mem::Burst& burst, uint32_t, uint64_t,
                                 const uint32_t* data, uint64_t strb, uint64_t) {
      mask_check_->beat(burst, data, strb);
    };
    model_.on_frame_start = [this](uint64_t frame, const FrameConfig& cfg) {
      mask_check_->frame_start(frame, cfg);
    };
    model_.on_engine_end = [this](uint64_t frame, bool cut, uint64_t pixels) {
      mask_check_->engine_end(frame, cut, pixels);
    };
  }

  // bypass or model frame, by frame number, for the output line checks
  void hook_frame_kinds() {
    auto before = model_.on_frame_start;
    model_.on_frame_start = [this, before](uint64_t frame, const FrameConfig& cfg) {
      if (before) before(frame, cfg);
      frame_bypass_[frame] = cfg.bypass;
    };
  }

  // installed last, behind the other pair hooks
  void hook_mask_pairs() {
    if (!mask_check_) return;
    auto before = model_.on_pair;
    model_.on_pair = [this, before](uint64_t frame, const Config& cfg, const PixelIn* pixels,
                                    int count, uint64_t pair, const PairOut& out,
                                    uint32_t gain) {
      if (before) before(frame, cfg, pixels, count, pair, out, gain);
      mask_check_->pair(frame, pixels, count, out);
    };
  }

 public:
  void set_mask_dump(const std::string& path) {
    if (mask_check_) mask_check_->dump_path = path;
  }

  void set_video_dump(const std::string& path) {
    if (path.empty()) return;
    video_dump_ = std::fopen(path.c_str(), "wb");
    if (!video_dump_) fail("cannot write " + path);
  }

 private:

  // accuracy against the double-precision model, over the last frames
  struct Accuracy {
    std::vector<DoubleRecord> records;
    double bias = 0.0;
    double bias_abs = 0.0;
    double disagree = 0.0;
    double samples = 0.0;
  } accuracy_;

  void hook_accuracy() {
    uint64_t frames = static_cast<uint64_t>(test_.number("frames", 8));
    uint64_t measured = static_cast<uint64_t>(test_.number("accuracy"));
    model_.on_pair = [this, frames, measured](uint64_t frame, const Config& cfg,
                                              const PixelIn* pixels, int count,
                                              uint64_t pair, const PairOut& out,
                                              uint32_t gain) {
      if (count != 2) return;
      if (accuracy_.records.size() <= pair) accuracy_.records.resize(pair + 1);
      DoubleRecord& real = accuracy_.records[pair];
      DoublePairOut reference = double_process_pair(cfg, pixels, real, false,
                                                    gain / 16384.0);
      if (frame + measured < frames) return;
      for (int pixel = 0; pixel < 2; pixel++) {
        double bias = out.rec.pix[pixel].mu0 / 256.0 - real.pix[pixel].mean[0];
        accuracy_.bias += bias;
        accuracy_.bias_abs += bias < 0 ? -bias : bias;
        if (out.res[pixel].fg != reference.res[pixel].fg) accuracy_.disagree += 1.0;
        accuracy_.samples += 1.0;
      }
    };
  }

  void report_accuracy() {
    if (!test_.has("accuracy")) return;
    double samples = accuracy_.samples > 0 ? accuracy_.samples : 1.0;
    double bias = accuracy_.bias / samples;
    double disagree = 100.0 * accuracy_.disagree / samples;
    std::printf("  accuracy at alpha 0x%04x over the last %lld frames: bias %+.4f LSB,"
                " mean |bias| %.4f LSB, mask disagreement %.4f%% of %.0f pixels\n",
                static_cast<unsigned>(test_.number("alpha")),
                static_cast<long long>(test_.number("accuracy")), bias,
                accuracy_.bias_abs / samples, disagree, accuracy_.samples);
    if (accuracy_.samples == 0) fail("no pixel measured");
    if (bias > 0.25 || bias < -0.25) fail("mean background bias beyond 0.25 LSB");
    if (disagree > 0.2) fail("mask disagreement beyond 0.2%");
  }

  // register access

  enum Tag : uint32_t {
    kTagTest = 0,
    kTagStatus = 1,
    kTagClear = 2,
    kTagGain = 3,
    kTagZone = 4,
    kTagPoll = 5,
    kTagDone = 6,
    kTagSwap = 7
  };

  void apb_done(const ApbDriver::Transfer& transfer) {
    if (transfer.write && transfer.tag == kTagTest) {
      // the HDR registers commit at the long start of frame, exactly
      bool config = regs_.readable(transfer.addr) && !hdr_register(transfer.addr);
      if (config && commits_unseen_ > 0) {
        fail("configuration write while a start of frame waits for its commit");
      }
    }
    if (transfer.write) regs_.write(transfer.addr, transfer.data, transfer.strb);
    if (transfer.error != !regs_.mapped(transfer.addr)) {
      char text[96];
      std::snprintf(text, sizeof text, "pslverr %d on 0x%03x", transfer.error,
                    transfer.addr);
      fail(text);
    }
    switch (transfer.tag) {
      case kTagStatus:
        handle_status(transfer.rdata);
        break;
      case kTagClear:
        irq_busy_ = false;
        break;
      case kTagGain:
        gain_reads_.push_back({gain_frame_.front(), transfer.rdata});
        gain_frame_.pop_front();
        break;
      case kTagZone:
        if (mask_check_) mask_check_->zone_word(transfer.rdata);
        break;
      case kTagPoll:
        poll_done(transfer);
        break;
      case kTagDone:
        done_count_read(transfer.rdata, done_status_cycle_);
        break;
      case kTagSwap:
        // one wait state, so the first access cycle ended one edge before this one
        swap_reads_.push_back({cycle_ + 1 - transfer.wait_cycles,
                               static_cast<int>((transfer.addr - kRegZoneCount) / 4),
                               transfer.rdata, transfer.error});
        break;
      default:
        results_[transfer.id] = transfer;
        break;
    }
  }

  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    uint64_t id = apb_->post(true, addr, data, strb);
    wait_for([this, id] { return results_.count(id) != 0; }, 10000, "apb write");
  }

  ApbDriver::Transfer access(bool is_write, uint32_t addr, uint32_t data = 0,
                             uint32_t strb = 0xF) {
    uint64_t id = apb_->post(is_write, addr, data, strb);
    wait_for([this, id] { return results_.count(id) != 0; }, 10000, "apb access");
    ApbDriver::Transfer result = results_[id];
    results_.erase(id);
    return result;
  }

  uint32_t read(uint32_t addr) { return access(false, addr).rdata; }

  void service_irq() {
    if (!irq_busy_ && top_->irq && enable_irq_) {
      irq_busy_ = true;
      apb_->post(false, kRegIrqStatus, 0, 0xF, kTagStatus);
    }
    while (!gain_due_.empty() && gain_due_.front().cycle <= cycle_) {
      gain_frame_.push_back(gain_due_.front().frame);
      apb_->post(false, kRegGain, 0, 0xF, kTagGain);
      gain_due_.pop_front();
    }
  }

  // every accepted input beat and every output beat, one word each: data in bits 23:0, tuser in
  // bit 24, tlast in bit 25, bit 31 set on output beats
  void dump_video(bool output, uint32_t data, bool user, bool last) {
    if (!video_dump_) return;
    uint32_t word = (data & 0xFFFFFFu) | (user ? 1u << 24 : 0u) | (last ? 1u << 25 : 0u) |
                    (output ? 1u << 31 : 0u);
    std::fwrite(&word, 4, 1, video_dump_);
  }

  // Both streams' beats of this edge go into the merge model with the HDR
  // shadow and HOLD as they stand ahead of this edge's APB write. The merge's
  // output beats then reach the frame controller's FIFO in the edge the model
  // gives them. The probe fires in the edge that writes a dropped beat, and
  // that beat is left out of the block model's input.
  void settle_input_beats(bool taken, bool short_taken) {
    if (taken || short_taken) {
      HdrBeat long_beat;
      HdrBeat short_beat;
      if (taken) {
        const VideoBeat& beat = video_->accepted.back();
        long_beat.data = beat.data;
        long_beat.user = beat.user;
        long_beat.last = beat.last;
      }
      if (short_taken) {
        const VideoBeat& beat = short_->accepted.back();
        short_beat.data = beat.data;
        short_beat.user = beat.user;
        short_beat.last = beat.last;
        if (beat.user) short_starts_taken_++;
      }
      hdr_.clock(cycle_, taken ? &long_beat : nullptr, short_taken ? &short_beat : nullptr,
                 regs_.hdr_shadow(), regs_.hold());
      last_stream_beat_ = cycle_;
    }

    uint64_t drops = probe_drops - probe_seen_;
    probe_seen_ = probe_drops;
    uint64_t due = 0;
    std::vector<MergeBeat> seen;
    seen.swap(hdr_probe_beats);
    while (!hdr_.out.empty() && hdr_.out.front().cycle <= cycle_) {
      HdrOut beat = hdr_.out.front();
      hdr_.out.pop_front();
      if ((beat.cycle < cycle_ || due > 0) && merge_errors_++ < 5) {
        fail("merge model beat for edge " + std::to_string(beat.cycle) + " reached edge " +
             std::to_string(cycle_) + (due > 0 ? " behind another beat" : ""));
      }
      compare_merge_beat(due < seen.size() ? &seen[due] : nullptr, &beat);
      due++;
      frame_controller_beat(beat, drops > 0);
    }
    for (size_t extra = due; extra < seen.size(); extra++) compare_merge_beat(&seen[extra], nullptr);
    if (drops > due && probe_errors_++ < 5) {
      fail("input FIFO drop reported in an edge without a beat at the frame controller's input");
    }
  }

  // the merge's output beat of this edge against the merge model's, where the probe is bound
  void compare_merge_beat(const MergeBeat* seen, const HdrOut* expected) {
    if (!hdr_probe_bound) return;
    merge_compared_++;
    if (seen && expected && seen->data == expected->data && seen->user == expected->user &&
        seen->last == expected->last && seen->merged == expected->merged) {
      return;
    }
    if (merge_differ_++ >= 5) return;
    auto text = [](uint32_t data, bool user, bool last, bool merged) {
      char buffer[80];
      std::snprintf(buffer, sizeof buffer, "data 0x%06x user %d last %d merged %d", data, user,
                    last, merged);
      return std::string(buffer);
    };
    fail("merge output at edge " + std::to_string(cycle_) + ": seen " +
         (seen ? text(seen->data, seen->user, seen->last, seen->merged) : "no beat") +
         ", model " +
         (expected ? text(expected->data, expected->user, expected->last, expected->merged)
                   : "no beat"));
  }

  void frame_controller_beat(const HdrOut& beat, bool dropped) {
    fc_beats_++;
    if (beat.merged) fc_merged_beats_++;
    block_output(beat.user);
    if (!dropped) {
      beat_accepted(beat);
      count_produced(beat);
      return;
    }
    overflow_dropped_++;
    model_.events[kEvOverflow]++;
    if (overflow_dropped_ == 1) first_drop_cycle_ = cycle_;
    last_drop_cycle_ = cycle_;
  }

  // beats written to the frame controller's FIFO up to an edge
  uint64_t fc_beats_at(uint64_t edge) const {
    uint64_t count = fc_beats_;
    for (const HdrOut& beat : hdr_.out) {
      if (beat.cycle > edge) break;
      count++;
    }
    return count;
  }

  // Pixels that the frame controller makes of each kept beat under the line
  // rules, padding included, and starts of frame, over the last FIFO's worth
  // of kept beats.
  void count_produced(const HdrOut& beat) {
    uint32_t pixels = 0;
    if (beat.user) {
      Config cfg = regs_.committed().engine;
      line_.open = true;
      line_.skip = false;
      line_.x = 0;
      line_.y = 0;
      line_.width = cfg.width;
      line_.height = cfg.height;
    }
    if (line_.skip) {
      line_.skip = !beat.last;
    } else if (line_.open) {
      pixels = 1;
      bool end = line_.x + 1 >= line_.width;
      if (beat.last && !end) pixels += line_.width - 1 - line_.x;
      if (end && !beat.last) line_.skip = true;
      if (beat.last || end) {
        line_.x = 0;
        line_.open = ++line_.y < line_.height;
      } else {
        line_.x++;
      }
    }
    produced_.push_back(pixels);
    produced_sum_ += pixels;
    recent_starts_.push_back(beat.user);
    recent_start_count_ += beat.user;
    if (produced_.size() > kFifoBeats) {
      produced_sum_ -= produced_.front();
      produced_.pop_front();
      recent_start_count_ -= recent_starts_.front();
      recent_starts_.pop_front();
    }
  }

  void beat_accepted(const HdrOut& beat) {
    dump_video(false, beat.data, beat.user, beat.last);
    InBeat in;
    in.data = beat.data;
    in.user = beat.user;
    in.last = beat.last;
    in.merged = beat.merged;
    if (beat.user) {
      fc_starts_++;
      bool held = regs_.hold();
      regs_.commit();
      model_.push_commit(regs_.committed(), held);
      width_max_ = std::max(width_max_, regs_.committed().engine.width);
      if (regs_.committed().morph_5x5) kernel_max_ = 5;
      note_commit();
      if (port_check_on_) {
        port_check_.frame_started(regs_.committed().engine.width, regs_.committed().engine.height);
      }
      if (!held) commits_taken_++;
      commits_unseen_++;
    }
    model_.push_beat(in);
  }

  void compare_output() {
    if (!compare_) {
      observed_.clear();
      model_.out.clear();
      return;
    }
    if (plant_frame_ >= 0) plant_expected();
    video_check_.compare(observed_, model_.out);
  }

  // Test only: the first whole-frame beat from plant_frame_ on is changed before it is
  // compared, so the run must fail the comparison.
  void plant_expected() {
    uint64_t frame = static_cast<uint64_t>(plant_frame_);
    if (model_.out.empty() || model_.out.back().frame < frame) return;
    for (OutBeat& beat : model_.out) {
      if (beat.frame < frame || beat.cut) continue;
      std::printf("  planted: expected beat of frame %" PRIu64 " (%u,%u) changed from 0x%06x\n",
                  beat.frame, beat.x, beat.y, beat.data);
      beat.data ^= 1;
      plant_frame_ = -1;
      return;
    }
  }

  void hook_video_check() {
    video_check_.fail = [this](const std::string& text) { fail(text, "video"); };
    video_check_.more_output = [this] {
      return !streams_idle() || model_.beats_pending() || model_.video_pending();
    };
    video_check_.on_beat = [this](const StreamBeat& seen, const OutBeat& expected) {
      note_output(seen, expected);
      if (!out_line_open_) {
        auto kind = frame_bypass_.find(expected.frame);
        line_tags_[seen.cycle] = {expected.frame, expected.y,
                                  kind != frame_bypass_.end() && kind->second};
      }
      out_line_open_ = !seen.last;
      output_beats_++;
      if (tail_first_ >= 0 && expected.frame >= static_cast<uint64_t>(tail_first_) &&
          expected.last && !expected.cut && expected.y + 1 == tail_height_) {
        tail_frames_out_++;
      }
    };
  }

  void handle_status(uint32_t status) {
    uint32_t mine = status & 0x3;
    if (status & 1) {
      starts_seen_++;
      if (commits_unseen_ > 0) commits_unseen_--;
    }
    if (mine) {
      apb_->post(true, kRegIrqStatus, mine, 0xF, kTagClear);
    } else {
      irq_busy_ = false;
    }
    // DONE_COUNT is read after the clear, so a frame done in between is
    // either in the count or sets the status bit again
    if (status & 2) {
      dones_seen_++;
      done_status_cycle_ = cycle_;
      apb_->post(false, kRegDoneCount, 0, 0xF, kTagDone);
    }
  }

  // Frames done since reset, from DONE_COUNT. Each newly counted frame is
  // done for the mask check from the status read that found FRAME_DONE, and
  // the gain is read for the last one.
  void done_count_read(uint32_t value, uint64_t cycle) {
    uint64_t count = value;
    uint64_t started = model_.frames_started() - epoch_first_;
    if (count < done_count_ || count > started) {
      if (done_count_errors_++ < 5) {
        fail("DONE_COUNT reads " + std::to_string(value) + " after " +
             std::to_string(done_count_) + " frames done, " + std::to_string(started) +
             " started", "frame_done");
      }
      return;
    }
    if (count == done_count_) return;
    for (uint64_t frame = done_count_; frame < count; frame++) {
      if (mask_check_) mask_check_->frame_done(epoch_first_ + frame, cycle);
    }
    done_count_ = count;
    // the gain read 300 clocks on belongs to the last frame done by then
    uint64_t last = epoch_first_ + count - 1;
    if (done_next_ > last + 1) last = done_next_ - 1;
    gain_due_.push_back({cycle_ + 300, last});
    poll_due_ = true;
  }

  VideoCheck video_check_;
  PortFrameCheck port_check_;
  bool port_check_on_ = false;

  // when the model has each frame done, for the gain reads
  void track_frame_done() {
    if (!compare_) return;
    while (done_next_ < retired_next_ &&
           (model_.out.empty() || model_.out.front().frame > done_next_)) {
      done_next_++;
    }
  }

  uint64_t retired_next_ = 0;
  uint64_t done_next_ = 0;

  // chroma drift from the stored records

  struct ChromaMeans {
    double cb = 0.0;
    double cr = 0.0;
    uint32_t count_min = UINT32_MAX;
    uint32_t count_max = 0;
  };

  // means over every pair of the model region, in 10-bit code values
  ChromaMeans chroma_means() {
    uint32_t size = regs_.read(kRegFrameSize);
    uint64_t pairs = static_cast<uint64_t>((size & 0xFFF) / 2) * ((size >> 16) & 0xFFF);
    uint64_t base = regs_.read(kRegModelBaseLo) |
                    (static_cast<uint64_t>(regs_.read(kRegModelBaseHi)) << 32);
    ChromaMeans means;
    for (uint64_t pair = 0; pair < pairs; pair++) {
      uint8_t bytes[32];
      mem_->read_bytes(base + 32 * pair, bytes, 32);
      uint64_t upper = 0;
      for (int byte = 0; byte < 8; byte++) {
        upper |= static_cast<uint64_t>(bytes[24 + byte]) << (8 * byte);
      }
      // record bits 231:218, 245:232 and 251:246, counted from bit 192
      means.cb += static_cast<double>((upper >> 26) & 0x3FFF) / 16.0;
      means.cr += static_cast<double>((upper >> 40) & 0x3FFF) / 16.0;
      uint32_t count = static_cast<uint32_t>((upper >> 54) & 0x3F);
      means.count_min = std::min(means.count_min, count);
      means.count_max = std::max(means.count_max, count);
    }
    if (pairs) {
      means.cb /= static_cast<double>(pairs);
      means.cr /= static_cast<double>(pairs);
    }
    return means;
  }

  void measure_chroma_before(uint32_t frame) {
    if (!test_.has("chroma_drift")) return;
    auto words = CaseFile::words(test_.get("chroma_drift"));
    if (words.empty() || std::stoul(words[0]) != frame) return;
    // every earlier frame must have landed in memory before the records are read
    drain();
    drift_before_ = chroma_means();
    drift_measured_ = true;
  }

  void check_chroma_drift() {
    if (!test_.has("chroma_drift")) return;
    auto words = CaseFile::words(test_.get("chroma_drift"));
    uint32_t frames = static_cast<uint32_t>(test_.number("frames", 8));
    if (words.size() != 3 || std::stoul(words[0]) >= frames) {
      fail("chroma_drift needs a step frame before the last frame, the Cb and the Cr level");
      return;
    }
    if (!drift_measured_) {
      fail("no record read before the chroma step");
      return;
    }
    uint32_t step = static_cast<uint32_t>(std::stoul(words[0]));
    uint32_t learn = regs_.read(kRegLearn);
    uint32_t alpha = learn & 0xFFFF;
    uint32_t fast_count = (learn >> 16) & 0x3F;
    // the pair's count at frame f is f, and the rate is alpha from fast_count on
    if (step < fast_count) fail("the chroma step falls inside fast learning");
    uint32_t after_frames = frames - step;
    double share = 1.0 - std::pow(1.0 - alpha / 65536.0, after_frames);
    ChromaMeans after = chroma_means();
    const char* names[2] = {"Cb", "Cr"};
    double before_mean[2] = {drift_before_.cb, drift_before_.cr};
    double after_mean[2] = {after.cb, after.cr};
    for (int channel = 0; channel < 2; channel++) {
      double target = std::stod(words[1 + channel]);
      double expected = (target - before_mean[channel]) * share;
      double moved = after_mean[channel] - before_mean[channel];
      double slack = std::max(0.5 * std::fabs(expected), 0.1);
      std::printf("  %s background mean %.4f before the step, %.4f after %u frames:"
                  " moved %+.4f LSB, expected %+.4f, allowed %.4f to %.4f\n",
                  names[channel], before_mean[channel], after_mean[channel], after_frames,
                  moved, expected, expected - slack, expected + slack);
      if (std::fabs(moved - expected) > slack) {
        fail(std::string(names[channel]) + " background did not follow the scene at the set rate");
      }
    }
    uint32_t count = std::min(frames, kCountMax);
    std::printf("  record counts %u to %u, expected %u\n", after.count_min, after.count_max, count);
    if (after.count_min != count || after.count_max != count) {
      fail("a pair did not learn in every frame");
    }
  }

  // full bypass: model port traffic only for model frames, and the model
  // initialized after a bypass run

  void hook_bypass() {
    bypass_check_ = true;
    // the record and beat counts below hold for complete frames only
    for (const ScheduledFault& item : faults_) {
      if (item.fault.kind == VideoFault::kTruncate ||
          item.fault.kind == VideoFault::kTruncateLast ||
          item.fault.kind == VideoFault::kUserMidLine) {
        fail("bypass_idle needs complete frames");
      }
    }
    if (test_.has("reset")) fail("bypass_idle needs a case without reset");
    auto before = model_.on_pair;
    model_.on_pair = [this, before](uint64_t frame, const Config& cfg, const PixelIn* pixels,
                                    int count, uint64_t pair, const PairOut& out,
                                    uint32_t gain) {
      if (before) before(frame, cfg, pixels, count, pair, out, gain);
      check_initialized(frame, cfg, pixels, count, pair, out);
    };
  }

  void note_commit() {
    frame_configs_.push_back(regs_.committed());
    const FrameConfig& cfg = frame_configs_.back();
    if (cfg.bypass) return;
    last_model_frame_ = static_cast<int64_t>(frame_configs_.size()) - 1;
    uint64_t records = static_cast<uint64_t>(cfg.engine.width / 2) * cfg.engine.height;
    owed_records_ += records;
    owed_read_beats_ += (records + 1) / 2;
  }

  bool frame_is_bypass(int64_t frame) const {
    return frame >= 0 && static_cast<size_t>(frame) < frame_configs_.size() &&
           frame_configs_[frame].bypass;
  }

  // true while every frame from the one at the output to the last one taken
  // at the input is a bypass frame
  bool bypass_window() const {
    return frame_is_bypass(out_frame_) && last_model_frame_ < out_frame_;
  }

  void note_output(const StreamBeat& seen, const OutBeat& expected) {
    if (!bypass_check_) return;
    int64_t frame = static_cast<int64_t>(expected.frame);
    if (frame != out_frame_) {
      bool bypass = frame_is_bypass(frame);
      if (out_frame_ >= 0 && bypass != frame_is_bypass(out_frame_)) {
        uint64_t gap = seen.cycle - last_out_cycle_;
        uint64_t& shortest = bypass ? gap_into_bypass_ : gap_out_of_bypass_;
        shortest = std::min(shortest, gap);
      }
      if (bypass) bypass_frames_out_++;
      out_frame_ = frame;
    }
    last_out_cycle_ = seen.cycle;
  }

  void check_model_port_use() {
    if (!bypass_check_ || in_reset_) return;
    bool read = top_->m_axi_model_arvalid;
    bool write = top_->m_axi_model_awvalid || top_->m_axi_model_wvalid;
    if (read && read_beats_ >= owed_read_beats_ && port_read_errors_++ == 0) {
      fail("model read beyond the records of the model frames taken");
    }
    if (write && model_.checked_records >= owed_records_ && port_write_errors_++ == 0) {
      fail("model write beyond the records of the model frames taken");
    }
    if (read && mem_->out().arready) read_beats_ += top_->m_axi_model_arlen + 1u;
    if (!bypass_window()) return;
    bypass_cycles_++;
    if (read || write) {
      if (bypass_busy_cycles_++ == 0) fail("model port not idle during a bypass frame");
    }
  }

  void check_initialized(uint64_t frame, const Config& cfg, const PixelIn* pixels, int count,
                         uint64_t pair, const PairOut& out) {
    if (frame == 0 || !frame_is_bypass(static_cast<int64_t>(frame) - 1) ||
        frame_is_bypass(static_cast<int64_t>(frame))) {
      return;
    }
    initialized_pairs_[frame]++;
    uint32_t vfloor = std::max(cfg.var_min, 1u);
    uint32_t vinit = std::max(std::min(cfg.init_var, cfg.var_max), vfloor);
    Record expected;
    bool pad = false;
    bool init = true;
    for (int index = 0; index < 2; index++) {
      uint32_t luma = index < count ? pixels[index].luma : kVoidLuma;
      if (index >= count || pixels[index].pad) pad = true;
      if (index < count && !pixels[index].init) init = false;
      expected.pix[index].w0 = kWeightOne;
      expected.pix[index].mu0 = luma << 8;
      expected.pix[index].var0 = vinit;
    }
    expected.cb = pixels[0].chroma << 4;
    expected.cr = (count > 1 ? pixels[1].chroma : kVoidChroma) << 4;
    expected.count = pad ? 0 : 1;
    if ((!init || !(out.rec == expected)) && init_errors_++ < 5) {
      fail("frame " + std::to_string(frame) + " pair " + std::to_string(pair) +
           (init ? " is not an initialized record" : " is not marked for initialization"));
    }
  }

  void check_bypass() {
    if (!bypass_check_) return;
    uint64_t after_bypass = 0;
    for (size_t frame = 1; frame < frame_configs_.size(); frame++) {
      if (frame_configs_[frame].bypass || !frame_configs_[frame - 1].bypass) continue;
      after_bypass++;
      const Config& cfg = frame_configs_[frame].engine;
      uint64_t pairs = static_cast<uint64_t>(cfg.width / 2) * cfg.height;
      if (initialized_pairs_[frame] != pairs) {
        fail("frame " + std::to_string(frame) + " after a bypass run initialized " +
             std::to_string(initialized_pairs_[frame]) + " of " + std::to_string(pairs) +
             " pairs");
      }
    }
    uint64_t initialized = 0;
    for (const auto& item : initialized_pairs_) initialized += item.second;
    std::printf("  bypass frames at the output %" PRIu64 ", model frames after a bypass run %"
                PRIu64 ", pairs checked as initialized %" PRIu64 "\n",
                bypass_frames_out_, after_bypass, initialized);
    std::printf("  bypass output window %" PRIu64 " cycles, model port busy in %" PRIu64
                " of them\n", bypass_cycles_, bypass_busy_cycles_);
    std::printf("  shortest gap at the output into bypass %" PRIu64 ", out of bypass %" PRIu64
                " cycles\n", gap_into_bypass_, gap_out_of_bypass_);
    std::printf("  model reads %" PRIu64 " of %" PRIu64 " beats, writes %" PRIu64 " of %" PRIu64
                " records\n", read_beats_, owed_read_beats_, model_.checked_records,
                owed_records_);
    if (bypass_frames_out_ == 0) fail("no bypass frame reached the output");
    if (after_bypass == 0) fail("no model frame followed a bypass run");
    if (read_beats_ != owed_read_beats_) fail("model reads differ from the records of the model frames");
    if (model_.checked_records != owed_records_) {
      fail("model writes differ from the records of the model frames");
    }
  }

  // foreground pixels of a rectangle, from the model's results, which hold
  // for the block because its records match the model bit for bit

  struct MaskRule {
    uint64_t first = 0;
    uint64_t last = 0;
    uint32_t x0 = 0, y0 = 0, x1 = 0, y1 = 0;
    uint64_t low = 0;
    uint64_t high = 0;
    std::map<uint64_t, uint64_t> pixels;
    std::map<uint64_t, uint64_t> foreground;
  };
  std::vector<MaskRule> mask_rules_;

  void hook_mask() {
    uint64_t frames = static_cast<uint64_t>(test_.number("frames", 8));
    for (const std::string& text : test_.all("mask_fg")) {
      auto words = CaseFile::words(text);
      if (words.size() != 8) {
        fail("mask_fg needs first and last frame, x0 y0 x1 y1, and the lowest and highest count");
        continue;
      }
      MaskRule rule;
      rule.first = std::stoull(words[0]);
      rule.last = words[1] == "end" ? frames - 1 : std::stoull(words[1]);
      rule.x0 = std::stoul(words[2]);
      rule.y0 = std::stoul(words[3]);
      rule.x1 = std::stoul(words[4]);
      rule.y1 = std::stoul(words[5]);
      rule.low = std::stoull(words[6]);
      rule.high = std::stoull(words[7]);
      if (rule.first > rule.last || rule.last >= frames) fail("mask_fg frames outside the run");
      mask_rules_.push_back(rule);
    }
    auto before = model_.on_pair;
    model_.on_pair = [this, before](uint64_t frame, const Config& cfg, const PixelIn* pixels,
                                    int count, uint64_t pair, const PairOut& out,
                                    uint32_t gain) {
      if (before) before(frame, cfg, pixels, count, pair, out, gain);
      for (MaskRule& rule : mask_rules_) {
        if (frame < rule.first + epoch_first_ || frame > rule.last + epoch_first_) continue;
        for (int index = 0; index < count; index++) {
          const PixelIn& pixel = pixels[index];
          if (pixel.pad || pixel.x < rule.x0 || pixel.x > rule.x1 || pixel.line < rule.y0 ||
              pixel.line > rule.y1) {
            continue;
          }
          rule.pixels[frame - epoch_first_]++;
          if (out.res[index].fg) rule.foreground[frame - epoch_first_]++;
        }
      }
    };
  }

  void check_mask() {
    for (size_t index = 0; index < mask_rules_.size(); index++) {
      MaskRule& rule = mask_rules_[index];
      uint64_t area = static_cast<uint64_t>(rule.x1 - rule.x0 + 1) * (rule.y1 - rule.y0 + 1);
      std::string counts;
      for (uint64_t frame = rule.first; frame <= rule.last; frame++) {
        uint64_t fg = rule.foreground[frame];
        counts += " " + std::to_string(fg);
        if (rule.pixels[frame] != area) {
          fail("mask_fg " + std::to_string(index) + ": frame " + std::to_string(frame) + " has " +
               std::to_string(rule.pixels[frame]) + " of " + std::to_string(area) + " pixels",
               "mask_fg");
        } else if (fg < rule.low || fg > rule.high) {
          fail("mask_fg " + std::to_string(index) + ": frame " + std::to_string(frame) + " has " +
               std::to_string(fg) + " foreground pixels, expected " + std::to_string(rule.low) +
               " to " + std::to_string(rule.high), "mask_fg");
        }
      }
      std::printf("  foreground in (%u,%u)-(%u,%u), frames %" PRIu64 " to %" PRIu64 ":%s\n",
                  rule.x0, rule.y0, rule.x1, rule.y1, rule.first, rule.last, counts.c_str());
    }
  }

  ChromaMeans drift_before_;
  bool drift_measured_ = false;
  bool bypass_check_ = false;
  std::vector<FrameConfig> frame_configs_;
  std::map<uint64_t, uint64_t> initialized_pairs_;
  int64_t last_model_frame_ = -1;
  int64_t out_frame_ = -1;
  uint64_t last_out_cycle_ = 0;
  uint64_t gap_into_bypass_ = UINT64_MAX;
  uint64_t gap_out_of_bypass_ = UINT64_MAX;
  uint64_t bypass_frames_out_ = 0;
  uint64_t owed_records_ = 0;
  uint64_t owed_read_beats_ = 0;
  uint64_t read_beats_ = 0;
  uint64_t bypass_cycles_ = 0;
  uint64_t bypass_busy_cycles_ = 0;
  uint64_t port_read_errors_ = 0;
  uint64_t port_write_errors_ = 0;
  uint64_t init_errors_ = 0;

  // input beats inside the block when each output frame starts
  std::vector<int64_t> backlog_;
  std::vector<uint64_t> input_starts_;
  std::vector<uint64_t> output_starts_;

  // output lines by the cycle of their first beat
  struct LineTag {
    uint64_t frame = 0;
    uint32_t y = 0;
    bool bypass = false;
  };
  std::map<uint64_t, LineTag> line_tags_;
  std::map<uint64_t, bool> frame_bypass_;
  bool out_line_open_ = false;

  // zone_swap_reads: edges that loaded the readable zone bank, seen through the probe, and the
  // zone count reads aimed at them
  struct SwapRead {
    uint64_t access_edge;
    int zone;
    uint32_t value;
    bool error;
  };
  uint64_t swap_seen_ = probe_swaps;
  std::vector<uint64_t> swap_edges_;
  std::vector<SwapRead> swap_reads_;
  std::vector<int> swap_zones_;
  int64_t swap_latency_ = -1;
  uint64_t swap_posted_ = 0;

  // beats dropped by the input FIFO, seen through the probe
  uint64_t probe_seen_ = probe_drops;
  uint64_t probe_errors_ = 0;
  uint64_t overflow_dropped_ = 0;
  uint64_t first_drop_cycle_ = 0;
  uint64_t last_drop_cycle_ = 0;

  // failed model writes that leave other data in memory
  uint64_t failed_bursts_ = 0;
  uint64_t failed_records_ = 0;
  uint64_t failed_errors_ = 0;

  // idle_done, and a start of frame that is its stream's last beat
  bool idle_done_ = false;
  uint64_t held_start_edge_ = 0;

  // the recovery time's terms
  static constexpr size_t kFifoBeats = 4096;
  struct LineState {
    bool open = false;
    bool skip = false;
    uint32_t x = 0;
    uint32_t y = 0;
    uint32_t width = 0;
    uint32_t height = 0;
  } line_;
  std::deque<uint32_t> produced_;
  uint64_t produced_sum_ = 0;
  std::deque<bool> recent_starts_;
  uint64_t recent_start_count_ = 0;
  uint32_t width_max_ = 0;
  uint32_t kernel_max_ = 3;
  uint32_t read_latency_max_ = 0;

  // good frames after the recovery time
  int64_t tail_first_ = -1;
  uint32_t tail_count_ = 0;
  uint64_t tail_frames_out_ = 0;
  uint64_t tail_drops_before_ = 0;
  uint32_t tail_height_ = 0;
  bool recovery_wait_ = false;

  // reset

  void apply_reset(uint32_t cycles) {
    model_.advance();
    top_->rst_n = 0;
    in_reset_ = true;
    release_cycles_ = 0;
    apb_->flush();
    results_.clear();
    gain_frame_.clear();
    enable_irq_ = false;
    video_->flush();
    short_->flush();
    short_pending_.clear();
    hdr_.reset();
    hdr_probe_beats.clear();
    sink_->reset();
    mem_->reset();
    mask_port_->reset();
    observed_.clear();
    port_check_.reset();
    out_line_open_ = false;
    irq_busy_ = false;
    gain_due_.clear();
    poll_open_ = false;
    poll_due_ = false;
    for (uint32_t index = 0; index < cycles; index++) tick();
    model_.reset();
    if (mask_check_) mask_check_->reset();
    regs_.reset();
    epoch_first_ = model_.first_frame_of_epoch();
    ended_at_epoch_ = model_.frames_ended();
    starts_seen_ = dones_seen_ = 0;
    done_count_ = 0;
    retired_next_ = done_next_ = epoch_first_;
    line_ = LineState();
    produced_.clear();
    produced_sum_ = 0;
    recent_starts_.clear();
    recent_start_count_ = 0;
    commits_taken_ = 0;
    commits_unseen_ = 0;
    fc_starts_ = 0;
    read_frames_ = 0;
    last_read_addr_ = 0;
    top_->rst_n = 1;
    in_reset_ = false;
  }

  // configuration

  void write_config(bool first);
  void write_mask_config();
  void randomize_mask_config(const std::set<std::string>& fields);
  void randomize_config();
  VideoFrame next_frame(uint32_t index);
  void parse_fault(const std::string& text);
  bool read_fault(const std::vector<std::string>& words, VideoFault& fault);
  void parse_hdr(const std::string& short_scene);
  void parse_short_fault(const std::string& text);
  void push_long_frame(uint32_t number, const VideoTiming& timing,
                       const std::vector<VideoFault>& faults);
  void long_offered(uint64_t index, const VideoBeat& beat);
  void schedule_short(const ShortFrame& item, uint64_t long_edge);
  uint32_t draw_pair_gap(uint32_t percent, uint64_t& count);
  bool streams_idle() const;
  void wait_frame_starts(uint32_t number);
  void write_between(uint32_t number);
  void write_curve(uint32_t number);
  void randomize_hdr();
  void hook_hdr_rounding();
  void check_hdr();
  bool drain();
  void overflow_window(uint32_t first, uint32_t count, uint32_t& frame_number);
  void run_tail(uint32_t first);
  uint64_t recovery_clocks() const;
  void check_recovered(uint64_t idle);
  void check_tail();
  void check_line_rate();
  void final_checks();
  void check_registers();
  void swap_read_stream();
  void check_swap_reads();
  void check_backlog();
  void check_delay_growth();
  void configure_failed_writes(std::map<std::string, std::string>& settings,
                               axi_mem::Config& mem);
  void hook_failed_writes();
  void check_failed_write(const axi_mem::Burst& burst, uint32_t resp);
  void check_failed_writes();
  void cut_at_held_start();
  bool finish_idle();

  static void range(std::map<std::string, std::string>& settings, const std::string& key,
                    uint32_t& low, uint32_t& high, uint32_t low_default,
                    uint32_t high_default) {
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

  // A check without a name of its own is named after the function that makes it, less its
  // check_ prefix. The runner matches these names against the known failures.
  void fail(const std::string& text, const char* check = __builtin_FUNCTION()) {
    std::string name = check;
    if (name.compare(0, 6, "check_") == 0) name.erase(0, 6);
    failures_++;
    failed_checks_.insert(name);
    if (failures_ <= 40) {
      std::printf("ERROR [%s] cycle %" PRIu64 ": %s\n", name.c_str(), cycle_, text.c_str());
    }
    if (stop_at_failure_) throw StopRun();
  }

  const CaseFile& test_;
  uint32_t seed_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vegb_top> top_;
  std::unique_ptr<axi_mem::AxiMem> mem_;
  std::unique_ptr<MaskPort<Vegb_top>> mask_port_;
  std::unique_ptr<MaskCheck> mask_check_;
  std::unique_ptr<ApbDriver> apb_;
  std::unique_ptr<VideoSource> video_;
  std::unique_ptr<TimedVideoSource> short_;
  std::unique_ptr<StreamSink> sink_;
  RegModel regs_;
  TopModel model_;
  std::vector<VideoFrame> scene_;
  std::vector<ScheduledFault> faults_;

  // HDR merge: the model, the short stream and its frames
  HdrModel hdr_;
  HdrDrive drive_;
  std::vector<VideoFrame> short_scene_;
  std::vector<ShortFault> short_faults_;
  std::deque<ShortFrame> short_pending_;
  std::mt19937 gap_rng_;
  // long frames by the number of their first beat, their first edges, the
  // last beat with tuser of each, and the edges of the short frames' starts
  std::map<uint64_t, uint32_t> long_first_;
  std::map<uint32_t, uint64_t> long_edge_;
  std::map<uint32_t, uint64_t> long_last_user_;
  std::map<uint32_t, uint64_t> short_last_user_edge_;
  std::vector<uint64_t> short_start_edges_;
  uint64_t short_free_edge_ = 0;
  uint64_t short_starts_taken_ = 0;
  uint64_t long_gaps_ = 0;
  uint64_t short_gaps_ = 0;
  uint64_t last_stream_beat_ = 0;
  uint64_t fc_beats_ = 0;
  uint64_t fc_merged_beats_ = 0;
  uint64_t fc_starts_ = 0;
  uint64_t merge_errors_ = 0;
  uint64_t merge_compared_ = 0;
  uint64_t merge_differ_ = 0;
  uint64_t short_tready_errors_ = 0;
  struct Rounding {
    bool on = false;
    uint64_t pixels = 0;
    double luma_sum = 0.0;
    double chroma_sum = 0.0;
    double luma_worst = 0.0;
    double chroma_worst = 0.0;
    uint64_t beyond = 0;
  } rounding_;
  VideoTiming timing_;
  std::deque<StreamBeat> observed_;
  FILE* video_dump_ = nullptr;
  struct GainCheck {
    uint64_t cycle;
    uint64_t frame;
  };
  std::deque<GainCheck> gain_due_;
  std::vector<std::pair<uint64_t, uint32_t>> gain_reads_;
  std::deque<uint64_t> gain_frame_;
  std::map<uint64_t, ApbDriver::Transfer> results_;
  bool enable_irq_ = false;
  uint64_t poll_interval_ = 0;
  uint64_t poll_next_ = 0;
  uint64_t poll_started_ = 0;
  uint64_t poll_cycle_ = 0;
  bool poll_due_ = false;
  bool poll_open_ = false;
  bool polled_ = false;
  uint32_t poll_reading_[kEvents] = {};
  uint32_t poll_counts_[kEvents] = {};
  uint32_t poll_frames_ = 0;
  bool compare_ = true;

 public:
  uint64_t cycle_ = 0;
  uint64_t max_cycles_ = 0;
  bool timed_out_ = false;
  uint64_t progress_limit_ = 0;
  int64_t input_frame_ = -1;
  uint64_t input_beat_ = 0;
  uint64_t block_left_ = 0;
  uint64_t block_beats_ = 0;
  uint64_t progress_clocks_ = 0;
  uint64_t progress_beats_ = 0;
  uint64_t failures_ = 0;
  std::set<std::string> failed_checks_;
  bool stop_at_failure_ = false;
  int64_t plant_frame_ = -1;
  bool in_reset_ = true;
  uint64_t release_cycles_ = 0;
  uint64_t reset_errors_ = 0;
  uint64_t tready_errors_ = 0;
  uint64_t output_beats_ = 0;
  bool irq_busy_ = false;
  uint64_t starts_seen_ = 0;
  uint64_t dones_seen_ = 0;
  uint64_t done_count_ = 0;
  uint64_t done_count_errors_ = 0;
  uint64_t done_status_cycle_ = 0;
  uint64_t commits_taken_ = 0;
  uint64_t commits_unseen_ = 0;
  uint64_t epoch_first_ = 0;
  uint64_t read_frames_ = 0;
  uint64_t last_read_addr_ = 0;
  uint64_t ended_at_epoch_ = 0;
  uint64_t first_access_checks_ = 0;
};

}  // namespace
}  // namespace egb

namespace egb {
namespace {

void Bench::parse_fault(const std::string& text) {
  std::vector<std::string> words = CaseFile::words(text);
  if (words.size() < 2) {
    fail("bad fault line: " + text);
    return;
  }
  ScheduledFault item;
  item.frame = static_cast<uint32_t>(std::stoul(words[0]));
  if (read_fault(words, item.fault)) faults_.push_back(item);
}

// F KIND [LINE [LENGTH]]
bool Bench::read_fault(const std::vector<std::string>& words, VideoFault& fault) {
  const std::string& kind = words[1];
  VideoFault item;
  if (kind == "short_line") {
    item.kind = VideoFault::kShortLine;
  } else if (kind == "long_line") {
    item.kind = VideoFault::kLongLine;
  } else if (kind == "missing_last") {
    item.kind = VideoFault::kMissingLast;
  } else if (kind == "extra_lines") {
    item.kind = VideoFault::kExtraLines;
  } else if (kind == "truncate") {
    item.kind = VideoFault::kTruncate;
  } else if (kind == "truncate_last") {
    item.kind = VideoFault::kTruncateLast;
  } else if (kind == "user_mid_line") {
    item.kind = VideoFault::kUserMidLine;
  } else {
    fail("unknown fault " + kind);
    return false;
  }
  if (words.size() > 2) item.line = static_cast<uint32_t>(std::stoul(words[2]));
  if (words.size() > 3) item.length = static_cast<uint32_t>(std::stoul(words[3]));
  fault = item;
  return true;
}

// hdr: stagger=N short_hblank=H short_vblank=V short_gap=P long_gap=P short_offset=C
void Bench::parse_hdr(const std::string& short_scene) {
  // a line aimed at a frame that the case never sends would check nothing
  uint32_t frames = static_cast<uint32_t>(test_.number("frames", 8));
  for (const char* key : {"between_reg", "hdr_curve", "short_fault"}) {
    for (const std::string& text : test_.all(key)) {
      auto words = CaseFile::words(text);
      bool shape = std::string(key) == "between_reg" ? words.size() == 3 : words.size() >= 2;
      if (!shape || std::stoul(words[0]) >= frames) {
        fail(std::string(key) + " needs a frame of the case and its arguments: " + text);
      }
    }
  }
  if (!test_.has("hdr")) {
    for (const char* key : {"short_fault", "between_reg", "hdr_check"}) {
      if (test_.has(key)) fail(std::string(key) + " needs the hdr key");
    }
    return;
  }
  drive_.on = true;
  bool stagger = false;
  for (const auto& item : CaseFile::pairs(test_.get("hdr"))) {
    uint32_t value = static_cast<uint32_t>(std::stoul(item.second));
    if (item.first == "stagger") {
      drive_.stagger = value;
      stagger = true;
    } else if (item.first == "short_hblank") {
      drive_.own_hblank = true;
      drive_.hblank = value;
    } else if (item.first == "short_vblank") {
      drive_.own_vblank = true;
      drive_.vblank = value;
    } else if (item.first == "short_gap") {
      drive_.short_gap = value;
    } else if (item.first == "long_gap") {
      drive_.long_gap = value;
    } else if (item.first == "short_offset") {
      drive_.offset = value;
    } else {
      fail("hdr takes stagger, short_hblank, short_vblank, short_gap, long_gap and short_offset: " +
           test_.get("hdr"));
    }
  }
  if (!stagger) fail("hdr needs stagger=N");
  if (drive_.short_gap > 100 || drive_.long_gap > 100) fail("hdr gaps are percentages");
  if (drive_.long_gap) {
    uint32_t percent = drive_.long_gap;
    video_->pair_gap = [this, percent] { return draw_pair_gap(percent, long_gaps_); };
  }
  std::string message;
  if (!load_scene(short_scene, short_scene_, message)) fail(message);
}

uint32_t Bench::draw_pair_gap(uint32_t percent, uint64_t& count) {
  if (std::uniform_int_distribution<uint32_t>(0, 99)(gap_rng_) >= percent) return 0;
  count++;
  return std::uniform_int_distribution<uint32_t>(1, 3)(gap_rng_);
}

// short_fault: F KIND ARGS, the kinds of fault plus drop_frame, extra_frame and drop_line Y
void Bench::parse_short_fault(const std::string& text) {
  std::vector<std::string> words = CaseFile::words(text);
  if (words.size() < 2) {
    fail("bad short_fault line: " + text);
    return;
  }
  ShortFault item;
  item.frame = static_cast<uint32_t>(std::stoul(words[0]));
  const std::string& kind = words[1];
  if (kind == "drop_frame") {
    item.kind = ShortFault::kDropFrame;
  } else if (kind == "extra_frame") {
    item.kind = ShortFault::kExtraFrame;
  } else if (kind == "drop_line") {
    item.kind = ShortFault::kDropLine;
    if (words.size() != 3) {
      fail("drop_line needs a line: " + text);
      return;
    }
    item.line = static_cast<uint32_t>(std::stoul(words[2]));
  } else if (read_fault(words, item.fault)) {
    item.kind = ShortFault::kStream;
  } else {
    return;
  }
  short_faults_.push_back(item);
}

// a long frame, and with hdr its short frame, which is placed when the long
// frame's first beat is offered
void Bench::push_long_frame(uint32_t number, const VideoTiming& timing,
                            const std::vector<VideoFault>& faults) {
  VideoFrame frame = next_frame(number);
  uint64_t first = video_->pushed();
  uint64_t last_user = video_->last_user();
  video_->push_frame(frame, timing, faults);
  if (video_->pushed() != first) long_first_[first] = number;
  if (video_->last_user() != last_user) long_last_user_[number] = video_->last_user();
  if (!drive_.on || short_scene_.empty()) return;
  if (video_->pushed() == first) {
    fail("with hdr every long frame needs a beat, frame " + std::to_string(number) + " has none");
    return;
  }
  ShortFrame item;
  item.number = number;
  item.long_index = first;
  item.frame = fit_frame(short_scene_[number % short_scene_.size()], frame.width, frame.height);
  item.line_clocks = timing.line_clocks ? timing.line_clocks : frame.width + timing.hblank;
  for (const ShortFault& fault : short_faults_) {
    if (fault.frame != number) continue;
    switch (fault.kind) {
      case ShortFault::kStream:
        item.faults.push_back(fault.fault);
        break;
      case ShortFault::kDropFrame:
        item.drop = true;
        break;
      case ShortFault::kExtraFrame:
        item.extra = true;
        break;
      case ShortFault::kDropLine:
        item.drop_lines.insert(fault.line);
        break;
    }
  }
  short_pending_.push_back(std::move(item));
}

// runs in the clock ahead of the edge that transfers the beat
void Bench::long_offered(uint64_t index, const VideoBeat&) {
  auto found = long_first_.find(index);
  if (found == long_first_.end()) return;
  uint64_t edge = cycle_ + 1;
  long_edge_[found->second] = edge;
  while (!short_pending_.empty() && short_pending_.front().long_index <= index) {
    if (short_pending_.front().long_index == index) schedule_short(short_pending_.front(), edge);
    short_pending_.pop_front();
  }
}

// Short line y starts the stagger's long line periods and the offset after
// long line y, or with its own blanking counted from the short frame's start.
// A gap inside a pair delays the rest of its line, and a line never starts
// before the one ahead of it has ended.
void Bench::schedule_short(const ShortFrame& item, uint64_t long_edge) {
  uint64_t start = long_edge + static_cast<uint64_t>(drive_.stagger) * item.line_clocks + drive_.offset;
  start = std::max(start, short_free_edge_);
  short_last_user_edge_[item.number] = 0;
  if (item.drop) {
    std::printf("  short frame %u not sent\n", item.number);
    return;
  }
  uint32_t line_clocks = drive_.own_hblank ? item.frame.width + drive_.hblank : item.line_clocks;
  std::vector<std::vector<VideoBeat>> lines = lay_out_frame(item.frame, item.faults);
  for (int copy = 0; copy < (item.extra ? 2 : 1); copy++) {
    uint64_t next = start;
    for (size_t y = 0; y < lines.size(); y++) {
      if (item.drop_lines.count(static_cast<uint32_t>(y))) continue;
      uint64_t at = std::max(start + y * line_clocks, next);
      for (size_t x = 0; x < lines[y].size(); x++) {
        const VideoBeat& beat = lines[y][x];
        if ((x & 1) && drive_.short_gap) at += draw_pair_gap(drive_.short_gap, short_gaps_);
        short_->push_at(at, beat);
        if (beat.user) {
          short_start_edges_.push_back(at);
          short_last_user_edge_[item.number] = at;
        }
        at++;
      }
      next = at;
    }
    // a second copy takes the line periods that follow the first copy's lines
    uint64_t end = std::max(start + lines.size() * line_clocks, next);
    short_free_edge_ = drive_.own_vblank ? end + static_cast<uint64_t>(drive_.vblank) * line_clocks
                                         : next;
    start = end;
  }
}

bool Bench::streams_idle() const {
  if (!video_->idle() || !short_->idle() || !short_pending_.empty() || !hdr_.out.empty()) {
    return false;
  }
  // a pixel can wait for its partner for good, once both streams have stopped
  return hdr_.pending() == 0 || cycle_ > last_stream_beat_ + HdrModel::kDelay + 2;
}

// Paced frames: every start of frame of the long frame and of its short frame
// has left the merge, and the frame controller has started every frame that
// it was given.
void Bench::wait_frame_starts(uint32_t number) {
  auto last = long_last_user_.find(number);
  if (last != long_last_user_.end()) {
    uint64_t index = last->second;
    if (!wait_for([this, index] { return video_->done_below() > index; }, max_cycles_,
                  "the long frame's start")) {
      return;
    }
    uint64_t until = cycle_ + HdrModel::kDelay + 2;
    wait_for([this, until] { return cycle_ >= until; }, max_cycles_, "the merge");
  }
  auto edge = short_last_user_edge_.find(number);
  if (edge != short_last_user_edge_.end() && edge->second) {
    uint64_t until = edge->second + HdrModel::kDelay + 2;
    wait_for([this, until] { return cycle_ >= until; }, max_cycles_, "the short frame's start");
  }
  wait_for([this] { return starts_seen_ >= fc_starts_; }, max_cycles_, "the frame's start");
}

// between_reg: F ADDR VALUE, after long frame F's start of frame and before
// short frame F's
void Bench::write_between(uint32_t number) {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  for (const std::string& text : test_.all("between_reg")) {
    auto words = CaseFile::words(text);
    if (words.size() != 3 || std::stoul(words[0]) != number) continue;
    writes.push_back({static_cast<uint32_t>(std::stoul(words[1], nullptr, 0)),
                      static_cast<uint32_t>(std::stoul(words[2], nullptr, 0))});
  }
  if (writes.empty()) return;
  if (!wait_for([this, number] { return long_edge_.count(number) && cycle_ >= long_edge_[number]; },
                max_cycles_, "the long start of frame of between_reg")) {
    return;
  }
  uint64_t long_edge = long_edge_[number];
  for (const auto& item : writes) write(item.first, item.second);
  uint64_t done = cycle_;
  auto next = std::lower_bound(short_start_edges_.begin(), short_start_edges_.end(), long_edge);
  uint64_t short_edge = next == short_start_edges_.end() ? 0 : *next;
  std::printf("  between_reg of frame %u: long start of frame at edge %" PRIu64
              ", writes done at edge %" PRIu64 ", short start of frame at edge %" PRIu64 "\n",
              number, long_edge, done, short_edge);
  if (short_edge != 0 && short_edge <= done) {
    fail("between_reg of frame " + std::to_string(number) +
         " missed its window: done at edge " + std::to_string(done) +
         ", short start of frame at edge " + std::to_string(short_edge));
  }
}

// hdr_curve: F NAME [ARG], the 65 knots written before long frame F
void Bench::write_curve(uint32_t number) {
  for (const std::string& text : test_.all("hdr_curve")) {
    auto words = CaseFile::words(text);
    if (words.size() < 2 || std::stoul(words[0]) != number) continue;
    const std::string& name = words[1];
    uint32_t knots[kHdrKnots];
    for (int knot = 0; knot < kHdrKnots; knot++) {
      double luma = knot_luma(knot);
      double gain = 0.0;
      if (name == "reset") {
        gain = 1023.0 / (128.0 * std::sqrt(luma));
      } else if (name == "power" && words.size() == 3) {
        double power = std::stod(words[2]);
        gain = 1023.0 / std::pow(16384.0, power) * std::pow(luma, power - 1.0);
      } else if (name == "linear_cube") {
        gain = luma <= 256.0 ? 1.0 : std::pow(luma / 256.0, -2.0 / 3.0);
      } else {
        fail("hdr_curve takes reset, power G and linear_cube: " + text);
        return;
      }
      knots[knot] = knot_gain(gain);
    }
    for (int knot = 0; knot < kHdrKnots; knot++) write(reg_hdr_curve(knot), knots[knot]);
    std::printf("  hdr_curve %s before frame %u: knots 0, 32 and 64 0x%06x 0x%06x 0x%06x\n",
                text.substr(text.find(name)).c_str(), number, knots[0], knots[32], knots[64]);
  }
}

// random HDR settings, limits of the commit included, and a few knots
void Bench::randomize_hdr() {
  auto draw = [this](uint32_t low, uint32_t high) {
    return std::uniform_int_distribution<uint32_t>(low, high)(rng_);
  };
  uint32_t ratio = draw(0, 7) == 0 ? draw(0, 0x1FFF) : draw(0x100, 0x1000);
  write(kRegHdrRatio, ratio);
  write(kRegHdrBlend, draw(0, 1023) | (draw(0, 0xFFFF) << 16));
  write(kRegHdrGhost, draw(0, 7) == 0 ? draw(0, 0x3FFF) : draw(0, 600));
  uint32_t count = draw(0, 4);
  for (uint32_t index = 0; index < count; index++) {
    write(reg_hdr_curve(static_cast<int>(draw(0, kHdrKnots - 1))), draw(0, 0xFFFFFF));
  }
}

// every merged pixel also through the merge in real arithmetic
void Bench::hook_hdr_rounding() {
  std::string check = test_.get("hdr_check");
  if (check.empty()) return;
  if (check != "rounding") {
    fail("hdr_check takes rounding: " + check);
    return;
  }
  rounding_.on = true;
  hdr_.on_merged = [this](const HdrSettings& settings, const HdrPixel* pixels, int count,
                          const uint32_t* out) {
    HdrDoubleOut real[2];
    hdr_double_merge(settings, pixels, count, real);
    for (int index = 0; index < count; index++) {
      double luma = static_cast<double>(out[index] & 0x3FF) - real[index].out_y;
      double chroma = static_cast<double>((out[index] >> 10) & 0x3FF) - real[index].out_c;
      rounding_.pixels++;
      rounding_.luma_sum += luma;
      rounding_.chroma_sum += chroma;
      rounding_.luma_worst = std::max(rounding_.luma_worst, std::fabs(luma));
      rounding_.chroma_worst = std::max(rounding_.chroma_worst, std::fabs(chroma));
      if (std::fabs(luma) > 1.0 || std::fabs(chroma) > 1.0) {
        if (rounding_.beyond++ < 5) {
          char text[200];
          std::snprintf(text, sizeof text,
                        "merged pixel beyond 1 LSB of the real merge: short %u %u long %u %u%s,"
                        " output %u %u, real %.4f %.4f",
                        pixels[index].short_y, pixels[index].short_c, pixels[index].long_y,
                        pixels[index].long_c, pixels[index].has_long ? "" : " (none)",
                        out[index] & 0x3FF, (out[index] >> 10) & 0x3FF, real[index].out_y,
                        real[index].out_c);
          fail(text, "hdr_rounding");
        }
      }
    }
  };
}

// merge counters, status bits and HDR_FRAME_COUNT against the model, and the
// events a case asks for
void Bench::check_hdr() {
  std::string counts;
  for (int event = 0; event < kHdrEvents; event++) {
    counts += std::string(" ") + kHdrEventNames[event] + " " + std::to_string(hdr_.events[event]);
  }
  std::printf("  merge model: events%s, commits taken %" PRIu64 ", beats to the frame controller %"
              PRIu64 " (%" PRIu64 " merged), short starts of frame taken %" PRIu64 "\n",
              counts.c_str(), hdr_.commits_taken, fc_beats_, fc_merged_beats_, short_starts_taken_);
  for (const std::string& text : hdr_.notes) fail("merge model: " + text);
  if (hdr_probe_bound) {
    std::printf("  merge output beats compared at their edges with the merge model: %" PRIu64
                ", %" PRIu64 " differ\n", merge_compared_, merge_differ_);
  } else {
    std::printf("  merge output not compared at its edges: no probe in this build\n");
  }
  if (drive_.long_gap || drive_.short_gap) {
    std::printf("  pairs with a tvalid gap: long %" PRIu64 ", short %" PRIu64 "\n", long_gaps_,
                short_gaps_);
    if (drive_.long_gap && long_gaps_ == 0) fail("no gap inside a long pair");
    if (drive_.short_gap && short_gaps_ == 0) fail("no gap inside a short pair");
  }
  if (short_->lost) fail(std::to_string(short_->lost) + " short beats offered with tready low");
  if (short_->late) fail(std::to_string(short_->late) + " short beats offered after their edge");
  if (!short_pending_.empty()) {
    fail(std::to_string(short_pending_.size()) + " short frames never placed");
  }

  if (!timed_out_) {
    uint32_t status = read(kRegIrqStatus);
    for (int event = 0; event < kHdrEvents; event++) {
      int bit = kEvHdrStart + event;
      bool expected_bit = hdr_.events[event] != 0;
      if (event != kHdrStart) {
        uint32_t count = read(reg_counter(kEvHdrStart + event));
        uint64_t expected = std::min<uint64_t>(hdr_.events[event], 0xFFFF);
        std::printf("  HDR_%s count %u\n", kHdrEventNames[event], count);
        if (count != expected) {
          fail(std::string("HDR counter ") + kHdrEventNames[event] + " reads " +
               std::to_string(count) + ", model " + std::to_string(expected));
        }
      }
      if (((status >> bit) & 1) != (expected_bit ? 1u : 0u)) {
        fail("IRQ_STATUS bit " + std::to_string(bit) + " reads " +
             std::to_string((status >> bit) & 1) + ", model " + std::to_string(hdr_.events[event]) +
             " events");
      }
    }
    uint32_t frames = read(kRegHdrFrameCount);
    std::printf("  HDR_FRAME_COUNT %u\n", frames);
    if (frames != static_cast<uint32_t>(hdr_.commits_taken)) {
      fail("HDR_FRAME_COUNT " + std::to_string(frames) + ", model " +
           std::to_string(hdr_.commits_taken));
    }
  }

  // expect_hdr: NAME OP N, repeated on a line or over lines
  for (const std::string& text : test_.all("expect_hdr")) {
    auto words = CaseFile::words(text);
    if (words.empty() || words.size() % 3 != 0) {
      fail("expect_hdr takes triples of name, operator and count: " + text);
      continue;
    }
    for (size_t at = 0; at < words.size(); at += 3) {
      int event = -1;
      for (int index = 0; index < kHdrEvents; index++) {
        if (words[at] == kHdrEventNames[index]) event = index;
      }
      const std::string& op = words[at + 1];
      if (event < 0 || (op != "=" && op != ">" && op != ">=")) {
        fail("expect_hdr: unknown event or operator in " + text);
        continue;
      }
      uint64_t want = std::stoull(words[at + 2]);
      uint64_t seen = hdr_.events[event];
      bool ok = op == "=" ? seen == want : (op == ">" ? seen > want : seen >= want);
      std::printf("  expect_hdr %s %s %" PRIu64 ": model %" PRIu64 "\n", words[at].c_str(),
                  op.c_str(), want, seen);
      if (!ok) {
        fail("expect_hdr " + words[at] + " " + op + " " + std::to_string(want) + ", model " +
             std::to_string(seen));
      }
    }
  }

  if (rounding_.on) {
    double pixels = rounding_.pixels ? static_cast<double>(rounding_.pixels) : 1.0;
    double luma = rounding_.luma_sum / pixels;
    double chroma = rounding_.chroma_sum / pixels;
    std::printf("  merge rounding over %" PRIu64 " pixels: mean error luma %+.4f chroma %+.4f LSB,"
                " largest luma %.4f chroma %.4f LSB, %" PRIu64 " beyond 1 LSB\n",
                rounding_.pixels, luma, chroma, rounding_.luma_worst, rounding_.chroma_worst,
                rounding_.beyond);
    if (rounding_.pixels == 0) fail("no merged pixel for the rounding check");
    if (std::fabs(luma) > 0.05) fail("mean luma error of the merge beyond 0.05 LSB");
    if (std::fabs(chroma) > 0.05) fail("mean chroma error of the merge beyond 0.05 LSB");
  }
}

void Bench::write_config(bool first) {
  if (first) {
    enable_irq_ = true;
    write(kRegIrqEnable, 0x3);
  }
  struct Key {
    const char* name;
    uint32_t addr;
    int shift;
    uint32_t mask;
  };
  static const Key keys[] = {
      {"color", kRegMode, 0, 0x1},         {"track_en", kRegMode, 3, 0x1},
      {"alpha", kRegLearn, 0, 0xFFFF},     {"fast_count", kRegLearn, 16, 0x3F},
      {"k2", kRegMatch, 0, 0xFF},          {"bg_thresh", kRegMatch, 16, 0xFFFF},
      {"init_weight", kRegInitWeight, 0, 0xFFFF},
      {"init_var", kRegInitVar, 0, 0x7FFF},
      {"var_min", kRegVarLimit, 0, 0x7FFF}, {"var_max", kRegVarLimit, 16, 0x7FFF},
      {"chroma_thresh", kRegChromaThresh, 0, 0x1FFFFF},
      {"track_dead", kRegTrackDead, 0, 0xFFFF},
      {"track_majority", kRegTrackMajority, 0, 0xFF},
      {"bypass", kRegCtrl, 1, 0x1},        {"denoise", kRegMode, 8, 0xF},
  };
  std::map<uint32_t, uint32_t> values;
  for (const Key& key : keys) {
    if (!test_.has(key.name)) continue;
    if (!values.count(key.addr)) values[key.addr] = regs_.read(key.addr);
    uint32_t& value = values[key.addr];
    value &= ~(key.mask << key.shift);
    value |= (static_cast<uint32_t>(test_.number(key.name)) & key.mask) << key.shift;
  }
  uint32_t width = static_cast<uint32_t>(test_.number("width", 64));
  uint32_t height = static_cast<uint32_t>(test_.number("height", 32));
  values[kRegFrameSize] = width | (height << 16);
  if (test_.has("base")) {
    uint64_t base = static_cast<uint64_t>(test_.number("base"));
    values[kRegModelBaseLo] = static_cast<uint32_t>(base);
    values[kRegModelBaseHi] = static_cast<uint32_t>(base >> 32);
  }
  for (const auto& item : values) write(item.first, item.second);
  for (const std::string& text : test_.all("zone")) {
    auto words = CaseFile::words(text);
    if (words.size() < 5) {
      fail("bad zone line: " + text);
      continue;
    }
    int zone = std::stoi(words[0]);
    uint32_t x0 = std::stoul(words[1]), y0 = std::stoul(words[2]);
    uint32_t x1 = std::stoul(words[3]), y1 = std::stoul(words[4]);
    uint32_t ctrl = 1;
    for (size_t index = 5; index < words.size(); index++) {
      if (words[index] == "freeze") ctrl |= 2;
      if (words[index] == "reset") ctrl |= 4;
      if (words[index] == "off") ctrl &= ~1u;
    }
    write(reg_zone_x(zone), x0 | (x1 << 16));
    write(reg_zone_y(zone), y0 | (y1 << 16));
    write(reg_zone_ctrl(zone), ctrl);
  }
  write_mask_config();
  for (const std::string& text : test_.all("reg")) {
    auto words = CaseFile::words(text);
    if (words.size() == 2) write(std::stoul(words[0], nullptr, 0), std::stoul(words[1], nullptr, 0));
  }
}

// mask chain settings; a checked case gets separate banks by default
void Bench::write_mask_config() {
  bool checked = test_.get("mask") == "check";
  if (test_.has("morph") || test_.has("shadow_en")) {
    uint32_t mode = regs_.read(kRegMode);
    if (test_.has("morph")) mode = (mode & ~0x4u) | (test_.get("morph") == "5x5" ? 0x4u : 0u);
    if (test_.has("shadow_en")) mode = (mode & ~0x2u) | (test_.number("shadow_en") ? 0x2u : 0u);
    write(kRegMode, mode);
  }
  std::vector<std::string> shadow = CaseFile::words(test_.get("shadow"));
  if (shadow.size() == 3) {
    write(kRegShadow, std::stoul(shadow[0], nullptr, 0) | (std::stoul(shadow[1], nullptr, 0) << 8) |
                          (std::stoul(shadow[2], nullptr, 0) << 16));
  }
  auto write_address = [this](uint32_t low, uint64_t value) {
    write(low, static_cast<uint32_t>(value));
    write(low + 4, static_cast<uint32_t>(value >> 32) & 0xFF);
  };
  std::vector<std::string> masks = CaseFile::words(test_.get("mask_base"));
  std::vector<std::string> tiles = CaseFile::words(test_.get("tile_base"));
  if (masks.size() == 2 || checked) {
    write_address(kRegMaskBase0Lo, masks.size() == 2 ? std::stoull(masks[0], nullptr, 0) : 0x10000000);
    write_address(kRegMaskBase1Lo, masks.size() == 2 ? std::stoull(masks[1], nullptr, 0) : 0x20000000);
  }
  if (tiles.size() == 2 || checked) {
    write_address(kRegTileBase0Lo, tiles.size() == 2 ? std::stoull(tiles[0], nullptr, 0) : 0x30000000);
    write_address(kRegTileBase1Lo, tiles.size() == 2 ? std::stoull(tiles[1], nullptr, 0) : 0x38000000);
  }
  if (test_.has("mask_stride")) write(kRegMaskStride, static_cast<uint32_t>(test_.number("mask_stride")));
}

// new banks, stride and structuring element; the stride covers the next width
void Bench::randomize_mask_config(const std::set<std::string>& fields) {
  auto draw = [this](uint32_t low, uint32_t high) {
    return std::uniform_int_distribution<uint32_t>(low, high)(rng_);
  };
  if (fields.count("morph") && draw(0, 1)) write(kRegMode, regs_.read(kRegMode) ^ 0x4u);
  if (fields.count("shadow_en") && draw(0, 1)) write(kRegMode, regs_.read(kRegMode) ^ 0x2u);
  if (fields.count("denoise")) {
    // the ends of the range, where the blend and the filter change form, come up more often
    static const uint32_t strengths[] = {0, 1, 8, 14, 15};
    uint32_t strength = draw(0, 1) ? strengths[draw(0, 4)] : draw(0, 15);
    write(kRegMode, (regs_.read(kRegMode) & ~0xF00u) | (strength << 8));
  }
  if (!fields.count("mask")) return;
  uint32_t width = regs_.read(kRegFrameSize) & 0xFFF;
  uint32_t words = (width + 63) / 64;
  auto address = [this, &draw](uint32_t low, uint64_t region) {
    // a base just below a page, or for odd mask lines below the top of the
    // address space, splits bursts
    uint64_t value = region + 16ull * draw(0, 0x3FFF);
    if (draw(0, 3) == 0) value = region + 0x1000 - 16ull * draw(1, 8);
    if (low == kRegMaskBase1Lo && draw(0, 7) == 0) value = (uint64_t(1) << 40) - 16ull * draw(1, 64);
    write(low, static_cast<uint32_t>(value));
    write(low + 4, static_cast<uint32_t>(value >> 32) & 0xFF);
  };
  if (draw(0, 1)) {
    address(kRegMaskBase0Lo, 0x10000000ull + 0x100000ull * draw(0, 15));
    address(kRegMaskBase1Lo, 0x20000000ull + 0x100000ull * draw(0, 15));
    write(kRegMaskStride, 16 * draw(words, words + 300));
  }
  if (draw(0, 1)) {
    address(kRegTileBase0Lo, 0x30000000ull + 0x100000ull * draw(0, 15));
    address(kRegTileBase1Lo, 0x38000000ull + 0x100000ull * draw(0, 15));
  }
}

// a new configuration for the next frame, every field drawn in its legal range
void Bench::randomize_config() {
  std::set<std::string> fields;
  for (const std::string& word : CaseFile::words(test_.get("random"))) fields.insert(word);
  auto draw = [this](uint32_t low, uint32_t high) {
    return std::uniform_int_distribution<uint32_t>(low, high)(rng_);
  };
  if (fields.count("alpha")) {
    static const uint32_t rates[] = {0x0040, 0x0080, 0x0100, 0x0800, 0x1000, 0x0555};
    uint32_t learn = regs_.read(kRegLearn) & ~0xFFFFu;
    learn = (learn & ~(0x3Fu << 16)) | (draw(0, 20) << 16);
    write(kRegLearn, learn | rates[draw(0, 5)]);
  }
  if (fields.count("k2")) {
    write(kRegMatch, draw(16, 200) | (draw(0x8000, 0xE000) << 16));
  }
  if (fields.count("thresh")) {
    uint32_t var_min = draw(0x20, 0x200);
    uint32_t var_max = draw(0x4000, 0x7FFF);
    write(kRegVarLimit, var_min | (var_max << 16));
    write(kRegInitVar, draw(var_min, 0x3000));
    write(kRegInitWeight, draw(0x400, 0x2000));
    write(kRegChromaThresh, draw(50, 2000));
  }
  if (fields.count("color")) {
    uint32_t mode = regs_.read(kRegMode);
    if (draw(0, 3) == 0) write(kRegMode, mode ^ 1u);
  }
  if (fields.count("size")) {
    if (draw(0, 2) == 0) {
      uint32_t width = 2 * draw(32, 72);
      uint32_t height = draw(32, 44);
      write(kRegFrameSize, width | (height << 16));
    }
  }
  if (fields.count("base")) {
    if (draw(0, 5) == 0) write(kRegModelBaseLo, draw(0, 3) * 0x40000 + draw(0, 7) * 64);
  }
  if (fields.count("zones")) {
    int zone = static_cast<int>(draw(0, kZones - 1));
    uint32_t x0 = draw(0, 100), x1 = draw(0, 140);
    uint32_t y0 = draw(0, 30), y1 = draw(0, 44);
    write(reg_zone_x(zone), x0 | (x1 << 16));
    write(reg_zone_y(zone), y0 | (y1 << 16));
    write(reg_zone_ctrl(zone), draw(0, 7));
  }
  if (fields.count("model_reset") && draw(0, 6) == 0) {
    write(kRegCtrl, (regs_.read(kRegCtrl) & 0x3) | 0x4);
  }
  if (fields.count("bypass")) {
    uint32_t ctrl = regs_.read(kRegCtrl) & 0x3;
    if (draw(0, 6) == 0) ctrl ^= 0x2;
    write(kRegCtrl, ctrl);
  }
  randomize_mask_config(fields);
  if (fields.count("hdr")) randomize_hdr();
}

VideoFrame Bench::next_frame(uint32_t index) {
  FrameConfig cfg = regs_.hold() ? regs_.committed() : regs_.shadow_config();
  const VideoFrame& source = scene_[index % scene_.size()];
  return fit_frame(source, cfg.engine.width, cfg.engine.height);
}

// The output is blocked from an idle block on, and frames are sent until the
// input FIFO overflows. The probe takes the dropped beats out of the model's
// input, and OVERFLOW must rise by as many.
void Bench::overflow_window(uint32_t first, uint32_t count, uint32_t& frame_number) {
  drain();
  uint32_t before = read(reg_counter(kEvOverflow));
  uint64_t dropped_before = overflow_dropped_;
  size_t sent_before = video_->accepted.size();
  sink_->blocked = true;
  for (uint32_t index = 0; index < count; index++) push_long_frame(first + index, timing_, {});
  wait_for([this] { return streams_idle(); }, max_cycles_, "the frames sent to a blocked output");
  uint64_t settle = static_cast<uint64_t>(test_.number("overflow_settle", 5000));
  uint64_t until = cycle_ + settle;
  wait_for([this, until] { return cycle_ >= until; }, settle + 1, "the block to settle");
  uint32_t after = read(reg_counter(kEvOverflow));
  uint64_t dropped = overflow_dropped_ - dropped_before;
  std::printf("  output blocked for frames %u to %u: %zu beats sent, %" PRIu64
              " dropped, OVERFLOW rose by %u\n",
              first, first + count - 1, video_->accepted.size() - sent_before, dropped,
              after - before);
  if (after >= 0xFFFF) fail("OVERFLOW counter saturated in the blocked window");
  if (dropped == 0) fail("the blocked output caused no overflow");
  if (after - before != dropped) {
    fail("OVERFLOW rose by " + std::to_string(after - before) + " for " +
         std::to_string(dropped) + " dropped beats");
  }
  sink_->blocked = false;
  frame_number = first + count - 1;
}

// The case's own stimulus is followed by the recovery time with the input
// idle and then by good frames, at a blanking that keeps the FIFO level.
void Bench::run_tail(uint32_t first) {
  if (!test_.has("tail")) return;
  std::vector<std::string> words = CaseFile::words(test_.get("tail"));
  if (words.empty() || !compare_) {
    fail("tail needs a number of frames and the model comparison");
    return;
  }
  tail_count_ = static_cast<uint32_t>(std::stoul(words[0]));
  VideoTiming timing = timing_;
  timing.line_clocks = 0;
  for (const auto& item : CaseFile::pairs(test_.get("tail").substr(words[0].size()))) {
    uint32_t value = static_cast<uint32_t>(std::stoul(item.second));
    if (item.first == "hblank") {
      timing.hblank = value;
    } else if (item.first == "vblank") {
      timing.vblank_lines = value;
    } else {
      fail("tail takes a number of frames, hblank and vblank: " + test_.get("tail"));
    }
  }
  if (tail_count_ < 4) fail("tail needs at least four frames");

  if (!wait_for([this] { return streams_idle(); }, max_cycles_, "the case's own frames")) return;
  uint64_t clocks = recovery_clocks();
  uint64_t until = cycle_ + clocks;
  recovery_wait_ = true;
  bool waited = wait_for([this, until] { return cycle_ >= until; }, clocks + 1, "the recovery time");
  if (!waited) return;
  check_recovered(clocks);

  // a frame left open by dropped beats ends at the tail's start of frame, and
  // the recovery time counts again from there
  uint64_t started = model_.frames_started() - epoch_first_;
  size_t sent = video_->accepted.size();
  tail_first_ = static_cast<int64_t>(model_.frames_started());
  tail_height_ = regs_.committed().engine.height;
  tail_drops_before_ = overflow_dropped_;
  video_->clear_idle();
  for (uint32_t index = 0; index < tail_count_; index++) push_long_frame(first + index, timing, {});
  uint64_t before = fc_beats_;
  bool started_tail =
      wait_for([this, sent] { return video_->accepted.size() > sent; }, 100, "the tail");
  // the time counts from the tail's first beat at the frame controller, behind the merge and
  // with HDR behind the short stream's stagger
  uint64_t merge_clocks = HdrModel::kDelay + 2;
  if (drive_.on) {
    uint32_t line_clocks = timing.line_clocks ? timing.line_clocks : width_max_ + timing.hblank;
    if (drive_.own_hblank) line_clocks = std::max(line_clocks, width_max_ + drive_.hblank);
    merge_clocks += static_cast<uint64_t>(drive_.stagger + 1) * line_clocks + drive_.offset;
  }
  started_tail = started_tail && wait_for([this, before] { return fc_beats_ > before; },
                                          merge_clocks, "the tail behind the merge");
  recovery_wait_ = false;
  if (!started_tail) return;
  uint64_t again = recovery_clocks();
  uint64_t from = cycle_;
  if (wait_for([this, started] { return done_count_ >= started; }, again,
               "every frame before the tail to be done")) {
    std::printf("  frames before the tail done %" PRIu64 " clocks after its start of frame,"
                " within %" PRIu64 "\n", cycle_ - from, again);
  }
}

// T = P + F * D of the specification's completion with the input idle, with P
// and F taken from the input as it stands
uint64_t Bench::recovery_clocks() const {
  uint64_t per_frame = (4ull * kernel_max_ + 2) * width_max_ + read_latency_max_ + 3000;
  uint64_t frames = 4 + recent_start_count_;
  return produced_sum_ + frames * per_frame;
}

// at the end of the recovery time every frame that has ended is done, and
// neither AXI manager has a transaction open
void Bench::check_recovered(uint64_t idle) {
  model_.advance();
  compare_output();
  done_count_read(read(kRegDoneCount), cycle_);
  uint64_t started = model_.frames_started() - epoch_first_;
  uint64_t ended = model_.frames_ended() - ended_at_epoch_;
  bool model_port = mem_->idle() && !top_->m_axi_model_arvalid && !top_->m_axi_model_awvalid &&
                    !top_->m_axi_model_wvalid;
  bool mask_port = mask_port_->idle() && !top_->m_axi_mask_awvalid && !top_->m_axi_mask_wvalid;
  std::printf("  after %" PRIu64 " idle clocks (P %" PRIu64 ", F %" PRIu64 "): frames started %"
              PRIu64 ", ended %" PRIu64 ", DONE_COUNT %" PRIu64 ", model port %s, mask port %s\n",
              idle, produced_sum_, 4 + recent_start_count_, started, ended, done_count_,
              model_port ? "idle" : "busy", mask_port ? "idle" : "busy");
  if (done_count_ != ended) {
    fail("not recovered after the idle time: DONE_COUNT " + std::to_string(done_count_) +
         " for " + std::to_string(ended) + " frames ended");
  }
  if (!model_port) fail("not recovered after the idle time: model port busy");
  if (!mask_port) fail("not recovered after the idle time: mask port busy");
  if (port_check_on_ && started == ended) port_check_.sync();
}

void Bench::check_tail() {
  if (tail_first_ < 0) return;
  uint64_t drops = overflow_dropped_ - tail_drops_before_;
  std::printf("  tail: %u frames from model frame %" PRId64 ", %" PRIu64
              " compared whole with the model, %" PRIu64 " beats dropped\n",
              tail_count_, tail_first_, tail_frames_out_, drops);
  if (drops) fail("the input FIFO overflowed in the tail");
  if (tail_frames_out_ < tail_count_) {
    fail(std::to_string(tail_frames_out_) + " of " + std::to_string(tail_count_) +
         " tail frames reached the output whole");
  }
}

bool Bench::drain() {
  bool compare = test_.number("compare", 1) != 0;
  auto quiet = [this, compare] {
    model_.advance();
    bool done = streams_idle() && mem_->idle() && mask_port_->idle() && !apb_->busy() &&
                !irq_busy_;
    if (compare) {
      compare_output();
      done = done && !model_.beats_pending() && video_check_.settled(observed_, model_.out) &&
             observed_.empty() && !model_.writes_pending() &&
             done_count_ >= model_.frames_ended() - ended_at_epoch_;
    }
    return done;
  };
  if (!wait_for(quiet, max_cycles_, "the block to drain")) {
    std::printf("  not drained: video %d memory %d apb %d irq %d, model beats %d out %zu seen %zu"
                " writes %d, DONE_COUNT %" PRIu64 " of %" PRIu64 "\n",
                !streams_idle(), !mem_->idle(), apb_->busy(), irq_busy_,
                model_.beats_pending(), model_.out.size(), observed_.size(),
                model_.writes_pending(), done_count_, model_.frames_ended() - ended_at_epoch_);
    return false;
  }
  uint64_t beats = sink_->beats;
  for (int index = 0; index < 2000; index++) tick();
  if (sink_->beats != beats) fail("output beats after the last frame", "video");
  compare_output();
  if (compare) video_check_.finish(observed_, model_.out);
  return quiet();
}

void Bench::final_checks() {
  bool compare = compare_;
  if (compare) {
    for (const std::string& text : model_.errors) fail(text, "model");
  }
  if (compare) {
    if (!observed_.empty()) {
      fail(std::to_string(observed_.size()) + " output beats not in the model", "video");
    }
    if (!model_.out.empty()) {
      fail(std::to_string(model_.out.size()) + " output beats missing", "video");
    }
  }

  // counters and status
  if (timed_out_) {
    // no register read is answered after the watchdog, so the counters come
    // from the last poll and are not compared
    std::printf("  after the watchdog no register read is answered; counters from the last poll,"
                " not compared\n");
    for (int event = kEvOverflow; event <= kEvMaskError; event++) {
      std::printf("  event %d count %u%s\n", event, poll_counts_[event],
                  polled_ ? "" : " (never read)");
    }
  } else {
    uint32_t status = read(kRegIrqStatus);
    for (int event = kEvOverflow; event <= kEvMaskError; event++) {
      uint32_t count = read(reg_counter(event));
      uint64_t expected = std::min<uint64_t>(model_.events[event], 0xFFFF);
      // dropped beats come from the probe, so OVERFLOW is checked without the model too
      if ((compare || event == kEvOverflow) && count != expected) {
        fail("counter " + std::to_string(event) + " reads " + std::to_string(count) +
             ", model " + std::to_string(expected), "counters");
      }
      if (((status >> event) & 1) != (count != 0 ? 1u : 0u)) {
        fail("IRQ_STATUS bit " + std::to_string(event) + " disagrees with its counter", "counters");
      }
      std::printf("  event %d count %u\n", event, count);
    }
    uint32_t frame_count = read(kRegFrameCount);
    if (frame_count != commits_taken_) {
      fail("FRAME_COUNT " + std::to_string(frame_count) + ", commits " +
           std::to_string(commits_taken_), "counters");
    }
  }
  if (overflow_dropped_) {
    std::printf("  input beats dropped by the FIFO %" PRIu64 ", first at cycle %" PRIu64
                ", last at cycle %" PRIu64 "\n",
                overflow_dropped_, first_drop_cycle_, last_drop_cycle_);
  }
  if (video_->lost) {
    fail(std::to_string(video_->lost) + " input beats offered with tready low", "input_port");
  }
  check_hdr();
  if (compare) {
    uint64_t ended = model_.frames_ended() - ended_at_epoch_;
    std::printf("  DONE_COUNT %" PRIu64 " for %" PRIu64 " frames ended, FRAME_DONE seen %" PRIu64
                " times\n", done_count_, ended, dones_seen_);
    if (done_count_ != ended) {
      fail("DONE_COUNT " + std::to_string(done_count_) + ", model " + std::to_string(ended) +
           " frames", "frame_done");
    }
    if (dones_seen_ > done_count_ || (ended > 0 && dones_seen_ == 0)) {
      fail("FRAME_DONE seen " + std::to_string(dones_seen_) + " times for " +
           std::to_string(done_count_) + " frames done", "frame_done");
    }
    // starts a few clocks apart set the status bit once; FRAME_COUNT above
    // counts every one
    uint64_t started = model_.frames_started() - epoch_first_;
    if (starts_seen_ > started || (started > 0 && starts_seen_ == 0)) {
      fail("FRAME_START seen " + std::to_string(starts_seen_) + ", model " +
           std::to_string(started), "frame_start");
    }
  }

  // gains
  uint64_t gain_checks = 0;
  for (const auto& item : gain_reads_) {
    auto found = model_.gain_after.find(item.first);
    if (compare && found != model_.gain_after.end()) {
      gain_checks++;
      if (found->second.gain != item.second) {
        char text[120];
        std::snprintf(text, sizeof text, "GAIN after frame %" PRIu64 " reads 0x%04x, model 0x%04x",
                      item.first, item.second, found->second.gain);
        fail(text, "gain");
      }
    }
    if (test_.get("expect_gain") == "one" && item.second != kGainOne) {
      fail("GAIN moved on a scene that must keep it at one", "gain");
    }
  }
  // a case can ask for the gain of every frame the model ended
  if (test_.get("gain_reads") == "every") {
    if (!compare) fail("GAIN reads of every frame need the model comparison", "gain");
    uint64_t missing = 0;
    for (const auto& item : model_.gain_after) {
      if (item.first < epoch_first_) continue;
      bool read = false;
      for (const auto& seen : gain_reads_) read = read || seen.first == item.first;
      if (!read && missing++ < 5) {
        fail("no GAIN read after frame " + std::to_string(item.first), "gain");
      }
    }
    if (model_.gain_after.empty()) fail("no frame ended for the GAIN reads", "gain");
  }
  for (const auto& item : model_.gain_after) {
    if (item.second.init_line == kNoInitLine && item.second.fresh_line == kNoInitLine) continue;
    std::printf("  model gains after frame %" PRIu64 ": 0x%04x, init line %u, fresh line %u\n",
                item.first, item.second.gain, item.second.init_line, item.second.fresh_line);
  }
  for (const std::string& text : test_.all("expect_gain_range")) {
    auto words = CaseFile::words(text);
    uint64_t frame = std::stoull(words.at(0)) + epoch_first_;
    uint32_t low = std::stoul(words.at(1), nullptr, 0);
    uint32_t high = std::stoul(words.at(2), nullptr, 0);
    bool found = false;
    for (const auto& item : gain_reads_) {
      if (item.first != frame) continue;
      found = true;
      std::printf("  gain after frame %" PRIu64 ": 0x%04x\n", frame, item.second);
      if (item.second < low || item.second > high) {
        fail("GAIN after frame " + std::to_string(frame) + " outside its expected range", "gain");
      }
    }
    if (!found) fail("no GAIN read after frame " + std::to_string(frame), "gain");
  }

  // memory image
  uint64_t records = 0;
  if (compare) {
    for (const auto& item : model_.written()) {
      uint8_t bytes[32];
      mem_->read_bytes(item.first, bytes, 32);
      uint32_t words[16] = {};
      for (int word = 0; word < 8; word++) {
        words[word] = bytes[4 * word] | (bytes[4 * word + 1] << 8) |
                      (bytes[4 * word + 2] << 16) |
                      (static_cast<uint32_t>(bytes[4 * word + 3]) << 24);
      }
      if (words_to_bits(words) != item.second) {
        if (records++ < 5) {
          char text[80];
          std::snprintf(text, sizeof text, "memory record 0x%" PRIx64 " differs from the model",
                        item.first);
          fail(text, "memory");
        }
      }
    }
  }
  if (reset_errors_) {
    std::printf("  a port was active in %" PRIu64 " cycles of reset\n", reset_errors_);
  }
  if (mem_->counters().violations) fail("model port protocol violations", "model_port");
  mask_port_->final_checks();
  mask_port_->report();
  if (mask_check_) mask_check_->final_checks();
  if (sink_->protocol_errors) {
    fail("output stream changed a beat before it was taken", "output_port");
  }
  if (port_check_on_) {
    if (!timed_out_) port_check_.finish();
    port_check_.report();
  }
  check_line_rate();
  check_out_ready();

  // start of frame at the input and at the output, by frame
  if (test_.number("frame_times", 0)) {
    for (size_t frame = 0; frame < input_starts_.size(); frame++) {
      if (frame < output_starts_.size()) {
        std::printf("  frame %zu: tuser taken at cycle %" PRIu64 ", sent at cycle %" PRIu64
                    ", %" PRIu64 " clocks later\n", frame, input_starts_[frame],
                    output_starts_[frame], output_starts_[frame] - input_starts_[frame]);
      } else {
        std::printf("  frame %zu: tuser taken at cycle %" PRIu64 ", not sent\n", frame,
                    input_starts_[frame]);
      }
    }
  }

  // stream rate per line, and the spacing of line ends within a frame
  double worst = 1.0, sum = 0.0;
  uint64_t longest = 0, intervals = 0, interval_sum = 0, previous_end = 0;
  for (const auto& line : sink_->lines) {
    uint64_t span = line.last - line.first + 1;
    double rate = static_cast<double>(line.beats) / static_cast<double>(span);
    worst = std::min(worst, rate);
    sum += rate;
    longest = std::max(longest, span);
    if (previous_end && line.last - previous_end < 4 * span) {
      interval_sum += line.last - previous_end;
      intervals++;
    }
    previous_end = line.last;
  }
  double average = sink_->lines.empty() ? 0.0 : sum / static_cast<double>(sink_->lines.size());
  std::printf("  cycles %" PRIu64 ", output beats %" PRIu64 ", lines %zu, records checked %" PRIu64
              ", gain reads %zu (%" PRIu64 " against the model)\n",
              cycle_, sink_->beats, sink_->lines.size(), model_.checked_records,
              gain_reads_.size(), gain_checks);
  std::printf("  output rate per line: average %.4f, lowest %.4f pixels per clock\n", average, worst);
  std::printf("  output stream: %s in model frames, %" PRIu64 " cut model frames compared\n",
              model_.video_input ? "input pixels" : "blender", video_check_.cut_frames());
  std::printf("  model reads: bursts %" PRIu64 ", most outstanding %zu; writes: bursts %" PRIu64
              ", most outstanding %zu\n",
              mem_->counters().ar_bursts, mem_->counters().rd_outstanding_max,
              mem_->counters().aw_bursts, mem_->counters().wr_outstanding_max);
  std::printf("  longest output line %" PRIu64 " clocks, line ends every %.1f clocks on average\n",
              longest, intervals ? static_cast<double>(interval_sum) / intervals : 0.0);
  check_backlog();
  check_delay_growth();
  uint64_t span_limit = static_cast<uint64_t>(test_.number("max_line_span", 0));
  if (span_limit && longest > span_limit) {
    fail("an output line took more than " + std::to_string(span_limit) + " clocks", "line_span");
  }
}

// Inside a line of a model frame every beat after the first is valid in the
// clock after the one before was taken, so tready is high in exactly one clock
// per further beat. Bypass frames follow the input timing and are left out.
void Bench::check_line_rate() {
  std::string mode = test_.get("line_rate", "check");
  bool any_bypass = false, any_model = false;
  for (const auto& item : frame_bypass_) (item.second ? any_bypass : any_model) = true;
  uint64_t checked = 0, exempt = 0, unknown = 0, interrupted = 0, slow = 0;
  double lowest = 2.0;
  const StreamSink::LineRate* worst = nullptr;
  LineTag worst_tag;
  bool worst_known = false;
  for (const auto& line : sink_->lines) {
    if (line.interrupted) {
      interrupted++;
      continue;
    }
    auto found = line_tags_.find(line.first);
    bool known = found != line_tags_.end();
    if (known && found->second.bypass) {
      exempt++;
      continue;
    }
    // without the comparison a line's frame is not known
    if (!known && any_bypass) {
      unknown++;
      continue;
    }
    checked++;
    double rate = static_cast<double>(line.beats) / static_cast<double>(line.ready_clocks + 1);
    if (rate < lowest) {
      lowest = rate;
      worst = &line;
      worst_known = known;
      if (known) worst_tag = found->second;
    }
    if (line.ready_clocks + 1 > line.beats) {
      slow++;
      if (mode == "check" && slow <= 5) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "output line %s%" PRIu64 " line %u: tready high in %" PRIu64
                      " clocks after its first beat for %" PRIu64 " further beats",
                      known ? "of frame " : "at cycle ", known ? found->second.frame : line.first,
                      known ? found->second.y : 0, line.ready_clocks, line.beats - 1);
        fail(text);
      }
    }
  }
  std::printf("  output lines of model frames at one pixel per clock: %" PRIu64 " of %" PRIu64
              " checked; bypass lines exempt (input timing) %" PRIu64 ", not matched to a frame %"
              PRIu64 ", cut by reset %" PRIu64 "\n",
              checked - slow, checked, exempt, unknown, interrupted);
  if (worst) {
    std::printf("  lowest line rate %.4f beats per ready clock (%" PRIu64 " beats, %" PRIu64
                " ready clocks after the first)",
                lowest, worst->beats, worst->ready_clocks);
    if (worst_known) {
      std::printf(", frame %" PRIu64 " line %u\n", worst_tag.frame, worst_tag.y);
    } else {
      std::printf(", line starting at cycle %" PRIu64 "\n", worst->first);
    }
  }
  if (mode != "check") {
    if (slow) std::printf("  note: %" PRIu64 " lines below one pixel per clock, reported only\n", slow);
    return;
  }
  if (slow > 5) fail(std::to_string(slow) + " output lines below one pixel per clock");
  if (any_model && checked == 0) fail("no output line of a model frame was checked");
}

// the block must not fall further behind the input from frame to frame; frame
// 0 is left out because it follows reset
void Bench::check_backlog() {
  if (!test_.has("max_backlog_growth")) return;
  if (backlog_.size() < 3) {
    fail("too few frames for the backlog check", "backlog");
    return;
  }
  int64_t first = backlog_[1];
  int64_t highest = *std::max_element(backlog_.begin() + 1, backlog_.end());
  std::printf("  beats inside the block at an output start of frame: frame 1 %" PRId64
              ", last %" PRId64 ", highest %" PRId64 "\n",
              first, backlog_.back(), highest);
  if (highest - first > test_.number("max_backlog_growth")) {
    fail("the block fell behind the input by " + std::to_string(highest - first) + " beats",
         "backlog");
  }
}

// From frame 1 on, the clocks from a start of frame at the frame controller's input to the
// frame's first output beat may exceed those of frame 0 by at most max_delay_growth.
void Bench::check_delay_growth() {
  if (!test_.has("max_delay_growth")) return;
  size_t frames = std::min(input_starts_.size(), output_starts_.size());
  if (frames < 2 || test_.has("reset") || !faults_.empty()) {
    fail("the delay check needs two frames or more, each sent whole, and no reset");
    return;
  }
  if (input_starts_.size() != output_starts_.size()) {
    std::printf("  %zu starts of frame at the input, %zu at the output\n", input_starts_.size(),
                output_starts_.size());
  }
  int64_t first = static_cast<int64_t>(output_starts_[0] - input_starts_[0]);
  int64_t highest = first;
  int64_t last = first;
  size_t worst = 0;
  for (size_t frame = 1; frame < frames; frame++) {
    last = static_cast<int64_t>(output_starts_[frame] - input_starts_[frame]);
    if (frame == 1 || last > highest) {
      highest = last;
      worst = frame;
    }
  }
  int64_t limit = test_.number("max_delay_growth");
  std::printf("  clocks from an input start of frame to its output start of frame: frame 0 %"
              PRId64 ", last %" PRId64 ", highest %" PRId64 " (frame %zu), allowed %" PRId64 "\n",
              first, last, highest, worst, first + limit);
  if (highest - first > limit) {
    fail("the delay from input to output start of frame grew by " +
         std::to_string(highest - first) + " clocks by frame " + std::to_string(worst));
  }
}

// mem: wr_err_data=invert makes a write burst answered with an error leave the complement of
// its data, so that a design that reads those records again gets something else than it wrote
void Bench::configure_failed_writes(std::map<std::string, std::string>& settings,
                                    axi_mem::Config& mem) {
  if (!settings.count("wr_err_data")) return;
  const std::string& kind = settings["wr_err_data"];
  if (kind == "invert") {
    mem.wr_error_inverts = true;
  } else if (kind != "keep") {
    fail("wr_err_data takes keep and invert: " + kind);
  }
}

void Bench::hook_failed_writes() {
  if (!mem_->config().wr_error_inverts) return;
  auto before = mem_->on_b;
  mem_->on_b = [this, before](const axi_mem::Burst& burst, uint32_t resp, uint64_t cycle) {
    if (before) before(burst, resp, cycle);
    if (resp != axi_mem::RESP_OKAY) check_failed_write(burst, resp);
  };
}

// every record of the failed burst holds the complement of its data, which differs from the
// record that the block model holds there
void Bench::check_failed_write(const axi_mem::Burst& burst, uint32_t resp) {
  const FrameConfig& cfg = regs_.committed();
  uint64_t pairs = std::max<uint64_t>(cfg.engine.width / 2, 1);
  uint64_t first = UINT64_MAX, last = 0, records = 0, wrong = 0;
  for (size_t at = 0; at + kRecordBytes <= burst.data.size(); at += kRecordBytes) {
    if (!burst.strobes[at]) continue;
    uint64_t addr = burst.addr + at;
    uint8_t bytes[kRecordBytes];
    mem_->read_bytes(addr, bytes, kRecordBytes);
    uint32_t words[16] = {};
    for (uint32_t byte = 0; byte < kRecordBytes; byte++) {
      if (bytes[byte] != static_cast<uint8_t>(~burst.data[at + byte])) wrong++;
      words[byte / 4] |= static_cast<uint32_t>(bytes[byte]) << (8 * (byte % 4));
    }
    if (words_to_bits(words) == model_.image(addr)) wrong++;
    uint64_t record = (addr - cfg.model_base) / kRecordBytes;
    first = std::min(first, record);
    last = std::max(last, record);
    records++;
  }
  failed_bursts_++;
  failed_records_ += records;
  failed_errors_ += wrong;
  std::printf("  write burst %" PRIu64 " at 0x%" PRIx64 " answered %s: records %" PRIu64
              " to %" PRIu64 " (lines %" PRIu64 " to %" PRIu64 ") %s\n",
              burst.number, burst.addr, resp == axi_mem::RESP_DECERR ? "DECERR" : "SLVERR",
              first, last, first / pairs, last / pairs,
              wrong ? "do not all hold the complement of their data"
                    : "hold the complement of their data");
}

void Bench::check_failed_writes() {
  if (!mem_->config().wr_error_inverts) return;
  if (failed_bursts_ == 0 || failed_records_ == 0) {
    fail("no failed write burst left other data in memory");
  }
  if (failed_errors_) {
    fail("a failed write burst left records that are not the complement of its data");
  }
}

// A start of frame that is its stream's last beat waits in the merge for a partner that never
// comes. The frame controller cuts the open frame at it once every beat sent before it has been
// produced, and the beat starts no frame while it waits.
void Bench::cut_at_held_start() {
  if (!idle_done_ || in_reset_ || held_start_edge_) return;
  bool short_stream = false;
  uint64_t taken = 0;
  if (!hdr_.start_waiting(short_stream, taken)) return;
  bool stopped = short_stream ? short_->idle() && short_pending_.empty() : video_->idle();
  if (!stopped || cycle_ < taken + HdrModel::kDelay + 2 || !hdr_.out.empty()) return;
  InBeat held;
  held.held_start = true;
  model_.push_beat(held);
  held_start_edge_ = cycle_;
  std::printf("  start of frame taken at edge %" PRIu64 " waits in the merge for its partner\n",
              taken);
}

// The input stays idle after the case's frames. T clocks after the last beat that either
// stream transferred every frame that has ended must be done and neither AXI manager may have a
// transaction open. The last start of frame still waits in the merge and starts no frame.
bool Bench::finish_idle() {
  if (!idle_done_) return false;
  if (test_.has("tail")) fail("idle_done and tail exclude each other");
  if (!wait_for([this] { return streams_idle(); }, max_cycles_, "the case's own frames")) {
    return true;
  }
  uint64_t clocks = recovery_clocks();
  uint64_t until = last_stream_beat_ + clocks;
  uint64_t done_at = 0;
  auto waited = [this, until, &done_at] {
    if (!done_at && done_count_ >= model_.frames_ended() - ended_at_epoch_) done_at = cycle_;
    return cycle_ >= until;
  };
  if (!wait_for(waited, clocks + 1, "the completion time")) return true;
  std::printf("  last beat transferred at edge %" PRIu64 ", T %" PRIu64 " clocks", last_stream_beat_,
              clocks);
  if (done_at) {
    std::printf(", every frame that has ended done by edge %" PRIu64 "\n", done_at);
  } else {
    std::printf("\n");
  }
  check_recovered(clocks);
  for (int index = 0; index < 2000 && !timed_out_; index++) tick();
  model_.advance();
  compare_output();
  video_check_.finish(observed_, model_.out);
  if (!held_start_edge_ || hdr_.pending() == 0) {
    fail("the case must end on a start of frame that waits in the merge for its partner");
  }
  return true;
}

// reset values, read-write fields, clamps and unmapped addresses
void Bench::check_registers() {
  if (read(kRegId) != kIdValue) fail("ID register");
  if (read(kRegVersion) != kVersionValue) fail("VERSION register");
  if (read(kRegGain) != kGainOne) fail("GAIN reset value");
  for (const auto& item : regs_.fields()) {
    uint32_t value = read(item.first);
    if (value != regs_.read(item.first)) {
      char text[80];
      std::snprintf(text, sizeof text, "reset value of 0x%03x: 0x%08x, expected 0x%08x",
                    item.first, value, regs_.read(item.first));
      fail(text);
    }
  }
  for (const auto& item : regs_.fields()) {
    for (uint32_t pattern : {0xFFFFFFFFu, 0x5A5A5A5Au, 0x00000000u, 0x12345678u}) {
      access(true, item.first, pattern, 0xF);
      uint32_t value = read(item.first);
      if (value != regs_.read(item.first)) {
        char text[96];
        std::snprintf(text, sizeof text, "0x%03x after writing 0x%08x: 0x%08x, expected 0x%08x",
                      item.first, pattern, value, regs_.read(item.first));
        fail(text);
      }
    }
  }
  // strobes and the size clamp
  access(true, kRegFrameSize, 0x00200030, 0x1);
  access(true, kRegFrameSize, 0x0FFF0FFF, 0xC);
  uint32_t size = read(kRegFrameSize);
  if (size != regs_.read(kRegFrameSize)) fail("FRAME_SIZE strobes and clamp");
  if (read(kRegDoneCount) != 0) fail("DONE_COUNT reset value");
  access(true, kRegDoneCount, 0xFFFFFFFFu);
  if (read(kRegDoneCount) != 0) fail("DONE_COUNT changed by a write");
  for (uint32_t addr : {0x024u, 0x03Cu, 0x0F4u, 0x10Cu, 0x1FCu, 0x244u, 0x310u, 0x504u, 0xFFCu}) {
    ApbDriver::Transfer transfer = access(false, addr);
    if (!transfer.error || transfer.rdata != 0) fail("unmapped read did not fail");
  }
  access(true, kRegId, 0);
  if (read(kRegId) != kIdValue) fail("ID changed by a write");
  for (int event = kEvOverflow; event <= kEvMaskError; event++) {
    if (read(reg_counter(event)) != 0) fail("counter reset value");
  }
  for (int event = kHdrMiss; event < kHdrEvents; event++) {
    if (read(reg_counter(kEvHdrStart + event)) != 0) fail("HDR counter reset value");
  }
  if (read(kRegHdrFrameCount) != 0) fail("HDR_FRAME_COUNT reset value");
  access(true, kRegHdrFrameCount, 0xFFFFFFFFu);
  if (read(kRegHdrFrameCount) != 0) fail("HDR_FRAME_COUNT changed by a write");
}

// Zone count reads in a window around each load of the readable zone bank. The last load
// gives its distance from its frame's start, and the next window is placed by it, with the
// reads four clocks apart and shifted by 0, 1, -1 and 2 clocks in turn.
void Bench::swap_read_stream() {
  if (swap_zones_.empty() || in_reset_ || timed_out_ || apb_->busy()) return;
  size_t loads = swap_edges_.size();
  if (loads == 0 || input_starts_.size() < loads) return;
  swap_latency_ = static_cast<int64_t>(swap_edges_[loads - 1] - input_starts_[loads - 1]);
  static const int kShift[4] = {0, 1, -1, 2};
  int64_t access = static_cast<int64_t>(cycle_) + 3;
  for (size_t frame = loads > 1 ? loads - 1 : 1; frame <= loads && frame < input_starts_.size();
       frame++) {
    int64_t aim = static_cast<int64_t>(input_starts_[frame]) + swap_latency_ + kShift[frame % 4];
    if (access < aim - 12 || access > aim + 12 || (access - aim) % 4 != 0) continue;
    int zone = swap_zones_[swap_posted_++ % swap_zones_.size()];
    apb_->post(false, kRegZoneCount + 4 * zone, 0, 0xF, kTagSwap);
    return;
  }
}

// A read returns the bank that was readable in its first access cycle, so a load at the end
// of that cycle is not seen and a load one edge earlier is.
void Bench::check_swap_reads() {
  if (swap_zones_.empty()) return;
  if (!mask_check_) return;
  size_t complete = mask_check_->complete_frames();
  if (swap_edges_.size() != complete) {
    fail("zone bank loaded " + std::to_string(swap_edges_.size()) + " times for " +
         std::to_string(complete) + " complete frames");
  }
  uint64_t errors = 0, unknown = 0, at_load = 0, after_load = 0, telling_at = 0,
           telling_after = 0;
  for (const SwapRead& read : swap_reads_) {
    if (read.error) fail("pslverr on a zone count read");
    size_t bank = static_cast<size_t>(
        std::lower_bound(swap_edges_.begin(), swap_edges_.end(), read.access_edge) -
        swap_edges_.begin());
    bool at = bank < swap_edges_.size() && swap_edges_[bank] == read.access_edge;
    bool after = bank > 0 && swap_edges_[bank - 1] + 1 == read.access_edge;
    std::array<uint32_t, kZones> want{}, other{};
    size_t other_bank = at ? bank + 1 : (bank > 0 ? bank - 1 : 0);
    if (!mask_check_->bank_after(bank, want) || !mask_check_->bank_after(other_bank, other)) {
      unknown++;
      continue;
    }
    bool telling = want[read.zone] != other[read.zone];
    if (at) {
      at_load++;
      if (telling) telling_at++;
    }
    if (after) {
      after_load++;
      if (telling) telling_after++;
    }
    if (read.value != want[read.zone] && errors++ < 5) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "ZONE_COUNT %d read with its first access cycle ending at edge %" PRIu64
                    " returns %u, model %u after %zu complete frames (bank load %s)",
                    read.zone, read.access_edge, read.value, want[read.zone], bank,
                    at ? "at that edge" : (after ? "one edge earlier" : "not adjacent"));
      fail(text);
    }
  }
  std::printf("  zone swap reads: %zu reads around %zu bank loads, %" PRIu64
              " in the cycle of a load (%" PRIu64 " telling the banks apart), %" PRIu64
              " in the cycle after (%" PRIu64 " telling), %" PRIu64 " differ from the model, "
              "latency from start of frame to load %" PRId64 " clocks\n",
              swap_reads_.size(), swap_edges_.size(), at_load, telling_at, after_load,
              telling_after, errors, swap_latency_);
  if (unknown) fail(std::to_string(unknown) + " zone swap reads without a model bank");
  if (telling_at == 0) fail("no zone count read told the banks apart in the cycle of a load");
  if (telling_after == 0) fail("no zone count read told the banks apart in the cycle after a load");
}

int Bench::run() {
  top_->rst_n = 0;
  for (int index = 0; index < 5; index++) tick();
  top_->rst_n = 1;
  in_reset_ = false;
  for (int index = 0; index < 4; index++) tick();

  if (test_.get("kind") == "registers") {
    check_registers();
    std::printf("  cycles %" PRIu64 "\n", cycle_);
    return failures_ ? 1 : 0;
  }

  write_config(true);
  if (test_.has("stray")) video_->push_stray(static_cast<uint32_t>(test_.number("stray")));

  uint32_t frames = static_cast<uint32_t>(test_.number("frames", 8));
  bool paced = test_.has("random") || test_.has("reset") || test_.has("frame_reg") ||
               test_.has("hdr_curve") || test_.number("paced", 0);
  std::vector<std::string> resets = test_.all("reset");
  std::vector<std::string> window = CaseFile::words(test_.get("overflow"));
  if (!window.empty() && (window.size() != 2 || paced || !faults_.empty())) {
    fail("overflow needs the first frame and the number of frames, unpaced and without faults");
    window.clear();
  }
  for (uint32_t frame = 0; frame < frames && !timed_out_; frame++) {
    if (!window.empty() && std::stoul(window[0]) == frame) {
      overflow_window(frame, static_cast<uint32_t>(std::stoul(window[1])), frame);
      continue;
    }
    measure_chroma_before(frame);
    for (const std::string& text : test_.all("frame_reg")) {
      auto words = CaseFile::words(text);
      if (words.size() == 3 && std::stoul(words[0]) == frame) {
        write(std::stoul(words[1], nullptr, 0), std::stoul(words[2], nullptr, 0));
      }
    }
    write_curve(frame);
    std::vector<VideoFault> faults;
    for (const ScheduledFault& item : faults_) {
      if (item.frame == frame) faults.push_back(item.fault);
    }
    for (const std::string& text : test_.all("idle_before")) {
      auto words = CaseFile::words(text);
      if (words.size() == 2 && std::stoul(words[0]) == frame) {
        video_->push_idle(static_cast<uint32_t>(std::stoul(words[1])));
      }
    }
    // frame_timing sets the line period or blanking of one frame
    VideoTiming timing = timing_;
    for (const std::string& text : test_.all("frame_timing")) {
      auto words = CaseFile::words(text);
      if (words.empty() || std::stoul(words[0]) != frame) continue;
      auto settings = CaseFile::pairs(text.substr(text.find(words[0]) + words[0].size()));
      for (const auto& item : settings) {
        uint32_t value = static_cast<uint32_t>(std::stoul(item.second));
        if (item.first == "line_clocks") {
          timing.line_clocks = value;
        } else if (item.first == "hblank") {
          timing.hblank = value;
        } else if (item.first == "vblank") {
          timing.vblank_lines = value;
        } else {
          fail("frame_timing takes line_clocks, hblank and vblank: " + text);
        }
      }
    }
    push_long_frame(frame, timing, faults);
    // gap_after replaces the rest of a cut line and the vertical blanking
    for (const std::string& text : test_.all("gap_after")) {
      auto words = CaseFile::words(text);
      if (words.size() == 2 && std::stoul(words[0]) == frame) {
        video_->clear_idle();
        video_->push_idle(static_cast<uint32_t>(std::stoul(words[1])));
      }
    }
    write_between(frame);
    if (!paced) continue;

    wait_frame_starts(frame);
    for (const std::string& text : resets) {
      auto words = CaseFile::words(text);
      if (words.size() < 2 || std::stoul(words[0]) != frame) continue;
      uint64_t until = cycle_ + std::stoull(words[1]);
      wait_for([this, until] { return cycle_ >= until; }, max_cycles_, "reset point");
      apply_reset(static_cast<uint32_t>(test_.number("reset_cycles", 6)));
      std::set<std::string> first(words.begin() + 2, words.end());
      for (const std::string& word : first) {
        if (word != "first_cycle" && word != "first_cycle_short") {
          fail("reset takes first_cycle and first_cycle_short: " + text);
        }
      }
      uint64_t release = cycle_;
      size_t short_taken = short_->accepted.size();
      if (first.count("first_cycle_short")) {
        // a short start of frame offered from the release on, as the long one below
        VideoBeat beat;
        beat.data = video_data(200, 512);
        beat.user = true;
        beat.wait_ready = true;
        short_->push_at(cycle_ + 2, beat);
        short_free_edge_ = cycle_ + 3;
      }
      if (first.count("first_cycle")) {
        // A start of frame and an apb read both offered from the release on. The
        // beat's partner follows it, because the merge holds the first pixel of a
        // pair until the second arrives.
        VideoBeat beat;
        beat.data = video_data(300, 512);
        beat.user = true;
        beat.wait_ready = true;
        uint64_t index = video_->pushed();
        video_->push(beat);
        beat.user = false;
        video_->push(beat);
        uint64_t id = apb_->post(false, kRegId);
        wait_for([this, id] { return results_.count(id) != 0; }, 100, "first apb read");
        if (results_[id].rdata != kIdValue || results_[id].error) fail("first read after reset");
        if (results_[id].wait_cycles > 4) fail("first read after reset took too long");
        results_.erase(id);
        if (wait_for([this, index] { return video_->done_below() > index; }, 100,
                     "first beat after reset")) {
          std::printf("  first beat after reset taken %" PRIu64 " cycles after the release\n",
                      cycle_ - release);
        }
        wait_for([this] { return video_->idle(); }, 100, "second beat after reset");
      }
      if (first.count("first_cycle_short")) {
        if (wait_for([this, short_taken] { return short_->accepted.size() > short_taken; }, 100,
                     "first short beat after reset")) {
          std::printf("  first short beat after reset taken %" PRIu64
                      " cycles after the release\n",
                      short_->accepted_edges.back() - release);
        }
      }
      if (first.count("first_cycle")) {
        // that beat opened a frame of the reset size, cut by the next one
        first_access_checks_++;
        enable_irq_ = true;
        write(kRegIrqEnable, 0x3);
        wait_for([this] { return starts_seen_ >= 1; }, 10000, "commit of the first beat");
        write_config(false);
      } else {
        write_config(true);
      }
    }
    if (test_.has("random")) randomize_config();
  }
  if (!timed_out_) run_tail(frames);
  if (!finish_idle()) drain();
  final_checks();
  check_swap_reads();
  check_tail();
  report_accuracy();
  check_chroma_drift();
  check_bypass();
  check_mask();
  check_failed_writes();
  return failures_ ? 1 : 0;
}

}  // namespace
}  // namespace egb

int main(int argc, char** argv) {
  std::string case_path;
  std::string scenes = "build/top/scenes";
  uint32_t seed = 1;
  std::string coverage;
  std::string mask_dump;
  std::string video_dump;
  int64_t plant_frame = -1;
  uint64_t plant_watchdog = 0;
  bool stop_at_failure = false;
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg == "--case" && index + 1 < argc) case_path = argv[++index];
    else if (arg == "--scenes" && index + 1 < argc) scenes = argv[++index];
    else if (arg == "--seed" && index + 1 < argc) seed = static_cast<uint32_t>(std::stoul(argv[++index]));
    else if (arg == "--coverage" && index + 1 < argc) coverage = argv[++index];
    else if (arg == "--mask-dump" && index + 1 < argc) mask_dump = argv[++index];
    else if (arg == "--video-dump" && index + 1 < argc) video_dump = argv[++index];
    else if (arg == "--plant-expected" && index + 1 < argc) plant_frame = std::stoll(argv[++index]);
    else if (arg == "--plant-watchdog" && index + 1 < argc) plant_watchdog = std::stoull(argv[++index]);
    else if (arg == "--stop-at-failure") stop_at_failure = true;
  }
  egb::CaseFile test;
  if (case_path.empty() || !test.load(case_path)) {
    std::printf("FAIL: cannot read case %s\n", case_path.c_str());
    return 2;
  }
  if (test.has("seed")) seed = static_cast<uint32_t>(test.number("seed"));
  std::printf("case %s, seed %u\n", case_path.c_str(), seed);
  int status;
  {
    egb::Bench bench(test, scenes, seed, argc, argv);
    bench.coverage_path_ = coverage;
    bench.set_mask_dump(mask_dump);
    bench.set_video_dump(video_dump);
    bench.plant_frame_ = plant_frame;
    if (plant_watchdog) bench.max_cycles_ = plant_watchdog;
    bench.stop_at_failure_ = stop_at_failure;
    try {
      status = bench.failures_ ? 1 : bench.run();
    } catch (const egb::StopRun&) {
      status = 1;
      std::printf("  stopped at the first failed check\n");
    }

    // a run that ends without this line has failures that it could not name
    std::string names;
    for (const std::string& name : bench.failed_checks_) names += " " + name;
    std::printf("FAILED CHECKS:%s\n", names.empty() ? " none" : names.c_str());
    std::printf("%s: %s\n", case_path.c_str(), status ? "FAIL" : "PASS");
  }
  return status;
}
