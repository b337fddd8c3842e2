/* Moselle-CIOQ register map: byte addresses, fields and reset values */

#ifndef MCQ_REGS_H
#define MCQ_REGS_H

#include <stdint.h>

/* The address map has room for 32 ports; a build with fewer answers the
 * addresses of the missing ports with an APB error. */
#define MCQ_MAP_PORTS 32u
#define MCQ_NUM_CLASSES 8u

/* Global registers */
#define MCQ_ID 0x0000u
#define MCQ_PARAMS 0x0004u
#define MCQ_CLASS_ENABLE 0x0008u
#define MCQ_SCHED_CTRL 0x000Cu
#define MCQ_PORT_UP_MIN 0x0010u
#define MCQ_CONFIG_STATUS 0x0014u
#define MCQ_IRQ_STATUS 0x0020u
#define MCQ_IRQ_ENABLE 0x0024u

/* Error logs: status and location of log n, n from 0 to 5 */
#define MCQ_ECC_LOG_BASE 0x0040u
#define MCQ_ECC_LOG_STRIDE 0x08u
#define MCQ_ECC_LOG_COUNT 6u
#define MCQ_ECC_LOG_STATUS(n) (MCQ_ECC_LOG_BASE + MCQ_ECC_LOG_STRIDE * (uint32_t)(n))
#define MCQ_ECC_LOG_LOCATION(n) (MCQ_ECC_LOG_STATUS(n) + 0x04u)

#define MCQ_ECC_LOG_IB_DATA_CORRECTED 0u
#define MCQ_ECC_LOG_IB_DATA_UNCORRECTABLE 1u
#define MCQ_ECC_LOG_IB_PTR_CORRECTED 2u
#define MCQ_ECC_LOG_IB_PTR_UNCORRECTABLE 3u
#define MCQ_ECC_LOG_OQ_DATA_CORRECTED 4u
#define MCQ_ECC_LOG_OQ_DATA_UNCORRECTABLE 5u

/* VALID is write 1 to clear and clears the whole log */
#define MCQ_ECC_LOG_STATUS_VALID 0x00000001u
#define MCQ_ECC_LOG_STATUS_OVERFLOW 0x00000002u
#define MCQ_ECC_LOG_STATUS_PORT_SHIFT 8u
#define MCQ_ECC_LOG_STATUS_PORT_MASK 0x00001F00u

#define MCQ_ECC_LOG_LOCATION_ADDRESS_SHIFT 0u
#define MCQ_ECC_LOG_LOCATION_ADDRESS_MASK 0x000003FFu
#define MCQ_ECC_LOG_LOCATION_BEAT_SHIFT 12u
#define MCQ_ECC_LOG_LOCATION_BEAT_MASK 0x00003000u
#define MCQ_ECC_LOG_LOCATION_LANE_SHIFT 16u
#define MCQ_ECC_LOG_LOCATION_LANE_MASK 0x00070000u
#define MCQ_ECC_LOG_LOCATION_SYNDROME_SHIFT 24u
#define MCQ_ECC_LOG_LOCATION_SYNDROME_MASK 0xFF000000u

/* BEAT of a pointer error names the pointer RAM */
#define MCQ_ECC_LOG_RAM_FREE_LIST 0u
#define MCQ_ECC_LOG_RAM_LINK 1u

/* Reserved; reads and writes get an APB error */
#define MCQ_RESERVED_FIRST 0x0070u
#define MCQ_RESERVED_LAST 0x00FCu

#define MCQ_ID_VALUE 0x4D435131u

#define MCQ_PARAMS_NUM_PORTS_SHIFT 0u
#define MCQ_PARAMS_NUM_PORTS_MASK 0x000000FFu
#define MCQ_PARAMS_NUM_CLASSES_SHIFT 8u
#define MCQ_PARAMS_NUM_CLASSES_MASK 0x0000FF00u
#define MCQ_PARAMS_IB_CELLS_SHIFT 16u
#define MCQ_PARAMS_IB_CELLS_MASK 0xFFFF0000u

#define MCQ_CLASS_ENABLE_MASK 0x000000FFu
#define MCQ_CLASS_ENABLE_RESET 0x000000FFu

