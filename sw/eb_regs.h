#ifndef EB_REGS_H
#define EB_REGS_H

#include <stdint.h>

/* byte offsets from the base of the apb window */

/* block */
#define EB_ID                         0x000u
#define EB_ID_VALUE                   0x45420100u

#define EB_CONFIG                     0x004u
#define EB_CONFIG_PAIRS_SHIFT         0u
#define EB_CONFIG_PAIRS_MASK          0x0000000fu
#define EB_CONFIG_SETS_SHIFT          4u
#define EB_CONFIG_SETS_MASK           0x0000fff0u
#define EB_CONFIG_WAYS_SHIFT          16u
#define EB_CONFIG_WAYS_MASK           0x000f0000u

#define EB_LOCK                       0x008u
#define EB_LOCK_LOCK                  0x00000001u

/* pair p */
#define EB_PAIR_STRIDE                0x40u
#define EB_PAIR_BASE(p)               (0x100u + EB_PAIR_STRIDE * (uint32_t)(p))

#define EB_PAIR_CTRL(p)               (EB_PAIR_BASE(p) + 0x00u)
#define EB_PAIR_CTRL_ENABLE           0x00000001u
#define EB_PAIR_CTRL_FENCE_CLEAR      0x00000002u
#define EB_PAIR_CTRL_DOMAIN_SHIFT     4u
#define EB_PAIR_CTRL_DOMAIN_MASK      0x000000f0u

#define EB_PAIR_BUDGET(p)             (EB_PAIR_BASE(p) + 0x04u)
#define EB_PAIR_BUDGET_MASK           0x00ffffffu
#define EB_PAIR_BUDGET_RESET          1024u

#define EB_PAIR_WEIGHT(p)             (EB_PAIR_BASE(p) + 0x08u)
#define EB_PAIR_WEIGHT_MASK           0x000000ffu
#define EB_PAIR_WEIGHT_RESET          1u

#define EB_PAIR_CREDITS(p)            (EB_PAIR_BASE(p) + 0x0cu)
#define EB_PAIR_CREDITS_MASK          0x0000003fu
#define EB_PAIR_CREDITS_RESET         8u

#define EB_PAIR_LINE_LIMIT(p)         (EB_PAIR_BASE(p) + 0x10u)
#define EB_PAIR_LINE_LIMIT_MASK       0x000007ffu
#define EB_PAIR_LINE_LIMIT_RESET      128u

#define EB_PAIR_BORROW(p)             (EB_PAIR_BASE(p) + 0x14u)
#define EB_PAIR_BORROW_LIMIT_MASK     0x000007ffu
#define EB_PAIR_BORROW_ENABLE         0x00010000u

#define EB_PAIR_HEADROOM(p)           (EB_PAIR_BASE(p) + 0x18u)
#define EB_PAIR_HEADROOM_MASK         0x000000ffu
#define EB_PAIR_HEADROOM_RESET        24u

#define EB_PAIR_TIMEOUT(p)            (EB_PAIR_BASE(p) + 0x1cu)
#define EB_PAIR_TIMEOUT_MASK          0x0000ffffu
#define EB_PAIR_TIMEOUT_RESET         4096u

#define EB_PAIR_STATUS(p)             (EB_PAIR_BASE(p) + 0x20u)
#define EB_PAIR_STATUS_ENABLED        0x00000001u
#define EB_PAIR_STATUS_FENCED         0x00000002u
#define EB_PAIR_STATUS_HALTED         0x00000004u
#define EB_PAIR_STATUS_RESTORING      0x00000008u
#define EB_PAIR_STATUS_EPOCH_SHIFT    4u
#define EB_PAIR_STATUS_EPOCH_MASK     0x000000f0u
#define EB_PAIR_STATUS_RETRIES_SHIFT  8u
#define EB_PAIR_STATUS_RETRIES_MASK   0x00000300u
#define EB_PAIR_STATUS_LINES_SHIFT    16u
#define EB_PAIR_STATUS_LINES_MASK     0x07ff0000u

#define EB_PAIR_COMMITS(p)            (EB_PAIR_BASE(p) + 0x24u)
#define EB_PAIR_ROLLBACKS(p)          (EB_PAIR_BASE(p) + 0x28u)
#define EB_PAIR_DRAINED_LO(p)         (EB_PAIR_BASE(p) + 0x2cu)
#define EB_PAIR_DRAINED_HI(p)         (EB_PAIR_BASE(p) + 0x30u)

