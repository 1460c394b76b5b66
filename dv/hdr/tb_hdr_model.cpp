#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "Vtb_hdr_model_top.h"
#include "egb_hdr_model.h"
#include "verilated.h"

namespace {

constexpr int kWidth = 64;
constexpr int kLines = 4;
constexpr int kDelay = egb::HdrModel::kDelay;
constexpr int kEventWindow = kDelay + 2;
constexpr int kShortMinimum = kDelay + 4;
constexpr int kDrain = 200;
constexpr int kKnotBits = 24;
constexpr int kCurveWords = (egb::kHdrKnots * kKnotBits + 31) / 32;

struct Beat {
  bool valid = false;
  bool user = false;
  bool last = false;
  uint32_t data = 0;
};

struct Setting {
  egb::HdrConfig config;
  bool hold = false;
  bool reset = false;
};

struct Run {
  std::string profile = "stagger";
  unsigned seed = 1;
  int frames = 30;
  int gap_pct = 15;
  int enable_pct = 80;
  int hold_pct = 10;
  int error_pct = 10;
  int cut_pct = 10;
  bool independent = false;
  bool with_reset = false;
};

std::mt19937 rng;

int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }
bool chance(int pct) { return range(0, 99) < pct; }

void add_idle(std::vector<Beat>& plan, int clocks) { plan.insert(plan.end(), clocks, Beat()); }

// one frame of line widths, cut after a number of beats (or -1)
void add_frame(std::vector<Beat>& plan, const std::vector<int>& widths, int cut, int line_blank,
               int gap_pct) {
  int beats = 0;
  for (int width : widths) {
    for (int x = 0; x < width; x++) {
      if (beats == cut) return;
      while (chance(gap_pct)) plan.push_back(Beat());
      Beat beat;
      beat.valid = true;
      beat.user = beats == 0;
      beat.last = x == width - 1;
      beat.data = static_cast<uint32_t>(rng()) & 0xFFFFFF;
      plan.push_back(beat);
      beats++;
    }
    add_idle(plan, line_blank);
  }
}

std::vector<int> frame_shape(const Run& run, int width, int& cut) {
  std::vector<int> widths(range(2, 9), width);
  cut = -1;
  if (chance(run.error_pct)) {
    int line = range(0, static_cast<int>(widths.size()) - 1);
    switch (range(0, 2)) {
      case 0: widths[line] = range(1, width); break;
      case 1: widths[line] = width + range(1, 4); break;
      default: widths[0] = kWidth + range(1, 6); break;
    }
  }
  if (chance(run.cut_pct)) {
    int total = 0;
    for (int w : widths) total += w;
    cut = range(1, total);
  }
  return widths;
}

egb::HdrConfig random_config(bool enable) {
  egb::HdrConfig config;
  config.enable = enable;
  config.settings.ratio = range(0x100, 0x1000);
  config.settings.knee = range(0, 1023);
  config.settings.slope = range(0, 0xFFFF);
  config.settings.ghost = range(0, 0x3FFF);
  if (chance(30)) {
    for (uint32_t& knot : config.settings.curve) knot = static_cast<uint32_t>(rng()) & 0xFFFFFF;
  }
  return config;
}

