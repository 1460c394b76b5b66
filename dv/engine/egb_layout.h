#ifndef EGB_LAYOUT_H
#define EGB_LAYOUT_H

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <initializer_list>
#include <string>
#include <utility>
#include <vector>

namespace egb {

// packed struct layout, fields in declaration order, first field at the MSB
class Layout {
 public:
  Layout(std::initializer_list<std::pair<const char*, int>> fields) {
    for (const auto& field : fields) {
      names_.push_back(field.first);
      widths_.push_back(field.second);
      total_ += field.second;
    }
    int lsb = total_;
    for (int width : widths_) {
      lsb -= width;
      lsbs_.push_back(lsb);
    }
  }

  int width() const { return total_; }

  int index(const std::string& name) const {
    for (size_t i = 0; i < names_.size(); ++i) {
      if (names_[i] == name) return static_cast<int>(i);
    }
    std::fprintf(stderr, "layout: no field %s\n", name.c_str());
    std::exit(2);
  }

  int lsb(const std::string& name) const { return lsbs_[index(name)]; }
  int field_width(const std::string& name) const {
    return widths_[index(name)];
  }

 private:
  std::vector<std::string> names_;
  std::vector<int> widths_;
  std::vector<int> lsbs_;
  int total_ = 0;
};

// a packed value as 32-bit words, word 0 holds bits 31:0
class Packed {
 public:
  explicit Packed(int width = 0) : words_((width + 31) / 32, 0) {}

  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < width; ++i) {
      int bit = lsb + i;
      value |= static_cast<uint64_t>((words_[bit >> 5] >> (bit & 31)) & 1U)
               << i;
    }
    return value;
  }

  void set(int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; ++i) {
      int bit = lsb + i;
      uint32_t mask = 1U << (bit & 31);
      if ((value >> i) & 1ULL) {
        words_[bit >> 5] |= mask;
      } else {
        words_[bit >> 5] &= ~mask;
      }
    }
  }

  uint64_t get(const Layout& layout, const char* name) const {
    return get(layout.lsb(name), layout.field_width(name));
  }
  void set(const Layout& layout, const char* name, uint64_t value) {
    set(layout.lsb(name), layout.field_width(name), value);
  }

  std::vector<uint32_t>& words() { return words_; }
  const std::vector<uint32_t>& words() const { return words_; }

  uint64_t low64() const {
    uint64_t value = 0;
    if (!words_.empty()) value = words_[0];
    if (words_.size() > 1) value |= static_cast<uint64_t>(words_[1]) << 32;
    return value;
  }
  void from64(uint64_t value) {
    if (!words_.empty()) words_[0] = static_cast<uint32_t>(value);
    if (words_.size() > 1) words_[1] = static_cast<uint32_t>(value >> 32);
  }

 private:
  std::vector<uint32_t> words_;
};

// egb_pkg layouts
inline const Layout& pix_layout() {
  static const Layout layout{{"cut", 1},      {"sof", 1},    {"eol", 1},
                             {"eof", 1},      {"pad", 1},    {"init", 1},
                             {"freeze", 1},   {"zone_hit", 16},
                             {"parity", 1},   {"x", 12},     {"line", 12},
                             {"luma", 10},    {"chroma", 10}};
  return layout;
}

inline const Layout& fetch_layout() {
  static const Layout layout{{"err", 1}, {"rec", 256}};
  return layout;
}

inline const Layout& wb_layout() {
  static const Layout layout{{"cut", 1},    {"sof", 1},   {"eol", 1},
                             {"eof", 1},    {"parity", 1}, {"line", 12},
                             {"rec", 256}};
  return layout;
}

inline const Layout& result_layout() {
  static const Layout layout{
      {"cut", 1},        {"sof", 1},        {"eol", 1},
      {"eof", 1},        {"pad", 1},        {"parity", 1},
      {"zone_hit", 16},  {"x", 12},         {"line", 12},
      {"fg", 1},         {"matched", 1},    {"match_rank", 2},
      {"mu_match", 12},  {"mu_rank0", 12},  {"near_rank0", 1},
      {"cmu_cb", 12},    {"cmu_cr", 12},    {"confidence", 8},
      {"luma", 10},      {"chroma", 10}};
  return layout;
}

inline const Layout& sample_layout() {
  static const Layout layout{{"sof", 1},    {"eof", 1},    {"cut", 1},
                             {"stable", 1}, {"parity", 1}, {"line", 12},
                             {"luma", 10},  {"mu0", 10}};
  return layout;
}

inline const Layout& gain_layout() {
  static const Layout layout{
      {"gain", 16}, {"init_line", 12}, {"fresh_line", 12}};
  return layout;
}

inline const Layout& cfg_layout() {
  static const Layout layout{
      {"width", 12},          {"height", 12},
      {"color", 1},           {"bypass", 1},
      {"alpha", 16},          {"fast_count", 6},
      {"k2", 8},              {"bg_thresh", 16},
      {"init_weight", 16},    {"init_var", 15},
      {"var_min", 15},        {"var_max", 15},
      {"chroma_thresh", 21},  {"shadow_en", 1},
      {"shadow_lo", 8},       {"shadow_hi", 8},
      {"shadow_chroma", 8},   {"morph_5x5", 1},
      {"denoise_strength", 4}, {"track_en", 1},
      {"track_dead", 16},     {"track_clamp_lo", 16},
      {"track_clamp_hi", 16}, {"track_majority", 8},
      {"zone", 16 * 50},      {"zone_reset", 16},
      {"model_reset", 1},     {"model_base", 40},
      {"mask_base0", 40},     {"mask_base1", 40},
      {"mask_stride", 16},    {"tile_base0", 40},
      {"tile_base1", 40}};
  return layout;
}

inline const Layout& snap_layout() {
  static const Layout layout{{"cfg", cfg_layout().width()},
                             {"seq", 8},
                             {"invalidate", 1},
                             {"geom_change", 1}};
  return layout;
}

}  // namespace egb

#endif
