#ifndef EGB_REGS_H
#define EGB_REGS_H

/* identification */
#define EGB_ID                          0x000u
#define EGB_ID_VALUE                    0x45474253u
#define EGB_VERSION                     0x004u
#define EGB_VERSION_VALUE               0x00010001u
#define EGB_VERSION_MAJOR_SHIFT         16u
#define EGB_VERSION_MAJOR_MASK          0xFFFF0000u
#define EGB_VERSION_MINOR_SHIFT         0u
#define EGB_VERSION_MINOR_MASK          0x0000FFFFu

/* control and status */
#define EGB_CTRL                        0x008u
#define EGB_CTRL_HOLD_SHIFT             0u
#define EGB_CTRL_HOLD_MASK              0x00000001u
#define EGB_CTRL_BYPASS_SHIFT           1u
#define EGB_CTRL_BYPASS_MASK            0x00000002u
#define EGB_CTRL_MODEL_RESET_SHIFT      2u
#define EGB_CTRL_MODEL_RESET_MASK       0x00000004u
#define EGB_CTRL_RESET                  0x00000000u

#define EGB_FRAME_COUNT                 0x00Cu

#define EGB_IRQ_STATUS                  0x010u
#define EGB_IRQ_ENABLE                  0x014u
#define EGB_IRQ_MASK                    0x0000FFFFu
#define EGB_IRQ_FRAME_START             (1u << 0)
#define EGB_IRQ_FRAME_DONE              (1u << 1)
#define EGB_IRQ_OVERFLOW                (1u << 2)
#define EGB_IRQ_SHORT_LINE              (1u << 3)
#define EGB_IRQ_LONG_LINE               (1u << 4)
#define EGB_IRQ_EXTRA_LINE              (1u << 5)
#define EGB_IRQ_CUT_FRAME               (1u << 6)
#define EGB_IRQ_READ_ERROR              (1u << 7)
#define EGB_IRQ_WRITE_ERROR             (1u << 8)
#define EGB_IRQ_MASK_ERROR              (1u << 9)
#define EGB_IRQ_HDR_START               (1u << 10)
#define EGB_IRQ_HDR_MISS                (1u << 11)
#define EGB_IRQ_HDR_LONG_ERROR          (1u << 12)
#define EGB_IRQ_HDR_UNMERGED            (1u << 13)
#define EGB_IRQ_HDR_SHORT_DROP          (1u << 14)
#define EGB_IRQ_HDR_OFF_DROP            (1u << 15)

#define EGB_GAIN                        0x018u
#define EGB_GAIN_SHIFT                  0u
#define EGB_GAIN_MASK                   0x0000FFFFu
#define EGB_GAIN_RESET                  0x00004000u

#define EGB_DONE_COUNT                  0x01Cu
#define EGB_HDR_FRAME_COUNT             0x020u

/* frame and learning */
#define EGB_FRAME_SIZE                  0x040u
#define EGB_FRAME_SIZE_WIDTH_SHIFT      0u
#define EGB_FRAME_SIZE_WIDTH_MASK       0x00000FFFu
#define EGB_FRAME_SIZE_HEIGHT_SHIFT     16u
#define EGB_FRAME_SIZE_HEIGHT_MASK      0x0FFF0000u
#define EGB_FRAME_SIZE_RESET            0x08700F00u
#define EGB_WIDTH_MIN                   64u
#define EGB_WIDTH_MAX                   3840u
#define EGB_HEIGHT_MIN                  32u
#define EGB_HEIGHT_MAX                  2160u

#define EGB_MODE                        0x044u
#define EGB_MODE_COLOR_SHIFT            0u
#define EGB_MODE_COLOR_MASK             0x00000001u
#define EGB_MODE_SHADOW_EN_SHIFT        1u
#define EGB_MODE_SHADOW_EN_MASK         0x00000002u
#define EGB_MODE_MORPH_5X5_SHIFT        2u
#define EGB_MODE_MORPH_5X5_MASK         0x00000004u
#define EGB_MODE_TRACK_EN_SHIFT         3u
#define EGB_MODE_TRACK_EN_MASK          0x00000008u
#define EGB_MODE_DENOISE_SHIFT          8u
#define EGB_MODE_DENOISE_MASK           0x00000F00u
#define EGB_MODE_RESET                  0x0000080Bu

