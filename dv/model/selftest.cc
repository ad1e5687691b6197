// Self-test of the reference model on hand-computed cases: selftest WORKDIR
#include <cstdio>
#include <deque>
#include <fstream>
#include <functional>
#include <string>
#include <vector>

#include "hc_model.h"
#include "hc_model_dpi.h"
#include "hc_trace.h"

using namespace hc;

namespace {

int checks_failed = 0;

void expect(bool condition, const char *text, int line) {
  if (!condition) {
    std::printf("  check failed at line %d: %s\n", line, text);
    checks_failed++;
  }
}
#define EXPECT(condition) expect((condition), #condition, __LINE__)

bool contains(const std::string &text, const std::string &part) {
  return text.find(part) != std::string::npos;
}

u128 make_entry(unsigned tid, unsigned tag) {
  u128 entry = set_field(0, kValidBit, 1, 1);
  entry = set_field(entry, kTidLsb, 2, tid);
  return set_field(entry, kTagLsb, kTagWidth, tag);
}

Slot make_slot(unsigned offset, unsigned type, uint64_t target) {
  Slot slot;
  slot.valid = true;
  slot.offset = offset;
  slot.type = type;
  slot.target_bits = uint32_t(target >> 1) & 0xFFFFF;
  return slot;
}

Outcome mispredict(unsigned offset, unsigned type, bool taken, uint64_t target) {
  Outcome outcome;
  outcome.record = FlushRecord{true, kMispredict, offset, type, false, taken, target};
  outcome.cut = Cut{true, offset, true};
  return outcome;
}

void sweep(Model &model, int64_t &now) {
  for (unsigned row = 0; row < kSweepRows; row++) {
    int result = model.cycle(now++);
    result |= model.btb_write(15, row, 0, kEntryMask, true);
    if (row < kBimRows) result |= model.bim_write(row, kBimInitRow, ~uint64_t(0), true);
    for (unsigned table = 1; table <= kTageTables; table++) {
      result |= model.tage_write(table, row, kTageRowInit, kTageRowMask, kSourceInit);
    }
    for (unsigned table = 1; model.itp_attached() && row < kItpRows && table <= kItpTables; table++) {
      result |= model.itp_write(table, row, 0, kItpEntryMask, kItpSourceInit);
    }
    if (model.itp_attached()) {
      std::array<unsigned, kItpTables> none{};
      result |= model.itp_lookup(false, none, none) | model.itp_predict(false, 0) | model.itp_ind_override(false, 0);
    }
    result |= model.end_cycle();
    EXPECT(result == 0);
  }
  EXPECT(model.sweep_done());
  EXPECT(!model.itp_attached() || model.itp().init_done());
}

// Cycle start for flows that are about other events. They show the model the
// s1 read it expects, and test_tage_read checks those rows against the hashes.
int start_cycle(Model &model, int64_t cycle) {
  int result = model.cycle(cycle);
  std::array<unsigned, kTageTables> rows{};
  if (model.expected_read(rows)) result |= model.tage_read(true, rows);
  return result;
}

FetchEvent plain_fetch(unsigned handle, uint64_t start_pc) {
  FetchEvent event;
  event.handle = handle;
  event.start_pc = start_pc;
  event.end_offset = 15;
  event.next_pc = next_window(start_pc);
  return event;
}

// Rules with exact values

void test_hashes() {
  uint64_t pc = 0x8008060;
  EXPECT(btb_set(pc, 1) == 0x103);
  EXPECT(btb_tag(pc) == 0);
  EXPECT(bim_index(pc, 1) == 0x100D);
  EXPECT(bim_row(bim_index(pc, 1)) == 0x100);

  pc = 0x123456789ABC;
  EXPECT(btb_set(pc, 3) == 0x3D5);
  EXPECT(btb_tag(pc) == 0xA7B);
  EXPECT(bim_index(pc, 3) == 0xAB7);
  EXPECT(next_window(pc) == 0x123456789AC0);
  EXPECT(next_window(0xFFFFFFFFFFE0) == 0);
}

void test_targets() {
  Slot slot;
  slot.target_bits = 0x12345;
  uint64_t pc = 0x600010;
  slot.delta = 1;
  EXPECT(rebuild_target(pc, slot) == 0x82468A);
  slot.delta = 3;
  EXPECT(rebuild_target(pc, slot) == 0x42468A);
  slot.delta = 0;
  EXPECT(rebuild_target(pc, slot) == 0x62468A);
  slot.delta = 3;
  EXPECT(rebuild_target(0x10, slot) == 0xFFFFFFE2468A);

  unsigned delta = 9;
  EXPECT(storable_delta(0x82468A, pc, delta) && delta == 1);
  EXPECT(storable_delta(0x42468A, pc, delta) && delta == 3);
  EXPECT(storable_delta(0x600100, pc, delta) && delta == 0);
  EXPECT(!storable_delta(0xA00000, pc, delta));
  EXPECT(storable_delta(0xFFFFFFE00000, 0x10, delta) && delta == 3);
}

void test_lfsr_and_counters() {
  const uint16_t sequence[] = {0xE270, 0x7138, 0x389C, 0x1C4E, 0x0E27, 0xB313};
  uint16_t lfsr = kLfsrSeed;
  for (uint16_t value : sequence) {
    lfsr = lfsr_next(lfsr);
    EXPECT(lfsr == value);
  }

  EXPECT(counter_step(0, false) == 0);
  EXPECT(counter_step(0, true) == 1);
  EXPECT(counter_step(1, true) == 2);
  EXPECT(counter_step(3, true) == 3);
  EXPECT(counter_step(3, false) == 2);
}

void test_layout() {
  Slot slot;
  slot.valid = true;
  slot.offset = 9;
  slot.type = kReturn;
  slot.rvc = true;
  slot.delta = 1;
  slot.target_bits = 0xABCDE;
  u128 entry = put_slot(0, 1, slot);
  EXPECT(get_field(entry, 31, 31) == 0x65DABCDE);
  EXPECT(get_field(entry, 61, 1) == 1);
  EXPECT(get_field(entry, 0, 31) == 0);

  Slot back = get_slot(entry, 1);
  EXPECT(back.valid && back.offset == 9 && back.type == kReturn && back.rvc && back.delta == 1 &&
         back.target_bits == 0xABCDE);

  entry = make_entry(2, 0xA7B);
  EXPECT(get_field(entry, 62, 15) == (0x10u << 10 | 0x2u << 12 | 0xA7B));
}

void test_predict() {
  Tables tables;
  uint64_t pc = 0x8008064;  // set 0x103, tag 0 for thread 1
  u128 entry = make_entry(1, 0);
  entry = put_slot(entry, 0, make_slot(9, kCond, 0x8008100));
  entry = put_slot(entry, 1, make_slot(5, kJump, 0x8008000));
  tables.btb[2][0x103] = entry;
  tables.btb[3][0x103] = put_slot(make_entry(1, 0), 0, make_slot(3, kJump, 0x9000));
  tables.btb[0][0x103] = make_entry(0, 0);
  tables.bim[0x100] = (kBimInitRow & ~(uint64_t(15) << 52)) | (uint64_t(3) << 52);

  // Jump slot first in offset order, lowest of two hitting ways
  Block block = predict(tables, 1, pc, true);
  EXPECT(block.snapshot.hit && block.snapshot.way == 2 && block.snapshot.valids == 0xD);
  EXPECT(block.snapshot.bim_entry == 3);
  EXPECT(block.taken && block.end_offset == 5 && block.next_pc == 0x8008000);
  EXPECT(block.slots == 1 && block.slot[0].phys == 1 && block.slot[0].type == kJump);

  // Start past the jump, conditional with counter 3
  block = predict(tables, 1, 0x800806C, true);
  EXPECT(block.taken && block.end_offset == 9 && block.next_pc == 0x8008100);
  EXPECT(block.slots == 1 && block.slot[0].phys == 0 && block.slot[0].taken);

  // Counter 1 predicts not taken, so the block runs to the window end
  tables.bim[0x100] = kBimInitRow;
  block = predict(tables, 1, 0x800806C, true);
  EXPECT(!block.taken && block.end_offset == 15 && block.next_pc == 0x8008080);
  EXPECT(block.slots == 1 && !block.slot[0].taken && block.slot[0].offset == 9);

  // Same offset twice keeps slot 0 only
  tables.btb[2][0x103] = put_slot(entry, 1, make_slot(9, kJump, 0x8008000));
  block = predict(tables, 1, 0x800806C, true);
  EXPECT(block.slots == 1 && block.slot[0].phys == 0 && !block.taken);

  // Predictor disabled: no slot is used, the snapshot keeps the true lookup
  block = predict(tables, 1, pc, false);
  EXPECT(block.snapshot.hit && block.snapshot.valids == 0xD && block.slots == 0 && !block.taken);
  EXPECT(block.next_pc == 0x8008080);
}

void test_history() {
  Block block;
  block.start_pc = 0x4020;
  block.slots = 2;
  block.slot[0] = BlockSlot{4, kCond, false, false, 0};
  block.slot[1] = BlockSlot{12, kCond, false, true, 1};
  block.taken = true;
  block.end_offset = 12;

  History history;
  history.head = 5;
  history.path = 0x1234;
  history.bits[6] = true;
  Checkpoint checkpoint = push_block(history, block);
  EXPECT(checkpoint.head == 5 && checkpoint.path == 0x1234);
  EXPECT(history.head == 7 && !history.bits[5] && history.bits[6] && history.path == 0x48D1);

  // Mispredict at the taken slot pushes the not-taken slot before it, then the outcome
  repair(history, checkpoint, block, FlushRecord{true, kMispredict, 12, kCond, false, false, 0x403A});
  EXPECT(history.head == 7 && !history.bits[5] && !history.bits[6] && history.path == 0x1234);

  repair(history, checkpoint, block, FlushRecord{true, kReplay, 4, 0, false, false, 0x4028});
  EXPECT(history.head == 5 && history.path == 0x1234);

  repair(history, checkpoint, block, FlushRecord{true, kMispredict, 2, kJump, false, true, 0x5000});
  EXPECT(history.head == 5 && history.path == 0x48D3);

  History wrap;
  wrap.head = 1023;
  wrap.push(true);
  EXPECT(wrap.head == 0 && wrap.bits[1023]);
}

// Return stacks

Block taken_block(uint64_t start_pc, unsigned offset, unsigned type, bool rvc) {
  Block block;
  block.start_pc = start_pc;
  block.slots = 1;
  block.slot[0] = BlockSlot{offset, type, rvc, true, 0};
  block.taken = true;
  block.end_offset = offset;
  return block;
}

void test_return_stack() {
  EXPECT(return_address(0x1008, false) == 0x100C);
  EXPECT(return_address(0x101E, true) == 0x1020);
  EXPECT(return_address(0xFFFFFFFFFFFE, true) == 0);

  ReturnStack stack;
  EXPECT(stack.ptr == 0 && stack.top() == 0);
  stack.push(0x1004);
  stack.push(0x2008);
  EXPECT(stack.ptr == 2 && stack.top() == 0x2008 && stack.entries[1] == 0x1004);
  stack.pop();
  EXPECT(stack.ptr == 1 && stack.top() == 0x1004);
  stack.pop();
  EXPECT(stack.ptr == 0 && stack.top() == 0);

  // Underflow wraps to entry 15 and predicts what it holds
  stack.entries[15] = 0x7770;
  stack.pop();
  EXPECT(stack.ptr == 15 && stack.top() == 0x7770);

  // Seventeen pushes overwrite the oldest
  ReturnStack full;
  for (uint64_t i = 1; i <= 17; i++) full.push(0x1000 + 4 * i);
  EXPECT(full.ptr == 1 && full.top() == 0x1044);
  EXPECT(full.entries[0] == 0x1040 && full.entries[2] == 0x1008 && full.entries[15] == 0x103C);

  // Sixteen pops come round to the newest value, not the oldest one
  std::vector<uint64_t> seen;
  for (unsigned i = 0; i < 17; i++) {
    seen.push_back(full.top());
    full.pop();
  }
  EXPECT(seen[0] == 0x1044 && seen[1] == 0x1040 && seen[15] == 0x1008 && seen[16] == 0x1044);
  EXPECT(full.ptr == 0);
}

void test_return_predict() {
  Tables tables;
  Slot call = make_slot(4, kCall, 0x2000);
  call.rvc = true;
  tables.btb[0][0x80] = put_slot(put_slot(make_entry(0, 0), 0, call), 1, make_slot(12, kIndirectCall, 0x2000));
  Slot ret = make_slot(2, kReturn, 0x3000);
  tables.btb[1][0x100] = put_slot(make_entry(0, 0), 0, ret);

  // Compressed call pushes bpc + 2
  ReturnStack stack;
  Block block = predict(tables, 0, 0x1000, true, &stack);
  EXPECT(block.taken && block.end_offset == 4 && block.next_pc == 0x2000);
  Checkpoint checkpoint;
  stack_block(stack, block, checkpoint);
  EXPECT(checkpoint.ras_ptr == 0 && checkpoint.ras_top == 0);
  EXPECT(stack.ptr == 1 && stack.top() == 0x100A);

  // Return takes the top with the stack on, the BTB target with it off
  block = predict(tables, 0, 0x2000, true, &stack);
  EXPECT(block.taken && block.end_offset == 2 && block.next_pc == 0x100A);
  EXPECT(predict(tables, 0, 0x2000, true).next_pc == 0x3000);
  stack_block(stack, block, checkpoint);
  EXPECT(checkpoint.ras_ptr == 1 && checkpoint.ras_top == 0x100A);
  EXPECT(stack.ptr == 0 && stack.entries[1] == 0x100A);

  // Indirect call, four bytes
  block = predict(tables, 0, 0x100A, true, &stack);
  EXPECT(block.taken && block.end_offset == 12 && block.slot[0].type == kIndirectCall);
  stack_block(stack, block, checkpoint);
  EXPECT(stack.ptr == 1 && stack.top() == 0x101C);

  // A block that is not taken, or a disabled predictor, leaves the stack alone
  ReturnStack before = stack;
  block = predict(tables, 0, 0x101E, true, &stack);
  EXPECT(!block.taken);
  stack_block(stack, block, checkpoint);
  block = predict(tables, 0, 0x1000, false, &stack);
  stack_block(stack, block, checkpoint);
  EXPECT(stack.ptr == before.ptr && stack.entries == before.entries);
  EXPECT(checkpoint.ras_ptr == 1 && checkpoint.ras_top == 0x101C);
}

void test_return_repair() {
  ReturnStack stack;
  stack.push(0x1100);
  stack.push(0x1200);

  // Return pops, then two wrong-path calls overwrite the old top
  Block ret = taken_block(0x2000, 2, kReturn, true);
  Checkpoint at_return;
  stack_block(stack, ret, at_return);
  EXPECT(at_return.ras_ptr == 2 && at_return.ras_top == 0x1200 && stack.ptr == 1);
  Block call = taken_block(0x3000, 6, kCall, false);
  Checkpoint ignored;
  stack_block(stack, call, ignored);
  stack_block(stack, call, ignored);
  EXPECT(stack.ptr == 3 && stack.entries[2] == 0x3010 && stack.entries[3] == 0x3010);

  // Replay at the return puts pointer and top back and does nothing more
  repair_stack(stack, at_return, ret, FlushRecord{true, kReplay, 2, 0, false, false, 0x2004});
  EXPECT(stack.ptr == 2 && stack.top() == 0x1200 && stack.entries[1] == 0x1100);
  EXPECT(stack.entries[3] == 0x3010);

  // Mispredicted return target pops once more
  repair_stack(stack, at_return, ret, FlushRecord{true, kMispredict, 2, kReturn, true, true, 0x1300});
  EXPECT(stack.ptr == 1 && stack.top() == 0x1100 && stack.entries[2] == 0x1200);

  // Flush at a predicted call with another target pushes with the flush's own size
  Checkpoint at_call;
  stack_block(stack, call, at_call);
  EXPECT(stack.ptr == 2 && stack.top() == 0x3010);
  repair_stack(stack, at_call, call, FlushRecord{true, kMispredict, 6, kCall, true, true, 0x4000});
  EXPECT(stack.ptr == 2 && stack.top() == 0x300E && stack.entries[1] == 0x1100);

  // Not a branch at the call and a taken conditional before it both take the push back
  stack_block(stack, call, at_call);
  repair_stack(stack, at_call, call, FlushRecord{true, kNotBranch, 6, 0, false, false, 0x3010});
  EXPECT(stack.ptr == 2 && stack.top() == 0x300E);
  stack_block(stack, call, at_call);
  repair_stack(stack, at_call, call, FlushRecord{true, kMispredict, 3, kCond, false, true, 0x3400});
  EXPECT(stack.ptr == 2 && stack.top() == 0x300E);

  // Call the BTB missed, in a block predicted not taken
  Block plain;
  plain.start_pc = 0x4000;
  Checkpoint at_plain;
  stack_block(stack, plain, at_plain);
  EXPECT(stack.ptr == 2);
  repair_stack(stack, at_plain, plain, FlushRecord{true, kMispredict, 3, kIndirectCall, false, true, 0x5000});
  EXPECT(stack.ptr == 3 && stack.top() == 0x400A && stack.entries[2] == 0x300E);

  // Repair of an underflowed pointer writes entry 15
  ReturnStack empty;
  Checkpoint wrapped{0, 0, 15, 0x6000, {}};
  repair_stack(empty, wrapped, ret, FlushRecord{true, kMispredict, 2, kReturn, true, true, 0x6000});
  EXPECT(empty.ptr == 14 && empty.entries[15] == 0x6000);
}

// Training on hand-made views

void test_train_allocate() {
  Tables tables;
  tables.btb[0][0x80] = make_entry(1, 0);
  Block block = predict(tables, 0, 0x1000, true);
  EXPECT(!block.snapshot.hit && block.snapshot.valids == 1);

  RecentRows recent;
  uint16_t lfsr = kLfsrSeed;
  Packet packet = train(block, mispredict(4, kCond, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.valid && packet.btb.way == 1 && packet.btb.set == 0x80);
  EXPECT(packet.btb.mask == kEntryMask);
  EXPECT(packet.btb.data == ((u128(1) << 76) | 0x50000880));
  EXPECT(lfsr == 0xE270);
  EXPECT(packet.bim.valid && packet.bim.index == 0x200 && packet.bim.entry == 6 && packet.bim.mask == 3);
  EXPECT(packet.bim.row() == 0x20 && packet.bim.row_mask() == 3);

  // Every way valid: the victim comes from the LFSR
  for (auto &way : tables.btb) way[0x80] = make_entry(3, 0);
  block = predict(tables, 0, 0x1000, true);
  lfsr = kLfsrSeed;
  packet = train(block, mispredict(4, kJump, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.valid && packet.btb.way == 1 && lfsr == 0xE270);
  EXPECT(!packet.bim.valid);
  packet = train(block, mispredict(4, kJump, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.way == 0 && lfsr == 0x7138);

  // Not taken and not storable write nothing
  lfsr = kLfsrSeed;
  EXPECT(train(block, mispredict(4, kCond, false, 0x100A), recent, lfsr).empty());
  EXPECT(train(block, mispredict(4, kJump, true, 0x40001100), recent, lfsr).empty());
  EXPECT(lfsr == kLfsrSeed);
}

void test_train_window_way() {
  Tables tables;
  u128 entry = put_slot(make_entry(0, 0), 0, make_slot(9, kJump, 0x1200));
  tables.btb[2][0x80] = entry;
  Block block = predict(tables, 0, 0x1000, true);
  EXPECT(block.snapshot.hit && block.taken && block.end_offset == 9);
  RecentRows recent;
  uint16_t lfsr = kLfsrSeed;

  // Insert into the free slot
  Packet packet = train(block, mispredict(4, kCond, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.valid && packet.btb.way == 2 && packet.btb.mask == field_mask(31, 31));
  EXPECT(get_field(packet.btb.data, 31, 31) == 0x50000880);
  EXPECT(packet.bim.valid && packet.bim.entry == 9 && packet.bim.mask == 0xC);
  EXPECT(lfsr == kLfsrSeed);

  // Both slots valid: the larger offset is replaced
  tables.btb[2][0x80] = put_slot(entry, 1, make_slot(11, kJump, 0x1300));
  block = predict(tables, 0, 0x1000, true);
  packet = train(block, mispredict(4, kJump, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(31, 31));
  tables.btb[2][0x80] = put_slot(put_slot(entry, 0, make_slot(12, kJump, 0x1300)), 1,
                                 make_slot(11, kJump, 0x1300));
  block = predict(tables, 0, 0x1000, true);
  packet = train(block, mispredict(4, kJump, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(0, 31));
  EXPECT(get_field(packet.btb.data, 0, 31) == 0x50800880);

  // A window loop keeps its slot and the forward branch at offset 1 is replaced
  Slot forward = make_slot(1, kCond, 0x1014);
  u128 loop_entry = put_slot(put_slot(make_entry(0, 0), 0, forward), 1, make_slot(9, kCond, 0x1004));
  tables.btb[2][0x80] = loop_entry;
  block = predict(tables, 0, 0x1004, true);
  packet = train(block, mispredict(6, kCond, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.valid && packet.btb.way == 2 && packet.btb.mask == field_mask(0, 31));
  EXPECT(get_slot(packet.btb.data, 0).offset == 6 && get_slot(packet.btb.data, 0).type == kCond);
  EXPECT(packet.bim.valid && (packet.bim.entry & 3) == 2 && packet.bim.mask == 3);

  // Two window loops: the larger offset goes
  tables.btb[2][0x80] = put_slot(loop_entry, 0, make_slot(5, kCond, 0x1002));
  block = predict(tables, 0, 0x1004, true);
  packet = train(block, mispredict(6, kCond, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(31, 31) && get_slot(packet.btb.data, 1).offset == 6);

  // Not window loops: a backward jump, a branch into the previous window, one onto a later offset
  tables.btb[2][0x80] = put_slot(loop_entry, 1, make_slot(9, kJump, 0x1004));
  block = predict(tables, 0, 0x1004, true);
  packet = train(block, mispredict(6, kCond, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(31, 31));
  tables.btb[2][0x80] = put_slot(loop_entry, 1, make_slot(9, kCond, 0xFF0));
  block = predict(tables, 0, 0x1004, true);
  packet = train(block, mispredict(6, kCond, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(31, 31));
  tables.btb[2][0x80] = put_slot(loop_entry, 1, make_slot(9, kCond, 0x1014));
  block = predict(tables, 0, 0x1004, true);
  packet = train(block, mispredict(6, kCond, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(31, 31));

  // A branch onto its own address is a window loop
  tables.btb[2][0x80] = put_slot(loop_entry, 1, make_slot(9, kCond, 0x1012));
  block = predict(tables, 0, 0x1004, true);
  packet = train(block, mispredict(6, kCond, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(0, 31));

  // A conditional in the loop body leaves it a window loop, a jump there does not
  tables.btb[2][0x80] = put_slot(loop_entry, 0, make_slot(3, kCond, 0x1014));
  block = predict(tables, 0, 0x1004, true);
  packet = train(block, mispredict(6, kCond, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(0, 31));
  tables.btb[2][0x80] = put_slot(loop_entry, 0, make_slot(3, kJump, 0x1014));
  block = predict(tables, 0, 0x1004, true);
  packet = train(block, mispredict(6, kCond, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(31, 31));

  // Inserting a jump into the loop body
  tables.btb[2][0x80] = loop_entry;
  block = predict(tables, 0, 0x1004, true);
  packet = train(block, mispredict(6, kJump, true, 0x1100), recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(31, 31) && get_slot(packet.btb.data, 1).type == kJump);

  // New target for the jump at offset 9
  tables.btb[2][0x80] = entry;
  block = predict(tables, 0, 0x1000, true);
  Outcome outcome = mispredict(9, kJump, true, 0x1300);
  outcome.resolved[0] = true;
  outcome.taken[0] = true;
  packet = train(block, outcome, recent, lfsr);
  EXPECT(packet.btb.valid && packet.btb.way == 2 && packet.btb.mask == field_mask(0, 26));
  EXPECT(get_field(packet.btb.data, 0, 31) == 0x64800980);
  EXPECT(!packet.bim.valid);

  // Target out of reach clears the slot
  packet = train(block, mispredict(9, kJump, true, 0x40001300), recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(30, 1) && get_field(packet.btb.data, 30, 1) == 0);
  EXPECT(btb_compare_mask(packet.btb) == field_mask(30, 1));

  // Not a branch
  outcome = mispredict(9, 0, false, 0x1014);
  outcome.record.kind = kNotBranch;
  packet = train(block, outcome, recent, lfsr);
  EXPECT(packet.btb.valid && packet.btb.mask == field_mask(30, 1));
  EXPECT(get_field(packet.btb.data, 30, 1) == 0 && get_field(packet.btb.data, 76, 1) == 1);

  // A return is retargeted like any other slot
  tables.btb[2][0x80] = put_slot(make_entry(0, 0), 0, make_slot(9, kReturn, 0x1200));
  block = predict(tables, 0, 0x1000, true);
  packet = train(block, mispredict(9, kReturn, true, 0x1500), recent, lfsr);
  EXPECT(packet.btb.valid && packet.btb.mask == field_mask(0, 26));
  EXPECT(get_field(packet.btb.data, 0, 20) == (0x1500 >> 1));

  // A not-taken outcome of another type rewrites only type and flag
  tables.btb[2][0x80] = put_slot(make_entry(0, 0), 0, make_slot(9, kJump, 0x1200));
  block = predict(tables, 0, 0x1000, true);
  packet = train(block, mispredict(9, kCond, false, 0x1014), recent, lfsr);
  EXPECT(packet.btb.valid && packet.btb.mask == field_mask(22, 4));
  EXPECT(get_field(packet.btb.data, 23, 3) == kCond && get_field(packet.btb.data, 0, 20) == (0x1200 >> 1));

  // Compressed flag differs
  outcome = mispredict(9, kReturn, true, 0x1200);
  outcome.record.rvc = true;
  packet = train(block, outcome, recent, lfsr);
  EXPECT(packet.btb.mask == field_mask(0, 26) && get_field(packet.btb.data, 22, 1) == 1);
}

void test_train_recent_rows() {
  Tables tables;
  Block block = predict(tables, 0, 0x1000, true);
  EXPECT(!block.snapshot.hit);

  // A newer accepted packet holds the window in way 2
  Packet older;
  older.btb.valid = true;
  older.btb.set = 0x80;
  older.btb.way = 2;
  older.btb.data = put_slot(make_entry(0, 0), 0, make_slot(4, kCond, 0x1100));
  older.bim.valid = true;
  older.bim.index = 0x200;
  older.bim.entry = 0xA;
  older.bim.mask = 3;
  RecentRows recent;
  recent.accept(older);

  uint16_t lfsr = kLfsrSeed;
  Packet packet = train(block, mispredict(4, kCond, true, 0x1180), recent, lfsr);
  EXPECT(packet.btb.valid && packet.btb.way == 2 && packet.btb.mask == field_mask(0, 26));
  EXPECT(lfsr == kLfsrSeed && !packet.bim.valid);

  // Bimodal base from the record: counter 0 goes 2 to 3
  tables.btb[1][0x80] = older.btb.data;
  block = predict(tables, 0, 0x1000, true);
  EXPECT(block.slots == 1 && !block.slot[0].taken);
  Outcome outcome;
  outcome.resolved[0] = true;
  outcome.taken[0] = true;
  packet = train(block, outcome, recent, lfsr);
  EXPECT(!packet.btb.valid && packet.bim.valid && packet.bim.entry == 0xB && packet.bim.mask == 3);

  // Eight newer records push the old one out
  Packet filler;
  filler.bim.valid = true;
  filler.bim.index = 0x204;
  filler.bim.entry = 0;
  filler.bim.mask = 3;
  for (unsigned i = 0; i < kRecentRows; i++) recent.accept(filler);
  packet = train(block, outcome, recent, lfsr);
  EXPECT(packet.bim.entry == 0x6 && packet.bim.mask == 3);
}

void test_train_cut_and_stats() {
  Tables tables;
  tables.btb[0][0x80] = put_slot(put_slot(make_entry(0, 0), 0, make_slot(12, kCond, 0x1200)), 1,
                                 make_slot(4, kCond, 0x1100));
  Block block = predict(tables, 0, 0x1000, true);
  EXPECT(block.slots == 2 && block.slot[0].phys == 1 && block.slot[1].phys == 0);
  EXPECT(!block.taken && block.end_offset == 15);

  // Replay at 12 keeps the slot at 4 only
  Outcome outcome;
  outcome.resolved = {true, true};
  outcome.taken = {false, true};
  outcome.record = FlushRecord{true, kReplay, 12, 0, false, false, 0x1018};
  outcome.cut = Cut{true, 12, false};
  RecentRows recent;
  uint16_t lfsr = kLfsrSeed;
  Packet packet = train(block, outcome, recent, lfsr);
  EXPECT(!packet.btb.valid && packet.bim.valid && packet.bim.entry == 0x1 && packet.bim.mask == 0xC);

  ThreadStats stats;
  count_retire(stats, block, outcome, 7);
  EXPECT(stats.retired == 7 && stats.cond == 1 && stats.mispredicted == 0);

  // Conditional mispredict at an offset the block does not hold counts once more
  count_retire(stats, block, mispredict(6, kCond, true, 0x1300), 3);
  EXPECT(stats.retired == 10 && stats.cond == 2 && stats.mispredicted == 1);
}

// Tagged tables: rules

void test_folds() {
  // Hand values: one taken bit walking out of the shortest and the longest window
  EXPECT(fold_push(0x400, 11, 5, true, true) == 0x20);
  History history;
  history.push(true);
  for (int i = 0; i < 4; i++) history.push(false);
  EXPECT(history.folds.index[0] == 0x10 && history.folds.tag1[0] == 0x10);
  history.push(false);
  EXPECT(history.folds.index[0] == 0 && history.folds.tag1[1] == 0x20);
  History longest;
  longest.push(true);
  for (int i = 0; i < 639; i++) longest.push(false);
  EXPECT(longest.folds.tag1[6] == 0x8 && longest.folds.index[6] == 0x2 && longest.folds.tag2[6] == 0x2);
  longest.push(false);
  EXPECT(longest.folds.tag1[6] == 0 && longest.folds.index[6] == 0 && longest.folds.tag2[6] == 0);

  // 2,000 random pushes: the head wraps and the 640-bit window spans the wrap
  History random;
  uint32_t seed = 12345;
  bool agree = true;
  bool wrapped_window = false;
  for (int i = 0; i < 2000; i++) {
    seed = seed * 1103515245u + 12345u;
    random.push((seed >> 16) & 1);
    agree &= random.folds == fresh_folds(random);
    wrapped_window |= i >= 640 && random.head < 640;
  }
  EXPECT(agree && wrapped_window && random.head == 2000 % kGhrBits);
  EXPECT(random.folds != Folds());
}

void test_tage_hashes() {
  uint64_t pc = 0x123456789ABC;
  EXPECT(tage_index(pc, 3, 0x155, 0x1234, 0) == 0x7CC);
  EXPECT(tage_index(pc, 3, 0, 0x1234, 2) == 0x47C);
  EXPECT(tage_index(pc, 3, 0, 0x1234, 6) == 0x1BC);
  EXPECT(tage_tag_hash(pc, 0xABC, 0x2AA) == 0x001);
  EXPECT(tage_tag_hash(pc, 0, 0) == 0xFE9);

  Block block;
  block.tid = 1;
  block.start_pc = 0x8008060;
  tage_hash(block, Folds(), 0, true);
  for (unsigned table = 0; table < kTageTables; table++) {
    EXPECT(block.snapshot.tage.index[table] == 0x603 && block.snapshot.tage.tag[table] == 0x003);
  }

  // Entry layout and the row after the initialization sweep
  EXPECT(kTageRowInit == 0x06C0001Bull);
  uint32_t entry = tage_new_entry(0xABC, 2, 1, true);
  EXPECT(entry == ((2u << 20) | (0xABCu << 8) | (4u << 3) | 3u));
  EXPECT(tage_ctr(entry, 1) == 4 && tage_ctr(entry, 0) == 3 && tage_u(entry) == 0);
  EXPECT(tage_u(tage_set_u(entry, 2)) == 2 && tage_tag(entry) == 0xABC && tage_tid(entry) == 2);
}

void put_tage(Tables &tables, unsigned table, unsigned index, uint32_t entry) {
  uint64_t &row = tables.tage[table][index >> 1];
  unsigned shift = (index & 1) * kTageEntryWidth;
  row = (row & ~(uint64_t(kTageEntryMask) << shift)) | (uint64_t(entry) << shift);
}

uint32_t tagged(unsigned tag, unsigned tid, unsigned ctr0, unsigned u) {
  return tage_set_u(tage_set_ctr(tage_new_entry(tag, tid, 0, false), 0, ctr0), u);
}

void test_tage_choice() {
  // pc 0x8008060 of thread 1 with empty history: index 0x603 and tag 3 in every table
  Tables tables;
  tables.btb[0][0x103] = put_slot(make_entry(1, 0), 0, make_slot(9, kCond, 0x8008100));
  put_tage(tables, 1, 0x603, tagged(3, 1, 6, 1));
  put_tage(tables, 4, 0x603, tagged(3, 1, 3, 0));
  put_tage(tables, 6, 0x603, tagged(3, 0, 7, 1));
  History empty;

  // T7 holds the tag for thread 0 only, so T5 provides, new, and T2 is the alternate
  Block block = predict_final(tables, 1, 0x8008060, true, nullptr, empty, true, 8);
  const TageSnapshot &tage = block.snapshot.tage;
  EXPECT(tage.hits == 0x12 && tage.provider == 5 && tage.alternate == 2);
  EXPECT(tage.provider_new[0] && !tage.provider_taken[0] && tage.alternate_taken[0]);
  EXPECT(block.taken && block.end_offset == 9 && block.next_pc == 0x8008100 && tage.final_taken[0]);

  // Use-alternate counter below 8 keeps the provider
  Block fast = predict(tables, 1, 0x8008060, true);
  block = fast;
  tage_hash(block, empty.folds, 0, true);
  tage_read(block, tables);
  EXPECT(!tage_final(block, 7));
  EXPECT(!block.taken && block.end_offset == 15 && !block.snapshot.tage.final_taken[0]);
  block = fast;
  tage_hash(block, empty.folds, 0, true);
  tage_read(block, tables);
  EXPECT(tage_final(block, 8));

  // A provider that is not new decides alone, and TAGE_EN clear gives the bimodal direction
  put_tage(tables, 4, 0x603, tagged(3, 1, 3, 1));
  block = predict_final(tables, 1, 0x8008060, true, nullptr, empty, true, 15);
  EXPECT(!block.snapshot.tage.provider_new[0] && !block.taken);
  put_tage(tables, 4, 0x603, tagged(3, 1, 5, 1));
  block = predict_final(tables, 1, 0x8008060, true, nullptr, empty, false, 8);
  EXPECT(block.snapshot.tage.provider == 5 && !block.taken);
  block = predict_final(tables, 1, 0x8008060, true, nullptr, empty, true, 8);
  EXPECT(block.taken);

  // Only T2 hits: the alternate is the bimodal base
  put_tage(tables, 4, 0x603, kTageEntryInit);
  put_tage(tables, 1, 0x603, tagged(3, 1, 4, 0));
  block = predict_final(tables, 1, 0x8008060, true, nullptr, empty, true, 8);
  EXPECT(block.snapshot.tage.provider == 2 && block.snapshot.tage.alternate == 0);
  EXPECT(block.snapshot.tage.provider_new[0] && !block.snapshot.tage.alternate_taken[0] && !block.taken);
}

// A block with one conditional slot at offset 4 (physical slot 1) and a hand-made tagged snapshot
Block tagged_block(unsigned provider, bool final_taken) {
  Block block;
  block.start_pc = 0x1000;
  block.slots = 1;
  block.slot[0] = BlockSlot{4, kCond, false, final_taken, 1};
  TageSnapshot &tage = block.snapshot.tage;
  tage.enabled = true;
  for (unsigned table = 0; table < kTageTables; table++) {
    tage.index[table] = 0x100 + 2 * table + (table & 1);
    tage.tag[table] = 0x10 + table;
    tage.entry[table] = tage_set_u(kTageEntryInit, 1);
  }
  tage.provider = provider;
  tage.final_taken[0] = final_taken;
  tage.provider_taken[0] = final_taken;
  tage.alternate_taken[0] = final_taken;
  return block;
}

Outcome resolved_slot(bool taken) {
  Outcome outcome;
  outcome.resolved[0] = true;
  outcome.taken[0] = taken;
  return outcome;
}

void test_tage_allocate() {
  // Provider T2 predicted not taken, the branch was taken. T3 is useful, T4 and T5 are candidates.
  Block block = tagged_block(2, false);
  TageSnapshot &tage = block.snapshot.tage;
  tage.entry[1] = tage_set_ctr(tagged(0x11, 0, 3, 2), 1, 2);
  tage.entry[3] = tage_set_u(tage.entry[3], 0);
  tage.entry[4] = tage_set_u(tage.entry[4], 0);
  RecentRows recent;
  uint16_t lfsr = 0xACE1;
  unsigned usealt = 8;
  Packet packet = train(block, resolved_slot(true), recent, lfsr, usealt);
  EXPECT(lfsr == 0xE270 && usealt == 8);
  EXPECT(packet.tage[3].valid && packet.tage[3].mask == kTageEntryMask && packet.tage[3].index == 0x107);
  EXPECT(packet.tage[3].entry == ((0x13u << 8) | (4u << 3) | 3u));
  EXPECT(packet.tage[3].row() == 0x83 && packet.tage[3].row_mask() == uint64_t(kTageEntryMask) << 22);
  EXPECT(!packet.tage[4].valid && !packet.tage[2].valid && !packet.tage[0].valid);
  EXPECT(packet.tage[1].valid && packet.tage[1].mask == 7u << 3 && tage_ctr(packet.tage[1].entry, 1) == 3);
  EXPECT(!packet.bim.valid && !packet.btb.valid);

  // lfsr[2] set picks the second lowest
  lfsr = 0x389C;
  packet = train(block, resolved_slot(true), recent, lfsr, usealt);
  EXPECT(!packet.tage[3].valid && packet.tage[4].valid && packet.tage[4].mask == kTageEntryMask);
  EXPECT(tage_ctr(packet.tage[4].entry, 1) == 4 && tage_tag(packet.tage[4].entry) == 0x14);
  EXPECT(lfsr == lfsr_next(0x389C));

  // A correct final direction allocates nothing, then a single candidate ignores lfsr[2]
  tage.entry[4] = tage_set_u(tage.entry[4], 1);
  lfsr = 0x389C;
  packet = train(block, resolved_slot(false), recent, lfsr, usealt);
  EXPECT(packet.empty() == false && !packet.tage[3].valid && lfsr == 0x389C);
  block.slot[0].taken = true;
  block.snapshot.tage.final_taken[0] = true;
  packet = train(block, resolved_slot(false), recent, lfsr, usealt);
  EXPECT(packet.tage[3].valid && tage_ctr(packet.tage[3].entry, 1) == 3 && tage_ctr(packet.tage[3].entry, 0) == 3);

  // A newer record for T4 with u set removes the candidate, so every table above T2 decays
  Packet older;
  older.tage[3] = TageWrite{true, 0x107, tage_set_u(kTageEntryInit, 2), 3u << 6};
  recent.accept(older);
  lfsr = 0xACE1;
  packet = train(block, resolved_slot(false), recent, lfsr, usealt);
  EXPECT(lfsr == 0xE270);
  for (unsigned table = 2; table < kTageTables; table++) {
    EXPECT(packet.tage[table].valid && packet.tage[table].mask == 3u << 6);
  }
  EXPECT(tage_u(packet.tage[3].entry) == 1 && tage_u(packet.tage[2].entry) == 0);

  // Provider at T7 never allocates, and a provider that lost its tag changes nothing
  block = tagged_block(7, false);
  lfsr = 0xACE1;
  packet = train(block, resolved_slot(true), recent, lfsr, usealt);
  EXPECT(packet.empty() && lfsr == 0xACE1);
}

void test_tage_provider_update() {
  // Provider T3 (taken, new) and alternate disagree, the branch is taken
  Block block = tagged_block(3, true);
  TageSnapshot &tage = block.snapshot.tage;
  tage.entry[2] = tage_set_ctr(tagged(0x12, 0, 3, 0), 1, 4);
  tage.alternate_taken[0] = false;
  tage.provider_new[0] = true;
  RecentRows recent;
  uint16_t lfsr = 0xACE1;
  unsigned usealt = 8;
  Packet packet = train(block, resolved_slot(true), recent, lfsr, usealt);
  EXPECT(packet.tage[2].valid && packet.tage[2].mask == ((7u << 3) | (3u << 6)));
  EXPECT(tage_ctr(packet.tage[2].entry, 1) == 5 && tage_u(packet.tage[2].entry) == 1);
  EXPECT(usealt == 7 && lfsr == 0xACE1 && !packet.bim.valid);

  // Wrong provider: counter and u down, the alternate was right, so the counter goes up
  packet = train(block, resolved_slot(false), recent, lfsr, usealt);
  EXPECT(tage_ctr(packet.tage[2].entry, 1) == 3 && tage_u(packet.tage[2].entry) == 0);
  EXPECT(packet.tage[2].mask == 7u << 3 && usealt == 8 && lfsr == 0xE270);

  // Same directions: only the counter moves
  tage.alternate_taken[0] = true;
  usealt = 15;
  packet = train(block, resolved_slot(true), recent, lfsr, usealt);
  EXPECT(packet.tage[2].mask == 7u << 3 && usealt == 15);

  // TAGE_EN clear trains the bimodal base only, with the slot's counter stepping
  tage.enabled = false;
  packet = train(block, resolved_slot(true), recent, lfsr, usealt);
  EXPECT(packet.bim.valid && packet.bim.mask == 0xC);
  for (const TageWrite &write : packet.tage) EXPECT(!write.valid);

  // Provider whose record shows another tag: nothing for the provider, bimodal still gated
  tage.enabled = true;
  Packet other;
  other.tage[2] = TageWrite{true, tage.index[2], tagged(0x55, 0, 4, 0), kTageEntryMask};
  recent.accept(other);
  packet = train(block, resolved_slot(true), recent, lfsr, usealt);
  EXPECT(packet.empty());
}

void test_tage_new_provider() {
  // New provider T3 said taken, the alternate said not taken and was used, the branch was taken
  Block block = tagged_block(3, false);
  TageSnapshot &tage = block.snapshot.tage;
  tage.entry[2] = tage_set_ctr(tagged(0x12, 0, 3, 0), 1, 4);
  tage.provider_taken[0] = true;
  tage.provider_new[0] = true;
  RecentRows recent;
  uint16_t lfsr = 0xACE1;
  unsigned usealt = 8;
  Packet packet = train(block, resolved_slot(true), recent, lfsr, usealt);
  EXPECT(packet.tage[2].valid && packet.tage[2].mask == ((7u << 3) | (3u << 6)));
  EXPECT(tage_ctr(packet.tage[2].entry, 1) == 5 && tage_u(packet.tage[2].entry) == 1);
  EXPECT(usealt == 7 && lfsr == 0xACE1 && !packet.bim.valid && !packet.btb.valid);
  for (unsigned table = 3; table < kTageTables; table++) EXPECT(!packet.tage[table].valid);

  // Candidates above it are left alone too
  tage.entry[3] = tage_set_u(tage.entry[3], 0);
  tage.entry[5] = tage_set_u(tage.entry[5], 0);
  usealt = 8;
  packet = train(block, resolved_slot(true), recent, lfsr, usealt);
  EXPECT(lfsr == 0xACE1 && usealt == 7);
  for (unsigned table = 3; table < kTageTables; table++) EXPECT(!packet.tage[table].valid);

  // New provider wrong: it was used and the branch went the other way, so T4 is allocated
  block = tagged_block(3, true);
  block.snapshot.tage.entry[2] = tage_set_ctr(tagged(0x12, 0, 3, 0), 1, 4);
  block.snapshot.tage.entry[3] = tage_set_u(block.snapshot.tage.entry[3], 0);
  block.snapshot.tage.alternate_taken[0] = false;
  block.snapshot.tage.provider_new[0] = true;
  lfsr = 0xACE1;
  usealt = 8;
  packet = train(block, resolved_slot(false), recent, lfsr, usealt);
  EXPECT(lfsr == 0xE270 && usealt == 9);
  EXPECT(packet.tage[3].valid && packet.tage[3].mask == kTageEntryMask);
  EXPECT(packet.tage[3].entry == ((0x13u << 8) | (3u << 3) | 3u));
  EXPECT(packet.tage[2].mask == 7u << 3 && tage_ctr(packet.tage[2].entry, 1) == 3);

  // New provider and used alternate both wrong
  block.snapshot.tage.alternate_taken[0] = true;
  lfsr = 0xACE1;
  usealt = 8;
  packet = train(block, resolved_slot(false), recent, lfsr, usealt);
  EXPECT(lfsr == 0xE270 && usealt == 8 && packet.tage[3].mask == kTageEntryMask);

  // Old provider wrong: T3 with u 1 is not new, and with no candidate every table above decays
  block = tagged_block(3, true);
  block.snapshot.tage.entry[2] = tage_set_ctr(tagged(0x12, 0, 3, 1), 1, 4);
  block.snapshot.tage.alternate_taken[0] = false;
  lfsr = 0xACE1;
  usealt = 8;
  packet = train(block, resolved_slot(false), recent, lfsr, usealt);
  EXPECT(lfsr == 0xE270 && usealt == 8);
  EXPECT(packet.tage[2].mask == ((7u << 3) | (3u << 6)) && tage_u(packet.tage[2].entry) == 0);
  for (unsigned table = 3; table < kTageTables; table++) {
    EXPECT(packet.tage[table].valid && packet.tage[table].mask == 3u << 6);
    EXPECT(tage_u(packet.tage[table].entry) == 0);
  }

  // No provider: a bimodal misprediction still allocates in T1
  block = tagged_block(0, false);
  block.snapshot.tage.entry[0] = tage_set_u(block.snapshot.tage.entry[0], 0);
  lfsr = 0xACE1;
  packet = train(block, resolved_slot(true), recent, lfsr, usealt);
  EXPECT(lfsr == 0xE270 && packet.tage[0].mask == kTageEntryMask && packet.bim.valid);

  // From a real lookup: new T5 says not taken, T2 says taken and is used, the branch falls through.
  // T6 is a candidate, but nothing is allocated.
  Tables tables;
  tables.btb[0][0x103] = put_slot(make_entry(1, 0), 0, make_slot(9, kCond, 0x8008100));
  put_tage(tables, 1, 0x603, tagged(3, 1, 6, 1));
  put_tage(tables, 4, 0x603, tagged(3, 1, 3, 0));
  put_tage(tables, 6, 0x603, tagged(3, 0, 7, 1));
  History empty;
  block = predict_final(tables, 1, 0x8008060, true, nullptr, empty, true, 8);
  EXPECT(block.taken && block.snapshot.tage.provider == 5 && tage_u(block.snapshot.tage.entry[5]) == 0);
  Outcome outcome = mispredict(9, kCond, false, 0x8008074);
  outcome.resolved[0] = true;
  lfsr = 0xACE1;
  usealt = 8;
  packet = train(block, outcome, recent, lfsr, usealt);
  EXPECT(lfsr == 0xACE1 && usealt == 7 && !packet.btb.valid && !packet.bim.valid);
  EXPECT(packet.tage[4].valid && packet.tage[4].mask == ((7u << 0) | (3u << 6)));
  EXPECT(tage_ctr(packet.tage[4].entry, 0) == 2 && tage_u(packet.tage[4].entry) == 1);
  EXPECT(!packet.tage[5].valid && !packet.tage[6].valid && !packet.tage[1].valid);

  // With the use-alternate counter at 7 T5 is used, and when the branch is taken T6 is allocated
  block = predict_final(tables, 1, 0x8008060, true, nullptr, empty, true, 7);
  EXPECT(!block.taken && block.snapshot.tage.provider_new[0] && !block.snapshot.tage.final_taken[0]);
  outcome = mispredict(9, kCond, true, 0x8008100);
  outcome.resolved[0] = true;
  outcome.taken[0] = true;
  lfsr = 0xACE1;
  usealt = 7;
  packet = train(block, outcome, recent, lfsr, usealt);
  EXPECT(lfsr == 0xE270 && usealt == 8 && !packet.btb.valid);
  EXPECT(packet.tage[5].valid && packet.tage[5].mask == kTageEntryMask && packet.tage[5].index == 0x603);
  EXPECT(packet.tage[5].entry == tage_new_entry(3, 1, 0, true) && !packet.tage[6].valid);
  EXPECT(packet.tage[4].mask == 7u && tage_ctr(packet.tage[4].entry, 0) == 4);

  // Two slots: slot 0 falls through as the used alternate said, slot 1 is the right new provider
  // overruled. T3 u goes down and then up, which shows the order, and nothing is allocated.
  block = tagged_block(3, false);
  block.slots = 2;
  block.slot[0] = BlockSlot{2, kCond, false, false, 0};
  block.slot[1] = BlockSlot{4, kCond, false, true, 1};
  TageSnapshot &pair = block.snapshot.tage;
  pair.entry[2] = tage_set_ctr(tagged(0x12, 0, 4, 0), 1, 3);
  pair.entry[3] = tage_set_u(pair.entry[3], 0);
  pair.provider_taken = {true, false};
  pair.alternate_taken = {false, true};
  pair.provider_new = {true, true};
  pair.final_taken = {false, true};
  outcome = mispredict(4, kCond, false, 0x100A);
  outcome.resolved = {true, true};
  lfsr = 0xACE1;
  usealt = 8;
  packet = train(block, outcome, recent, lfsr, usealt);
  EXPECT(lfsr == 0xACE1 && usealt == 8 && !packet.btb.valid && !packet.bim.valid);
  EXPECT(packet.tage[2].valid && packet.tage[2].mask == ((7u << 0) | (7u << 3) | (3u << 6)));
  EXPECT(tage_ctr(packet.tage[2].entry, 0) == 3 && tage_ctr(packet.tage[2].entry, 1) == 2);
  EXPECT(tage_u(packet.tage[2].entry) == 1);
  for (unsigned table = 3; table < kTageTables; table++) EXPECT(!packet.tage[table].valid);

  // Slot 1 with the new provider used and wrong allocates T4, and the LFSR advances once
  pair.entry[2] = tage_set_ctr(pair.entry[2], 1, 4);
  pair.provider_taken = {true, true};
  pair.alternate_taken = {false, false};
  lfsr = 0xACE1;
  usealt = 8;
  packet = train(block, outcome, recent, lfsr, usealt);
  EXPECT(lfsr == 0xE270 && usealt == 10);
  EXPECT(packet.tage[2].mask == ((7u << 0) | (7u << 3)) && tage_u(packet.tage[2].entry) == 0);
  EXPECT(tage_ctr(packet.tage[2].entry, 0) == 3 && tage_ctr(packet.tage[2].entry, 1) == 3);
  EXPECT(packet.tage[3].valid && packet.tage[3].mask == kTageEntryMask);
  EXPECT(packet.tage[3].entry == ((0x13u << 8) | (3u << 3) | 3u));
  for (unsigned table = 4; table < kTageTables; table++) EXPECT(!packet.tage[table].valid);
}

void test_aging_rules() {
  // Records accepted before the aging write lose the column bit, a same-cycle record keeps it
  RecentRows recent;
  Packet first;
  first.tage[0] = TageWrite{true, 0x21, tage_set_u(kTageEntryInit, 3), 3u << 6};
  first.tage[1] = TageWrite{true, 0x21, tage_set_u(kTageEntryInit, 3), 3u << 6};
  recent.accept(first, 10);
  Packet second;
  second.tage[0] = TageWrite{true, 0x20, tage_set_u(kTageEntryInit, 3), 3u << 6};
  recent.accept(second, 11);
  auto u_of = [&recent](unsigned table, unsigned index) {
    const uint32_t *record = recent.tage(table, index);
    return record ? int(tage_u(*record)) : -1;
  };
  recent.clear_column(0, 0x10, 7, 11);
  EXPECT(u_of(0, 0x21) == 1 && u_of(0, 0x20) == 3 && u_of(1, 0x21) == 3);
  recent.clear_column(0, 0x10, 6, 12);
  EXPECT(u_of(0, 0x21) == 0 && u_of(0, 0x20) == 2);

  Tables tables;
  put_tage(tables, 3, 0x21, tage_set_u(kTageEntryInit, 3));
  age_rows(tables, 7);
  EXPECT(tage_u(tables.tage_entry(3, 0x21)) == 1 && tables.tage_entry(3, 0x20) == kTageEntryInit);
}

// Cycle-ordered model

void test_model_flow() {
  Model model;
  model.echo = false;
  model.itp_enable(false);
  int64_t now = 0;
  sweep(model, now);
  const int64_t start = now;

  FlushEvent restart;
  restart.record = FlushRecord{true, kRestart, 0, 0, false, false, 0x1000};
  EXPECT(start_cycle(model, start) == 0 && model.flush(restart) == 0 && model.end_cycle() == 0);

  start_cycle(model, start + 1);
  EXPECT(model.grant(0, 0x1000) != 0 && contains(model.last_mismatch, "no grant after flush"));
  EXPECT(model.end_cycle() == 0);

  start_cycle(model, start + 2);
  EXPECT(model.grant(0, 0x1000) == 0 && model.end_cycle() == 0);
  start_cycle(model, start + 3);
  EXPECT(model.grant(0, 0x1020) == 0 && model.end_cycle() == 0);
  start_cycle(model, start + 4);
  Model early_alloc = model;
  EXPECT(early_alloc.alloc(0, 0) != 0 && contains(early_alloc.last_mismatch, "alloc t0 cycle"));
  EXPECT(model.end_cycle() == 0);

  start_cycle(model, start + 5);
  Model wrong_handle = model;
  EXPECT(wrong_handle.alloc(0, 3) != 0 && contains(wrong_handle.last_mismatch, "alloc t0 handle"));
  Model no_alloc = model;
  EXPECT(no_alloc.end_cycle() != 0 && contains(no_alloc.last_mismatch, "alloc t0"));
  EXPECT(model.alloc(0, 0) == 0 && model.end_cycle() == 0);
  start_cycle(model, start + 6);
  EXPECT(model.alloc(0, 1) == 0 && model.end_cycle() == 0);

  start_cycle(model, start + 7);
  FetchEvent bad = plain_fetch(0, 0x1000);
  bad.next_pc = 0x1040;
  Model wrong_fetch = model;
  EXPECT(wrong_fetch.fetch(bad) != 0 && contains(wrong_fetch.last_mismatch, "fetch t0 next_pc"));
  EXPECT(model.fetch(plain_fetch(0, 0x1000)) == 0 && model.end_cycle() == 0);
  start_cycle(model, start + 8);
  EXPECT(model.fetch(plain_fetch(1, 0x1020)) == 0);
  Model out_of_order = model;
  EXPECT(out_of_order.retire(0, 1, 8) == 0 && out_of_order.status_errors() == kErrOrder);
  EXPECT(model.end_cycle() == 0);

  // Mispredict in the first block discards the second
  start_cycle(model, start + 9);
  FlushEvent flush;
  flush.handle = 0;
  flush.record = FlushRecord{true, kMispredict, 4, kCond, false, true, 0x1100};
  EXPECT(model.flush(flush) == 0 && model.end_cycle() == 0);

  start_cycle(model, start + 10);
  EXPECT(model.grant(0, 0x1100) != 0);
  EXPECT(model.retire(0, 1, 2) == 0 && model.status_errors() == kErrHandle);
  EXPECT(model.counter(kCounterProtoErr) == 1);
  model.clear_errors(kErrHandle);
  EXPECT(model.retire(0, 0, 6) == 0 && model.status_errors() == 0 && model.end_cycle() == 0);

  start_cycle(model, start + 11);
  EXPECT(model.grant(0, 0x1100) == 0 && model.end_cycle() == 0);
  start_cycle(model, start + 12);
  restart.tid = 1;
  restart.record.pc = 0x3000;
  EXPECT(model.flush(restart) == 0 && model.end_cycle() == 0);

  // Retired at start + 10, so the buffer decision falls in start + 13
  start_cycle(model, start + 13);
  Model no_decision = model;
  EXPECT(no_decision.end_cycle() != 0 && contains(no_decision.last_mismatch, "packet expected=enqueue"));
  EXPECT(model.packet(true, false) == 0 && model.end_cycle() == 0);

  // Thread 1 reads set 0x80, so the BTB write waits and the bimodal write goes
  start_cycle(model, start + 14);
  EXPECT(model.grant(1, 0x3000) == 0);
  EXPECT(model.alloc(0, 0) == 0);
  u128 expected_entry = (u128(1) << 76) | 0x50000880;
  Model write_meets_read = model;
  EXPECT(write_meets_read.btb_write(1, 0x80, expected_entry, kEntryMask, false) != 0 &&
         contains(write_meets_read.last_mismatch, "set read"));
  EXPECT(model.bim_write(0x20, 0x2, 0x3, false) == 0);
  EXPECT(model.end_cycle() == 0);

  start_cycle(model, start + 15);
  Model missing_write = model;
  EXPECT(missing_write.end_cycle() != 0 && contains(missing_write.last_mismatch, "btb write"));
  Model bad_data = model;
  EXPECT(bad_data.btb_write(1, 0x80, expected_entry ^ 1, kEntryMask, false) != 0);
  EXPECT(model.btb_write(1, 0x80, expected_entry, kEntryMask, false) == 0 && model.end_cycle() == 0);

  start_cycle(model, start + 16);
  EXPECT(model.end_cycle() == 0);
  start_cycle(model, start + 17);
  EXPECT(model.alloc(1, 1) == 0 && model.end_cycle() == 0);

  // Trained tables and counters
  Block block = predict(model.tables(), 0, 0x1000, true);
  EXPECT(block.taken && block.end_offset == 4 && block.next_pc == 0x1100);
  EXPECT(model.counter(0) == 6 && model.counter(1) == 1 && model.counter(2) == 1);
  EXPECT(model.counter(kCounterDropped) == 0);
}

FetchEvent cond_fetch(unsigned handle, uint64_t start_pc, unsigned offset) {
  FetchEvent event = plain_fetch(handle, start_pc);
  event.slot_valid = 1;
  event.slot_offset = offset;
  event.slot_type = kCond;
  return event;
}

FetchEvent taken_fetch(unsigned handle, uint64_t start_pc, unsigned offset, unsigned type,
                       uint64_t next_pc) {
  FetchEvent event;
  event.handle = handle;
  event.start_pc = start_pc;
  event.end_offset = offset;
  event.taken = true;
  event.next_pc = next_pc;
  event.slot_valid = 1;
  event.slot_offset = offset;
  event.slot_type = type;
  event.slot_taken = 1;
  return event;
}

void test_model_returns() {
  Model model;
  model.echo = false;
  model.itp_enable(false);
  int64_t now = 0;
  sweep(model, now);
  const int64_t start = now;

  // Calls at 0x1008, 0x101C, 0x1020 and 0x300C (compressed), a return at 0x2004
  Tables &tables = model.tables();
  tables.btb[0][0x80] = put_slot(put_slot(make_entry(0, 0), 0, make_slot(4, kCall, 0x2000)), 1,
                                 make_slot(14, kCall, 0x2000));
  tables.btb[0][0x81] = put_slot(make_entry(0, 0), 0, make_slot(0, kCall, 0x2000));
  Slot ret = make_slot(2, kReturn, 0x3000);
  ret.rvc = true;
  tables.btb[0][0x100] = put_slot(make_entry(0, 0), 0, ret);
  Slot call = make_slot(6, kCall, 0x1020);
  call.rvc = true;
  tables.btb[0][0x180] = put_slot(make_entry(0, 0), 0, call);
  const ReturnStack &stack = model.stack(0);

  FlushEvent restart;
  restart.record = FlushRecord{true, kRestart, 0, 0, false, false, 0x1000};
  int result = 0;
  start_cycle(model, start);
  result |= model.flush(restart);
  result |= model.end_cycle();
  start_cycle(model, start + 1);
  result |= model.end_cycle();

  // Call, return, a wrong-path call that overwrites entry 1, return
  start_cycle(model, start + 2);
  result |= model.grant(0, 0x1000);
  EXPECT(stack.ptr == 1 && stack.top() == 0x100C);
  result |= model.end_cycle();
  start_cycle(model, start + 3);
  result |= model.grant(0, 0x2000);
  EXPECT(stack.ptr == 0);
  result |= model.end_cycle();
  start_cycle(model, start + 4);
  result |= model.grant(0, 0x100C);
  EXPECT(stack.ptr == 1 && stack.top() == 0x1020);
  result |= model.end_cycle();
  start_cycle(model, start + 5);
  result |= model.grant(0, 0x2000);
  result |= model.alloc(0, 0);
  result |= model.end_cycle();
  start_cycle(model, start + 6);
  result |= model.alloc(0, 1);
  result |= model.fetch(taken_fetch(0, 0x1000, 4, kCall, 0x2000));
  result |= model.end_cycle();

  start_cycle(model, start + 7);
  result |= model.alloc(0, 2);
  Model btb_target = model;
  EXPECT(btb_target.fetch(taken_fetch(1, 0x2000, 2, kReturn, 0x3000)) != 0 &&
         contains(btb_target.last_mismatch, "fetch t0 next_pc expected=0x100c seen=0x3000"));
  result |= model.fetch(taken_fetch(1, 0x2000, 2, kReturn, 0x100C));
  result |= model.end_cycle();
  start_cycle(model, start + 8);
  result |= model.alloc(0, 3);
  result |= model.fetch(taken_fetch(2, 0x100C, 14, kCall, 0x2000));
  result |= model.end_cycle();
  EXPECT(result == 0);

  // Replay at the first return brings back the entry the wrong path overwrote
  start_cycle(model, start + 9);
  result |= model.fetch(taken_fetch(3, 0x2000, 2, kReturn, 0x1020));
  FlushEvent flush;
  flush.handle = 1;
  flush.record = FlushRecord{true, kReplay, 2, 0, false, false, 0x2004};
  result |= model.flush(flush);
  EXPECT(stack.ptr == 1 && stack.top() == 0x100C);
  result |= model.end_cycle();
  start_cycle(model, start + 10);
  result |= model.end_cycle();

  start_cycle(model, start + 11);
  result |= model.grant(0, 0x2004);
  EXPECT(stack.ptr == 0);
  result |= model.end_cycle();
  start_cycle(model, start + 12);
  result |= model.grant(0, 0x100C);
  result |= model.end_cycle();

  // With RAS_EN clear the return takes its BTB target and still pops
  start_cycle(model, start + 13);
  result |= model.ctrl_write(0xF & ~kCtrlRasEn);
  result |= model.grant(0, 0x2000);
  EXPECT(stack.ptr == 0 && stack.entries[1] == 0x1020);
  result |= model.end_cycle();
  start_cycle(model, start + 14);
  result |= model.ctrl_write(0xF);
  result |= model.alloc(0, 2);
  result |= model.grant(0, 0x3000);
  EXPECT(stack.ptr == 1 && stack.top() == 0x300E);
  result |= model.end_cycle();
  start_cycle(model, start + 15);
  result |= model.alloc(0, 3);
  result |= model.fetch(taken_fetch(2, 0x2004, 2, kReturn, 0x100C));
  result |= model.end_cycle();
  start_cycle(model, start + 16);
  result |= model.alloc(0, 4);
  result |= model.fetch(taken_fetch(3, 0x100C, 14, kCall, 0x2000));
  result |= model.end_cycle();
  start_cycle(model, start + 17);
  result |= model.alloc(0, 5);
  result |= model.fetch(taken_fetch(4, 0x2000, 2, kReturn, 0x3000));
  result |= model.end_cycle();
  EXPECT(result == 0);

  // Flush at a call meets the grant of another call, which is killed before its push
  start_cycle(model, start + 18);
  result |= model.grant(0, 0x1020);
  EXPECT(stack.ptr == 2 && stack.top() == 0x1024);
  result |= model.fetch(taken_fetch(5, 0x3000, 6, kCall, 0x1020));
  flush.handle = 3;
  flush.record = FlushRecord{true, kMispredict, 14, kCall, true, true, 0x2004};
  result |= model.flush(flush);
  EXPECT(stack.ptr == 1 && stack.top() == 0x101E && stack.entries[2] == 0);
  result |= model.end_cycle();
  start_cycle(model, start + 19);
  result |= model.end_cycle();

  start_cycle(model, start + 20);
  result |= model.grant(0, 0x2004);
  EXPECT(stack.ptr == 0);
  result |= model.end_cycle();
  for (int64_t step = 21; step <= 22; step++) {
    start_cycle(model, start + step);
    result |= model.end_cycle();
  }
  start_cycle(model, start + 23);
  result |= model.alloc(0, 4);
  result |= model.end_cycle();
  EXPECT(result == 0);

  // Flush at that return pops again from the repaired pointer
  start_cycle(model, start + 24);
  result |= model.fetch(taken_fetch(4, 0x2004, 2, kReturn, 0x101E));
  flush.handle = 4;
  flush.record = FlushRecord{true, kMispredict, 2, kReturn, true, true, 0x1100};
  result |= model.flush(flush);
  EXPECT(stack.ptr == 0 && stack.entries[1] == 0x101E);
  result |= model.end_cycle();

  // Restart clears the stack
  start_cycle(model, start + 25);
  result |= model.flush(restart);
  EXPECT(stack.ptr == 0 && stack.entries == ReturnStack().entries);
  result |= model.end_cycle();
  EXPECT(result == 0);
}

void test_model_credit() {
  Model model;
  model.echo = false;
  model.itp_enable(false);
  int64_t now = 0;
  sweep(model, now);

  FlushEvent restart;
  restart.record = FlushRecord{true, kRestart, 0, 0, false, false, 0x10000};
  start_cycle(model, now++);
  EXPECT(model.flush(restart) == 0 && model.end_cycle() == 0);
  restart.tid = 1;
  restart.record.pc = 0x20000;
  start_cycle(model, now++);
  EXPECT(model.flush(restart) == 0 && model.end_cycle() == 0);

  // Thread 0 fills its 32 entries, then thread 1 may hold only 16 more
  std::deque<std::pair<int, unsigned>> granted;
  std::array<uint64_t, 2> pc = {0x10000, 0x20000};
  std::array<unsigned, 2> count = {0, 0};
  unsigned handle = 0;
  int result = 0;
  for (int step = 0; step < 60; step++) {
    start_cycle(model, now++);
    unsigned tid = count[0] < kFtqThreadMax ? 0 : 1;
    if (count[tid] < (tid ? 16u : kFtqThreadMax)) {
      result |= model.grant(tid, pc[tid]);
      pc[tid] += 32;
      count[tid]++;
      granted.push_back({step, tid});
    } else if (count[1] == 16) {
      EXPECT(model.grant(0, pc[0]) != 0 && contains(model.last_mismatch, "credit expected=U<32"));
      EXPECT(model.grant(1, pc[1]) != 0 && contains(model.last_mismatch, "sum=65"));
      count[1]++;
    }
    if (!granted.empty() && granted.front().first + 3 == step) {
      result |= model.alloc(granted.front().second, handle++);
      granted.pop_front();
    }
    result |= model.end_cycle();
  }
  EXPECT(result == 0 && handle == 48 && count[1] == 17);
}

void test_model_free_timing() {
  Model model;
  model.echo = false;
  model.itp_enable(false);
  int64_t now = 0;
  sweep(model, now);
  const int64_t start = now;

  FlushEvent restart;
  restart.record = FlushRecord{true, kRestart, 0, 0, false, false, 0x1000};
  start_cycle(model, start);
  EXPECT(model.flush(restart) == 0 && model.end_cycle() == 0);
  start_cycle(model, start + 1);
  EXPECT(model.end_cycle() == 0);

  // Handle 0 retires in start + 6, is freed in start + 7 and reused from start + 8
  int result = 0;
  for (int64_t step = 2; step <= 8; step++) {
    start_cycle(model, start + step);
    if (step <= 5) result |= model.grant(0, 0x1000 + 32 * uint64_t(step - 2));
    if (step == 5) result |= model.alloc(0, 0);
    if (step == 6) {
      result |= model.alloc(0, 1);
      result |= model.fetch(plain_fetch(0, 0x1000));
      result |= model.retire(0, 0, 16);
    }
    if (step == 7) result |= model.alloc(0, 2);
    if (step == 8) result |= model.alloc(0, 0);
    result |= model.end_cycle();
  }
  EXPECT(result == 0 && model.status_errors() == 0);
}

void test_model_sweep_errors() {
  Model model;
  model.echo = false;
  model.itp_enable(false);
  start_cycle(model, 0);
  EXPECT(model.btb_write(15, 1, 0, kEntryMask, true) != 0 &&
         contains(model.last_mismatch, "btb sweep row expected=0 seen=1"));

  model.reset();
  model.echo = false;
  start_cycle(model, 0);
  EXPECT(model.btb_write(15, 0, 0, kEntryMask, true) == 0);
  EXPECT(model.bim_write(0, kBimInitRow, ~uint64_t(0), true) == 0);
  for (unsigned table = 1; table <= kTageTables; table++) {
    EXPECT(model.tage_write(table, 0, kTageRowInit, kTageRowMask, kSourceInit) == 0);
  }
  EXPECT(model.end_cycle() == 0);
  start_cycle(model, 1);
  EXPECT(model.tage_write(3, 1, kTageRowInit, kTageRowMask & ~uint64_t(1), kSourceInit) != 0 &&
         contains(model.last_mismatch, "tage write T3 sweep mask"));
  EXPECT(model.end_cycle() != 0 && contains(model.last_mismatch, "sweep expected=row 1 seen=none"));

  model.reset();
  model.echo = false;
  start_cycle(model, 0);
  FlushEvent restart;
  restart.record = FlushRecord{true, kRestart, 0, 0, false, false, 0x1000};
  EXPECT(model.flush(restart) == 0 && model.end_cycle() == 0);
  start_cycle(model, 1);
  EXPECT(model.grant(0, 0x1000) != 0 && contains(model.last_mismatch, "no grant during sweep"));
}

void test_dpi() {
  EXPECT(hcm_reset(1) == 0);
  long long now = 0;
  svBitVecVal zero[3] = {0, 0, 0};
  svBitVecVal full[3] = {~0u, ~0u, 0x1FFF};
  svBitVecVal init[2] = {0x55555555, 0x55555555};
  svBitVecVal tage_init[2] = {0x06C0001B, 0};
  svBitVecVal tage_full[2] = {~0u, 0xFFF};
  svBitVecVal itp_full[2] = {~0u, ~0u};
  int result = 0;
  for (int row = 0; row < int(kSweepRows); row++) {
    result |= hcm_cycle(now++);
    result |= hcm_btb_write(15, row, zero, full, 1);
    if (row < int(kBimRows)) result |= hcm_bim_write(row, init, full, 1);
    for (int table = 1; table <= int(kTageTables); table++) {
      result |= hcm_tage_write(table, row, tage_init, tage_full, kSourceInit);
    }
    for (int table = 1; row < int(kItpRows) && table <= int(kItpTables); table++) {
      result |= hcm_itp_write(table, row, zero, itp_full, kItpSourceInit);
    }
    result |= hcm_itp_lookup(0, zero, zero) | hcm_itp_predict(0, 0) | hcm_itp_ind_override(0, 0);
    result |= hcm_end_cycle();
  }
  EXPECT(result == 0);

  // The predictor's lookup, output and override monitor of a cycle with none of them
  auto itp_quiet = [&zero] { return hcm_itp_lookup(0, zero, zero) | hcm_itp_predict(0, 0) | hcm_itp_ind_override(0, 0); };
  EXPECT(hcm_cycle(now++) == 0);
  EXPECT(hcm_flush(2, kRestart, 0, 0, 0, 0, 0, 0x2000) == 0);
  EXPECT(hcm_retire(2, 5, 1) == 0 && hcm_status_errors() == int(kErrHandle));
  EXPECT(itp_quiet() == 0 && hcm_end_cycle() == 0);
  EXPECT(hcm_cycle(now++) == 0 && itp_quiet() == 0 && hcm_end_cycle() == 0);
  EXPECT(hcm_cycle(now++) == 0 && hcm_grant(2, 0x2000) == 0 && itp_quiet() == 0 && hcm_end_cycle() == 0);
  EXPECT(hcm_counter(kCounterProtoErr) == 1 && hcm_clear_errors(kErrHandle) == 0);
  EXPECT(hcm_status_errors() == 0);

  // 0x2000 of thread 2 with empty history reads row 0x280 of every table
  svBitVecVal rows[3] = {0, 0, 0};
  for (unsigned bit = 0; bit < 70; bit++) {
    if ((0x280u >> (bit % 10)) & 1) rows[bit / 32] |= 1u << (bit % 32);
  }
  EXPECT(hcm_cycle(now++) == 0 && hcm_age_period(5) == 0 && hcm_tage_read(1, rows) == 0);

  // The predictor reads row 0 of every table: pc[13:5] 0x100 cancels thread 2 in bit 8.
  // Every tag is pc[16:5] = 0x100.
  svBitVecVal itp_rows[2] = {0, 0};
  svBitVecVal itp_tags[2] = {0, 0};
  for (unsigned bit = 0; bit < 60; bit++) {
    if ((0x100u >> (bit % 12)) & 1) itp_tags[bit / 32] |= 1u << (bit % 32);
  }
  EXPECT(hcm_itp_lookup(1, itp_rows, itp_tags) == 0 && hcm_itp_predict(0, 0) == 0 && hcm_itp_ind_override(0, 0) == 0);
  EXPECT(hcm_usealt(2) == kUseAltReset && hcm_end_cycle() == 0);

  // The block's record, all 274 bits through the DPI vector
  EXPECT(hcm_cycle(now++) == 0 && itp_quiet() == 0 && hcm_end_cycle() == 0);
  ItpRecord record;
  record.enabled = true;
  record.tag.fill(0x100);
  record.used = 0x1010;
  std::array<uint32_t, kItpRecordWords> words = itp_record_bits(record);
  svBitVecVal bits[kItpRecordWords];
  for (unsigned word = 0; word < kItpRecordWords; word++) bits[word] = words[word];
  EXPECT(hcm_cycle(now++) == 0 && hcm_alloc(2, 0) == 0 && hcm_itp_alloc(2, 0, 0, 0, 0x2020) == 0);
  EXPECT(hcm_itp_record(0, 1, bits) == 0 && itp_quiet() == 0 && hcm_end_cycle() == 0);
  EXPECT(hcm_itp_lfsr() == kItpLfsrSeed && hcm_itp_counter(17) == -1 && hcm_itp_counter(kItpCounterNoRecord) == 0);
  EXPECT(hcm_itp_provider_count(0) == 0 && hcm_counter(kCounterOverrides) == 0);
}

// Tagged tables: cycle-ordered model

std::array<unsigned, kTageTables> same_rows(unsigned row) {
  std::array<unsigned, kTageTables> rows{};
  rows.fill(row);
  return rows;
}

FlushEvent restart_at(unsigned tid, uint64_t pc) {
  FlushEvent restart;
  restart.tid = tid;
  restart.record = FlushRecord{true, kRestart, 0, 0, false, false, pc};
  return restart;
}

void test_model_override() {
  Model model;
  model.echo = false;
  model.itp_enable(false);
  int64_t now = 0;
  sweep(model, now);
  const int64_t start = now;

  // 0x1000 has a conditional at 6 that the bimodal base predicts not taken and T3 taken.
  // 0x1020 and 0x2000 hold calls, so the two blocks behind it push return addresses.
  Tables &tables = model.tables();
  tables.btb[0][0x80] = put_slot(make_entry(0, 0), 0, make_slot(6, kCond, 0x1100));
  tables.btb[0][0x81] = put_slot(make_entry(0, 0), 0, make_slot(0, kCall, 0x2000));
  tables.btb[0][0x100] = put_slot(make_entry(0, 0), 0, make_slot(2, kCall, 0x3000));
  put_tage(tables, 2, 0x080, tagged(0x080, 0, 6, 1));
  const ReturnStack &stack = model.stack(0);
  int result = 0;

  start_cycle(model, start);
  result |= model.flush(restart_at(0, 0x1000));
  result |= model.end_cycle();
  start_cycle(model, start + 1);
  result |= model.end_cycle();

  start_cycle(model, start + 2);
  result |= model.grant(0, 0x1000);
  result |= model.end_cycle();

  // s1 read at row 0x40 of every table
  model.cycle(start + 3);
  Model wrong_row = model;
  std::array<unsigned, kTageTables> rows = same_rows(0x40);
  rows[4] = 0x41;
  EXPECT(wrong_row.tage_read(true, rows) != 0 && contains(wrong_row.last_mismatch, "tage read T5 row expected=64 seen=65"));
  Model no_read = model;
  EXPECT(no_read.end_cycle() != 0 && contains(no_read.last_mismatch, "tage read expected=read seen=none"));
  result |= model.tage_read(true, same_rows(0x40));
  result |= model.grant(0, 0x1020);
  EXPECT(stack.ptr == 1 && stack.top() == 0x1024);
  result |= model.end_cycle();

  start_cycle(model, start + 4);
  result |= model.grant(0, 0x2000);
  EXPECT(stack.ptr == 2 && stack.top() == 0x2008);
  result |= model.end_cycle();
  EXPECT(result == 0);

  // Override: the blocks of 0x1020 and 0x2000 are killed, the final block is applied
  start_cycle(model, start + 5);
  Model missing = model;
  EXPECT(missing.end_cycle() != 0 && contains(missing.last_mismatch, "override t0 expected=override seen=none"));
  Model other_thread = model;
  EXPECT(other_thread.override_event(1) != 0);
  result |= model.override_event(0);
  EXPECT(model.next_pc(0) == 0x1100);
  EXPECT(stack.ptr == 0 && stack.entries[1] == 0x1024 && stack.entries[2] == 0);
  const History &history = model.history(0);
  EXPECT(history.head == 1 && history.bits[0] && history.path == 2);
  EXPECT(history.folds == fresh_folds(history) && history.folds.index[0] == 1);
  result |= model.alloc(0, 0);
  Model stale_pc = model;
  EXPECT(stale_pc.grant(0, 0x3000) != 0 && contains(stale_pc.last_mismatch, "grant t0 pc expected=0x1100"));
  result |= model.grant(0, 0x1100);
  result |= model.end_cycle();
  EXPECT(result == 0 && model.counter(kCounterOverrides) == 1);

  // The killed blocks never reach the FTQ
  start_cycle(model, start + 6);
  Model killed = model;
  EXPECT(killed.alloc(0, 1) != 0 && contains(killed.last_mismatch, "alloc t0 cycle"));
  Model unexpected = model;
  EXPECT(unexpected.override_event(0) != 0 && contains(unexpected.last_mismatch, "expected=no override"));
  FetchEvent final_block = taken_fetch(0, 0x1000, 6, kCond, 0x1100);
  result |= model.fetch(final_block);
  result |= model.end_cycle();
  start_cycle(model, start + 7);
  result |= model.end_cycle();
  start_cycle(model, start + 8);
  result |= model.alloc(0, 1);
  result |= model.end_cycle();
  EXPECT(result == 0);

  // With TAGE_EN clear the same block is not overridden
  start_cycle(model, start + 9);
  FlushEvent flush;
  flush.handle = 0;
  flush.record = FlushRecord{true, kMispredict, 6, kCond, false, false, 0x1020};
  result |= model.flush(flush);
  result |= model.end_cycle();
  start_cycle(model, start + 10);
  result |= model.end_cycle();
  EXPECT(model.history(0).head == 1 && !model.history(0).bits[0] && model.history(0).path == 0);
  start_cycle(model, start + 11);
  result |= model.ctrl_write(0xF & ~kCtrlTageEn);
  result |= model.flush(restart_at(0, 0x1000));
  result |= model.end_cycle();
  start_cycle(model, start + 12);
  result |= model.end_cycle();
  start_cycle(model, start + 13);
  result |= model.grant(0, 0x1000);
  result |= model.end_cycle();
  for (int64_t step = 14; step <= 16; step++) {
    start_cycle(model, start + step);
    if (step == 14) result |= model.grant(0, 0x1020);
    if (step == 16) result |= model.alloc(0, 0);
    result |= model.end_cycle();
  }
  EXPECT(result == 0 && model.counter(kCounterOverrides) == 1);
}

void test_model_override_repair() {
  Model model;
  model.echo = false;
  model.itp_enable(false);
  int64_t now = 0;
  sweep(model, now);
  const int64_t start = now;

  // Thread 1: 0x1000 has the same conditional, and T3 holds it at index 0x280
  Tables &tables = model.tables();
  tables.btb[0][0x180] = put_slot(make_entry(1, 0), 0, make_slot(6, kCond, 0x1100));
  put_tage(tables, 2, 0x280, tagged(0x080, 1, 6, 1));
  int result = 0;

  start_cycle(model, start);
  result |= model.flush(restart_at(1, 0xFC0));
  result |= model.end_cycle();
  start_cycle(model, start + 1);
  result |= model.end_cycle();
  const uint64_t pcs[] = {0xFC0, 0xFE0, 0x1000};
  for (int64_t step = 2; step <= 4; step++) {
    start_cycle(model, start + step);
    result |= model.grant(1, pcs[step - 2]);
    result |= model.end_cycle();
  }

  // Block 0xFC0 is fetched and flushed in the cycle before 0x1000 reaches s3
  start_cycle(model, start + 5);
  result |= model.alloc(1, 0);
  result |= model.end_cycle();
  start_cycle(model, start + 6);
  result |= model.alloc(1, 1);
  FetchEvent first = plain_fetch(0, 0xFC0);
  first.tid = 1;
  result |= model.fetch(first);
  Model no_flush = model;
  FlushEvent flush;
  flush.tid = 1;
  flush.handle = 0;
  flush.record = FlushRecord{true, kMispredict, 3, kCond, false, true, 0x7000};
  result |= model.flush(flush);
  result |= model.end_cycle();
  EXPECT(result == 0);

  // Without the flush the override would act
  EXPECT(no_flush.end_cycle() == 0);
  start_cycle(no_flush, start + 7);
  EXPECT(no_flush.alloc(1, 2) == 0 && no_flush.end_cycle() != 0 &&
         contains(no_flush.last_mismatch, "override t1 expected=override"));

  start_cycle(model, start + 7);
  Model overridden = model;
  EXPECT(overridden.override_event(1) != 0);
  EXPECT(model.next_pc(1) == 0x7000);
  result |= model.end_cycle();
  start_cycle(model, start + 8);
  result |= model.grant(1, 0x7000);
  result |= model.end_cycle();
  EXPECT(result == 0 && model.counter(kCounterOverrides) == 0);
}

// Writes every aging row the sweep may write this cycle
int age_step(Model &model, std::array<unsigned, kTageTables> &pointer, unsigned column) {
  std::array<unsigned, kTageTables> rows{};
  bool read = model.expected_read(rows);
  uint64_t mask = (uint64_t(1) << column) | (uint64_t(1) << (column + kTageEntryWidth));
  int result = 0;
  for (unsigned table = 0; table < kTageTables; table++) {
    if (pointer[table] >= kTageRows || (read && rows[table] == pointer[table])) continue;
    result |= model.tage_write(table + 1, pointer[table]++, 0, mask, kSourceAging);
  }
  return result;
}

void test_model_aging() {
  Model model;
  model.echo = false;
  model.itp_enable(false);
  int64_t now = 0;
  sweep(model, now);
  int64_t cycle = now;

  // Conditionals at 0x100C and 0x1024 of thread 0, both not taken
  Tables &tables = model.tables();
  tables.btb[0][0x80] = put_slot(make_entry(0, 0), 0, make_slot(6, kCond, 0x1100));
  tables.btb[0][0x81] = put_slot(make_entry(0, 0), 0, make_slot(2, kCond, 0x1100));
  int result = 0;
  auto step = [&](const std::function<void()> &body) {
    start_cycle(model, cycle);
    body();
    result |= model.end_cycle();
    cycle++;
  };

  step([&] {
    result |= model.age_period(0);
    result |= model.flush(restart_at(0, 0x1000));
    result |= model.flush(restart_at(1, 0x1000));
  });
  step([] {});
  step([&] { result |= model.grant(0, 0x1000); });
  step([&] { result |= model.grant(0, 0x1020); });
  step([] {});
  step([&] { result |= model.alloc(0, 0); });
  step([&] {
    result |= model.alloc(0, 1);
    result |= model.fetch(cond_fetch(0, 0x1000, 6));
    result |= model.resolve(ResolveEvent{0, 0, 6, false});
    result |= model.retire(0, 0, 8);
  });
  step([] {});
  EXPECT(result == 0 && !model.aging());

  // One retired conditional reaches 2^0: the sweep starts in the cycle after u2
  step([] {});
  EXPECT(model.aging() && model.aging_column() == 7);
  std::array<unsigned, kTageTables> pointer{};
  start_cycle(model, cycle);
  result |= model.packet(true, false);
  Model wrong_column = model;
  EXPECT(wrong_column.tage_write(1, 0, 0, (1ull << 6) | (1ull << 28), kSourceAging) != 0 &&
         contains(wrong_column.last_mismatch, "tage write T1 aging mask"));
  Model skipped = model;
  EXPECT(skipped.end_cycle() != 0 && contains(skipped.last_mismatch, "port expected=aging row 0 seen=none"));
  result |= age_step(model, pointer, 7);
  result |= model.end_cycle();
  cycle++;

  // Bimodal write of the trained block, then thread 1 reads row 0x140 in s1 when the pointers get there
  const int64_t sweep_start = cycle - 1;
  const int64_t read_cycle = sweep_start + 0x140;
  bool waited = false;
  while (model.aging() && cycle < sweep_start + 1100) {
    start_cycle(model, cycle);
    if (cycle == sweep_start + 1) result |= model.bim_write(0x20, 0x4, 0x3, false);
    if (cycle == read_cycle - 1) result |= model.grant(1, 0x1000);
    if (cycle == read_cycle + 2) result |= model.alloc(1, 0);
    if (cycle == read_cycle) {
      std::array<unsigned, kTageTables> rows{};
      waited = model.expected_read(rows) && rows == same_rows(0x140) && pointer == same_rows(0x140);
      Model early = model;
      EXPECT(early.tage_write(4, 0x140, 0, (1ull << 7) | (1ull << 29), kSourceAging) != 0 &&
             contains(early.last_mismatch, "row read in s1"));
    }
    result |= age_step(model, pointer, 7);
    result |= model.end_cycle();
    cycle++;
  }
  EXPECT(result == 0 && waited && cycle == sweep_start + 1025 && pointer == same_rows(kTageRows));

  // The next sweep clears the low bit
  step([&] {
    result |= model.fetch(cond_fetch(1, 0x1020, 2));
    result |= model.resolve(ResolveEvent{0, 1, 2, false});
    result |= model.retire(0, 1, 8);
  });
  step([] {});
  step([] {});
  EXPECT(model.aging() && model.aging_column() == 6);
  pointer.fill(0);
  step([&] {
    result |= model.packet(true, false);
    result |= age_step(model, pointer, 6);
  });
  step([&] {
    result |= model.bim_write(0x20, 0x40000, 0x30000, false);
    result |= age_step(model, pointer, 6);
  });
  EXPECT(result == 0 && pointer == same_rows(2));
}

// Thread 0 trains two mispredicted blocks into T1 row 0x40 while the first
// aging sweep runs, and thread 1 reads chosen rows to hold one side back
void test_model_port_priority() {
  Model model;
  model.echo = false;
  model.itp_enable(false);
  int64_t now = 0;
  sweep(model, now);
  int64_t cycle = now;

  Tables &tables = model.tables();
  tables.btb[0][0x80] = put_slot(make_entry(0, 0), 0, make_slot(6, kCond, 0x1100));
  tables.btb[0][0x81] = put_slot(make_entry(0, 0), 0, make_slot(2, kCond, 0x1100));
  const uint64_t column = (uint64_t(1) << 7) | (uint64_t(1) << (7 + kTageEntryWidth));
  const uint64_t first_entry = (0x80 << 8) | 0x1C;
  const uint64_t second_entry = uint64_t((0x81 << 8) | 0x1C) << kTageEntryWidth;
  const uint64_t low_half = (uint64_t(1) << kTageEntryWidth) - 1;
  std::array<unsigned, kTageTables> pointer{};
  int result = 0;

  // Sweep rows of this cycle except the tables in skip and the rows read in s1
  auto age_rows = [&](Model &target, std::array<unsigned, kTageTables> &rows, unsigned skip) {
    std::array<unsigned, kTageTables> read{};
    bool reading = target.expected_read(read);
    int status = 0;
    for (unsigned table = 0; table < kTageTables; table++) {
      if ((skip >> table & 1) || rows[table] >= kTageRows || (reading && read[table] == rows[table])) continue;
      status |= target.tage_write(table + 1, rows[table]++, 0, column, kSourceAging);
    }
    return status;
  };
  auto step = [&](const std::function<void()> &body) {
    start_cycle(model, cycle);
    body();
    result |= model.end_cycle();
    cycle++;
  };

  // Both blocks retire mispredicted, so each allocates in T1 and steps its bimodal counter
  step([&] {
    result |= model.age_period(0);
    result |= model.flush(restart_at(0, 0x1000));
    result |= model.flush(restart_at(1, 0x5000));
  });
  step([] {});
  step([&] { result |= model.grant(0, 0x1000); });
  step([&] { result |= model.grant(0, 0x1020); });
  step([] {});
  step([&] { result |= model.alloc(0, 0); });
  step([&] {
    result |= model.alloc(0, 1);
    result |= model.fetch(cond_fetch(0, 0x1000, 6));
    result |= model.resolve(ResolveEvent{0, 0, 6, true});
    result |= model.retire(0, 0, 8);
  });
  step([&] {
    result |= model.fetch(cond_fetch(1, 0x1020, 2));
    result |= model.resolve(ResolveEvent{0, 1, 2, true});
    result |= model.retire(0, 1, 8);
  });
  step([] {});
  step([&] {
    result |= model.packet(true, false);
    result |= age_rows(model, pointer, 0);
  });
  EXPECT(result == 0 && model.aging() && pointer == same_rows(1));

  // First meeting in T1: the buffer holds priority, then the bit flips
  start_cycle(model, cycle);
  result |= model.packet(true, false);
  result |= model.bim_write(0x20, 0x6, 0x3, false);
  Model sweep_first = model;
  std::array<unsigned, kTageTables> copy = pointer;
  age_rows(sweep_first, copy, 0);
  EXPECT(sweep_first.end_cycle() != 0 &&
         contains(sweep_first.last_mismatch, "T1 port expected=buffer row 64 seen=aging row 1"));
  result |= model.tage_write(1, 0x40, first_entry, low_half, kSourceBuffer);
  result |= age_rows(model, pointer, 1);
  result |= model.end_cycle();
  cycle++;
  EXPECT(result == 0 && model.sweep_first(0) && model.blocked_run() == 0);

  // Second meeting: the sweep wins, and thread 1 is granted so that s1 reads row 0x40 next
  start_cycle(model, cycle);
  result |= model.bim_write(0x20, 0x60000, 0x30000, false);
  result |= model.grant(1, 0x5000);
  Model buffer_again = model;
  copy = pointer;
  buffer_again.tage_write(1, 0x40, second_entry, low_half << kTageEntryWidth, kSourceBuffer);
  age_rows(buffer_again, copy, 1);
  EXPECT(buffer_again.end_cycle() != 0 &&
         contains(buffer_again.last_mismatch, "T1 port expected=aging row 1 seen=buffer row 64"));
  result |= age_rows(model, pointer, 0);
  result |= model.end_cycle();
  cycle++;
  EXPECT(result == 0 && !model.sweep_first(0) && pointer[0] == 2);

  // A write that lost the port did not make that cycle blocked
  EXPECT(model.blocked_run() == 0);

  // Only the sweep can go while row 0x40 is read: it writes, the bit keeps its value, the cycle is blocked
  start_cycle(model, cycle);
  Model held = model;
  copy = pointer;
  age_rows(held, copy, 1);
  EXPECT(held.end_cycle() != 0 && contains(held.last_mismatch, "T1 port expected=aging row 2 seen=none"));
  result |= age_rows(model, pointer, 0);
  result |= model.end_cycle();
  cycle++;
  EXPECT(result == 0 && !model.sweep_first(0) && model.blocked_run() == 1);

  // Third meeting: the buffer holds priority again
  start_cycle(model, cycle);
  Model swapped = model;
  copy = pointer;
  age_rows(swapped, copy, 0);
  EXPECT(swapped.end_cycle() != 0 && contains(swapped.last_mismatch, "T1 port expected=buffer row 64"));
  result |= model.tage_write(1, 0x40, second_entry, low_half << kTageEntryWidth, kSourceBuffer);
  result |= age_rows(model, pointer, 1);
  result |= model.end_cycle();
  cycle++;
  EXPECT(result == 0 && model.sweep_first(0) && model.blocked_run() == 0);
  EXPECT(pointer[0] == 3 && pointer[1] == 5);

  // A sweep row read in s1 makes the cycle blocked. Thread 1 restarts at 0x4380 and
  // reads row 14, where T2 to T7 stand when the read comes.
  step([&] {
    result |= model.alloc(1, 0);
    result |= age_rows(model, pointer, 0);
  });
  while (pointer[1] < 11) step([&] { result |= age_rows(model, pointer, 0); });
  step([&] {
    result |= model.flush(restart_at(1, 0x4380));
    result |= age_rows(model, pointer, 0);
  });
  step([&] { result |= age_rows(model, pointer, 0); });
  step([&] {
    result |= model.grant(1, 0x4380);
    result |= age_rows(model, pointer, 0);
  });
  EXPECT(result == 0 && pointer[1] == 14 && pointer[0] == 12);
  start_cycle(model, cycle);
  Model pushed = model;
  copy = pointer;
  EXPECT(pushed.tage_write(2, 14, 0, column, kSourceAging) != 0 &&
         contains(pushed.last_mismatch, "row read in s1"));
  result |= age_rows(model, pointer, 0);
  result |= model.end_cycle();
  cycle++;
  EXPECT(result == 0 && pointer[0] == 13 && pointer[1] == 14 && model.blocked_run() == 1);
  step([&] { result |= age_rows(model, pointer, 0); });
  EXPECT(result == 0 && pointer[1] == 15 && model.blocked_run() == 0);
}

void test_model_write_wait() {
  Model model;
  model.echo = false;
  model.itp_enable(false);
  int64_t now = 0;
  sweep(model, now);
  int64_t cycle = now;

  // Thread 0 loops on a jump at 0x1000, so every cycle reads BTB set 0x80
  Tables &tables = model.tables();
  tables.btb[0][0x80] = put_slot(make_entry(0, 0), 0, make_slot(0, kJump, 0x1000));
  Block missed = predict(tables, 1, 0x3000, true);
  uint16_t lfsr = kLfsrSeed;
  BtbWrite expected = train(missed, mispredict(4, kJump, true, 0x3100), RecentRows(), lfsr).btb;
  EXPECT(expected.valid && expected.set == 0x80 && expected.way == 1);

  // Handle 0 goes to thread 1 and can be allocated again two cycles after its retire
  int result = 0;
  unsigned handle = 1;
  int64_t retire_cycle = -10;
  auto next_handle = [&] { return cycle == retire_cycle + 2 ? 0u : handle++; };
  std::deque<int64_t> grants;
  auto step = [&](bool grant, const std::function<void()> &body) {
    start_cycle(model, cycle);
    if (!grants.empty() && grants.front() + 3 == cycle) {
      result |= model.alloc(0, next_handle());
      grants.pop_front();
    }
    if (grant) {
      result |= model.grant(0, 0x1000);
      grants.push_back(cycle);
    }
    body();
    result |= model.end_cycle();
    cycle++;
  };

  // Thread 1 misses a taken jump at 0x3008 and trains a new entry in set 0x80
  step(false, [&] { result |= model.flush(restart_at(0, 0x1000)); });
  step(false, [&] { result |= model.flush(restart_at(1, 0x3000)); });
  step(false, [] {});
  step(false, [&] { result |= model.grant(1, 0x3000); });
  for (int i = 0; i < 2; i++) step(true, [] {});
  step(true, [&] { result |= model.alloc(1, 0); });
  FetchEvent first = plain_fetch(0, 0x3000);
  first.tid = 1;
  step(true, [&] { result |= model.fetch(first); });
  FlushEvent flush;
  flush.tid = 1;
  flush.record = FlushRecord{true, kMispredict, 4, kJump, false, true, 0x3100};
  step(true, [&] {
    result |= model.flush(flush);
    result |= model.retire(1, 0, 3);
    retire_cycle = cycle;
  });
  step(true, [] {});
  step(true, [] {});
  step(true, [&] { result |= model.packet(true, false); });
  EXPECT(result == 0);

  // Four blocked cycles, then a cycle without a grant in which the write goes
  for (int i = 0; i < 4; i++) step(true, [] {});
  start_cycle(model, cycle);
  result |= model.alloc(0, next_handle());
  grants.pop_front();
  Model granted = model;
  EXPECT(granted.grant(0, 0x1000) != 0 && contains(granted.last_mismatch, "no grant after four blocked cycles"));
  Model waiting = model;
  EXPECT(waiting.end_cycle() != 0 && contains(waiting.last_mismatch, "btb write expected=row 128 way 1"));
  result |= model.btb_write(2, 0x80, expected.data, expected.mask, false);
  result |= model.end_cycle();
  cycle++;
  step(true, [] {});
  EXPECT(result == 0);
}

// Immediate-update baseline on a four-iteration loop

void test_baseline(const std::string &directory) {
  std::string name = directory + "/tiny_loop";
  {
    std::ofstream trace(name + ".btr");
    trace << "# hand-written loop\nstart 10000\n"
             "10008 0 0 1 10004 3\n10008 0 0 1 10004 2\n10008 0 0 1 10004 2\n"
             "10008 0 0 0 1000c 2\nend 1000c 1\n";
    std::ofstream image(name + ".img");
    image << "// hand-written loop\n// base 10000\n// halfwords 8\n"
             "0013\n0000\n0013\n0000\n1063\nfe00\n0073\n0000\n";
  }

  Trace trace;
  Image image;
  BaselineResult result;
  std::string error;
  bool read = read_trace(name + ".btr", trace, error) && read_image(name + ".img", image, error);
  EXPECT(read);
  if (!read) return;
  EXPECT(image.length(0x10008) == 4 && image.length(0x10010) == 0);
  EXPECT(run_baseline(trace, image, result, error));
  EXPECT(result.instructions == 10 && result.cond_branches == 4 && result.blocks == 4);
  EXPECT(result.stats.cond == 4 && result.stats.mispredicted == 2);
  EXPECT(result.cond_mpki() == 200.0);

  // Calls from two sites, then recursion 18 deep. The first return of each
  // window misses the BTB, and the outermost return finds its entry overwritten.
  std::string calls = directory + "/tiny_calls";
  {
    std::ofstream trace(calls + ".btr");
    trace << "# hand-written calls\nstart 10000\n";
    for (int round = 0; round < 3; round++) {
      trace << "10000 2 0 1 10200 1\n10200 3 0 1 10004 1\n10020 2 0 1 10200 8\n"
               "10200 3 0 1 10024 1\n"
            << (round < 2 ? "10024 0 0 1 10000 1\n" : "10024 0 0 0 10028 1\n");
    }
    trace << "10028 2 0 1 10118 1\n";
    for (int level = 1; level < 18; level++) trace << "10118 0 0 0 1011c 1\n1011c 2 0 1 10118 1\n";
    trace << "10118 0 0 1 10120 1\n";
    for (int level = 1; level < 18; level++) trace << "10120 3 0 1 10120 1\n";
    trace << "10120 3 0 1 1002c 1\nend 1002c 1\n";

    // Nops stand in for the code, since only not-a-branch flushes read the image
    std::ofstream image(calls + ".img");
    image << "// hand-written calls\n// base 10000\n// halfwords 260\n";
    for (int word = 0; word < 130; word++) image << "0013\n0000\n";
  }
  Trace call_trace;
  Image call_image;
  read = read_trace(calls + ".btr", call_trace, error) && read_image(calls + ".img", call_image, error);
  EXPECT(read);
  if (!read) return;
  EXPECT(run_baseline(call_trace, call_image, result, error));
  EXPECT(result.instructions == 91 && result.cond_branches == 21);
  EXPECT(result.stats.cond == 4 && result.stats.mispredicted == 3);
  EXPECT(result.returns == 24 && result.returns_mispredicted == 3);

  std::ofstream broken(name + "_broken.btr");
  broken << "start 10000\n10008 7 0 1 10004 3\nend 1000c 1\n";
  broken.close();
  EXPECT(!read_trace(name + "_broken.btr", trace, error));
}

// Three taken conditionals in one window, run by the immediate-update baseline.
// From the second pass on, the slot of 0x1010c is written when it misses and is
// the larger offset when 0x10118 misses in the very next block, so the two evict
// each other on every pass while 0x10100 keeps slot 0. Nine history bits keep bit
// 11 of every tag from the PC, so no tagged entry hits.
void test_baseline_thrash(const std::string &directory) {
  std::string name = directory + "/tiny_thrash";
  {
    std::ofstream trace(name + ".btr");
    trace << "# hand-written window with three branches\nstart 10100\n";
    for (int pass = 0; pass < 3; pass++) {
      trace << "10100 0 0 1 10108 1\n1010c 0 0 1 10114 2\n10118 0 0 1 10120 2\n";
      if (pass < 2) trace << "10120 1 0 1 10100 1\n";
    }
    trace << "end 10120 1\n";
    std::ofstream image(name + ".img");
    image << "// hand-written window\n// base 10000\n// halfwords 160\n";
    for (int word = 0; word < 80; word++) image << "0013\n0000\n";
  }

  Trace trace;
  Image image;
  BaselineResult result;
  std::string error;
  bool read = read_trace(name + ".btr", trace, error) && read_image(name + ".img", image, error);
  EXPECT(read);
  if (!read) return;
  EXPECT(run_baseline(trace, image, result, error));
  EXPECT(result.instructions == 18 && result.cond_branches == 9 && result.blocks == 11);
  EXPECT(result.stats.cond == 9 && result.stats.mispredicted == 7);
}

// Two code segments 8 MB apart, and a count line without its base line
void test_image_segments(const std::string &directory) {
  std::string name = directory + "/tiny_segments";
  {
    std::ofstream image(name + ".img");
    image << "// hand-written segments\n// base 10000\n// halfwords 3\n0013\n0000\n8082\n"
             "// base 810000\n// halfwords 2\n9082\n0001\n";
  }
  Image image;
  std::string error;
  bool read = read_image(name + ".img", image, error);
  EXPECT(read);
  if (!read) return;
  EXPECT(image.segments.size() == 2 && image.segments[1].base == 0x810000);
  EXPECT(image.length(0x10000) == 4 && image.length(0x10004) == 2 && image.length(0x10006) == 0);
  EXPECT(image.length(0x810000) == 2 && image.length(0x810002) == 2 && image.length(0x810004) == 0);
  EXPECT(image.length(0x80fffe) == 0 && image.length(0x810001) == 0);

  {
    std::ofstream broken(name + "_broken.img");
    broken << "// base 10000\n// halfwords 1\n0013\n// halfwords 1\n0013\n";
  }
  Image broken;
  EXPECT(!read_image(name + "_broken.img", broken, error));
}

// Far slots in the BTB

void test_far_slots() {
  Tables tables;
  uint64_t pc = 0x1000;  // set 0x80, tag 0 for thread 0
  Slot far = make_slot(4, kIndirectCall, 0);
  far.delta = kDeltaFar;
  tables.btb[0][0x80] = put_slot(make_entry(0, 0), 0, far);

  // s1 takes the next window as the target of a far slot
  Block block = predict(tables, 0, pc, true);
  EXPECT(block.taken && block.end_offset == 4 && block.next_pc == 0x1020 && ends_indirect(block));
  EXPECT(rebuild_target(0xFFFFFFFFFFE2, far) == 0);

  // Repeat with another far target: same delta and target bits, no write
  const uint64_t far_target = 0x9000000;
  uint16_t lfsr = kLfsrSeed;
  Packet packet = train(block, mispredict(4, kIndirectCall, true, far_target), RecentRows(), lfsr);
  EXPECT(!packet.btb.valid && lfsr == kLfsrSeed);

  // A near target retargets the far slot: type, flag, delta and target bits
  packet = train(block, mispredict(4, kIndirectCall, true, 0x5000), RecentRows(), lfsr);
  EXPECT(packet.btb.valid && packet.btb.way == 0 && packet.btb.mask == field_mask(0, kSlotRewriteWidth));
  Slot written = get_slot(packet.btb.data, 0);
  EXPECT(written.valid && written.delta == 0 && written.target_bits == 0x2800 && written.type == kIndirectCall);

  // A near slot retargeted to a far target becomes a far slot
  tables.btb[0][0x80] = put_slot(make_entry(0, 0), 0, make_slot(4, kIndirect, 0x5000));
  block = predict(tables, 0, pc, true);
  EXPECT(block.next_pc == 0x5000 && ends_indirect(block));
  packet = train(block, mispredict(4, kIndirect, true, far_target), RecentRows(), lfsr);
  written = get_slot(packet.btb.data, 0);
  EXPECT(packet.btb.valid && packet.btb.mask == field_mask(0, kSlotRewriteWidth));
  EXPECT(written.valid && written.delta == kDeltaFar && written.target_bits == 0 && written.type == kIndirect);

  // Insert into the window way: slot 1 is free
  Block miss = predict(tables, 0, 0x1010, true);
  EXPECT(miss.slots == 0 && miss.snapshot.hit);
  packet = train(miss, mispredict(12, kIndirectCall, true, far_target), RecentRows(), lfsr);
  written = get_slot(packet.btb.data, 1);
  EXPECT(packet.btb.valid && packet.btb.mask == field_mask(slot_lsb(1), kSlotWidth));
  EXPECT(written.valid && written.offset == 12 && written.delta == kDeltaFar && written.target_bits == 0);

  // No window way: a new entry with the far slot, and the LFSR steps
  Block cold = predict(Tables(), 0, pc, true);
  packet = train(cold, mispredict(6, kIndirect, true, far_target), RecentRows(), lfsr);
  written = get_slot(packet.btb.data, 0);
  EXPECT(packet.btb.valid && packet.btb.mask == kEntryMask && written.delta == kDeltaFar && written.offset == 6);
  EXPECT(lfsr == lfsr_next(kLfsrSeed));

  // Calls, jumps and returns out of reach are never stored
  for (unsigned type : {unsigned(kJump), unsigned(kCall), unsigned(kReturn)}) {
    packet = train(cold, mispredict(6, type, true, far_target), RecentRows(), lfsr);
    EXPECT(!packet.btb.valid);
    packet = train(miss, mispredict(12, type, true, far_target), RecentRows(), lfsr);
    EXPECT(!packet.btb.valid);
  }

  // A return slot that goes out of reach loses its valid bit
  tables.btb[0][0x80] = put_slot(make_entry(0, 0), 0, make_slot(4, kReturn, 0x5000));
  block = predict(tables, 0, pc, true);
  packet = train(block, mispredict(4, kReturn, true, far_target), RecentRows(), lfsr);
  EXPECT(packet.btb.valid && packet.btb.mask == field_mask(kSlotValidBit, 1) && !get_slot(packet.btb.data, 0).valid);
}

// Outcome export of a retired block

void test_itp_outcome() {
  Tables tables;
  tables.btb[0][0x80] = put_slot(make_entry(0, 0), 0, make_slot(4, kIndirect, 0x5000));
  tables.btb[0][0x81] = put_slot(make_entry(0, 0), 0, make_slot(4, kCall, 0x5000));
  Block indirect = predict(tables, 0, 0x1000, true);
  Block call = predict(tables, 0, 0x1020, true);
  EXPECT(ends_indirect(indirect) && !ends_indirect(call));

  // No flush record: the kept range ends at the indirect slot
  OutcomeExport result = indirect_outcome(indirect, Outcome());
  EXPECT(result.valid && result.ind && !result.misp && result.target == 0);
  EXPECT(!indirect_outcome(call, Outcome()).ind);

  // Mispredicted indirect target, with or without a slot
  result = indirect_outcome(indirect, mispredict(4, kIndirect, true, 0x7000));
  EXPECT(result.ind && result.misp && result.target == 0x7000);
  result = indirect_outcome(call, mispredict(10, kIndirectCall, true, 0xABCDEF012346));
  EXPECT(result.ind && result.misp && result.target == 0xABCDEF012346);

  // Any other record: the range does not end at an executed indirect branch
  result = indirect_outcome(indirect, mispredict(2, kCond, true, 0x1100));
  EXPECT(!result.ind && !result.misp && result.target == 0);
  Outcome replay;
  replay.record = FlushRecord{true, kReplay, 4, kIndirect, false, false, 0x1008};
  EXPECT(!indirect_outcome(indirect, replay).ind);
  Outcome not_branch;
  not_branch.record = FlushRecord{true, kNotBranch, 4, 0, false, false, 0x100C};
  EXPECT(!indirect_outcome(indirect, not_branch).ind);
  result = indirect_outcome(indirect, mispredict(4, kReturn, true, 0x7000));
  EXPECT(!result.ind && !result.misp);

  ItpOutcome exported = itp_outcome(indirect, mispredict(4, kIndirect, true, 0x7000));
  EXPECT(exported.ind && exported.misp && exported.target == 0x3800);
}

// Indirect-target predictor rules

void test_itp_hashes() {
  uint64_t pc = 0x123456789ABC;
  EXPECT(itp_index(pc, 3, 0x5A5, 0xBEEF, 1) == 0xCE);
  EXPECT(itp_index(pc, 3, 0x7FF, 0xBEEF, 5) == 0xA5);
  EXPECT(itp_index(pc, 0, 0, 0, 2) == 0x137);
  EXPECT(itp_tag(pc, 0xABC, 0x3FF) == 0x2AB);
  EXPECT(itp_tag(pc, 0x123, 0x456) == 0x666);

  // Table j hashes the folds of BPU table j+1
  Folds folds;
  folds.index.fill(0x7FF);
  folds.tag1.fill(0xFFF);
  folds.tag2.fill(0x7FF);
  folds.index[1] = 0x5A5;
  folds.tag1[1] = 0xABC;
  folds.tag2[1] = 0x3FF;
  folds.index[5] = 0x7FF;
  folds.tag1[5] = 0x123;
  folds.tag2[5] = 0x456;
  ItpLookup lookup = itp_hash(pc, 3, folds, 0xBEEF, true);
  EXPECT(lookup.tid == 3 && lookup.enabled);
  EXPECT(lookup.index[0] == 0xCE && lookup.tag[0] == 0x2AB);
  EXPECT(lookup.index[4] == 0xA5 && lookup.tag[4] == 0x666);

  // Thread 0 at 0x1000 with empty history reads row 0x80 with tag 0x80 everywhere
  lookup = itp_hash(0x1000, 0, Folds(), 0, false);
  for (unsigned table = 0; table < kItpTables; table++) EXPECT(lookup.index[table] == 0x80 && lookup.tag[table] == 0x80);
  EXPECT(!lookup.enabled);
  EXPECT(itp_hash(0x1000, 1, Folds(), 0, true).index[2] == 0);

  // Entry layout and the LFSR from its seed
  ItpEntry entry{0x123456789AB, 0xABC, 2, 3, true};
  EXPECT(itp_pack(entry) == 0xF55E0123456789ABull);
  ItpEntry back = itp_unpack(0xF55E0123456789ABull);
  EXPECT(back.target == 0x123456789AB && back.tag == 0xABC && back.tid == 2 && back.conf == 3 && back.u);
  const uint16_t sequence[] = {0xEED6, 0x776B, 0x8FB5, 0xF3DA, 0x79ED};
  uint16_t lfsr = kItpLfsrSeed;
  for (uint16_t value : sequence) {
    lfsr = lfsr_next(lfsr);
    EXPECT(lfsr == value);
  }

  // Record layout
  ItpRecord record;
  record.enabled = true;
  record.hits = 0x14;
  record.provider = 5;
  record.alternate = 3;
  record.index = {0x1FF, 0x001, 0x100, 0x0AA, 0x155};
  record.tag = {0xFFF, 0x001, 0x800, 0x123, 0xABC};
  record.conf = {3, 0, 1, 2, 3};
  record.u = 0x11;
  record.provider_target = kItpTargetMask;
  record.alternate_target = 1;
  record.used = uint64_t(1) << 46;
  record.ind = true;
  const std::array<uint32_t, kItpRecordWords> words = {0x003FF769, 0xFF555540, 0x7000003F, 0xF2757824, 0xFFFFFFF8,
                                                        0x000FFFFF, 0x00000000, 0x00000000, 0x00030000};
  EXPECT(itp_record_bits(record) == words);
  EXPECT(itp_record_from_bits(words) == record);
}

ItpLookup itp_request(unsigned tid, std::array<unsigned, kItpTables> rows, std::array<unsigned, kItpTables> tags) {
  ItpLookup lookup;
  lookup.tid = tid;
  lookup.enabled = true;
  lookup.index = rows;
  lookup.tag = tags;
  return lookup;
}

uint64_t itp_entry(uint64_t target, unsigned tag, unsigned tid, unsigned conf, bool u) {
  return itp_pack(ItpEntry{target, tag, tid, conf, u});
}

void test_itp_choice() {
  ItpLookup lookup = itp_request(1, {7, 7, 7, 7, 7}, {0x11, 0x22, 0x33, 0x44, 0x55});
  std::array<uint64_t, kItpTables> entries = {
      itp_entry(0x400, 0x10, 1, 3, true),   // other tag
      itp_entry(0x100, 0x22, 1, 2, false),  // hit
      itp_entry(0, 0x33, 1, 3, true),       // zero target never hits
      itp_entry(0x200, 0x44, 1, 0, true),   // hit at confidence 0
      itp_entry(0x300, 0x55, 2, 1, false),  // other thread
  };

  // The provider at confidence 0 defers to the alternate
  ItpPrediction prediction;
  ItpRecord record = itp_select(lookup, true, entries, prediction);
  EXPECT(record.hits == 0x0A && record.provider == 4 && record.alternate == 2);
  EXPECT(prediction.hit && prediction.target == 0x100);
  EXPECT(record.provider_target == 0x200 && record.alternate_target == 0x100);
  EXPECT(record.conf == (std::array<unsigned, kItpTables>{3, 2, 3, 0, 1}) && record.u == 0x0D && record.enabled);

  // Above 0 it keeps its own target
  entries[3] = itp_entry(0x200, 0x44, 1, 1, true);
  record = itp_select(lookup, true, entries, prediction);
  EXPECT(prediction.hit && prediction.target == 0x200);

  // Alone at confidence 0 it still provides
  entries[3] = itp_entry(0x200, 0x44, 1, 0, true);
  entries[1] = itp_entry(0x100, 0x23, 1, 2, false);
  record = itp_select(lookup, true, entries, prediction);
  EXPECT(record.hits == 0x08 && record.alternate == 0 && prediction.target == 0x200 && record.alternate_target == 0);

  // An invalid lookup never hits
  record = itp_select(lookup, false, entries, prediction);
  EXPECT(record.hits == 0 && record.provider == 0 && !prediction.hit && prediction.target == 0);

  // A swept entry (all zeros) against a thread-0 lookup whose tag is 0
  std::array<uint64_t, kItpTables> swept{};
  record = itp_select(itp_request(0, {0, 0, 0, 0, 0}, {0, 0, 0, 0, 0}), true, swept, prediction);
  EXPECT(record.hits == 0 && !prediction.hit);
}

ItpRecord provider_record(unsigned provider, uint64_t target, unsigned conf, bool u) {
  ItpRecord record;
  record.enabled = true;
  record.index = {10, 20, 30, 40, 50};
  record.tag = {0x11, 0x22, 0x33, 0x44, 0x55};
  record.provider = provider;
  record.hits = provider ? 1u << (provider - 1) : 0;
  record.provider_target = provider ? target : 0;
  if (provider) {
    record.conf[provider - 1] = conf;
    record.u = unsigned(u) << (provider - 1);
  }
  record.used = target;
  record.ind = true;
  return record;
}

void test_itp_provider_update() {
  ItpRecent none;
  ItpTraining training;
  uint16_t lfsr = kItpLfsrSeed;

  // Right target: confidence up, u set without an alternate
  ItpRecord record = provider_record(3, 0x500, 2, false);
  ItpPacket packet = itp_train(record, 1, ItpOutcome{true, false, 0}, none, lfsr, training);
  EXPECT(training.trained && !training.attempt && lfsr == kItpLfsrSeed);
  EXPECT(packet.write[2].valid && packet.write[2].row == 30 && packet.write[2].entry == itp_entry(0x500, 0x33, 1, 3, true));
  EXPECT(!packet.write[0].valid && !packet.write[3].valid && !packet.write[4].valid);

  // Wrong target above 0: confidence down, target kept, u kept; T5 is allocated as well
  packet = itp_train(record, 1, ItpOutcome{true, true, 0x600}, none, lfsr, training);
  EXPECT(packet.write[2].valid && packet.write[2].entry == itp_entry(0x500, 0x33, 1, 1, false));
  EXPECT(training.attempt && training.allocated && training.chosen == 5);
  EXPECT(packet.write[4].valid && packet.write[4].row == 50 && packet.write[4].entry == itp_entry(0x600, 0x55, 1, 0, false));
  EXPECT(lfsr == 0xEED6);

  // Wrong target at 0: the target is replaced and confidence stays 0
  record = provider_record(3, 0x500, 0, true);
  packet = itp_train(record, 1, ItpOutcome{true, true, 0x600}, none, lfsr, training);
  EXPECT(packet.write[2].entry == itp_entry(0x600, 0x33, 1, 0, true));

  // A right alternate and a wrong provider clear u
  record = provider_record(3, 0x500, 2, true);
  record.alternate = 1;
  record.hits |= 1;
  record.alternate_target = 0x600;
  packet = itp_train(record, 1, ItpOutcome{true, true, 0x600}, none, lfsr, training);
  EXPECT(packet.write[2].entry == itp_entry(0x500, 0x33, 1, 1, false) && training.attempt);

  // Both right keeps u, clear or set
  record.alternate_target = 0x500;
  packet = itp_train(record, 1, ItpOutcome{true, false, 0}, none, lfsr, training);
  EXPECT(packet.write[2].entry == itp_entry(0x500, 0x33, 1, 3, true));
  record.u = 0;
  packet = itp_train(record, 1, ItpOutcome{true, false, 0}, none, lfsr, training);
  EXPECT(packet.write[2].entry == itp_entry(0x500, 0x33, 1, 3, false));

  // Nothing changes, nothing is written
  record = provider_record(3, 0x500, 3, true);
  packet = itp_train(record, 1, ItpOutcome{true, false, 0}, none, lfsr, training);
  EXPECT(packet.empty() && training.trained);

  // A newer write of the row is the base
  ItpRecent recent;
  ItpPacket older;
  older.write[2] = ItpWrite{true, 30, itp_entry(0x700, 0x33, 1, 1, false)};
  recent.push(older);
  record = provider_record(3, 0x500, 2, false);
  packet = itp_train(record, 1, ItpOutcome{true, false, 0}, recent, lfsr, training);
  EXPECT(packet.write[2].entry == itp_entry(0x700, 0x33, 1, 0, true));

  // A base that lost its tag, thread or target changes nothing
  for (uint64_t stale : {itp_entry(0x500, 0x34, 1, 1, false), itp_entry(0x500, 0x33, 2, 1, false),
                         itp_entry(0, 0x33, 1, 1, false)}) {
    ItpRecent other;
    older.write[2].entry = stale;
    other.push(older);
    packet = itp_train(record, 1, ItpOutcome{true, false, 0}, other, lfsr, training);
    EXPECT(packet.empty());
  }

  // EN clear or no indirect branch: no training
  record.enabled = false;
  packet = itp_train(record, 1, ItpOutcome{true, true, 0x900}, none, lfsr, training);
  EXPECT(packet.empty() && !training.trained && !training.attempt);
  record.enabled = true;
  packet = itp_train(record, 1, ItpOutcome{false, false, 0}, none, lfsr, training);
  EXPECT(packet.empty() && !training.trained);
}

void test_itp_allocate() {
  ItpRecent none;
  ItpTraining training;

  // No hit: T1 is taken (u set), so T2 and T3 are the two lowest candidates
  ItpRecord record = provider_record(0, 0x100, 0, false);
  record.u = 0x01;
  uint16_t lfsr = 0x1234;
  ItpPacket packet = itp_train(record, 2, ItpOutcome{true, true, 0x800}, none, lfsr, training);
  EXPECT(training.attempt && training.allocated && training.chosen == 2 && lfsr == lfsr_next(0x1234));
  EXPECT(packet.write[1].valid && packet.write[1].row == 20 && packet.write[1].entry == itp_entry(0x800, 0x22, 2, 0, false));
  lfsr = 0x1235;
  packet = itp_train(record, 2, ItpOutcome{true, true, 0x800}, none, lfsr, training);
  EXPECT(training.chosen == 3 && packet.write[2].valid && !packet.write[1].valid);

  // A recent write that set u removes a candidate
  ItpRecent recent;
  ItpPacket older;
  older.write[1] = ItpWrite{true, 20, itp_entry(0x100, 0x77, 3, 0, true)};
  recent.push(older);
  lfsr = 0x1234;
  itp_train(record, 2, ItpOutcome{true, true, 0x800}, recent, lfsr, training);
  EXPECT(training.chosen == 3);

  // One candidate, whatever lfsr[0] says
  record = provider_record(4, 0x100, 1, false);
  for (uint16_t seed : {uint16_t(0x1234), uint16_t(0x1235)}) {
    lfsr = seed;
    packet = itp_train(record, 2, ItpOutcome{true, true, 0x800}, none, lfsr, training);
    EXPECT(training.allocated && training.chosen == 5 && packet.write[4].entry == itp_entry(0x800, 0x55, 2, 0, false));
    EXPECT(packet.write[3].valid && lfsr == lfsr_next(seed));
  }

  // No candidate: the attempt fails and the LFSR still steps
  record = provider_record(3, 0x100, 1, false);
  record.u = 0x18;
  lfsr = 0x1234;
  packet = itp_train(record, 2, ItpOutcome{true, true, 0x800}, none, lfsr, training);
  EXPECT(training.attempt && !training.allocated && lfsr == lfsr_next(0x1234));
  EXPECT(packet.write[2].valid && !packet.write[3].valid && !packet.write[4].valid);

  // T5 provides: no attempt
  record = provider_record(5, 0x100, 1, false);
  lfsr = 0x1234;
  itp_train(record, 2, ItpOutcome{true, true, 0x800}, none, lfsr, training);
  EXPECT(!training.attempt && lfsr == 0x1234);

  // The provider held the target and the alternate was used: no attempt
  record = provider_record(2, 0x800, 0, false);
  record.alternate = 1;
  record.hits |= 1;
  record.alternate_target = 0x900;
  packet = itp_train(record, 2, ItpOutcome{true, true, 0x800}, none, lfsr, training);
  EXPECT(!training.attempt && lfsr == 0x1234 && packet.write[1].entry == itp_entry(0x800, 0x22, 2, 1, true));
}

void test_itp_recent() {
  ItpRecent recent;
  for (unsigned row = 1; row <= 5; row++) {
    ItpPacket packet;
    packet.write[0] = ItpWrite{true, row, itp_entry(row, 1, 0, 0, true)};
    if (row == 5) packet.write[3] = ItpWrite{true, 2, itp_entry(0x44, 1, 0, 0, true)};
    recent.push(packet);
  }

  // Four per table, newest first
  EXPECT(recent.find(0, 1) == nullptr && recent.records(0).size() == 4);
  EXPECT(recent.find(0, 2) && *recent.find(0, 2) == itp_entry(2, 1, 0, 0, true));
  ItpPacket again;
  again.write[0] = ItpWrite{true, 3, itp_entry(0x33, 1, 0, 0, true)};
  recent.push(again);
  EXPECT(*recent.find(0, 3) == itp_entry(0x33, 1, 0, 0, true) && recent.find(0, 2) == nullptr);

  // An aging write clears u of every record of its table and row
  recent.clear_u(0, 3);
  EXPECT(*recent.find(0, 3) == itp_entry(0x33, 1, 0, 0, false));
  EXPECT(recent.records(0)[3].row == 3 && recent.records(0)[3].entry == itp_entry(3, 1, 0, 0, false));
  EXPECT(*recent.find(0, 4) == itp_entry(4, 1, 0, 0, true) && *recent.find(3, 2) == itp_entry(0x44, 1, 0, 0, true));
}

// Indirect-target predictor cycle model, driven directly

void itp_initialize(ItpModel &itp) {
  for (unsigned row = 0; row < kItpRows; row++) {
    for (unsigned table = 0; table < kItpTables; table++) itp.init_write(table);
  }
}

ItpInputs itp_lookup_input(const ItpLookup &request) {
  ItpInputs inputs;
  inputs.lookup = true;
  inputs.request = request;
  return inputs;
}

ItpInputs itp_alloc_input(unsigned tid, unsigned handle, uint64_t used) {
  ItpInputs inputs;
  inputs.alloc = true;
  inputs.alloc_tid = tid;
  inputs.alloc_handle = handle;
  inputs.alloc_ind = true;
  inputs.alloc_target = used;
  return inputs;
}

ItpInputs itp_retire_input(unsigned tid, unsigned handle) {
  ItpInputs inputs;
  inputs.retire = true;
  inputs.retire_tid = tid;
  inputs.retire_handle = handle;
  return inputs;
}

ItpInputs itp_outcome_input(bool ind, bool misp, uint64_t target) {
  ItpInputs inputs;
  inputs.outcome = true;
  inputs.outcome_value = ItpOutcome{ind, misp, target};
  return inputs;
}

void test_itp_init_gate() {
  ItpModel itp;
  ItpLookup request = itp_request(1, {5, 5, 5, 5, 5}, {1, 2, 3, 4, 5});
  itp.tables()[0][5] = itp_entry(0x123, 1, 1, 1, false);

  // Before the sweep's last write every lookup is invalid and leaves an invalid record
  EXPECT(!itp.step(0, itp_lookup_input(request)).lookup_valid);
  itp.step(1, ItpInputs());
  const ItpCycle &early = itp.step(2, itp_alloc_input(1, 9, 0x40));
  EXPECT(!early.port.hit && early.record && !early.record_valid && !itp.record_valid(9));

  for (unsigned row = 0; row < kItpRows - 1; row++) {
    for (unsigned table = 0; table < kItpTables; table++) itp.init_write(table);
  }
  EXPECT(!itp.step(3, itp_lookup_input(request)).lookup_valid);
  for (unsigned table = 0; table < kItpTables - 1; table++) itp.init_write(table);
  EXPECT(!itp.init_done() && !itp.step(4, itp_lookup_input(request)).lookup_valid);
  itp.init_write(kItpTables - 1);
  EXPECT(itp.init_done() && itp.tables()[0][5] == 0);

  // The first lookup after the sweep is valid and hits
  itp.tables()[0][5] = itp_entry(0x123, 1, 1, 1, false);
  EXPECT(itp.step(5, itp_lookup_input(request)).lookup_valid);
  itp.step(6, ItpInputs());
  const ItpCycle &first = itp.step(7, itp_alloc_input(1, 9, 0x40));
  EXPECT(first.port.hit && first.port.target == 0x123 && first.record_valid && itp.record_valid(9));
  EXPECT(first.record_data.provider == 1 && first.record_data.used == 0x40 && first.record_data.ind);
  EXPECT(itp.counter(2 + 3 * 1) == 1);

  // EN clear: the lookup and record go on, the port shows no hit and USED does not count
  request.enabled = false;
  itp.step(8, itp_lookup_input(request));
  itp.step(9, ItpInputs());
  const ItpCycle &disabled = itp.step(10, itp_alloc_input(1, 10, 0x40));
  EXPECT(!disabled.port.hit && disabled.port.target == 0 && disabled.record_valid);
  EXPECT(disabled.record_data.hits == 1 && !disabled.record_data.enabled && itp.counter(5) == 1);
}

// A training of one record in the model's own pipeline: allocation, bypass and the write
void test_itp_pipeline() {
  ItpModel itp;
  itp_initialize(itp);
  ItpLookup request = itp_request(1, {10, 20, 30, 40, 50}, {1, 2, 3, 4, 5});
  ItpInputs idle;
  idle.age_enable = false;

  ItpInputs inputs = itp_lookup_input(request);
  inputs.age_enable = false;
  EXPECT(itp.step(0, inputs).lookup_valid);
  itp.step(1, idle);
  inputs = itp_alloc_input(1, 0, 0x111);
  inputs.age_enable = false;
  const ItpCycle &allocated = itp.step(2, inputs);
  EXPECT(allocated.record && allocated.record_valid && allocated.record_data.hits == 0);
  EXPECT(allocated.record_data.index == request.index && allocated.record_data.tag == request.tag);

  // Retire (t1), then the outcome in t3: no provider, so T2 (lfsr[0] set) is allocated
  inputs = idle;
  inputs.retire = true;
  inputs.retire_tid = 1;
  inputs.retire_handle = 0;
  itp.step(3, inputs);
  EXPECT(!itp.record_valid(0));
  itp.step(4, idle);
  inputs = idle;
  inputs.outcome = true;
  inputs.outcome_value = ItpOutcome{true, true, 0x900};
  const ItpCycle &trained = itp.step(5, inputs);
  EXPECT(trained.train && trained.train_record_valid && !trained.enqueue);
  EXPECT(itp.counter(kItpCounterAllocs) == 1 && itp.counter(3) == 1 && itp.counter(4) == 1 && itp.lfsr() == 0xEED6);
  const uint64_t written = itp_entry(0x900, 2, 1, 0, false);
  EXPECT(itp.recent().find(1, 20) && *itp.recent().find(1, 20) == written);
  EXPECT(itp.provider_count(0) == 1);

  // t4 enqueues, the write goes in the next cycle
  const ItpCycle &queued = itp.step(6, idle);
  EXPECT(queued.enqueue && !queued.drop && itp.buffered() == 1 && !queued.writes[1].valid);

  // The lookup of the write cycle reads the written entry in place of the RAM data
  inputs = itp_lookup_input(request);
  inputs.age_enable = false;
  const ItpCycle &write_cycle = itp.step(7, inputs);
  EXPECT(write_cycle.writes[1].valid && write_cycle.writes[1].row == 20 && write_cycle.writes[1].data == written);
  EXPECT(write_cycle.writes[1].mask == kItpEntryMask && write_cycle.writes[1].source == kItpSourceBuffer);
  EXPECT(itp.tables()[1][20] == written && itp.buffered() == 0);
  itp.step(8, idle);
  inputs = itp_alloc_input(1, 1, 0x900);
  inputs.age_enable = false;
  const ItpCycle &bypassed = itp.step(9, inputs);
  EXPECT(bypassed.port.hit && bypassed.port.target == 0x900);
  EXPECT(bypassed.record_data.provider == 2 && bypassed.record_data.hits == 2 &&
         bypassed.record_data.provider_target == 0x900);

  // Two trainings of one handle: the second finds the record invalid
  inputs = idle;
  inputs.retire = true;
  inputs.retire_tid = 1;
  inputs.retire_handle = 1;
  itp.step(10, inputs);
  itp.step(11, inputs);
  inputs = idle;
  inputs.outcome = true;
  inputs.outcome_value = ItpOutcome{true, false, 0};
  const ItpCycle &right = itp.step(12, inputs);
  EXPECT(right.train && right.train_record_valid);
  const ItpCycle &second = itp.step(13, inputs);
  EXPECT(second.train && !second.train_record_valid && itp.counter(kItpCounterNoRecord) == 1);
  EXPECT(itp.counter(3) == 3 && itp.counter(4) == 1 && itp.provider_count(2) == 1);

  // The provider hit and was right: confidence 1 and u set, enqueued in the cycle of the second training
  EXPECT(second.enqueue);
  const ItpCycle &provider = itp.step(14, idle);
  EXPECT(provider.writes[1].valid && provider.writes[1].data == itp_entry(0x900, 2, 1, 1, true));
}

// An allocation and a training read of one handle in one cycle. The allocation writes
// its record and leaves it valid, and the training finds no record.
void test_itp_meet() {
  ItpModel itp;
  itp_initialize(itp);
  ItpLookup first = itp_request(0, {1, 2, 3, 4, 5}, {1, 2, 3, 4, 5});
  ItpLookup second = itp_request(0, {11, 12, 13, 14, 15}, {6, 7, 8, 9, 10});
  ItpInputs idle;

  itp.step(0, itp_lookup_input(first));
  itp.step(1, itp_lookup_input(second));
  itp.step(2, itp_alloc_input(0, 12, 0x300));
  EXPECT(itp.record_valid(12) && itp.record(12).index == first.index);

  // Handle 12 is allocated again and retired in cycle 3
  ItpInputs inputs = itp_alloc_input(0, 12, 0x500);
  inputs.retire = true;
  inputs.retire_tid = 0;
  inputs.retire_handle = 12;
  const ItpCycle &met = itp.step(3, inputs);
  EXPECT(met.record && met.record_handle == 12 && met.record_valid);
  EXPECT(itp.record_valid(12) && itp.record(12).index == second.index && itp.record(12).used == 0x500);

  // t3: no record, so nothing trains and only IND, MISP and NO_RECORD count
  itp.step(4, idle);
  inputs = itp_outcome_input(true, true, 0x900);
  const ItpCycle &untrained = itp.step(5, inputs);
  EXPECT(untrained.train && !untrained.train_record_valid);
  EXPECT(itp.counter(kItpCounterNoRecord) == 1 && itp.counter(0) == 1 && itp.counter(1) == 1);
  EXPECT(itp.counter(kItpCounterAllocs) == 0 && itp.counter(kItpCounterAllocFail) == 0 && itp.lfsr() == kItpLfsrSeed);
  EXPECT(!itp.step(6, idle).enqueue && itp.buffered() == 0);

  // The next retire of handle 12 trains the record of the second lookup
  inputs = itp_retire_input(0, 12);
  itp.step(10, inputs);
  itp.step(11, idle);
  inputs = itp_outcome_input(true, true, 0x900);
  const ItpCycle &trained = itp.step(12, inputs);
  EXPECT(trained.train && trained.train_record_valid && !itp.record_valid(12));
  EXPECT(itp.counter(kItpCounterNoRecord) == 1 && itp.counter(kItpCounterAllocs) == 1);
  EXPECT(itp.recent().find(1, 12) && !itp.recent().find(0, 11));
  EXPECT(itp.step(13, idle).enqueue);
}

// Twelve trainings of a packet each against an aging sweep on the same table. The
// sweep and the buffer take turns on T5, so the buffer fills and drops every other
// packet from the eighth on. Every packet is an allocation in T5, because T1 to T4
// read u set and no hit.
void test_itp_buffer_drop() {
  ItpModel itp;
  itp_initialize(itp);
  for (unsigned table = 0; table < 4; table++) itp.tables()[table][7] = itp_entry(0x1, 0xFFF, 2, 0, true);
  ItpLookup request = itp_request(2, {7, 7, 7, 7, 8}, {1, 2, 3, 4, 5});
  const unsigned packets = 12;
  auto base = [] {
    ItpInputs inputs;
    inputs.age_enable = true;
    inputs.age_period = 0;
    return inputs;
  };

  // Records for handles 0 to 11
  int64_t now = 0;
  for (; now < packets + 2; now++) {
    ItpInputs inputs = base();
    if (now < packets) {
      inputs.lookup = true;
      inputs.request = request;
    }
    if (now >= 2) {
      inputs.alloc = true;
      inputs.alloc_tid = 2;
      inputs.alloc_handle = unsigned(now - 2);
      inputs.alloc_ind = true;
      inputs.alloc_target = 0x10;
    }
    itp.step(now, inputs);
  }
  EXPECT(itp.record_valid(11) && itp.record(11).u == 0x0F && itp.record(11).hits == 0);

  // Handle k retires at 20+k, trains at 22+k and meets t4 at 23+k. The first training
  // starts the sweep at 23, in the cycle of the first enqueue.
  std::vector<bool> enqueued, dropped;
  std::vector<unsigned> sources;
  for (now = 20; now < 20 + packets + 12; now++) {
    ItpInputs inputs = base();
    int64_t retired = now - 20;
    if (retired < packets) {
      inputs.retire = true;
      inputs.retire_tid = 2;
      inputs.retire_handle = unsigned(retired);
    }
    if (retired >= 2 && retired - 2 < packets) {
      inputs.outcome = true;
      inputs.outcome_value = ItpOutcome{true, true, 0x1000 + uint64_t(retired)};
    }
    const size_t held = itp.buffered();
    const ItpCycle &cycle = itp.step(now, inputs);
    EXPECT(held <= kItpPackets);
    if (now >= 23) {
      enqueued.push_back(cycle.enqueue);
      dropped.push_back(cycle.drop);
      sources.push_back(cycle.writes[4].valid ? cycle.writes[4].source : 9);
    }
    if (now == 22) EXPECT(!cycle.writes[0].valid);
    if (now == 23) EXPECT(itp.aging() && cycle.writes[0].source == kItpSourceAging && cycle.writes[0].row == 0);
  }

  // t4 of packets 0 to 11 falls in cycles 23 to 34; 7, 9 and 11 are dropped
  for (unsigned packet = 0; packet < packets; packet++) {
    bool drop = packet >= 7 && packet % 2 == 1;
    EXPECT(enqueued[packet] == !drop && dropped[packet] == drop);
  }
  EXPECT(itp.counter(kItpCounterDropped) == 3 && itp.counter(kItpCounterAllocs) == packets);

  // T5 alternates from the first meeting: sweep alone at 23, then buffer, sweep, buffer ...
  EXPECT(sources[0] == kItpSourceAging);
  for (unsigned step = 1; step < 18; step++) {
    EXPECT(sources[step] == (step % 2 ? kItpSourceBuffer : kItpSourceAging));
  }
  EXPECT(itp.age_pointer(0) == unsigned(now - 23) && itp.age_pointer(4) < itp.age_pointer(0));

  // Nine packets were enqueued and every one of them wrote once
  unsigned buffer_writes = 0;
  for (unsigned source : sources) buffer_writes += source == kItpSourceBuffer;
  EXPECT(buffer_writes == 9 && itp.buffered() == 0);
}

// An aging write clears u in the recent-write records held at the start of its
// cycle. The record pushed in that cycle and the buffered packet keep theirs, so
// the table ends with u set again.
void test_itp_aging_records() {
  ItpModel itp;
  itp_initialize(itp);
  itp.tables()[1][1] = itp_entry(0x300, 0x22, 1, 1, false);
  ItpLookup request = itp_request(1, {5, 1, 5, 5, 5}, {1, 0x22, 3, 4, 5});
  auto at = [&](int64_t now, ItpInputs inputs) -> const ItpCycle & {
    inputs.age_enable = true;
    inputs.age_period = 0;
    return itp.step(now, inputs);
  };

  at(10, itp_lookup_input(request));
  at(11, itp_lookup_input(request));
  at(12, itp_alloc_input(1, 1, 0x300));
  at(13, itp_alloc_input(1, 2, 0x300));
  EXPECT(itp.record(1).provider == 2 && itp.record(2).provider == 2 && itp.record(2).conf[1] == 1);

  // A (handle 60, no record) starts the sweep, B1 and B2 train the provider
  ItpInputs inputs;
  inputs.retire = true;
  inputs.retire_tid = 1;
  inputs.retire_handle = 60;
  at(100, inputs);
  inputs.retire_handle = 1;
  at(101, inputs);
  inputs.retire_handle = 2;
  inputs.outcome = true;
  inputs.outcome_value = ItpOutcome{true, false, 0};
  const ItpCycle &start = at(102, inputs);
  EXPECT(start.train && !start.train_record_valid && !start.writes[1].valid);
  EXPECT(itp.counter(kItpCounterNoRecord) == 1 && itp.counter(3) == 1);

  inputs = ItpInputs();
  inputs.outcome = true;
  inputs.outcome_value = ItpOutcome{true, false, 0};
  const ItpCycle &first = at(103, inputs);
  EXPECT(itp.aging() && first.writes[1].source == kItpSourceAging && first.writes[1].row == 0);
  EXPECT(itp.recent().records(1).size() == 1 && itp.recent().records(1)[0].entry == itp_entry(0x300, 0x22, 1, 2, true));

  const ItpCycle &second = at(104, inputs);
  EXPECT(second.writes[1].source == kItpSourceAging && second.writes[1].row == 1 && second.enqueue);
  const auto &records = itp.recent().records(1);
  EXPECT(records.size() == 2 && records[0].entry == itp_entry(0x300, 0x22, 1, 3, true));
  EXPECT(records[1].entry == itp_entry(0x300, 0x22, 1, 2, false));
  EXPECT((itp.tables()[1][1] & kItpUMask) == 0);

  // B1's packet wins the first meeting, the sweep the second, then B2's packet
  const ItpCycle &third = at(105, ItpInputs());
  EXPECT(third.writes[1].source == kItpSourceBuffer && third.writes[1].data == itp_entry(0x300, 0x22, 1, 2, true));
  EXPECT(third.writes[0].source == kItpSourceAging && third.writes[0].row == 2 && itp.sweep_first(1));
  const ItpCycle &fourth = at(106, ItpInputs());
  EXPECT(fourth.writes[1].source == kItpSourceAging && fourth.writes[1].row == 2 && !itp.sweep_first(1));
  const ItpCycle &fifth = at(107, ItpInputs());
  EXPECT(fifth.writes[1].source == kItpSourceBuffer && itp.tables()[1][1] == itp_entry(0x300, 0x22, 1, 3, true));
  EXPECT(itp.counter(3) == 3 && itp.provider_count(2) == 2);

  // The lookup of a row that the sweep writes reads an entry of all zeros
  for (int64_t now = 108; itp.age_pointer(1) < 7; now++) at(now, ItpInputs());
  itp.tables()[1][7] = itp_entry(0x300, 0x22, 1, 1, false);
  request.index[1] = 7;
  const ItpCycle &aged = at(200, itp_lookup_input(request));
  EXPECT(aged.writes[1].source == kItpSourceAging && aged.writes[1].row == 7);
  at(201, ItpInputs());
  const ItpCycle &missed = at(202, itp_alloc_input(1, 3, 0x300));
  EXPECT(!missed.port.hit && missed.record_data.hits == 0 && missed.record_data.conf[1] == 0);
  EXPECT(itp.tables()[1][7] == itp_entry(0x300, 0x22, 1, 1, false));
}

// Indirect-target predictor attached to the cycle-ordered model

// Shows the model every predictor event it expects this cycle, as an RTL that agrees would
int itp_agree(Model &model) {
  const ItpCycle expected = model.itp_expected();
  int result = model.itp_lookup(expected.lookup_valid, expected.rows, expected.tags);
  result |= model.itp_predict(expected.port.hit, itp_pc(expected.port.target));
  unsigned tid = 0;
  bool due = model.ind_override_expected(tid);
  result |= model.itp_ind_override(due, tid);
  const AllocExport alloc = model.alloc_expected();
  if (alloc.valid) result |= model.itp_alloc(alloc.tid, alloc.handle, alloc.ind, alloc.ovr, alloc.target);
  if (expected.record) {
    result |= model.itp_record(expected.record_handle, expected.record_valid, itp_record_bits(expected.record_data));
  }
  const RetireExport retired = model.retire_expected();
  if (retired.valid) result |= model.itp_retire(retired.tid, retired.handle);
  const OutcomeExport outcome = model.outcome_expected();
  if (outcome.valid) result |= model.itp_outcome(outcome.ind, outcome.misp, outcome.target);
  if (expected.enqueue || expected.drop) result |= model.itp_packet(expected.enqueue, expected.drop);
  for (unsigned table = 0; table < kItpTables; table++) {
    const ItpTableWrite &write = expected.writes[table];
    if (write.valid) result |= model.itp_write(table + 1, write.row, write.data, write.mask, write.source);
  }
  return result;
}

int finish(Model &model) { return itp_agree(model) | model.end_cycle(); }

std::array<unsigned, kItpTables> itp_same(unsigned value) {
  std::array<unsigned, kItpTables> values{};
  values.fill(value);
  return values;
}

void test_model_itp_sweep() {
  Model model;
  model.echo = false;
  auto bpu_row = [&model](unsigned row) {
    int result = model.btb_write(15, row, 0, kEntryMask, true);
    result |= model.bim_write(row, kBimInitRow, ~uint64_t(0), true);
    for (unsigned table = 1; table <= kTageTables; table++) {
      result |= model.tage_write(table, row, kTageRowInit, kTageRowMask, kSourceInit);
    }
    return result;
  };

  // Row r of every predictor table goes with the BPU's sweep row r
  model.cycle(0);
  EXPECT(bpu_row(0) == 0);
  for (unsigned table = 1; table <= 4; table++) EXPECT(model.itp_write(table, 0, 0, kItpEntryMask, kItpSourceInit) == 0);
  EXPECT(model.end_cycle() != 0 && contains(model.last_mismatch, "itp write T5 sweep expected=row 0 seen=none"));

  model.reset();
  model.cycle(0);
  EXPECT(model.itp_write(1, 0, 0, kItpEntryMask, kItpSourceInit) != 0 &&
         contains(model.last_mismatch, "itp write T1 sweep row expected=with the BPU sweep row seen=no BPU sweep row"));

  model.reset();
  model.cycle(0);
  EXPECT(bpu_row(0) == 0);
  EXPECT(model.itp_write(1, 1, 0, kItpEntryMask, kItpSourceInit) != 0 &&
         contains(model.last_mismatch, "itp write T1 sweep row expected=0 seen=1"));
  EXPECT(model.itp_write(2, 0, 1, kItpEntryMask, kItpSourceInit) != 0 &&
         contains(model.last_mismatch, "itp write T2 sweep data"));

  // The whole sweep, then no more sweep rows and no training writes
  model.reset();
  int64_t now = 0;
  sweep(model, now);
  model.cycle(now);
  EXPECT(model.itp_write(3, 0, 0, kItpEntryMask, kItpSourceInit) != 0 &&
         contains(model.last_mismatch, "itp write T3 sweep expected=no write after last row"));
  EXPECT(model.itp_write(4, 0, 0, kItpUMask, kItpSourceAging) != 0 &&
         contains(model.last_mismatch, "itp write T4 expected=none"));
  EXPECT(model.itp_packet(true, false) != 0 && contains(model.last_mismatch, "itp packet expected=none seen=enqueue"));
  EXPECT(model.itp_predict(false, 0) == 0 && model.itp_lfsr() == kItpLfsrSeed);
  EXPECT(model.end_cycle() != 0 && contains(model.last_mismatch, "itp lookup expected=a call seen=none"));

  // Detached, the predictor's own events are refused and the port must show no hit
  Model alone;
  alone.echo = false;
  alone.itp_enable(false);
  alone.reset();
  EXPECT(!alone.itp_attached());
  alone.cycle(0);
  EXPECT(alone.itp_lookup(false, itp_same(0), itp_same(0)) != 0 && contains(alone.last_mismatch, "no predictor attached"));
  EXPECT(alone.itp_write(1, 0, 0, kItpEntryMask, kItpSourceInit) != 0);
  EXPECT(alone.itp_predict(false, 0) == 0 && alone.end_cycle() == 0);
  alone.cycle(1);
  EXPECT(alone.itp_predict(true, 0x1000) != 0 && contains(alone.last_mismatch, "itp predict expected=no hit"));
}

// A retire and an outcome that the testbench drives into the predictor in cycles
// without exports. The handle holds no record, so the training counts NO_RECORD.
void test_model_itp_ports() {
  Model model;
  model.echo = false;
  int64_t now = 0;
  sweep(model, now);
  auto idle = [&model] {
    return model.itp_lookup(false, itp_same(0), itp_same(0)) | model.itp_predict(false, 0) |
           model.itp_ind_override(false, 0);
  };

  model.cycle(now++);
  EXPECT(model.itp_port_retire(2, 5) == 0 && idle() == 0 && model.end_cycle() == 0);
  model.cycle(now++);
  EXPECT(idle() == 0 && model.end_cycle() == 0);
  model.cycle(now++);
  EXPECT(model.itp_port_outcome(true, true, 0x4000) == 0 && idle() == 0);
  EXPECT(model.itp_expected().train && !model.itp_expected().train_record_valid && model.end_cycle() == 0);
  EXPECT(model.itp().counter(kItpCounterNoRecord) == 1 && model.itp().counter(6) == 1 &&
         model.itp().counter(7) == 1);

  // Too late once the cycle has begun
  model.cycle(now++);
  EXPECT(idle() == 0 && model.itp_port_retire(0, 1) != 0 &&
         contains(model.last_mismatch, "itp port retire expected=before the cycle's first event"));
}

// 0x1000 of thread 0 ends at a far indirect call at offset 4. T3 of the predictor
// gives 0x6000, so s3 overrides the next window with it. The block retires with its
// target right and trains T3. Then, with T3 cleared, the far slot runs to the next
// window, mispredicts and allocates.
void test_model_indirect_override() {
  Model model;
  model.echo = false;
  int64_t now = 0;
  sweep(model, now);
  const int64_t start = now;

  Slot far = make_slot(4, kIndirectCall, 0);
  far.delta = kDeltaFar;
  model.tables().btb[0][0x80] = put_slot(make_entry(0, 0), 0, far);
  auto &itp_tables = model.itp().tables();
  itp_tables[2][0x80] = itp_entry(0x3000, 0x80, 0, 1, false);
  const ReturnStack &stack = model.stack(0);
  int result = 0;

  start_cycle(model, start);
  result |= model.flush(restart_at(0, 0x1000));
  result |= finish(model);
  start_cycle(model, start + 1);
  result |= finish(model);
  start_cycle(model, start + 2);
  result |= model.grant(0, 0x1000);
  result |= finish(model);
  EXPECT(result == 0 && model.next_pc(0) == 0x1020 && stack.ptr == 1 && stack.top() == 0x100C);

  // s1: row 0x80 with tag 0x80 in every table
  start_cycle(model, start + 3);
  std::array<unsigned, kItpTables> rows = itp_same(0x80);
  rows[2] = 0x81;
  Model wrong_row = model;
  EXPECT(wrong_row.itp_lookup(true, rows, itp_same(0x80)) != 0 &&
         contains(wrong_row.last_mismatch, "itp lookup T3 row expected=128 seen=129"));
  Model wrong_tag = model;
  EXPECT(wrong_tag.itp_lookup(true, itp_same(0x80), itp_same(0x81)) != 0 &&
         contains(wrong_tag.last_mismatch, "itp lookup T1 tag expected=0x80 seen=0x81"));
  Model no_lookup = model;
  EXPECT(no_lookup.itp_predict(false, 0) == 0 && no_lookup.itp_ind_override(false, 0) == 0);
  EXPECT(no_lookup.end_cycle() != 0 && contains(no_lookup.last_mismatch, "itp lookup expected=valid seen=none"));
  result |= model.grant(0, 0x1020);
  result |= finish(model);
  start_cycle(model, start + 4);
  result |= model.grant(0, 0x1040);
  result |= finish(model);
  EXPECT(result == 0);

  // s3: one override with the predictor's target, the blocks of 0x1020 and 0x1040 are killed
  start_cycle(model, start + 5);
  Model no_hit = model;
  EXPECT(no_hit.itp_predict(false, 0) != 0 && contains(no_hit.last_mismatch, "itp predict expected=hit 0x6000 seen=no hit"));
  Model missing = model;
  EXPECT(missing.itp_ind_override(false, 0) != 0 &&
         contains(missing.last_mismatch, "indirect override expected=override t0 seen=none"));
  Model wrong_ovr = model;
  EXPECT(wrong_ovr.itp_alloc(0, 0, true, false, 0x6000) != 0 &&
         contains(wrong_ovr.last_mismatch, "itp alloc t0 ovr expected=1 seen=0"));
  Model wrong_target = model;
  EXPECT(wrong_target.itp_alloc(0, 0, true, true, 0x1020) != 0 &&
         contains(wrong_target.last_mismatch, "itp alloc t0 target expected=0x6000 seen=0x1020"));
  result |= model.override_event(0);
  EXPECT(model.next_pc(0) == 0x6000 && stack.ptr == 1 && stack.top() == 0x100C);
  result |= model.alloc(0, 0);
  Model no_record = model;
  EXPECT(no_record.itp_predict(true, 0x6000) == 0 && no_record.end_cycle() != 0 &&
         contains(no_record.last_mismatch, "itp record expected=handle 0 seen=none"));
  ItpRecord stale = model.itp_expected().record_data;
  stale.conf[2] = 2;
  Model wrong_record = model;
  EXPECT(wrong_record.itp_record(0, true, itp_record_bits(stale)) != 0 &&
         contains(wrong_record.last_mismatch, "itp record CONF T3 expected=0x1 seen=0x2"));
  result |= model.grant(0, 0x6000);
  result |= finish(model);
  EXPECT(result == 0 && model.counter(kCounterOverrides) == 1);
  EXPECT(model.itp().counter(kItpCounterOverrides) == 1 && model.itp().counter(2) == 1);
  const ItpRecord &record = model.itp().record(0);
  EXPECT(model.itp().record_valid(0) && record.enabled && record.hits == 4 && record.provider == 3 &&
         record.alternate == 0 && record.provider_target == 0x3000 && record.used == 0x3000 && record.ind &&
         record.conf[2] == 1);

  start_cycle(model, start + 6);
  result |= model.fetch(taken_fetch(0, 0x1000, 4, kIndirectCall, 0x6000));
  result |= finish(model);
  start_cycle(model, start + 7);
  result |= finish(model);
  start_cycle(model, start + 8);
  result |= model.alloc(0, 1);
  result |= finish(model);
  start_cycle(model, start + 9);
  result |= model.retire(0, 0, 3);
  result |= finish(model);
  EXPECT(result == 0);

  // Retire export in u1, outcome in u3
  start_cycle(model, start + 10);
  Model wrong_retire = model;
  EXPECT(wrong_retire.itp_retire(0, 1) != 0 && contains(wrong_retire.last_mismatch, "itp retire t0 handle expected=0 seen=1"));
  Model early_outcome = model;
  EXPECT(early_outcome.itp_outcome(true, false, 0) != 0 && contains(early_outcome.last_mismatch, "expected=no outcome export"));
  result |= finish(model);
  start_cycle(model, start + 11);
  result |= finish(model);
  start_cycle(model, start + 12);
  Model wrong_outcome = model;
  EXPECT(wrong_outcome.itp_outcome(true, true, 0x6000) != 0 &&
         contains(wrong_outcome.last_mismatch, "itp outcome expected=ind 1 misp 0 target 0x0"));
  result |= finish(model);
  EXPECT(model.itp().counter(0) == 1 && model.itp().counter(1) == 0 && model.itp().provider_count(3) == 1);
  start_cycle(model, start + 13);
  Model no_packet = model;
  EXPECT(no_packet.end_cycle() != 0 && contains(no_packet.last_mismatch, "itp packet expected=enqueue seen=none"));
  result |= finish(model);

  // The right target raises T3's confidence and sets u
  const uint64_t trained = itp_entry(0x3000, 0x80, 0, 2, true);
  start_cycle(model, start + 14);
  Model wrong_data = model;
  EXPECT(wrong_data.itp_write(3, 0x80, trained ^ 1, kItpEntryMask, kItpSourceBuffer) != 0 &&
         contains(wrong_data.last_mismatch, "itp write T3 data"));
  Model no_write = model;
  EXPECT(no_write.end_cycle() != 0 && contains(no_write.last_mismatch, "itp write T3 expected=row 128 source 0"));
  result |= finish(model);
  EXPECT(result == 0 && itp_tables[2][0x80] == trained);

  // Second pass without a hit: the far slot gives the next window and mispredicts
  itp_tables[2][0x80] = 0;
  const int64_t again = start + 20;
  start_cycle(model, again);
  result |= model.flush(restart_at(0, 0x1000));
  result |= finish(model);
  start_cycle(model, again + 1);
  result |= finish(model);
  start_cycle(model, again + 2);
  result |= model.grant(0, 0x1000);
  result |= finish(model);
  start_cycle(model, again + 3);
  result |= finish(model);
  start_cycle(model, again + 4);
  result |= finish(model);
  start_cycle(model, again + 5);
  const AllocExport export_miss = model.alloc_expected();
  EXPECT(export_miss.valid && export_miss.ind && !export_miss.ovr && export_miss.target == 0x1020);
  result |= model.alloc(0, 0);
  result |= finish(model);
  start_cycle(model, again + 6);
  result |= model.fetch(taken_fetch(0, 0x1000, 4, kIndirectCall, 0x1020));
  result |= finish(model);
  start_cycle(model, again + 7);
  FlushEvent flush;
  flush.record = FlushRecord{true, kMispredict, 4, kIndirectCall, false, true, 0x9000000};
  result |= model.flush(flush);
  result |= finish(model);
  start_cycle(model, again + 8);
  result |= model.retire(0, 0, 3);
  result |= finish(model);
  for (int64_t step = 9; step <= 13; step++) {
    start_cycle(model, again + step);
    if (step == 11) {
      const OutcomeExport outcome = model.outcome_expected();
      EXPECT(outcome.valid && outcome.ind && outcome.misp && outcome.target == 0x9000000);
    }
    if (step == 13) {
      const ItpTableWrite &write = model.itp_expected().writes[1];
      EXPECT(write.valid && write.row == 0x80 && write.data == itp_entry(0x4800000, 0x80, 0, 0, false));
    }
    result |= finish(model);
  }
  EXPECT(result == 0);
  EXPECT(model.itp().counter(0) == 2 && model.itp().counter(1) == 1 && model.itp().counter(kItpCounterAllocs) == 1);
  EXPECT(model.itp_lfsr() == 0xEED6 && model.itp().counter(2) == 1);
  EXPECT(get_slot(model.tables().btb[0][0x80], 0).delta == kDeltaFar);
}

// 0x1000 of thread 0 has a conditional at 2 that the bimodal base predicts taken and
// T3 not taken, and an indirect call at 6 to 0x5000. The TAGE override moves the end
// onto the indirect call, where the predictor hits. With the predictor's target equal
// to the BTB's the override is TAGE's alone, with 0x6000 it is both at once, and a
// flush repair of the thread in s3 wins over an indirect override.
void test_model_tage_and_indirect() {
  Model model;
  model.echo = false;
  int64_t now = 0;
  sweep(model, now);
  int64_t cycle = now;

  Tables &tables = model.tables();
  u128 entry = put_slot(make_entry(0, 0), 0, make_slot(2, kCond, 0x1100));
  tables.btb[0][0x80] = put_slot(entry, 1, make_slot(6, kIndirectCall, 0x5000));
  tables.bim[0x20] = (kBimInitRow & ~uint64_t(15)) | 3;
  put_tage(tables, 2, 0x080, tagged(0x080, 0, 1, 1));
  auto &itp_tables = model.itp().tables();
  itp_tables[0][0x80] = itp_entry(0x2800, 0x80, 0, 1, false);
  const ReturnStack &stack = model.stack(0);
  int result = 0;

  // Restart, grant 0x1000 and two more blocks, and reach s3 of 0x1000
  auto run_to_s3 = [&]() {
    start_cycle(model, cycle++);
    result |= model.flush(restart_at(0, 0x1000));
    result |= finish(model);
    start_cycle(model, cycle++);
    result |= finish(model);
    const uint64_t pcs[] = {0x1000, 0x1100, 0x1120};
    for (uint64_t pc : pcs) {
      start_cycle(model, cycle++);
      result |= model.grant(0, pc);
      result |= finish(model);
    }
    start_cycle(model, cycle++);
  };

  run_to_s3();
  unsigned tid = 9;
  EXPECT(!model.ind_override_expected(tid));
  AllocExport alloc = model.alloc_expected();
  EXPECT(alloc.valid && alloc.ind && !alloc.ovr && alloc.target == 0x5000);
  result |= model.override_event(0);
  result |= model.alloc(0, 0);
  result |= finish(model);
  EXPECT(result == 0 && model.next_pc(0) == 0x5000 && stack.ptr == 1 && stack.top() == 0x1010);
  EXPECT(model.history(0).head == 1 && !model.history(0).bits[0] && model.history(0).path == 2);
  EXPECT(model.counter(kCounterOverrides) == 1 && model.itp().counter(kItpCounterOverrides) == 0);
  EXPECT(model.itp().counter(2) == 1);

  // The predictor says 0x6000: one override of both kinds
  itp_tables[0][0x80] = itp_entry(0x3000, 0x80, 0, 1, false);
  run_to_s3();
  EXPECT(model.ind_override_expected(tid) && tid == 0);
  alloc = model.alloc_expected();
  EXPECT(alloc.valid && alloc.ind && alloc.ovr && alloc.target == 0x6000 && alloc.handle == 0);
  Model second = model;
  result |= model.override_event(0);
  EXPECT(second.override_event(0) == 0 && second.override_event(0) != 0 &&
         contains(second.last_mismatch, "one override per cycle"));
  result |= model.alloc(0, 0);
  result |= finish(model);
  EXPECT(result == 0 && model.next_pc(0) == 0x6000 && stack.ptr == 1 && stack.top() == 0x1010);
  EXPECT(model.counter(kCounterOverrides) == 2 && model.itp().counter(kItpCounterOverrides) == 1);
  EXPECT(model.itp().counter(2) == 2);

  // 0x6000 ends at an indirect jump at offset 0 that the predictor sends to 0x7800
  tables.btb[0][0x300] = put_slot(make_entry(0, 0), 0, make_slot(0, kIndirect, 0x7000));
  const History &history = model.history(0);
  ItpLookup lookup = itp_hash(0x6000, 0, history.folds, history.path, true);
  itp_tables[3][lookup.index[3]] = itp_entry(0x3C00, lookup.tag[3], 0, 2, false);
  FetchEvent final_block = taken_fetch(0, 0x1000, 6, kIndirectCall, 0x6000);
  final_block.slot_valid = 3;
  final_block.slot_offset = 2 | (6 << 4);
  final_block.slot_type = kCond | (kIndirectCall << 3);
  final_block.slot_taken = 2;
  start_cycle(model, cycle++);
  result |= model.fetch(final_block);
  result |= model.grant(0, 0x6000);
  result |= finish(model);
  start_cycle(model, cycle++);
  result |= finish(model);
  start_cycle(model, cycle++);
  FlushEvent flush;
  flush.record = FlushRecord{true, kMispredict, 6, kIndirectCall, false, true, 0x8000};
  Model no_flush = model;
  result |= model.flush(flush);
  result |= finish(model);
  EXPECT(result == 0);

  // Without the flush the indirect override would act
  EXPECT(finish(no_flush) == 0);
  start_cycle(no_flush, cycle);
  EXPECT(no_flush.ind_override_expected(tid) && no_flush.alloc_expected().target == 0x7800);

  // With it the block is killed: no override, no allocation, the flush's PC
  start_cycle(model, cycle++);
  EXPECT(!model.ind_override_expected(tid) && !model.alloc_expected().valid && !model.itp_expected().record);
  Model late = model;
  EXPECT(late.itp_ind_override(true, 0) != 0 && contains(late.last_mismatch, "indirect override expected=none"));
  Model stray = model;
  EXPECT(stray.itp_alloc(0, 1, true, true, 0x7800) != 0 && contains(stray.last_mismatch, "expected=no allocation"));
  result |= finish(model);
  EXPECT(result == 0 && model.next_pc(0) == 0x8000 && model.counter(kCounterOverrides) == 2);
  EXPECT(model.itp().counter(kItpCounterOverrides) == 1);
}

// An indirect call 9 MB away from its site, in a loop with its return and a jump
// back. Only the path history changes the predictor's index, and it settles from
// the third pass on: allocations go to T2 (lfsr[0] set), T1 and T2, and the third
// one provides from the fourth pass on. The BTB alone keeps a far slot and
// mispredicts every pass. Every return misses, because its target is out of reach.
void test_baseline_indirect(const std::string &directory) {
  std::string name = directory + "/tiny_indirect";
  {
    std::ofstream trace(name + ".btr");
    trace << "# hand-written far indirect call\nstart 10000\n";
    for (int pass = 0; pass < 6; pass++) trace << "10000 5 0 1 900000 1\n900000 3 0 1 10004 1\n10004 1 0 1 10000 1\n";
    trace << "end 10000 1\n";
    std::ofstream image(name + ".img");
    image << "// hand-written loop\n// base 10000\n// halfwords 16\n";
    for (int word = 0; word < 8; word++) image << "0013\n0000\n";
  }

  Trace trace;
  Image image;
  std::string error;
  bool read = read_trace(name + ".btr", trace, error) && read_image(name + ".img", image, error);
  EXPECT(read);
  if (!read) return;
  BaselineResult with, without;
  EXPECT(run_baseline(trace, image, with, error) && run_baseline(trace, image, without, error, false));
  EXPECT(with.instructions == 19 && with.indirect == 6 && with.indirect_mispredicted == 3 && with.indirect_used == 3);
  EXPECT(without.indirect == 6 && without.indirect_mispredicted == 6 && without.indirect_used == 0);
  EXPECT(with.returns == 6 && with.returns_mispredicted == 6 && with.stats.mispredicted == 0);
  EXPECT(with.indirect_mpki() > 157.89 && with.indirect_mpki() < 157.90);
}

}  // namespace

int main(int argc, char **argv) {
  std::string directory = argc > 1 ? argv[1] : ".";
  const std::vector<std::pair<const char *, std::function<void()>>> tests = {
      {"hashes", test_hashes},
      {"targets", test_targets},
      {"lfsr_and_counters", test_lfsr_and_counters},
      {"layout", test_layout},
      {"predict", test_predict},
      {"history", test_history},
      {"return_stack", test_return_stack},
      {"return_predict", test_return_predict},
      {"return_repair", test_return_repair},
      {"train_allocate", test_train_allocate},
      {"train_window_way", test_train_window_way},
      {"train_recent_rows", test_train_recent_rows},
      {"train_cut_and_stats", test_train_cut_and_stats},
      {"folds", test_folds},
      {"tage_hashes", test_tage_hashes},
      {"tage_choice", test_tage_choice},
      {"tage_allocate", test_tage_allocate},
      {"tage_provider_update", test_tage_provider_update},
      {"tage_new_provider", test_tage_new_provider},
      {"aging_rules", test_aging_rules},
      {"model_flow", test_model_flow},
      {"model_returns", test_model_returns},
      {"model_credit", test_model_credit},
      {"model_free_timing", test_model_free_timing},
      {"model_sweep_errors", test_model_sweep_errors},
      {"model_override", test_model_override},
      {"model_override_repair", test_model_override_repair},
      {"model_aging", test_model_aging},
      {"model_port_priority", test_model_port_priority},
      {"model_write_wait", test_model_write_wait},
      {"far_slots", test_far_slots},
      {"itp_outcome", test_itp_outcome},
      {"itp_hashes", test_itp_hashes},
      {"itp_choice", test_itp_choice},
      {"itp_provider_update", test_itp_provider_update},
      {"itp_allocate", test_itp_allocate},
      {"itp_recent", test_itp_recent},
      {"itp_init_gate", test_itp_init_gate},
      {"itp_pipeline", test_itp_pipeline},
      {"itp_meet", test_itp_meet},
      {"itp_buffer_drop", test_itp_buffer_drop},
      {"itp_aging_records", test_itp_aging_records},
      {"model_itp_sweep", test_model_itp_sweep},
      {"model_itp_ports", test_model_itp_ports},
      {"model_indirect_override", test_model_indirect_override},
      {"model_tage_and_indirect", test_model_tage_and_indirect},
      {"dpi", test_dpi},
      {"baseline", [&directory] { test_baseline(directory); }},
      {"baseline_thrash", [&directory] { test_baseline_thrash(directory); }},
      {"image_segments", [&directory] { test_image_segments(directory); }},
      {"baseline_indirect", [&directory] { test_baseline_indirect(directory); }},
  };

  int passed = 0;
  int failed = 0;
  for (const auto &test : tests) {
    int before = checks_failed;
    test.second();
    bool good = checks_failed == before;
    std::printf("%-20s %s\n", test.first, good ? "pass" : "FAIL");
    (good ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
