#ifndef EGB_MASK_CLASS_H
#define EGB_MASK_CLASS_H

#include <cstdint>

namespace egb {

// egb_mask_pix_t class codes
constexpr uint32_t kClassBg = 0;
constexpr uint32_t kClassFg = 1;
constexpr uint32_t kClassShadow = 2;

}  // namespace egb

#endif
