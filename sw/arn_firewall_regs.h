/* Arnsberg-FW register map */

#ifndef ARN_FIREWALL_REGS_H
#define ARN_FIREWALL_REGS_H

#include <stdint.h>

/* Masks are given in place, so a field reads as (value & MASK) >> SHIFT. */

/* Block sizes */
#define ARN_NUM_PORTS 4u
#define ARN_LOG_DEPTH 2048u
#define ARN_LOG_ENTRY_WORDS 6u
#define ARN_NUM_VIOL_REASONS 10u
#define ARN_NUM_STATS 7u
#define ARN_PARTITION_MASK_WORDS 8u
#define ARN_MAX_REGULATORS 16u

/* Control and status */
#define ARN_REG_ID 0x0000u
#define ARN_ID_VALUE 0x41524E01u

#define ARN_REG_PARAMS 0x0004u
#define ARN_PARAMS_REGIONS_SHIFT 0u
#define ARN_PARAMS_REGIONS_MASK 0x0000FFFFu
#define ARN_PARAMS_PORTS_SHIFT 16u
#define ARN_PARAMS_PORTS_MASK 0x000F0000u
#define ARN_PARAMS_WINDOWS_SHIFT 20u
#define ARN_PARAMS_WINDOWS_MASK 0x0FF00000u
/* The field holds the regulators per port less one. */
#define ARN_PARAMS_REGULATORS_SHIFT 28u
#define ARN_PARAMS_REGULATORS_MASK 0xF0000000u

#define ARN_REG_IRQ_STATUS 0x0010u
#define ARN_REG_IRQ_ENABLE 0x0014u
#define ARN_IRQ_THRESHOLD_SHIFT 0u
#define ARN_IRQ_THRESHOLD_MASK 0x00000001u
#define ARN_IRQ_TIMER_SHIFT 1u
#define ARN_IRQ_TIMER_MASK 0x00000002u
#define ARN_IRQ_DROP_SHIFT 2u
#define ARN_IRQ_DROP_MASK 0x00000004u
#define ARN_IRQ_COMMIT_DONE_SHIFT 3u
#define ARN_IRQ_COMMIT_DONE_MASK 0x00000008u
#define ARN_IRQ_ALL_MASK 0x0000000Fu

#define ARN_REG_COMMIT 0x0100u
#define ARN_COMMIT_SHIFT 0u
#define ARN_COMMIT_MASK 0x00000001u

#define ARN_REG_TABLE_STATUS 0x0104u
#define ARN_TABLE_STATUS_EPOCH_SHIFT 0u
#define ARN_TABLE_STATUS_EPOCH_MASK 0x00000003u
#define ARN_TABLE_STATUS_PENDING_SHIFT 4u
#define ARN_TABLE_STATUS_PENDING_MASK 0x00000010u

/* Port identities (shadow) */
#define ARN_IDENT_BASE 0x0400u
#define ARN_IDENT_STRIDE 0x0040u
#define ARN_REG_SOURCE_RANGE(port) (ARN_IDENT_BASE + ARN_IDENT_STRIDE * (uint32_t)(port))
#define ARN_REG_TRANSLATE(port) (ARN_IDENT_BASE + ARN_IDENT_STRIDE * (uint32_t)(port) + 0x04u)
#define ARN_REG_PARTITION_MASK(port, word) \
  (ARN_IDENT_BASE + ARN_IDENT_STRIDE * (uint32_t)(port) + 0x20u + 4u * (uint32_t)(word))

#define ARN_SOURCE_LOW_SHIFT 0u
#define ARN_SOURCE_LOW_MASK 0x00000FFFu
#define ARN_SOURCE_HIGH_SHIFT 16u
#define ARN_SOURCE_HIGH_MASK 0x0FFF0000u

#define ARN_TRANSLATE_ENABLE_SHIFT 0u
#define ARN_TRANSLATE_ENABLE_MASK 0x00000001u

/* Windows (shadow) */
#define ARN_WINDOW_BASE 0x0800u
#define ARN_WINDOW_STRIDE 0x0020u
#define ARN_WINDOW_ADDR(window, offset) \
  (ARN_WINDOW_BASE + ARN_WINDOW_STRIDE * (uint32_t)(window) + (offset))
#define ARN_REG_WINDOW_IN_BASE_LO(window) ARN_WINDOW_ADDR(window, 0x00u)
#define ARN_REG_WINDOW_IN_BASE_HI(window) ARN_WINDOW_ADDR(window, 0x04u)
#define ARN_REG_WINDOW_OUT_BASE_LO(window) ARN_WINDOW_ADDR(window, 0x08u)
#define ARN_REG_WINDOW_OUT_BASE_HI(window) ARN_WINDOW_ADDR(window, 0x0Cu)
#define ARN_REG_WINDOW_ATTR(window) ARN_WINDOW_ADDR(window, 0x10u)

