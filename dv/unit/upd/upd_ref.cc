// hc_upd unit reference and random stimulus, on top of the shared training rules
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "hc_rules.h"
#include "svdpi.h"

namespace {

using hc::u128;

constexpr unsigned kSnapWidth = 476;
constexpr unsigned kReadWaitLimit = 6;
constexpr unsigned kPortWaitLimit = 12;
constexpr unsigned kSweepLimit = 12288;
constexpr unsigned kNoRecord = 4;

// Vector access
uint64_t get_bits(const svBitVecVal *vector, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    if ((vector[position / 32] >> (position % 32)) & 1) value |= uint64_t(1) << bit;
  }
  return value;
}

u128 get_wide(const svBitVecVal *vector, unsigned lsb, unsigned width) {
  u128 value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    if ((vector[position / 32] >> (position % 32)) & 1) value |= u128(1) << bit;
  }
  return value;
}

void put_bits(svBitVecVal *vector, unsigned lsb, unsigned width, u128 value) {
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    uint32_t mask = uint32_t(1) << (position % 32);
    if ((value >> bit) & 1) {
      vector[position / 32] |= mask;
    } else {
      vector[position / 32] &= ~mask;
    }
  }
}

std::string hex(u128 value) {
  char text[48];
  uint64_t high = uint64_t(value >> 64);
  if (high) {
    std::snprintf(text, sizeof text, "%llx%016llx", (unsigned long long)high,
                  (unsigned long long)uint64_t(value));
  } else {
    std::snprintf(text, sizeof text, "%llx", (unsigned long long)uint64_t(value));
  }
  return text;
}

// Snapshot layout (HC_SN_* of the include file)
namespace sn {
constexpr unsigned kHit = 0, kWay = 1, kValids = 3, kEntry = 7, kBim = 84, kPhys = 88, kSvalid = 90,
                   kStart = 92, kTageEn = 139, kThit = 140, kProv = 147, kAlt = 150, kPdir = 153,
                   kAdir = 155, kNewp = 157, kFdir = 159, kTidx = 161, kTtag = 238, kTent = 322;
}

// Flush record layout (HC_RC_*)
namespace rc {
constexpr unsigned kKind = 0, kOffset = 2, kType = 6, kRvc = 9, kTaken = 10, kPc = 11, kWidth = 58;
}

// One u2 input bundle
struct Retire {
  bool valid = false;
  unsigned tid = 0;
  unsigned count = 0;
  std::array<svBitVecVal, 15> snap{};
  unsigned resolved = 0;
  unsigned taken = 0;
  bool cut_valid = false;
  unsigned cut_offset = 0;
  bool cut_incl = false;
  bool rec_valid = false;
  uint64_t rec = 0;
};

hc::Block decode_block(const Retire &retire) {
  const svBitVecVal *snap = retire.snap.data();
  hc::Block block;
  block.tid = retire.tid;
  block.start_pc = get_bits(snap, sn::kStart, 47) << 1;
  hc::Snapshot &s = block.snapshot;
  s.hit = get_bits(snap, sn::kHit, 1);
  s.way = unsigned(get_bits(snap, sn::kWay, 2));
  s.valids = unsigned(get_bits(snap, sn::kValids, 4));
  s.entry = get_wide(snap, sn::kEntry, hc::kEntryWidth);
  s.bim_entry = unsigned(get_bits(snap, sn::kBim, 4));
  unsigned svalid = unsigned(get_bits(snap, sn::kSvalid, 2));
  block.slots = (svalid & 1) ? ((svalid & 2) ? 2 : 1) : 0;
  for (unsigned i = 0; i < block.slots; i++) {
    unsigned phys = unsigned(get_bits(snap, sn::kPhys + i, 1));
    hc::Slot slot = hc::get_slot(s.entry, phys);
    block.slot[i].offset = slot.offset;
    block.slot[i].type = slot.type;
    block.slot[i].rvc = slot.rvc;
    block.slot[i].phys = phys;
    block.slot[i].taken = get_bits(snap, sn::kFdir + i, 1);
  }
  hc::TageSnapshot &t = s.tage;
  t.enabled = get_bits(snap, sn::kTageEn, 1);
  t.hits = unsigned(get_bits(snap, sn::kThit, 7));
  t.provider = unsigned(get_bits(snap, sn::kProv, 3));
  t.alternate = unsigned(get_bits(snap, sn::kAlt, 3));
  for (unsigned i = 0; i < 2; i++) {
    t.provider_taken[i] = get_bits(snap, sn::kPdir + i, 1);
    t.alternate_taken[i] = get_bits(snap, sn::kAdir + i, 1);
    t.provider_new[i] = get_bits(snap, sn::kNewp + i, 1);
    t.final_taken[i] = get_bits(snap, sn::kFdir + i, 1);
  }
  for (unsigned table = 0; table < hc::kTageTables; table++) {
    t.index[table] = unsigned(get_bits(snap, sn::kTidx + 11 * table, 11));
    t.tag[table] = unsigned(get_bits(snap, sn::kTtag + 12 * table, 12));
    t.entry[table] = uint32_t(get_bits(snap, sn::kTent + 22 * table, 22));
  }
  return block;
}

void encode_block(const hc::Block &block, svBitVecVal *snap) {
  for (unsigned word = 0; word < 15; word++) snap[word] = 0;
  const hc::Snapshot &s = block.snapshot;
  put_bits(snap, sn::kHit, 1, s.hit);
  put_bits(snap, sn::kWay, 2, s.way);
  put_bits(snap, sn::kValids, 4, s.valids);
  put_bits(snap, sn::kEntry, hc::kEntryWidth, s.entry);
  put_bits(snap, sn::kBim, 4, s.bim_entry);
  for (unsigned i = 0; i < block.slots; i++) {
    put_bits(snap, sn::kPhys + i, 1, block.slot[i].phys);
    put_bits(snap, sn::kSvalid + i, 1, 1);
  }
  put_bits(snap, sn::kStart, 47, block.start_pc >> 1);
  const hc::TageSnapshot &t = s.tage;
  put_bits(snap, sn::kTageEn, 1, t.enabled);
  put_bits(snap, sn::kThit, 7, t.hits);
  put_bits(snap, sn::kProv, 3, t.provider);
  put_bits(snap, sn::kAlt, 3, t.alternate);
  for (unsigned i = 0; i < 2; i++) {
    put_bits(snap, sn::kPdir + i, 1, t.provider_taken[i]);
    put_bits(snap, sn::kAdir + i, 1, t.alternate_taken[i]);
    put_bits(snap, sn::kNewp + i, 1, t.provider_new[i]);
    put_bits(snap, sn::kFdir + i, 1, t.final_taken[i]);
  }
  for (unsigned table = 0; table < hc::kTageTables; table++) {
    put_bits(snap, sn::kTidx + 11 * table, 11, t.index[table]);
    put_bits(snap, sn::kTtag + 12 * table, 12, t.tag[table]);
    put_bits(snap, sn::kTent + 22 * table, 22, t.entry[table]);
  }
}

hc::Outcome decode_outcome(const Retire &retire) {
  hc::Outcome outcome;
  outcome.resolved = {(retire.resolved & 1) != 0, (retire.resolved & 2) != 0};
  outcome.taken = {(retire.taken & 1) != 0, (retire.taken & 2) != 0};
  outcome.cut.valid = retire.cut_valid;
  outcome.cut.offset = retire.cut_offset;
  outcome.cut.inclusive = retire.cut_incl;
  hc::FlushRecord &record = outcome.record;
  record.valid = retire.rec_valid;
  record.kind = unsigned(retire.rec >> rc::kKind) & 3;
  record.offset = unsigned(retire.rec >> rc::kOffset) & 15;
  record.type = unsigned(retire.rec >> rc::kType) & 7;
  record.rvc = (retire.rec >> rc::kRvc) & 1;
  record.taken = (retire.rec >> rc::kTaken) & 1;
  record.pc = (retire.rec >> rc::kPc) << 1;
  return outcome;
}