void build(const Run& run, std::vector<Beat>& long_plan, std::vector<Beat>& short_plan,
           std::vector<Setting>& settings) {
  int width = range(8, kWidth);
  int line_blank = range(2, 12);
  std::vector<int> starts;

  // long beats ahead of the first long start of frame pass through
  add_idle(long_plan, 6);
  for (int beat = 0; beat < 5; beat++) {
    Beat pass;
    pass.valid = true;
    pass.last = beat == 4;
    pass.data = static_cast<uint32_t>(rng()) & 0xFFFFFF;
    long_plan.push_back(pass);
  }
  add_idle(long_plan, 3);
  for (int frame = 0; frame < run.frames; frame++) {
    int cut;
    std::vector<int> widths = frame_shape(run, run.independent ? range(1, kWidth) : width, cut);
    size_t start = long_plan.size();
    starts.push_back(static_cast<int>(start));
    add_frame(long_plan, widths, cut, line_blank, run.gap_pct);
    add_idle(long_plan, range(5, 60));
    // the short frames of a stagger take this timing, and each must be open for D + 2 clocks
    while (long_plan.size() < start + kShortMinimum) long_plan.push_back(Beat());
  }

  if (run.independent) {
    // short frames of their own timing, each open for at least D + 2 clocks
    add_idle(short_plan, range(6, 40));
    while (short_plan.size() < long_plan.size()) {
      size_t start = short_plan.size();
      int cut;
      std::vector<int> widths = frame_shape(run, range(1, kWidth), cut);
      add_frame(short_plan, widths, cut, range(0, 12), run.gap_pct);
      add_idle(short_plan, range(0, 60));
      while (short_plan.size() < start + kShortMinimum) short_plan.push_back(Beat());
    }
  } else {
    int shift = range(1, 3) * (width + line_blank) + range(0, 8);
    add_idle(short_plan, shift);
    for (Beat beat : long_plan) {
      if (beat.valid) beat.data = static_cast<uint32_t>(rng()) & 0xFFFFFF;
      short_plan.push_back(beat);
    }
  }
  size_t length = std::max(long_plan.size(), short_plan.size());
  long_plan.resize(length);
  short_plan.resize(length);

  // each long frame's settings, set up a few clocks ahead of its start
  egb::HdrConfig config = random_config(true);
  size_t frame = 0;
  for (size_t clock = 0; clock < length; clock++) {
    if (frame < starts.size() && static_cast<int>(clock) + 2 == starts[frame]) {
      config = random_config(chance(run.enable_pct));
      frame++;
    }
    Setting setting;
    setting.config = config;
    setting.hold = chance(run.hold_pct);
    setting.reset = clock < 3;
    settings.push_back(setting);
  }
  if (run.with_reset) {
    size_t at = range(static_cast<int>(length / 3), static_cast<int>(2 * length / 3));
    for (size_t clock = at; clock < at + 3; clock++) settings[clock].reset = true;
  }
}

