/* Sigtuna-AE slow-control register map */
#ifndef SAE_REGS_H
#define SAE_REGS_H

#include <stdint.h>

/* Regions (the low 16 address bits are decoded, any upper bit answers DECERR) */
#define SAE_GLOBAL_BASE          UINT32_C(0x0000)
#define SAE_GLOBAL_SIZE          UINT32_C(0x0400)
#define SAE_UPSET_BASE           UINT32_C(0x0400)
#define SAE_UPSET_SIZE           UINT32_C(0x0400)
#define SAE_TIMING_BASE          UINT32_C(0x0800)
#define SAE_TIMING_SIZE          UINT32_C(0x0400)
#define SAE_LINK_BASE            UINT32_C(0x1000)
#define SAE_LINK_SIZE            UINT32_C(0x0400)
#define SAE_CALIB_BASE           UINT32_C(0x1400)
#define SAE_CALIB_SIZE           UINT32_C(0x0400)
#define SAE_TRIG_BASE            UINT32_C(0x1800)
#define SAE_TRIG_SIZE            UINT32_C(0x0400)
#define SAE_WEIGHT_BASE          UINT32_C(0x2000)
#define SAE_WEIGHT_SIZE          UINT32_C(0x0400)
#define SAE_BANK0_BASE           UINT32_C(0x8000)
#define SAE_BANK1_BASE           UINT32_C(0xA000)
#define SAE_BANK_SIZE            UINT32_C(0x2000)

/* Bus responses */
#define SAE_RESP_OKAY            0u
#define SAE_RESP_SLVERR          2u
#define SAE_RESP_DECERR          3u

/* Global */
#define SAE_ID                   UINT32_C(0x000)
#define SAE_BUILD                UINT32_C(0x004)
#define SAE_MODE                 UINT32_C(0x008)
#define SAE_OUT_LANES            UINT32_C(0x00C)
#define SAE_LANE_EN              UINT32_C(0x010)
#define SAE_CLK_EN               UINT32_C(0x014)
#define SAE_SWAP                 UINT32_C(0x018)
#define SAE_STATUS               UINT32_C(0x01C)
#define SAE_SCRATCH              UINT32_C(0x020)

#define SAE_ID_RESET             UINT32_C(0x53414531)

#define SAE_BUILD_VERSION_SHIFT  24u
#define SAE_BUILD_VERSION_MASK   UINT32_C(0xFF000000)
#define SAE_BUILD_ACC_W_SHIFT    16u
#define SAE_BUILD_ACC_W_MASK     UINT32_C(0x00FF0000)
#define SAE_BUILD_LATENT_SHIFT   8u
#define SAE_BUILD_LATENT_MASK    UINT32_C(0x0000FF00)
#define SAE_BUILD_CHANNELS_SHIFT 0u
#define SAE_BUILD_CHANNELS_MASK  UINT32_C(0x000000FF)
#define SAE_BUILD_VERSION        1u

#define SAE_MODE_SHIFT           0u
#define SAE_MODE_MASK            UINT32_C(0x3)
#define SAE_MODE_ENCODER         0u
#define SAE_MODE_ZERO_SUP        1u
#define SAE_MODE_TOP12           2u
#define SAE_MODE_RESET           UINT32_C(0)

#define SAE_OUT_LANES_SHIFT      0u
#define SAE_OUT_LANES_MASK       UINT32_C(0x7)
#define SAE_OUT_LANES_RESET      UINT32_C(2)

/* The reset value enables every input lane of the build, bits at or above N read 0 */
#define SAE_LANE_EN_SHIFT        0u
#define SAE_LANE_EN_MASK         UINT32_C(0xFF)
#define SAE_LANE_EN_RESET(lanes) ((UINT32_C(1) << (lanes)) - 1u)

#define SAE_CLK_EN_CALIB         (UINT32_C(1) << 0)
#define SAE_CLK_EN_DESKEW        (UINT32_C(1) << 1)
#define SAE_CLK_EN_ENCODER       (UINT32_C(1) << 2)
#define SAE_CLK_EN_TRIGGER       (UINT32_C(1) << 3)
#define SAE_CLK_EN_BYPASS        (UINT32_C(1) << 4)
#define SAE_CLK_EN_MASK          UINT32_C(0x1F)
#define SAE_CLK_EN_RESET         UINT32_C(0x1F)

#define SAE_SWAP_ARM             (UINT32_C(1) << 0)
#define SAE_SWAP_RESET           UINT32_C(0)

