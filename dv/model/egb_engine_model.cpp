#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>

#include "egb_model.h"

namespace egb {

namespace {

constexpr int64_t kMeanMax = (1 << 18) - 1;
constexpr int64_t kChromaMax = 16383;
constexpr int64_t kChromaZero = 8192;
constexpr int64_t kRateOne = 1 << 20;

int64_t clamp(int64_t value, int64_t low, int64_t high) {
  return std::max(std::min(value, high), low);
}

int msb(uint64_t value) {
  int position = 0;
  while (value >> (position + 1)) ++position;
  return position;
}

// eight bits after the leading one
uint32_t reciprocal_index(uint64_t value) {
  int position = msb(value);
  uint64_t normal = position <= 8 ? value << (8 - position)
                                  : value >> (position - 8);
  return static_cast<uint32_t>(normal - 256);
}

struct FrameConstants {
  int64_t vfloor;
  int64_t vceil;
  int64_t vinit;
  int64_t winit;
  int64_t vfloor2;
  int64_t vceil2;
};

FrameConstants frame_constants(const Config& cfg) {
  FrameConstants k;
  k.vfloor = std::max<int64_t>(cfg.var_min, 1);
  k.vceil = cfg.var_max;
  k.vinit = clamp(cfg.init_var, k.vfloor, k.vceil);
  k.winit = std::max<int64_t>(cfg.init_weight, 1);
  // assumption: a floor above the 10-bit field saturates at 1023
  k.vfloor2 = std::min<int64_t>((k.vfloor + 31) >> 5, 1023);
  k.vceil2 = k.vceil >> 5;
  return k;
}

// one pixel's working components after unpacking and rescale
struct Working {
  int64_t weight[3];
  int64_t mean[3];
  int64_t var[3];
};

Working unpack_pixel(const PixModel& pix, uint32_t gain) {
  Working w;
  int64_t sum = static_cast<int64_t>(pix.w0) + pix.w1;
  w.weight[0] = pix.w0;
  w.weight[1] = pix.w1;
  w.weight[2] = sum > kWeightOne ? 0 : kWeightOne - sum;
  w.mean[0] = pix.mu0;
  w.var[0] = pix.var0;
  w.mean[1] = static_cast<int64_t>(pix.mu1) << 6;
  w.var[1] = static_cast<int64_t>(pix.var1) << 5;
  w.mean[2] = static_cast<int64_t>(pix.mu2) << 6;
  w.var[2] = static_cast<int64_t>(pix.var2) << 5;
  if (gain != kGainOne) {
    for (int64_t& mean : w.mean) {
      mean = std::min(rne(mean * gain, 14), kMeanMax);
    }
  }
  return w;
}

int64_t rescale_chroma(uint32_t stored, uint32_t gain) {
  if (gain == kGainOne) return stored;
  int64_t offset = static_cast<int64_t>(stored) - kChromaZero;
  return clamp(kChromaZero + rne(offset * gain, 14), 0, kChromaMax);
}

uint32_t narrow12(int64_t value, int shift) {
  return static_cast<uint32_t>(std::min<int64_t>(rne(value, shift), 4095));
}

struct Classified {
  bool matched = false;
  int slot = 0;
  int64_t distance = 0;
  int64_t square = 0;
  bool background = false;
};

Classified classify(const Config& cfg, const Working& w, uint32_t luma) {
  Classified c;
  int64_t sample = static_cast<int64_t>(luma) << 8;
  for (int i = 0; i < 3; ++i) {
    int64_t distance = sample - w.mean[i];
    int64_t square = distance * distance;
    int64_t bound = static_cast<int64_t>(cfg.k2) * w.var[i];
    if (w.weight[i] != 0 && square <= (bound << 7)) {
      c.matched = true;
      c.slot = i;
      c.distance = distance;
      c.square = square;
      break;
    }
  }
  if (c.matched) {
    int64_t ahead = 0;
    for (int i = 0; i < c.slot; ++i) ahead += w.weight[i];
    c.background = ahead < static_cast<int64_t>(cfg.bg_thresh);
  }
  return c;
}

// slot 0 need not be live
bool near_rank0(const Working& w, uint32_t luma) {
  int64_t distance = (static_cast<int64_t>(luma) << 8) - w.mean[0];
  return distance * distance <= (25 * w.var[0]) << 11;
}

// weight, mean and variance update, replacement, clamp, renormalization,
// sort and packing of one pixel
PixModel update_pixel(const FrameConstants& k,
                      const Working& w, const Classified& c, uint32_t luma,
                      int64_t rate, bool learn) {
  int64_t weight[3];
  int64_t mean[3];
  int64_t var[3];
  for (int i = 0; i < 3; ++i) {
    int64_t target = (c.matched && i == c.slot) ? kWeightOne : 0;
    weight[i] = w.weight[i] + rne(rate * (target - w.weight[i]), 16);
    mean[i] = w.mean[i];
    var[i] = w.var[i];
  }

  if (c.matched) {
    int m = c.slot;
    int position = msb(static_cast<uint64_t>(weight[m]));
    int64_t product = rate * reciprocal(reciprocal_index(weight[m]));
    int64_t rho = position <= 4 ? product << (4 - position)
                                : rne(product, position - 4);
    rho = std::min(rho, kRateOne);
    mean[m] = clamp(w.mean[m] + rne(rho * c.distance, 20), 0, kMeanMax);
    int64_t square = rne(c.square, 11);
    var[m] = w.var[m] + rne(rho * (square - w.var[m]), 20);
  } else if (learn) {
    weight[2] = k.winit;
    mean[2] = static_cast<int64_t>(luma) << 8;
    var[2] = k.vinit;
  }

  for (int64_t& v : var) v = clamp(v, k.vfloor, k.vceil);

  int64_t sum = weight[0] + weight[1] + weight[2];
  int64_t deficit = kWeightOne - sum;
  int position = msb(static_cast<uint64_t>(sum));
  int64_t inverse = reciprocal(reciprocal_index(sum));
  int64_t normal[3];
  for (int i = 0; i < 2; ++i) {
    normal[i] = clamp(
        weight[i] + rne(weight[i] * deficit * inverse, 16 + position), 0,
        kWeightOne);
  }
  normal[1] = std::min(normal[1], kWeightOne - normal[0]);
  normal[2] = kWeightOne - normal[0] - normal[1];

  // sort on the variance that slots 1 and 2 store
  int64_t coarse[3];
  for (int i = 0; i < 3; ++i) coarse[i] = clamp(rne(var[i], 5), k.vfloor2, k.vceil2);

  int rank[3] = {0, 0, 0};
  for (int a = 0; a < 3; ++a) {
    for (int b = a + 1; b < 3; ++b) {
      bool b_first = false;
      if (normal[a] == 0 && normal[b] > 0) {
        b_first = true;
      } else if (normal[a] != 0 && normal[b] != 0) {
        b_first = normal[b] * normal[b] * coarse[a] >
                  normal[a] * normal[a] * coarse[b];
      }
      if (b_first) {
        ++rank[a];
      } else {
        ++rank[b];
      }
    }
  }

  PixModel out;
  for (int i = 0; i < 3; ++i) {
    uint32_t narrow_mean = static_cast<uint32_t>(
        std::min<int64_t>(rne(mean[i], 6), 4095));
    uint32_t narrow_var = static_cast<uint32_t>(coarse[i]);
    switch (rank[i]) {
      case 0:
        out.w0 = static_cast<uint32_t>(normal[i]);
        out.mu0 = static_cast<uint32_t>(mean[i]);
        out.var0 = static_cast<uint32_t>(var[i]);
        break;
      case 1:
        out.w1 = static_cast<uint32_t>(normal[i]);
        out.mu1 = narrow_mean;
        out.var1 = narrow_var;
        break;
      default:
        out.mu2 = narrow_mean;
        out.var2 = narrow_var;
        break;
    }
  }
  return out;
}

}  // namespace

int64_t rne(int64_t value, int shift) {
  if (shift <= 0) return value;
  int64_t quotient = value >> shift;
  int64_t remainder = value - (quotient << shift);
  int64_t half = int64_t{1} << (shift - 1);
  if (remainder > half || (remainder == half && (quotient & 1))) ++quotient;
  return quotient;
}

uint32_t fast_rate(uint32_t count) {
  if (count == 0) return kWeightOne;
  // 65536 / (n + 1) rounded half to even as an exact rational
  int64_t denominator = count + 1;
  int64_t quotient = 65536 / denominator;
  int64_t remainder = 65536 % denominator;
  if (2 * remainder > denominator ||
      (2 * remainder == denominator && (quotient & 1))) {
    ++quotient;
  }
  return static_cast<uint32_t>(quotient);
}

uint32_t reciprocal(uint32_t index) {
  int64_t denominator = 513 + 2 * static_cast<int64_t>(index);
  int64_t numerator = int64_t{1} << 25;
  int64_t quotient = numerator / denominator;
  int64_t remainder = numerator % denominator;
  if (2 * remainder > denominator ||
      (2 * remainder == denominator && (quotient & 1))) {
    ++quotient;
  }
  return static_cast<uint32_t>(quotient);
}

bool record_in_order(const Config& cfg, const PixModel& pix) {
  const FrameConstants k = frame_constants(cfg);
  const int64_t sum = static_cast<int64_t>(pix.w0) + pix.w1;
  const int64_t weight[3] = {pix.w0, pix.w1,
                             sum > kWeightOne ? 0 : kWeightOne - sum};
  const int64_t coarse[3] = {clamp(rne(pix.var0, 5), k.vfloor2, k.vceil2),
                             pix.var1, pix.var2};
  for (int r = 0; r < 2; ++r) {
    if (weight[r + 1] == 0) continue;
    if (weight[r] == 0) return false;
    if (weight[r + 1] * weight[r + 1] * coarse[r] >
        weight[r] * weight[r] * coarse[r + 1]) {
      return false;
    }
  }
  return true;
}

PairOut process_pair(const Config& cfg, const PixelIn pix[2],
                     const Record& fetched, bool fetched_err, uint32_t gain) {
  const FrameConstants k = frame_constants(cfg);
  PairOut out;
  out.read_error = fetched_err;

  const uint32_t sample_cb = pix[0].chroma;
  const uint32_t sample_cr = pix[1].chroma;
  const bool init =
      pix[0].init || pix[1].init || fetched_err || fetched.count == 0;

  for (int p = 0; p < 2; ++p) {
    Result& r = out.res[p];
    r.sof = pix[p].sof;
    r.eol = pix[p].eol;
    r.eof = pix[p].eof;
    r.pad = pix[p].pad;
    r.parity = pix[p].parity;
    r.zone_hit = pix[p].zone_hit;
    r.x = pix[p].x;
    r.line = pix[p].line;
    r.luma = pix[p].luma;
    r.chroma = pix[p].chroma;
    TrackSample& t = out.trk[p];
    t.sof = pix[p].sof;
    t.eof = pix[p].eof;
    t.parity = pix[p].parity;
    t.line = pix[p].line;
    t.luma = pix[p].luma;
  }

  out.wb.sof = pix[0].sof;
  out.wb.line = pix[0].line;
  out.wb.eol = pix[1].eol;
  out.wb.eof = pix[1].eof;
  out.wb.parity = pix[0].parity;

  if (init) {
    for (int p = 0; p < 2; ++p) {
      PixModel& m = out.rec.pix[p];
      m.w0 = kWeightOne;
      m.w1 = 0;
      m.mu0 = pix[p].luma << 8;
      m.var0 = static_cast<uint32_t>(k.vinit);
      Result& r = out.res[p];
      r.fg = false;
      r.matched = !pix[p].pad;
      r.match_rank = 0;
      r.mu_match = pix[p].luma << 2;
      r.mu_rank0 = pix[p].luma << 2;
      r.near_rank0 = !pix[p].pad;
      r.cmu_cb = sample_cb << 2;
      r.cmu_cr = sample_cr << 2;
      r.confidence = pix[p].pad ? 0 : 255;
      // assumption: the sample takes its mean from the initialized record
      out.trk[p].mu0 = pix[p].luma;
      out.trk[p].stable = false;
    }
    out.rec.cb = sample_cb << 4;
    out.rec.cr = sample_cr << 4;
    out.rec.count = (pix[0].pad || pix[1].pad) ? 0 : 1;
    out.wb.rec = out.rec;
    return out;
  }

  const int64_t cb = rescale_chroma(fetched.cb, gain);
  const int64_t cr = rescale_chroma(fetched.cr, gain);
  const int64_t chroma_db = (static_cast<int64_t>(sample_cb) << 4) - cb;
  const int64_t chroma_dr = (static_cast<int64_t>(sample_cr) << 4) - cr;
  const int64_t chroma_q = chroma_db * chroma_db + chroma_dr * chroma_dr;
  const bool chroma_fg = cfg.color && !pix[0].pad && !pix[1].pad &&
                         chroma_q > (static_cast<int64_t>(cfg.chroma_thresh) << 8);

  const uint32_t n = fetched.count;
  int64_t rate = cfg.alpha;
  if (n < cfg.fast_count) rate = std::max<int64_t>(cfg.alpha, fast_rate(n));

  bool learn[2];
  bool luma_bg[2];
  for (int p = 0; p < 2; ++p) {
    const Working w = unpack_pixel(fetched.pix[p], gain);
    const Classified c = classify(cfg, w, pix[p].luma);
    learn[p] = !pix[p].pad && !pix[p].freeze;
    luma_bg[p] = c.background;

    Result& r = out.res[p];
    r.fg = !pix[p].pad && (!c.background || chroma_fg);
    r.matched = c.matched;
    r.match_rank = c.matched ? static_cast<uint32_t>(c.slot) : 0;
    r.mu_rank0 = narrow12(w.mean[0], 6);
    r.near_rank0 = !pix[p].pad && near_rank0(w, pix[p].luma);
    r.mu_match = c.matched ? narrow12(w.mean[c.slot], 6) : r.mu_rank0;
    r.cmu_cb = narrow12(cb, 2);
    r.cmu_cr = narrow12(cr, 2);
    r.confidence =
        c.matched ? static_cast<uint32_t>(
                        std::min<int64_t>(rne(w.weight[c.slot], 8), 255))
                  : 0;

    TrackSample& t = out.trk[p];
    t.mu0 = static_cast<uint32_t>(std::min<int64_t>(rne(w.mean[0], 8), 1023));
    t.stable = !pix[p].pad && !pix[p].freeze &&
               w.weight[0] >= static_cast<int64_t>(cfg.bg_thresh) &&
               t.luma != 0 && t.luma != 1023 && t.mu0 != 0 && t.mu0 != 1023;

    out.rec.pix[p] = update_pixel(k, w, c, pix[p].luma,
                                  learn[p] ? rate : 0, learn[p]);
    if (!record_in_order(cfg, out.rec.pix[p])) {
      std::fprintf(stderr,
                   "engine model: line %u x %u written out of order\n",
                   pix[p].line, pix[p].x);
      std::abort();
    }
  }

  int64_t new_cb = cb;
  int64_t new_cr = cr;
  if (cfg.color && learn[0] && learn[1] && luma_bg[0] && luma_bg[1]) {
    uint64_t key = (static_cast<uint64_t>(pix[0].x >> 1) << 20) +
                   (static_cast<uint64_t>(pix[0].line) << 8) + cfg.seq;
    uint64_t dither = ((key * 0x9E3779B1ULL) & 0xFFFFFFFFULL) >> 16;
    int64_t h = static_cast<int64_t>(dither);
    new_cb = clamp(cb + ((rate * chroma_db + h) >> 16), 0, kChromaMax);
    new_cr = clamp(cr + ((rate * chroma_dr + h) >> 16), 0, kChromaMax);
  }
  out.rec.cb = static_cast<uint32_t>(new_cb);
  out.rec.cr = static_cast<uint32_t>(new_cr);
  out.rec.count = (learn[0] || learn[1]) ? std::min<uint32_t>(n + 1, kCountMax) : n;
  out.rec.reserved = 0;
  out.wb.rec = out.rec;
  return out;
}

PairOut process_half_pair(const Config& cfg, const PixelIn& even,
                          const Record& fetched, bool fetched_err,
                          uint32_t gain) {
  PixelIn pair[2] = {even, even};
  PixelIn& odd = pair[1];
  odd.luma = kVoidLuma;
  odd.chroma = kVoidChroma;
  odd.pad = true;
  odd.init = false;
  odd.freeze = false;
  odd.x = even.x + 1;
  odd.sof = false;
  odd.eol = false;
  odd.eof = false;
  PairOut out = process_pair(cfg, pair, fetched, fetched_err, gain);
  out.half = true;
  out.wb.eol = false;
  out.wb.eof = false;
  return out;
}

PairOut process_pair(const Config& cfg, const PixelIn pix[2],
                     const Record& fetched, bool fetched_err,
                     const Gain& gain) {
  PixelIn pair[2] = {pix[0], pix[1]};
  if (init_for_line(gain, pix[0].line)) pair[0].init = true;
  return process_pair(cfg, pair, fetched, fetched_err,
                      gain_for_line(gain, pix[0].line));
}

PairOut process_half_pair(const Config& cfg, const PixelIn& even,
                          const Record& fetched, bool fetched_err,
                          const Gain& gain) {
  PixelIn pixel = even;
  if (init_for_line(gain, even.line)) pixel.init = true;
  return process_half_pair(cfg, pixel, fetched, fetched_err,
                           gain_for_line(gain, even.line));
}

Result cut_result(const Config& cfg, const PixelIn& marker) {
  Result r;
  r.cut = true;
  r.sof = marker.sof;
  r.eol = marker.eol;
  r.eof = marker.eof;
  r.parity = marker.parity;
  r.line = marker.line;
  r.x = cfg.width;
  return r;
}

TrackSample cut_sample(const PixelIn& marker) {
  TrackSample t;
  t.cut = true;
  t.sof = marker.sof;
  t.eof = marker.eof;
  t.parity = marker.parity;
  t.line = marker.line;
  return t;
}

WbRec cut_wb(const PixelIn& marker) {
  WbRec wb;
  wb.cut = true;
  wb.sof = marker.sof;
  wb.eol = marker.eol;
  wb.eof = marker.eof;
  wb.parity = marker.parity;
  wb.line = marker.line;
  return wb;
}

Result cut_result(const Config& cfg, bool parity, uint32_t line) {
  PixelIn marker;
  marker.parity = parity;
  marker.line = line;
  return cut_result(cfg, marker);
}

TrackSample cut_sample(bool parity, uint32_t line) {
  PixelIn marker;
  marker.parity = parity;
  marker.line = line;
  return cut_sample(marker);
}

}  // namespace egb
