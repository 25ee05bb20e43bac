#ifndef SLC_REGS_H
#define SLC_REGS_H

#include <stdint.h>

/* OFFSETS */
#define SLC_ID                      0x000u
#define SLC_CONFIG                  0x004u
#define SLC_STATUS                  0x008u
#define SLC_COMMIT                  0x00Cu
#define SLC_VERSION                 0x010u
#define SLC_PART_CFG(n)             (0x100u + 4u * (uint32_t)(n))
#define SLC_OCCUPANCY(n)            (0x200u + 4u * (uint32_t)(n))
#define SLC_RD_HITS(n)              (0x240u + 4u * (uint32_t)(n))
#define SLC_RD_MISSES(n)            (0x280u + 4u * (uint32_t)(n))

#define SLC_PARTS                   16u

/* Reserved ranges, answered with PSLVERR until their registers exist */
#define SLC_FLUSH_BASE              0x020u
#define SLC_WALK_BASE               0x040u
#define SLC_IRQ_BASE                0x060u
#define SLC_ERR_LOG_BASE            0x080u
#define SLC_ERR_COUNT_BASE          0x0C0u

/* ID */
#define SLC_ID_RESET                0x534C4301u
#define SLC_ID_REVISION_SHIFT       0u
#define SLC_ID_REVISION_MASK        0x000000FFu
#define SLC_ID_CODE_SHIFT           8u
#define SLC_ID_CODE_MASK            0xFFFFFF00u

/* CONFIG */
#define SLC_CONFIG_VARIANT_SHIFT    0u
#define SLC_CONFIG_VARIANT_MASK     0x00000001u
#define SLC_CONFIG_DECAY_SHIFT      1u
#define SLC_CONFIG_DECAY_MASK       0x00000002u
#define SLC_CONFIG_SLICES_SHIFT     4u
#define SLC_CONFIG_SLICES_MASK      0x000000F0u
#define SLC_CONFIG_PORTS_SHIFT      8u
#define SLC_CONFIG_PORTS_MASK       0x00000F00u
#define SLC_CONFIG_MEM_PORTS_SHIFT  12u
#define SLC_CONFIG_MEM_PORTS_MASK   0x0000F000u
#define SLC_CONFIG_PARTS_SHIFT      16u
#define SLC_CONFIG_PARTS_MASK       0x00FF0000u
#define SLC_CONFIG_WAYS_SHIFT       24u
#define SLC_CONFIG_WAYS_MASK        0xFF000000u
#define SLC_CONFIG_VARIANT_SLC8     0u
#define SLC_CONFIG_VARIANT_SLC2     1u

/* STATUS */
#define SLC_STATUS_RESET            0x00000001u
#define SLC_STATUS_COMMIT_DONE_SHIFT 0u
#define SLC_STATUS_COMMIT_DONE_MASK 0x00000001u
#define SLC_STATUS_INIT_DONE_SHIFT  1u
#define SLC_STATUS_INIT_DONE_MASK   0x00000002u
#define SLC_STATUS_INEXACT_SHIFT    2u
#define SLC_STATUS_INEXACT_MASK     0x00000004u
#define SLC_STATUS_FLUSH_BUSY_SHIFT 3u
#define SLC_STATUS_FLUSH_BUSY_MASK  0x00000008u

/* COMMIT */
#define SLC_COMMIT_COMMIT_SHIFT     0u
#define SLC_COMMIT_COMMIT_MASK      0x00000001u

/* VERSION */
#define SLC_VERSION_VERSION_SHIFT   0u
#define SLC_VERSION_VERSION_MASK    0x000000FFu

/* PART_CFG */
#define SLC_PART_CFG_RESET          0x0C00FFFFu
#define SLC_PART_CFG_WAYS_SHIFT     0u
#define SLC_PART_CFG_WAYS_MASK      0x0000FFFFu
#define SLC_PART_CFG_DECAY_SHIFT    16u
#define SLC_PART_CFG_DECAY_MASK     0x00010000u
#define SLC_PART_CFG_EPOCH_LOG2_SHIFT 24u
#define SLC_PART_CFG_EPOCH_LOG2_MASK 0x1F000000u
#define SLC_EPOCH_LOG2_MIN          12u
#define SLC_EPOCH_LOG2_MAX          26u

/* OCCUPANCY, RD_HITS, RD_MISSES */
#define SLC_OCCUPANCY_LINES_SHIFT   0u
#define SLC_OCCUPANCY_LINES_MASK    0x0003FFFFu
#define SLC_RD_HITS_COUNT_SHIFT     0u
#define SLC_RD_HITS_COUNT_MASK      0xFFFFFFFFu
#define SLC_RD_MISSES_COUNT_SHIFT   0u
#define SLC_RD_MISSES_COUNT_MASK    0xFFFFFFFFu

#endif
