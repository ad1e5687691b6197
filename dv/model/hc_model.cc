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

Model::Model() = default;

void Model::reset() {
  bool keep_echo = echo;
  *this = Model();
  echo = keep_echo;
}

bool Model::sweep_done() const {
  return sweep_btb_rows_ == kSweepRows && sweep_bim_rows_ == kBimRows;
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
  return unsigned(threads_[tid].in_flight.size() + threads_[tid].ring.size());
}

// The FTQ frees the entry in the processing cycle, so it can be taken again one cycle later
void Model::discard(unsigned handle) {
  entries_[handle].held = false;
  entries_[handle].free_from = now_ + 2;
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
  return result;
}

int Model::ctrl_write(unsigned ctrl) {
  pred_enable_ = (ctrl & kCtrlPredEn) != 0;
  ras_enable_ = (ctrl & kCtrlRasEn) != 0;
  return 0;
}

int Model::grant(unsigned tid, uint64_t pc) {
  tid %= kThreads;
  pc &= kVaddrMask;
  Thread &thread = threads_[tid];
  std::string what = thread_name("grant", tid);

  // Eligibility
  if (granted_) return mismatch(what, "one grant per cycle", "second grant");
  if (!sweep_done()) return mismatch(what, "no grant during sweep", "grant");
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

  // Prediction, speculative history and return stack
  granted_ = true;
  grant_tid_ = tid;
  grant_pc_ = pc;
  InFlight block;
  block.block = predict(tables_, tid, pc, pred_enable_, ras_enable_ ? &thread.stack : nullptr);
  block.checkpoint = push_block(thread.history, block.block);
  stack_before_grant_ = thread.stack;
  stack_block(thread.stack, block.block, block.checkpoint);
  block.grant_cycle = now_;
  thread.next_pc = block.block.next_pc;
  thread.in_flight.push_back(block);
  return 0;
}

int Model::alloc(unsigned tid, unsigned handle) {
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
  unsigned lowest = kFtqEntries;
  for (unsigned index = 0; index < kFtqEntries && lowest == kFtqEntries; index++) {
    if (!entries_[index].held && entries_[index].free_from <= now_) lowest = index;
  }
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
  if (packet_settled_) return mismatch("packet", "one decision per cycle", "second decision");
  return settle_packet(enqueued, dropped);
}

int Model::settle_packet(bool enqueued, bool dropped) {
  packet_settled_ = true;
  bool expect_enqueue = false;
  bool expect_drop = false;

  if (!jobs_.empty() && jobs_.front().due == now_) {
    TrainJob job = jobs_.front();
    jobs_.pop_front();
    Packet packet = train(job.block, job.outcome, recent_, lfsr_);
    if (!packet.empty() && buffer_at_start_ < kWbufPackets) {
      expect_enqueue = true;
      buffer_.push_back({packet, now_, false, false});
      recent_.accept(packet);
    } else if (!packet.empty()) {
      expect_drop = true;
      dropped_++;
    }
  }

  auto text = [](bool enqueue, bool drop) {
    return std::string(enqueue ? "enqueue" : drop ? "drop" : "none") + (enqueue && drop ? "+drop" : "");
  };
  return check(enqueued == expect_enqueue && dropped == expect_drop, "packet",
               text(expect_enqueue, expect_drop), text(enqueued, dropped));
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

int Model::resolve(const ResolveEvent &event) {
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
  unsigned tid = event.tid % kThreads;
  unsigned handle = event.handle % kFtqEntries;
  Thread &thread = threads_[tid];
  const FlushRecord &record = event.record;

  // Restart
  if (record.kind == kRestart) {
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

  // Kill and discard younger blocks
  thread.in_flight.clear();
  while (thread.ring.back() != handle) {
    discard(thread.ring.back());
    thread.ring.pop_back();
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
  jobs_.push_back({entry.block, entry.outcome, now_ + 3});
  count_retire(thread.stats, entry.block, entry.outcome, count);
  return 0;
}

int Model::end_cycle() {
  int result = 0;
  if (!packet_settled_) result |= settle_packet(false, false);

  // Allocations that did not happen
  for (unsigned tid = 0; tid < kThreads; tid++) {
    Thread &thread = threads_[tid];
    while (!thread.in_flight.empty() && thread.in_flight.front().grant_cycle + 3 <= now_) {
      result |= mismatch(thread_name("alloc", tid),
                         "block granted in cycle " + dec(uint64_t(thread.in_flight.front().grant_cycle)),
                         "none");
      thread.in_flight.pop_front();
    }
  }

  // Buffered writes that could have gone
  if (!buffer_.empty() && buffer_.front().enqueue_cycle < now_) {
    Buffered &oldest = buffer_.front();
    const Packet &packet = oldest.packet;
    if (packet.btb.valid && !oldest.btb_done &&
        !(granted_ && btb_set(grant_pc_, grant_tid_) == packet.btb.set)) {
      result |= mismatch("btb write", "row " + dec(packet.btb.set) + " way " + dec(packet.btb.way), "none");
    }
    if (packet.bim.valid && !oldest.bim_done &&
        !(granted_ && bim_row(bim_index(grant_pc_, grant_tid_)) == packet.bim.row())) {
      result |= mismatch("bim write", "row " + dec(packet.bim.row()), "none");
    }
    bool btb_finished = !packet.btb.valid || oldest.btb_done;
    bool bim_finished = !packet.bim.valid || oldest.bim_done;
    if (btb_finished && bim_finished) buffer_.pop_front();
  }

  // Sweep keeps one row per cycle once it has started
  if (sweep_btb_rows_ > 0 && !sweep_done_at_start_) {
    if (!sweep_btb_seen_ && sweep_btb_rows_ < kSweepRows) {
      result |= mismatch("btb sweep", "row " + dec(sweep_btb_rows_), "none");
    }
    if (!sweep_bim_seen_ && sweep_bim_rows_ < kBimRows) {
      result |= mismatch("bim sweep", "row " + dec(sweep_bim_rows_), "none");
    }
  }
  return result;
}

}  // namespace hc
