#ifndef EGB_REG_MODEL_H
#define EGB_REG_MODEL_H

#include <algorithm>
#include <cstdint>
#include <map>

#include "egb_hdr_model.h"
#include "egb_model.h"

namespace egb {

// register offsets
enum RegOffset : uint32_t {
  kRegId = 0x000,
  kRegVersion = 0x004,
  kRegCtrl = 0x008,
  kRegFrameCount = 0x00C,
  kRegIrqStatus = 0x010,
  kRegIrqEnable = 0x014,
  kRegGain = 0x018,
  kRegDoneCount = 0x01C,
  kRegHdrFrameCount = 0x020,
  kRegFrameSize = 0x040,
  kRegMode = 0x044,
  kRegLearn = 0x048,
  kRegMatch = 0x04C,
  kRegInitWeight = 0x050,
  kRegInitVar = 0x054,
  kRegVarLimit = 0x058,
  kRegChromaThresh = 0x05C,
  kRegShadow = 0x060,
  kRegTrackDead = 0x064,
  kRegTrackClamp = 0x068,
  kRegTrackMajority = 0x06C,
  kRegModelBaseLo = 0x080,
  kRegModelBaseHi = 0x084,
  kRegMaskBase0Lo = 0x088,
  kRegMaskBase0Hi = 0x08C,
  kRegMaskBase1Lo = 0x090,
  kRegMaskBase1Hi = 0x094,
  kRegMaskStride = 0x098,
  kRegTileBase0Lo = 0x0A0,
  kRegTileBase0Hi = 0x0A4,
  kRegTileBase1Lo = 0x0A8,
  kRegTileBase1Hi = 0x0AC,
  kRegCounters = 0x0C0,
  kRegZones = 0x100,
  kRegZoneCount = 0x200,
  kRegZoneFrame = 0x240,
  kRegHdrCtrl = 0x300,
  kRegHdrRatio = 0x304,
  kRegHdrBlend = 0x308,
  kRegHdrGhost = 0x30C,
  kRegHdrCurve = 0x400
};

constexpr uint32_t kVersionValue = 0x00010001;

// event bits, as egb_events_t
enum EventBit : int {
  kEvFrameStart = 0,
  kEvFrameDone = 1,
  kEvOverflow = 2,
  kEvShortLine = 3,
  kEvLongLine = 4,
  kEvExtraLine = 5,
  kEvCutFrame = 6,
  kEvReadError = 7,
  kEvWriteError = 8,
  kEvMaskError = 9,
  kEvents = 10,
  kEvHdrStart = 10,
  kEvHdrMiss = 11,
  kEvHdrLongError = 12,
  kEvHdrUnmerged = 13,
  kEvHdrShortDrop = 14,
  kEvHdrOffDrop = 15,
  kEventBits = 16
};

inline uint32_t reg_zone_x(int zone) { return kRegZones + 0x10 * zone; }
inline uint32_t reg_zone_y(int zone) { return kRegZones + 0x10 * zone + 4; }
inline uint32_t reg_zone_ctrl(int zone) { return kRegZones + 0x10 * zone + 8; }
// the merge's counters follow the others, HDR_START has none
inline uint32_t reg_counter(int event) {
  if (event >= kEvHdrMiss) return kRegCounters + 0x20 + 4 * (event - kEvHdrMiss);
  return kRegCounters + 4 * (event - kEvOverflow);
}
inline uint32_t reg_hdr_curve(int knot) { return kRegHdrCurve + 4 * knot; }

struct Zone {
  bool enable = false;
  bool freeze = false;
  uint32_t x0 = 0;
  uint32_t y0 = 0;
  uint32_t x1 = 0;
  uint32_t y1 = 0;
};

// the whole active configuration of a frame
struct FrameConfig {
  Config engine;
  bool bypass = false;
  bool model_reset = false;
  uint64_t model_base = 0;
  Zone zone[kZones];
  uint32_t zone_reset = 0;
  // mask chain, banks by frame parity
  bool shadow_en = false;
  uint32_t shadow_lo = 0;
  uint32_t shadow_hi = 0;
  uint32_t shadow_chroma = 0;
  bool morph_5x5 = false;
  uint32_t denoise_strength = 0;
  uint64_t mask_base[2] = {};
  uint64_t tile_base[2] = {};
  uint32_t mask_stride = 0;
};

// shadowed registers as software sees them, and the commit
class RegModel {
 public:
  struct Field {
    uint32_t rw = 0;     // writable bits
    uint32_t ws = 0;     // self-clearing command bits
    uint32_t reset = 0;
    bool shadowed = false;
  };

  RegModel() { reset(); }