// Port inputs other than the u2 bundle
struct Reads {
  bool btb_en = false;
  unsigned btb_row = 0;
  bool bim_en = false;
  unsigned bim_row = 0;
  bool tage_en = false;
  std::array<unsigned, hc::kTageTables> tage_row{};
};

// Write ports and status outputs as seen or as expected
struct Ports {
  unsigned btb_en = 0;
  unsigned btb_row = 0;
  u128 btb_data = 0;
  u128 btb_mask = 0;
  u128 btb_care = 0;
  bool bim_en = false;
  unsigned bim_row = 0;
  uint64_t bim_data = 0;
  uint64_t bim_mask = 0;
  unsigned tage_en = 0;
  unsigned tage_age = 0;
  std::array<unsigned, hc::kTageTables> tage_row{};
  std::array<uint64_t, hc::kTageTables> tage_data{};
  std::array<uint64_t, hc::kTageTables> tage_mask{};
  bool sweep_busy = false;
  bool age_busy = false;
  unsigned usealt = 0;
  bool grant_stall = false;
  bool wait_blocked = false;
  bool stat_valid = false;
  unsigned stat_tid = 0;
  unsigned stat_instr = 0;
  unsigned stat_cond = 0;
  bool stat_misp = false;
  bool enqueue = false;
  bool drop = false;
};

// Event counts that the tests require
enum Event : unsigned {
  kEnqueue,
  kDrop,
  kBtbWrite,
  kBimWrite,
  kTageWrite,
  kTageAlloc,
  kUseAltChange,
  kLfsrStep,
  kRecordBase,
  kBlocked,
  kStall,
  kAgingStart,
  kAgingEnd,
  kAgingWrite,
  kAgingReadWait,
  kAgingPortWait,
  kBufferPortWait,
  kRecordAged,
  kAgingMeet,
  kTriggerWhileRunning,
  kRecordSameCycle,
  kLoopKept,
  kLoopEndedBySlot,
  kLoopEndedByInsert,
  kFarInsert,
  kFarAllocate,
  kFarRetarget,
  kFarKept,
  kFarToNear,
  kEvents
};

const char *const kEventName[kEvents] = {
    "enqueue",         "drop",          "BTB write",         "bimodal write",   "tagged write",
    "tagged allocation", "use-alternate change", "LFSR step", "tagged base from a record",
    "blocked cycle",   "grant_stall",   "aging start",       "aging end",       "aging write",
    "aging read wait", "aging port wait", "buffer port wait", "record aged",     "aging meets allocation",
    "aging trigger while running", "record pushed as its row ages", "window loop kept",
    "loop ended by the other slot", "loop ended by the insert", "far slot inserted",
    "far slot allocated", "far slot retargeted", "far slot kept", "far slot made near"};

// A second reading of the window-loop rule, kept apart from the shared rules so that the slot an
// insert replaces is checked twice. The flags drop the rule or one exclusion, which tells whether
// it decided the insert.
bool loop_shape(uint64_t start_pc, const hc::Slot &slot, unsigned &target) {
  target = slot.target_bits & 15;
  return slot.valid && slot.type == hc::kCond && slot.delta == 0 &&
         (slot.target_bits >> 4) == ((start_pc >> 5) & 0xFFFF) && target <= slot.offset;
}

unsigned replaced_slot(uint64_t start_pc, const std::array<hc::Slot, 2> &slots,
                       const hc::FlushRecord &record, bool rule, bool slot_exclusion,
                       bool insert_exclusion) {
  std::array<bool, 2> loop{};
  for (unsigned i = 0; i < 2; i++) {
    const hc::Slot &slot = slots[i];
    const hc::Slot &other = slots[1 - i];
    unsigned target = 0;
    loop[i] = loop_shape(start_pc, slot, target);
    auto inside = [&](unsigned offset) { return offset >= target && offset < slot.offset; };
    if (slot_exclusion && other.type != hc::kCond && inside(other.offset)) loop[i] = false;
    if (insert_exclusion && record.type != hc::kCond && inside(record.offset)) loop[i] = false;
  }
  if (rule && loop[0] != loop[1]) return loop[0] ? 1 : 0;
  return slots[0].offset > slots[1].offset ? 0 : 1;
}

// BTB update with far slots
// The shared rules do not know region delta 10 yet, so the BTB write is worked out here again
// from the specification, section BTB update, for every block. A taken indirect jump or call
// whose target is out of reach is stored as delta 10 with zero target bits, and every slot
// target is compared as its delta and target bits. Where neither a far target nor a far slot
// takes part, the shared rules must give the same write.
constexpr unsigned kDeltaFar = 2;

struct BtbUpdate {
  hc::BtbWrite write;
  bool allocated = false;
  bool far_record = false;
  bool far_slot = false;  // the record met a far slot at its offset
};

