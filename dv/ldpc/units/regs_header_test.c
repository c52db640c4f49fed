/* Compile and consistency test of the decoder's C register header */
#include <stdio.h>

#include "lsd_ldpc_regs.h"

static int failures;

static void check(int condition, const char *message) {
  if (!condition) {
    printf("FAIL %s\n", message);
    failures++;
  }
}

static int disjoint(const uint32_t *masks, unsigned count) {
  uint32_t seen = 0;
  unsigned index;
  for (index = 0; index < count; index++) {
    if (seen & masks[index]) return 0;
    seen |= masks[index];
  }
  return 1;
}

/* A mask is one run of ones starting at its shift */
static int contiguous(uint32_t mask, uint32_t shift) {
  uint32_t field = mask >> shift;
  return (mask != 0u) && ((field << shift) == mask) && (field & 1u) && ((field & (field + 1u)) == 0u);
}

int main(void) {
  const uint32_t cfg_masks[] = {LSD_LDPC_JOB_LENGTH_MASK, LSD_LDPC_JOB_RATE_MASK,
                                LSD_LDPC_JOB_LIMIT_MASK, LSD_LDPC_JOB_EARLY_STOP_MASK};
  const uint32_t status_masks[] = {LSD_LDPC_STATUS_JOB_OPEN_MASK, LSD_LDPC_STATUS_HOLDING_MASK,
                                   LSD_LDPC_STATUS_SENDING_MASK};
  const uint32_t irq_masks[] = {LSD_LDPC_IRQ_JOB_END_MASK, LSD_LDPC_IRQ_CRITERION_FAIL_MASK,
                                LSD_LDPC_IRQ_FRAMING_ERROR_MASK, LSD_LDPC_IRQ_CONFIG_ERROR_MASK};
  const uint32_t tuser_masks[] = {
      LSD_LDPC_TUSER_JOB_MASK,           LSD_LDPC_TUSER_VALID_BITS_MASK,
      LSD_LDPC_TUSER_CRITERION_MASK,     LSD_LDPC_TUSER_ITERATIONS_MASK,
      LSD_LDPC_TUSER_END_OF_JOB_MASK,    LSD_LDPC_TUSER_FLUSHED_MASK,
      LSD_LDPC_TUSER_FRAMING_ERROR_MASK, LSD_LDPC_TUSER_CONFIG_ERROR_MASK};
  const uint32_t tuser_shifts[] = {
      LSD_LDPC_TUSER_JOB_SHIFT,           LSD_LDPC_TUSER_VALID_BITS_SHIFT,
      LSD_LDPC_TUSER_CRITERION_SHIFT,     LSD_LDPC_TUSER_ITERATIONS_SHIFT,
      LSD_LDPC_TUSER_END_OF_JOB_SHIFT,    LSD_LDPC_TUSER_FLUSHED_SHIFT,
      LSD_LDPC_TUSER_FRAMING_ERROR_SHIFT, LSD_LDPC_TUSER_CONFIG_ERROR_SHIFT};
  unsigned index;
  uint32_t tuser_all = 0;

  /* Values from the register table of the interface document */
  check(LSD_LDPC_ID_VALUE == 0x4C445043u, "ID value");
  check(LSD_LDPC_CTRL_OFFSET == 0x004u && LSD_LDPC_STATUS_OFFSET == 0x008u, "control offsets");
  check(LSD_LDPC_IRQ_STATUS_OFFSET == 0x00Cu && LSD_LDPC_IRQ_ENABLE_OFFSET == 0x010u,
        "interrupt offsets");
  check(LSD_LDPC_CONFIG_OFFSET == 0x014u, "CONFIG offset");
  check(LSD_LDPC_COUNT_CODEWORDS_OFFSET == 0x020u && LSD_LDPC_COUNT_CRITERION_FAIL_OFFSET == 0x024u &&
            LSD_LDPC_COUNT_FRAMING_OFFSET == 0x028u && LSD_LDPC_COUNT_CONFIG_OFFSET == 0x02Cu,
        "counter offsets");
  check(LSD_LDPC_JOB_CFG_OFFSET(0) == 0x100u && LSD_LDPC_JOB_REPEAT_OFFSET(0) == 0x110u,
        "first entry offsets");
  check(LSD_LDPC_JOB_CFG_OFFSET(15) == 0x2E0u && LSD_LDPC_JOB_REPEAT_OFFSET(15) == 0x2F0u,
        "last entry offsets");
  check(LSD_LDPC_JOB_CODEWORDS_OFFSET(3) == 0x164u && LSD_LDPC_JOB_SHORTEN_OFFSET(3) == 0x168u &&
            LSD_LDPC_JOB_PUNCTURE_OFFSET(3) == 0x16Cu,
        "entry word offsets");
  check(LSD_LDPC_JOB_ENTRIES == 16u && LSD_LDPC_JOB_STRIDE == 32u, "job table size");

  /* Field layout */
  check(disjoint(cfg_masks, 4), "JOB_CFG fields overlap");
  check(disjoint(status_masks, 3), "STATUS fields overlap");
  check(disjoint(irq_masks, 4), "IRQ fields overlap");
  check(disjoint(tuser_masks, 8), "tuser fields overlap");
  for (index = 0; index < 8; index++) {
    check(contiguous(tuser_masks[index], tuser_shifts[index]), "tuser mask and shift");
    tuser_all |= tuser_masks[index];
  }
  check(tuser_all == 0x001FFFFFu, "tuser fields cover bits 20 to 0");
  check((LSD_LDPC_TUSER_VALID_BITS_MASK >> LSD_LDPC_TUSER_VALID_BITS_SHIFT) >= 128u,
        "valid bits hold 128");
  check(LSD_LDPC_IRQ_ALL_MASK == (LSD_LDPC_IRQ_JOB_END_MASK | LSD_LDPC_IRQ_CRITERION_FAIL_MASK |
                                  LSD_LDPC_IRQ_FRAMING_ERROR_MASK | LSD_LDPC_IRQ_CONFIG_ERROR_MASK),
        "interrupt bits");
  check(LSD_LDPC_STATUS_SENDING_MASK == 0x4u && LSD_LDPC_IRQ_CONFIG_ERROR_MASK == 0x8u,
        "STATUS and IRQ bit positions");
  check(LSD_LDPC_CONFIG_NUM_CORES_MASK == 0x7u, "CONFIG field");
  check(contiguous(LSD_LDPC_IN_TUSER_JOB_MASK, LSD_LDPC_IN_TUSER_JOB_SHIFT) &&
            LSD_LDPC_IN_TUSER_FIRST_MASK == 0x10u,
        "input tuser");

  /* Entry words */
  check(LSD_LDPC_JOB_CFG_RESET ==
            LSD_LDPC_JOB_CFG_WORD(LSD_LDPC_LENGTH_648, LSD_LDPC_RATE_1_2, LSD_LDPC_LIMIT_RESET, 0),
        "JOB_CFG reset value");
  check(LSD_LDPC_JOB_CFG_WORD(LSD_LDPC_LENGTH_1944, LSD_LDPC_RATE_5_6, 15, 1) == 0x1FEu,
        "JOB_CFG fields");
  check(LSD_LDPC_JOB_CFG_WORD(3, 3, 31, 3) == 0x1FFu, "JOB_CFG masks");
  check(LSD_LDPC_JOB_COUNT_WORD(100, 7) == 0x00070064u, "count word");
  check(LSD_LDPC_JOB_COUNT_WORD(0x1FFFF, 0x1FFFF) == 0xFFFFFFFFu, "count word masks");
  check((LSD_LDPC_JOB_COUNT_WORD(5, 9) & LSD_LDPC_JOB_EXTRA_MASK) >> LSD_LDPC_JOB_EXTRA_SHIFT == 9u,
        "extra field");

  if (failures == 0) printf("PASS\n");
  return failures != 0;
}
