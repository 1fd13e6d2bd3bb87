/* Domestic-MTC control registers, byte offsets in the APB window */
#ifndef MTC_REGS_H
#define MTC_REGS_H

#define MTC_ID_VALUE 0x4D544301u

/* Identification and status */
#define MTC_ID          0x000u
#define MTC_CTRL        0x004u
#define MTC_STATUS      0x008u
#define MTC_FREE_FRAMES 0x00Cu

#define MTC_CTRL_ENABLE         (1u << 0)
#define MTC_CTRL_MIGRATE_ENABLE (1u << 1)

#define MTC_STATUS_BUSY      (1u << 0)
#define MTC_STATUS_LOG_VALID (1u << 1)
#define MTC_STATUS_JOBS_BUSY (1u << 2)

#define MTC_FREE_FRAMES_MASK 0x03FFFFFFu

/* Commands */
#define MTC_CMD_PAGE   0x010u
#define MTC_CMD        0x014u
#define MTC_CMD_STATUS 0x018u

#define MTC_CMD_PAGE_MASK 0x07FFFFFFu

#define MTC_OP_QUARANTINE 1u
#define MTC_OP_RELEASE    2u
#define MTC_OP_FLUSH      3u
#define MTC_OP_INIT       4u
#define MTC_OP_SAVE       5u
#define MTC_OP_RESTORE    6u

#define MTC_CMD_STATUS_BUSY         (1u << 0)
#define MTC_CMD_STATUS_DONE         (1u << 1)
#define MTC_CMD_STATUS_ERROR        (1u << 2)
#define MTC_CMD_STATUS_OP_SHIFT     4
#define MTC_CMD_STATUS_OP_MASK      (0x7u << MTC_CMD_STATUS_OP_SHIFT)
#define MTC_CMD_STATUS_META_SHIFT   8
#define MTC_CMD_STATUS_META_MASK    (0x7u << MTC_CMD_STATUS_META_SHIFT)
#define MTC_CMD_STATUS_META_OK      0u
#define MTC_CMD_STATUS_META_RETRY   1u
#define MTC_CMD_STATUS_META_FAILED  3u

/* Interrupts */
#define MTC_IRQ_STATUS 0x020u
#define MTC_IRQ_ENABLE 0x024u

#define MTC_IRQ_META_CORR    (1u << 0)
#define MTC_IRQ_META_UNCORR  (1u << 1)
#define MTC_IRQ_CRC          (1u << 2)
#define MTC_IRQ_FMT          (1u << 3)
#define MTC_IRQ_NEAR_SLVERR  (1u << 4)
#define MTC_IRQ_FAR_SLVERR   (1u << 5)
#define MTC_IRQ_ALLOC        (1u << 6)
#define MTC_IRQ_TIMEOUT      (1u << 7)
#define MTC_IRQ_CAPACITY     (1u << 8)
#define MTC_IRQ_RETIRED      (1u << 9)
#define MTC_IRQ_LOG_OVERFLOW (1u << 10)
#define MTC_IRQ_CMD_DONE     (1u << 11)
#define MTC_IRQ_ALL          0x00000FFFu

/* Error log */
#define MTC_LOG_HEAD     0x030u
#define MTC_LOG_PAGE     0x034u
#define MTC_LOG_SYNDROME 0x038u
#define MTC_LOG_POP      0x03Cu
#define MTC_LOG_OVERFLOW 0x040u

#define MTC_LOG_HEAD_CODE_MASK    0x0000001Fu
#define MTC_LOG_HEAD_SOURCE_SHIFT 5
#define MTC_LOG_HEAD_SOURCE_MASK  (0x3u << MTC_LOG_HEAD_SOURCE_SHIFT)
#define MTC_LOG_HEAD_QUARANTINED  (1u << 7)
#define MTC_LOG_HEAD_COUNT_SHIFT  8
#define MTC_LOG_HEAD_COUNT_MASK   (0x7Fu << MTC_LOG_HEAD_COUNT_SHIFT)
#define MTC_LOG_HEAD_VALID        (1u << 31)
#define MTC_LOG_PAGE_MASK         0x07FFFFFFu
/* Log size of the shipped block. A build with another ErrLogEntries must
   override it. */
#ifndef MTC_LOG_ENTRIES
#define MTC_LOG_ENTRIES           64u
#endif

#define MTC_SRC_HOST    0u
#define MTC_SRC_META    1u
#define MTC_SRC_MIGRATE 2u
#define MTC_SRC_ALLOC   3u