/* firewall region r */
#define EB_FW_STRIDE                  0x10u
#define EB_FW_REGION(r)               (0x400u + EB_FW_STRIDE * (uint32_t)(r))
#define EB_FW_BASE(r)                 (EB_FW_REGION(r) + 0x0u)
#define EB_FW_LIMIT(r)                (EB_FW_REGION(r) + 0x4u)
#define EB_FW_ALLOW(r)                (EB_FW_REGION(r) + 0x8u)
#define EB_FW_ATTR(r)                 (EB_FW_REGION(r) + 0xcu)
#define EB_FW_PAGE_MASK               0x0fffffffu
#define EB_FW_PAGE_SHIFT              12u
#define EB_FW_ALLOW_MASK              0x0000ffffu
#define EB_FW_ATTR_ENABLE             0x00000001u
#define EB_FW_ATTR_DEVICE             0x00000002u
#define EB_FW_ATTR_SHARED             0x00000004u
#define EB_FW_REGIONS                 16u

/* interrupt input i */
#define EB_IRQ_ROUTE(i)               (0x800u + 4u * (uint32_t)(i))
#define EB_IRQ_ROUTE_ENABLE           0x00000001u
#define EB_IRQ_ROUTE_PAIR_SHIFT       8u
#define EB_IRQ_ROUTE_PAIR_MASK        0x00000300u
#define EB_IRQS                       64u

/* error injection */
#define EB_ERR_INJECT                 0xa00u
#define EB_ERR_INJECT_ARM             0x00000001u
#define EB_ERR_INJECT_TARGET_SHIFT    4u
#define EB_ERR_INJECT_TARGET_MASK     0x000000f0u
#define EB_ERR_INJECT_PAIR_SHIFT      8u
#define EB_ERR_INJECT_PAIR_MASK       0x00000300u
#define EB_ERR_INJECT_CHECKER         0x00001000u
#define EB_ERR_INJECT_DOUBLE          0x00002000u
#define EB_ERR_INJECT_BIT_SHIFT       16u
#define EB_ERR_INJECT_BIT_MASK        0x007f0000u

/* injection targets */
#define EB_INJ_NONE                   0u
#define EB_INJ_SBUF                   1u
#define EB_INJ_CKPT                   2u
#define EB_INJ_SKEW                   3u
#define EB_INJ_REPL                   4u
#define EB_INJ_IOLOG                  5u
#define EB_INJ_MISMATCH               6u
#define EB_INJ_IRQLOG                 7u
#define EB_INJ_TAG_WR                 8u
#define EB_INJ_TAG_FWD                9u

/* ras window */
#define EB_RAS_WINDOW                 0xc00u
#define EB_RAS_WINDOW_SIZE            0x400u

/* ras sources */
#define EB_RAS_SRC_PER_PAIR           7u
#define EB_RAS_SRC_MISMATCH(p)        (EB_RAS_SRC_PER_PAIR * (uint32_t)(p) + 0u)
#define EB_RAS_SRC_TIMEOUT(p)         (EB_RAS_SRC_PER_PAIR * (uint32_t)(p) + 1u)
#define EB_RAS_SRC_FENCE(p)           (EB_RAS_SRC_PER_PAIR * (uint32_t)(p) + 2u)
#define EB_RAS_SRC_FIREWALL(p)        (EB_RAS_SRC_PER_PAIR * (uint32_t)(p) + 3u)
#define EB_RAS_SRC_CKPT(p)            (EB_RAS_SRC_PER_PAIR * (uint32_t)(p) + 4u)
#define EB_RAS_SRC_LOG(p)             (EB_RAS_SRC_PER_PAIR * (uint32_t)(p) + 5u)
#define EB_RAS_SRC_MGR(p)             (EB_RAS_SRC_PER_PAIR * (uint32_t)(p) + 6u)
#define EB_RAS_SRC_SBUF               28u
#define EB_RAS_SRC_FIFO               29u
#define EB_RAS_SOURCES                30u

/* ras record of source s */
#define EB_ERR_STRIDE                 0x20u
#define EB_ERR_RECORD(s)              (EB_RAS_WINDOW + EB_ERR_STRIDE * (uint32_t)(s))
#define EB_ERR_STATUS(s)              (EB_ERR_RECORD(s) + 0x00u)
#define EB_ERR_ADDR_LO(s)             (EB_ERR_RECORD(s) + 0x04u)
#define EB_ERR_ADDR_HI(s)             (EB_ERR_RECORD(s) + 0x08u)
#define EB_ERR_SYNDROME(s)            (EB_ERR_RECORD(s) + 0x0cu)
#define EB_ERR_TIME_LO(s)             (EB_ERR_RECORD(s) + 0x10u)
#define EB_ERR_TIME_HI(s)             (EB_ERR_RECORD(s) + 0x14u)
#define EB_ERR_COUNT(s)               (EB_ERR_RECORD(s) + 0x18u)
#define EB_ERR_BUCKET(s)              (EB_ERR_RECORD(s) + 0x1cu)

