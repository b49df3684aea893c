/* Mealworm-FTL registers and ring formats */

#ifndef MW_REGS_H
#define MW_REGS_H

#include <stdint.h>

/* Register offsets */
#define MW_REG_ID               0x000u
#define MW_REG_CTRL             0x004u
#define MW_REG_STATUS           0x008u
#define MW_REG_IRQ_STATUS       0x00Cu
#define MW_REG_IRQ_ENABLE       0x010u
#define MW_REG_GEOMETRY         0x020u
#define MW_REG_BLOCKS           0x024u
#define MW_REG_PAGES            0x028u
#define MW_REG_SQ_BASE_LO       0x040u
#define MW_REG_SQ_BASE_HI       0x044u
#define MW_REG_CQ_BASE_LO       0x048u
#define MW_REG_CQ_BASE_HI       0x04Cu
#define MW_REG_SQ_TAIL          0x050u
#define MW_REG_CQ_HEAD          0x054u
#define MW_REG_SQ_HEAD          0x058u
#define MW_REG_CQ_TAIL          0x05Cu
#define MW_REG_MAP_BASE_LO      0x060u
#define MW_REG_MAP_BASE_HI      0x064u
#define MW_REG_BITMAP_BASE_LO   0x068u
#define MW_REG_BITMAP_BASE_HI   0x06Cu
#define MW_REG_SCRATCH_BASE_LO  0x070u
#define MW_REG_SCRATCH_BASE_HI  0x074u
#define MW_REG_META_SB          0x080u
#define MW_REG_GC_START         0x084u
#define MW_REG_GC_RESERVE       0x088u
#define MW_REG_BUCKET_SHIFT     0x08Cu
#define MW_REG_PACE_LIMIT       0x090u
#define MW_REG_PAD_TIMEOUT      0x094u
#define MW_REG_RETRY_MAX        0x098u
#define MW_REG_CKPT_RATE        0x09Cu
#define MW_REG_WL_THRESHOLD     0x0A0u
#define MW_REG_MIN_MEMBERS      0x0A4u
#define MW_REG_JRNL_HEAD        0x0C0u
#define MW_REG_JRNL_DURABLE     0x0C4u
#define MW_REG_SB_INFO_SEL      0x180u
#define MW_REG_SB_INFO_COUNT    0x184u
#define MW_REG_SB_INFO_CAPACITY 0x188u
#define MW_REG_SB_INFO_STATE    0x18Cu
#define MW_REG_SB_INFO_ERASE    0x190u
#define MW_REG_SB_INFO_MASK_LO  0x194u
#define MW_REG_SB_INFO_MASK_HI  0x198u
#define MW_REG_BBT_ENTRY        0x1A0u

/* Statistics: clear-on-read counters, then totals and their limits */
#define MW_REG_STAT_HOST_READ         0x200u
#define MW_REG_STAT_HOST_WRITE        0x204u
#define MW_REG_STAT_HOST_TRIM         0x208u
#define MW_REG_STAT_MAPC_HIT          0x20Cu
#define MW_REG_STAT_MAPC_MISS         0x210u
#define MW_REG_STAT_JRNL_PROG         0x214u
#define MW_REG_STAT_CKPT_PROG         0x218u
#define MW_REG_STAT_GC_VICTIM         0x21Cu
#define MW_REG_STAT_GC_RELOC          0x220u
#define MW_REG_STAT_GC_CAS_FAIL       0x224u
#define MW_REG_STAT_ERASE             0x228u
#define MW_REG_STAT_GC_SET_ASIDE      0x22Cu
#define MW_REG_STAT_RETRY(n)          (0x240u + 4u * ((n) - 1u))  /* n = 1 to 7 */
#define MW_REG_STAT_WAIT_MAX(p)       (0x260u + 4u * (p))
#define MW_REG_STAT_PROG_FAIL         0x280u
#define MW_REG_STAT_ERASE_FAIL        0x284u
#define MW_REG_STAT_LOST              0x288u
#define MW_REG_STAT_RECON             0x28Cu
#define MW_REG_STAT_PROG_FAIL_LIMIT   0x2A0u
#define MW_REG_STAT_ERASE_FAIL_LIMIT  0x2A4u
#define MW_REG_STAT_LOST_LIMIT        0x2A8u

