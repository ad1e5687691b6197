// DPI-C entry points of the reference model, called by the testbench once per event
#ifndef HC_MODEL_DPI_H
#define HC_MODEL_DPI_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Every call returns 0 when the event agrees with the model. A non-zero value
// means a mismatch; the model has already printed cycle, expected and seen.

// Reset and run control. The control writes of a cycle come first:
// CTRL (bit 0 PRED_EN, 1 TAGE_EN, 2 RAS_EN, 3 AGE_EN) and AGE_PERIOD.
int hcm_reset(int seed);
int hcm_cycle(long long cycle);
int hcm_ctrl_write(int ctrl);
int hcm_age_period(int period);

// Prediction events, in this order within a cycle. rows holds the s1 row of
// table i at bits 10*(i-1)+9 : 10*(i-1); hcm_override is called only in a
// cycle with an override.
int hcm_tage_read(int row_valid, const svBitVecVal *rows);
int hcm_override(int tid);
int hcm_grant(int tid, long long pc);
int hcm_alloc(int tid, int handle);
int hcm_fetch(int tid, int handle, long long start_pc, int end_offset, int taken,
              long long next_pc, int slot_valid, int slot_offset, int slot_type,
              int slot_taken);

// Training events: buffer decision first, then the table writes of the cycle,
// tagged tables 1 to 7 last. A tagged write has 44-bit data and mask and a
// source: 0 write buffer, 1 aging sweep, 2 initialization sweep.
int hcm_packet(int enqueued, int dropped);
int hcm_btb_write(int way_enable, int row, const svBitVecVal *data,
                  const svBitVecVal *mask, int sweep);
int hcm_bim_write(int row, const svBitVecVal *data, const svBitVecVal *mask,
                  int sweep);
int hcm_tage_write(int table, int row, const svBitVecVal *data,
                   const svBitVecVal *mask, int source);

// Port inputs of the cycle, in this order
int hcm_resolve(int tid, int handle, int offset, int type, int rvc, int taken,
                long long target);
int hcm_flush(int tid, int kind, int handle, int offset, int type, int rvc,
              int taken, long long pc);
int hcm_retire(int tid, int handle, int count);

// End of cycle: checks what must have happened by now
int hcm_end_cycle(void);

// Counters as the register block should show them once training is idle.
// index: 3*t + 0 retired instructions, 3*t + 1 conditional branches,
// 3*t + 2 conditional mispredictions (t = 0..3), 12 dropped packets,
// 13 overrides, 14 protocol errors.
long long hcm_counter(int index);

// Use-alternate counter of a thread as held during the current cycle
long long hcm_usealt(int tid);

// Trained conditional slots whose provider was table 1..7, or the bimodal base for 0
long long hcm_provider_count(int table_number);

// Sticky STATUS error bits as the model has them (bit 1 ERR_HANDLE, bit 2 ERR_ORDER)
int hcm_status_errors(void);
int hcm_clear_errors(int w1c);

#ifdef __cplusplus
}
#endif

#endif
