#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <initializer_list>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "egb_hdr_arith.h"
#include "egb_hdr_double.h"

// the integer merge against the real-valued merge over every long luma and a
// sweep of short luma and chroma: each output within 1 LSB of the real value
// and the mean error within 0.05 LSB, for every settings row and channel. A row
// listed in the known-failing file is excused the 1 LSB bound only. The abs
// columns give the mean absolute error.
namespace {

constexpr double kMaxError = 1.0;
constexpr double kMaxMean = 0.05;

struct Channel {
  double sum = 0.0;
  double sum_abs = 0.0;
  double worst = 0.0;
  uint64_t over = 0;
  uint64_t count = 0;
  std::string worst_case;

  void add(double error, const std::string& where) {
    sum += error;
    sum_abs += std::fabs(error);
    count++;
    if (std::fabs(error) > kMaxError) over++;
    if (std::fabs(error) > std::fabs(worst)) {
      worst = error;
      worst_case = where;
    }
  }
  double mean() const { return count ? sum / count : 0.0; }
};

struct Row {
  const char* name;
  const char* text;
  egb::HdrSettings settings;
};

// row name, then the reason
std::map<std::string, std::string> known_failing(const char* path) {
  std::map<std::string, std::string> known;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    line = line.substr(0, line.find('#'));
    std::istringstream words(line);
    std::string name;
    if (!(words >> name)) continue;
    std::string reason;
    std::getline(words, reason);
    known[name] = reason;
  }
  return known;
}

std::string describe(const egb::HdrPixel* pixels, int count, int index) {
  char text[160];
  const egb::HdrPixel& a = pixels[0];
  const egb::HdrPixel& b = pixels[count - 1];
  std::snprintf(text, sizeof text,
                "pixel %d of %d: Ys %u Cs %u Yl %u Cl %u long %d | Ys %u Cs %u Yl %u Cl %u long %d",
                index, count, a.short_y, a.short_c, a.long_y, a.long_c, a.has_long, b.short_y,
                b.short_c, b.long_y, b.long_c, b.has_long);
  return text;
}

// intermediate values that disagree by more than their own rounding
uint64_t step_errors = 0;

void measure(const egb::HdrSettings& s, const egb::HdrPixel* pixels, int count, Channel& luma,
             Channel& chroma) {
  uint32_t out[2];
  egb::HdrTrace trace[2];
  egb::HdrDoubleOut real[2];
  egb::hdr_merge_pair(s, pixels, count, out, trace);
  egb::hdr_double_merge(s, pixels, count, real);
  for (int index = 0; index < count; index++) {
    bool steps = trace[index].weight == real[index].weight * egb::kHdrWeightOne &&
                 trace[index].pair_weight == real[index].pair_weight * egb::kHdrWeightOne &&
                 std::fabs(trace[index].luma - real[index].luma) <= 0.5 &&
                 std::fabs(trace[index].chroma - real[index].chroma) <= 0.5 &&
                 std::fabs(trace[index].gain -
                           egb::hdr_double_gain(s.curve, trace[index].luma / 64.0)) <= 0.5;
    if (!steps && step_errors++ < 5) {
      std::printf("  FAIL steps disagree at %s\n", describe(pixels, count, index).c_str());
    }
    double y = static_cast<double>(out[index] & 0x3FF) - real[index].out_y;
    double c = static_cast<double>((out[index] >> 10) & 0x3FF) - real[index].out_c;
    bool note_y = std::fabs(y) > std::fabs(luma.worst);
    bool note_c = std::fabs(c) > std::fabs(chroma.worst);
    std::string where = note_y || note_c ? describe(pixels, count, index) : std::string();
    luma.add(y, where);
    chroma.add(c, where);
  }
}

// a spread of chroma codes over the whole range, different for each input
uint32_t spread(uint32_t a, uint32_t b, uint32_t salt) {
  return (a * 37u + b * 101u + salt * 613u) & 0x3FF;
}

void sweep(const egb::HdrSettings& s, Channel& luma, Channel& chroma) {
  // every long luma against every short luma, as pairs of neighbouring short codes
  for (uint32_t long_y = 0; long_y < 1024; long_y++) {
    for (uint32_t short_y = 0; short_y < 1024; short_y += 2) {
      egb::HdrPixel pair[2];
      for (int index = 0; index < 2; index++) {
        pair[index].short_y = short_y + index;
        pair[index].long_y = index ? (long_y * 3 + short_y) & 0x3FF : long_y;
        pair[index].short_c = spread(long_y, short_y + index, 1);
        pair[index].long_c = spread(short_y + index, long_y, 2);
        pair[index].has_long = true;
      }
      measure(s, pair, 2, luma, chroma);
      // the second pixel without a long pixel, every 8th pair
      if ((short_y & 15) == 0) {
        pair[1].has_long = false;
        measure(s, pair, 2, luma, chroma);
      }
    }
  }

  // lone pixels and pixels without a long pixel, every short code against a chroma ramp
  for (uint32_t short_y = 0; short_y < 1024; short_y++) {
    for (uint32_t short_c = 0; short_c < 1024; short_c += 3) {
      egb::HdrPixel lone;
      lone.short_y = short_y;
      lone.short_c = short_c;
      lone.long_y = (short_y * 16 + short_c) & 0x3FF;
      lone.long_c = 1023 - short_c;
      lone.has_long = (short_c & 1) != 0;
      measure(s, &lone, 1, luma, chroma);
    }
  }
}