/* Partition registers, p = 0 or 1 */
#define MW_REG_PART_CFG(p)      (0x100u + 0x20u * (p))
#define MW_REG_PART_SB(p)       (0x104u + 0x20u * (p))
#define MW_REG_PART_MAP_BASE(p) (0x108u + 0x20u * (p))
#define MW_REG_PART_CAPACITY(p) (0x10Cu + 0x20u * (p))
#define MW_REG_PART_WPTR(p)     (0x110u + 0x20u * (p))
#define MW_REG_PART_FREE(p)     (0x114u + 0x20u * (p))
#define MW_REG_PART_SPACE(p)    (0x118u + 0x20u * (p))

#define MW_ID_VALUE             0x4D570100u

/* CTRL */
#define MW_CTRL_ENABLE          (1u << 0)
#define MW_CTRL_FORMAT          (1u << 1)
#define MW_CTRL_MOUNT           (1u << 2)

/* STATUS */
#define MW_STATUS_ENABLED       (1u << 0)
#define MW_STATUS_READY         (1u << 1)
#define MW_STATUS_FORMAT_BUSY   (1u << 2)
#define MW_STATUS_MOUNT_BUSY    (1u << 3)
#define MW_STATUS_MOUNT_ERROR   (1u << 4)
#define MW_STATUS_POWER_FAIL    (1u << 5)
#define MW_STATUS_CONFIG_ERROR  (1u << 6)
#define MW_STATUS_BBT_READY     (1u << 7)
#define MW_STATUS_SPACE_ERROR(p) (1u << (8 + (p)))

/* IRQ_STATUS and IRQ_ENABLE */
#define MW_IRQ_COMPLETION       (1u << 0)
#define MW_IRQ_FORMAT_DONE      (1u << 1)
#define MW_IRQ_MOUNT_DONE       (1u << 2)
#define MW_IRQ_ERROR            (1u << 3)
#define MW_IRQ_POWER_FAIL       (1u << 4)
#define MW_IRQ_NO_SPACE         (1u << 5)
#define MW_IRQ_STAT_LIMIT       (1u << 6)
#define MW_IRQ_SPACE_LOW        (1u << 7)
#define MW_IRQ_ALL              0xFFu

/* GEOMETRY */
#define MW_GEOMETRY_CHANNELS_SHIFT    0
#define MW_GEOMETRY_CHANNELS_MASK     0x0000000Fu
#define MW_GEOMETRY_DIES_SHIFT        4
#define MW_GEOMETRY_DIES_MASK         0x00000070u
#define MW_GEOMETRY_PLANES_SHIFT      8
#define MW_GEOMETRY_PLANES_MASK       0x00000300u
#define MW_GEOMETRY_CELL_PSLC         (1u << 12)

/* BLOCKS, PAGES */
#define MW_BLOCKS_MASK                0x00000FFFu
#define MW_PAGES_TLC_SHIFT            0
#define MW_PAGES_TLC_MASK             0x00000FFFu
#define MW_PAGES_PSLC_SHIFT           16
#define MW_PAGES_PSLC_MASK            0x0FFF0000u

/* Base registers: alignment of the low word */
#define MW_SQ_BASE_ALIGN              0x800u
#define MW_CQ_BASE_ALIGN              0x400u
#define MW_REGION_ALIGN               0x1000u
#define MW_BASE_HI_MASK               0x000000FFu

/* Ring indexes */
#define MW_RING_ENTRIES               64u
#define MW_RING_INDEX_MASK            0x0000003Fu

/* Superblock ranges (META_SB, PART_SB) */
#define MW_SB_FIRST_SHIFT             0
#define MW_SB_FIRST_MASK              0x000007FFu
#define MW_SB_LAST_SHIFT              16
#define MW_SB_LAST_MASK               0x07FF0000u