/* The bases use the page masks of the regions. Sizes 41 to 63 act as 40. */
#define ARN_WINDOW_ATTR_ENABLE_SHIFT 0u
#define ARN_WINDOW_ATTR_ENABLE_MASK 0x00000001u
#define ARN_WINDOW_ATTR_SIZE_SHIFT 8u
#define ARN_WINDOW_ATTR_SIZE_MASK 0x00003F00u
#define ARN_WINDOW_ATTR_PARTITION_SHIFT 16u
#define ARN_WINDOW_ATTR_PARTITION_MASK 0x00FF0000u
#define ARN_WINDOW_SIZE_MAX 40u

/* Regions (shadow) */
#define ARN_REGION_BASE 0x1000u
#define ARN_REGION_STRIDE 0x0020u
#define ARN_REGION_ADDR(region, offset) \
  (ARN_REGION_BASE + ARN_REGION_STRIDE * (uint32_t)(region) + (offset))
#define ARN_REG_REGION_BASE_LO(region) ARN_REGION_ADDR(region, 0x00u)
#define ARN_REG_REGION_BASE_HI(region) ARN_REGION_ADDR(region, 0x04u)
#define ARN_REG_REGION_LIMIT_LO(region) ARN_REGION_ADDR(region, 0x08u)
#define ARN_REG_REGION_LIMIT_HI(region) ARN_REGION_ADDR(region, 0x0Cu)
#define ARN_REG_REGION_SOURCE(region) ARN_REGION_ADDR(region, 0x10u)
#define ARN_REG_REGION_ATTR(region) ARN_REGION_ADDR(region, 0x14u)

#define ARN_PAGE_LO_SHIFT 0u
#define ARN_PAGE_LO_MASK 0xFFFFFFFFu
#define ARN_PAGE_HI_SHIFT 0u
#define ARN_PAGE_HI_MASK 0x000000FFu

#define ARN_ATTR_ENABLE_SHIFT 0u
#define ARN_ATTR_ENABLE_MASK 0x00000001u
#define ARN_ATTR_PERM_READ_SHIFT 1u
#define ARN_ATTR_PERM_READ_MASK 0x00000002u
#define ARN_ATTR_PERM_WRITE_SHIFT 2u
#define ARN_ATTR_PERM_WRITE_MASK 0x00000004u
#define ARN_ATTR_PERM_ATOMIC_SHIFT 3u
#define ARN_ATTR_PERM_ATOMIC_MASK 0x00000008u
#define ARN_ATTR_PRIORITY_SHIFT 8u
#define ARN_ATTR_PRIORITY_MASK 0x0000FF00u
#define ARN_ATTR_PARTITION_SHIFT 16u
#define ARN_ATTR_PARTITION_MASK 0x00FF0000u

/* Bandwidth regulators */
#define ARN_REGULATOR_BASE 0x2000u
#define ARN_REGULATOR_PORT_STRIDE 0x0200u
#define ARN_REGULATOR_STRIDE 0x0020u
#define ARN_REGULATOR_ADDR(port, regulator, offset) \
  (ARN_REGULATOR_BASE + ARN_REGULATOR_PORT_STRIDE * (uint32_t)(port) + \
   ARN_REGULATOR_STRIDE * (uint32_t)(regulator) + (offset))
#define ARN_REG_REGULATOR_CONTROL(port, regulator) ARN_REGULATOR_ADDR(port, regulator, 0x00u)
#define ARN_REG_REGULATOR_RATE(port, regulator) ARN_REGULATOR_ADDR(port, regulator, 0x04u)
#define ARN_REG_REGULATOR_BURST(port, regulator) ARN_REGULATOR_ADDR(port, regulator, 0x08u)
#define ARN_REG_REGULATOR_LIMIT(port, regulator) ARN_REGULATOR_ADDR(port, regulator, 0x0Cu)
#define ARN_REG_REGULATOR_LEVEL(port, regulator) ARN_REGULATOR_ADDR(port, regulator, 0x10u)
#define ARN_REG_REGULATOR_OUTSTANDING(port, regulator) ARN_REGULATOR_ADDR(port, regulator, 0x14u)
#define ARN_REG_REGULATOR_REFUSALS(port, regulator) ARN_REGULATOR_ADDR(port, regulator, 0x18u)

