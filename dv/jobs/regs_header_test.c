/* Compile and consistency test of the C register header */
#include <stdio.h>

#include "lsd_regs.h"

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

int main(void) {
  const uint32_t cfg_masks[] = {LSD_CFG_NT_MASK,        LSD_CFG_NR_MASK, LSD_CFG_MOD_MASK,
                                LSD_CFG_K_MASK,         LSD_CFG_LLR_SHIFT_MASK,
                                LSD_CFG_LLR_CLIP_MASK};
  const uint32_t status_masks[] = {LSD_STATUS_BANK0_STATE_MASK, LSD_STATUS_BANK1_STATE_MASK,
                                   LSD_STATUS_BUSY_MASK, LSD_STATUS_FLUSHED_MASK};

  /* Values from the register table of the interface document */
  check(LSD_ID_VALUE == 0x4C534431u, "ID value");
  check(LSD_CFG_RESET == LSD_CFG_WORD(1, 1, LSD_MOD_QPSK, 4, 0, 127), "entry reset value");
  check(LSD_CFG_OFFSET(0) == 0x100u && LSD_CFG_L_OFFSET(15) == 0x1FCu, "entry offsets");
  check(LSD_ERR_APB_OFFSET == 0x040u && LSD_IRQ_ENABLE_OFFSET == 0x028u, "register offsets");
  check(disjoint(cfg_masks, 6), "entry fields overlap");
  check(disjoint(status_masks, 4), "STATUS fields overlap");
  check(LSD_CFG_WORD(7, 7, 3, 15, 15, 127) == 0x7F0FF377u, "entry field masks");
  check((LSD_CFG_WORD(4, 4, 3, 12, 9, 5) & LSD_CFG_K_MASK) >> LSD_CFG_K_SHIFT == 12u, "K field");
  check(((LSD_BANK_ACTIVE << LSD_STATUS_BANK1_STATE_SHIFT) & ~LSD_STATUS_BANK1_STATE_MASK) == 0u,
        "bank state field");
  check(LSD_IRQ_JOB_DONE_MASK == 1u && LSD_IRQ_ERROR_MASK == 2u, "IRQ bits");

  if (failures != 0) return 1;
  printf("PASS\n");
  return 0;
}
