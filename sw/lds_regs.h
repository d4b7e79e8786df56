#ifndef LDS_REGS_H
#define LDS_REGS_H

#include <stdint.h>

/* identification */
#define LDS_ID              0x000u
#define LDS_ID_VALUE        0x4C445331u
#define LDS_BUILD           0x004u
#define LDS_BUILD_LANES(v)  ((v) & 0xFFFFu)
#define LDS_BUILD_SMAX(v)   (((v) >> 16) & 0xFFFFu)

/* shadow bank, active copy at offset + LDS_ACTIVE */
#define LDS_ACTIVE          0x200u

#define LDS_FRAME           0x010u
#define LDS_FRAME_FMT(v)    ((uint32_t)(v) & 0x3u)
#define LDS_FRAME_FMT_QPSK  0u
#define LDS_FRAME_FMT_QAM16 1u
#define LDS_FRAME_FMT_QAM64 2u
#define LDS_FRAME_S_HALF    (1u << 4)
#define LDS_FRAME_P_SEL(v)  (((uint32_t)(v) & 0x3u) << 8)
#define LDS_FRAME_P_32      0u
#define LDS_FRAME_P_64      1u
#define LDS_FRAME_P_128     2u

#define LDS_SEED            0x014u

#define LDS_SYNC            0x018u
#define LDS_SYNC_K(v)         ((uint32_t)(v) & 0xFu)
#define LDS_SYNC_L(v)         (((uint32_t)(v) & 0xFu) << 4)
#define LDS_SYNC_HUNT_THR(v)  (((uint32_t)(v) & 0xFFu) << 8)
#define LDS_SYNC_CHECK_THR(v) (((uint32_t)(v) & 0xFFu) << 16)

#define LDS_FOE             0x01Cu
#define LDS_FOE_TRACK       (1u << 0)
#define LDS_FOE_SHIFT(v)    (((uint32_t)(v) & 0xFu) << 4)

#define LDS_PLL             0x020u
#define LDS_PLL_KP(v)       ((uint32_t)(v) & 0xFu)
#define LDS_PLL_KI(v)       (((uint32_t)(v) & 0xFu) << 8)
#define LDS_PLL_JOINT       (1u << 16)
/* lowest KI at which 16-QAM and 64-QAM lanes are checked for departure */
#define LDS_PLL_KI_CHECKED  10u

#define LDS_BPS             0x024u
#define LDS_BPS_M(v)        ((uint32_t)(v) & 0x3Fu)
#define LDS_BPS_B16         (1u << 8)
#define LDS_BPS_NARROW      (1u << 9)

#define LDS_IQ              0x028u
#define LDS_IQ_MU(v)        ((uint32_t)(v) & 0xFu)
#define LDS_IQ_FREEZE_X     (1u << 8)
#define LDS_IQ_FREEZE_Y     (1u << 9)

/* c00 in bits 15:0 and c01 in 31:16, then c10 and c11; Q2.14 */
#define LDS_C_X0            0x030u
#define LDS_C_X1            0x034u
#define LDS_C_Y0            0x038u
#define LDS_C_Y1            0x03Cu

#define LDS_SKEW            0x040u
#define LDS_SKEW_MU(v)      ((uint32_t)(v) & 0xFu)
#define LDS_SKEW_FREEZE     (1u << 8)

#define LDS_DEMAP                 0x044u
#define LDS_DEMAP_LLR_SCALE(v)    ((uint32_t)(v) & 0xFFu)
#define LDS_DEMAP_NOISE_DEFAULT(v) (((uint32_t)(v) & 0xFFFFu) << 16)

/* tap t = 14 pol + 7 dim + n, two taps per word, 12 bits each at 11:0 and 27:16 */
#define LDS_SKEW_TAP_BASE   0x080u
#define LDS_SKEW_TAP(t)     (LDS_SKEW_TAP_BASE + 4u * ((uint32_t)(t) / 2u))
#define LDS_SKEW_TAP_SHIFT(t) (((uint32_t)(t) & 1u) ? 16u : 0u)

/* control and status */
#define LDS_COMMIT            0x100u
#define LDS_COMMIT_GO         (1u << 0)
#define LDS_COMMIT_LOAD_C     (1u << 1)
#define LDS_COMMIT_LOAD_SKEW  (1u << 2)
#define LDS_COMMIT_PENDING    (1u << 0)

#define LDS_STATUS            0x104u
#define LDS_STATUS_SYNC(v)    ((v) & 0x3u)
#define LDS_STATUS_PENDING    (1u << 2)
#define LDS_STATUS_FOE_RANGE  (1u << 3)

#define LDS_IRQ_STATUS        0x108u
#define LDS_IRQ_ENABLE        0x10Cu
#define LDS_IRQ_LOCK_GAINED   (1u << 0)
#define LDS_IRQ_LOCK_LOST     (1u << 1)
#define LDS_IRQ_SF_DROPPED    (1u << 2)
#define LDS_IRQ_SF_ABANDONED  (1u << 3)
#define LDS_IRQ_SLIP          (1u << 4)
#define LDS_IRQ_PILOT_FAIL    (1u << 5)
#define LDS_IRQ_FOE_RANGE     (1u << 6)
#define LDS_IRQ_C_SAT         (1u << 7)
#define LDS_IRQ_SKEW_SAT      (1u << 8)
#define LDS_IRQ_LLR_CLIP      (1u << 9)
#define LDS_IRQ_COMMIT_DONE   (1u << 10)

#define LDS_SNAPSHOT          0x110u
#define LDS_FOE_WORD          0x114u
#define LDS_C_READ            0x120u
#define LDS_TAP_READ          0x140u

/* snapshot counters, 32 bits */
#define LDS_SF_WRITTEN        0x180u
#define LDS_SF_DROPPED        0x184u
#define LDS_SF_ABANDONED      0x188u
#define LDS_SF_OUT            0x18Cu
#define LDS_LOCK_GAINED       0x190u
#define LDS_LOCK_LOST         0x194u
#define LDS_SB_MISS           0x198u
#define LDS_EVM_SF            0x19Cu
#define LDS_SLIPS_X           0x1A0u
#define LDS_SLIPS_Y           0x1A4u
#define LDS_PILOT_FAIL_X      0x1A8u
#define LDS_PILOT_FAIL_Y      0x1ACu
#define LDS_SEG_ERASED        0x1B0u
#define LDS_PILOT_BIT_ERR_X   0x1B4u
#define LDS_PILOT_BIT_ERR_Y   0x1B8u
#define LDS_LLR_CLIP          0x1BCu
#define LDS_C_SAT             0x1C0u
#define LDS_SKEW_SAT          0x1C4u
#define LDS_PLL_SYM_X         0x1C8u
#define LDS_PLL_SYM_Y         0x1CCu

/* snapshot accumulators, 48 bits: low word, then bits 47:32 in 15:0 */
#define LDS_PLL_ERR_X         0x1D0u
#define LDS_PLL_ERR_Y         0x1D8u
#define LDS_EVM_ERR_X         0x1E0u
#define LDS_EVM_ERR_Y         0x1E8u
#define LDS_EVM_REF_X         0x1F0u
#define LDS_EVM_REF_Y         0x1F8u

#endif