BtbUpdate btb_update(const hc::Block &block, const hc::FlushRecord &record,
                     const hc::RecentRows &recent, uint16_t lfsr) {
  BtbUpdate result;
  hc::BtbWrite &write = result.write;
  const hc::Snapshot &snap = block.snapshot;
  unsigned set = hc::btb_set(block.start_pc, block.tid);
  unsigned tag = hc::btb_tag(block.start_pc);

  // View of each way and the window way
  std::array<u128, hc::kBtbWays> view{};
  int window_way = -1;
  for (unsigned way = 0; way < hc::kBtbWays; way++) {
    bool known = true;
    if (const u128 *newest = recent.btb(set, way)) {
      view[way] = *newest;
    } else if (snap.hit && snap.way == way) {
      view[way] = snap.entry;
    } else {
      view[way] = u128((snap.valids >> way) & 1) << hc::kValidBit;
      known = false;
    }
    if (window_way < 0 && known && hc::entry_valid(view[way]) && hc::entry_tid(view[way]) == block.tid &&
        hc::entry_tag(view[way]) == tag) {
      window_way = int(way);
    }
  }

  // Stored form of the record's target
  unsigned delta = 0;
  bool storable = hc::storable_delta(record.pc, block.start_pc, delta);
  uint32_t bits = uint32_t(record.pc >> 1) & 0xFFFFF;
  bool indirect = record.type == hc::kIndirect || record.type == hc::kIndirectCall;
  if (!storable && record.taken && indirect) {
    storable = true;
    delta = kDeltaFar;
    bits = 0;
    result.far_record = true;
  }
  hc::Slot fresh;
  fresh.valid = true;
  fresh.offset = record.offset;
  fresh.type = record.type;
  fresh.rvc = record.rvc;
  fresh.delta = delta;
  fresh.target_bits = bits;

  int found = -1;
  if (window_way >= 0) {
    for (unsigned index = 0; index < 2 && found < 0; index++) {
      hc::Slot slot = hc::get_slot(view[window_way], index);
      if (slot.valid && slot.offset == record.offset) found = int(index);
    }
  }
  if (!record.valid) return result;

  if (record.kind == hc::kNotBranch) {
    if (found < 0) return result;
    write.valid = true;
    write.way = unsigned(window_way);
    write.mask = hc::field_mask(hc::slot_lsb(found) + hc::kSlotValidBit, 1);
    write.data = view[window_way] & ~write.mask;
  } else if (record.kind == hc::kMispredict && found >= 0) {
    hc::Slot slot = hc::get_slot(view[window_way], found);
    result.far_slot = slot.delta == kDeltaFar;
    bool kind_differs = slot.type != record.type || slot.rvc != record.rvc;
    bool target_differs = !storable || slot.delta != delta || slot.target_bits != bits;
    if (!record.taken && kind_differs) {
      write.valid = true;
      write.way = unsigned(window_way);
      write.mask = hc::field_mask(hc::slot_lsb(found) + hc::kSlotRvcBit, 4);
      hc::Slot rewritten = slot;
      rewritten.type = record.type;
      rewritten.rvc = record.rvc;
      write.data = hc::put_slot(view[window_way], found, rewritten);
    } else if (record.taken && (kind_differs || target_differs)) {
      write.valid = true;
      write.way = unsigned(window_way);
      if (storable) {
        write.mask = hc::field_mask(hc::slot_lsb(found), hc::kSlotRewriteWidth);
        hc::Slot rewritten = fresh;
        rewritten.offset = slot.offset;
        write.data = hc::put_slot(view[window_way], found, rewritten);
      } else {
        write.mask = hc::field_mask(hc::slot_lsb(found) + hc::kSlotValidBit, 1);
        write.data = view[window_way] & ~write.mask;
      }
    }
  } else if (record.kind == hc::kMispredict && record.taken && storable) {
    write.valid = true;
    if (window_way >= 0) {
      std::array<hc::Slot, 2> slots = {hc::get_slot(view[window_way], 0),
                                       hc::get_slot(view[window_way], 1)};
      unsigned replaced = !slots[0].valid ? 0
                          : !slots[1].valid
                              ? 1
                              : replaced_slot(block.start_pc, slots, record, true, true, true);
      write.way = unsigned(window_way);
      write.mask = hc::field_mask(hc::slot_lsb(replaced), hc::kSlotWidth);
      write.data = hc::put_slot(view[window_way], replaced, fresh);
    } else {
      int victim = -1;
      for (unsigned way = 0; way < hc::kBtbWays && victim < 0; way++) {
        if (!hc::entry_valid(view[way])) victim = int(way);
      }
      write.way = victim >= 0 ? unsigned(victim) : unsigned(lfsr & 3);
      u128 entry = hc::put_slot(0, 0, fresh);
      entry = hc::set_field(entry, hc::kTagLsb, hc::kTagWidth, tag);
      entry = hc::set_field(entry, hc::kTidLsb, 2, block.tid);
      entry = hc::set_field(entry, hc::kValidBit, 1, 1);
      write.mask = hc::kEntryMask;
      write.data = entry;
      result.allocated = true;
    }
  }
  if (write.valid) write.set = set;
  return result;
}

bool same_write(const hc::BtbWrite &first, const hc::BtbWrite &second) {
  if (first.valid != second.valid) return false;
  return !first.valid || (first.way == second.way && first.set == second.set &&
                          first.mask == second.mask &&
                          (first.data & first.mask) == (second.data & second.mask));
}

// Cycle model of hc_upd
bool debug = false;

class Unit {
 public:
  // Event counts and the longest waits are kept across a reset
  void reset() {
    Unit fresh;
    std::copy(std::begin(events), std::end(events), std::begin(fresh.events));
    fresh.max_buffer_wait = max_buffer_wait;
    fresh.max_aging_wait = max_aging_wait;
    *this = fresh;
  }

  int step(const Retire &retire, bool age_enable, unsigned age_period, const Reads &reads,
           const Ports &seen);

  // Mirror of the table contents, for the stimulus
  hc::Tables tables;
  std::array<unsigned, hc::kThreads> usealt{hc::kUseAltReset, hc::kUseAltReset, hc::kUseAltReset,
                                            hc::kUseAltReset};
  uint64_t events[kEvents] = {};
  unsigned max_buffer_wait = 0;
  unsigned max_aging_wait = 0;
  int64_t now = 0;
  bool stall_next = false;

  struct Buffered {
    hc::Packet packet;
    int64_t enqueue_cycle = 0;
    bool btb_done = false;
    bool bim_done = false;
    std::array<bool, hc::kTageTables> tage_done{};
    unsigned btb_wait = 0;
    unsigned bim_wait = 0;
    std::array<unsigned, hc::kTageTables> tage_wait{};
    std::array<bool, hc::kTageTables> tage_met_sweep{};

    bool finished() const {
      if (packet.btb.valid && !btb_done) return false;
      if (packet.bim.valid && !bim_done) return false;
      for (unsigned t = 0; t < hc::kTageTables; t++) {
        if (packet.tage[t].valid && !tage_done[t]) return false;
      }
      return true;
    }
  };

  std::deque<Buffered> buffer;
  bool aging = false;
  int64_t aging_start = 0;
  std::array<unsigned, hc::kTageTables> aging_pointer{};
  std::array<unsigned, hc::kTageTables> aging_wait{};
  std::array<unsigned, hc::kTageTables> aging_extra{};
  std::array<bool, hc::kTageTables> sweep_first{};
  unsigned aging_column = 7;

 private:
  int mismatch(const std::string &what, const std::string &expected, const std::string &seen_text);
  int compare(const Ports &expected, const Ports &seen);
  int check_insert(const hc::Block &block, const hc::FlushRecord &record,
                   const hc::BtbWrite &write);

  unsigned sweep_row_ = 0;
  bool staged_ = false;
  hc::Packet staged_packet_;
  hc::RecentRows recent_;
  uint16_t lfsr_ = hc::kLfsrSeed;
  uint64_t age_count_ = 0;
  unsigned next_column_ = 7;
  unsigned blocked_cycles_ = 0;
};

Unit unit;
int mismatch_total = 0;

int Unit::mismatch(const std::string &what, const std::string &expected,
                   const std::string &seen_text) {
  mismatch_total++;
  if (mismatch_total <= 20) {
    std::printf("ERROR cycle %lld: %s expected %s, seen %s\n", (long long)now, what.c_str(),
                expected.c_str(), seen_text.c_str());
  }
  return 1;
}

int Unit::compare(const Ports &e, const Ports &s) {
  int errors = 0;
  auto same = [&](const char *what, u128 expected, u128 got) {
    if (expected != got) errors += mismatch(what, hex(expected), hex(got));
  };
  same("sweep_busy", e.sweep_busy, s.sweep_busy);
  same("age_busy", e.age_busy, s.age_busy);
  same("usealt_ctr", e.usealt, s.usealt);
  same("grant_stall", e.grant_stall, s.grant_stall);
  same("wait_blocked", e.wait_blocked, s.wait_blocked);
  same("pkt_enqueue", e.enqueue, s.enqueue);
  same("pkt_drop", e.drop, s.drop);
  same("stat_valid", e.stat_valid, s.stat_valid);
  if (e.stat_valid) {
    same("stat_tid", e.stat_tid, s.stat_tid);
    same("stat_instr", e.stat_instr, s.stat_instr);
    same("stat_cond", e.stat_cond, s.stat_cond);
    same("stat_misp", e.stat_misp, s.stat_misp);
  }
  same("btb_wr_en", e.btb_en, s.btb_en);
  if (e.btb_en && e.btb_en == s.btb_en) {
    same("btb_wr_row", e.btb_row, s.btb_row);
    same("btb_wr_mask", e.btb_mask, s.btb_mask);
    same("btb_wr_data (compared bits)", e.btb_data & e.btb_care, s.btb_data & e.btb_care);
  }
  same("bim_wr_en", e.bim_en, s.bim_en);
  if (e.bim_en && s.bim_en) {
    same("bim_wr_row", e.bim_row, s.bim_row);
    same("bim_wr_mask", e.bim_mask, s.bim_mask);
    same("bim_wr_data (masked)", e.bim_data & e.bim_mask, s.bim_data & e.bim_mask);
  }
  same("tage_wr_en", e.tage_en, s.tage_en);
  same("tage_wr_age", e.tage_age & e.tage_en, s.tage_age & s.tage_en);
  for (unsigned t = 0; t < hc::kTageTables; t++) {
    if (!((e.tage_en & s.tage_en) >> t & 1)) continue;
    std::string name = "T" + std::to_string(t + 1) + " ";
    same((name + "tage_wr_row").c_str(), e.tage_row[t], s.tage_row[t]);
    same((name + "tage_wr_mask").c_str(), e.tage_mask[t], s.tage_mask[t]);
    same((name + "tage_wr_data (masked)").c_str(), e.tage_data[t] & e.tage_mask[t],
         s.tage_data[t] & e.tage_mask[t]);
  }
  return errors;
}