#define EB_ERR_STATUS_VALID           0x00000001u
#define EB_ERR_STATUS_OVERFLOW        0x00000002u
#define EB_ERR_STATUS_SEV_SHIFT       2u
#define EB_ERR_STATUS_SEV_MASK        0x0000000cu
#define EB_ERR_STATUS_KIND_SHIFT      4u
#define EB_ERR_STATUS_KIND_MASK       0x000001f0u
#define EB_ERR_SEV_CORRECTED          0u
#define EB_ERR_SEV_UNCORRECTED        1u
#define EB_ERR_SEV_FATAL              2u
#define EB_ERR_ADDR_HI_MASK           0x000000ffu
#define EB_ERR_SYNDROME_MASK          0x000000ffu
#define EB_ERR_COUNT_SHIFT            0u
#define EB_ERR_COUNT_MASK             0x0000ffffu
#define EB_ERR_COUNT_THRESHOLD_SHIFT  16u
#define EB_ERR_COUNT_THRESHOLD_MASK   0xffff0000u
#define EB_ERR_BUCKET_LEVEL_SHIFT     0u
#define EB_ERR_BUCKET_LEVEL_MASK      0x0000ffffu
#define EB_ERR_BUCKET_LIMIT_SHIFT     16u
#define EB_ERR_BUCKET_LIMIT_MASK      0x00ff0000u
#define EB_ERR_BUCKET_LEAK_SHIFT      24u
#define EB_ERR_BUCKET_LEAK_MASK       0xff000000u
#define EB_ERR_BUCKET_LEAK_CYCLES     256u

/* error kinds in ERR_STATUS */
#define EB_ERR_KIND_MM_ADDR           1u
#define EB_ERR_KIND_MM_DATA           2u
#define EB_ERR_KIND_MM_STRB           3u
#define EB_ERR_KIND_MM_ATTR           4u
#define EB_ERR_KIND_MM_EPOCH          5u
#define EB_ERR_KIND_MM_READ           6u
#define EB_ERR_KIND_MM_MARKER         7u
#define EB_ERR_KIND_MM_SIG            8u
#define EB_ERR_KIND_TIMEOUT           9u
#define EB_ERR_KIND_FIFO_ECC          10u
#define EB_ERR_KIND_FIREWALL          11u
#define EB_ERR_KIND_DECODE            12u
#define EB_ERR_KIND_SBUF_ECC          13u
#define EB_ERR_KIND_CKPT_ECC          14u
#define EB_ERR_KIND_IOLOG_ECC         15u
#define EB_ERR_KIND_MGR_RESP          16u
#define EB_ERR_KIND_FENCE             17u
#define EB_ERR_KIND_HALT_TIMEOUT      18u
#define EB_ERR_KIND_BURST             19u
#define EB_ERR_KIND_FORCED            20u

/* ras policy */
#define EB_RAS_CTRL                   (EB_RAS_WINDOW + 0x3c0u)
#define EB_RAS_CTRL_IRQ_PAIR_SHIFT    0u
#define EB_RAS_CTRL_IRQ_PAIR_MASK     0x00000003u
#define EB_RAS_CTRL_IRQ_EN            0x00000100u

#define EB_RAS_ESCAL                  (EB_RAS_WINDOW + 0x3c4u)
#define EB_RAS_ESCAL_NMI_SHIFT        0u
#define EB_RAS_ESCAL_NMI_MASK         0x0000ffffu
#define EB_RAS_ESCAL_FAULT_SHIFT      16u
#define EB_RAS_ESCAL_FAULT_MASK       0xffff0000u
#define EB_RAS_ESCAL_RESET            0x01000100u

#define EB_RAS_ACK                    (EB_RAS_WINDOW + 0x3c8u)
#define EB_RAS_ACK_MASK               0x0000000fu
#define EB_RAS_ACK_PAIR(p)            (1u << (uint32_t)(p))

#define EB_RAS_STATUS                 (EB_RAS_WINDOW + 0x3ccu)
#define EB_RAS_STATUS_NMI_MASK        0x0000000fu
#define EB_RAS_STATUS_FAULT           0x00000100u

#define EB_RAS_IRQ_ID                 63u

/* field helpers */
#define EB_FIELD_GET(v, mask, shift)  (((uint32_t)(v) & (mask)) >> (shift))
#define EB_FIELD_SET(v, mask, shift)  (((uint32_t)(v) << (shift)) & (mask))

#endif
