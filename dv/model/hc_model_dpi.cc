// DPI-C wrappers around the reference model
#include "hc_model_dpi.h"

#include "hc_model.h"

namespace {

hc::Model model;

// Field j of a vector of equal fields
unsigned field_of(const svBitVecVal *words, unsigned index, unsigned width) {
  unsigned value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = index * width + bit;
    value |= ((words[position / 32] >> (position % 32)) & 1u) << bit;
  }
  return value;
}

hc::u128 to_u128(const svBitVecVal *words, unsigned width) {
  hc::u128 value = 0;
  for (unsigned word = 0; word * 32 < width; word++) value |= hc::u128(words[word]) << (32 * word);
  return value & hc::field_mask(0, width);
}

}  // namespace

// The model starts from the post-sweep table values, so the seed has no use yet.
int hcm_reset(int) {
  model.reset();
  return 0;
}

int hcm_cycle(long long cycle) { return model.cycle(cycle); }

int hcm_ctrl_write(int ctrl) { return model.ctrl_write(unsigned(ctrl)); }

int hcm_age_period(int period) { return model.age_period(unsigned(period)); }

int hcm_tage_read(int row_valid, const svBitVecVal *rows) {
  std::array<unsigned, hc::kTageTables> row{};
  hc::u128 packed = to_u128(rows, 10 * hc::kTageTables);
  for (unsigned table = 0; table < hc::kTageTables; table++) row[table] = unsigned(packed >> (10 * table)) & 1023;
  return model.tage_read(row_valid != 0, row);
}

int hcm_override(int tid) { return model.override_event(unsigned(tid)); }

int hcm_grant(int tid, long long pc) { return model.grant(unsigned(tid), uint64_t(pc)); }

int hcm_alloc(int tid, int handle) { return model.alloc(unsigned(tid), unsigned(handle)); }

int hcm_fetch(int tid, int handle, long long start_pc, int end_offset, int taken,
              long long next_pc, int slot_valid, int slot_offset, int slot_type,
              int slot_taken) {
  hc::FetchEvent event;
  event.tid = unsigned(tid);
  event.handle = unsigned(handle);
  event.start_pc = uint64_t(start_pc);
  event.end_offset = unsigned(end_offset);
  event.taken = taken != 0;
  event.next_pc = uint64_t(next_pc);
  event.slot_valid = unsigned(slot_valid);
  event.slot_offset = unsigned(slot_offset);
  event.slot_type = unsigned(slot_type);
  event.slot_taken = unsigned(slot_taken);
  return model.fetch(event);
}

int hcm_packet(int enqueued, int dropped) { return model.packet(enqueued != 0, dropped != 0); }

int hcm_btb_write(int way_enable, int row, const svBitVecVal *data, const svBitVecVal *mask,
                  int sweep) {
  return model.btb_write(unsigned(way_enable), unsigned(row), to_u128(data, hc::kEntryWidth),
                         to_u128(mask, hc::kEntryWidth), sweep != 0);
}

int hcm_bim_write(int row, const svBitVecVal *data, const svBitVecVal *mask, int sweep) {
  return model.bim_write(unsigned(row), uint64_t(to_u128(data, 64)), uint64_t(to_u128(mask, 64)),
                         sweep != 0);
}

int hcm_tage_write(int table, int row, const svBitVecVal *data, const svBitVecVal *mask, int source) {
  return model.tage_write(unsigned(table), unsigned(row), uint64_t(to_u128(data, 44)),
                          uint64_t(to_u128(mask, 44)), unsigned(source));
}

int hcm_resolve(int tid, int handle, int offset, int, int, int taken, long long) {
  hc::ResolveEvent event;
  event.tid = unsigned(tid);
  event.handle = unsigned(handle);
  event.offset = unsigned(offset) & 15;
  event.taken = taken != 0;
  return model.resolve(event);
}