#define EGB_LEARN                       0x048u
#define EGB_LEARN_ALPHA_SHIFT           0u
#define EGB_LEARN_ALPHA_MASK            0x0000FFFFu
#define EGB_LEARN_FAST_COUNT_SHIFT      16u
#define EGB_LEARN_FAST_COUNT_MASK       0x003F0000u
#define EGB_LEARN_RESET                 0x00100800u
#define EGB_ALPHA_MIN                   1u

#define EGB_MATCH                       0x04Cu
#define EGB_MATCH_K2_SHIFT              0u
#define EGB_MATCH_K2_MASK               0x000000FFu
#define EGB_MATCH_BG_THRESH_SHIFT       16u
#define EGB_MATCH_BG_THRESH_MASK        0xFFFF0000u
#define EGB_MATCH_RESET                 0xB3330064u
#define EGB_K2_MIN                      1u

#define EGB_INIT_WEIGHT                 0x050u
#define EGB_INIT_WEIGHT_WEIGHT_SHIFT    0u
#define EGB_INIT_WEIGHT_WEIGHT_MASK     0x0000FFFFu
#define EGB_INIT_WEIGHT_RESET           0x00000CCDu
#define EGB_INIT_WEIGHT_MIN             1u

#define EGB_INIT_VAR                    0x054u
#define EGB_INIT_VAR_VAR_SHIFT          0u
#define EGB_INIT_VAR_VAR_MASK           0x00007FFFu
#define EGB_INIT_VAR_RESET              0x00001C20u

#define EGB_VAR_LIMIT                   0x058u
#define EGB_VAR_LIMIT_VAR_MIN_SHIFT     0u
#define EGB_VAR_LIMIT_VAR_MIN_MASK      0x00007FFFu
#define EGB_VAR_LIMIT_VAR_MAX_SHIFT     16u
#define EGB_VAR_LIMIT_VAR_MAX_MASK      0x7FFF0000u
#define EGB_VAR_LIMIT_RESET             0x7D000080u
#define EGB_VAR_MIN_MIN                 1u

#define EGB_CHROMA_THRESH               0x05Cu
#define EGB_CHROMA_THRESH_THRESH_SHIFT  0u
#define EGB_CHROMA_THRESH_THRESH_MASK   0x001FFFFFu
#define EGB_CHROMA_THRESH_RESET         0x00000190u

#define EGB_SHADOW                      0x060u
#define EGB_SHADOW_LO_SHIFT             0u
#define EGB_SHADOW_LO_MASK              0x000000FFu
#define EGB_SHADOW_HI_SHIFT             8u
#define EGB_SHADOW_HI_MASK              0x0000FF00u
#define EGB_SHADOW_CHROMA_SHIFT         16u
#define EGB_SHADOW_CHROMA_MASK          0x00FF0000u
#define EGB_SHADOW_RESET                0x0010F380u

#define EGB_TRACK_DEAD                  0x064u
#define EGB_TRACK_DEAD_DEAD_SHIFT       0u
#define EGB_TRACK_DEAD_DEAD_MASK        0x0000FFFFu
#define EGB_TRACK_DEAD_RESET            0x00000148u

#define EGB_TRACK_CLAMP                 0x068u
#define EGB_TRACK_CLAMP_LO_SHIFT        0u
#define EGB_TRACK_CLAMP_LO_MASK         0x0000FFFFu
#define EGB_TRACK_CLAMP_HI_SHIFT        16u
#define EGB_TRACK_CLAMP_HI_MASK         0xFFFF0000u
#define EGB_TRACK_CLAMP_RESET           0x80002000u
#define EGB_TRACK_CLAMP_LO_MAX          0x4000u
#define EGB_TRACK_CLAMP_HI_MIN          0x4000u