  void reset() {
    fields_.clear();
    auto add = [this](uint32_t addr, uint32_t rw, uint32_t reset_value,
                      uint32_t ws = 0) {
      Field field;
      field.rw = rw;
      field.ws = ws;
      field.reset = reset_value;
      field.shadowed = true;
      fields_[addr] = field;
    };
    add(kRegCtrl, 0x3, 0x0, 0x4);
    add(kRegFrameSize, 0x0FFF0FFF, 0x08700F00);
    add(kRegMode, 0x00000F0F, 0x0000080B);
    add(kRegLearn, 0x003FFFFF, 0x00100800);
    add(kRegMatch, 0xFFFF00FF, 0xB3330064);
    add(kRegInitWeight, 0xFFFF, 0x0CCD);
    add(kRegInitVar, 0x7FFF, 0x1C20);
    add(kRegVarLimit, 0x7FFF7FFF, 0x7D000080);
    add(kRegChromaThresh, 0x1FFFFF, 0x190);
    add(kRegShadow, 0xFFFFFF, 0x10F380);
    add(kRegTrackDead, 0xFFFF, 0x0148);
    add(kRegTrackClamp, 0xFFFFFFFF, 0x80002000);
    add(kRegTrackMajority, 0xFF, 0x80);
    add(kRegModelBaseLo, 0xFFFFFFC0, 0);
    add(kRegModelBaseHi, 0xFF, 0);
    add(kRegMaskBase0Lo, 0xFFFFFFF0, 0);
    add(kRegMaskBase0Hi, 0xFF, 0);
    add(kRegMaskBase1Lo, 0xFFFFFFF0, 0);
    add(kRegMaskBase1Hi, 0xFF, 0);
    add(kRegMaskStride, 0xFFF0, 0x3C0);
    add(kRegTileBase0Lo, 0xFFFFFFF0, 0);
    add(kRegTileBase0Hi, 0xFF, 0);
    add(kRegTileBase1Lo, 0xFFFFFFF0, 0);
    add(kRegTileBase1Hi, 0xFF, 0);
    for (int zone = 0; zone < kZones; zone++) {
      add(reg_zone_x(zone), 0x0FFF0FFF, 0x0EFF0000);
      add(reg_zone_y(zone), 0x0FFF0FFF, 0x086F0000);
      add(reg_zone_ctrl(zone), 0x3, 0x0, 0x4);
    }
    add(kRegHdrCtrl, 0x1, 0x0);
    add(kRegHdrRatio, 0x1FFF, 0x1000);
    add(kRegHdrBlend, 0xFFFF03FF, 0x00400300);
    add(kRegHdrGhost, 0x3FFF, 0x0100);
    uint32_t curve[kHdrKnots];
    hdr_reset_curve(curve);
    for (int knot = 0; knot < kHdrKnots; knot++) add(reg_hdr_curve(knot), 0xFFFFFF, curve[knot]);
    fields_[kRegCtrl].shadowed = false;
    shadow_.clear();
    for (auto& item : fields_) shadow_[item.first] = item.second.reset;
    active_ = shadow_;
    irq_enable_ = 0;
  }

  bool mapped(uint32_t addr) const {
    addr &= 0xFFC;
    if (fields_.count(addr)) return true;
    if (addr == kRegId || addr == kRegVersion || addr == kRegFrameCount ||
        addr == kRegIrqStatus || addr == kRegIrqEnable || addr == kRegGain ||
        addr == kRegDoneCount || addr == kRegHdrFrameCount)
      return true;
    if (addr >= kRegCounters && addr <= reg_counter(kEvHdrOffDrop)) return true;
    if (addr >= kRegZoneCount && addr <= kRegZoneFrame) return true;
    return false;
  }

  // shadow side of a write; returns false for an unmapped address
  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    addr &= 0xFFC;
    uint32_t byte_mask = 0;
    for (int byte = 0; byte < 4; byte++) {
      if ((strb >> byte) & 1) byte_mask |= 0xFFu << (8 * byte);
    }
    if (addr == kRegIrqEnable) {
      irq_enable_ = ((irq_enable_ & ~byte_mask) | (data & byte_mask)) & 0xFFFF;
      return true;
    }
    auto found = fields_.find(addr);
    if (found == fields_.end()) return mapped(addr);
    const Field& field = found->second;
    uint32_t& value = shadow_[addr];
    uint32_t next = (value & ~(byte_mask & field.rw)) |
                    (data & byte_mask & field.rw);
    next |= data & byte_mask & field.ws;
    if (addr == kRegFrameSize) {
      uint32_t width = next & 0xFFF;
      uint32_t height = (next >> 16) & 0xFFF;
      width = width < 64 ? 64 : (width > 3840 ? 3840 : width);
      width &= ~1u;
      height = height < 32 ? 32 : (height > 2160 ? 2160 : height);
      next = width | (height << 16);
    }
    value = next;
    if (addr == kRegCtrl) active_[kRegCtrl] = (active_[kRegCtrl] & ~0x3u) | (value & 0x3);
    return true;
  }

