// Cycle-ordered reference model of Hogchoker-BPU
#include "hc_model.h"

#include <algorithm>
#include <cstdio>

namespace hc {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string hex(u128 value) {
  uint64_t high = uint64_t(value >> 64);
  if (high == 0) return hex(uint64_t(value));
  char text[48];
  std::snprintf(text, sizeof text, "0x%llx%016llx", static_cast<unsigned long long>(high),
                static_cast<unsigned long long>(uint64_t(value)));
  return text;
}

std::string dec(uint64_t value) { return std::to_string(value); }

std::string thread_name(const char *what, unsigned tid) {
  return std::string(what) + " t" + dec(tid);
}

}  // namespace

OutcomeExport indirect_outcome(const Block &block, const Outcome &outcome) {
  ItpOutcome exported = itp_outcome(block, outcome);
  OutcomeExport result;
  result.valid = true;
  result.ind = exported.ind;
  result.misp = exported.misp;
  result.target = itp_pc(exported.target);
  return result;
}

Model::Model() = default;

// The predictor's attachment is part of the bench, not of the reset domain
void Model::reset() {
  bool keep_echo = echo;
  bool keep_attached = itp_attached_;
  *this = Model();
  echo = keep_echo;
  itp_attached_ = keep_attached;
}

bool Model::sweep_done() const {
  for (unsigned rows : sweep_tage_rows_) {
    if (rows != kTageRows) return false;
  }
  return sweep_btb_rows_ == kSweepRows && sweep_bim_rows_ == kBimRows;
}

bool Model::Buffered::finished() const {
  if (packet.btb.valid && !btb_done) return false;
  if (packet.bim.valid && !bim_done) return false;
  for (unsigned table = 0; table < kTageTables; table++) {
    if (packet.tage[table].valid && !tage_done[table]) return false;
  }
  return true;
}

int Model::mismatch(const std::string &what, const std::string &expected, const std::string &seen) {
  char head[64];
  std::snprintf(head, sizeof head, "MISMATCH cycle=%lld ", static_cast<long long>(now_));
  last_mismatch = head + what + " expected=" + expected + " seen=" + seen;
  if (echo) std::printf("%s\n", last_mismatch.c_str());
  return 1;
}

int Model::check(bool agree, const std::string &what, const std::string &expected,
                 const std::string &seen) {
  return agree ? 0 : mismatch(what, expected, seen);
}

bool Model::live(unsigned tid, unsigned handle) const {
  const Entry &entry = entries_[handle % kFtqEntries];
  return entry.held && entry.tid == tid && entry.fetched;
}

unsigned Model::usage(unsigned tid) const {
  const Thread &thread = threads_[tid];
  unsigned leaving = unsigned(std::count_if(thread.leaving.begin(), thread.leaving.end(),
                                            [this](int64_t until) { return until >= now_; }));
  return unsigned(thread.in_flight.size() + thread.ring.size()) + leaving;
}

// The FTQ frees the entry in the processing cycle, so it can be taken again one cycle later
void Model::discard(unsigned handle) {
  entries_[handle].held = false;
  entries_[handle].free_from = now_ + 2;
}

void Model::leave(Thread &thread, size_t count, int64_t until) {
  while (!thread.leaving.empty() && thread.leaving.front() < now_) thread.leaving.pop_front();
  thread.leaving.insert(thread.leaving.end(), count, until);
}

unsigned Model::lowest_free() const {
  for (unsigned index = 0; index < kFtqEntries; index++) {
    if (!entries_[index].held && entries_[index].free_from <= now_) return index;
  }
  return kFtqEntries;
}

// The predictor's registered hit and target of this cycle, 48-bit
bool Model::predictor_hit(uint64_t &target) const {
  ItpPrediction port = itp_attached_ ? itp_.port() : ItpPrediction();
  target = itp_pc(port.target);
  return port.hit;
}

void Model::protocol_error(unsigned bit) {
  errors_ |= bit;
  proto_errors_++;
}

uint64_t Model::counter(unsigned index) const {
  if (index < 3 * kThreads) {
    const ThreadStats &stats = threads_[index / 3].stats;
    switch (index % 3) {
      case 0: return stats.retired;
      case 1: return stats.cond;
      default: return stats.mispredicted;
    }
  }
  if (index == kCounterDropped) return dropped_;
  if (index == kCounterOverrides) return overrides_;
  if (index == kCounterProtoErr) return proto_errors_;
  return 0;
}

int Model::cycle(int64_t number) {
  int64_t previous = now_;
  now_ = number;
  int result = 0;
  if (started_ && number != previous + 1) {
    result = mismatch("cycle", dec(uint64_t(previous + 1)), dec(uint64_t(number)));
  }
  started_ = true;

  buffer_at_start_ = buffer_.size();
  sweep_done_at_start_ = sweep_done();
  granted_ = false;
  allocated_ = false;
  fetched_ = false;
  packet_settled_ = false;
  btb_written_ = false;
  bim_written_ = false;
  sweep_btb_seen_ = false;
  sweep_bim_seen_ = false;
  advanced_ = false;
  usealt_start_ = usealt_;
  read_ = next_read_.valid && next_read_.cycle == now_ ? next_read_ : ReadRows();
  read_seen_ = false;
  override_due_ = false;
  override_seen_ = false;
  tage_written_.fill(0);
  aged_rows_.clear();
  alloc_export_ = AllocExport();
  retire_export_ = RetireExport();
  outcome_export_ = OutcomeExport();
  port_retire_ = RetireExport();
  port_outcome_ = OutcomeExport();
  port_clash_ = false;
  ind_override_due_ = false;
  ind_override_seen_ = false;
  alloc_export_seen_ = false;
  retire_export_seen_ = false;
  outcome_export_seen_ = false;
  itp_lfsr_start_ = itp_.lfsr();
  itp_lookup_seen_ = false;
  itp_predict_seen_ = false;
  itp_record_seen_ = false;
  itp_packet_seen_ = false;
  itp_written_.fill(0);
  return result;
}

int Model::ctrl_write(unsigned ctrl) {
  pred_enable_ = (ctrl & kCtrlPredEn) != 0;
  tage_enable_ = (ctrl & kCtrlTageEn) != 0;
  ras_enable_ = (ctrl & kCtrlRasEn) != 0;
  next_age_enable_ = (ctrl & kCtrlAgeEn) != 0;
  return 0;
}

int Model::age_period(unsigned period) {
  next_age_period_ = period & 31;
  return 0;
}