// A slot-wide write is an insert into the window way, whose view is the newest record of the row
// or else the snapshot entry
int Unit::check_insert(const hc::Block &block, const hc::FlushRecord &record,
                       const hc::BtbWrite &write) {
  int written = -1;
  for (unsigned i = 0; write.valid && i < 2; i++) {
    if (write.mask == hc::field_mask(hc::slot_lsb(i), hc::kSlotWidth)) written = int(i);
  }
  if (written < 0) return 0;
  const u128 *newest = recent_.btb(write.set, write.way);
  if (!newest && !(block.snapshot.hit && block.snapshot.way == write.way)) {
    return mismatch("insert way", "a way with a record or the snapshot hit way",
                    std::to_string(write.way));
  }
  u128 view = newest ? *newest : block.snapshot.entry;
  std::array<hc::Slot, 2> slots = {hc::get_slot(view, 0), hc::get_slot(view, 1)};
  if (!slots[0].valid || !slots[1].valid) return 0;

  unsigned expected = replaced_slot(block.start_pc, slots, record, true, true, true);
  if (replaced_slot(block.start_pc, slots, record, false, true, true) != expected) {
    events[kLoopKept]++;
  }
  if (replaced_slot(block.start_pc, slots, record, true, false, true) != expected) {
    events[kLoopEndedBySlot]++;
  }
  if (replaced_slot(block.start_pc, slots, record, true, true, false) != expected) {
    events[kLoopEndedByInsert]++;
  }
  if (unsigned(written) == expected) return 0;
  return mismatch("slot replaced by the insert at offset " + std::to_string(record.offset),
                  std::to_string(expected), std::to_string(written));
}