#define EGB_TRACK_MAJORITY              0x06Cu
#define EGB_TRACK_MAJORITY_MAJORITY_SHIFT 0u
#define EGB_TRACK_MAJORITY_MAJORITY_MASK  0x000000FFu
#define EGB_TRACK_MAJORITY_RESET        0x00000080u

/* memory layout, 40-bit byte addresses in low and high words */
#define EGB_MODEL_BASE_LO               0x080u
#define EGB_MODEL_BASE_HI               0x084u
#define EGB_MODEL_BASE_LO_MASK          0xFFFFFFC0u
#define EGB_MODEL_BASE_ALIGN            64u
#define EGB_MASK_BASE0_LO               0x088u
#define EGB_MASK_BASE0_HI               0x08Cu
#define EGB_MASK_BASE1_LO               0x090u
#define EGB_MASK_BASE1_HI               0x094u
#define EGB_MASK_BASE_LO_MASK           0xFFFFFFF0u
#define EGB_MASK_BASE_ALIGN             16u
#define EGB_MASK_STRIDE                 0x098u
#define EGB_MASK_STRIDE_MASK            0x0000FFF0u
#define EGB_MASK_STRIDE_RESET           0x000003C0u
/* the commit raises a shorter stride to the mask line length */
#define EGB_MASK_STRIDE_MIN(width)      ((((width) + 63u) / 64u) * 16u)
#define EGB_TILE_BASE0_LO               0x0A0u
#define EGB_TILE_BASE0_HI               0x0A4u
#define EGB_TILE_BASE1_LO               0x0A8u
#define EGB_TILE_BASE1_HI               0x0ACu
#define EGB_TILE_BASE_LO_MASK           0xFFFFFFF0u
#define EGB_TILE_BASE_ALIGN             16u
#define EGB_BASE_HI_MASK                0x000000FFu

/* error counters, 16-bit saturating, any write clears */
#define EGB_OVERFLOW_COUNT              0x0C0u
#define EGB_SHORT_LINE_COUNT            0x0C4u
#define EGB_LONG_LINE_COUNT             0x0C8u
#define EGB_EXTRA_LINE_COUNT            0x0CCu
#define EGB_CUT_FRAME_COUNT             0x0D0u
#define EGB_READ_ERROR_COUNT            0x0D4u
#define EGB_WRITE_ERROR_COUNT           0x0D8u
#define EGB_MASK_ERROR_COUNT            0x0DCu
#define EGB_HDR_MISS_COUNT              0x0E0u
#define EGB_HDR_LONG_ERROR_COUNT        0x0E4u
#define EGB_HDR_UNMERGED_COUNT          0x0E8u
#define EGB_HDR_SHORT_DROP_COUNT        0x0ECu
#define EGB_HDR_OFF_DROP_COUNT          0x0F0u
#define EGB_ERROR_COUNT_MASK            0x0000FFFFu

/* zones */
#define EGB_ZONES                       16u
#define EGB_ZONE_X(n)                   (0x100u + 0x10u * (n))
#define EGB_ZONE_Y(n)                   (0x104u + 0x10u * (n))
#define EGB_ZONE_CTRL(n)                (0x108u + 0x10u * (n))
#define EGB_ZONE_X0_SHIFT               0u
#define EGB_ZONE_X0_MASK                0x00000FFFu
#define EGB_ZONE_X1_SHIFT               16u
#define EGB_ZONE_X1_MASK                0x0FFF0000u
#define EGB_ZONE_Y0_SHIFT               0u
#define EGB_ZONE_Y0_MASK                0x00000FFFu
#define EGB_ZONE_Y1_SHIFT               16u
#define EGB_ZONE_Y1_MASK                0x0FFF0000u
#define EGB_ZONE_X_RESET                0x0EFF0000u
#define EGB_ZONE_Y_RESET                0x086F0000u
#define EGB_ZONE_CTRL_ENABLE_SHIFT      0u
#define EGB_ZONE_CTRL_ENABLE_MASK       0x00000001u
#define EGB_ZONE_CTRL_FREEZE_SHIFT      1u
#define EGB_ZONE_CTRL_FREEZE_MASK       0x00000002u
#define EGB_ZONE_CTRL_RESET_SHIFT       2u
#define EGB_ZONE_CTRL_RESET_MASK        0x00000004u