// Pipeline work at the start of the cycle, after the control writes: the s1
// tagged read, the s2 evaluation, the s3 target and override, and the exports.
void Model::advance() {
  if (advanced_) return;
  advanced_ = true;

  for (unsigned tid = 0; tid < kThreads; tid++) {
    for (InFlight &block : threads_[tid].in_flight) {
      if (block.grant_cycle == now_ - 1) hc::tage_read(block.block, tables_);
      if (block.grant_cycle == now_ - 2) block.overridden = tage_final(block.block, usealt_start_[tid]);
    }
  }

  // s3 takes the predictor's target for a block that ends at an indirect slot
  for (unsigned tid = 0; tid < kThreads; tid++) {
    auto &in_flight = threads_[tid].in_flight;
    if (in_flight.empty() || in_flight.front().grant_cycle != now_ - 3) continue;
    InFlight &block = in_flight.front();
    bool ind = ends_indirect(block.block);
    uint64_t target = 0;
    if (ind && predictor_hit(target)) {
      block.ind_override = target != block.block.next_pc;
      block.block.next_pc = target;
    }
    if (block.overridden || block.ind_override) apply_override(tid);
    if (block.ind_override) {
      ind_override_due_ = true;
      ind_override_tid_ = tid;
    }
    alloc_export_ = AllocExport{true, tid, lowest_free(), ind, block.ind_override, block.block.next_pc};
  }

  // Retire export in u1, outcome export in u3
  if (!retire_exports_.empty() && retire_exports_.front().due == now_) {
    retire_export_ = retire_exports_.front();
    retire_exports_.pop_front();
  }
  if (!outcome_exports_.empty() && outcome_exports_.front().due == now_) {
    outcome_export_ = outcome_exports_.front();
    outcome_exports_.pop_front();
  }
  if (!itp_attached_) return;

  // The predictor's cycle, with the s1 lookup of the block granted last cycle
  ItpInputs inputs;
  inputs.lookup = itp_request_valid_ && itp_request_cycle_ == now_;
  inputs.request = itp_request_;
  inputs.alloc = alloc_export_.valid;
  inputs.alloc_tid = alloc_export_.tid;
  inputs.alloc_handle = alloc_export_.handle;
  inputs.alloc_ind = alloc_export_.ind;
  inputs.alloc_ovr = alloc_export_.ovr;
  inputs.alloc_target = itp_target(alloc_export_.target);
  port_clash_ = (port_retire_.valid && retire_export_.valid) || (port_outcome_.valid && outcome_export_.valid);
  const RetireExport &retire = retire_export_.valid ? retire_export_ : port_retire_;
  const OutcomeExport &outcome = outcome_export_.valid ? outcome_export_ : port_outcome_;
  inputs.retire = retire.valid;
  inputs.retire_tid = retire.tid;
  inputs.retire_handle = retire.handle;
  inputs.outcome = outcome.valid;
  inputs.outcome_value = ItpOutcome{outcome.ind, outcome.misp, itp_target(outcome.target)};
  inputs.age_enable = itp_age_enable_;
  inputs.age_period = itp_age_period_;
  itp_.step(now_, inputs);
}

void Model::apply_override(unsigned tid) {
  Thread &thread = threads_[tid];
  const InFlight &block = thread.in_flight.front();
  override_due_ = true;
  override_tid_ = tid;
  overrides_++;

  // Kill the thread's blocks in s1 and s2, which still count in this cycle
  size_t killed = thread.in_flight.size() - 1;
  thread.in_flight.resize(1);
  leave(thread, killed, now_);

  // The s1 block's stack operation never lands
  if (thread.grant_cycle == now_ - 1) thread.stack = thread.stack_before_grant;

  // Restore from the checkpoint, then apply the final block
  const Checkpoint &checkpoint = block.checkpoint;
  thread.history.head = checkpoint.head;
  thread.history.path = checkpoint.path;
  thread.history.folds = checkpoint.folds;
  push_block(thread.history, block.block);
  thread.stack.ptr = checkpoint.ras_ptr;
  thread.stack.entries[thread.stack.ptr] = checkpoint.ras_top;
  Checkpoint ignored;
  stack_block(thread.stack, block.block, ignored);
  thread.next_pc = block.block.next_pc;
}

bool Model::read_row(unsigned table, unsigned row) const {
  return read_.valid && read_.rows[table] == row;
}

bool Model::expected_read(std::array<unsigned, kTageTables> &rows) {
  rows = read_.rows;
  return read_.valid;
}

int Model::tage_read(bool valid, const std::array<unsigned, kTageTables> &rows) {
  advance();
  if (read_seen_) return mismatch("tage read", "one read per cycle", "second read");
  read_seen_ = true;
  if (valid != read_.valid) {
    return mismatch("tage read", read_.valid ? "read" : "no read", valid ? "read" : "no read");
  }
  for (unsigned table = 0; valid && table < kTageTables; table++) {
    if (rows[table] != read_.rows[table]) {
      return mismatch("tage read T" + dec(table + 1) + " row", dec(read_.rows[table]), dec(rows[table]));
    }
  }
  return 0;
}

int Model::override_event(unsigned tid) {
  advance();
  tid %= kThreads;
  std::string what = thread_name("override", tid);
  if (override_seen_) return mismatch(what, "one override per cycle", "second override");
  override_seen_ = true;
  if (!override_due_) return mismatch(what, "no override", "override");
  return check(tid == override_tid_, what, thread_name("override", override_tid_), what);
}