int hcm_flush(int tid, int kind, int handle, int offset, int type, int rvc, int taken,
              long long pc) {
  hc::FlushEvent event;
  event.tid = unsigned(tid);
  event.handle = unsigned(handle);
  event.record.valid = true;
  event.record.kind = unsigned(kind) & 3;
  event.record.offset = unsigned(offset) & 15;
  event.record.type = unsigned(type) & 7;
  event.record.rvc = rvc != 0;
  event.record.taken = taken != 0;
  event.record.pc = uint64_t(pc);
  return model.flush(event);
}

int hcm_retire(int tid, int handle, int count) {
  return model.retire(unsigned(tid), unsigned(handle), unsigned(count));
}

int hcm_end_cycle(void) { return model.end_cycle(); }

long long hcm_counter(int index) { return (long long)model.counter(unsigned(index)); }

long long hcm_usealt(int tid) { return (long long)model.usealt(unsigned(tid)); }

long long hcm_provider_count(int table) { return (long long)model.provider_count(unsigned(table)); }

int hcm_status_errors(void) { return int(model.status_errors()); }

int hcm_clear_errors(int w1c) {
  model.clear_errors(unsigned(w1c));
  return 0;
}

int hcm_itp_ctrl_write(int ctrl) { return model.itp_ctrl_write(unsigned(ctrl)); }

int hcm_itp_age_period(int period) { return model.itp_age_period(unsigned(period)); }

int hcm_itp_lookup(int valid, const svBitVecVal *rows, const svBitVecVal *tags) {
  std::array<unsigned, hc::kItpTables> row{}, tag{};
  for (unsigned table = 0; table < hc::kItpTables; table++) {
    row[table] = field_of(rows, table, hc::kItpIndexWidth);
    tag[table] = field_of(tags, table, hc::kTageTagWidth);
  }
  return model.itp_lookup(valid != 0, row, tag);
}

int hcm_itp_predict(int hit, long long target) { return model.itp_predict(hit != 0, uint64_t(target)); }

int hcm_itp_ind_override(int valid, int tid) { return model.itp_ind_override(valid != 0, unsigned(tid)); }

int hcm_itp_alloc(int tid, int handle, int ind, int ovr, long long target) {
  return model.itp_alloc(unsigned(tid), unsigned(handle), ind != 0, ovr != 0, uint64_t(target));
}

int hcm_itp_record(int handle, int valid, const svBitVecVal *data) {
  std::array<uint32_t, hc::kItpRecordWords> words{};
  for (unsigned word = 0; word < hc::kItpRecordWords; word++) words[word] = data[word];
  words[hc::kItpRecordWords - 1] &= (1u << (hc::kItpRecordWidth % 32)) - 1;
  return model.itp_record(unsigned(handle), valid != 0, words);
}

int hcm_itp_retire(int tid, int handle) { return model.itp_retire(unsigned(tid), unsigned(handle)); }

int hcm_itp_outcome(int ind, int misp, long long target) {
  return model.itp_outcome(ind != 0, misp != 0, uint64_t(target));
}

int hcm_itp_packet(int enqueued, int dropped) { return model.itp_packet(enqueued != 0, dropped != 0); }

int hcm_itp_write(int table, int row, const svBitVecVal *data, const svBitVecVal *mask, int source) {
  return model.itp_write(unsigned(table), unsigned(row), uint64_t(to_u128(data, 64)), uint64_t(to_u128(mask, 64)),
                         unsigned(source));
}

int hcm_itp_port_retire(int tid, int handle) { return model.itp_port_retire(unsigned(tid), unsigned(handle)); }

int hcm_itp_port_outcome(int ind, int misp, long long target) {
  return model.itp_port_outcome(ind != 0, misp != 0, uint64_t(target));
}

int hcm_itp_training(void) {
  const hc::ItpCycle &cycle = model.itp_expected();
  return int(cycle.train) | int(cycle.train_record_valid) << 1;
}

int hcm_itp_enable(int on) {
  model.itp_enable(on != 0);
  return 0;
}

long long hcm_itp_counter(int index) {
  if (index < 0 || index >= int(hc::kItpCounters)) return -1;
  return (long long)model.itp().counter(unsigned(index));
}

int hcm_itp_lfsr(void) { return int(model.itp_lfsr()); }

long long hcm_itp_provider_count(int table) { return (long long)model.itp().provider_count(unsigned(table)); }
