/* Hogchoker-BPU register map, byte offsets from the APB base */
#ifndef HC_BPU_REGS_H
#define HC_BPU_REGS_H

#include <stdint.h>

#define HC_BPU_THREADS 4u

/* Offsets */
#define HC_BPU_ID          0x000u
#define HC_BPU_CTRL        0x004u
#define HC_BPU_AGE_PERIOD  0x008u
#define HC_BPU_STATUS      0x00Cu
#define HC_BPU_RETIRED(t)  (0x100u + 0x20u * (uint32_t)(t))
#define HC_BPU_COND(t)     (0x108u + 0x20u * (uint32_t)(t))
#define HC_BPU_MISP(t)     (0x110u + 0x20u * (uint32_t)(t))
#define HC_BPU_DROPPED     0x180u
#define HC_BPU_OVERRIDES   0x188u
#define HC_BPU_PROTO_ERR   0x190u

/* 64-bit counters, low word at the offset */
#define HC_BPU_LOW_WORD    0x000u
#define HC_BPU_HIGH_WORD   0x004u

/* Reset values */
#define HC_BPU_ID_VALUE          0x48434250u
#define HC_BPU_CTRL_RESET        0x0000000Fu
#define HC_BPU_AGE_PERIOD_RESET  0x00000012u
#define HC_BPU_STATUS_RESET      0x00000001u
#define HC_BPU_COUNTER_RESET     0x00000000u

/* CTRL fields */
#define HC_BPU_CTRL_PRED_EN  (1u << 0)
#define HC_BPU_CTRL_TAGE_EN  (1u << 1)
#define HC_BPU_CTRL_RAS_EN   (1u << 2)
#define HC_BPU_CTRL_AGE_EN   (1u << 3)

/* AGE_PERIOD fields */
#define HC_BPU_AGE_PERIOD_SHIFT  0u
#define HC_BPU_AGE_PERIOD_MASK   0x1Fu

/* STATUS fields, ERR_HANDLE and ERR_ORDER are write-one-to-clear */
#define HC_BPU_STATUS_SWEEP_BUSY  (1u << 0)
#define HC_BPU_STATUS_ERR_HANDLE  (1u << 1)
#define HC_BPU_STATUS_ERR_ORDER   (1u << 2)

/*
 * Read a 64-bit counter. The low word must be read first because that read
 * latches the high word, so the pair is consistent even while it counts.
 */
static inline uint64_t hc_bpu_read_counter(const volatile uint32_t *base, uint32_t offset)
{
    uint32_t low = base[(offset + HC_BPU_LOW_WORD) / 4u];
    uint32_t high = base[(offset + HC_BPU_HIGH_WORD) / 4u];

    return ((uint64_t)high << 32) | low;
}

#endif /* HC_BPU_REGS_H */