int Model::grant(unsigned tid, uint64_t pc) {
  advance();
  tid %= kThreads;
  pc &= kVaddrMask;
  Thread &thread = threads_[tid];
  std::string what = thread_name("grant", tid);

  // Eligibility
  if (granted_) return mismatch(what, "one grant per cycle", "second grant");
  if (!sweep_done()) return mismatch(what, "no grant during sweep", "grant");
  if (now_ == stall_cycle_) return mismatch(what, "no grant after four blocked cycles", "grant");
  if (!thread.active) return mismatch(what, "no grant of inactive thread", "grant");
  if (thread.blocked_cycle == now_) return mismatch(what, "no grant after flush", "grant");
  if (pc != thread.next_pc) return mismatch(what + " pc", hex(thread.next_pc), hex(pc));

  // Credit
  unsigned own = usage(tid);
  if (own >= kFtqThreadMax) return mismatch(what + " credit", "U<32", "U=" + dec(own));
  unsigned total = std::max(own + 1, kFtqReserved);
  for (unsigned other = 0; other < kThreads; other++) {
    if (other != tid) total += std::max(usage(other), kFtqReserved);
  }
  if (total > kFtqEntries) {
    return mismatch(what + " credit", "reserved sum<=64", "sum=" + dec(total));
  }

  // The folds kept in place must equal a fresh fold of the history
  const Folds &folds = thread.history.folds;
  Folds fresh = fresh_folds(thread.history);
  for (unsigned table = 0; folds != fresh && table < kTageTables; table++) {
    auto text = [table](const Folds &value) {
      return hex(uint64_t(value.index[table])) + "/" + hex(uint64_t(value.tag1[table])) + "/" +
             hex(uint64_t(value.tag2[table]));
    };
    if (text(folds) != text(fresh)) return mismatch(what + " model fold T" + dec(table + 1), text(fresh), text(folds));
  }

  // Prediction, tagged hashes, speculative history and return stack
  granted_ = true;
  grant_tid_ = tid;
  grant_pc_ = pc;
  InFlight block;
  block.block = predict(tables_, tid, pc, pred_enable_, ras_enable_ ? &thread.stack : nullptr);
  tage_hash(block.block, thread.history.folds, thread.history.path, tage_enable_);
  next_read_.valid = true;
  next_read_.cycle = now_ + 1;
  for (unsigned table = 0; table < kTageTables; table++) {
    next_read_.rows[table] = block.block.snapshot.tage.row(table);
  }
  itp_request_valid_ = true;
  itp_request_cycle_ = now_ + 1;
  itp_request_ = itp_hash(pc, tid, thread.history.folds, thread.history.path, itp_enable_);
  block.checkpoint = push_block(thread.history, block.block);
  stack_before_grant_ = thread.stack;
  thread.stack_before_grant = thread.stack;
  thread.grant_cycle = now_;
  stack_block(thread.stack, block.block, block.checkpoint);
  block.grant_cycle = now_;
  thread.next_pc = block.block.next_pc;
  thread.in_flight.push_back(block);
  return 0;
}

int Model::alloc(unsigned tid, unsigned handle) {
  advance();
  tid %= kThreads;
  Thread &thread = threads_[tid];
  std::string what = thread_name("alloc", tid);

  if (allocated_) return mismatch(what, "one allocation per cycle", "second allocation");
  allocated_ = true;
  if (thread.in_flight.empty()) return mismatch(what, "no block in flight", "handle " + dec(handle));
  const InFlight &block = thread.in_flight.front();
  if (block.grant_cycle + 3 != now_) {
    return mismatch(what + " cycle", dec(uint64_t(block.grant_cycle + 3)), dec(uint64_t(now_)));
  }

  // Lowest free entry
  unsigned lowest = lowest_free();
  if (handle != lowest) {
    return mismatch(what + " handle", lowest == kFtqEntries ? "none free" : dec(lowest), dec(handle));
  }

  Entry &entry = entries_[handle];
  entry = Entry();
  entry.held = true;
  entry.tid = tid;
  entry.block = block.block;
  entry.checkpoint = block.checkpoint;
  entry.alloc_cycle = now_;
  thread.ring.push_back(handle);
  thread.in_flight.pop_front();
  return 0;
}

int Model::fetch(const FetchEvent &event) {
  advance();
  unsigned tid = event.tid % kThreads;
  Thread &thread = threads_[tid];
  std::string what = thread_name("fetch", tid);

  if (fetched_) return mismatch(what, "one transfer per cycle", "second transfer");
  fetched_ = true;
  auto next = std::find_if(thread.ring.begin(), thread.ring.end(),
                           [this](unsigned handle) { return !entries_[handle].fetched; });
  if (next == thread.ring.end() || entries_[*next].alloc_cycle >= now_) {
    return mismatch(what, "no block to present", "handle " + dec(event.handle));
  }
  Entry &entry = entries_[*next];
  entry.fetched = true;

  // Expected port values
  const Block &block = entry.block;
  unsigned valid = (1u << block.slots) - 1;
  unsigned offsets = 0, types = 0, taken = 0;
  unsigned offset_mask = 0, type_mask = 0;
  for (unsigned i = 0; i < block.slots; i++) {
    offsets |= block.slot[i].offset << (4 * i);
    types |= block.slot[i].type << (3 * i);
    taken |= unsigned(block.slot[i].taken) << i;
    offset_mask |= 15u << (4 * i);
    type_mask |= 7u << (3 * i);
  }

  int result = check(event.handle == *next, what + " handle", dec(*next), dec(event.handle));
  if (!result) result = check((event.start_pc & kVaddrMask) == block.start_pc, what + " start_pc",
                              hex(block.start_pc), hex(event.start_pc));
  if (!result) result = check(event.end_offset == block.end_offset, what + " end_offset",
                              dec(block.end_offset), dec(event.end_offset));
  if (!result) result = check(event.taken == block.taken, what + " taken", dec(block.taken),
                              dec(event.taken));
  if (!result) result = check((event.next_pc & kVaddrMask) == block.next_pc, what + " next_pc",
                              hex(block.next_pc), hex(event.next_pc));
  if (!result) result = check((event.slot_valid & 3) == valid, what + " slot_valid", hex(uint64_t(valid)),
                              hex(uint64_t(event.slot_valid)));
  if (!result) result = check((event.slot_offset & offset_mask) == offsets, what + " slot_offset",
                              hex(uint64_t(offsets)), hex(uint64_t(event.slot_offset & offset_mask)));
  if (!result) result = check((event.slot_type & type_mask) == types, what + " slot_type",
                              hex(uint64_t(types)), hex(uint64_t(event.slot_type & type_mask)));
  if (!result) result = check((event.slot_taken & valid) == taken, what + " slot_taken",
                              hex(uint64_t(taken)), hex(uint64_t(event.slot_taken & valid)));
  return result;
}

int Model::packet(bool enqueued, bool dropped) {
  advance();
  if (packet_settled_) return mismatch("packet", "one decision per cycle", "second decision");
  return settle_packet(enqueued, dropped);
}