/* Error codes, as in mtc_pkg::err_code_e */
#define MTC_ERR_NONE             0u
#define MTC_ERR_META_CORRECTED   1u
#define MTC_ERR_META_UNCORRECTED 2u
#define MTC_ERR_META_RANGE       3u
#define MTC_ERR_META_FILL_SLVERR 4u
#define MTC_ERR_META_WB_SLVERR   5u
#define MTC_ERR_CRC              6u
#define MTC_ERR_FMT_ZERO_OFFSET  7u
#define MTC_ERR_FMT_OFFSET_RANGE 8u
#define MTC_ERR_FMT_LITERAL_OVER 9u
#define MTC_ERR_FMT_MATCH_OVER   10u
#define MTC_ERR_FMT_INPUT_OVER   11u
#define MTC_ERR_FMT_END_RULE     12u
#define MTC_ERR_FMT_SHORT        13u
#define MTC_ERR_FAR_SLVERR       14u
#define MTC_ERR_NEAR_SLVERR      15u
#define MTC_ERR_JOB_TIMEOUT      16u
#define MTC_ERR_ALLOC_DOUBLE_FREE 17u
#define MTC_ERR_ALLOC_DOUBLE_USE 18u
#define MTC_ERR_ALLOC_RANGE      19u
#define MTC_ERR_CAPACITY         20u
#define MTC_ERR_RETIRED          21u
#define MTC_ERR_HOST_NEAR_SLVERR 22u
/* 23 is reserved */

/* Layout, writable only while the block is disabled */
#define MTC_PAGE_COUNT     0x080u
#define MTC_TABLE_BASE_LO  0x084u
#define MTC_TABLE_BASE_HI  0x088u
#define MTC_FRAME_BASE_LO  0x08Cu
#define MTC_FRAME_BASE_HI  0x090u
#define MTC_FRAME_COUNT    0x094u
#define MTC_RING_BASE_LO   0x098u
#define MTC_RING_BASE_HI   0x09Cu
#define MTC_BITMAP_BASE_LO 0x0A0u
#define MTC_BITMAP_BASE_HI 0x0A4u

/* Far size classes 1 to 7 */
#define MTC_CLASS_SECTOR_BASE(c) (0x0C0u + 8u * (unsigned)(c))
#define MTC_CLASS_SLOT_COUNT(c)  (0x0C4u + 8u * (unsigned)(c))

#define MTC_PAGE_COUNT_MASK   0x0FFFFFFFu
#define MTC_TABLE_BASE_LO_MASK  0xFFFFFFF0u
#define MTC_FRAME_BASE_LO_MASK  0xFFFFF000u
#define MTC_RING_BASE_LO_MASK   0xFFFFFFC0u
#define MTC_BITMAP_BASE_LO_MASK 0xFFFFFFC0u
#define MTC_BASE_HI_MASK      0x0000001Fu
#define MTC_FRAME_COUNT_MASK  0x03FFFFFFu
#define MTC_SECTOR_BASE_MASK  0x1FFFFFFFu
#define MTC_SLOT_COUNT_MASK   0x3FFFFFFFu

/* Policy */
#define MTC_LOW_WATERMARK      0x100u
#define MTC_HIGH_WATERMARK     0x104u
#define MTC_BW_BYTES           0x108u
#define MTC_BW_BURST           0x10Cu
#define MTC_WRITE_WAIT_TIMEOUT 0x110u
#define MTC_JOB_TIMEOUT        0x114u
#define MTC_RETRY_BACKSTOP     0x118u
#define MTC_SWEEP_START        0x11Cu
#define MTC_SWEEP_INTERVAL     0x120u

#define MTC_BW_BYTES_RESET           0x00001000u
#define MTC_BW_BURST_RESET           0x00004000u
#define MTC_WRITE_WAIT_TIMEOUT_RESET 0x00010000u
#define MTC_JOB_TIMEOUT_RESET        0x00001000u
#define MTC_RETRY_BACKSTOP_RESET     0x00000100u
#define MTC_SWEEP_INTERVAL_RESET     0x00000010u

/* Counters, saturating, cleared by any write */
#define MTC_COUNTER(n) (0x200u + 4u * (unsigned)(n))

#define MTC_CNT_META_CORR      0
#define MTC_CNT_META_UNCORR    1
#define MTC_CNT_CRC            2
#define MTC_CNT_FMT            3
#define MTC_CNT_NEAR_SLVERR    4
#define MTC_CNT_FAR_SLVERR     5
#define MTC_CNT_ALLOC_FAULT    6
#define MTC_CNT_JOB_TIMEOUT    7
#define MTC_CNT_CAPACITY       8
#define MTC_CNT_RETIRED        9
#define MTC_CNT_PROMOTION      10
#define MTC_CNT_DEMOTION       11
#define MTC_CNT_ZERO_PAGE      12
#define MTC_CNT_INCOMPRESSIBLE 13
#define MTC_CNT_ABORT          14
#define MTC_CNT_EMPTY_RING     15
#define MTC_CNT_SERVE          16
#define MTC_CNT_PREEMPT        17
#define MTC_COUNTERS           18

/* Allocator save area at the ring base: 16 bytes per class, class c at 16 c */
#define MTC_SAVE_HEAD  0x0u
#define MTC_SAVE_TAIL  0x4u
#define MTC_SAVE_COUNT 0x8u
#define MTC_SAVE_BUMP  0xCu
#define MTC_SAVE_BYTES 128u

#endif
