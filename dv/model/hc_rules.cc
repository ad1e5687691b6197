// Prediction, history and training rules
#include "hc_rules.h"

namespace hc {

namespace {

constexpr unsigned kRegionLsb = 21;
constexpr unsigned kRegionWidth = 27;
constexpr uint64_t kRegionMask = (uint64_t(1) << kRegionWidth) - 1;

uint64_t slice(uint64_t value, unsigned msb, unsigned lsb) {
  return (value >> lsb) & ((uint64_t(1) << (msb - lsb + 1)) - 1);
}

// Offset and physical slot of each slot in the window, in offset order
unsigned window_slots(u128 entry, unsigned start, std::array<unsigned, 2> &phys) {
  Slot first = get_slot(entry, 0);
  Slot second = get_slot(entry, 1);
  bool use_first = first.valid && first.offset >= start;
  bool use_second = second.valid && second.offset >= start;
  if (use_first && use_second && first.offset == second.offset) use_second = false;

  unsigned count = 0;
  if (use_first && use_second) {
    bool swap = second.offset < first.offset;
    phys[0] = swap ? 1 : 0;
    phys[1] = swap ? 0 : 1;
    count = 2;
  } else if (use_first || use_second) {
    phys[0] = use_first ? 0 : 1;
    count = 1;
  }
  return count;
}

}  // namespace

Slot get_slot(u128 entry, unsigned index) {
  u128 raw = entry >> slot_lsb(index);
  Slot slot;
  slot.valid = get_field(raw, kSlotValidBit, 1) != 0;
  slot.offset = unsigned(get_field(raw, kSlotOffsetLsb, 4));
  slot.type = unsigned(get_field(raw, kSlotTypeLsb, 3));
  slot.rvc = get_field(raw, kSlotRvcBit, 1) != 0;
  slot.delta = unsigned(get_field(raw, kSlotDeltaLsb, 2));
  slot.target_bits = uint32_t(get_field(raw, kSlotTargetLsb, kSlotTargetWidth));
  return slot;
}

u128 put_slot(u128 entry, unsigned index, const Slot &slot) {
  uint64_t raw = uint64_t(slot.target_bits & 0xFFFFF) | (uint64_t(slot.delta & 3) << kSlotDeltaLsb) |
                 (uint64_t(slot.rvc) << kSlotRvcBit) | (uint64_t(slot.type & 7) << kSlotTypeLsb) |
                 (uint64_t(slot.offset & 15) << kSlotOffsetLsb) | (uint64_t(slot.valid) << kSlotValidBit);
  return set_field(entry, slot_lsb(index), kSlotWidth, raw);
}

unsigned btb_set(uint64_t pc, unsigned tid) {
  return unsigned(slice(pc, 14, 5) ^ (uint64_t(tid & 3) << 8));
}

unsigned btb_tag(uint64_t pc) {
  return unsigned(slice(pc, 26, 15) ^ slice(pc, 38, 27));
}

unsigned bim_index(uint64_t pc, unsigned tid) {
  return unsigned(((slice(pc, 15, 5) ^ slice(pc, 26, 16)) << 2) | (tid & 3));
}

uint64_t next_window(uint64_t pc) {
  return ((((pc & kVaddrMask) >> 5) + 1) << 5) & kVaddrMask;
}

uint64_t window_pc(uint64_t pc, unsigned offset) {
  return (pc & kVaddrMask & ~uint64_t(31)) | (uint64_t(offset & 15) << 1);
}

// Delta 2'b10 is never written. It is read here as -2 (sign extension of the
// two-bit field), which is what a plain signed add gives.
uint64_t rebuild_target(uint64_t pc, const Slot &slot) {
  int64_t delta = slot.delta & 2 ? int64_t(slot.delta) - 4 : int64_t(slot.delta);
  uint64_t region = (slice(pc, 47, kRegionLsb) + uint64_t(delta)) & kRegionMask;
  return (region << kRegionLsb) | (uint64_t(slot.target_bits & 0xFFFFF) << 1);
}

bool storable_delta(uint64_t target, uint64_t pc, unsigned &delta) {
  uint64_t difference = (slice(target, 47, kRegionLsb) - slice(pc, 47, kRegionLsb)) & kRegionMask;
  if (difference == 0) {
    delta = 0;
  } else if (difference == 1) {
    delta = 1;
  } else if (difference == kRegionMask) {
    delta = 3;
  } else {
    return false;
  }
  return true;
}

uint16_t lfsr_next(uint16_t lfsr) {
  return uint16_t((lfsr >> 1) ^ ((lfsr & 1) ? kLfsrTaps : 0));
}

unsigned counter_step(unsigned counter, bool taken) {
  if (taken) return counter < 3 ? counter + 1 : 3;
  return counter > 0 ? counter - 1 : 0;
}

Tables::Tables() {
  for (auto &way : btb) way.fill(0);
  bim.fill(kBimInitRow);
}

unsigned Tables::bim_entry(unsigned index) const {
  return unsigned(bim[bim_row(index)] >> (4 * (index & 15))) & 15;
}

Block predict(const Tables &tables, unsigned tid, uint64_t pc, bool enabled,
              const ReturnStack *stack) {
  Block block;
  block.tid = tid;
  block.start_pc = pc & kVaddrMask;

  // Table read
  unsigned set = btb_set(pc, tid);
  unsigned tag = btb_tag(pc);
  Snapshot &snap = block.snapshot;
  for (unsigned way = 0; way < kBtbWays; way++) {
    u128 entry = tables.btb[way][set];
    if (entry_valid(entry)) snap.valids |= 1u << way;
    if (!snap.hit && entry_valid(entry) && entry_tid(entry) == tid &&
        entry_tag(entry) == tag) {
      snap.hit = true;
      snap.way = way;
      snap.entry = entry;
    }
  }
  snap.bim_entry = tables.bim_entry(bim_index(pc, tid));

  // Slot order and directions
  std::array<unsigned, 2> phys{};
  // With the predictor disabled the snapshot keeps the true lookup, but no slot is used
  unsigned candidates = enabled && snap.hit ? window_slots(snap.entry, pc_offset(pc), phys) : 0;
  for (unsigned i = 0; i < candidates; i++) {
    Slot slot = get_slot(snap.entry, phys[i]);
    BlockSlot &out = block.slot[i];
    out.offset = slot.offset;
    out.type = slot.type;
    out.rvc = slot.rvc;
    out.phys = phys[i];
    out.taken = slot.type != kCond || ((snap.bim_entry >> (2 * phys[i] + 1)) & 1);
    block.slots = i + 1;
    if (out.taken) {
      block.end_offset = slot.offset;
      block.taken = true;
      block.next_pc = stack && slot.type == kReturn ? stack->top() : rebuild_target(pc, slot);
      return block;
    }
  }
  block.next_pc = next_window(pc);
  return block;
}

void History::push(bool taken) {
  bits[head] = taken;
  head = (head + 1) % kGhrBits;
}

void History::shift_path(uint64_t branch_pc) {
  unsigned folded = unsigned(slice(branch_pc, 2, 1) ^ slice(branch_pc, 6, 5));
  path = ((path << 2) | folded) & kPathMask;
}

Checkpoint push_block(History &history, const Block &block) {
  Checkpoint checkpoint{history.head, history.path};
  for (unsigned i = 0; i < block.slots; i++) {
    if (block.slot[i].type == kCond) history.push(block.slot[i].taken);
  }
  if (block.taken) history.shift_path(window_pc(block.start_pc, block.end_offset));
  return checkpoint;
}

void repair(History &history, const Checkpoint &checkpoint, const Block &block,
            const FlushRecord &flush) {
  history.head = checkpoint.head;
  history.path = checkpoint.path;
  for (unsigned i = 0; i < block.slots; i++) {
    const BlockSlot &slot = block.slot[i];
    if (slot.type == kCond && slot.offset < flush.offset) history.push(slot.taken);
  }
  if (flush.kind == kMispredict && flush.type == kCond) history.push(flush.taken);
  if (flush.kind == kMispredict && flush.taken) {
    history.shift_path(window_pc(block.start_pc, flush.offset));
  }
}

void ReturnStack::push(uint64_t address) {
  ptr = (ptr + 1) % kRasDepth;
  entries[ptr] = address & kVaddrMask;
}

void ReturnStack::pop() { ptr = (ptr + kRasDepth - 1) % kRasDepth; }

uint64_t return_address(uint64_t branch_pc, bool rvc) {
  return (branch_pc + (rvc ? 2 : 4)) & kVaddrMask;
}

void stack_block(ReturnStack &stack, const Block &block, Checkpoint &checkpoint) {
  checkpoint.ras_ptr = stack.ptr;
  checkpoint.ras_top = stack.top();
  if (!block.taken) return;

  const BlockSlot &slot = block.slot[block.slots - 1];
  if (slot.type == kCall || slot.type == kIndirectCall) {
    stack.push(return_address(window_pc(block.start_pc, block.end_offset), slot.rvc));
  } else if (slot.type == kReturn) {
    stack.pop();
  }
}

void repair_stack(ReturnStack &stack, const Checkpoint &checkpoint, const Block &block,
                  const FlushRecord &flush) {
  stack.ptr = checkpoint.ras_ptr;
  stack.entries[stack.ptr] = checkpoint.ras_top;
  if (flush.kind != kMispredict || !flush.taken) return;

  if (flush.type == kCall || flush.type == kIndirectCall) {
    stack.push(return_address(window_pc(block.start_pc, flush.offset), flush.rvc));
  } else if (flush.type == kReturn) {
    stack.pop();
  }
}

bool Cut::covers(unsigned slot_offset) const {
  if (!valid) return true;
  return inclusive ? slot_offset <= offset : slot_offset < offset;
}

// Fields of a slot whose valid bit ends up clear are not compared, because
// nothing reads them before the whole slot is written again.
u128 btb_compare_mask(const BtbWrite &write) {
  u128 care = write.mask;
  for (unsigned index = 0; index < 2; index++) {
    unsigned lsb = slot_lsb(index);
    bool valid_written = get_field(write.mask, lsb + kSlotValidBit, 1) != 0;
    if (valid_written && !get_slot(write.data, index).valid) {
      care &= ~field_mask(lsb, kSlotValidBit);
    }
  }
  return care;
}

void RecentRows::accept(const Packet &packet) {
  if (packet.btb.valid) {
    btb_records_.push_front({packet.btb.set, packet.btb.way, packet.btb.data});
    if (btb_records_.size() > kRecentRows) btb_records_.pop_back();
  }
  if (packet.bim.valid) {
    bim_records_.push_front({packet.bim.index, packet.bim.entry});
    if (bim_records_.size() > kRecentRows) bim_records_.pop_back();
  }
}

const u128 *RecentRows::btb(unsigned set, unsigned way) const {
  for (const auto &record : btb_records_) {
    if (record.set == set && record.way == way) return &record.entry;
  }
  return nullptr;
}

const unsigned *RecentRows::bim(unsigned index) const {
  for (const auto &record : bim_records_) {
    if (record.index == index) return &record.entry;
  }
  return nullptr;
}

Packet train(const Block &block, const Outcome &outcome, const RecentRows &recent,
             uint16_t &lfsr) {
  Packet packet;
  const Snapshot &snap = block.snapshot;
  const FlushRecord &record = outcome.record;
  unsigned set = btb_set(block.start_pc, block.tid);
  unsigned tag = btb_tag(block.start_pc);

  // BTB view
  std::array<u128, kBtbWays> view{};
  std::array<bool, kBtbWays> known{};
  int window_way = -1;
  for (unsigned way = 0; way < kBtbWays; way++) {
    if (const u128 *newest = recent.btb(set, way)) {
      view[way] = *newest;
      known[way] = true;
    } else if (snap.hit && snap.way == way) {
      view[way] = snap.entry;
      known[way] = true;
    } else {
      view[way] = u128((snap.valids >> way) & 1) << kValidBit;
    }
    if (window_way < 0 && known[way] && entry_valid(view[way]) && entry_tid(view[way]) == block.tid &&
        entry_tag(view[way]) == tag) {
      window_way = int(way);
    }
  }

  int slot_at_offset = -1;
  if (window_way >= 0 && record.valid) {
    for (unsigned index = 0; index < 2; index++) {
      Slot slot = get_slot(view[window_way], index);
      if (slot.valid && slot.offset == record.offset) {
        slot_at_offset = int(index);
        break;
      }
    }
  }

  // BTB update
  BtbWrite &write = packet.btb;
  int new_slot = -1;
  unsigned delta = 0;
  bool storable = record.valid && storable_delta(record.pc, block.start_pc, delta);
  Slot fresh;
  fresh.valid = true;
  fresh.offset = record.offset;
  fresh.type = record.type;
  fresh.rvc = record.rvc;
  fresh.delta = delta;
  fresh.target_bits = uint32_t(record.pc >> 1) & 0xFFFFF;

  if (record.valid && record.kind == kNotBranch && slot_at_offset >= 0) {
    write.valid = true;
    write.way = unsigned(window_way);
    write.mask = field_mask(slot_lsb(slot_at_offset) + kSlotValidBit, 1);
    write.data = view[window_way] & ~write.mask;
  } else if (record.valid && record.kind == kMispredict && slot_at_offset >= 0) {
    Slot slot = get_slot(view[window_way], slot_at_offset);
    bool kind_differs = slot.type != record.type || slot.rvc != record.rvc;
    bool target_differs = record.taken && record.pc != rebuild_target(block.start_pc, slot);
    if (!record.taken && kind_differs) {
      // A not-taken outcome says nothing about the target, so only type and flag change
      write.valid = true;
      write.way = unsigned(window_way);
      write.mask = field_mask(slot_lsb(slot_at_offset) + kSlotRvcBit, 4);
      Slot rewritten = slot;
      rewritten.type = record.type;
      rewritten.rvc = record.rvc;
      write.data = put_slot(view[window_way], slot_at_offset, rewritten);
    } else if (record.taken && (kind_differs || target_differs)) {
      write.valid = true;
      write.way = unsigned(window_way);
      if (storable) {
        write.mask = field_mask(slot_lsb(slot_at_offset), kSlotRewriteWidth);
        Slot rewritten = fresh;
        rewritten.offset = slot.offset;
        write.data = put_slot(view[window_way], slot_at_offset, rewritten);
      } else {
        write.mask = field_mask(slot_lsb(slot_at_offset) + kSlotValidBit, 1);
        write.data = view[window_way] & ~write.mask;
      }
    }
  } else if (record.valid && record.kind == kMispredict && record.taken && storable) {
    write.valid = true;
    if (window_way >= 0) {
      Slot first = get_slot(view[window_way], 0);
      Slot second = get_slot(view[window_way], 1);
      if (!first.valid) {
        new_slot = 0;
      } else if (!second.valid) {
        new_slot = 1;
      } else {
        new_slot = first.offset > second.offset ? 0 : 1;
      }
      write.way = unsigned(window_way);
      write.mask = field_mask(slot_lsb(new_slot), kSlotWidth);
      write.data = put_slot(view[window_way], new_slot, fresh);
    } else {
      int victim = -1;
      for (unsigned way = 0; way < kBtbWays && victim < 0; way++) {
        if (!entry_valid(view[way])) victim = int(way);
      }
      write.way = victim >= 0 ? unsigned(victim) : unsigned(lfsr & 3);
      lfsr = lfsr_next(lfsr);
      new_slot = 0;
      u128 entry = put_slot(0, 0, fresh);
      entry = set_field(entry, kTagLsb, kTagWidth, tag);
      entry = set_field(entry, kTidLsb, 2, block.tid);
      entry = set_field(entry, kValidBit, 1, 1);
      write.mask = kEntryMask;
      write.data = entry;
    }
  }
  if (write.valid) write.set = set;

  // Bimodal update
  unsigned index = bim_index(block.start_pc, block.tid);
  const unsigned *newest = recent.bim(index);
  unsigned base = newest ? *newest : snap.bim_entry;
  std::array<unsigned, 2> counter{base & 3, (base >> 2) & 3};
  std::array<unsigned, 2> updated = counter;
  for (unsigned i = 0; i < block.slots; i++) {
    const BlockSlot &slot = block.slot[i];
    if (slot.type == kCond && outcome.resolved[i] && outcome.cut.covers(slot.offset)) {
      updated[slot.phys] = counter_step(counter[slot.phys], outcome.taken[i]);
    }
  }
  if (new_slot >= 0 && record.type == kCond) updated[new_slot] = kCounterNew;

  BimWrite &bim = packet.bim;
  for (unsigned phys = 0; phys < 2; phys++) {
    if (updated[phys] != counter[phys]) bim.mask |= 3u << (2 * phys);
  }
  if (bim.mask != 0) {
    bim.valid = true;
    bim.index = index;
    bim.entry = updated[0] | (updated[1] << 2);
  }
  return packet;
}

void apply(Tables &tables, const Packet &packet) {
  if (packet.btb.valid) {
    u128 &row = tables.btb[packet.btb.way][packet.btb.set];
    row = (row & ~packet.btb.mask) | (packet.btb.data & packet.btb.mask);
  }
  if (packet.bim.valid) {
    uint64_t &row = tables.bim[packet.bim.row()];
    row = (row & ~packet.bim.row_mask()) | (packet.bim.row_data() & packet.bim.row_mask());
  }
}

void count_retire(ThreadStats &stats, const Block &block, const Outcome &outcome,
                  unsigned count) {
  stats.retired += count;

  bool slot_at_record = false;
  for (unsigned i = 0; i < block.slots; i++) {
    const BlockSlot &slot = block.slot[i];
    if (slot.type == kCond && outcome.resolved[i] && outcome.cut.covers(slot.offset)) stats.cond++;
    if (slot.offset == outcome.record.offset) slot_at_record = true;
  }

  const FlushRecord &record = outcome.record;
  bool cond_mispredict = record.valid && record.kind == kMispredict && record.type == kCond;
  if (cond_mispredict && !slot_at_record) stats.cond++;
  if (cond_mispredict) stats.mispredicted++;
}

}  // namespace hc