int Unit::step(const Retire &retire, bool age_enable, unsigned age_period, const Reads &reads,
               const Ports &seen) {
  Ports e;
  for (unsigned t = 0; t < hc::kThreads; t++) e.usealt |= (usealt[t] & 15) << (4 * t);
  e.grant_stall = stall_next;
  int errors = 0;

  // Initialization sweep
  if (sweep_row_ < hc::kSweepRows) {
    unsigned row = sweep_row_++;
    e.sweep_busy = true;
    e.btb_en = 15;
    e.btb_row = row;
    e.btb_mask = hc::kEntryMask;
    e.btb_care = hc::kEntryMask;
    e.bim_en = row < hc::kBimRows;
    e.bim_row = row;
    e.bim_data = hc::kBimInitRow;
    e.bim_mask = ~uint64_t(0);
    e.tage_en = (1u << hc::kTageTables) - 1;
    for (unsigned t = 0; t < hc::kTageTables; t++) {
      e.tage_row[t] = row;
      e.tage_data[t] = hc::kTageRowInit;
      e.tage_mask[t] = hc::kTageRowMask;
    }
    if (retire.valid) errors += mismatch("testbench", "no retire during the sweep", "retire");
    e.stat_valid = retire.valid;
    e.stat_tid = seen.stat_tid;
    e.stat_instr = seen.stat_instr;
    e.stat_cond = seen.stat_cond;
    e.stat_misp = seen.stat_misp;
    errors += compare(e, seen);
    now++;
    return errors;
  }

  // u3: enqueue or drop the packet computed last cycle
  size_t occupied = buffer.size();
  if (staged_) {
    staged_ = false;
    if (!staged_packet_.empty()) {
      if (occupied < hc::kWbufPackets) {
        e.enqueue = true;
        Buffered entry;
        entry.packet = staged_packet_;
        entry.enqueue_cycle = now;
        buffer.push_back(entry);
        recent_.accept(staged_packet_, now);
        events[kEnqueue]++;
      } else {
        e.drop = true;
        events[kDrop]++;
      }
    }
  }

  // Rows the sweep could write this cycle
  e.age_busy = aging && aging_start <= now;
  unsigned sweep_can = 0;
  for (unsigned t = 0; e.age_busy && t < hc::kTageTables; t++) {
    unsigned pointer = aging_pointer[t];
    if (pointer < hc::kTageRows && !(reads.tage_en && reads.tage_row[t] == pointer)) sweep_can |= 1u << t;
  }

  // Oldest packet writes unless its row is read this cycle. In a tagged table that
  // the sweep could also write, the priority bit picks one of them and flips.
  bool blocked = false;
  unsigned buffer_tables = 0;
  if (!buffer.empty() && buffer.front().enqueue_cycle < now) {
    Buffered &oldest = buffer.front();
    const hc::Packet &packet = oldest.packet;
    auto wait = [&](unsigned &counter, unsigned limit, const char *what) {
      counter++;
      if (counter > max_buffer_wait) max_buffer_wait = counter;
      if (counter == limit + 1) {
        errors += mismatch(std::string(what) + " wait", "at most " + std::to_string(limit) + " cycles",
                           std::to_string(counter));
      }
    };
    if (packet.btb.valid && !oldest.btb_done) {
      if (reads.btb_en && reads.btb_row == packet.btb.set) {
        blocked = true;
        wait(oldest.btb_wait, kReadWaitLimit, "BTB write");
      } else {
        e.btb_en = 1u << packet.btb.way;
        e.btb_row = packet.btb.set;
        e.btb_data = packet.btb.data;
        e.btb_mask = packet.btb.mask;
        e.btb_care = hc::btb_compare_mask(packet.btb);
        oldest.btb_done = true;
        events[kBtbWrite]++;
      }
    }
    if (packet.bim.valid && !oldest.bim_done) {
      if (reads.bim_en && reads.bim_row == packet.bim.row()) {
        blocked = true;
        wait(oldest.bim_wait, kReadWaitLimit, "bimodal write");
      } else {
        e.bim_en = true;
        e.bim_row = packet.bim.row();
        e.bim_data = packet.bim.row_data();
        e.bim_mask = packet.bim.row_mask();
        oldest.bim_done = true;
        events[kBimWrite]++;
      }
    }
    for (unsigned t = 0; t < hc::kTageTables; t++) {
      const hc::TageWrite &write = packet.tage[t];
      if (!write.valid || oldest.tage_done[t]) continue;
      if (e.age_busy) oldest.tage_met_sweep[t] = true;
      unsigned limit = oldest.tage_met_sweep[t] ? kPortWaitLimit : kReadWaitLimit;
      bool read = reads.tage_en && reads.tage_row[t] == write.row();
      bool meeting = !read && (sweep_can >> t & 1);
      bool lost = meeting && sweep_first[t];
      if (meeting) sweep_first[t] = !sweep_first[t];
      if (read) {
        blocked = true;
        wait(oldest.tage_wait[t], limit, "tagged write");
      } else if (lost) {
        events[kBufferPortWait]++;
        wait(oldest.tage_wait[t], limit, "tagged write");
      } else {
        e.tage_en |= 1u << t;
        e.tage_row[t] = write.row();
        e.tage_data[t] = write.row_data();
        e.tage_mask[t] = write.row_mask();
        oldest.tage_done[t] = true;
        buffer_tables |= 1u << t;
        events[kTageWrite]++;
        if (write.mask == hc::kTageEntryMask) events[kTageAlloc]++;
        if (aging && aging_start <= now && aging_pointer[t] < hc::kTageRows &&
            write.mask == hc::kTageEntryMask &&
            (write.row() == aging_pointer[t] || write.row() + 1 == aging_pointer[t])) {
          events[kAgingMeet]++;
        }
      }
    }
  }

  // Aging sweep: each table whose port the buffer did not win writes its pointer row
  std::vector<std::pair<unsigned, unsigned>> aged;
  if (e.age_busy) {
    bool finished = true;
    uint64_t column = (uint64_t(1) << aging_column) | (uint64_t(1) << (aging_column + 22));
    for (unsigned t = 0; t < hc::kTageTables; t++) {
      unsigned &pointer = aging_pointer[t];
      if (pointer >= hc::kTageRows) continue;
      if (!(sweep_can >> t & 1) || (buffer_tables >> t & 1)) {
        if (sweep_can >> t & 1) {
          events[kAgingPortWait]++;
        } else {
          blocked = true;
          events[kAgingReadWait]++;
        }
        aging_extra[t]++;
        aging_wait[t]++;
        if (aging_wait[t] > max_aging_wait) max_aging_wait = aging_wait[t];
        if (aging_wait[t] == kPortWaitLimit + 1) {
          errors += mismatch("T" + std::to_string(t + 1) + " aging row " + std::to_string(pointer) + " wait",
                             "at most twelve cycles", "thirteen");
        }
      } else {
        e.tage_en |= 1u << t;
        e.tage_age |= 1u << t;
        e.tage_row[t] = pointer;
        e.tage_data[t] = 0;
        e.tage_mask[t] = column;
        tables.tage[t][pointer] &= ~column;
        aged.push_back({t, pointer});
        pointer++;
        aging_wait[t] = 0;
        events[kAgingWrite]++;
        int64_t length = now - aging_start + 1;
        if (pointer == hc::kTageRows && length > int64_t(hc::kTageRows + aging_extra[t])) {
          errors += mismatch("T" + std::to_string(t + 1) + " aging sweep length",
                             std::to_string(hc::kTageRows + aging_extra[t]), std::to_string(length));
        }
        if (pointer == hc::kTageRows && length > int64_t(kSweepLimit)) {
          errors += mismatch("aging sweep length", "at most " + std::to_string(kSweepLimit) + " cycles",
                             std::to_string(length));
        }
      }
      if (pointer < hc::kTageRows) finished = false;
    }
    if (finished) {
      aging = false;
      events[kAgingEnd]++;
    }
  }
  e.wait_blocked = blocked;
  if (debug) {
    std::printf("cycle %lld reads btb %d/%u bim %d/%u tage %d/", (long long)now, reads.btb_en,
                reads.btb_row, reads.bim_en, reads.bim_row, reads.tage_en);
    for (unsigned row : reads.tage_row) std::printf("%u,", row);
    std::printf(" buffer %zu", buffer.size());
    if (!buffer.empty()) {
      const Buffered &oldest = buffer.front();
      std::printf(" oldest@%lld btb %d%d set %u bim %d%d row %u tage", (long long)oldest.enqueue_cycle,
                  oldest.packet.btb.valid, oldest.btb_done, oldest.packet.btb.set,
                  oldest.packet.bim.valid, oldest.bim_done, oldest.packet.bim.row());
      for (unsigned t = 0; t < hc::kTageTables; t++) {
        if (oldest.packet.tage[t].valid) {
          std::printf(" T%u:%u%s", t + 1, oldest.packet.tage[t].row(), oldest.tage_done[t] ? "d" : "");
        }
      }
    }
    if (e.age_busy) {
      std::printf(" aging");
      for (unsigned pointer : aging_pointer) std::printf(" %u", pointer);
    }
    std::printf(" blocked %d seen %d stall %d/%d\n", blocked, seen.wait_blocked, e.grant_stall,
                seen.grant_stall);
  }

  // Applied writes and a finished packet
  if (!buffer.empty() && buffer.front().enqueue_cycle < now) {
    if (e.btb_en) {
      u128 &row = tables.btb[buffer.front().packet.btb.way][e.btb_row];
      row = (row & ~e.btb_mask) | (e.btb_data & e.btb_mask);
    }
    if (e.bim_en) {
      uint64_t &row = tables.bim[e.bim_row];
      row = (row & ~e.bim_mask) | (e.bim_data & e.bim_mask);
    }
    for (unsigned t = 0; t < hc::kTageTables; t++) {
      if (!(buffer_tables >> t & 1)) continue;
      uint64_t &row = tables.tage[t][e.tage_row[t]];
      row = (row & ~e.tage_mask[t]) | (e.tage_data[t] & e.tage_mask[t]);
    }
    if (buffer.front().finished()) buffer.pop_front();
  }

  // u2: packet, statistics and the aging count
  e.stat_valid = retire.valid;
  if (retire.valid) {
    hc::Block block = decode_block(retire);
    hc::Outcome outcome = decode_outcome(retire);
    for (unsigned t = 0; t < hc::kTageTables; t++) {
      if (block.snapshot.tage.enabled && recent_.tage(t, block.snapshot.tage.index[t])) {
        events[kRecordBase]++;
        break;
      }
    }
    uint16_t lfsr_before = lfsr_;
    unsigned usealt_before = usealt[retire.tid];
    staged_packet_ = hc::train(block, outcome, recent_, lfsr_, usealt[retire.tid]);
    staged_ = true;

    // The BTB write with far slots replaces the shared one. A far allocation steps the
    // LFSR once, unless a tagged allocation attempt already did.
    BtbUpdate update = btb_update(block, outcome.record, recent_, lfsr_before);
    if (!update.far_record && !update.far_slot &&
        !same_write(update.write, staged_packet_.btb)) {
      errors += mismatch("BTB write of the shared rules", "the far-slot reading's write",
                         "a different write");
    }
    if (update.far_record && update.allocated) lfsr_ = hc::lfsr_next(lfsr_before);
    const hc::BtbWrite &far_write = update.write;
    if (update.far_record && far_write.valid) {
      if (update.allocated) events[kFarAllocate]++;
      else if (far_write.mask == hc::field_mask(hc::slot_lsb(0), hc::kSlotWidth) ||
               far_write.mask == hc::field_mask(hc::slot_lsb(1), hc::kSlotWidth))
        events[kFarInsert]++;
      else events[kFarRetarget]++;
    }
    if (update.far_slot && !far_write.valid && outcome.record.taken) events[kFarKept]++;
    if (update.far_slot && far_write.valid && outcome.record.taken && !update.far_record)
      events[kFarToNear]++;
    staged_packet_.btb = update.write;
    errors += check_insert(block, outcome.record, staged_packet_.btb);
    if (lfsr_ != lfsr_before) events[kLfsrStep]++;
    if (usealt[retire.tid] != usealt_before) events[kUseAltChange]++;
    unsigned cond = hc::retired_cond(block, outcome);
    e.stat_tid = retire.tid;
    e.stat_instr = retire.count;
    e.stat_cond = cond;
    e.stat_misp = outcome.record.valid && outcome.record.kind == hc::kMispredict &&
                  outcome.record.type == hc::kCond;
    bool trigger = false;
    if (age_enable && cond) {
      age_count_ += cond;
      if (age_count_ >= (uint64_t(1) << age_period)) {
        age_count_ = 0;
        trigger = true;
      }
    }
    if (debug && cond) {
      std::printf("cycle %lld u2 cond %u age_en %d period %u count %llu trigger %d aging %d\n",
                  (long long)now, cond, age_enable, age_period, (unsigned long long)age_count_,
                  trigger, aging);
    }
    if (trigger) {
      if (aging || !aged.empty()) {
        events[kTriggerWhileRunning]++;
      } else {
        aging = true;
        aging_start = now + 1;
        aging_pointer.fill(0);
        aging_wait.fill(0);
        aging_extra.fill(0);
        aging_column = next_column_;
        next_column_ = next_column_ == 7 ? 6 : 7;
        events[kAgingStart]++;
      }
    }
  }

  // Records held at the start of the cycle lose the swept column
  for (const auto &row : aged) {
    if (recent_.tage(row.first, 2 * row.second) || recent_.tage(row.first, 2 * row.second + 1)) {
      events[kRecordAged]++;
    }
    const hc::TageWrite &accepted = buffer.empty() ? hc::TageWrite() : buffer.back().packet.tage[row.first];
    if (e.enqueue && accepted.valid && accepted.row() == row.second) events[kRecordSameCycle]++;
    recent_.clear_column(row.first, row.second, aging_column, now);
  }

  // Wait bound: four blocked cycles in a row request an empty grant cycle
  bool stall_now = stall_next;
  if (stall_now || !blocked) {
    blocked_cycles_ = 0;
  } else {
    blocked_cycles_++;
  }
  stall_next = blocked_cycles_ == hc::kWaitLimit;
  if (blocked) events[kBlocked]++;
  if (stall_now) events[kStall]++;

  errors += compare(e, seen);
  now++;
  return errors;
}

}  // namespace

