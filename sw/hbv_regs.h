#ifndef HBV_REGS_H
#define HBV_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define HBV_ID                  0x000u
#define HBV_BUILD               0x004u
#define HBV_CTRL                0x008u
#define HBV_STATUS              0x00Cu
#define HBV_SQ_BASE_LO          0x010u
#define HBV_SQ_BASE_HI          0x014u
#define HBV_SQ_HEAD             0x018u
#define HBV_SQ_TAIL             0x01Cu
#define HBV_CQ_BASE_LO          0x020u
#define HBV_CQ_BASE_HI          0x024u
#define HBV_CQ_TAIL             0x028u
#define HBV_CQ_HEAD             0x02Cu
#define HBV_ABORT               0x030u
#define HBV_RESTART             0x034u
#define HBV_IRQ_STATUS          0x040u
#define HBV_IRQ_ENABLE          0x044u
#define HBV_IRQ_COALESCE        0x048u
#define HBV_STICKY              0x050u
#define HBV_ERRLOG              0x060u
#define HBV_ERRLOG_COUNT        0x064u
#define HBV_CONST_CTRL          0x080u
#define HBV_CONST_INDEX         0x084u
#define HBV_CONST_DATA          0x088u
#define HBV_DST_STAGE_LEN       0x090u
#define HBV_DST_STAGE_DATA      0x094u
#define HBV_DST_COMMIT          0x098u
#define HBV_DST_VALID           0x09Cu
#define HBV_PERF_CYCLES_LO      0x0C0u
#define HBV_PERF_CYCLES_HI      0x0C4u
#define HBV_PERF_MUL_ISSUES_LO  0x0C8u
#define HBV_PERF_MUL_ISSUES_HI  0x0CCu
#define HBV_PERF_LIN_ISSUES_LO  0x0D0u
#define HBV_PERF_LIN_ISSUES_HI  0x0D4u
#define HBV_PERF_COMPLETIONS_LO 0x0D8u
#define HBV_PERF_COMPLETIONS_HI 0x0DCu
#define HBV_DRBG_SEED0          0x100u
#define HBV_DRBG_SEED1          0x104u
#define HBV_DRBG_SEED2          0x108u
#define HBV_DRBG_SEED3          0x10Cu
#define HBV_DRBG_SEED4          0x110u
#define HBV_DRBG_SEED5          0x114u
#define HBV_DRBG_SEED6          0x118u
#define HBV_DRBG_SEED7          0x11Cu
#define HBV_DRBG_SEED8          0x120u
#define HBV_DRBG_SEED9          0x124u
#define HBV_DRBG_SEED10         0x128u
#define HBV_DRBG_SEED11         0x12Cu
#define HBV_DRBG_CTRL           0x130u
#define HBV_DRBG_STATUS         0x134u
#define HBV_DRBG_INTERVAL       0x138u

/* FIELDS */
#define HBV_ID_VALUE 0x48424C53u

#define HBV_BUILD_CONTEXTS_MASK       0xFFu
#define HBV_BUILD_HAS_PAIRING         (1u << 8)
#define HBV_BUILD_HAS_G1              (1u << 9)
#define HBV_BUILD_VERSION_MINOR_MASK  0xFFu
#define HBV_BUILD_VERSION_MINOR_SHIFT 16u
#define HBV_BUILD_VERSION_MAJOR_MASK  0xFFu
#define HBV_BUILD_VERSION_MAJOR_SHIFT 24u

#define HBV_VERSION_MAJOR 1u
#define HBV_VERSION_MINOR 2u

#define HBV_CTRL_ENABLE (1u << 0)
#define HBV_CTRL_DRAIN  (1u << 1)

#define HBV_STATUS_IDLE         (1u << 0)
#define HBV_STATUS_SQ_STOPPED   (1u << 1)
#define HBV_STATUS_CQ_STOPPED   (1u << 2)
#define HBV_STATUS_CONST_LOCKED (1u << 3)
#define HBV_STATUS_BUS_IDLE     (1u << 4)

#define HBV_RING_ENTRIES   256u
#define HBV_RING_INDEX_MASK 0xFFu
#define HBV_SQ_BASE_ALIGN  64u
#define HBV_CQ_BASE_ALIGN  16u

#define HBV_ABORT_TAG_MASK 0xFFu

#define HBV_RESTART_SQ (1u << 0)
#define HBV_RESTART_CQ (1u << 1)

#define HBV_IRQ_COMPLETION (1u << 0)
#define HBV_IRQ_ERROR      (1u << 1)

#define HBV_IRQ_COALESCE_COUNT_MASK  0xFFu
#define HBV_IRQ_COALESCE_COUNT_SHIFT 0
#define HBV_IRQ_COALESCE_TIMER_MASK  0xFFFFu
#define HBV_IRQ_COALESCE_TIMER_SHIFT 16
#define HBV_IRQ_COALESCE_VALUE(count, timer) \
  ((((uint32_t)(timer) & HBV_IRQ_COALESCE_TIMER_MASK) << HBV_IRQ_COALESCE_TIMER_SHIFT) | \
   ((uint32_t)(count) & HBV_IRQ_COALESCE_COUNT_MASK))

#define HBV_STICKY_UNLOCK_REFUSED      (1u << 0)
#define HBV_STICKY_CONST_WRITE_REFUSED (1u << 1)
#define HBV_STICKY_DST_COMMIT_REFUSED  (1u << 2)
#define HBV_STICKY_SQ_FETCH_ERROR      (1u << 3)
#define HBV_STICKY_CQ_WRITE_ERROR      (1u << 4)
#define HBV_STICKY_ERRLOG_OVERFLOW     (1u << 5)
#define HBV_STICKY_ABORT_UNKNOWN_TAG   (1u << 6)
#define HBV_STICKY_DRBG_REFUSED         (1u << 7)
#define HBV_STICKY_DRBG_RESEED_REQUIRED (1u << 8)
#define HBV_STICKY_DRBG_SELFTEST_FAILED (1u << 9)