#define SAE_STATUS_INIT_DONE     (UINT32_C(1) << 0)
#define SAE_STATUS_ALIGNED       (UINT32_C(1) << 1)
#define SAE_STATUS_SWAP_PENDING  (UINT32_C(1) << 2)
#define SAE_STATUS_ACTIVE_BANK   (UINT32_C(1) << 3)
#define SAE_STATUS_RESET         UINT32_C(0)

#define SAE_SCRATCH_RESET        UINT32_C(0)

/* Upset counters, one per unit */
#define SAE_UPSET(unit)          (SAE_UPSET_BASE + 4u * (uint32_t)(unit))
#define SAE_UNIT_GLOBAL          0u
#define SAE_UNIT_TIMING          1u
#define SAE_UNIT_LINK            2u
#define SAE_UNIT_CALIB           3u
#define SAE_UNIT_DESKEW          4u
#define SAE_UNIT_QUANT           5u
#define SAE_UNIT_ENCODER         6u
#define SAE_UNIT_WEIGHT          7u
#define SAE_UNIT_REQUANT         8u
#define SAE_UNIT_TRIGGER         9u
#define SAE_UNIT_BYPASS          10u
#define SAE_UNIT_FORMAT          11u
#define SAE_UNIT_DECODER         12u
#define SAE_N_UNITS              13u

/* Timing */
#define SAE_TM_BX                UINT32_C(0x000)
#define SAE_TM_ORBIT             UINT32_C(0x004)
#define SAE_TM_STATUS            UINT32_C(0x008)
#define SAE_TM_OZ_MISS           UINT32_C(0x00C)
#define SAE_TM_ALIGNS            UINT32_C(0x010)
#define SAE_TM_SKIPS             UINT32_C(0x014)

#define SAE_TM_BX_SHIFT          0u
#define SAE_TM_BX_MASK           UINT32_C(0xFFF)
#define SAE_TM_STATUS_PHASE_SHIFT 0u
#define SAE_TM_STATUS_PHASE_MASK UINT32_C(0xF)
#define SAE_TM_STATUS_SWAP_PENDING (UINT32_C(1) << 4)

/* Link */
#define SAE_LK_LOCK_GOOD         UINT32_C(0x000)
#define SAE_LK_LOCK_BAD          UINT32_C(0x004)
#define SAE_LK_STATUS            UINT32_C(0x008)
#define SAE_LK_LANE_BASE         UINT32_C(0x100)
#define SAE_LK_LANE_STRIDE       UINT32_C(0x020)
#define SAE_LK_L_STATUS          UINT32_C(0x000)
#define SAE_LK_L_CRC_ERR         UINT32_C(0x004)
#define SAE_LK_L_LOCK_LOSS       UINT32_C(0x008)
#define SAE_LK_L_ALIGN_ERR       UINT32_C(0x00C)
#define SAE_LK_L_OFFSET          UINT32_C(0x010)
#define SAE_LK_LANE(lane, reg)   (SAE_LK_LANE_BASE + SAE_LK_LANE_STRIDE * (uint32_t)(lane) + (reg))

#define SAE_LK_LOCK_GOOD_MASK    UINT32_C(0xF)
#define SAE_LK_LOCK_GOOD_RESET   UINT32_C(4)
#define SAE_LK_LOCK_BAD_MASK     UINT32_C(0xF)
#define SAE_LK_LOCK_BAD_RESET    UINT32_C(4)

#define SAE_LK_STATUS_LOCKED_SHIFT 0u
#define SAE_LK_STATUS_LOCKED_MASK  UINT32_C(0x000000FF)
#define SAE_LK_STATUS_WINDOW_SHIFT 8u
#define SAE_LK_STATUS_WINDOW_MASK  UINT32_C(0x0000FF00)
#define SAE_LK_STATUS_ALIGNED      (UINT32_C(1) << 16)
#define SAE_LK_STATUS_RESET        UINT32_C(0)

#define SAE_LK_L_STATUS_LOCKED   (UINT32_C(1) << 0)
#define SAE_LK_L_STATUS_WINDOW   (UINT32_C(1) << 1)
#define SAE_LK_L_STATUS_RESET    UINT32_C(0)
#define SAE_LK_L_COUNTER_RESET   UINT32_C(0)
#define SAE_LK_L_OFFSET_MASK     UINT32_C(0xFF)
#define SAE_LK_L_OFFSET_RESET    UINT32_C(0)

/* Calibration */
#define SAE_CAL_PED_BASE         UINT32_C(0x000)
#define SAE_CAL_GAIN_BASE        UINT32_C(0x100)
#define SAE_CAL_QOFFSET          UINT32_C(0x200)
#define SAE_CAL_PED(ch)          (SAE_CAL_PED_BASE + 4u * (uint32_t)(ch))
#define SAE_CAL_GAIN(ch)         (SAE_CAL_GAIN_BASE + 4u * (uint32_t)(ch))