/* Policy registers */
#define MW_GC_COUNT_MASK              0x000007FFu
#define MW_BUCKET_SHIFT_MASK          0x0000001Fu
#define MW_PACE_LIMIT_MASK            0x0000FFFFu
#define MW_PAD_TIMEOUT_MASK           0x0000FFFFu
#define MW_RETRY_MAX_MASK             0x00000007u
#define MW_CKPT_RATE_MASK             0x0000000Fu
#define MW_WL_THRESHOLD_MASK          0x0000FFFFu
#define MW_MIN_MEMBERS_MASK           0x0000007Fu

/* PART_CFG */
#define MW_PART_ENABLE                (1u << 0)
#define MW_PART_MODE_SEQ_APPEND       (1u << 1)
#define MW_PART_GC_COST_BENEFIT       (1u << 2)
#define MW_PART_OP_PCT_SHIFT          8
#define MW_PART_OP_PCT_MASK           0x00007F00u

/* PART_MAP_BASE, PART_CAPACITY, PART_WPTR, PART_FREE */
#define MW_PART_MAP_BASE_MASK         0x3FFFFFFFu
#define MW_PART_CAPACITY_MASK         0x7FFFFFFFu
#define MW_PART_WPTR_MASK             0x7FFFFFFFu
#define MW_PART_FREE_MASK             0x00000FFFu

/* PART_SPACE */
#define MW_PART_SPACE_USABLE_MASK     0x00000FFFu
#define MW_PART_SPACE_BELOW           (1u << 31)

/* Superblock window */
#define MW_SB_INFO_SEL_MASK           0x000007FFu
#define MW_SB_INFO_COUNT_MASK         0x000FFFFFu
#define MW_SB_INFO_STATE_SHIFT        0
#define MW_SB_INFO_STATE_MASK         0x00000007u
#define MW_SB_INFO_PART               (1u << 4)
#define MW_SB_INFO_OWNER_SHIFT        8
#define MW_SB_INFO_OWNER_MASK         0x00000700u
#define MW_SB_INFO_ERASE_MASK         0x0000FFFFu

/* Statistics */
#define MW_STAT_RETRY_LEVELS          7u
#define MW_STAT_COUNT_MAX             0xFFFFFFFFu
#define MW_STAT_WAIT_MASK             0x0000FFFFu
#define MW_STAT_TOTAL_MASK            0x0000FFFFu
#define MW_STAT_LIMIT_MASK            0x0000FFFFu

enum mw_sb_state {
  MW_SB_FREE     = 0,
  MW_SB_OPEN     = 1,
  MW_SB_CLOSED   = 2,
  MW_SB_VICTIM   = 3,
  MW_SB_RETIRING = 4,
  MW_SB_BAD      = 5
};

/* Stream numbers (OWNER, OOB aux) */
enum mw_stream {
  MW_STREAM_P0_HOT  = 0,
  MW_STREAM_P0_COLD = 1,
  MW_STREAM_P0_GC   = 2,
  MW_STREAM_P1_HOT  = 3,
  MW_STREAM_P1_COLD = 4,
  MW_STREAM_P1_GC   = 5,
  MW_STREAM_META    = 6
};

/* BBT_ENTRY */
#define MW_BBT_BLOCK_SHIFT            0
#define MW_BBT_BLOCK_MASK             0x000007FFu
#define MW_BBT_MEMBER_SHIFT           16
#define MW_BBT_MEMBER_MASK            0x003F0000u
#define MW_BBT_BAD                    (1u << 31)

/* Member index {ch, die, plane} */
#define MW_MEMBER(ch, die, plane)     ((((ch) & 7u) << 3) | (((die) & 3u) << 1) | ((plane) & 1u))

/* Descriptor opcodes, hints and status codes */
enum mw_opcode {
  MW_OPC_WRITE = 0x01,
  MW_OPC_READ  = 0x02,
  MW_OPC_TRIM  = 0x03,
  MW_OPC_FLUSH = 0x04
};

