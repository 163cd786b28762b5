/* =============================================================================
 * mhj_regs.h : Morehead-JSE registers and memory layouts
 * ============================================================================= */

#ifndef MHJ_REGS_H
#define MHJ_REGS_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
#define MHJ_STATIC_ASSERT static_assert
extern "C" {
#else
#define MHJ_STATIC_ASSERT _Static_assert
#endif

/* =============================================================================
 * Global registers
 * ============================================================================= */

#define MHJ_REG_ID                  0x0000u
#define MHJ_REG_CONFIG              0x0004u
#define MHJ_REG_SCRATCH_BASE_LO     0x0008u
#define MHJ_REG_SCRATCH_BASE_HI     0x000Cu
#define MHJ_REG_SCRATCH_PAGES       0x0010u
#define MHJ_REG_IRQ_SUMMARY         0x0014u
#define MHJ_REG_SLOT_STATUS         0x0018u
#define MHJ_REG_POOL_FREE           0x001Cu

#define MHJ_ID_VALUE                0x4D484A01u

/* CONFIG */
#define MHJ_CONFIG_CONTEXTS_SHIFT   0u
#define MHJ_CONFIG_CONTEXTS_MASK    0x000000FFu
#define MHJ_CONFIG_SLOTS_SHIFT      8u
#define MHJ_CONFIG_SLOTS_MASK       0x00000F00u
#define MHJ_CONFIG_LANES_SHIFT      12u
#define MHJ_CONFIG_LANES_MASK       0x0000F000u
#define MHJ_CONFIG_BANKS_SHIFT      16u
#define MHJ_CONFIG_BANKS_MASK       0x00FF0000u

#define MHJ_CONFIG_LARGE            0x00104410u
#define MHJ_CONFIG_SMALL            0x00041204u

/* scratch region */
#define MHJ_SCRATCH_BASE_LO_MASK    0xFFFFF000u
#define MHJ_SCRATCH_PAGES_MASK      0x0000FFFFu
#define MHJ_SCRATCH_PAGES_LARGE     16384u
#define MHJ_SCRATCH_PAGES_SMALL     4096u

/* SLOT_STATUS */
#define MHJ_SLOT_ACTIVE(slot)       (1u << (slot))
#define MHJ_SLOT_SHADOW(slot)       (1u << (8u + (slot)))

/* POOL_FREE */
#define MHJ_POOL_FREE_MASK          0x00007FFFu

/* =============================================================================
 * Context registers
 * ============================================================================= */

#define MHJ_CTX_BASE                0x1000u
#define MHJ_CTX_STRIDE              0x0100u
#define MHJ_CTX_REG(ctx, reg)       (MHJ_CTX_BASE + MHJ_CTX_STRIDE * (uint32_t)(ctx) + (reg))

#define MHJ_CREG_CTRL               0x00u
#define MHJ_CREG_STATUS             0x04u
#define MHJ_CREG_SQ_BASE_LO         0x08u
#define MHJ_CREG_SQ_BASE_HI         0x0Cu
#define MHJ_CREG_CQ_BASE_LO         0x10u
#define MHJ_CREG_CQ_BASE_HI         0x14u
#define MHJ_CREG_RING_LOG2          0x18u
#define MHJ_CREG_SQ_TAIL            0x1Cu
#define MHJ_CREG_SQ_HEAD            0x20u
#define MHJ_CREG_CQ_TAIL            0x24u
#define MHJ_CREG_CQ_HEAD            0x28u
#define MHJ_CREG_WEIGHT             0x2Cu
#define MHJ_CREG_QUOTA              0x30u
#define MHJ_CREG_IRQ_STATUS         0x34u
#define MHJ_CREG_IRQ_ENABLE         0x38u
#define MHJ_CREG_PAGES              0x3Cu
#define MHJ_CREG_WIN_BASE_LO        0x40u
#define MHJ_CREG_WIN_BASE_HI        0x44u
#define MHJ_CREG_WIN_SIZE_LO        0x48u
#define MHJ_CREG_WIN_SIZE_HI        0x4Cu

/* CTRL */
#define MHJ_CTRL_ENABLE             (1u << 0)
#define MHJ_CTRL_ABORT              (1u << 1)

/* STATUS */
#define MHJ_STATUS_BUSY             (1u << 0)
#define MHJ_STATUS_FAULT            (1u << 1)
#define MHJ_STATUS_CPL_WAIT         (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define MHJ_IRQ_DONE                (1u << 0)
#define MHJ_IRQ_ERROR               (1u << 1)
#define MHJ_IRQ_FAULT               (1u << 2)
#define MHJ_IRQ_MASK                0x00000007u

/* PAGES */
#define MHJ_PAGES_RESERVED_SHIFT    0u
#define MHJ_PAGES_RESERVED_MASK     0x00007FFFu
#define MHJ_PAGES_DRAWN_SHIFT       16u
#define MHJ_PAGES_DRAWN_MASK        0x7FFF0000u

/* field masks */
#define MHJ_SQ_BASE_LO_MASK         0xFFFFFFC0u
#define MHJ_CQ_BASE_LO_MASK         0xFFFFFFE0u
#define MHJ_RING_LOG2_MASK          0x0000000Fu
#define MHJ_RING_INDEX_MASK         0x0000FFFFu
#define MHJ_WEIGHT_MASK             0x0000000Fu
#define MHJ_QUOTA_MASK              0x0000FFFFu
#define MHJ_WIN_LO_MASK             0xFFFFF000u

/* =============================================================================
 * Plan encodings
 * ============================================================================= */

#define MHJ_OP_JOIN                 0u
#define MHJ_OP_SORT                 1u

#define MHJ_JOIN_INNER              0u
#define MHJ_JOIN_LEFT               1u
#define MHJ_JOIN_RIGHT              2u
#define MHJ_JOIN_FULL               3u
#define MHJ_JOIN_SEMI               4u
#define MHJ_JOIN_ANTI               5u

#define MHJ_COL_UNSIGNED            0u
#define MHJ_COL_SIGNED              1u
#define MHJ_COL_FLOAT               2u

#define MHJ_COL_NULLABLE            (1u << 0)
#define MHJ_COL_DESCENDING          (1u << 1)

#define MHJ_KEY_COLS                4u
#define MHJ_JOIN_KEY_BYTES          16u
#define MHJ_SORT_KEY_BYTES          12u
#define MHJ_ROW_NONE                0xFFFFFFFFu
#define MHJ_PAGE_BYTES              4096u

/* =============================================================================
 * Status codes
 * ============================================================================= */

#define MHJ_ST_OK                   0u
#define MHJ_ST_PLAN_INVALID         1u
#define MHJ_ST_WINDOW               2u
#define MHJ_ST_MEM_ERROR            3u
#define MHJ_ST_NULL_KEY             4u
#define MHJ_ST_QUOTA                5u
#define MHJ_ST_OUT_OVERFLOW         6u
#define MHJ_ST_ABORTED              7u
#define MHJ_ST_BUCKET_FULL          8u
#define MHJ_ST_SCRATCH_SIZE         9u
#define MHJ_ST_UNSUPPORTED          10u

/* =============================================================================
 * Memory layouts
 * ============================================================================= */

struct mhj_job_desc {
    uint64_t plan_addr;
    uint64_t build_table;
    uint64_t probe_table;
    uint64_t out_addr;
    uint64_t out_size;
    uint32_t build_rows;
    uint32_t probe_rows;
    uint32_t build_row_base;
    uint32_t probe_row_base;
    uint32_t cookie;
    uint32_t reserved;
};

struct mhj_plan_col {
    uint8_t type;
    uint8_t width;
    uint8_t flags;
    uint8_t reserved;
};

struct mhj_plan {
    uint8_t             op;
    uint8_t             join_type;
    uint8_t             key_cols;
    uint8_t             reserved0;
    uint16_t            fanout;
    uint16_t            reserved1;
    struct mhj_plan_col col[MHJ_KEY_COLS];
    uint8_t             reserved2[40];
};

struct mhj_chunk_col {
    uint64_t data_addr;
    uint64_t valid_addr;
};

struct mhj_chunk_table {
    struct mhj_chunk_col col[MHJ_KEY_COLS];
};

/* phase is bit 0 of its byte */
struct mhj_completion {
    uint32_t cookie;
    uint16_t status;
    uint8_t  phase;
    uint8_t  context;
    uint64_t rows;
    uint16_t sq_index;
    uint8_t  reserved[14];
};

struct mhj_join_pair {
    uint32_t probe_row;
    uint32_t build_row;
};

/* key_le holds the sort key reversed: key_le[11] is sort key byte 0 */
struct mhj_sort_record {
    uint32_t row_id;
    uint8_t  key_le[MHJ_SORT_KEY_BYTES];
};

/* layout checks */
MHJ_STATIC_ASSERT(sizeof(struct mhj_job_desc) == 64, "job descriptor is 64 bytes");
MHJ_STATIC_ASSERT(offsetof(struct mhj_job_desc, build_rows) == 0x28, "build rows at 0x28");
MHJ_STATIC_ASSERT(offsetof(struct mhj_job_desc, cookie) == 0x38, "cookie at 0x38");
MHJ_STATIC_ASSERT(sizeof(struct mhj_plan) == 64, "plan descriptor is 64 bytes");
MHJ_STATIC_ASSERT(offsetof(struct mhj_plan, fanout) == 0x04, "fan-out at 0x04");
MHJ_STATIC_ASSERT(offsetof(struct mhj_plan, col) == 0x08, "columns at 0x08");
MHJ_STATIC_ASSERT(sizeof(struct mhj_chunk_table) == 64, "chunk table is 64 bytes");
MHJ_STATIC_ASSERT(sizeof(struct mhj_completion) == 32, "completion entry is 32 bytes");
MHJ_STATIC_ASSERT(offsetof(struct mhj_completion, rows) == 0x08, "rows at 0x08");
MHJ_STATIC_ASSERT(offsetof(struct mhj_completion, sq_index) == 0x10, "ring index at 0x10");
MHJ_STATIC_ASSERT(sizeof(struct mhj_join_pair) == 8, "join pair is 8 bytes");
MHJ_STATIC_ASSERT(sizeof(struct mhj_sort_record) == 16, "sort record is 16 bytes");

#ifdef __cplusplus
}
#endif

#endif /* MHJ_REGS_H */
