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
    result |= model.end_cycle();
    EXPECT(result == 0);
  }
  EXPECT(model.sweep_done());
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
    result |= hcm_end_cycle();
  }
  EXPECT(result == 0);

  EXPECT(hcm_cycle(now++) == 0);
  EXPECT(hcm_flush(2, kRestart, 0, 0, 0, 0, 0, 0x2000) == 0);
  EXPECT(hcm_retire(2, 5, 1) == 0 && hcm_status_errors() == int(kErrHandle));
  EXPECT(hcm_end_cycle() == 0);
  EXPECT(hcm_cycle(now++) == 0 && hcm_end_cycle() == 0);
  EXPECT(hcm_cycle(now++) == 0 && hcm_grant(2, 0x2000) == 0 && hcm_end_cycle() == 0);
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
  EXPECT(hcm_itp_lookup(1, itp_rows, itp_tags) == 0 && hcm_itp_predict(0, 0) == 0);
  EXPECT(hcm_usealt(2) == kUseAltReset && hcm_end_cycle() == 0);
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
      {"dpi", test_dpi},
      {"baseline", [&directory] { test_baseline(directory); }},
      {"baseline_thrash", [&directory] { test_baseline_thrash(directory); }},
      {"image_segments", [&directory] { test_image_segments(directory); }},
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
