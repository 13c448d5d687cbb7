/* Iolite-FTL register map */

#ifndef IOL_REGS_H
#define IOL_REGS_H

#include <stdint.h>

#define IOL_REG_ID 0x000u
#define IOL_REG_VERSION 0x004u
#define IOL_REG_CTRL 0x008u
#define IOL_REG_STATUS 0x00Cu
#define IOL_REG_IRQ_STATUS 0x010u
#define IOL_REG_IRQ_ENABLE 0x014u
#define IOL_REG_FRAME_BUDGET 0x020u
#define IOL_REG_FRAME_HIGH 0x024u
#define IOL_REG_LINE_BUDGET 0x028u
#define IOL_REG_LINE_HIGH 0x02Cu
#define IOL_REG_GC_LOW 0x040u
#define IOL_REG_GC_HIGH 0x044u
#define IOL_REG_GC_RESERVE 0x048u
#define IOL_REG_WEAR_DELTA 0x04Cu
#define IOL_REG_MIN_RUN 0x050u
#define IOL_REG_RETRY_LIMIT 0x054u
#define IOL_REG_CKPT_RATE 0x058u
#define IOL_REG_BASE_L2P 0x060u
#define IOL_REG_BASE_P2L 0x064u
#define IOL_REG_BASE_CACHE 0x068u
#define IOL_REG_BASE_STAGING 0x06Cu
#define IOL_REG_BASE_JOURNAL 0x070u
#define IOL_REG_BASE_POISON 0x074u
#define IOL_REG_BASE_SEQ 0x078u
#define IOL_REG_DIRTY_FRAMES 0x080u
#define IOL_REG_DIRTY_LINES 0x084u
#define IOL_REG_FREE_BLOCKS 0x088u
#define IOL_REG_LOGICAL_FRAMES 0x08Cu
#define IOL_REG_GEOMETRY 0x090u
#define IOL_REG_CACHE_GEOMETRY 0x094u
#define IOL_REG_BLOCK_SELECT 0x098u
#define IOL_REG_BLOCK_INFO 0x09Cu
#define IOL_REG_RECOVERY_STATUS 0x0B0u
#define IOL_REG_RECOVERY_CYCLES 0x0B4u
#define IOL_REG_GC_BLOCKS 0x0C0u
#define IOL_REG_GC_FRAMES 0x0C4u
#define IOL_REG_HOST_FRAMES 0x0C8u
#define IOL_REG_ERRLOG_STATUS 0x100u
#define IOL_REG_ERRLOG_ENTRY 0x104u
#define IOL_REG_ERRLOG_INFO 0x108u
#define IOL_REG_ERRLOG_POP 0x10Cu
#define IOL_REG_HIST_CTRL 0x200u
#define IOL_REG_HIST_MAX 0x210u
#define IOL_REG_HIST_BASE 0x400u

/* Histogram addresses for a path and bin */
#define IOL_HIST_MAX(path) (IOL_REG_HIST_MAX + 4u * (path))
#define IOL_HIST_BIN(path, bin) (IOL_REG_HIST_BASE + 64u * (path) + 4u * (bin))

/* Values and fields */
#define IOL_ID_VALUE 0x494F4C31u
#define IOL_CTRL_GC_ENABLE (1u << 0)
#define IOL_CTRL_GC_COST_BENEFIT (1u << 1)
#define IOL_CTRL_WEAR_LEVEL (1u << 2)
#define IOL_STATUS_HOST_OPEN (1u << 0)
#define IOL_STATUS_MAP_READY (1u << 1)
#define IOL_STATUS_POWER_FAIL (1u << 2)
#define IOL_STATUS_FLUSH_ACK (1u << 3)
#define IOL_IRQ_ERRLOG (1u << 0)
#define IOL_IRQ_ERRLOG_OVERFLOW (1u << 1)
#define IOL_IRQ_DRAIN_DONE (1u << 2)
#define IOL_IRQ_BLOCK_RETIRED (1u << 3)
#define IOL_IRQ_POWER_ERROR (1u << 4)
#define IOL_IRQ_RESERVE (1u << 5)
#define IOL_IRQ_UNCORRECTABLE (1u << 6)
#define IOL_IRQ_FLUSH_DONE (1u << 7)
#define IOL_IRQ_ALL 0xFFu
#define IOL_HIST_CTRL_SNAPSHOT (1u << 0)
#define IOL_HIST_CTRL_FREEZE (1u << 1)
#define IOL_ERRLOG_COUNT(status) ((status) & 0x1Fu)
#define IOL_ERRLOG_OVERFLOW(status) (((status) >> 8) & 1u)
#define IOL_ERRLOG_CODE(entry) ((entry) & 0xFu)
#define IOL_ERRLOG_SOURCE(entry) (((entry) >> 4) & 0xFu)
#define IOL_BLOCK_INFO_VALID(info) ((info) & 0xFFFFu)
#define IOL_BLOCK_INFO_STATE(info) (((info) >> 16) & 0xFu)