// u3 of the packet computed last cycle, then u2 of the block retired two
// cycles ago, which sees the records the u3 packet has just pushed.
int Model::settle_packet(bool enqueued, bool dropped) {
  packet_settled_ = true;
  bool expect_enqueue = false;
  bool expect_drop = false;

  if (staged_) {
    staged_ = false;
    if (!staged_packet_.empty() && buffer_at_start_ < kWbufPackets) {
      expect_enqueue = true;
      Buffered buffered;
      buffered.packet = staged_packet_;
      buffered.enqueue_cycle = now_;
      buffer_.push_back(buffered);
      recent_.accept(staged_packet_, now_);
    } else if (!staged_packet_.empty()) {
      expect_drop = true;
      dropped_++;
    }
  }

  unsigned retired = 0;
  if (!jobs_.empty() && jobs_.front().due == now_) {
    TrainJob job = jobs_.front();
    jobs_.pop_front();
    staged_ = true;
    staged_packet_ = train(job.block, job.outcome, recent_, lfsr_, usealt_[job.block.tid]);
    retired = retired_cond(job.block, job.outcome);
    const TageSnapshot &tage = job.block.snapshot.tage;
    for (unsigned i = 0; i < job.block.slots; i++) {
      const BlockSlot &slot = job.block.slot[i];
      if (tage.enabled && slot.type == kCond && job.outcome.resolved[i] && job.outcome.cut.covers(slot.offset)) {
        providers_[tage.provider]++;
      }
    }
  }
  if (age_enable_ && retired != 0) {
    age_count_ += retired;
    if (age_count_ >= (uint64_t(1) << age_period_)) {
      age_count_ = 0;
      age_trigger_ = true;
    }
  }

  auto text = [](bool enqueue, bool drop) {
    return std::string(enqueue ? "enqueue" : drop ? "drop" : "none") + (enqueue && drop ? "+drop" : "");
  };
  return check(enqueued == expect_enqueue && dropped == expect_drop, "packet",
               text(expect_enqueue, expect_drop), text(enqueued, dropped));
}

const Model::Buffered *Model::tage_writer(unsigned table) const {
  if (buffer_.empty()) return nullptr;
  const Buffered &oldest = buffer_.front();
  if (oldest.enqueue_cycle >= now_) return nullptr;
  return oldest.packet.tage[table].valid && !oldest.tage_done[table] ? &oldest : nullptr;
}

const Model::Buffered *Model::writer(bool btb) const {
  if (buffer_.empty()) return nullptr;
  const Buffered &oldest = buffer_.front();
  if (oldest.enqueue_cycle >= now_) return nullptr;
  bool pending = btb ? oldest.packet.btb.valid && !oldest.btb_done
                     : oldest.packet.bim.valid && !oldest.bim_done;
  return pending ? &oldest : nullptr;
}

int Model::btb_write(unsigned way_enable, unsigned row, u128 data, u128 mask, bool sweep) {
  advance();
  way_enable &= 15;
  data &= kEntryMask;
  mask &= kEntryMask;

  // Initialization sweep
  if (sweep) {
    if (sweep_btb_rows_ == kSweepRows) return mismatch("btb sweep", "no write after last row", dec(row));
    if (sweep_btb_seen_) return mismatch("btb sweep", "one row per cycle", "second row " + dec(row));
    sweep_btb_seen_ = true;
    int result = check(row == sweep_btb_rows_, "btb sweep row", dec(sweep_btb_rows_), dec(row));
    if (!result) result = check(way_enable == 15, "btb sweep ways", "0xf", hex(uint64_t(way_enable)));
    if (!result) result = check(mask == kEntryMask, "btb sweep mask", hex(kEntryMask), hex(mask));
    if (!result) result = check(data == 0, "btb sweep data", "0x0", hex(data));
    if (result) return result;
    for (auto &way : tables_.btb) way[row] = 0;
    sweep_btb_rows_++;
    return 0;
  }

  // Training write of the oldest buffered packet
  std::string seen = "row " + dec(row) + " ways " + hex(uint64_t(way_enable));
  if (!sweep_done()) return mismatch("btb write", "none during sweep", seen);
  if (btb_written_) return mismatch("btb write", "one per cycle", seen);
  btb_written_ = true;
  const Buffered *oldest = writer(true);
  if (!oldest) return mismatch("btb write", "none pending", seen);
  if (granted_ && btb_set(grant_pc_, grant_tid_) == row) {
    return mismatch("btb write", "no write to the set read this cycle", seen);
  }

  const BtbWrite &expected = oldest->packet.btb;
  int result = check(row == expected.set, "btb write row", dec(expected.set), dec(row));
  if (!result) result = check(way_enable == 1u << expected.way, "btb write ways",
                              hex(uint64_t(1u << expected.way)), hex(uint64_t(way_enable)));
  if (!result) result = check(mask == expected.mask, "btb write mask", hex(expected.mask), hex(mask));
  u128 care = btb_compare_mask(expected);
  if (!result) result = check(((data ^ expected.data) & care) == 0, "btb write data",
                              hex(expected.data & care), hex(data & care));
  if (result) return result;

  u128 &entry = tables_.btb[expected.way][expected.set];
  entry = (entry & ~expected.mask) | (expected.data & expected.mask);
  buffer_.front().btb_done = true;
  return 0;
}

int Model::bim_write(unsigned row, uint64_t data, uint64_t mask, bool sweep) {
  advance();

  // Initialization sweep
  if (sweep) {
    if (sweep_bim_rows_ == kBimRows) return mismatch("bim sweep", "no write after last row", dec(row));
    if (sweep_bim_seen_) return mismatch("bim sweep", "one row per cycle", "second row " + dec(row));
    sweep_bim_seen_ = true;
    int result = check(row == sweep_bim_rows_, "bim sweep row", dec(sweep_bim_rows_), dec(row));
    if (!result) result = check(mask == ~uint64_t(0), "bim sweep mask", hex(~uint64_t(0)), hex(mask));
    if (!result) result = check(data == kBimInitRow, "bim sweep data", hex(kBimInitRow), hex(data));
    if (result) return result;
    tables_.bim[row] = kBimInitRow;
    sweep_bim_rows_++;
    return 0;
  }

  // Training write of the oldest buffered packet
  std::string seen = "row " + dec(row);
  if (!sweep_done()) return mismatch("bim write", "none during sweep", seen);
  if (bim_written_) return mismatch("bim write", "one per cycle", seen);
  bim_written_ = true;
  const Buffered *oldest = writer(false);
  if (!oldest) return mismatch("bim write", "none pending", seen);
  if (granted_ && bim_row(bim_index(grant_pc_, grant_tid_)) == row) {
    return mismatch("bim write", "no write to the row read this cycle", seen);
  }

  const BimWrite &expected = oldest->packet.bim;
  int result = check(row == expected.row(), "bim write row", dec(expected.row()), dec(row));
  if (!result) result = check(mask == expected.row_mask(), "bim write mask", hex(expected.row_mask()),
                              hex(mask));
  if (!result) result = check(((data ^ expected.row_data()) & mask) == 0, "bim write data",
                              hex(expected.row_data()), hex(data & mask));
  if (result) return result;

  uint64_t &entry = tables_.bim[expected.row()];
  entry = (entry & ~expected.row_mask()) | (expected.row_data() & expected.row_mask());
  buffer_.front().bim_done = true;
  return 0;
}