#define MCQ_SCHED_CTRL_STARTER_SHIFT 0u
#define MCQ_SCHED_CTRL_STARTER_MASK 0x00000001u
#define MCQ_SCHED_CTRL_STARTER_ROUND_ROBIN 0u
#define MCQ_SCHED_CTRL_STARTER_QUEUE_PROPORTIONAL 1u
#define MCQ_SCHED_CTRL_ITER_BUDGET_SHIFT 4u
#define MCQ_SCHED_CTRL_ITER_BUDGET_MASK 0x00000070u
#define MCQ_SCHED_CTRL_MCAST_WEIGHT_SHIFT 8u
#define MCQ_SCHED_CTRL_MCAST_WEIGHT_MASK 0x0000FF00u
#define MCQ_SCHED_CTRL_RESET 0x00000140u

#define MCQ_PORT_UP_MIN_MASK 0x0000FFFFu
#define MCQ_PORT_UP_MIN_RESET 64u

#define MCQ_CONFIG_STATUS_RESERVE_OVERCOMMIT 0x00000001u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE bits */
#define MCQ_IRQ_PROTOCOL_ERROR 0x00000001u
#define MCQ_IRQ_TX_CREDIT_ERROR 0x00000002u
#define MCQ_IRQ_CONFIG_ERROR 0x00000004u
#define MCQ_IRQ_ECC_UNCORRECTABLE 0x00000008u
#define MCQ_IRQ_ECC_CORRECTED 0x00000010u
#define MCQ_IRQ_ALL 0x0000001Fu
#define MCQ_IRQ_ENABLE_RESET 0u

/* Class registers, class c from 0 to 7 */
#define MCQ_CLASS_BASE 0x0100u
#define MCQ_CLASS_STRIDE 0x20u
#define MCQ_CLASS_REG(c, offset) (MCQ_CLASS_BASE + MCQ_CLASS_STRIDE * (uint32_t)(c) + (offset))
#define MCQ_CLASS_CTRL(c) MCQ_CLASS_REG(c, 0x00u)
#define MCQ_QUANTUM(c) MCQ_CLASS_REG(c, 0x04u)
#define MCQ_ADMIT(c) MCQ_CLASS_REG(c, 0x08u)
#define MCQ_LL_CREDITS(c) MCQ_CLASS_REG(c, 0x0Cu)
#define MCQ_OQ_LIMIT(c) MCQ_CLASS_REG(c, 0x10u)
#define MCQ_TX_CREDITS(c) MCQ_CLASS_REG(c, 0x14u)

#define MCQ_CLASS_CTRL_LOSSLESS 0x00000001u
#define MCQ_CLASS_CTRL_STRICT 0x00000002u
#define MCQ_CLASS_CTRL_LEVEL_SHIFT 4u
#define MCQ_CLASS_CTRL_LEVEL_MASK 0x00000070u
#define MCQ_CLASS_CTRL_RESET 0u

#define MCQ_QUANTUM_MASK 0x0000FFFFu
#define MCQ_QUANTUM_RESET 1u

/* Both exponents are 4-bit two's complement */
#define MCQ_ADMIT_ALPHA_EXP_SHIFT 0u
#define MCQ_ADMIT_ALPHA_EXP_MASK 0x0000000Fu
#define MCQ_ADMIT_BETA_EXP_SHIFT 4u
#define MCQ_ADMIT_BETA_EXP_MASK 0x000000F0u
#define MCQ_ADMIT_RESET 0x00000010u

#define MCQ_LL_CREDITS_MASK 0x000007FFu
#define MCQ_LL_CREDITS_RESET 64u

#define MCQ_OQ_LIMIT_MASK 0x000001FFu
#define MCQ_OQ_LIMIT_RESET 256u

#define MCQ_TX_CREDITS_MASK 0x0000FFFFu
#define MCQ_TX_CREDITS_RESET 128u

