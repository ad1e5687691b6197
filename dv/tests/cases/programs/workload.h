/* Common routines for the trace workloads */
#ifndef WORKLOAD_H
#define WORKLOAD_H

#include <stdint.h>

/* 32-bit LCG, upper bits only because the low bits cycle quickly */
static inline uint32_t next_random(uint32_t *state)
{
    *state = *state * 1664525u + 1013904223u;
    return *state >> 8;
}

#endif