  // expected read value of a configuration register
  bool readable(uint32_t addr) const { return fields_.count(addr & 0xFFC) != 0; }
  uint32_t read(uint32_t addr) const {
    addr &= 0xFFC;
    if (addr == kRegIrqEnable) return irq_enable_;
    auto found = shadow_.find(addr);
    return found == shadow_.end() ? 0 : found->second;
  }

  bool hold() const { return shadow_.at(kRegCtrl) & 1; }

  // the commit at a start of frame; returns whether it was held
  bool commit() {
    if (hold()) {
      committed_ = active_;
      committed_[kRegCtrl] &= ~0x4u;
      for (int zone = 0; zone < kZones; zone++)
        committed_[reg_zone_ctrl(zone)] &= ~0x4u;
      active_ = committed_;
      return true;
    }
    active_ = shadow_;
    apply_limits(active_);
    shadow_[kRegCtrl] &= ~0x4u;
    for (int zone = 0; zone < kZones; zone++)
      shadow_[reg_zone_ctrl(zone)] &= ~0x4u;
    committed_ = active_;
    // the command bits act on one frame only
    active_[kRegCtrl] &= ~0x4u;
    for (int zone = 0; zone < kZones; zone++)
      active_[reg_zone_ctrl(zone)] &= ~0x4u;
    return false;
  }

  // The merge settings that a long start of frame would commit now, with
  // RATIO limited. The merge keeps its own active copy; the copies of these
  // registers that the frame controller's commit makes are never used.
  HdrConfig hdr_shadow() const {
    HdrConfig cfg;
    cfg.enable = shadow_.at(kRegHdrCtrl) & 1;
    uint32_t ratio = shadow_.at(kRegHdrRatio) & 0x1FFF;
    cfg.settings.ratio = std::min(std::max(ratio, kHdrRatioMin), kHdrRatioMax);
    uint32_t blend = shadow_.at(kRegHdrBlend);
    cfg.settings.knee = blend & 0x3FF;
    cfg.settings.slope = blend >> 16;
    cfg.settings.ghost = shadow_.at(kRegHdrGhost) & 0x3FFF;
    for (int knot = 0; knot < kHdrKnots; knot++) {
      cfg.settings.curve[knot] = shadow_.at(reg_hdr_curve(knot)) & 0xFFFFFF;
    }
    return cfg;
  }

  // configuration taken by the last commit
  FrameConfig committed() const { return decode(committed_); }
  FrameConfig shadow_config() const { return decode(shadow_); }

  static FrameConfig decode(const std::map<uint32_t, uint32_t>& regs) {
    FrameConfig cfg;
    Config& eng = cfg.engine;
    uint32_t size = regs.at(kRegFrameSize);
    eng.width = size & 0xFFF;
    eng.height = (size >> 16) & 0xFFF;
    uint32_t mode = regs.at(kRegMode);
    eng.color = mode & 1;
    eng.track_en = (mode >> 3) & 1;
    uint32_t learn = regs.at(kRegLearn);
    eng.alpha = learn & 0xFFFF;
    eng.fast_count = (learn >> 16) & 0x3F;
    uint32_t match = regs.at(kRegMatch);
    eng.k2 = match & 0xFF;
    eng.bg_thresh = match >> 16;
    eng.init_weight = regs.at(kRegInitWeight) & 0xFFFF;
    eng.init_var = regs.at(kRegInitVar) & 0x7FFF;
    uint32_t limit = regs.at(kRegVarLimit);
    eng.var_min = limit & 0x7FFF;
    eng.var_max = (limit >> 16) & 0x7FFF;
    eng.chroma_thresh = regs.at(kRegChromaThresh) & 0x1FFFFF;
    eng.track_dead = regs.at(kRegTrackDead) & 0xFFFF;
    uint32_t clamp = regs.at(kRegTrackClamp);
    eng.track_clamp_lo = clamp & 0xFFFF;
    eng.track_clamp_hi = clamp >> 16;
    eng.track_majority = regs.at(kRegTrackMajority) & 0xFF;
    uint32_t ctrl = regs.at(kRegCtrl);
    cfg.bypass = (ctrl >> 1) & 1;
    cfg.model_reset = (ctrl >> 2) & 1;
    cfg.model_base = (static_cast<uint64_t>(regs.at(kRegModelBaseHi) & 0xFF)
                      << 32) |
                     (regs.at(kRegModelBaseLo) & 0xFFFFFFC0u);
    cfg.morph_5x5 = (mode >> 2) & 1;
    cfg.shadow_en = (mode >> 1) & 1;
    cfg.denoise_strength = (mode >> 8) & 0xF;
    uint32_t shadow = regs.at(kRegShadow);
    cfg.shadow_lo = shadow & 0xFF;
    cfg.shadow_hi = (shadow >> 8) & 0xFF;
    cfg.shadow_chroma = (shadow >> 16) & 0xFF;
    auto address = [&regs](uint32_t low, uint32_t high) {
      return (static_cast<uint64_t>(regs.at(high) & 0xFF) << 32) | (regs.at(low) & 0xFFFFFFF0u);
    };
    cfg.mask_base[0] = address(kRegMaskBase0Lo, kRegMaskBase0Hi);
    cfg.mask_base[1] = address(kRegMaskBase1Lo, kRegMaskBase1Hi);
    cfg.tile_base[0] = address(kRegTileBase0Lo, kRegTileBase0Hi);
    cfg.tile_base[1] = address(kRegTileBase1Lo, kRegTileBase1Hi);
    cfg.mask_stride = regs.at(kRegMaskStride) & 0xFFF0;
    for (int zone = 0; zone < kZones; zone++) {
      uint32_t x = regs.at(reg_zone_x(zone));
      uint32_t y = regs.at(reg_zone_y(zone));
      uint32_t zone_ctrl = regs.at(reg_zone_ctrl(zone));
      cfg.zone[zone].x0 = x & 0xFFF;
      cfg.zone[zone].x1 = (x >> 16) & 0xFFF;
      cfg.zone[zone].y0 = y & 0xFFF;
      cfg.zone[zone].y1 = (y >> 16) & 0xFFF;
      cfg.zone[zone].enable = zone_ctrl & 1;
      cfg.zone[zone].freeze = (zone_ctrl >> 1) & 1;
      if ((zone_ctrl >> 2) & 1) cfg.zone_reset |= 1u << zone;
    }
    return cfg;
  }