int Model::tage_write(unsigned table, unsigned row, uint64_t data, uint64_t mask, unsigned source) {
  advance();
  data &= kTageRowMask;
  mask &= kTageRowMask;
  if (table < 1 || table > kTageTables) return mismatch("tage write", "table 1 to 7", dec(table));
  unsigned index = table - 1;
  std::string what = "tage write T" + dec(table);
  std::string seen = "row " + dec(row) + " source " + dec(source);
  if (tage_written_[index]) return mismatch(what, "one write per table per cycle", seen);
  tage_written_[index] = 1 + source;
  uint64_t &stored = tables_.tage[index][row % kTageRows];

  // Initialization sweep
  if (source == kSourceInit) {
    unsigned &rows = sweep_tage_rows_[index];
    if (rows == kTageRows) return mismatch(what + " sweep", "no write after last row", dec(row));
    int result = check(row == rows, what + " sweep row", dec(rows), dec(row));
    if (!result) result = check(mask == kTageRowMask, what + " sweep mask", hex(kTageRowMask), hex(mask));
    if (!result) result = check(data == kTageRowInit, what + " sweep data", hex(kTageRowInit), hex(data));
    if (result) return result;
    stored = kTageRowInit;
    rows++;
    return 0;
  }
  if (!sweep_done()) return mismatch(what, "none during sweep", seen);
  if (read_row(index, row)) return mismatch(what, "no write to the row read in s1", seen);

  // Aging sweep
  if (source == kSourceAging) {
    if (!age_running_ || age_start_ > now_) return mismatch(what, "no aging sweep", seen);
    if (age_done(index)) return mismatch(what + " aging", "table done", seen);
    uint64_t column = (uint64_t(1) << age_column_) | (uint64_t(1) << (age_column_ + kTageEntryWidth));
    int result = check(row == age_pointer_[index], what + " aging row", dec(age_pointer_[index]), dec(row));
    if (!result) result = check(mask == column, what + " aging mask", hex(column), hex(mask));
    if (!result) result = check((data & mask) == 0, what + " aging data", "0x0", hex(data & mask));
    if (result) return result;
    stored &= ~column;
    aged_rows_.push_back({index, row});
    age_pointer_[index]++;
    return 0;
  }

  // Training write of the oldest buffered packet
  if (source != kSourceBuffer) return mismatch(what, "source 0 to 2", dec(source));
  if (!tage_writer(index)) return mismatch(what, "none pending", seen);
  const TageWrite &expected = buffer_.front().packet.tage[index];
  int result = check(row == expected.row(), what + " row", dec(expected.row()), dec(row));
  if (!result) result = check(mask == expected.row_mask(), what + " mask", hex(expected.row_mask()), hex(mask));
  if (!result) result = check(((data ^ expected.row_data()) & mask) == 0, what + " data",
                              hex(expected.row_data()), hex(data & mask));
  if (result) return result;
  stored = (stored & ~expected.row_mask()) | (expected.row_data() & expected.row_mask());
  buffer_.front().tage_done[index] = true;
  return 0;
}

int Model::resolve(const ResolveEvent &event) {
  advance();
  unsigned handle = event.handle % kFtqEntries;
  if (!live(event.tid % kThreads, handle)) {
    protocol_error(kErrHandle);
    return 0;
  }

  Entry &entry = entries_[handle];
  for (unsigned i = 0; i < entry.block.slots; i++) {
    if (entry.block.slot[i].offset == event.offset && entry.outcome.cut.covers(event.offset)) {
      entry.outcome.resolved[i] = true;
      entry.outcome.taken[i] = event.taken;
    }
  }
  return 0;
}

int Model::flush(const FlushEvent &event) {
  advance();
  unsigned tid = event.tid % kThreads;
  unsigned handle = event.handle % kFtqEntries;
  Thread &thread = threads_[tid];
  const FlushRecord &record = event.record;

  // Restart
  if (record.kind == kRestart) {
    leave(thread, thread.in_flight.size() + thread.ring.size(), now_ + 1);
    thread.in_flight.clear();
    for (unsigned held : thread.ring) discard(held);
    thread.ring.clear();
    thread.history = History();
    thread.stack = ReturnStack();
    thread.active = true;
    thread.next_pc = record.pc & kVaddrMask;
    thread.blocked_cycle = now_ + 1;
    return 0;
  }

  if (!live(tid, handle)) {
    protocol_error(kErrHandle);
    return 0;
  }

  // Kill and discard younger blocks, which count until the processing cycle
  leave(thread, thread.in_flight.size(), now_ + 1);
  thread.in_flight.clear();
  while (thread.ring.back() != handle) {
    discard(thread.ring.back());
    thread.ring.pop_back();
    leave(thread, 1, now_ + 1);
  }

  // Cut and record
  Entry &entry = entries_[handle];
  Outcome &outcome = entry.outcome;
  outcome.cut.valid = true;
  outcome.cut.offset = record.offset;
  outcome.cut.inclusive = record.kind != kReplay;
  for (unsigned i = 0; i < entry.block.slots; i++) {
    if (!outcome.cut.covers(entry.block.slot[i].offset)) outcome.resolved[i] = false;
  }
  outcome.record = record;
  outcome.record.valid = true;
  outcome.record.pc &= kVaddrMask;

  // The block granted this cycle is killed in s1 before its stack write lands,
  // so the stack goes back to how it was before that grant.
  if (granted_ && grant_tid_ == tid) thread.stack = stack_before_grant_;

  // History, stack and PC repair
  repair(thread.history, entry.checkpoint, entry.block, outcome.record);
  repair_stack(thread.stack, entry.checkpoint, entry.block, outcome.record);
  thread.next_pc = outcome.record.pc;
  thread.blocked_cycle = now_ + 1;
  return 0;
}

int Model::retire(unsigned tid, unsigned handle, unsigned count) {
  advance();
  tid %= kThreads;
  handle %= kFtqEntries;
  Thread &thread = threads_[tid];
  if (!live(tid, handle)) {
    protocol_error(kErrHandle);
    return 0;
  }
  if (thread.ring.front() != handle) {
    protocol_error(kErrOrder);
    return 0;
  }

  Entry &entry = entries_[handle];
  thread.ring.pop_front();
  discard(handle);
  leave(thread, 1, now_ + 1);
  jobs_.push_back({entry.block, entry.outcome, now_ + 2});
  count_retire(thread.stats, entry.block, entry.outcome, count);

  RetireExport retired{true, now_ + 1, tid, handle};
  retire_exports_.push_back(retired);
  OutcomeExport outcome = indirect_outcome(entry.block, entry.outcome);
  outcome.due = now_ + 3;
  outcome_exports_.push_back(outcome);
  return 0;
}