/* Port registers, port p below NUM_PORTS */
#define MCQ_PORT_BASE 0x0800u
#define MCQ_PORT_STRIDE 0x20u
#define MCQ_PORT_REG(p, offset) (MCQ_PORT_BASE + MCQ_PORT_STRIDE * (uint32_t)(p) + (offset))
#define MCQ_PORT_CTRL(p) MCQ_PORT_REG(p, 0x00u)
#define MCQ_RATE_INC(p) MCQ_PORT_REG(p, 0x04u)
#define MCQ_CLASS_MAP(p) MCQ_PORT_REG(p, 0x08u)
#define MCQ_PORT_STATUS(p) MCQ_PORT_REG(p, 0x0Cu)

#define MCQ_PORT_CTRL_ENABLE 0x00000001u
#define MCQ_PORT_CTRL_RESET 0u

/* Pacer increment in 1/65536 cell per cycle; 0x10000 sets no limit */
#define MCQ_RATE_INC_MASK 0x0001FFFFu
#define MCQ_RATE_INC_RESET 0x00010000u

/* Mapped class of header class h in bits [3h+2:3h] */
#define MCQ_CLASS_MAP_SHIFT(h) (3u * (uint32_t)(h))
#define MCQ_CLASS_MAP_FIELD_MASK(h) (0x7u << MCQ_CLASS_MAP_SHIFT(h))
#define MCQ_CLASS_MAP_MASK 0x00FFFFFFu
#define MCQ_CLASS_MAP_RESET 0x00FAC688u

#define MCQ_PORT_STATUS_PORT_UP 0x00000001u
#define MCQ_PORT_STATUS_ENABLED 0x00000002u
#define MCQ_PORT_STATUS_DISABLED 0x00000004u

/* Counters are 48 bits and take eight bytes. Read the low word first: that
 * read copies bits [47:32] into a holding register, which a read of any high
 * word then returns in bits [15:0]. */
#define MCQ_COUNTER_BITS 48u
#define MCQ_COUNTER_HIGH_OFFSET 4u
#define MCQ_COUNTER_HIGH_MASK 0x0000FFFFu

/* Counter kinds of a port and class */
#define MCQ_RX_CELLS 0u
#define MCQ_TX_CELLS 1u
#define MCQ_CONGESTION_DROPS 2u
#define MCQ_NODEST_DROPS 3u
#define MCQ_QUARANTINE_DROPS 4u
#define MCQ_FLUSH_DROPS 5u
#define MCQ_OQ_POISON_DROPS 6u

/* Counter kinds of a port */
#define MCQ_CRC_ERRORS 0u
#define MCQ_FRAMING_ERRORS 1u
#define MCQ_CLASS_ERRORS 2u
#define MCQ_PROTOCOL_ERRORS 3u
#define MCQ_DISABLED_DROPS 4u
#define MCQ_TX_CREDIT_ERRORS 5u
#define MCQ_EGRESS_POISON_DROPS 6u
#define MCQ_ECC_CORRECTED 7u

#define MCQ_CLASS_COUNTER_BASE 0x4000u
#define MCQ_PORT_COUNTER_BASE 0x8000u

/* Low-word address of counter k of port p and class c */
#define MCQ_CLASS_COUNTER(p, c, k)                                                        \
  (MCQ_CLASS_COUNTER_BASE +                                                               \
   8u * (64u * (uint32_t)(p) + 8u * (uint32_t)(c) + (uint32_t)(k)))

/* Low-word address of counter k of port p */
#define MCQ_PORT_COUNTER(p, k) (MCQ_PORT_COUNTER_BASE + 8u * (8u * (uint32_t)(p) + (uint32_t)(k)))

static inline uint32_t mcq_class_counter(uint32_t port, uint32_t tclass, uint32_t kind) {
  return MCQ_CLASS_COUNTER(port, tclass, kind);
}

static inline uint32_t mcq_port_counter(uint32_t port, uint32_t kind) {
  return MCQ_PORT_COUNTER(port, kind);
}

/* A counter from its low word and the high word read after it */
static inline uint64_t mcq_counter_join(uint32_t low, uint32_t high) {
  return ((uint64_t)(high & MCQ_COUNTER_HIGH_MASK) << 32) | (uint64_t)low;
}

#endif /* MCQ_REGS_H */