  // field limits of the commit, in the order of the specification's table;
  // reads keep the value as written
  static void apply_limits(std::map<uint32_t, uint32_t>& regs) {
    auto set_field = [&regs](uint32_t addr, int shift, uint32_t mask, uint32_t value) {
      regs[addr] = (regs[addr] & ~(mask << shift)) | ((value & mask) << shift);
    };
    auto field = [&regs](uint32_t addr, int shift, uint32_t mask) {
      return (regs.at(addr) >> shift) & mask;
    };
    if (field(kRegLearn, 0, 0xFFFF) == 0) set_field(kRegLearn, 0, 0xFFFF, 1);
    if (field(kRegMatch, 0, 0xFF) == 0) set_field(kRegMatch, 0, 0xFF, 1);
    if (field(kRegInitWeight, 0, 0xFFFF) == 0) set_field(kRegInitWeight, 0, 0xFFFF, 1);
    uint32_t var_min = std::max(field(kRegVarLimit, 0, 0x7FFF), 1u);
    uint32_t var_max = std::max(field(kRegVarLimit, 16, 0x7FFF), var_min);
    set_field(kRegVarLimit, 0, 0x7FFF, var_min);
    set_field(kRegVarLimit, 16, 0x7FFF, var_max);
    uint32_t init_var = field(kRegInitVar, 0, 0x7FFF);
    set_field(kRegInitVar, 0, 0x7FFF, std::min(std::max(init_var, var_min), var_max));
    set_field(kRegTrackClamp, 0, 0xFFFF, std::min(field(kRegTrackClamp, 0, 0xFFFF), kGainOne));
    set_field(kRegTrackClamp, 16, 0xFFFF, std::max(field(kRegTrackClamp, 16, 0xFFFF), kGainOne));
    if (field(kRegShadow, 0, 0xFF) > field(kRegShadow, 8, 0xFF)) set_field(kRegMode, 1, 1, 0);
    uint32_t stride = (field(kRegFrameSize, 0, 0xFFF) + 63) >> 6;
    set_field(kRegMaskStride, 4, 0xFFF, std::max(field(kRegMaskStride, 4, 0xFFF), stride));
    // zone columns cover whole pairs
    for (int zone = 0; zone < kZones; zone++) {
      set_field(reg_zone_x(zone), 0, 0xFFF, field(reg_zone_x(zone), 0, 0xFFF) & ~1u);
      set_field(reg_zone_x(zone), 16, 0xFFF, field(reg_zone_x(zone), 16, 0xFFF) | 1u);
    }
  }

  const std::map<uint32_t, Field>& fields() const { return fields_; }
  uint32_t irq_enable() const { return irq_enable_; }

 private:
  std::map<uint32_t, Field> fields_;
  std::map<uint32_t, uint32_t> shadow_;
  std::map<uint32_t, uint32_t> active_;
  std::map<uint32_t, uint32_t> committed_;
  uint32_t irq_enable_ = 0;
};

}  // namespace egb

#endif