// Random stimulus, built from the mirror tables so that snapshots look like predictions
namespace {

struct Rng {
  uint64_t state = 1;
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
  unsigned below(unsigned limit) { return limit ? unsigned(next() % limit) : 0; }
  bool chance(unsigned percent) { return below(100) < percent; }
};

struct Context {
  unsigned tid = 0;
  uint64_t pc = 0;
  hc::Folds folds;
  unsigned path = 0;
  std::array<unsigned, 16> bias{};  // percent taken per offset
};

struct Pending {
  Retire retire;
  int64_t due = 0;
};

struct Knobs {
  unsigned retire_percent = 50;
  unsigned delay_limit = 8;
  unsigned read_percent = 30;
  unsigned read_mode = 0;  // 0 random, 1 chase, 2 hold one row, 3 none
  unsigned hold_left = 0;
  bool meet = false;
  bool tage_enable = true;
  unsigned perturb = 20;
};

Rng rng;
Knobs knobs;
std::vector<Context> pool;
std::deque<Pending> pending;
Reads held;

unsigned pc_index_bits(uint64_t pc) { return unsigned(((pc >> 5) ^ (pc >> 16)) & 0x7FF); }

unsigned rotated_path(unsigned path, unsigned table) {
  unsigned low = path & 0x7FF;
  return table ? ((low << table) | (low >> (11 - table))) & 0x7FF : low;
}

// Index fold that lands table t of a context on the given index
unsigned fold_for_index(const Context &context, unsigned table, unsigned index) {
  return (index ^ pc_index_bits(context.pc) ^ rotated_path(context.path, table) ^
          (context.tid << 9)) & 0x7FF;
}

// One target in four lies in the block's own window, mostly at or before the branch, so that
// inserted conditionals become window loops
uint64_t random_target(uint64_t pc, unsigned offset) {
  if (rng.chance(25)) {
    return hc::window_pc(pc, rng.chance(80) ? rng.below(offset + 1) : rng.below(16));
  }
  uint64_t target = (pc & ~((uint64_t(1) << 21) - 1)) | ((rng.next() & 0xFFFFF) << 1);
  unsigned pick = rng.below(100);
  uint64_t region = uint64_t(1) << 21;
  if (pick < 15) target += region;
  else if (pick < 30) target -= region;
  else if (pick < 36) target += region * (2 + rng.below(1000));
  return target & hc::kVaddrMask;
}

// A target at least two regions away, which only an indirect slot can keep, as a far slot
uint64_t far_target(uint64_t pc) {
  uint64_t distance = uint64_t(2 + rng.below(4000)) << 21;
  uint64_t region = rng.chance(50) ? (pc >> 21 << 21) + distance : (pc >> 21 << 21) - distance;
  return (region | ((rng.next() & 0xFFFFF) << 1)) & hc::kVaddrMask;
}

Context new_context(const Context *share) {
  Context context;
  context.tid = rng.below(4);
  context.pc = (uint64_t(rng.next()) & 0x00007FFFFFE0ull);
  context.path = rng.below(1u << 16);
  for (unsigned t = 0; t < hc::kTageTables; t++) {
    context.folds.index[t] = rng.below(1u << 11);
    context.folds.tag1[t] = rng.below(1u << 12);
    context.folds.tag2[t] = rng.below(1u << 11);
  }
  for (unsigned &bias : context.bias) bias = rng.chance(50) ? 90 : rng.chance(50) ? 10 : 50;

  // A context that shares BTB sets or tagged indices with another one
  if (share) {
    if (rng.chance(50)) {
      context.tid = share->tid;
      context.pc = share->pc ^ (uint64_t(1 + rng.below(7)) << 15);
    }
    for (unsigned t = 0; t < hc::kTageTables; t++) {
      unsigned index = hc::tage_index(share->pc, share->tid, share->folds.index[t], share->path, t);
      if (rng.chance(60)) index ^= rng.chance(50) ? 0 : 1;
      else continue;
      context.folds.index[t] = fold_for_index(context, t, index);
    }
  }
  return context;
}

// Prediction of one block from the mirror tables, with some entries replaced
hc::Block predict(const Context &context) {
  uint64_t pc = hc::window_pc(context.pc, rng.chance(70) ? 0 : rng.below(16));
  unsigned set = hc::btb_set(pc, context.tid);
  unsigned way = rng.below(4);

  // Sometimes the BTB is made to hold a fresh entry for the window
  u128 saved = unit.tables.btb[way][set];
  bool crafted = rng.chance(knobs.meet ? 90 : 8);
  if (crafted) {
    u128 entry = 0;
    for (unsigned index = 0; index < 2; index++) {
      hc::Slot slot;
      slot.valid = index == 0 || rng.chance(60);
      slot.offset = rng.below(16);
      slot.type = rng.chance(70) ? hc::kCond : 1 + rng.below(5);
      slot.rvc = rng.chance(30);
      slot.delta = rng.chance(80) ? 0 : 1;
      slot.target_bits = uint32_t(rng.next() & 0xFFFFF);
      if (rng.chance(25)) {
        slot.delta = 0;
        slot.target_bits = uint32_t(hc::window_pc(pc, rng.chance(80) ? rng.below(slot.offset + 1)
                                                                     : rng.below(16)) >> 1) & 0xFFFFF;
      }
      if (slot.type >= hc::kIndirect && rng.chance(30)) {
        slot.delta = kDeltaFar;
        slot.target_bits = 0;
      }
      entry = hc::put_slot(entry, index, slot);
    }
    entry = hc::set_field(entry, hc::kTagLsb, hc::kTagWidth, hc::btb_tag(pc));
    entry = hc::set_field(entry, hc::kTidLsb, 2, context.tid);
    entry = hc::set_field(entry, hc::kValidBit, 1, 1);
    unit.tables.btb[way][set] = entry;
  }
  bool enabled = !rng.chance(4);
  hc::Block block = hc::predict(unit.tables, context.tid, pc, enabled);
  if (crafted) unit.tables.btb[way][set] = saved;

  // Stale or odd lookups
  if (!block.snapshot.hit && rng.chance(20)) block.snapshot.valids = rng.below(16);

  hc::tage_hash(block, context.folds, context.path, knobs.tage_enable && !rng.chance(5));
  hc::tage_read(block, unit.tables);
  for (unsigned t = 0; t < hc::kTageTables; t++) {
    if (!rng.chance(knobs.perturb)) continue;
    uint32_t entry;
    if (rng.chance(70)) {
      entry = (block.snapshot.tage.tag[t] << hc::kTageTagLsb) | (context.tid << hc::kTageTidLsb) |
              rng.below(1u << 8);
    } else {
      entry = uint32_t(rng.next()) & hc::kTageEntryMask;
    }
    block.snapshot.tage.entry[t] = entry;
  }
  hc::tage_final(block, unit.usealt[context.tid]);
  return block;
}

Retire make_retire(const Context &context) {
  hc::Block block = predict(context);
  Retire retire;
  retire.valid = true;
  retire.tid = context.tid;
  retire.count = rng.below(17);
  encode_block(block, retire.snap.data());
  unsigned start = hc::pc_offset(block.start_pc);

  // Outcomes of the block slots
  for (unsigned i = 0; i < block.slots; i++) {
    const hc::BlockSlot &slot = block.slot[i];
    if (rng.chance(85)) retire.resolved |= 1u << i;
    bool taken = rng.below(100) < context.bias[slot.offset];
    if (knobs.meet && slot.type == hc::kCond) taken = !block.snapshot.tage.final_taken[i];
    if (taken) retire.taken |= 1u << i;
  }
  if (rng.chance(10)) retire.taken ^= rng.below(4) & ~retire.resolved;

  // Flush record
  unsigned pick = rng.below(20);
  unsigned kind = pick < 8    ? kNoRecord
                  : pick < 16 ? unsigned(hc::kMispredict)
                  : pick < 18 ? unsigned(hc::kNotBranch)
                              : unsigned(hc::kReplay);
  if (knobs.meet && kind == hc::kMispredict) kind = kNoRecord;
  if (kind != kNoRecord) {
    unsigned offset = block.slots && rng.chance(60) ? block.slot[rng.below(block.slots)].offset
                                                     : start + rng.below(16 - start);
    unsigned type = rng.chance(55) ? hc::kCond : 1 + rng.below(5);
    bool taken = type != hc::kCond || rng.chance(60);
    uint64_t pc = kind == hc::kMispredict ? (taken ? random_target(block.start_pc, offset)
                                                   : hc::window_pc(block.start_pc, offset) + 4)
                                          : hc::window_pc(block.start_pc, offset);
    if (kind != hc::kMispredict) {
      type = 0;
      taken = false;
    }
    bool rvc = rng.chance(30);

    // Far indirect targets, and a far slot meeting another far target of its own kind
    bool indirect = type == hc::kIndirect || type == hc::kIndirectCall;
    if (kind == hc::kMispredict && indirect && rng.chance(30)) pc = far_target(block.start_pc);
    for (unsigned i = 0; kind == hc::kMispredict && i < block.slots; i++) {
      hc::Slot slot = hc::get_slot(block.snapshot.entry, block.slot[i].phys);
      if (slot.offset != offset || slot.delta != kDeltaFar || !rng.chance(50)) continue;
      type = slot.type;
      rvc = slot.rvc;
      taken = true;
      pc = far_target(block.start_pc);
    }
    retire.rec_valid = true;
    retire.rec = uint64_t(kind) << rc::kKind | uint64_t(offset) << rc::kOffset |
                 uint64_t(type) << rc::kType | uint64_t(rvc) << rc::kRvc |
                 uint64_t(taken) << rc::kTaken | ((pc & hc::kVaddrMask) >> 1) << rc::kPc;
    retire.cut_valid = true;
    retire.cut_offset = offset;
    retire.cut_incl = kind != hc::kReplay;
  }
  if (rng.chance(8)) {
    retire.cut_valid = rng.chance(50);
    retire.cut_offset = rng.below(16);
    retire.cut_incl = rng.chance(50);
  }
  return retire;
}

// Rows the oldest packet or the aging sweep wait on, for reads that chase them
void chase(Reads &reads) {
  const Unit::Buffered *oldest = unit.buffer.empty() ? nullptr : &unit.buffer.front();
  if (oldest && oldest->packet.btb.valid) reads.btb_row = oldest->packet.btb.set;
  if (oldest && oldest->packet.bim.valid) reads.bim_row = oldest->packet.bim.row();
  for (unsigned t = 0; t < hc::kTageTables; t++) {
    if (oldest && oldest->packet.tage[t].valid && !oldest->tage_done[t] && rng.chance(80)) {
      reads.tage_row[t] = oldest->packet.tage[t].row();
    } else if (unit.aging && unit.aging_pointer[t] < hc::kTageRows) {
      reads.tage_row[t] = unit.aging_pointer[t] + (rng.chance(70) ? 0 : rng.below(3));
    }
  }
}

}  // namespace