/* Word offsets within one regulator */
#define ARN_REGULATOR_CONTROL_WORD 0u
#define ARN_REGULATOR_RATE_WORD 1u
#define ARN_REGULATOR_BURST_WORD 2u
#define ARN_REGULATOR_LIMIT_WORD 3u
#define ARN_REGULATOR_LEVEL_WORD 4u
#define ARN_REGULATOR_OUTSTANDING_WORD 5u
#define ARN_REGULATOR_REFUSALS_WORD 6u

#define ARN_REGULATOR_ENABLE_SHIFT 0u
#define ARN_REGULATOR_ENABLE_MASK 0x00000001u
#define ARN_REGULATOR_PARTITION_SHIFT 8u
#define ARN_REGULATOR_PARTITION_MASK 0x0000FF00u

/* RATE counts 2^-16 beats per cycle. LEVEL holds 14 integer and 16 fraction bits of beats. */
#define ARN_REGULATOR_RATE_SHIFT 0u
#define ARN_REGULATOR_RATE_MASK 0x0001FFFFu
#define ARN_REGULATOR_RATE_FRAC_BITS 16u
#define ARN_REGULATOR_BURST_SHIFT 0u
#define ARN_REGULATOR_BURST_MASK 0x00003FFFu
#define ARN_REGULATOR_LIMIT_SHIFT 0u
#define ARN_REGULATOR_LIMIT_MASK 0x000007FFu
#define ARN_REGULATOR_LEVEL_SHIFT 0u
#define ARN_REGULATOR_LEVEL_MASK 0x3FFFFFFFu
#define ARN_REGULATOR_LEVEL_FRAC_BITS 16u
#define ARN_REGULATOR_OUTSTANDING_SHIFT 0u
#define ARN_REGULATOR_OUTSTANDING_MASK 0x000007FFu
#define ARN_REGULATOR_REFUSALS_SHIFT 0u
#define ARN_REGULATOR_REFUSALS_MASK 0xFFFFFFFFu

/* Reset values, and the smallest BURST that a write may set without PSLVERR */
#define ARN_REGULATOR_BURST_RESET 3u
#define ARN_REGULATOR_LIMIT_RESET 0x400u
#define ARN_REGULATOR_BURST_MIN 3u

/* Violation logger */
#define ARN_REG_LOG_COUNT 0x0200u
#define ARN_LOG_COUNT_SHIFT 0u
#define ARN_LOG_COUNT_MASK 0x00000FFFu

#define ARN_REG_LOG_POP 0x0204u
#define ARN_LOG_POP_SHIFT 0u
#define ARN_LOG_POP_MASK 0x00000001u

#define ARN_REG_LOG_CLEAR 0x0208u
#define ARN_LOG_CLEAR_LOG_SHIFT 0u
#define ARN_LOG_CLEAR_LOG_MASK 0x00000001u
#define ARN_LOG_CLEAR_DROPS_SHIFT 1u
#define ARN_LOG_CLEAR_DROPS_MASK 0x00000002u

/* Words 0 to 3 of an entry are at 0x0210, words 4 and 5 at 0x02A0. */
#define ARN_REG_LOG_ENTRY(word) \
  ((uint32_t)(word) < 4u ? 0x0210u + 4u * (uint32_t)(word) : 0x02A0u + 4u * ((uint32_t)(word) - 4u))

#define ARN_REG_FIRST_STATUS 0x0220u
#define ARN_FIRST_STATUS_VALID_SHIFT 0u
#define ARN_FIRST_STATUS_VALID_MASK 0x00000001u

/* Words 0 to 3 of the first-error entry are at 0x0230, words 4 and 5 at 0x02B0. */
#define ARN_REG_FIRST_ENTRY(word) \
  ((uint32_t)(word) < 4u ? 0x0230u + 4u * (uint32_t)(word) : 0x02B0u + 4u * ((uint32_t)(word) - 4u))

#define ARN_REG_COAL_THRESHOLD 0x0240u
#define ARN_COAL_THRESHOLD_SHIFT 0u
#define ARN_COAL_THRESHOLD_MASK 0x00000FFFu

#define ARN_REG_COAL_TIMER 0x0244u
#define ARN_COAL_TIMER_SHIFT 0u
#define ARN_COAL_TIMER_MASK 0x0000FFFFu

/* Reason n runs from 1 (OPCODE) to 9 (PERMISSION). TRANSLATE has its own register. */
#define ARN_REG_DROP_COUNT(reason) (0x0260u + 4u * ((uint32_t)(reason) - 1u))
#define ARN_REG_DROP_COUNT_TRANSLATE 0x0284u

/* Statistics */
#define ARN_STATS_BASE 0x0300u
#define ARN_STATS_STRIDE 0x0020u
#define ARN_REG_STAT(port, counter) \
  (ARN_STATS_BASE + ARN_STATS_STRIDE * (uint32_t)(port) + 4u * (uint32_t)(counter))

