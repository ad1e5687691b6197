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

// A conditional slot that branches back into its own window at or before itself, with no
// always-taken branch of the view or of the insertion in between. Its next iteration is
// predicted before a retired re-insertion reaches the BTB, so it is kept.
bool window_loop(uint64_t start_pc, const Slot &slot, const Slot &other, const FlushRecord &record) {
  if (!slot.valid || slot.type != kCond) return false;
  uint64_t target = rebuild_target(start_pc, slot);
  if ((target >> 5) != (start_pc >> 5) || pc_offset(target) > slot.offset) return false;

  auto in_body = [&](unsigned offset) { return offset >= pc_offset(target) && offset < slot.offset; };
  if (other.valid && other.type != kCond && in_body(other.offset)) return false;
  return record.type == kCond || !in_body(record.offset);
}

// Cuts the block at the first taken window slot
void shape_block(Block &block, const std::array<bool, 2> &taken) {
  block.slots = 0;
  block.slot = {};
  block.end_offset = kLastOffset;
  block.taken = false;
  block.next_pc = next_window(block.start_pc);
  for (unsigned i = 0; i < block.window_slots; i++) {
    const WindowSlot &window = block.window[i];
    block.slot[i] = BlockSlot{window.offset, window.type, window.rvc, taken[i], window.phys};
    block.slots = i + 1;
    if (taken[i]) {
      block.end_offset = window.offset;
      block.taken = true;
      block.next_pc = window.target;
      return;
    }
  }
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

uint64_t rebuild_target(uint64_t pc, const Slot &slot) {
  if (slot.delta == kDeltaFar) return next_window(pc);
  int64_t delta = slot.delta == 3 ? -1 : int64_t(slot.delta);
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

unsigned counter_step(unsigned counter, bool taken) { return saturating_step(counter, taken, 3); }

unsigned saturating_step(unsigned counter, bool up, unsigned max) {
  if (up) return counter < max ? counter + 1 : max;
  return counter > 0 ? counter - 1 : 0;
}

uint32_t tage_set_ctr(uint32_t entry, unsigned phys, unsigned value) {
  unsigned lsb = phys ? kTageCtr1Lsb : kTageCtr0Lsb;
  return (entry & ~(7u << lsb)) | ((value & 7) << lsb);
}

uint32_t tage_set_u(uint32_t entry, unsigned value) {
  return (entry & ~(3u << kTageULsb)) | ((value & 3) << kTageULsb);
}

uint32_t tage_new_entry(unsigned tag, unsigned tid, unsigned phys, bool taken) {
  uint32_t entry = (uint32_t(tag & 0xFFF) << kTageTagLsb) | (uint32_t(tid & 3) << kTageTidLsb);
  entry = tage_set_ctr(entry, 0, 3);
  entry = tage_set_ctr(entry, 1, 3);
  return tage_set_ctr(entry, phys, taken ? 4 : 3);
}

Tables::Tables() {
  for (auto &way : btb) way.fill(0);
  bim.fill(kBimInitRow);
  for (auto &table : tage) table.fill(kTageRowInit);
}

unsigned Tables::bim_entry(unsigned index) const {
  return unsigned(bim[bim_row(index)] >> (4 * (index & 15))) & 15;
}

uint32_t Tables::tage_entry(unsigned table, unsigned index) const {
  return uint32_t(tage[table][(index >> 1) % kTageRows] >> ((index & 1) * kTageEntryWidth)) &
         kTageEntryMask;
}

// Folds

unsigned fold_push(unsigned fold, unsigned width, unsigned length, bool in, bool out) {
  unsigned mask = (1u << width) - 1;
  unsigned rotated = ((fold << 1) | (fold >> (width - 1))) & mask;
  return rotated ^ unsigned(in) ^ (unsigned(out) << (length % width));
}

unsigned fresh_fold(const History &history, unsigned width, unsigned length) {
  unsigned fold = 0;
  for (unsigned age = 0; age < length; age++) {
    if (history.newest(age)) fold ^= 1u << (age % width);
  }
  return fold;
}

Folds fresh_folds(const History &history) {
  Folds folds;
  for (unsigned table = 0; table < kTageTables; table++) {
    unsigned length = kHistoryLength[table];
    folds.index[table] = fresh_fold(history, kFoldIndexWidth, length);
    folds.tag1[table] = fresh_fold(history, kFoldTag1Width, length);
    folds.tag2[table] = fresh_fold(history, kFoldTag2Width, length);
  }
  return folds;
}

// Hashes

unsigned tage_index(uint64_t pc, unsigned tid, unsigned fold, unsigned path, unsigned table) {
  unsigned low = unsigned(path) & 0x7FF;
  unsigned rotated = table ? ((low << table) | (low >> (11 - table))) & 0x7FF : low;
  return unsigned(slice(pc, 15, 5) ^ slice(pc, 26, 16)) ^ fold ^ rotated ^ ((tid & 3) << 9);
}

unsigned tage_tag_hash(uint64_t pc, unsigned fold1, unsigned fold2) {
  return unsigned(slice(pc, 16, 5) ^ slice(pc, 28, 17)) ^ fold1 ^ ((fold2 << 1) & 0xFFF);
}

void tage_hash(Block &block, const Folds &folds, unsigned path, bool enabled) {
  TageSnapshot &tage = block.snapshot.tage;
  tage.enabled = enabled;
  for (unsigned table = 0; table < kTageTables; table++) {
    tage.index[table] = tage_index(block.start_pc, block.tid, folds.index[table], path, table);
    tage.tag[table] = tage_tag_hash(block.start_pc, folds.tag1[table], folds.tag2[table]);
  }
}

void tage_read(Block &block, const Tables &tables) {
  TageSnapshot &tage = block.snapshot.tage;
  for (unsigned table = 0; table < kTageTables; table++) {
    tage.entry[table] = tables.tage_entry(table, tage.index[table]);
  }
}

bool tage_final(Block &block, unsigned usealt) {
  TageSnapshot &tage = block.snapshot.tage;

  // Hits, provider and alternate
  tage.hits = 0;
  tage.provider = 0;
  tage.alternate = 0;
  for (unsigned table = kTageTables; table-- > 0;) {
    uint32_t entry = tage.entry[table];
    if (tage_tag(entry) != tage.tag[table] || tage_tid(entry) != block.tid) continue;
    tage.hits |= 1u << table;
    if (!tage.provider) {
      tage.provider = table + 1;
    } else if (!tage.alternate) {
      tage.alternate = table + 1;
    }
  }

  // Final directions of the window slots
  std::array<bool, 2> taken{};
  std::array<bool, 2> provider_taken{}, alternate_taken{}, provider_new{};
  for (unsigned i = 0; i < block.window_slots; i++) {
    const WindowSlot &window = block.window[i];
    if (window.type != kCond) {
      taken[i] = true;
      continue;
    }
    provider_taken[i] = alternate_taken[i] = window.bim_taken;
    if (tage.provider) {
      uint32_t provider = tage.entry[tage.provider - 1];
      unsigned counter = tage_ctr(provider, window.phys);
      provider_taken[i] = counter >= 4;
      if (tage.alternate) alternate_taken[i] = tage_ctr(tage.entry[tage.alternate - 1], window.phys) >= 4;
      provider_new[i] = (counter == 3 || counter == 4) && tage_u(provider) == 0;
    }
    bool use_alternate = provider_new[i] && usealt >= 8;
    taken[i] = !tage.enabled || !tage.provider ? window.bim_taken
               : use_alternate                 ? alternate_taken[i]
                                               : provider_taken[i];
  }

  // Final block, and the snapshot directions of its slots
  unsigned fast_end = block.end_offset;
  bool fast_taken = block.taken;
  shape_block(block, taken);
  tage.provider_taken = {};
  tage.alternate_taken = {};
  tage.provider_new = {};
  tage.final_taken = {};
  for (unsigned i = 0; i < block.slots; i++) {
    if (block.slot[i].type != kCond) continue;
    tage.provider_taken[i] = provider_taken[i];
    tage.alternate_taken[i] = alternate_taken[i];
    tage.provider_new[i] = provider_new[i];
    tage.final_taken[i] = taken[i];
  }
  return block.end_offset != fast_end || block.taken != fast_taken;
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

  // Window slots and fast directions. With the predictor disabled the
  // snapshot keeps the true lookup, but no slot is used.
  std::array<unsigned, 2> phys{};
  block.window_slots = enabled && snap.hit ? window_slots(snap.entry, pc_offset(pc), phys) : 0;
  std::array<bool, 2> taken{};
  for (unsigned i = 0; i < block.window_slots; i++) {
    Slot slot = get_slot(snap.entry, phys[i]);
    WindowSlot &window = block.window[i];
    window.offset = slot.offset;
    window.type = slot.type;
    window.rvc = slot.rvc;
    window.phys = phys[i];
    window.target = stack && slot.type == kReturn ? stack->top() : rebuild_target(pc, slot);
    window.bim_taken = (snap.bim_entry >> (2 * phys[i] + 1)) & 1;
    taken[i] = slot.type != kCond || window.bim_taken;
  }
  shape_block(block, taken);
  return block;
}

void History::push(bool taken) {
  for (unsigned table = 0; table < kTageTables; table++) {
    unsigned length = kHistoryLength[table];
    bool out = bits[(head + kGhrBits - length) % kGhrBits];
    folds.index[table] = fold_push(folds.index[table], kFoldIndexWidth, length, taken, out);
    folds.tag1[table] = fold_push(folds.tag1[table], kFoldTag1Width, length, taken, out);
    folds.tag2[table] = fold_push(folds.tag2[table], kFoldTag2Width, length, taken, out);
  }
  bits[head] = taken;
  head = (head + 1) % kGhrBits;
}

void History::shift_path(uint64_t branch_pc) {
  unsigned folded = unsigned(slice(branch_pc, 2, 1) ^ slice(branch_pc, 6, 5));
  path = ((path << 2) | folded) & kPathMask;
}

Checkpoint push_block(History &history, const Block &block) {
  Checkpoint checkpoint;
  checkpoint.head = history.head;
  checkpoint.path = history.path;
  checkpoint.folds = history.folds;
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

  // The design refolds in the next cycle, before the thread can read its folds
  history.folds = fresh_folds(history);
}

Block predict_final(const Tables &tables, unsigned tid, uint64_t pc, bool enabled,
                    const ReturnStack *stack, const History &history, bool tage_enabled,
                    unsigned usealt) {
  Block block = predict(tables, tid, pc, enabled, stack);
  tage_hash(block, history.folds, history.path, tage_enabled);
  tage_read(block, tables);
  tage_final(block, usealt);
  return block;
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

bool Packet::empty() const {
  if (btb.valid || bim.valid) return false;
  for (const TageWrite &write : tage) {
    if (write.valid) return false;
  }
  return true;
}

void RecentRows::accept(const Packet &packet, int64_t cycle) {
  for (unsigned table = 0; table < kTageTables; table++) {
    const TageWrite &write = packet.tage[table];
    if (!write.valid) continue;
    auto &records = tage_records_[table];
    records.push_front({write.index, write.entry, cycle});
    if (records.size() > kRecentRows) records.pop_back();
  }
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

const uint32_t *RecentRows::tage(unsigned table, unsigned index) const {
  for (const auto &record : tage_records_[table]) {
    if (record.index == index) return &record.entry;
  }
  return nullptr;
}

void RecentRows::clear_column(unsigned table, unsigned row, unsigned column, int64_t before) {
  for (auto &record : tage_records_[table]) {
    if ((record.index >> 1) == row && record.cycle < before) record.entry &= ~(1u << column);
  }
}

Packet train(const Block &block, const Outcome &outcome, const RecentRows &recent,
             uint16_t &lfsr) {
  unsigned usealt = kUseAltReset;
  return train(block, outcome, recent, lfsr, usealt);
}

Packet train(const Block &block, const Outcome &outcome, const RecentRows &recent,
             uint16_t &lfsr, unsigned &usealt) {
  Packet packet;
  bool btb_allocated = false;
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

  // BTB update. An indirect target out of reach is kept as a far slot, and
  // from here on counts as storable with delta 10 and target bits zero.
  BtbWrite &write = packet.btb;
  int new_slot = -1;
  unsigned delta = 0;
  bool storable = record.valid && storable_delta(record.pc, block.start_pc, delta);
  bool far = record.valid && record.taken && !storable &&
             (record.type == kIndirect || record.type == kIndirectCall);
  storable = storable || far;
  Slot fresh;
  fresh.valid = true;
  fresh.offset = record.offset;
  fresh.type = record.type;
  fresh.rvc = record.rvc;
  fresh.delta = far ? kDeltaFar : delta;
  fresh.target_bits = far ? 0 : uint32_t(record.pc >> 1) & 0xFFFFF;

  if (record.valid && record.kind == kNotBranch && slot_at_offset >= 0) {
    write.valid = true;
    write.way = unsigned(window_way);
    write.mask = field_mask(slot_lsb(slot_at_offset) + kSlotValidBit, 1);
    write.data = view[window_way] & ~write.mask;
  } else if (record.valid && record.kind == kMispredict && slot_at_offset >= 0) {
    Slot slot = get_slot(view[window_way], slot_at_offset);
    bool kind_differs = slot.type != record.type || slot.rvc != record.rvc;
    bool target_differs = record.taken && (!storable || slot.delta != fresh.delta ||
                                           slot.target_bits != fresh.target_bits);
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
      bool first_loop = window_loop(block.start_pc, first, second, record);
      bool second_loop = window_loop(block.start_pc, second, first, record);
      if (!first.valid) {
        new_slot = 0;
      } else if (!second.valid) {
        new_slot = 1;
      } else if (first_loop != second_loop) {
        new_slot = first_loop ? 1 : 0;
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
      btb_allocated = true;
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

  // Tagged update, slot 0 first and slot 1 on what slot 0 left
  const TageSnapshot &tage = snap.tage;
  std::array<uint32_t, kTageTables> tage_base{};
  for (unsigned table = 0; table < kTageTables; table++) {
    const uint32_t *record = recent.tage(table, tage.index[table]);
    tage_base[table] = record ? *record : tage.entry[table];
  }
  std::array<uint32_t, kTageTables> work = tage_base;
  std::array<bool, kTageTables> allocated{};
  bool attempt = false;
  for (unsigned i = 0; tage.enabled && i < block.slots; i++) {
    const BlockSlot &slot = block.slot[i];
    if (slot.type != kCond || !outcome.resolved[i] || !outcome.cut.covers(slot.offset)) continue;
    bool taken = outcome.taken[i];
    unsigned provider = tage.provider;

    // Provider
    if (provider) {
      uint32_t &entry = work[provider - 1];
      if (tage_tag(entry) == tage.tag[provider - 1] && tage_tid(entry) == block.tid) {
        entry = tage_set_ctr(entry, slot.phys, saturating_step(tage_ctr(entry, slot.phys), taken, 7));
        if (tage.provider_taken[i] != tage.alternate_taken[i]) {
          entry = tage_set_u(entry, saturating_step(tage_u(entry), tage.provider_taken[i] == taken, 3));
          if (tage.provider_new[i]) {
            usealt = saturating_step(usealt, tage.alternate_taken[i] == taken, kUseAltMax);
          }
        }
      }
    }

    // Allocation above the provider. A new provider that was right lost only through the
    // use-alternate counter, and a longer entry would not have helped, so none is tried.
    bool alternate_only = tage.provider_new[i] && tage.provider_taken[i] == taken;
    if (tage.final_taken[i] == taken || provider >= kTageTables || alternate_only) continue;
    attempt = true;
    std::array<unsigned, kTageTables> candidate{};
    unsigned candidates = 0;
    for (unsigned table = provider; table < kTageTables; table++) {
      if (tage_u(work[table]) == 0) candidate[candidates++] = table;
    }
    if (candidates) {
      unsigned chosen = candidate[candidates > 1 && (lfsr & 4) ? 1 : 0];
      work[chosen] = tage_new_entry(tage.tag[chosen], block.tid, slot.phys, taken);
      allocated[chosen] = true;
    } else {
      for (unsigned table = provider; table < kTageTables; table++) {
        work[table] = tage_set_u(work[table], tage_u(work[table]) ? tage_u(work[table]) - 1 : 0);
      }
    }
  }

  const uint32_t field_masks[] = {7u << kTageCtr0Lsb, 7u << kTageCtr1Lsb, 3u << kTageULsb};
  for (unsigned table = 0; table < kTageTables; table++) {
    TageWrite &tage_write = packet.tage[table];
    if (allocated[table]) {
      tage_write.mask = kTageEntryMask;
    } else {
      for (uint32_t field : field_masks) {
        if ((work[table] ^ tage_base[table]) & field) tage_write.mask |= field;
      }
    }
    if (tage_write.mask) {
      tage_write.valid = true;
      tage_write.index = tage.index[table];
      tage_write.entry = work[table];
    }
  }
  if (btb_allocated || attempt) lfsr = lfsr_next(lfsr);

  // Bimodal update
  unsigned index = bim_index(block.start_pc, block.tid);
  const unsigned *newest = recent.bim(index);
  unsigned base = newest ? *newest : snap.bim_entry;
  std::array<unsigned, 2> counter{base & 3, (base >> 2) & 3};
  std::array<unsigned, 2> updated = counter;
  bool bim_step = !tage.enabled || tage.provider == 0;
  for (unsigned i = 0; bim_step && i < block.slots; i++) {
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
  for (unsigned table = 0; table < kTageTables; table++) {
    const TageWrite &write = packet.tage[table];
    if (!write.valid) continue;
    uint64_t &row = tables.tage[table][write.row()];
    row = (row & ~write.row_mask()) | (write.row_data() & write.row_mask());
  }
}

void age_rows(Tables &tables, unsigned column) {
  uint64_t clear = (uint64_t(1) << column) | (uint64_t(1) << (column + kTageEntryWidth));
  for (auto &table : tables.tage) {
    for (uint64_t &row : table) row &= ~clear;
  }
}

unsigned retired_cond(const Block &block, const Outcome &outcome) {
  unsigned cond = 0;
  bool slot_at_record = false;
  for (unsigned i = 0; i < block.slots; i++) {
    const BlockSlot &slot = block.slot[i];
    if (slot.type == kCond && outcome.resolved[i] && outcome.cut.covers(slot.offset)) cond++;
    if (slot.offset == outcome.record.offset) slot_at_record = true;
  }
  const FlushRecord &record = outcome.record;
  if (record.valid && record.kind == kMispredict && record.type == kCond && !slot_at_record) cond++;
  return cond;
}

void count_retire(ThreadStats &stats, const Block &block, const Outcome &outcome,
                  unsigned count) {
  stats.retired += count;
  stats.cond += retired_cond(block, outcome);
  const FlushRecord &record = outcome.record;
  if (record.valid && record.kind == kMispredict && record.type == kCond) stats.mispredicted++;
}

}  // namespace hc