enum mw_hint {
  MW_HINT_DEFAULT = 0,
  MW_HINT_HOT     = 1,
  MW_HINT_COLD    = 2
};

enum mw_status {
  MW_ST_SUCCESS       = 0x00,
  MW_ST_INVALID_OP    = 0x01,
  MW_ST_INVALID_FIELD = 0x02,
  MW_ST_LBA_RANGE     = 0x03,
  MW_ST_SEQ_ERROR     = 0x04,
  MW_ST_NO_SPACE      = 0x05,
  MW_ST_MEDIA_ERROR   = 0x06,
  MW_ST_PART_DISABLED = 0x07
};

#define MW_MAX_UNITS                  65536u
#define MW_UNIT_BYTES                 4096u

/* Submission descriptor, 32 bytes, little endian */
struct mw_sq_entry {
  uint32_t dw0;      /* opcode [7:0], part [8], hint [13:12], cid [31:16] */
  uint32_t lba;
  uint32_t units;
  uint32_t reserved0;
  uint64_t buf;
  uint64_t reserved1;
};

#define MW_SQ_OPCODE_SHIFT            0
#define MW_SQ_OPCODE_MASK             0x000000FFu
#define MW_SQ_PART_SHIFT              8
#define MW_SQ_PART_MASK               0x00000100u
#define MW_SQ_HINT_SHIFT              12
#define MW_SQ_HINT_MASK               0x00003000u
#define MW_SQ_CID_SHIFT               16
#define MW_SQ_CID_MASK                0xFFFF0000u

#define MW_SQ_DW0(opcode, part, hint, cid) \
  ((((uint32_t)(opcode)) & 0xFFu) | ((((uint32_t)(part)) & 1u) << 8) | \
   ((((uint32_t)(hint)) & 3u) << 12) | ((((uint32_t)(cid)) & 0xFFFFu) << 16))

/* Completion entry, 16 bytes, little endian */
struct mw_cq_entry {
  uint32_t dw0;      /* cid [15:0], status [23:16] */
  uint32_t dw1;      /* sq_head [5:0] */
  uint32_t reserved;
  uint32_t dw3;      /* phase [0] */
};

#define MW_CQ_CID_MASK                0x0000FFFFu
#define MW_CQ_STATUS_SHIFT            16
#define MW_CQ_STATUS_MASK             0x00FF0000u
#define MW_CQ_SQ_HEAD_MASK            0x0000003Fu
#define MW_CQ_PHASE                   (1u << 0)

/* Map entry and PPA */
#define MW_MAP_VALID                  (1u << 31)
#define MW_MAP_LOST                   (1u << 30)
#define MW_PPA_MASK                   0x3FFFFFFFu
#define MW_PPA_BLOCK_SHIFT            19
#define MW_PPA_PAGE_SHIFT             8
#define MW_PPA_CH_SHIFT               5
#define MW_PPA_DIE_SHIFT              3
#define MW_PPA_PLANE_SHIFT            2
#define MW_PPA_UNIT_SHIFT             0

/* Scratch layout, byte offsets from SCRATCH_BASE */
#define MW_SCRATCH_PARITY             0x000000u
#define MW_SCRATCH_JOURNAL            0x100000u
#define MW_SCRATCH_CKPT               0x110000u
#define MW_SCRATCH_GC                 0x200000u
#define MW_SCRATCH_REBUILD            0x300000u
#define MW_SCRATCH_DIRECTORY          0x400000u
#define MW_SCRATCH_DIR_MAP            0x1000000u
#define MW_SCRATCH_DIR_LIST           0x2000000u
#define MW_SCRATCH_DIR_JOURNAL        0xA000000u
/* Scratch bytes for journal slots keyed by w bits (15 to 31) */
#define MW_SCRATCH_BYTES(w)           (0xA000000ull + (8ull << (w)))

#endif
