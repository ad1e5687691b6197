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

// Indirect-target predictor (hc_itp). The model runs its own predictor and its
// BPU takes that predictor's hit and target in s3, so the calls below are checks
// of the RTL against it. Targets are full 48-bit PCs ({pc[47:1], 1'b0}), tables
// are numbered 1 to 5, and packed vectors put table j at bits W*(j-1).
//
// Call order within a cycle, the existing calls included:
//   hcm_cycle
//   hcm_itp_port_retire, hcm_itp_port_outcome
//   hcm_ctrl_write, hcm_age_period, hcm_itp_ctrl_write, hcm_itp_age_period
//   hcm_tage_read, hcm_override, hcm_grant, hcm_alloc, hcm_fetch
//   hcm_itp_lookup, hcm_itp_predict, hcm_itp_ind_override, hcm_itp_alloc, hcm_itp_record
//   hcm_packet, hcm_btb_write, hcm_bim_write, hcm_tage_write
//   hcm_itp_retire, hcm_itp_outcome, hcm_itp_packet, hcm_itp_write (table 1 first)
//   hcm_resolve, hcm_flush, hcm_retire
//   hcm_end_cycle
//
// Which cycles call them:
//   hcm_itp_ctrl_write    APB write to CTRL: the register value after the write
//                         (bit 0 EN, bit 1 AGE_EN)
//   hcm_itp_age_period    APB write to AGE_PERIOD: the value after the write
//   hcm_itp_lookup        every cycle: mon_lookup_valid, mon_lookup_rows (45 bits),
//                         mon_lookup_tags (60 bits)
//   hcm_itp_predict       every cycle: itp_hit and the target
//   hcm_itp_ind_override  every cycle: mon_ind_override_valid and its thread
//   hcm_itp_alloc         cycles with itp_al_valid
//   hcm_itp_record        cycles with mon_record_wr_en: handle, mon_record_wr_valid and
//                         mon_record_wr_data (274 bits)
//   hcm_itp_retire        cycles with itp_rt_valid
//   hcm_itp_outcome       cycles with itp_oc_valid
//   hcm_itp_packet        cycles with mon_pkt_enqueue or mon_pkt_drop
//   hcm_itp_write         once per table written: 64-bit data and mask, source 0 write
//                         buffer, 1 aging sweep, 2 initialization sweep
// With the predictor attached, hcm_end_cycle reports a mismatch for a cycle
// without hcm_itp_lookup, hcm_itp_predict or hcm_itp_ind_override, and for an
// expected allocation, record, retire, outcome, packet decision or table write
// that did not come. The initialization sweep writes row r of every table in
// the cycle of the BPU's sweep row r.
int hcm_itp_ctrl_write(int ctrl);
int hcm_itp_age_period(int period);
int hcm_itp_lookup(int valid, const svBitVecVal *rows, const svBitVecVal *tags);
int hcm_itp_predict(int hit, long long target);
int hcm_itp_ind_override(int valid, int tid);
int hcm_itp_alloc(int tid, int handle, int ind, int ovr, long long target);
int hcm_itp_record(int handle, int valid, const svBitVecVal *data);
int hcm_itp_retire(int tid, int handle);
int hcm_itp_outcome(int ind, int misp, long long target);
int hcm_itp_packet(int enqueued, int dropped);
int hcm_itp_write(int table_number, int row, const svBitVecVal *data, const svBitVecVal *mask,
                  int source);

// The testbench's own retire or outcome at the predictor's ports, in a cycle in which
// the BPU exports none. Called right after hcm_cycle. The predictor takes it as it
// would take the export, and an export in the same cycle is a mismatch.
int hcm_itp_port_retire(int tid, int handle);
int hcm_itp_port_outcome(int ind, int misp, long long target);

// The predictor's t3 training of the current cycle: bit 0 a training, bit 1 its
// record valid. Valid once the cycle's first event has been given.
int hcm_itp_training(void);

// Attaches (1, the default) or detaches (0) the predictor. Detached, the model's
// s3 sees no hit, hcm_itp_predict must show no hit, the BPU's exports
// (hcm_itp_alloc, hcm_itp_retire, hcm_itp_outcome, hcm_itp_ind_override) are
// checked when called but not required, and lookup, record, packet and write
// calls are mismatches. The setting survives hcm_reset.
int hcm_itp_enable(int on);

// Predictor counters as its register block should show them once training is
// idle: 3*t + 0 IND, 3*t + 1 MISP, 3*t + 2 USED (t = 0..3), 12 OVERRIDES,
// 13 ALLOCS, 14 ALLOC_FAIL, 15 DROPPED, 16 NO_RECORD. Other indices give -1.
long long hcm_itp_counter(int index);

// Predictor LFSR as held at the start of the current cycle
int hcm_itp_lfsr(void);

// Trained indirect branches whose provider was table 1..5, or no table for 0
long long hcm_itp_provider_count(int table_number);

// Counters as the register block should show them once training is idle.
// index: 3*t + 0 retired instructions, 3*t + 1 conditional branches,
// 3*t + 2 conditional mispredictions (t = 0..3), 12 dropped packets,
// 13 overrides (TAGE and indirect), 14 protocol errors.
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