#define SAE_CAL_PED_MASK         UINT32_C(0xFFFF)
#define SAE_CAL_PED_RESET        UINT32_C(0)
#define SAE_CAL_GAIN_MASK        UINT32_C(0xFFF)
#define SAE_CAL_GAIN_RESET       UINT32_C(256)
#define SAE_CAL_QOFFSET_MASK     UINT32_C(0xF)
#define SAE_CAL_QOFFSET_RESET    UINT32_C(0)

/* Trigger and bypass */
#define SAE_TR_THR_HI            UINT32_C(0x000)
#define SAE_TR_THR_LO            UINT32_C(0x004)
#define SAE_TR_PRESCALE          UINT32_C(0x008)
#define SAE_TR_CNT_HI            UINT32_C(0x00C)
#define SAE_TR_CNT_LO            UINT32_C(0x010)
#define SAE_TR_ZS_THR            UINT32_C(0x014)

#define SAE_TR_THR_MASK          UINT32_C(0xFFFFF)
#define SAE_TR_THR_HI_RESET      UINT32_C(0xFFFFF)
#define SAE_TR_THR_LO_RESET      UINT32_C(0xFFFFF)
#define SAE_TR_PRESCALE_MASK     UINT32_C(0xFFFF)
#define SAE_TR_PRESCALE_RESET    UINT32_C(1)
#define SAE_TR_CNT_RESET         UINT32_C(0)
#define SAE_TR_ZS_THR_MASK       UINT32_C(0xFFFF)
#define SAE_TR_ZS_THR_RESET      UINT32_C(0)

/* Weight store control */
#define SAE_WS_STATUS            UINT32_C(0x000)
#define SAE_WS_SCRUB             UINT32_C(0x004)
#define SAE_WS_CORR0             UINT32_C(0x008)
#define SAE_WS_CORR1             UINT32_C(0x00C)
#define SAE_WS_DED0              UINT32_C(0x010)
#define SAE_WS_DED1              UINT32_C(0x014)

#define SAE_WS_STATUS_ACTIVE_BANK  (UINT32_C(1) << 0)
#define SAE_WS_STATUS_SWAP_PENDING (UINT32_C(1) << 1)
#define SAE_WS_STATUS_DRAINING     (UINT32_C(1) << 2)
#define SAE_WS_STATUS_INIT_DONE    (UINT32_C(1) << 3)
#define SAE_WS_STATUS_RESET        UINT32_C(0)
#define SAE_WS_SCRUB_MASK          UINT32_C(0xFFFF)
#define SAE_WS_SCRUB_RESET         UINT32_C(2)
#define SAE_WS_COUNTER_RESET       UINT32_C(0)

/* Weight banks, as 32-bit halves of 72-bit words (half 0 is bits 31:0) */
#define SAE_WT_SLICES            32u
#define SAE_BIAS_SLICES          8u
#define SAE_SLICES               40u
#define SAE_WT_WORDS             10u
#define SAE_BIAS_WORDS           6u
#define SAE_SLICE_STRIDE         UINT32_C(0x80)
#define SAE_WORD_STRIDE          UINT32_C(0x8)
#define SAE_HALF_STRIDE          UINT32_C(0x4)

#define SAE_BANK_BASE(bank)      ((bank) ? SAE_BANK1_BASE : SAE_BANK0_BASE)
#define SAE_BANK_ADDR(bank, slice, word, half)                                  \
  (SAE_BANK_BASE(bank) + SAE_SLICE_STRIDE * (uint32_t)(slice) +               \
   SAE_WORD_STRIDE * (uint32_t)(word) + SAE_HALF_STRIDE * (uint32_t)(half))
#define SAE_WT_SLICE(row, group) (4u * (uint32_t)(row) + (uint32_t)(group))
#define SAE_BIAS_SLICE(lane)     (SAE_WT_SLICES + (uint32_t)(lane))

/* Bias word fields, in the 64 data bits */
#define SAE_BIAS_BIAS_SHIFT      0u
#define SAE_BIAS_BIAS_MASK       UINT64_C(0x0000000000FFFFFF)
#define SAE_BIAS_MULT_SHIFT      24u
#define SAE_BIAS_MULT_MASK       UINT64_C(0x000000FFFF000000)
#define SAE_BIAS_SHIFT_SHIFT     40u
#define SAE_BIAS_SHIFT_MASK      UINT64_C(0x00001F0000000000)
#define SAE_BIAS_RELU            (UINT64_C(1) << 45)

#endif /* SAE_REGS_H */