int Model::itp_ind_override(bool valid, unsigned tid) {
  advance();
  tid %= kThreads;
  if (ind_override_seen_) return mismatch("indirect override", "one call per cycle", "second call");
  ind_override_seen_ = true;
  if (valid != ind_override_due_) {
    return mismatch("indirect override", ind_override_due_ ? thread_name("override", ind_override_tid_) : "none",
                    valid ? thread_name("override", tid) : "none");
  }
  return check(!valid || tid == ind_override_tid_, "indirect override",
               thread_name("override", ind_override_tid_), thread_name("override", tid));
}

int Model::itp_alloc(unsigned tid, unsigned handle, bool ind, bool ovr, uint64_t target) {
  advance();
  tid %= kThreads;
  target &= kVaddrMask;
  std::string what = thread_name("itp alloc", tid);
  if (alloc_export_seen_) return mismatch(what, "one allocation export per cycle", "second");
  alloc_export_seen_ = true;
  const AllocExport &expected = alloc_export_;
  if (!expected.valid) return mismatch(what, "no allocation", "handle " + dec(handle));

  int result = check(tid == expected.tid, what, thread_name("itp alloc", expected.tid), what);
  if (!result) result = check(handle == expected.handle, what + " handle", dec(expected.handle), dec(handle));
  if (!result) result = check(ind == expected.ind, what + " ind", dec(expected.ind), dec(ind));
  if (!result) result = check(ovr == expected.ovr, what + " ovr", dec(expected.ovr), dec(ovr));
  if (!result) result = check(target == expected.target, what + " target", hex(expected.target), hex(target));
  return result;
}

int Model::itp_retire(unsigned tid, unsigned handle) {
  advance();
  tid %= kThreads;
  std::string what = thread_name("itp retire", tid);
  if (retire_export_seen_) return mismatch(what, "one retire export per cycle", "second");
  retire_export_seen_ = true;
  const RetireExport &expected = retire_export_;
  if (!expected.valid) return mismatch(what, "no retire export", "handle " + dec(handle));
  int result = check(tid == expected.tid, what, thread_name("itp retire", expected.tid), what);
  if (!result) result = check(handle == expected.handle, what + " handle", dec(expected.handle), dec(handle));
  return result;
}

int Model::itp_outcome(bool ind, bool misp, uint64_t target) {
  advance();
  target &= kVaddrMask;
  if (outcome_export_seen_) return mismatch("itp outcome", "one outcome export per cycle", "second");
  outcome_export_seen_ = true;
  const OutcomeExport &expected = outcome_export_;
  auto text = [](bool ind_bit, bool misp_bit, uint64_t pc) {
    return "ind " + dec(ind_bit) + " misp " + dec(misp_bit) + " target " + hex(pc);
  };
  if (!expected.valid) return mismatch("itp outcome", "no outcome export", text(ind, misp, target));
  return check(ind == expected.ind && misp == expected.misp && target == expected.target, "itp outcome",
               text(expected.ind, expected.misp, expected.target), text(ind, misp, target));
}

int Model::itp_port_retire(unsigned tid, unsigned handle) {
  if (advanced_) return mismatch("itp port retire", "before the cycle's first event", "after it");
  port_retire_ = RetireExport{true, now_, tid % kThreads, handle % kItpHandles};
  return 0;
}

int Model::itp_port_outcome(bool ind, bool misp, uint64_t target) {
  if (advanced_) return mismatch("itp port outcome", "before the cycle's first event", "after it");
  port_outcome_ = OutcomeExport{true, now_, ind, misp, target & kVaddrMask};
  return 0;
}

