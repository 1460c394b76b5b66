#ifndef EGB_DOUBLE_MODEL_H
#define EGB_DOUBLE_MODEL_H

#include <cstdint>

#include "egb_model.h"

namespace egb {

// the processing of the fixed-point model in real arithmetic, without
// rounding; weights are fractions of one, means in LSB, variances in LSB^2
struct DoublePix {
  double weight[3] = {0.0, 0.0, 0.0};
  double mean[3] = {0.0, 0.0, 0.0};
  double var[3] = {0.0, 0.0, 0.0};
};

struct DoubleRecord {
  DoublePix pix[2];
  double cb = 512.0;
  double cr = 512.0;
  uint32_t count = 0;
};

struct DoubleResult {
  bool fg = false;
  bool luma_bg = false;
  bool matched = false;
  int match_rank = 0;
  double mu_match = 0.0;
  double mu_rank0 = 0.0;
  double weight_match = 0.0;  // weight of the matched slot before the update
  bool near_rank0 = false;    // within five standard deviations of slot 0
  double cmu_cb = 512.0;      // chroma means before the update
  double cmu_cr = 512.0;
};

struct DoublePairOut {
  DoubleResult res[2];
  bool read_error = false;
};

// rec is updated in place; gain is the real gain
DoublePairOut double_process_pair(const Config& cfg, const PixelIn pix[2],
                                  DoubleRecord& rec, bool fetched_err,
                                  double gain);

DoubleRecord to_double(const Record& rec);

}  // namespace egb

#endif