/* zone statistics */
#define EGB_ZONE_COUNT(n)               (0x200u + 0x4u * (n))
#define EGB_ZONE_FRAME                  0x240u

/* hdr merge, shadowed and taken at each long start of frame */
#define EGB_HDR_CTRL                    0x300u
#define EGB_HDR_CTRL_ENABLE_SHIFT       0u
#define EGB_HDR_CTRL_ENABLE_MASK        0x00000001u
#define EGB_HDR_CTRL_RESET              0x00000000u

#define EGB_HDR_RATIO                   0x304u
#define EGB_HDR_RATIO_RATIO_SHIFT       0u
#define EGB_HDR_RATIO_RATIO_MASK        0x00001FFFu
#define EGB_HDR_RATIO_RESET             0x00001000u
#define EGB_HDR_RATIO_MIN               0x0100u
#define EGB_HDR_RATIO_MAX               0x1000u
#define EGB_HDR_RATIO_FRAC_BITS         8u

#define EGB_HDR_BLEND                   0x308u
#define EGB_HDR_BLEND_KNEE_SHIFT        0u
#define EGB_HDR_BLEND_KNEE_MASK         0x000003FFu
#define EGB_HDR_BLEND_SLOPE_SHIFT       16u
#define EGB_HDR_BLEND_SLOPE_MASK        0xFFFF0000u
#define EGB_HDR_BLEND_RESET             0x00400300u
#define EGB_HDR_SLOPE_FRAC_BITS         12u

#define EGB_HDR_GHOST                   0x30Cu
#define EGB_HDR_GHOST_THRESH_SHIFT      0u
#define EGB_HDR_GHOST_THRESH_MASK       0x00003FFFu
#define EGB_HDR_GHOST_RESET             0x00000100u

#define EGB_HDR_KNOTS                   65u
#define EGB_HDR_CURVE(k)                (0x400u + 0x4u * (k))
#define EGB_HDR_CURVE_GAIN_SHIFT        0u
#define EGB_HDR_CURVE_GAIN_MASK         0x00FFFFFFu
#define EGB_HDR_CURVE_FRAC_BITS         16u
/* reset gains of knots 0 to 64 */
#define EGB_HDR_CURVE_RESET_VALUES      { \
  0x0FFC00u, 0x0E4BFFu, 0x0D0D1Bu, 0x0C1543u, 0x0B4D7Bu, \
  0x0A1C02u, 0x093A84u, 0x088B44u, 0x07FE00u, 0x0725FFu, \
  0x06868Du, 0x060AA1u, 0x05A6BEu, 0x050E01u, 0x049D42u, \
  0x0445A2u, 0x03FF00u, 0x039300u, 0x034347u, 0x030551u, \
  0x02D35Fu, 0x028701u, 0x024EA1u, 0x0222D1u, 0x01FF80u, \
  0x01C980u, 0x01A1A3u, 0x0182A8u, 0x0169AFu, 0x014380u, \
  0x012751u, 0x011169u, 0x00FFC0u, 0x00E4C0u, 0x00D0D2u, \
  0x00C154u, 0x00B4D8u, 0x00A1C0u, 0x0093A8u, 0x0088B4u, \
  0x007FE0u, 0x007260u, 0x006869u, 0x0060AAu, 0x005A6Cu, \
  0x0050E0u, 0x0049D4u, 0x00445Au, 0x003FF0u, 0x003930u, \
  0x003434u, 0x003055u, 0x002D36u, 0x002870u, 0x0024EAu, \
  0x00222Du, 0x001FF8u, 0x001C98u, 0x001A1Au, 0x00182Bu, \
  0x00169Bu, 0x001438u, 0x001275u, 0x001117u, 0x000FFCu \
}

#endif /* EGB_REGS_H */