// a power law with another exponent than the reset curve, Y^0.45 scaled to 1023 at Y = 4096
void gamma_curve(uint32_t curve[65]) {
  for (int knot = 0; knot < egb::kHdrKnots; knot++) {
    double luma = std::ldexp(1.0 + (knot % 4) / 4.0, knot / 4 - 2);
    double gain = 1023.0 * std::pow(luma / 4096.0, 0.45) / luma;
    curve[knot] = static_cast<uint32_t>(std::lround(gain * 65536.0)) & 0xFFFFFF;
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::map<std::string, std::string> known;
  for (int index = 1; index + 1 < argc; index++) {
    if (std::strcmp(argv[index], "--known") == 0) known = known_failing(argv[index + 1]);
  }

  std::vector<Row> rows;
  rows.push_back({"reset", "reset settings", egb::HdrSettings()});
  Row row{"ratio_1", "R 1.0 knee 512 slope 1/16", egb::HdrSettings()};
  row.settings.ratio = 0x100;
  row.settings.knee = 0x200;
  row.settings.slope = 0x100;
  rows.push_back(row);
  row = {"ratio_10_33", "R 10.33 knee 896 slope 0x123 ghost 64", egb::HdrSettings()};
  row.settings.ratio = 0xA55;
  row.settings.knee = 0x380;
  row.settings.slope = 0x123;
  row.settings.ghost = 0x40;
  rows.push_back(row);
  row = {"ratio_1_5", "R 1.5 knee 256 slope 1/256", egb::HdrSettings()};
  row.settings.ratio = 0x180;
  row.settings.knee = 0x100;
  row.settings.slope = 0x10;
  rows.push_back(row);
  row = {"ratio_16", "R 15.996 knee 1023 slope max ghost max", egb::HdrSettings()};
  row.settings.ratio = 0xFFF;
  row.settings.knee = 0x3FF;
  row.settings.slope = 0xFFFF;
  row.settings.ghost = 0x3FFF;
  rows.push_back(row);
  row = {"gamma", "R 4.25 knee 640 slope 0x55 gamma 0.45 curve", egb::HdrSettings()};
  row.settings.ratio = 0x440;
  row.settings.knee = 0x280;
  row.settings.slope = 0x55;
  gamma_curve(row.settings.curve);
  rows.push_back(row);

  bool pass = true;
  int excused = 0;
  Channel all_luma;
  Channel all_chroma;
  std::printf("%-44s %9s %8s %8s %8s %6s %8s %8s %8s %6s\n", "settings", "outputs", "Y worst",
              "Y mean", "Y abs", "Y >1", "C worst", "C mean", "C abs", "C >1");
  for (const Row& item : rows) {
    Channel luma;
    Channel chroma;
    sweep(item.settings, luma, chroma);
    std::printf("%-44s %9llu %8.4f %8.4f %8.4f %6llu %8.4f %8.4f %8.4f %6llu\n", item.text,
                static_cast<unsigned long long>(luma.count), luma.worst, luma.mean(),
                luma.sum_abs / luma.count, static_cast<unsigned long long>(luma.over),
                chroma.worst, chroma.mean(), chroma.sum_abs / chroma.count,
                static_cast<unsigned long long>(chroma.over));
    bool bound = luma.over == 0 && chroma.over == 0;
    bool mean = std::fabs(luma.mean()) <= kMaxMean && std::fabs(chroma.mean()) <= kMaxMean;
    auto listed = known.find(item.name);
    if (!bound || !mean) {
      std::printf("  worst luma at %s\n  worst chroma at %s\n", luma.worst_case.c_str(),
                  chroma.worst_case.c_str());
    }
    if (!mean) {
      pass = false;
      std::printf("  FAIL %s: mean error beyond %.2f LSB\n", item.name, kMaxMean);
    }
    if (!bound && listed != known.end()) {
      excused++;
      std::printf("  KNOWN %s: %llu outputs beyond 1 LSB:%s\n", item.name,
                  static_cast<unsigned long long>(luma.over + chroma.over),
                  listed->second.c_str());
    } else if (!bound) {
      pass = false;
      std::printf("  FAIL %s: %llu outputs beyond 1 LSB\n", item.name,
                  static_cast<unsigned long long>(luma.over + chroma.over));
    } else if (listed != known.end()) {
      std::printf("  %s is listed as failing and now passes\n", item.name);
    }
    for (const Channel* part : {&luma, &chroma}) {
      Channel& total = part == &luma ? all_luma : all_chroma;
      total.sum += part->sum;
      total.sum_abs += part->sum_abs;
      total.count += part->count;
      total.over += part->over;
      if (std::fabs(part->worst) > std::fabs(total.worst)) total.worst = part->worst;
    }
  }
  std::printf("%-44s %9llu %8.4f %8.4f %8.4f %6llu %8.4f %8.4f %8.4f %6llu\n", "all",
              static_cast<unsigned long long>(all_luma.count), all_luma.worst, all_luma.mean(),
              all_luma.sum_abs / all_luma.count, static_cast<unsigned long long>(all_luma.over),
              all_chroma.worst, all_chroma.mean(), all_chroma.sum_abs / all_chroma.count,
              static_cast<unsigned long long>(all_chroma.over));
  if (step_errors) {
    pass = false;
    std::printf("FAIL %llu outputs whose weights, U, V or G disagree beyond their rounding\n",
                static_cast<unsigned long long>(step_errors));
  }
  std::printf("rounding against the real-valued merge (limits 1 LSB, mean 0.05 LSB): %s",
              pass ? "pass" : "FAIL");
  if (excused) std::printf(", %d rows known failing the 1 LSB bound", excused);
  std::printf("\n");
  return pass ? 0 : 1;
}
