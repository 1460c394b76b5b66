#include "egb_model.h"

namespace egb {

uint64_t get_bits(const uint64_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= ((words[bit >> 6] >> (bit & 63)) & 1ULL) << i;
  }
  return value;
}

void set_bits(uint64_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint64_t mask = 1ULL << (bit & 63);
    if ((value >> i) & 1ULL) {
      words[bit >> 6] |= mask;
    } else {
      words[bit >> 6] &= ~mask;
    }
  }
}

namespace {

// egb_pix_model_t, last field in the low bits
struct Field {
  uint32_t PixModel::*member;
  int width;
};

const Field kPixFields[] = {
    {&PixModel::w0, kWeightW}, {&PixModel::w1, kWeightW},
    {&PixModel::mu0, kMu0W},   {&PixModel::var0, kVar0W},
    {&PixModel::mu1, kMu12W},  {&PixModel::var1, kVar12W},
    {&PixModel::mu2, kMu12W},  {&PixModel::var2, kVar12W},
};

}  // namespace

Bits256 pack(const Record& rec) {
  Bits256 bits{};
  int lsb = 0;
  for (const PixModel& pix : rec.pix) {
    for (const Field& field : kPixFields) {
      set_bits(bits.data(), lsb, field.width, pix.*(field.member));
      lsb += field.width;
    }
  }
  set_bits(bits.data(), lsb, kCmuW, rec.cb);
  lsb += kCmuW;
  set_bits(bits.data(), lsb, kCmuW, rec.cr);
  lsb += kCmuW;
  set_bits(bits.data(), lsb, kCountW, rec.count);
  lsb += kCountW;
  set_bits(bits.data(), lsb, 4, rec.reserved);
  return bits;
}

Record unpack(const Bits256& bits) {
  Record rec;
  int lsb = 0;
  for (PixModel& pix : rec.pix) {
    for (const Field& field : kPixFields) {
      pix.*(field.member) =
          static_cast<uint32_t>(get_bits(bits.data(), lsb, field.width));
      lsb += field.width;
    }
  }
  rec.cb = static_cast<uint32_t>(get_bits(bits.data(), lsb, kCmuW));
  lsb += kCmuW;
  rec.cr = static_cast<uint32_t>(get_bits(bits.data(), lsb, kCmuW));
  lsb += kCmuW;
  rec.count = static_cast<uint32_t>(get_bits(bits.data(), lsb, kCountW));
  lsb += kCountW;
  rec.reserved = static_cast<uint32_t>(get_bits(bits.data(), lsb, 4));
  return rec;
}

Config default_config() {
  Config cfg;
  cfg.width = 3840;
  cfg.height = 2160;
  cfg.color = true;
  cfg.alpha = 0x0800;
  cfg.fast_count = 0x10;
  cfg.k2 = 0x64;
  cfg.bg_thresh = 0xB333;
  cfg.init_weight = 0x0CCD;
  cfg.init_var = 0x1C20;
  cfg.var_min = 0x0080;
  cfg.var_max = 0x7D00;
  cfg.chroma_thresh = 0x190;
  cfg.track_en = true;
  cfg.track_dead = 0x0148;
  cfg.track_clamp_lo = 0x2000;
  cfg.track_clamp_hi = 0x8000;
  cfg.track_majority = 0x80;
  cfg.seq = 0;
  return cfg;
}

bool operator==(const PixModel& a, const PixModel& b) {
  return a.w0 == b.w0 && a.w1 == b.w1 && a.mu0 == b.mu0 && a.var0 == b.var0 &&
         a.mu1 == b.mu1 && a.var1 == b.var1 && a.mu2 == b.mu2 &&
         a.var2 == b.var2;
}

bool operator==(const Record& a, const Record& b) {
  return a.pix[0] == b.pix[0] && a.pix[1] == b.pix[1] && a.cb == b.cb &&
         a.cr == b.cr && a.count == b.count && a.reserved == b.reserved;
}

bool operator==(const Result& a, const Result& b) {
  return a.cut == b.cut && a.sof == b.sof && a.eol == b.eol &&
         a.eof == b.eof && a.pad == b.pad && a.parity == b.parity &&
         a.zone_hit == b.zone_hit && a.x == b.x && a.line == b.line &&
         a.fg == b.fg && a.matched == b.matched &&
         a.match_rank == b.match_rank && a.mu_match == b.mu_match &&
         a.mu_rank0 == b.mu_rank0 && a.near_rank0 == b.near_rank0 &&
         a.cmu_cb == b.cmu_cb &&
         a.cmu_cr == b.cmu_cr && a.confidence == b.confidence &&
         a.luma == b.luma && a.chroma == b.chroma;
}

bool operator==(const TrackSample& a, const TrackSample& b) {
  return a.sof == b.sof && a.eof == b.eof && a.cut == b.cut &&
         a.stable == b.stable && a.parity == b.parity && a.line == b.line && a.luma == b.luma &&
         a.mu0 == b.mu0;
}

bool operator==(const WbRec& a, const WbRec& b) {
  return a.cut == b.cut && a.sof == b.sof && a.eol == b.eol &&
         a.eof == b.eof && a.parity == b.parity && a.line == b.line &&
         a.rec == b.rec;
}

bool operator==(const Gain& a, const Gain& b) {
  return a.gain == b.gain && a.init_line == b.init_line &&
         a.fresh_line == b.fresh_line;
}

bool init_for_line(const Gain& gain, uint32_t line) {
  return line >= gain.init_line;
}

uint32_t gain_for_line(const Gain& gain, uint32_t line) {
  if (line >= gain.fresh_line && line < gain.init_line) return kGainOne;
  return gain.gain;
}

}  // namespace egb
