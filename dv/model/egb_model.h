#ifndef EGB_MODEL_H
#define EGB_MODEL_H

#include <array>
#include <cstdint>

namespace egb {

// field widths of egb_pkg
constexpr int kPixW = 10;
constexpr int kCoordW = 12;
constexpr int kZones = 16;
constexpr int kWeightW = 16;
constexpr uint32_t kWeightOne = 0xFFFF;
constexpr int kGainFrac = 14;
constexpr uint32_t kGainOne = 0x4000;
constexpr int kCountW = 6;
constexpr uint32_t kCountMax = 63;
constexpr int kMu0W = 18;
constexpr int kMu0Frac = 8;
constexpr int kVar0W = 15;
constexpr int kVar0Frac = 5;
constexpr int kMu12W = 12;
constexpr int kMu12Frac = 2;
constexpr int kVar12W = 10;
constexpr int kVar12Frac = 0;
constexpr int kCmuW = 14;
constexpr int kCmuFrac = 4;
constexpr int kPixModelW = 109;
constexpr uint32_t kVoidLuma = 64;
constexpr uint32_t kVoidChroma = 512;
constexpr int kRecW = 256;

// 256 bits, word 0 holds bits 63:0
using Bits256 = std::array<uint64_t, 4>;

// egb_pix_model_t
struct PixModel {
  uint32_t w0 = 0;
  uint32_t w1 = 0;
  uint32_t mu0 = 0;   // Q10.8
  uint32_t var0 = 0;  // Q10.5
  uint32_t mu1 = 0;   // Q10.2
  uint32_t var1 = 0;  // Q10.0
  uint32_t mu2 = 0;   // Q10.2
  uint32_t var2 = 0;  // Q10.0
};

// egb_record_t, pix[0] in the low bits
struct Record {
  PixModel pix[2];
  uint32_t cb = 0;  // Q10.4
  uint32_t cr = 0;  // Q10.4
  uint32_t count = 0;
  uint32_t reserved = 0;
};

Bits256 pack(const Record& rec);
Record unpack(const Bits256& bits);
bool operator==(const PixModel& a, const PixModel& b);
bool operator==(const Record& a, const Record& b);

// generic bit access on little-endian word arrays
uint64_t get_bits(const uint64_t* words, int lsb, int width);
void set_bits(uint64_t* words, int lsb, int width, uint64_t value);

// fields of egb_cfg_t used by processing and tracking, plus the frame seq
struct Config {
  uint32_t width = 0;
  uint32_t height = 0;
  bool color = false;
  uint32_t alpha = 0;          // Q0.16
  uint32_t fast_count = 0;     // N of the fast-learning schedule
  uint32_t k2 = 100;           // Q4.4
  uint32_t bg_thresh = 0;      // T, Q0.16
  uint32_t init_weight = 0;    // Q0.16
  uint32_t init_var = 0;       // 15 bits
  uint32_t var_min = 0;        // 15 bits
  uint32_t var_max = 0;        // 15 bits
  uint32_t chroma_thresh = 0;  // 21 bits
  bool track_en = false;
  uint32_t track_dead = 0;
  uint32_t track_clamp_lo = 0;
  uint32_t track_clamp_hi = 0;
  uint32_t track_majority = 0;
  uint32_t seq = 0;
};

// register reset values of the fields above
Config default_config();

// one beat of egb_pix_t that carries a pixel
struct PixelIn {
  uint32_t luma = 0;
  uint32_t chroma = 0;  // Cb on even x, Cr on odd x
  bool pad = false;
  bool init = false;
  bool freeze = false;
  uint32_t x = 0;
  uint32_t line = 0;
  // carried through to the result
  bool sof = false;
  bool eol = false;
  bool eof = false;
  bool parity = false;
  uint32_t zone_hit = 0;
};

// egb_result_t
struct Result {
  bool cut = false;
  bool sof = false;
  bool eol = false;
  bool eof = false;
  bool pad = false;
  bool parity = false;
  uint32_t zone_hit = 0;
  uint32_t x = 0;
  uint32_t line = 0;
  bool fg = false;
  bool matched = false;
  uint32_t match_rank = 0;
  uint32_t mu_match = 0;
  uint32_t mu_rank0 = 0;
  bool near_rank0 = false;
  uint32_t cmu_cb = 0;
  uint32_t cmu_cr = 0;
  uint32_t confidence = 0;
  uint32_t luma = 0;
  uint32_t chroma = 0;
};
bool operator==(const Result& a, const Result& b);

// egb_track_sample_t
struct TrackSample {
  bool sof = false;
  bool eof = false;
  bool cut = false;
  bool stable = false;
  bool parity = false;
  uint32_t line = 0;
  uint32_t luma = 0;
  uint32_t mu0 = 0;
};
bool operator==(const TrackSample& a, const TrackSample& b);

// egb_gain_t
constexpr uint32_t kNoInitLine = 4095;
struct Gain {
  uint32_t gain = kGainOne;
  uint32_t init_line = kNoInitLine;
  uint32_t fresh_line = kNoInitLine;
};
bool operator==(const Gain& a, const Gain& b);

// the next frame initializes every pair on this line or below it
bool init_for_line(const Gain& gain, uint32_t line);

// the gain that rescales a pair of the line; the lines from fresh_line up
// to init_line were initialized by the previous frame and take GAIN_ONE
uint32_t gain_for_line(const Gain& gain, uint32_t line);

// egb_wb_rec_t
struct WbRec {
  bool cut = false;
  bool sof = false;
  bool eol = false;
  bool eof = false;
  bool parity = false;
  uint32_t line = 0;
  Record rec;
};
bool operator==(const WbRec& a, const WbRec& b);

// one pair through the engine
struct PairOut {
  Record rec;            // record written back
  Result res[2];         // per-pixel results, even pixel first
  TrackSample trk[2];    // tracker samples, even pixel first
  bool read_error = false;  // the pair counted a read error
  bool half = false;     // cut after the even pixel, res[1] and trk[1] unused
  WbRec wb;              // writeback beat of the pair
};

// pix[1] is the odd pixel; a pair cut after its even pixel passes pix[1]
// with pad set. gain is the Q2.14 gain that applies to the pair.
PairOut process_pair(const Config& cfg, const PixelIn pix[2],
                     const Record& fetched, bool fetched_err, uint32_t gain);

// a pair cut after its even pixel, the odd pixel is void padding
PairOut process_half_pair(const Config& cfg, const PixelIn& even,
                          const Record& fetched, bool fetched_err,
                          uint32_t gain);

// the same with the tracker's gains of the frame, whose init_line also
// initializes the pair and whose fresh_line selects the gain
PairOut process_pair(const Config& cfg, const PixelIn pix[2],
                     const Record& fetched, bool fetched_err,
                     const Gain& gain);
PairOut process_half_pair(const Config& cfg, const PixelIn& even,
                          const Record& fetched, bool fetched_err,
                          const Gain& gain);

// the cut marker's own result, sample and writeback beat; the marker's
// parity, line, sof, eol and eof are taken from the PixelIn
Result cut_result(const Config& cfg, const PixelIn& marker);
TrackSample cut_sample(const PixelIn& marker);
WbRec cut_wb(const PixelIn& marker);
Result cut_result(const Config& cfg, bool parity, uint32_t line);
TrackSample cut_sample(bool parity, uint32_t line);

// the order rule of a written record, slot 0 read at the precision of
// slots 1 and 2
bool record_in_order(const Config& cfg, const PixModel& pix);

// fixed-point tables of the engine
uint32_t fast_rate(uint32_t count);        // F[n]
uint32_t reciprocal(uint32_t index);       // R[j]
int64_t rne(int64_t value, int shift);

// illumination tracker, one frame at a time
class TrackerModel {
 public:
  TrackerModel();
  // state after rst_n
  void reset();
  // snapshot of the frame whose samples follow
  void begin_frame(const Config& cfg);
  // one sample; a sample with eof or cut ends the frame
  void feed(const TrackSample& sample);
  // gains for the next frame, valid once the frame has ended
  Gain gain() const;
  bool frame_open() const;
  // log of a value in 1..1022, in 1/1024 octave
  static uint32_t log2_fixed(uint32_t value);

 private:
  struct State;
  State* state_;

 public:
  ~TrackerModel();
  TrackerModel(const TrackerModel&);
  TrackerModel& operator=(const TrackerModel&);
};

}  // namespace egb

#endif
