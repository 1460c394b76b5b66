#include "egb_double_model.h"

#include <algorithm>
#include <cmath>

namespace egb {

namespace {

constexpr double kOne = 65535.0;

struct Limits {
  double vfloor;
  double vceil;
  double vinit;
  double winit;
};

Limits limits(const Config& cfg) {
  Limits k;
  k.vfloor = std::max<uint32_t>(cfg.var_min, 1) / 32.0;
  k.vceil = cfg.var_max / 32.0;
  k.vinit = std::max(std::min(cfg.init_var / 32.0, k.vceil), k.vfloor);
  k.winit = std::max<uint32_t>(cfg.init_weight, 1) / kOne;
  return k;
}

}  // namespace

DoubleRecord to_double(const Record& rec) {
  DoubleRecord out;
  for (int p = 0; p < 2; ++p) {
    const PixModel& m = rec.pix[p];
    DoublePix& d = out.pix[p];
    double sum = static_cast<double>(m.w0) + m.w1;
    d.weight[0] = m.w0 / kOne;
    d.weight[1] = m.w1 / kOne;
    d.weight[2] = sum > kOne ? 0.0 : (kOne - sum) / kOne;
    d.mean[0] = m.mu0 / 256.0;
    d.var[0] = m.var0 / 32.0;
    d.mean[1] = m.mu1 / 4.0;
    d.var[1] = m.var1;
    d.mean[2] = m.mu2 / 4.0;
    d.var[2] = m.var2;
  }
  out.cb = rec.cb / 16.0;
  out.cr = rec.cr / 16.0;
  out.count = rec.count;
  return out;
}

DoublePairOut double_process_pair(const Config& cfg, const PixelIn pix[2],
                                  DoubleRecord& rec, bool fetched_err,
                                  double gain) {
  const Limits k = limits(cfg);
  DoublePairOut out;
  out.read_error = fetched_err;
  const double sample_cb = pix[0].chroma;
  const double sample_cr = pix[1].chroma;
  const bool init =
      pix[0].init || pix[1].init || fetched_err || rec.count == 0;

  if (init) {
    for (int p = 0; p < 2; ++p) {
      DoublePix& d = rec.pix[p];
      d = DoublePix();
      d.weight[0] = 1.0;
      d.mean[0] = pix[p].luma;
      d.var[0] = k.vinit;
      DoubleResult& r = out.res[p];
      r.fg = false;
      r.luma_bg = true;
      r.matched = !pix[p].pad;
      r.mu_match = pix[p].luma;
      r.mu_rank0 = pix[p].luma;
      r.weight_match = r.matched ? 1.0 : 0.0;
      r.near_rank0 = !pix[p].pad;
      r.cmu_cb = sample_cb;
      r.cmu_cr = sample_cr;
    }
    rec.cb = sample_cb;
    rec.cr = sample_cr;
    rec.count = (pix[0].pad || pix[1].pad) ? 0 : 1;
    return out;
  }

  for (DoublePix& d : rec.pix) {
    for (double& mean : d.mean) mean *= gain;
  }
  rec.cb = 512.0 + (rec.cb - 512.0) * gain;
  rec.cr = 512.0 + (rec.cr - 512.0) * gain;
  const double chroma_db = sample_cb - rec.cb;
  const double chroma_dr = sample_cr - rec.cr;
  const bool chroma_fg =
      cfg.color && !pix[0].pad && !pix[1].pad &&
      chroma_db * chroma_db + chroma_dr * chroma_dr > cfg.chroma_thresh;

  double rate = cfg.alpha / 65536.0;
  if (rec.count < cfg.fast_count) {
    rate = std::max(rate, 1.0 / (rec.count + 1.0));
  }
  const double k2 = cfg.k2 / 16.0;
  const double threshold = cfg.bg_thresh / kOne;

  bool learn[2];
  bool luma_bg[2];
  for (int p = 0; p < 2; ++p) {
    DoublePix& d = rec.pix[p];
    const double x = pix[p].luma;
    int slot = -1;
    for (int i = 0; i < 3; ++i) {
      double distance = x - d.mean[i];
      if (d.weight[i] > 0.0 && distance * distance <= k2 * d.var[i]) {
        slot = i;
        break;
      }
    }
    bool background = false;
    if (slot >= 0) {
      double ahead = 0.0;
      for (int i = 0; i < slot; ++i) ahead += d.weight[i];
      background = ahead < threshold;
    }
    learn[p] = !pix[p].pad && !pix[p].freeze;
    luma_bg[p] = background;

    DoubleResult& r = out.res[p];
    r.fg = !pix[p].pad && (!background || chroma_fg);
    r.luma_bg = background;
    r.matched = slot >= 0;
    r.match_rank = slot >= 0 ? slot : 0;
    r.mu_rank0 = d.mean[0];
    r.mu_match = slot >= 0 ? d.mean[slot] : d.mean[0];
    r.weight_match = slot >= 0 ? d.weight[slot] : 0.0;
    const double rank0_distance = x - d.mean[0];
    r.near_rank0 = !pix[p].pad && rank0_distance * rank0_distance <= 25.0 * d.var[0];
    r.cmu_cb = rec.cb;
    r.cmu_cr = rec.cr;

    const double a = learn[p] ? rate : 0.0;
    for (int i = 0; i < 3; ++i) {
      double target = (i == slot) ? 1.0 : 0.0;
      d.weight[i] += a * (target - d.weight[i]);
    }
    if (slot >= 0) {
      double rho = std::min(a / d.weight[slot], 1.0);
      double distance = x - d.mean[slot];
      d.mean[slot] += rho * distance;
      d.var[slot] += rho * (distance * distance - d.var[slot]);
    } else if (learn[p]) {
      d.weight[2] = k.winit;
      d.mean[2] = x;
      d.var[2] = k.vinit;
    }
    for (double& v : d.var) v = std::min(std::max(v, k.vfloor), k.vceil);
    double sum = d.weight[0] + d.weight[1] + d.weight[2];
    for (double& weight : d.weight) weight /= sum;

    int order[3] = {0, 1, 2};
    std::stable_sort(order, order + 3, [&](int a_slot, int b_slot) {
      double wa = d.weight[a_slot];
      double wb = d.weight[b_slot];
      if (wa == 0.0 || wb == 0.0) return wa > 0.0 && wb == 0.0;
      return wa * wa * d.var[b_slot] > wb * wb * d.var[a_slot];
    });
    DoublePix sorted;
    for (int r_index = 0; r_index < 3; ++r_index) {
      sorted.weight[r_index] = d.weight[order[r_index]];
      sorted.mean[r_index] = d.mean[order[r_index]];
      sorted.var[r_index] = d.var[order[r_index]];
    }
    d = sorted;
  }

  if (cfg.color && learn[0] && learn[1] && luma_bg[0] && luma_bg[1]) {
    rec.cb += rate * chroma_db;
    rec.cr += rate * chroma_dr;
  }
  if (learn[0] || learn[1]) rec.count = std::min<uint32_t>(rec.count + 1, 63);
  return out;
}

}  // namespace egb
