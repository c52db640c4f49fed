/* Llandeilo-SD register map */
#ifndef LSD_REGS_H
#define LSD_REGS_H

#include <stdint.h>

/* Offsets */
#define LSD_ID_OFFSET 0x000u
#define LSD_PARAMS_OFFSET 0x004u
#define LSD_CTRL_OFFSET 0x008u
#define LSD_STATUS_OFFSET 0x00Cu
#define LSD_BANK0_JOB_OFFSET 0x010u
#define LSD_BANK1_JOB_OFFSET 0x014u
#define LSD_CHAN_JOBS_OFFSET 0x018u
#define LSD_VEC_JOBS_OFFSET 0x01Cu
#define LSD_VEC_COUNT_OFFSET 0x020u
#define LSD_IRQ_STATUS_OFFSET 0x024u
#define LSD_IRQ_ENABLE_OFFSET 0x028u
#define LSD_ERR_SHORT_OFFSET 0x030u
#define LSD_ERR_INDEX_OFFSET 0x034u
#define LSD_ERR_DUP_OFFSET 0x038u
#define LSD_ERR_UNLOADED_OFFSET 0x03Cu
#define LSD_ERR_APB_OFFSET 0x040u

/* Configuration table, entry n at LSD_CFG_OFFSET(n) */
#define LSD_CFG_ENTRIES 16u
#define LSD_CFG_BASE 0x100u
#define LSD_CFG_STRIDE 0x10u
#define LSD_CFG_OFFSET(n) (LSD_CFG_BASE + LSD_CFG_STRIDE * (uint32_t)(n))
#define LSD_CFG_P_OFFSET(n) (LSD_CFG_OFFSET(n) + 0x4u)
#define LSD_CFG_II_OFFSET(n) (LSD_CFG_OFFSET(n) + 0x8u)
#define LSD_CFG_L_OFFSET(n) (LSD_CFG_OFFSET(n) + 0xCu)

/* ID */
#define LSD_ID_VALUE 0x4C534431u

/* PARAMS */
#define LSD_PARAMS_NUM_CORES_SHIFT 0u
#define LSD_PARAMS_NUM_CORES_MASK 0x000000FFu
#define LSD_PARAMS_LOG2_STORE_DEPTH_SHIFT 8u
#define LSD_PARAMS_LOG2_STORE_DEPTH_MASK 0x0000FF00u
#define LSD_PARAMS_CFG_ENTRIES_SHIFT 16u
#define LSD_PARAMS_CFG_ENTRIES_MASK 0x00FF0000u

/* CTRL */
#define LSD_CTRL_FLUSH_SHIFT 0u
#define LSD_CTRL_FLUSH_MASK 0x00000001u
#define LSD_CTRL_RESET 0x00000000u

/* STATUS */
#define LSD_STATUS_BANK0_STATE_SHIFT 0u
#define LSD_STATUS_BANK0_STATE_MASK 0x00000003u
#define LSD_STATUS_BANK1_STATE_SHIFT 2u
#define LSD_STATUS_BANK1_STATE_MASK 0x0000000Cu
#define LSD_STATUS_BUSY_SHIFT 4u
#define LSD_STATUS_BUSY_MASK 0x00000010u
#define LSD_STATUS_FLUSHED_SHIFT 5u
#define LSD_STATUS_FLUSHED_MASK 0x00000020u
#define LSD_STATUS_RESET 0x00000000u

/* Bank states in STATUS */
#define LSD_BANK_FREE 0u
#define LSD_BANK_LOADING 1u
#define LSD_BANK_READY 2u
#define LSD_BANK_ACTIVE 3u

/* BANK0_JOB and BANK1_JOB */
#define LSD_BANK_JOB_SHIFT 0u
#define LSD_BANK_JOB_MASK 0x0000FFFFu
#define LSD_BANK_JOB_RESET 0x00000000u

/* CHAN_JOBS, VEC_JOBS and VEC_COUNT wrap at 32 bits */
#define LSD_COUNTER_RESET 0x00000000u

/* IRQ_STATUS and IRQ_ENABLE */
#define LSD_IRQ_JOB_DONE_SHIFT 0u
#define LSD_IRQ_JOB_DONE_MASK 0x00000001u
#define LSD_IRQ_ERROR_SHIFT 1u
#define LSD_IRQ_ERROR_MASK 0x00000002u
#define LSD_IRQ_STATUS_RESET 0x00000000u
#define LSD_IRQ_ENABLE_RESET 0x00000000u

/* Error counters, cleared by any write, saturating */
#define LSD_ERR_COUNT_SHIFT 0u
#define LSD_ERR_COUNT_MASK 0x0000FFFFu
#define LSD_ERR_COUNT_MAX 0xFFFFu
#define LSD_ERR_RESET 0x00000000u

/* Configuration entry */
#define LSD_CFG_NT_SHIFT 0u
#define LSD_CFG_NT_MASK 0x00000007u
#define LSD_CFG_NR_SHIFT 4u
#define LSD_CFG_NR_MASK 0x00000070u
#define LSD_CFG_MOD_SHIFT 8u
#define LSD_CFG_MOD_MASK 0x00000300u
#define LSD_CFG_K_SHIFT 12u
#define LSD_CFG_K_MASK 0x0000F000u
#define LSD_CFG_LLR_SHIFT_SHIFT 16u
#define LSD_CFG_LLR_SHIFT_MASK 0x000F0000u
#define LSD_CFG_LLR_CLIP_SHIFT 24u
#define LSD_CFG_LLR_CLIP_MASK 0x7F000000u
#define LSD_CFG_RESET 0x7F004011u

#define LSD_MOD_QPSK 0u
#define LSD_MOD_QAM16 1u
#define LSD_MOD_QAM64 2u
#define LSD_MOD_QAM256 3u

/* Legal field ranges */
#define LSD_NT_MIN 1u
#define LSD_NT_MAX 4u
#define LSD_NR_MAX 4u
#define LSD_K_MIN 4u
#define LSD_K_MAX 12u

/* CFGn_P, CFGn_II and CFGn_L */
#define LSD_CFG_P_MASK 0x000000FFu
#define LSD_CFG_II_MASK 0x000000FFu
#define LSD_CFG_L_MASK 0x000001FFu

/* Entry word from its fields */
#define LSD_CFG_WORD(nt, nr, mod, k, llr_shift, llr_clip)                        \
  ((((uint32_t)(nt) << LSD_CFG_NT_SHIFT) & LSD_CFG_NT_MASK) |                    \
   (((uint32_t)(nr) << LSD_CFG_NR_SHIFT) & LSD_CFG_NR_MASK) |                    \
   (((uint32_t)(mod) << LSD_CFG_MOD_SHIFT) & LSD_CFG_MOD_MASK) |                 \
   (((uint32_t)(k) << LSD_CFG_K_SHIFT) & LSD_CFG_K_MASK) |                       \
   (((uint32_t)(llr_shift) << LSD_CFG_LLR_SHIFT_SHIFT) & LSD_CFG_LLR_SHIFT_MASK) | \
   (((uint32_t)(llr_clip) << LSD_CFG_LLR_CLIP_SHIFT) & LSD_CFG_LLR_CLIP_MASK))

#endif /* LSD_REGS_H */