extern "C" {

void upd_ref_reset() {
  unit.reset();
  pending.clear();
  knobs.hold_left = 0;
}

int upd_ref_step(int train_valid, int train_tid, int train_count, const svBitVecVal *snap,
                 int resolved, int taken, int cut_valid, int cut_offset, int cut_incl,
                 int rec_valid, long long rec, int age_en, int age_period, int btb_rd_en,
                 int btb_rd_row, int bim_rd_en, int bim_rd_row, int tage_rd_en,
                 const svBitVecVal *tage_rd_row, int btb_wr_en, int btb_wr_row,
                 const svBitVecVal *btb_wr_data, const svBitVecVal *btb_wr_mask, int bim_wr_en,
                 int bim_wr_row, long long bim_wr_data, long long bim_wr_mask, int tage_wr_en,
                 const svBitVecVal *tage_wr_row, const svBitVecVal *tage_wr_data,
                 const svBitVecVal *tage_wr_mask, int tage_wr_age, int sweep_busy, int age_busy,
                 int usealt_ctr, int grant_stall, int wait_blocked, int stat_valid, int stat_tid,
                 int stat_instr, int stat_cond, int stat_misp, int pkt_enqueue, int pkt_drop) {
  Retire retire;
  retire.valid = train_valid;
  retire.tid = unsigned(train_tid);
  retire.count = unsigned(train_count);
  for (unsigned word = 0; word < 15; word++) retire.snap[word] = snap[word];
  retire.resolved = unsigned(resolved);
  retire.taken = unsigned(taken);
  retire.cut_valid = cut_valid;
  retire.cut_offset = unsigned(cut_offset);
  retire.cut_incl = cut_incl;
  retire.rec_valid = rec_valid;
  retire.rec = uint64_t(rec) & ((uint64_t(1) << rc::kWidth) - 1);

  Reads reads;
  reads.btb_en = btb_rd_en;
  reads.btb_row = unsigned(btb_rd_row);
  reads.bim_en = bim_rd_en;
  reads.bim_row = unsigned(bim_rd_row);
  reads.tage_en = tage_rd_en;
  for (unsigned t = 0; t < hc::kTageTables; t++) {
    reads.tage_row[t] = unsigned(get_bits(tage_rd_row, 10 * t, 10));
  }

  Ports seen;
  seen.btb_en = unsigned(btb_wr_en);
  seen.btb_row = unsigned(btb_wr_row);
  seen.btb_data = get_wide(btb_wr_data, 0, hc::kEntryWidth);
  seen.btb_mask = get_wide(btb_wr_mask, 0, hc::kEntryWidth);
  seen.bim_en = bim_wr_en;
  seen.bim_row = unsigned(bim_wr_row);
  seen.bim_data = uint64_t(bim_wr_data);
  seen.bim_mask = uint64_t(bim_wr_mask);
  seen.tage_en = unsigned(tage_wr_en);
  seen.tage_age = unsigned(tage_wr_age);
  for (unsigned t = 0; t < hc::kTageTables; t++) {
    seen.tage_row[t] = unsigned(get_bits(tage_wr_row, 10 * t, 10));
    seen.tage_data[t] = get_bits(tage_wr_data, 44 * t, 44);
    seen.tage_mask[t] = get_bits(tage_wr_mask, 44 * t, 44);
  }
  seen.sweep_busy = sweep_busy;
  seen.age_busy = age_busy;
  seen.usealt = unsigned(usealt_ctr);
  seen.grant_stall = grant_stall;
  seen.wait_blocked = wait_blocked;
  seen.stat_valid = stat_valid;
  seen.stat_tid = unsigned(stat_tid);
  seen.stat_instr = unsigned(stat_instr);
  seen.stat_cond = unsigned(stat_cond);
  seen.stat_misp = stat_misp;
  seen.enqueue = pkt_enqueue;
  seen.drop = pkt_drop;
  return unit.step(retire, age_en, unsigned(age_period), reads, seen);
}

int upd_ref_mismatches() { return mismatch_total; }

void upd_ref_debug(int on) { debug = on != 0; }

long long upd_ref_event(int index) {
  if (index < 0 || index >= int(kEvents)) return -1;
  return (long long)unit.events[index];
}

int upd_ref_events() { return int(kEvents); }

const char *upd_ref_event_name(int index) {
  return index >= 0 && index < int(kEvents) ? kEventName[index] : "";
}

int upd_ref_max_wait(int aging) { return int(aging ? unit.max_aging_wait : unit.max_buffer_wait); }

int upd_ref_buffer_size() { return int(unit.buffer.size()); }

int upd_ref_aging() { return unit.aging; }

// Stimulus
void upd_gen_seed(int seed) {
  rng.state = 0x9E3779B97F4A7C15ull ^ (uint64_t(unsigned(seed)) * 0x2545F4914F6CDD1Dull);
  rng.next();
  pool.clear();
  for (unsigned k = 0; k < 12; k++) pool.push_back(new_context(k ? &pool[rng.below(k)] : nullptr));
}

void upd_gen_knobs(int retire_percent, int delay_limit, int read_percent, int read_mode,
                   int meet, int tage_enable, int perturb) {
  knobs.retire_percent = unsigned(retire_percent);
  knobs.delay_limit = unsigned(delay_limit);
  knobs.read_percent = unsigned(read_percent);
  knobs.read_mode = unsigned(read_mode);
  knobs.meet = meet;
  knobs.tage_enable = tage_enable;
  knobs.perturb = unsigned(perturb);
  knobs.hold_left = 0;
}

int upd_gen_pending() { return int(pending.size()); }

void upd_gen_flush() { pending.clear(); }

// Inputs of the coming cycle. stall is grant_stall of this cycle and
// stall_before that of the previous one.
void upd_gen_cycle(int stall, int stall_before, int *train_valid, int *train_tid,
                   int *train_count, svBitVecVal *snap, int *resolved, int *taken,
                   int *cut_valid, int *cut_offset, int *cut_incl, int *rec_valid,
                   long long *rec, int *btb_rd_en, int *btb_rd_row, int *bim_rd_en,
                   int *bim_rd_row, int *tage_rd_en, svBitVecVal *tage_rd_row) {
  bool sweeping = unit.now < int64_t(hc::kSweepRows);

  // Predictions retire in order after a random delay
  if (!sweeping && rng.chance(knobs.retire_percent) && pending.size() < 64) {
    Context &context = pool[rng.below(pool.size())];
    int64_t last = pending.empty() ? unit.now : pending.back().due;
    int64_t due = std::max(last + 1, unit.now + 1 + int64_t(rng.below(knobs.delay_limit)));

    // Rows the aging pointer should reach about when the packet writes
    if (unit.aging && (knobs.meet || rng.chance(20))) {
      unsigned ahead = unsigned(due - unit.now) + 1 + rng.below(4);
      for (unsigned t = 0; t < hc::kTageTables; t++) {
        unsigned row = std::min(unit.aging_pointer[t] + ahead, hc::kTageRows - 1);
        context.folds.index[t] = fold_for_index(context, t, 2 * row + rng.below(2));
      }
    } else if (rng.chance(3)) {
      context = new_context(&pool[rng.below(pool.size())]);
    }
    pending.push_back({make_retire(context), due});
  }
  Retire retire;
  if (!pending.empty() && pending.front().due <= unit.now) {
    retire = pending.front().retire;
    pending.pop_front();
  }
  *train_valid = retire.valid;
  *train_tid = int(retire.tid);
  *train_count = int(retire.count);
  for (unsigned word = 0; word < 15; word++) snap[word] = retire.snap[word];
  *resolved = int(retire.resolved);
  *taken = int(retire.taken);
  *cut_valid = retire.cut_valid;
  *cut_offset = int(retire.cut_offset);
  *cut_incl = retire.cut_incl;
  *rec_valid = retire.rec_valid;
  *rec = (long long)retire.rec;

  // Prediction reads
  Reads reads;
  reads.btb_row = rng.below(hc::kBtbSets);
  reads.bim_row = rng.below(hc::kBimRows);
  for (unsigned &row : reads.tage_row) row = rng.below(hc::kTageRows);
  switch (knobs.read_mode) {
    case 1:
      reads.btb_en = rng.chance(knobs.read_percent);
      reads.bim_en = rng.chance(knobs.read_percent);
      reads.tage_en = rng.chance(knobs.read_percent);
      if (rng.chance(80)) chase(reads);
      break;
    case 2:
      // Long runs on one row: the row the oldest packet or the sweep waits on
      if (knobs.hold_left == 0) {
        held = reads;
        chase(held);
        knobs.hold_left = 10 + rng.below(60);
      }
      knobs.hold_left--;
      reads = held;
      reads.btb_en = reads.bim_en = reads.tage_en = true;
      break;
    case 3:
      break;
    default:
      reads.btb_en = rng.chance(knobs.read_percent);
      reads.bim_en = rng.chance(knobs.read_percent);
      reads.tage_en = rng.chance(knobs.read_percent);
      if (rng.chance(10)) chase(reads);
      break;
  }

  // No grant in a stall cycle: no s0 read now and no s1 read in the next cycle
  if (stall) reads.btb_en = reads.bim_en = false;
  if (stall_before) reads.tage_en = false;
  *btb_rd_en = reads.btb_en;
  *btb_rd_row = int(reads.btb_row);
  *bim_rd_en = reads.bim_en;
  *bim_rd_row = int(reads.bim_row);
  *tage_rd_en = reads.tage_en;
  for (unsigned t = 0; t < hc::kTageTables; t++) put_bits(tage_rd_row, 10 * t, 10, reads.tage_row[t]);
}

}  // extern "C"