int Model::end_cycle() {
  advance();
  int result = 0;
  if (!packet_settled_) result |= settle_packet(false, false);

  // Allocations, reads and overrides that did not happen
  for (unsigned tid = 0; tid < kThreads; tid++) {
    Thread &thread = threads_[tid];
    while (!thread.in_flight.empty() && thread.in_flight.front().grant_cycle + 3 <= now_) {
      result |= mismatch(thread_name("alloc", tid),
                         "block granted in cycle " + dec(uint64_t(thread.in_flight.front().grant_cycle)),
                         "none");
      thread.in_flight.pop_front();
    }
  }
  if (read_.valid && !read_seen_) result |= mismatch("tage read", "read", "none");
  if (override_due_ && !override_seen_) {
    result |= mismatch(thread_name("override", override_tid_), "override", "none");
  }

  // Exports to an attached predictor, whose override monitor is reported every cycle
  if (itp_attached_) {
    if (!ind_override_seen_) {
      result |= mismatch("indirect override", ind_override_due_ ? thread_name("override", ind_override_tid_) : "a call",
                         "none");
    }
    if (alloc_export_.valid && !alloc_export_seen_) {
      result |= mismatch(thread_name("itp alloc", alloc_export_.tid), "handle " + dec(alloc_export_.handle), "none");
    }
    if (retire_export_.valid && !retire_export_seen_) {
      result |= mismatch(thread_name("itp retire", retire_export_.tid), "handle " + dec(retire_export_.handle),
                         "none");
    }
    if (outcome_export_.valid && !outcome_export_seen_) result |= mismatch("itp outcome", "outcome", "none");
    if (port_clash_) result |= mismatch("itp port", "testbench retire or outcome in an idle cycle", "export busy");
  }

  // Buffered BTB and bimodal writes that could have gone. Any write waiting for a read makes the cycle blocked.
  bool blocked = false;
  const bool buffer_ready = !buffer_.empty() && buffer_.front().enqueue_cycle < now_;
  if (buffer_ready) {
    const Buffered &oldest = buffer_.front();
    const Packet &packet = oldest.packet;
    if (packet.btb.valid && !oldest.btb_done) {
      if (granted_ && btb_set(grant_pc_, grant_tid_) == packet.btb.set) {
        blocked = true;
      } else {
        result |= mismatch("btb write", "row " + dec(packet.btb.set) + " way " + dec(packet.btb.way), "none");
      }
    }
    if (packet.bim.valid && !oldest.bim_done) {
      if (granted_ && bim_row(bim_index(grant_pc_, grant_tid_)) == packet.bim.row()) {
        blocked = true;
      } else {
        result |= mismatch("bim write", "row " + dec(packet.bim.row()), "none");
      }
    }
  }

  // Tagged ports: the oldest packet and the aging sweep each go when their row is not
  // read, and the priority bit picks one when both can. The state below is rebuilt as
  // it was at the start of the cycle, before this cycle's writes.
  const bool sweeping = age_running_ && age_start_ <= now_;
  for (unsigned table = 0; table < kTageTables; table++) {
    const unsigned written = tage_written_[table];
    if (written == 1 + kSourceInit) continue;
    const bool buffer_wrote = written == 1 + kSourceBuffer;
    const bool sweep_wrote = written == 1 + kSourceAging;

    bool buffer_pending = false;
    unsigned buffer_row = 0;
    if (buffer_ready) {
      const Buffered &oldest = buffer_.front();
      const TageWrite &write = oldest.packet.tage[table];
      buffer_pending = write.valid && (!oldest.tage_done[table] || buffer_wrote);
      buffer_row = write.row();
    }
    const bool sweep_pending = sweeping && (!age_done(table) || sweep_wrote);
    const unsigned sweep_row = age_pointer_[table] - (sweep_wrote ? 1 : 0);
    const bool buffer_can = buffer_pending && !read_row(table, buffer_row);
    const bool sweep_can = sweep_pending && !read_row(table, sweep_row);
    if ((buffer_pending && !buffer_can) || (sweep_pending && !sweep_can)) blocked = true;

    unsigned expected = 0;
    if (buffer_can && sweep_can) {
      expected = 1 + (sweep_first_[table] ? kSourceAging : kSourceBuffer);
      sweep_first_[table] = !sweep_first_[table];
    } else if (buffer_can) {
      expected = 1 + kSourceBuffer;
    } else if (sweep_can) {
      expected = 1 + kSourceAging;
    }
    if (written == expected) continue;
    auto text = [&](unsigned source) -> std::string {
      if (source == 1 + kSourceBuffer) return "buffer row " + dec(buffer_row);
      if (source == 1 + kSourceAging) return "aging row " + dec(sweep_row);
      return "none";
    };
    result |= mismatch("tage write T" + dec(table + 1) + " port", text(expected), text(written));
  }
  if (buffer_ready && buffer_.front().finished()) buffer_.pop_front();

  // The sweep ends with the cycle of its last write
  if (sweeping) {
    bool finished = true;
    for (unsigned table = 0; table < kTageTables; table++) finished &= age_done(table);
    if (finished) age_running_ = false;
  }

  // Rows written by the aging sweep clear their column in records held at the start of the cycle
  for (const auto &aged : aged_rows_) recent_.clear_column(aged.first, aged.second, age_column_, now_);

  // A sweep requested in u2 starts next cycle unless one is running
  if (age_trigger_) {
    age_trigger_ = false;
    bool running = age_running_ || !aged_rows_.empty();
    if (!running) {
      age_running_ = true;
      age_start_ = now_ + 1;
      age_pointer_.fill(0);
      age_column_ = age_next_column_;
      age_next_column_ ^= 1;
    }
  }

  // Wait bound
  if (now_ == stall_cycle_ || !blocked) {
    blocked_cycles_ = 0;
  } else if (++blocked_cycles_ == kWaitLimit) {
    stall_cycle_ = now_ + 1;
  }

  // Sweep keeps one row per cycle once it has started
  if (sweep_btb_rows_ > 0 && !sweep_done_at_start_) {
    if (!sweep_btb_seen_ && sweep_btb_rows_ < kSweepRows) {
      result |= mismatch("btb sweep", "row " + dec(sweep_btb_rows_), "none");
    }
    if (!sweep_bim_seen_ && sweep_bim_rows_ < kBimRows) {
      result |= mismatch("bim sweep", "row " + dec(sweep_bim_rows_), "none");
    }
    for (unsigned table = 0; table < kTageTables; table++) {
      if (tage_written_[table] != 1 + kSourceInit && sweep_tage_rows_[table] < kTageRows) {
        result |= mismatch("tage write T" + dec(table + 1) + " sweep", "row " + dec(sweep_tage_rows_[table]),
                           "none");
      }
    }
  }

  // Predictor events that did not come
  if (itp_attached_) {
    const ItpCycle &expected = itp_.cycle();
    if (!itp_lookup_seen_) result |= mismatch("itp lookup", expected.lookup_valid ? "valid" : "a call", "none");
    if (!itp_predict_seen_) {
      result |= mismatch("itp predict", expected.port.hit ? "hit " + hex(itp_pc(expected.port.target)) : "a call",
                         "none");
    }
    if (expected.record && !itp_record_seen_) {
      result |= mismatch("itp record", "handle " + dec(expected.record_handle), "none");
    }
    if ((expected.enqueue || expected.drop) && !itp_packet_seen_) {
      result |= mismatch("itp packet", expected.enqueue ? "enqueue" : "drop", "none");
    }
    const bool init_row = sweep_btb_seen_ && sweep_btb_rows_ - 1 < kItpRows;
    for (unsigned table = 0; table < kItpTables; table++) {
      std::string what = "itp write T" + dec(table + 1);
      const ItpTableWrite &write = expected.writes[table];
      if (write.valid && itp_written_[table] != 1 + write.source) {
        result |= mismatch(what, "row " + dec(write.row) + " source " + dec(write.source), "none");
      }
      if (init_row && itp_written_[table] != 1 + kItpSourceInit) {
        result |= mismatch(what + " sweep", "row " + dec(sweep_btb_rows_ - 1), "none");
      }
    }
  }

  age_enable_ = next_age_enable_;
  age_period_ = next_age_period_;
  itp_age_enable_ = next_itp_age_enable_;
  itp_age_period_ = next_itp_age_period_;
  return result;
}

// Predictor events

const ItpCycle &Model::itp_expected() {
  advance();
  return itp_.cycle();
}

const AllocExport &Model::alloc_expected() {
  advance();
  return alloc_export_;
}

const RetireExport &Model::retire_expected() {
  advance();
  return retire_export_;
}

const OutcomeExport &Model::outcome_expected() {
  advance();
  return outcome_export_;
}

bool Model::ind_override_expected(unsigned &tid) {
  advance();
  tid = ind_override_tid_;
  return ind_override_due_;
}

int Model::itp_ctrl_write(unsigned ctrl) {
  itp_enable_ = (ctrl & 1) != 0;
  next_itp_age_enable_ = (ctrl & 2) != 0;
  return 0;
}