/* Field masks of the read-write and region base registers; other bits read zero */
#define IOL_CTRL_MASK 0x00000007u
#define IOL_IRQ_ENABLE_MASK 0x000000FFu
#define IOL_FRAME_BUDGET_MASK 0x0000FFFFu
#define IOL_FRAME_HIGH_MASK 0x0000FFFFu
#define IOL_LINE_BUDGET_MASK 0x003FFFFFu
#define IOL_LINE_HIGH_MASK 0x003FFFFFu
#define IOL_GC_LOW_MASK 0x00000FFFu
#define IOL_GC_HIGH_MASK 0x00000FFFu
#define IOL_GC_RESERVE_MASK 0x00000FFFu
#define IOL_WEAR_DELTA_MASK 0x0000FFFFu
#define IOL_MIN_RUN_MASK 0x0000FFFFu
#define IOL_RETRY_LIMIT_MASK 0x00000007u
#define IOL_CKPT_RATE_MASK 0x0000FFFFu
#define IOL_BASE_MASK 0x003FFFFFu
#define IOL_BLOCK_SELECT_MASK 0x00007FFFu
#define IOL_BLOCK_SELECT(die, block) ((((uint32_t)(die) & 0xFu) << 11) | ((uint32_t)(block) & 0x7FFu))
#define IOL_BLOCK_SELECT_DIE(select) (((select) >> 11) & 0xFu)
#define IOL_BLOCK_SELECT_BLOCK(select) ((select) & 0x7FFu)
#define IOL_HIST_CTRL_MASK IOL_HIST_CTRL_FREEZE

/* Recovery states */
enum iol_recovery_state {
  IOL_RECOVERY_NONE = 0,
  IOL_RECOVERY_RUNNING = 1,
  IOL_RECOVERY_RECOVERED = 2,
  IOL_RECOVERY_FORMATTED = 3,
  IOL_RECOVERY_ERROR = 4
};

/* Histogram paths */
enum iol_hist_path {
  IOL_HIST_READ_HIT = 0,
  IOL_HIST_READ_MISS = 1,
  IOL_HIST_WRITE = 2,
  IOL_HIST_NAND_READ = 3
};
#define IOL_HIST_PATHS 4u
#define IOL_HIST_BINS 16u

/* Error codes */
enum iol_error_code {
  IOL_ERR_UNCORRECTABLE = 1,
  IOL_ERR_RETRY_OK = 2,
  IOL_ERR_PROGRAM_FAIL = 3,
  IOL_ERR_ERASE_FAIL = 4,
  IOL_ERR_CRC = 5,
  IOL_ERR_STALE = 6,
  IOL_ERR_HOST_SLVERR = 7,
  IOL_ERR_HOST_DECERR = 8,
  IOL_ERR_DRAM_RESPONSE = 9
};

/* Error log sources */
enum iol_error_source {
  IOL_SRC_HOST = 1,
  IOL_SRC_MISS = 2,
  IOL_SRC_SCHEDULER = 3,
  IOL_SRC_PAGE_WRITER = 4,
  IOL_SRC_BLOCK = 5,
  IOL_SRC_MAPPING = 6,
  IOL_SRC_DRAM = 7,
  IOL_SRC_POWER = 8
};

/* Largest line budget for a frame budget d and a program time in cycles, zero when none fits */
static inline uint32_t iol_line_budget_max(uint32_t d, uint32_t t_prog) {
  uint64_t window = (((uint64_t)d + 127u) / 128u + 1u) * t_prog + 3000u;
  uint64_t pairs = window / 1040u;
  if (pairs < 2u) return 0u;
  return (uint32_t)(56u * (8u * (pairs - 1u) - 1u));
}

/* Histogram bin of a latency in cycles */
static inline uint32_t iol_hist_bin(uint32_t cycles) {
  uint32_t bin = 0;
  while (bin < 15u && cycles >= (16u << bin)) ++bin;
  return bin;
}

/* Write amplification as a ratio of two counters, zero before the first host frame */
static inline double iol_write_amplification(uint32_t gc_frames, uint32_t host_frames) {
  return host_frames ? ((double)gc_frames + (double)host_frames) / (double)host_frames : 0.0;
}

#endif