#define HBV_ERRLOG_VALID        (1u << 31)
#define HBV_ERRLOG_CODE(entry)  (((uint32_t)(entry) >> 24) & 0x7Fu)
#define HBV_ERRLOG_INFO(entry)  ((uint32_t)(entry) & 0xFFFFFFu)
#define HBV_ERRLOG_DEPTH        16u

#define HBV_CONST_CTRL_LOCK        (1u << 0)
#define HBV_CONST_CTRL_G2_COMPLETE (1u << 1)
#define HBV_CONST_CTRL_G1_COMPLETE (1u << 2)
#define HBV_CONST_INDEX_MASK       0xFFu
#define HBV_CONST_LOADED_FIRST     64u
#define HBV_CONST_LOADED_LAST      191u
#define HBV_CONST_G2_FIRST         64u
#define HBV_CONST_G2_LAST          99u
#define HBV_CONST_G1_FIRST         128u
#define HBV_CONST_G1_LAST          184u
#define HBV_CONST_WORDS            12u

#define HBV_DST_SLOTS       8u
#define HBV_DST_MAX_BYTES   255u
#define HBV_DST_COMMIT_MASK 0x7u

#define HBV_DRBG_SEED_WORDS    12u
#define HBV_DRBG_ENTROPY_WORDS 8u

#define HBV_DRBG_CTRL_COMMAND_MASK   0x3u
#define HBV_DRBG_CTRL_INSTANTIATE    1u
#define HBV_DRBG_CTRL_RESEED         2u
#define HBV_DRBG_CTRL_UNINSTANTIATE  3u

#define HBV_DRBG_STATUS_INSTANTIATED       (1u << 0)
#define HBV_DRBG_STATUS_BUSY               (1u << 1)
#define HBV_DRBG_STATUS_RESEED_REQUIRED    (1u << 2)
#define HBV_DRBG_STATUS_SELFTEST_FAILED    (1u << 3)
#define HBV_DRBG_STATUS_SEED_WRITTEN_MASK  0xFFFu
#define HBV_DRBG_STATUS_SEED_WRITTEN_SHIFT 16u

#define HBV_DRBG_INTERVAL_RESET 0xFFFFFFFFu

/* ERROR LOG CODES */
#define HBV_LOG_UNLOCK_REFUSED      1u
#define HBV_LOG_CONST_WRITE_REFUSED 2u
#define HBV_LOG_DST_COMMIT_REFUSED  3u
#define HBV_LOG_SQ_FETCH_ERROR      4u
#define HBV_LOG_CQ_WRITE_ERROR      5u
#define HBV_LOG_ABORT_UNKNOWN_TAG   7u
#define HBV_LOG_DRBG_REFUSED          8u
#define HBV_LOG_DRBG_RESEED_REQUIRED  9u
#define HBV_LOG_DRBG_SELFTEST_FAILED  10u

/* OPCODES AND KEY FORMATS */
#define HBV_OP_HASH_G2     0x01u
#define HBV_OP_VERIFY_FAST 0x02u
#define HBV_OP_VERIFY_AGG  0x03u
#define HBV_OP_CHECK_G1    0x04u
#define HBV_OP_CHECK_G2    0x05u
#define HBV_OP_HASH_G1     0x06u
#define HBV_OP_VERIFY_BATCH 0x07u

#define HBV_KFMT_COMPRESSED     0u
#define HBV_KFMT_AFFINE_TRUSTED 1u

/* COMPLETION STATUS */
#define HBV_ST_OK               0u
#define HBV_ST_INVALID          1u
#define HBV_ST_BAD_FLAGS        2u
#define HBV_ST_X_OUT_OF_RANGE   3u
#define HBV_ST_NOT_ON_CURVE     4u
#define HBV_ST_NOT_IN_SUBGROUP  5u
#define HBV_ST_INFINITY         6u
#define HBV_ST_BAD_LENGTH       7u
#define HBV_ST_BAD_DST          8u
#define HBV_ST_BUS_ERROR        9u
#define HBV_ST_ABORTED          10u
#define HBV_ST_NO_CONSTANTS     11u
#define HBV_ST_NO_SEED          12u

/* MEMORY STRUCTURES */
/* The block reads and writes these little-endian, so the layouts hold on a little-endian host. */
struct hbv_desc {
  uint8_t  opcode;
  uint8_t  tag;
  uint8_t  kfmt;
  uint8_t  dst_slot;
  uint16_t count;
  uint16_t msg_len;
  uint64_t msg_addr;
  uint64_t key_addr;
  uint64_t sig_addr;
  uint64_t out_addr;
  uint8_t  reserved[24];
};

struct hbv_cpl {
  uint8_t tag;
  uint8_t status;
  uint8_t reserved0[2];
  uint8_t ring_index;
  uint8_t reserved1[11];
};

struct hbv_pair_rec {
  uint64_t key_addr;
  uint64_t msg_addr;
  uint16_t msg_len;
  uint8_t  reserved[14];
};

struct hbv_batch_rec {
  uint64_t key_addr;
  uint64_t msg_addr;
  uint16_t msg_len;
  uint8_t  reserved[6];
  uint64_t sig_addr;
};

_Static_assert(sizeof(struct hbv_desc) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct hbv_cpl) == 16, "completion is 16 bytes");
_Static_assert(sizeof(struct hbv_pair_rec) == 32, "pair record is 32 bytes");
_Static_assert(sizeof(struct hbv_batch_rec) == 32, "batch record is 32 bytes");

#endif
