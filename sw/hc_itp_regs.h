/* Hogchoker indirect-target predictor register map, byte offsets from the APB base */
#ifndef HC_ITP_REGS_H
#define HC_ITP_REGS_H

#include <stdint.h>

#define HC_ITP_THREADS 4u

/* Offsets */
#define HC_ITP_ID          0x000u
#define HC_ITP_CTRL        0x004u
#define HC_ITP_AGE_PERIOD  0x008u
#define HC_ITP_STATUS      0x00Cu
#define HC_ITP_IND(t)      (0x100u + 0x20u * (uint32_t)(t))
#define HC_ITP_MISP(t)     (0x108u + 0x20u * (uint32_t)(t))
#define HC_ITP_USED(t)     (0x110u + 0x20u * (uint32_t)(t))
#define HC_ITP_OVERRIDES   0x180u
#define HC_ITP_ALLOCS      0x188u
#define HC_ITP_ALLOC_FAIL  0x190u
#define HC_ITP_DROPPED     0x198u
#define HC_ITP_NO_RECORD   0x1A0u

/* 64-bit counters, low word at the offset */
#define HC_ITP_LOW_WORD    0x000u
#define HC_ITP_HIGH_WORD   0x004u

/* Reset values */
#define HC_ITP_ID_VALUE          0x48434954u
#define HC_ITP_CTRL_RESET        0x00000003u
#define HC_ITP_AGE_PERIOD_RESET  0x0000000Au
#define HC_ITP_STATUS_RESET      0x00000001u
#define HC_ITP_COUNTER_RESET     0x00000000u

/* CTRL fields */
#define HC_ITP_CTRL_EN      (1u << 0)
#define HC_ITP_CTRL_AGE_EN  (1u << 1)

/* AGE_PERIOD fields */
#define HC_ITP_AGE_PERIOD_SHIFT  0u
#define HC_ITP_AGE_PERIOD_MASK   0x1Fu

/* STATUS fields, read-only */
#define HC_ITP_STATUS_SWEEP_BUSY  (1u << 0)
#define HC_ITP_STATUS_AGE_BUSY    (1u << 1)

/*
 * Read a 64-bit counter. The low word must be read first because that read
 * latches the high word, so the pair is consistent even while it counts.
 */
static inline uint64_t hc_itp_read_counter(const volatile uint32_t *base, uint32_t offset)
{
    uint32_t low = base[(offset + HC_ITP_LOW_WORD) / 4u];
    uint32_t high = base[(offset + HC_ITP_HIGH_WORD) / 4u];

    return ((uint64_t)high << 32) | low;
}

#endif /* HC_ITP_REGS_H */