int Model::itp_age_period(unsigned period) {
  next_itp_age_period_ = period & 31;
  return 0;
}

int Model::itp_lookup(bool valid, const std::array<unsigned, kItpTables> &rows,
                      const std::array<unsigned, kItpTables> &tags) {
  advance();
  if (!itp_attached_) return mismatch("itp lookup", "no predictor attached", "lookup");
  if (itp_lookup_seen_) return mismatch("itp lookup", "one per cycle", "second lookup");
  itp_lookup_seen_ = true;
  const ItpCycle &expected = itp_.cycle();
  if (valid != expected.lookup_valid) {
    return mismatch("itp lookup", expected.lookup_valid ? "valid" : "not valid", valid ? "valid" : "not valid");
  }
  for (unsigned table = 0; valid && table < kItpTables; table++) {
    std::string what = "itp lookup T" + dec(table + 1);
    if (rows[table] != expected.rows[table]) return mismatch(what + " row", dec(expected.rows[table]), dec(rows[table]));
    if (tags[table] != expected.tags[table]) {
      return mismatch(what + " tag", hex(uint64_t(expected.tags[table])), hex(uint64_t(tags[table])));
    }
  }
  return 0;
}

int Model::itp_predict(bool hit, uint64_t target) {
  advance();
  target &= kVaddrMask;
  if (itp_predict_seen_) return mismatch("itp predict", "one per cycle", "second call");
  itp_predict_seen_ = true;
  ItpPrediction expected = itp_attached_ ? itp_.cycle().port : ItpPrediction();
  auto text = [](bool hit_bit, uint64_t pc) { return hit_bit ? "hit " + hex(pc) : "no hit " + hex(pc); };
  return check(hit == expected.hit && target == itp_pc(expected.target), "itp predict",
               text(expected.hit, itp_pc(expected.target)), text(hit, target));
}

int Model::itp_record(unsigned handle, bool valid, const std::array<uint32_t, kItpRecordWords> &data) {
  advance();
  if (!itp_attached_) return mismatch("itp record", "no predictor attached", "record");
  if (itp_record_seen_) return mismatch("itp record", "one per cycle", "second record");
  itp_record_seen_ = true;
  const ItpCycle &expected = itp_.cycle();
  if (!expected.record) return mismatch("itp record", "none", "handle " + dec(handle));
  int result = check(handle == expected.record_handle, "itp record handle", dec(expected.record_handle), dec(handle));
  if (!result) result = check(valid == expected.record_valid, "itp record valid", dec(expected.record_valid), dec(valid));
  if (result || !valid) return result;

  // Field by field, so that a mismatch names its field
  const ItpRecord seen = itp_record_from_bits(data);
  const ItpRecord &want = expected.record_data;
  auto field = [&](const char *name, uint64_t good, uint64_t got) {
    if (!result && good != got) result = mismatch(std::string("itp record ") + name, hex(good), hex(got));
  };
  field("EN", want.enabled, seen.enabled);
  field("HIT", want.hits, seen.hits);
  field("PROV", want.provider, seen.provider);
  field("ALT", want.alternate, seen.alternate);
  for (unsigned table = 0; table < kItpTables; table++) {
    std::string suffix = " T" + dec(table + 1);
    field(("IDX" + suffix).c_str(), want.index[table], seen.index[table]);
    field(("TAG" + suffix).c_str(), want.tag[table], seen.tag[table]);
    field(("CONF" + suffix).c_str(), want.conf[table], seen.conf[table]);
  }
  field("U", want.u, seen.u);
  field("PTGT", itp_pc(want.provider_target), itp_pc(seen.provider_target));
  field("ATGT", itp_pc(want.alternate_target), itp_pc(seen.alternate_target));
  field("USED", itp_pc(want.used), itp_pc(seen.used));
  field("IND", want.ind, seen.ind);
  return result;
}

int Model::itp_packet(bool enqueued, bool dropped) {
  advance();
  if (!itp_attached_) return mismatch("itp packet", "no predictor attached", "packet");
  if (itp_packet_seen_) return mismatch("itp packet", "one decision per cycle", "second decision");
  itp_packet_seen_ = true;
  const ItpCycle &expected = itp_.cycle();
  auto text = [](bool enqueue, bool drop) {
    return std::string(enqueue ? "enqueue" : drop ? "drop" : "none") + (enqueue && drop ? "+drop" : "");
  };
  return check(enqueued == expected.enqueue && dropped == expected.drop, "itp packet",
               text(expected.enqueue, expected.drop), text(enqueued, dropped));
}

int Model::itp_write(unsigned table, unsigned row, uint64_t data, uint64_t mask, unsigned source) {
  advance();
  if (table < 1 || table > kItpTables) return mismatch("itp write", "table 1 to 5", dec(table));
  unsigned index = table - 1;
  std::string what = "itp write T" + dec(table);
  std::string seen = "row " + dec(row) + " source " + dec(source);
  if (!itp_attached_) return mismatch(what, "no predictor attached", seen);
  if (itp_written_[index]) return mismatch(what, "one write per table per cycle", seen);
  itp_written_[index] = 1 + source;

  // Initialization sweep, row for row with the BPU's own sweep
  if (source == kItpSourceInit) {
    unsigned rows = itp_.init_rows(index);
    if (rows >= kItpRows) return mismatch(what + " sweep", "no write after last row", dec(row));
    int result = check(row == rows, what + " sweep row", dec(rows), dec(row));
    if (!result) {
      bool together = sweep_btb_seen_ && sweep_btb_rows_ - 1 == row;
      result = check(together, what + " sweep row", "with the BPU sweep row",
                     sweep_btb_seen_ ? "BPU row " + dec(sweep_btb_rows_ - 1) : "no BPU sweep row");
    }
    if (!result) result = check(mask == kItpEntryMask, what + " sweep mask", hex(kItpEntryMask), hex(mask));
    if (!result) result = check(data == 0, what + " sweep data", "0x0", hex(data));
    if (result) return result;
    itp_.init_write(index);
    return 0;
  }

  const ItpTableWrite &expected = itp_.cycle().writes[index];
  if (!expected.valid) return mismatch(what, "none", seen);
  int result = check(source == expected.source, what + " source", dec(expected.source), dec(source));
  if (!result) result = check(row == expected.row, what + " row", dec(expected.row), dec(row));
  if (!result) result = check(mask == expected.mask, what + " mask", hex(expected.mask), hex(mask));
  if (!result) result = check(((data ^ expected.data) & mask) == 0, what + " data", hex(expected.data),
                              hex(data & mask));
  return result;
}

}  // namespace hc
