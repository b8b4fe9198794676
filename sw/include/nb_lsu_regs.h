// ============================================================================
// nb_lsu_regs.h : register offsets and fields of the LSU
// ============================================================================
#ifndef NB_LSU_REGS_H
#define NB_LSU_REGS_H

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------
#define NB_LSU_ID                   0x000u
#define NB_LSU_MODE                 0x004u
#define NB_LSU_FILTER               0x008u
#define NB_LSU_PRED_CTRL            0x00Cu
#define NB_LSU_PRED_CLEAR           0x010u
#define NB_LSU_CNT_CTRL             0x014u
#define NB_LSU_CNT_BASE             0x100u
#define NB_LSU_CNT(n)               (NB_LSU_CNT_BASE + 4u * (unsigned)(n))

// ----------------------------------------------------------------------------
// ID
// ----------------------------------------------------------------------------
#define NB_LSU_ID_VALUE             0x4E420104u
#define NB_LSU_ID_BLOCK_SHIFT       16u
#define NB_LSU_ID_BLOCK_MASK        0xFFFF0000u
#define NB_LSU_ID_MAJOR_SHIFT       8u
#define NB_LSU_ID_MAJOR_MASK        0x0000FF00u
#define NB_LSU_ID_MINOR_SHIFT       0u
#define NB_LSU_ID_MINOR_MASK        0x000000FFu
#define NB_LSU_ID_BLOCK             0x4E42u
#define NB_LSU_ID_MAJOR             1u
#define NB_LSU_ID_MINOR             4u

// ----------------------------------------------------------------------------
// MODE
// ----------------------------------------------------------------------------
#define NB_LSU_MODE_REQ             (1u << 0)
#define NB_LSU_MODE_ACTIVE          (1u << 1)
#define NB_LSU_MODE_PENDING         (1u << 2)
#define NB_LSU_MODE_RVWMO           0u
#define NB_LSU_MODE_TSO             1u

// ----------------------------------------------------------------------------
// FILTER
// ----------------------------------------------------------------------------
#define NB_LSU_FILTER_MASK          0x3u
#define NB_LSU_FILTER_ACHK          (1u << 2)
#define NB_LSU_FILTER_NUS_NRS       0u
#define NB_LSU_FILTER_NUS_NRM       1u
#define NB_LSU_FILTER_NO_REORDER    2u
#define NB_LSU_FILTER_REPLAY_ALL    3u

// ----------------------------------------------------------------------------
// PRED_CTRL and PRED_CLEAR
// ----------------------------------------------------------------------------
#define NB_LSU_PRED_CTRL_ENABLE     (1u << 0)
#define NB_LSU_PRED_CLEAR_DEFAULT   65536u
#define NB_LSU_PRED_CLEAR_NEVER     0u

// ----------------------------------------------------------------------------
// CNT_CTRL
// ----------------------------------------------------------------------------
#define NB_LSU_CNT_CTRL_CLEAR       (1u << 0)

// ----------------------------------------------------------------------------
// Counter numbers, for NB_LSU_CNT(n)
// ----------------------------------------------------------------------------
#define NB_LSU_CNT_LD_COMMIT        0u
#define NB_LSU_CNT_REPLAY           1u
#define NB_LSU_CNT_SQUASH_UNRES     2u
#define NB_LSU_CNT_SQUASH_EPOCH     3u
#define NB_LSU_CNT_SQUASH_BOTH      4u
#define NB_LSU_CNT_FWD_SQ           5u
#define NB_LSU_CNT_FWD_SB           6u
#define NB_LSU_CNT_STALL_LQ_FULL    7u
#define NB_LSU_CNT_STALL_SQ_FULL    8u
#define NB_LSU_CNT_STALL_SB_FULL    9u
#define NB_LSU_CNT_STALL_WAIT_ST    10u
#define NB_LSU_CNT_STALL_PRED       11u
#define NB_LSU_CNT_STALL_L1_RETRY   12u
#define NB_LSU_CNT_STALL_L1_MISS    13u
#define NB_LSU_CNT_STALL_TLB_MISS   14u
#define NB_LSU_CNT_PRED_CONFLICT    15u
#define NB_LSU_CNT_SQUASH_OTHER     16u
#define NB_LSU_CNT_REPLAY_UNRES     17u
#define NB_LSU_CNT_REPLAY_EPOCH     18u
#define NB_LSU_CNT_CHECK_SAVED      19u
#define NB_LSU_NUM_CNT              20u

#endif
