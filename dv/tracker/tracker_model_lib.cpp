#include <cstdint>
#include <vector>

#include "egb_model.h"

// C entry points to the fixed-point tracker model for the stimulus scripts

namespace {

egb::Config tracker_config(int enable, uint32_t majority, uint32_t dead,
                           uint32_t clamp_low, uint32_t clamp_high) {
  egb::Config cfg;
  cfg.track_en = enable != 0;
  cfg.track_majority = majority;
  cfg.track_dead = dead;
  cfg.track_clamp_lo = clamp_low;
  cfg.track_clamp_hi = clamp_high;
  return cfg;
}

egb::TrackSample stable_sample(uint32_t luma, uint32_t mean) {
  egb::TrackSample sample;
  sample.stable = true;
  sample.luma = luma;
  sample.mu0 = mean;
  return sample;
}

}  // namespace

extern "C" {

void* egb_trk_new() { return new egb::TrackerModel(); }

void egb_trk_delete(void* model) {
  delete static_cast<egb::TrackerModel*>(model);
}

void egb_trk_reset(void* model) {
  static_cast<egb::TrackerModel*>(model)->reset();
}

void egb_trk_begin(void* model, int enable, uint32_t majority, uint32_t dead,
                   uint32_t clamp_low, uint32_t clamp_high) {
  static_cast<egb::TrackerModel*>(model)->begin_frame(
      tracker_config(enable, majority, dead, clamp_low, clamp_high));
}

void egb_trk_feed(void* model, int sof, int eof, int cut, int stable,
                  int parity, uint32_t line, uint32_t luma, uint32_t mean) {
  egb::TrackSample sample;
  sample.sof = sof != 0;
  sample.eof = eof != 0;
  sample.cut = cut != 0;
  sample.stable = stable != 0;
  sample.parity = parity != 0;
  sample.line = line;
  sample.luma = luma;
  sample.mu0 = mean;
  static_cast<egb::TrackerModel*>(model)->feed(sample);
}

void egb_trk_gain(const void* model, uint32_t* gains) {
  egb::Gain gain = static_cast<const egb::TrackerModel*>(model)->gain();
  gains[0] = gain.gain;
  gains[1] = gain.init_line;
  gains[2] = gain.fresh_line;
}

uint32_t egb_trk_log(uint32_t value) {
  return egb::TrackerModel::log2_fixed(value);
}

// Counts the stray stable samples, one of every 10-bit luma and mu0 counted
// ahead of a frame of stable samples, after which the frame's gain equals
// the gain without the stray, which is returned in unchanged_gain. A stray
// value of 0 is logged as 0, as the tracker's leading-one search gives it.
uint64_t egb_trk_stray_escapes(int enable, uint32_t majority, uint32_t dead,
                               uint32_t clamp_low, uint32_t clamp_high,
                               int count, const uint32_t* luma,
                               const uint32_t* mean,
                               uint32_t* unchanged_gain) {
  const egb::Config cfg =
      tracker_config(enable, majority, dead, clamp_low, clamp_high);
  egb::TrackSample last;
  last.eof = true;

  egb::TrackerModel clean;
  clean.begin_frame(cfg);
  for (int i = 0; i < count; ++i) clean.feed(stable_sample(luma[i], mean[i]));
  clean.feed(last);
  const uint32_t unchanged = clean.gain().gain;
  *unchanged_gain = unchanged;

  egb::TrackerModel start;
  start.begin_frame(cfg);
  egb::TrackerModel model;
  uint64_t escapes = 0;
  for (uint32_t stray_luma = 0; stray_luma < 1024; ++stray_luma) {
    for (uint32_t stray_mean = 0; stray_mean < 1024; ++stray_mean) {
      model = start;
      model.feed(stable_sample(stray_luma, stray_mean));
      for (int i = 0; i < count; ++i) {
        model.feed(stable_sample(luma[i], mean[i]));
      }
      model.feed(last);
      if (model.gain().gain == unchanged) ++escapes;
    }
  }
  return escapes;
}

}  // extern "C"
