/* Compile and run check of sw/mcq_regs.h against the register tables */

#include <stdio.h>

#include "mcq_regs.h"

/* C99 has no static assertion, so a false condition declares an array of
 * negative size and stops the compile. */
#define CHECK(name, condition) typedef char check_##name[(condition) ? 1 : -1]

CHECK(id, MCQ_ID == 0x0000u);
CHECK(params, MCQ_PARAMS == 0x0004u);
CHECK(class_enable, MCQ_CLASS_ENABLE == 0x0008u);
CHECK(sched_ctrl, MCQ_SCHED_CTRL == 0x000Cu);
CHECK(port_up_min, MCQ_PORT_UP_MIN == 0x0010u);
CHECK(config_status, MCQ_CONFIG_STATUS == 0x0014u);
CHECK(irq_status, MCQ_IRQ_STATUS == 0x0020u);
CHECK(irq_enable, MCQ_IRQ_ENABLE == 0x0024u);
CHECK(id_value, MCQ_ID_VALUE == 0x4D435131u);

CHECK(class_ctrl_0, MCQ_CLASS_CTRL(0) == 0x0100u);
CHECK(oq_limit_3, MCQ_OQ_LIMIT(3) == 0x0170u);
CHECK(tx_credits_7, MCQ_TX_CREDITS(7) == 0x01F4u);
CHECK(port_ctrl_0, MCQ_PORT_CTRL(0) == 0x0800u);
CHECK(rate_inc_5, MCQ_RATE_INC(5) == 0x08A4u);
CHECK(port_status_31, MCQ_PORT_STATUS(31) == 0x0BECu);

CHECK(class_counter_first, MCQ_CLASS_COUNTER(0, 0, 0) == 0x4000u);
CHECK(class_counter_mid, MCQ_CLASS_COUNTER(1, 2, 3) == 0x4298u);
CHECK(class_counter_last, MCQ_CLASS_COUNTER(31, 7, 7) == 0x7FF8u);
CHECK(port_counter_first, MCQ_PORT_COUNTER(0, 0) == 0x8000u);
CHECK(port_counter_ecc_2, MCQ_PORT_COUNTER(2, MCQ_ECC_CORRECTED) == 0x80B8u);
CHECK(port_counter_last, MCQ_PORT_COUNTER(31, 7) == 0x87F8u);
CHECK(rx_cells, MCQ_RX_CELLS == 0u && MCQ_OQ_POISON_DROPS == 6u && MCQ_FLUSH_DROPS == 5u);
CHECK(port_kinds, MCQ_PROTOCOL_ERRORS == 3u && MCQ_TX_CREDIT_ERRORS == 5u);

CHECK(sched_fields, MCQ_SCHED_CTRL_ITER_BUDGET_MASK == (0x7u << 4) &&
                        MCQ_SCHED_CTRL_MCAST_WEIGHT_MASK == (0xFFu << 8) &&
                        MCQ_SCHED_CTRL_STARTER_MASK == 0x1u);
CHECK(sched_reset,
      ((MCQ_SCHED_CTRL_RESET & MCQ_SCHED_CTRL_ITER_BUDGET_MASK) >> MCQ_SCHED_CTRL_ITER_BUDGET_SHIFT) ==
              4u &&
          ((MCQ_SCHED_CTRL_RESET & MCQ_SCHED_CTRL_MCAST_WEIGHT_MASK) >>
           MCQ_SCHED_CTRL_MCAST_WEIGHT_SHIFT) == 1u &&
          (MCQ_SCHED_CTRL_RESET & MCQ_SCHED_CTRL_STARTER_MASK) == 0u);
CHECK(class_ctrl_fields, MCQ_CLASS_CTRL_LOSSLESS == 0x1u && MCQ_CLASS_CTRL_STRICT == 0x2u &&
                             MCQ_CLASS_CTRL_LEVEL_MASK == (0x7u << MCQ_CLASS_CTRL_LEVEL_SHIFT));
CHECK(admit_reset, ((MCQ_ADMIT_RESET & MCQ_ADMIT_BETA_EXP_MASK) >> MCQ_ADMIT_BETA_EXP_SHIFT) == 1u &&
                       (MCQ_ADMIT_RESET & MCQ_ADMIT_ALPHA_EXP_MASK) == 0u);
CHECK(widths, MCQ_LL_CREDITS_MASK == 0x7FFu && MCQ_OQ_LIMIT_MASK == 0x1FFu &&
                  MCQ_RATE_INC_MASK == 0x1FFFFu && MCQ_PORT_UP_MIN_MASK == 0xFFFFu);