void drive_config(Vtb_hdr_model_top* top, const egb::HdrConfig& config) {
  top->cfg_enable = config.enable;
  top->cfg_ratio = config.settings.ratio;
  top->cfg_knee = config.settings.knee;
  top->cfg_slope = config.settings.slope;
  top->cfg_ghost = config.settings.ghost;
  for (int word = 0; word < kCurveWords; word++) top->cfg_curve[word] = 0;
  for (int knot = 0; knot < egb::kHdrKnots; knot++) {
    for (int bit = 0; bit < kKnotBits; bit++) {
      if ((config.settings.curve[knot] >> bit) & 1) {
        int at = knot * kKnotBits + bit;
        top->cfg_curve[at / 32] |= 1u << (at % 32);
      }
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Run run;
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg.rfind("+seed=", 0) == 0) run.seed = std::stoul(arg.substr(6));
    if (arg.rfind("+profile=", 0) == 0) run.profile = arg.substr(9);
  }
  if (run.profile == "abnormal") {
    run.frames = 40;
    run.enable_pct = 65;
    run.hold_pct = 15;
    run.error_pct = 25;
    run.cut_pct = 25;
    run.gap_pct = 30;
    run.independent = true;
    run.with_reset = true;
  } else if (run.profile != "stagger") {
    std::fprintf(stderr, "unknown profile %s\n", run.profile.c_str());
    return 2;
  }
  rng.seed(run.seed);

  std::vector<Beat> long_plan;
  std::vector<Beat> short_plan;
  std::vector<Setting> settings;
  build(run, long_plan, short_plan, settings);

  Vtb_hdr_model_top* top = new Vtb_hdr_model_top;
  egb::HdrModel model(kLines, kWidth);
  int failures = 0;
  auto fail = [&](uint64_t clock, const std::string& text) {
    if (failures++ < 20) std::printf("clock %llu: %s\n", (unsigned long long)clock, text.c_str());
  };

  // event counts of the model before each clock, and of the unit, from the last reset on
  std::vector<std::vector<uint64_t>> model_counts;
  uint64_t unit_counts[egb::kHdrEvents] = {};
  uint64_t base[egb::kHdrEvents] = {};
  uint64_t compared[2] = {};
  uint64_t last_reset = 0;
  size_t clocks = long_plan.size() + kDrain;

  for (uint64_t clock = 0; clock < clocks; clock++) {
    Beat long_beat = clock < long_plan.size() ? long_plan[clock] : Beat();
    Beat short_beat = clock < short_plan.size() ? short_plan[clock] : Beat();
    const Setting& setting = settings[std::min<size_t>(clock, settings.size() - 1)];
    bool reset = clock < settings.size() && setting.reset;

    top->rst_n = !reset;
    top->long_valid = long_beat.valid;
    top->long_user = long_beat.user;
    top->long_last = long_beat.last;
    top->long_data = long_beat.data;
    top->short_valid = short_beat.valid;
    top->short_user = short_beat.user;
    top->short_last = short_beat.last;
    top->short_data = short_beat.data;
    top->hold = setting.hold;
    drive_config(top, setting.config);
    top->clk = 0;
    top->eval();

    if (reset) {
      for (int kind = 0; kind < egb::kHdrEvents; kind++) base[kind] = unit_counts[kind];
      model.reset(clock);
      model_counts.clear();
      last_reset = clock;
    } else {
      // the output beat of this clock
      while (!model.out.empty() && model.out.front().cycle < clock) {
        fail(clock, "beat of clock " + std::to_string(model.out.front().cycle) + " never sent");
        model.out.pop_front();
      }
      bool due = !model.out.empty() && model.out.front().cycle == clock;
      if (top->out_valid != due) {
        fail(clock, due ? "output beat missing" : "output beat not due");
      } else if (due) {
        const egb::HdrOut& want = model.out.front();
        if (top->out_data != want.data || top->out_user != want.user ||
            top->out_last != want.last || top->out_merged != want.merged) {
          char text[160];
          std::snprintf(text, sizeof text, "beat %06x u%d l%d m%d, model %06x u%d l%d m%d",
                        top->out_data, top->out_user, top->out_last, top->out_merged, want.data,
                        want.user, want.last, want.merged);
          fail(clock, text);
        }
        compared[want.merged]++;
        model.out.pop_front();
      }

      // events: the start in its clock, the others within D + 2 clocks of the model's count
      model_counts.push_back(std::vector<uint64_t>(model.events, model.events + egb::kHdrEvents));
      for (int kind = 0; kind < egb::kHdrEvents; kind++) {
        if ((top->events >> kind) & 1) unit_counts[kind]++;
      }
      if (((top->events & 1) != 0) != (long_beat.valid && long_beat.user))
        fail(clock, "HDR_START not in the clock of the long start of frame");
      for (int kind = 1; kind < egb::kHdrEvents; kind++) {
        uint64_t seen = unit_counts[kind] - base[kind];
        uint64_t caused = model.events[kind];
        size_t back = model_counts.size() > kEventWindow ? model_counts.size() - kEventWindow : 0;
        // a cause in the clocks just before a reset may be dropped with it
        bool settled = clock >= last_reset + kEventWindow;
        if (seen > caused || (settled && seen < model_counts[back][kind]))
          fail(clock, "event " + std::to_string(kind) + ": unit " + std::to_string(seen) +
                          ", model " + std::to_string(caused));
      }

      const egb::HdrBeat model_long{long_beat.data, long_beat.user, long_beat.last};
      const egb::HdrBeat model_short{short_beat.data, short_beat.user, short_beat.last};
      model.clock(clock, long_beat.valid ? &model_long : nullptr,
                  short_beat.valid ? &model_short : nullptr, setting.config, setting.hold);
      for (const std::string& note : model.notes) fail(clock, "model: " + note);
      model.notes.clear();
    }

    top->clk = 1;
    top->eval();
  }

  for (int kind = 1; kind < egb::kHdrEvents; kind++) {
    if (unit_counts[kind] - base[kind] != model.events[kind])
      fail(clocks, "event " + std::to_string(kind) + " count differs at the end");
  }
  if (!model.out.empty()) fail(clocks, std::to_string(model.out.size()) + " beats never sent");
  if (compared[0] == 0 || compared[1] == 0) fail(clocks, "no passed-through or no merged beat");

  std::printf("hdr model %s seed %u: %zu clocks, beats passed %llu merged %llu, events",
              run.profile.c_str(), run.seed, clocks, (unsigned long long)compared[0],
              (unsigned long long)compared[1]);
  for (int kind = 0; kind < egb::kHdrEvents; kind++)
    std::printf(" %llu", (unsigned long long)model.events[kind]);
  std::printf(": %s\n", failures ? "FAILED" : "passed");
  top->final();
  delete top;
  return failures ? 1 : 0;
}