#define ARN_STAT_ACCEPTED 0u
#define ARN_STAT_PERMITTED 1u
#define ARN_STAT_DENIED 2u
#define ARN_STAT_MALFORMED 3u
#define ARN_STAT_FABRIC_ERROR 4u
#define ARN_STAT_RESPONSES 5u
#define ARN_STAT_REFUSED 6u

#define ARN_REG_STATS_CLEAR 0x0380u
#define ARN_STATS_CLEAR_SHIFT 0u
#define ARN_STATS_CLEAR_MASK 0x00000001u

/* Reason codes */
#define ARN_REASON_NONE 0u
#define ARN_REASON_OPCODE 1u
#define ARN_REASON_LENGTH 2u
#define ARN_REASON_ALIGN 3u
#define ARN_REASON_DCOUNT 4u
#define ARN_REASON_SOURCE 5u
#define ARN_REASON_PARTITION 6u
#define ARN_REASON_NO_MATCH 7u
#define ARN_REASON_STRADDLE 8u
#define ARN_REASON_PERMISSION 9u
#define ARN_REASON_SLVERR 10u
#define ARN_REASON_DECERR 11u
#define ARN_REASON_TRANSLATE 12u
#define ARN_REASON_RATE 13u

/* Log entry fields, as bit positions in the 192-bit entry (word k holds bits 32k to 32k+31) */
#define ARN_ENTRY_RTAG_LSB 0u
#define ARN_ENTRY_RTAG_WIDTH 12u
#define ARN_ENTRY_STREAM_LSB 12u
#define ARN_ENTRY_STREAM_WIDTH 6u
#define ARN_ENTRY_REASON_LSB 18u
#define ARN_ENTRY_REASON_WIDTH 4u
#define ARN_ENTRY_REGION_LSB 22u
#define ARN_ENTRY_REGION_WIDTH 7u
#define ARN_ENTRY_REGION_HIT_LSB 29u
#define ARN_ENTRY_REGION_HIT_WIDTH 1u
#define ARN_ENTRY_LENGTH_LSB 30u
#define ARN_ENTRY_LENGTH_WIDTH 9u
#define ARN_ENTRY_ADDR_LSB 39u
#define ARN_ENTRY_ADDR_WIDTH 52u
#define ARN_ENTRY_OPCODE_LSB 91u
#define ARN_ENTRY_OPCODE_WIDTH 4u
#define ARN_ENTRY_PARTITION_LSB 95u
#define ARN_ENTRY_PARTITION_WIDTH 8u
#define ARN_ENTRY_SOURCE_LSB 103u
#define ARN_ENTRY_SOURCE_WIDTH 12u
#define ARN_ENTRY_PORT_LSB 115u
#define ARN_ENTRY_PORT_WIDTH 2u
#define ARN_ENTRY_XLAT_PAGE_LSB 128u
#define ARN_ENTRY_XLAT_PAGE_WIDTH 40u
#define ARN_ENTRY_WINDOW_LSB 168u
#define ARN_ENTRY_WINDOW_WIDTH 6u
#define ARN_ENTRY_WINDOW_HIT_LSB 174u
#define ARN_ENTRY_WINDOW_HIT_WIDTH 1u

/* Translation fields within entry words 4 and 5 */
#define ARN_ENTRY4_XLAT_PAGE_LO_SHIFT 0u
#define ARN_ENTRY4_XLAT_PAGE_LO_MASK 0xFFFFFFFFu
#define ARN_ENTRY5_XLAT_PAGE_HI_SHIFT 0u
#define ARN_ENTRY5_XLAT_PAGE_HI_MASK 0x000000FFu
#define ARN_ENTRY5_WINDOW_SHIFT 8u
#define ARN_ENTRY5_WINDOW_MASK 0x00003F00u
#define ARN_ENTRY5_WINDOW_HIT_SHIFT 14u
#define ARN_ENTRY5_WINDOW_HIT_MASK 0x00004000u

/* Extract one field of an entry read as ARN_LOG_ENTRY_WORDS words, for example
 * arn_entry_field(words, ARN_ENTRY_ADDR_LSB, ARN_ENTRY_ADDR_WIDTH). Fields may cross words. */
static inline uint64_t arn_entry_field(const uint32_t words[], unsigned lsb, unsigned width)
{
  uint64_t value = 0u;
  unsigned bit;

  for (bit = 0u; bit < width; bit++) {
    unsigned position = lsb + bit;
    uint64_t level = (words[position / 32u] >> (position % 32u)) & 1u;
    value |= level << bit;
  }
  return value;
}

#endif