CHECK(resets, MCQ_CLASS_ENABLE_RESET == 0xFFu && MCQ_PORT_UP_MIN_RESET == 64u &&
                  MCQ_QUANTUM_RESET == 1u && MCQ_LL_CREDITS_RESET == 64u &&
                  MCQ_OQ_LIMIT_RESET == 256u && MCQ_TX_CREDITS_RESET == 128u &&
                  MCQ_RATE_INC_RESET == 0x10000u);
CHECK(irq_bits, MCQ_IRQ_PROTOCOL_ERROR == 1u && MCQ_IRQ_TX_CREDIT_ERROR == 2u &&
                    MCQ_IRQ_CONFIG_ERROR == 4u && MCQ_IRQ_ECC_UNCORRECTABLE == 8u &&
                    MCQ_IRQ_ECC_CORRECTED == 16u && MCQ_IRQ_ALL == 0x1Fu);
CHECK(port_status_bits, MCQ_PORT_STATUS_PORT_UP == 1u && MCQ_PORT_STATUS_ENABLED == 2u &&
                            MCQ_PORT_STATUS_DISABLED == 4u);
CHECK(ecc_log_first, MCQ_ECC_LOG_STATUS(0) == 0x0040u && MCQ_ECC_LOG_LOCATION(0) == 0x0044u);
CHECK(ecc_log_last, MCQ_ECC_LOG_STATUS(MCQ_ECC_LOG_OQ_DATA_UNCORRECTABLE) == 0x0068u &&
                        MCQ_ECC_LOG_LOCATION(5) == 0x006Cu && MCQ_ECC_LOG_COUNT == 6u);
CHECK(ecc_log_kinds, MCQ_ECC_LOG_IB_DATA_CORRECTED == 0u && MCQ_ECC_LOG_IB_PTR_UNCORRECTABLE == 3u &&
                         MCQ_ECC_LOG_OQ_DATA_CORRECTED == 4u);
CHECK(ecc_log_status, MCQ_ECC_LOG_STATUS_VALID == 0x1u && MCQ_ECC_LOG_STATUS_OVERFLOW == 0x2u &&
                          MCQ_ECC_LOG_STATUS_PORT_MASK == (0x1Fu << 8));
CHECK(ecc_log_location, MCQ_ECC_LOG_LOCATION_ADDRESS_MASK == 0x3FFu &&
                            MCQ_ECC_LOG_LOCATION_BEAT_MASK == (0x3u << 12) &&
                            MCQ_ECC_LOG_LOCATION_LANE_MASK == (0x7u << 16) &&
                            MCQ_ECC_LOG_LOCATION_SYNDROME_MASK == (0xFFu << 24));
CHECK(reserved, MCQ_RESERVED_FIRST == 0x0070u && MCQ_RESERVED_LAST == 0x00FCu);

int main(void) {
  unsigned errors = 0;
  unsigned seen[0x10000 / 8] = {0};
  uint32_t p;
  uint32_t c;
  uint32_t k;
  uint32_t h;

  /* Every counter at its own word, laid out as port, class and kind fields */
  for (p = 0; p < MCQ_MAP_PORTS; p++) {
    for (c = 0; c < MCQ_NUM_CLASSES; c++) {
      for (k = 0; k < 8; k++) {
        uint32_t addr = mcq_class_counter(p, c, k);
        if (addr != (0x4000u | (p << 9) | (c << 6) | (k << 3)) || seen[addr / 8]++) {
          printf("class counter %u %u %u at 0x%04x\n", (unsigned)p, (unsigned)c, (unsigned)k,
                 (unsigned)addr);
          errors++;
        }
      }
    }
    for (k = 0; k < 8; k++) {
      uint32_t addr = mcq_port_counter(p, k);
      if (addr != (0x8000u | (p << 6) | (k << 3)) || seen[addr / 8]++) {
        printf("port counter %u %u at 0x%04x\n", (unsigned)p, (unsigned)k, (unsigned)addr);
        errors++;
      }
    }
  }

  /* Identity class map at reset */
  for (h = 0; h < MCQ_NUM_CLASSES; h++) {
    if (((MCQ_CLASS_MAP_RESET & MCQ_CLASS_MAP_FIELD_MASK(h)) >> MCQ_CLASS_MAP_SHIFT(h)) != h) {
      printf("class map reset field %u\n", (unsigned)h);
      errors++;
    }
  }

  if (mcq_counter_join(0x89ABCDEFu, 0xFFFF1234u) != 0x123489ABCDEFull) {
    printf("counter join\n");
    errors++;
  }

  if (errors != 0) {
    printf("FAIL csr_header: %u errors\n", errors);
    return 1;
  }
  printf("PASS csr_header\n");
  return 0;
}
