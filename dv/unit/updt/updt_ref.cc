// hc_upd_tage expected values from the model's training rules, and random packets
#include <array>
#include <cstdint>
#include <cstdio>
#include <random>

#include "hc_rules.h"
#include "svdpi.h"

namespace {

// Snapshot layout (HC_SN_* of the include file)
constexpr unsigned kSnapWords = 15;
constexpr unsigned kSnHit = 0, kSnEntry = 7, kSnPhys = 88, kSnSvalid = 90, kSnStart = 92,
                   kSnTageEn = 139, kSnThit = 140, kSnProv = 147, kSnAlt = 150, kSnPdir = 153,
                   kSnAdir = 155, kSnNewp = 157, kSnFdir = 159, kSnTidx = 161, kSnTtag = 238,
                   kSnTent = 322;

uint64_t get_bits(const svBitVecVal *vector, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    if ((vector[position / 32] >> (position % 32)) & 1) value |= uint64_t(1) << bit;
  }
  return value;
}

hc::u128 get_wide(const svBitVecVal *vector, unsigned lsb, unsigned width) {
  hc::u128 value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    if ((vector[position / 32] >> (position % 32)) & 1) value |= hc::u128(1) << bit;
  }
  return value;
}

void put_bits(svBitVecVal *vector, unsigned lsb, unsigned width, hc::u128 value) {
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

hc::Block decode_block(const svBitVecVal *snap, unsigned tid) {
  hc::Block block;
  block.tid = tid;
  block.start_pc = get_bits(snap, kSnStart, 47) << 1;
  hc::Snapshot &s = block.snapshot;
  s.hit = get_bits(snap, kSnHit, 1);
  s.entry = get_wide(snap, kSnEntry, hc::kEntryWidth);
  unsigned svalid = unsigned(get_bits(snap, kSnSvalid, 2));
  block.slots = (svalid & 1) ? ((svalid & 2) ? 2 : 1) : 0;
  for (unsigned i = 0; i < block.slots; i++) {
    unsigned phys = unsigned(get_bits(snap, kSnPhys + i, 1));
    hc::Slot slot = hc::get_slot(s.entry, phys);
    block.slot[i].offset = slot.offset;
    block.slot[i].type = slot.type;
    block.slot[i].rvc = slot.rvc;
    block.slot[i].phys = phys;
    block.slot[i].taken = get_bits(snap, kSnFdir + i, 1);
  }
  hc::TageSnapshot &t = s.tage;
  t.enabled = get_bits(snap, kSnTageEn, 1);
  t.hits = unsigned(get_bits(snap, kSnThit, 7));
  t.provider = unsigned(get_bits(snap, kSnProv, 3));
  t.alternate = unsigned(get_bits(snap, kSnAlt, 3));
  for (unsigned i = 0; i < 2; i++) {
    t.provider_taken[i] = get_bits(snap, kSnPdir + i, 1);
    t.alternate_taken[i] = get_bits(snap, kSnAdir + i, 1);
    t.provider_new[i] = get_bits(snap, kSnNewp + i, 1);
    t.final_taken[i] = get_bits(snap, kSnFdir + i, 1);
  }
  for (unsigned table = 0; table < hc::kTageTables; table++) {
    t.index[table] = unsigned(get_bits(snap, kSnTidx + 11 * table, 11));
    t.tag[table] = unsigned(get_bits(snap, kSnTtag + 12 * table, 12));
    t.entry[table] = uint32_t(get_bits(snap, kSnTent + 22 * table, 22));
  }
  return block;
}

bool trained(const hc::Block &block, const hc::Outcome &outcome, unsigned i) {
  const hc::BlockSlot &slot = block.slot[i];
  return i < block.slots && slot.type == hc::kCond && outcome.resolved[i] &&
         outcome.cut.covers(slot.offset);
}

// Events seen in the expected packets of a random run
enum Event : unsigned {
  kAllocLowest,
  kAllocSecond,
  kDecay,
  kSkip,
  kException,
  kExceptionSkipped,
  kUseAltUp,
  kUseAltDown,
  kUseAltSaturated,
  kCounterSaturated,
  kUsefulSaturated,
  kRecentBase,
  kTwoSlots,
  kMaskPartial,
  kNoWrite,
  kEvents
};
const char *const kEventNames[kEvents] = {
    "alloc_lowest", "alloc_second",      "decay",           "skip",
    "exception",    "exception_skipped", "usealt_up",       "usealt_down",
    "usealt_sat",   "counter_sat",       "useful_sat",      "recent_base",
    "two_slots",    "mask_partial",      "no_write"};
std::array<uint64_t, kEvents> events{};

void classify(const hc::Block &block, const hc::Outcome &outcome,
              const std::array<uint32_t, hc::kTageTables> &base, const hc::Packet &packet,
              unsigned usealt, unsigned usealt_next, bool attempt, unsigned recent_hit) {
  const hc::TageSnapshot &t = block.snapshot.tage;
  if (!t.enabled) return;
  unsigned count = 0;
  for (unsigned i = 0; i < 2; i++) {
    if (!trained(block, outcome, i)) continue;
    count++;
    bool taken = outcome.taken[i];
    bool skip = false;
    bool differ = t.provider_taken[i] != t.alternate_taken[i];
    if (t.provider) {
      uint32_t entry = base[t.provider - 1];
      skip = hc::tage_tag(entry) != t.tag[t.provider - 1] || hc::tage_tid(entry) != block.tid;
      if (skip) events[kSkip]++;
      if (!skip && hc::tage_ctr(entry, block.slot[i].phys) == (taken ? 7u : 0u)) {
        events[kCounterSaturated]++;
      }
      if (!skip && differ && hc::tage_u(entry) == (t.provider_taken[i] == taken ? 3u : 0u)) {
        events[kUsefulSaturated]++;
      }
      if (!skip && differ && t.provider_new[i] &&
          usealt == (t.alternate_taken[i] == taken ? 15u : 0u)) {
        events[kUseAltSaturated]++;
      }
    }
    if (t.final_taken[i] != taken && t.provider < hc::kTageTables && t.provider_new[i] &&
        t.provider_taken[i] == taken) {
      events[skip ? kExceptionSkipped : kException]++;
    }
  }
  if (count == 2) events[kTwoSlots]++;
  if (recent_hit) events[kRecentBase]++;
  if (usealt_next > usealt) events[kUseAltUp]++;
  if (usealt_next < usealt) events[kUseAltDown]++;

  bool allocated = false;
  bool written = false;
  for (unsigned table = 0; table < hc::kTageTables; table++) {
    const hc::TageWrite &write = packet.tage[table];
    if (!write.valid) continue;
    written = true;
    if (write.mask != hc::kTageEntryMask) {
      events[kMaskPartial]++;
      continue;
    }
    allocated = true;
    if (count != 1) continue;
    unsigned lowest = table;
    for (unsigned above = t.provider; above < hc::kTageTables; above++) {
      if (hc::tage_u(base[above]) == 0) {
        lowest = above;
        break;
      }
    }
    events[lowest == table ? kAllocLowest : kAllocSecond]++;
  }
  if (attempt && !allocated) events[kDecay]++;
  if (!written) events[kNoWrite]++;
}

std::mt19937_64 random_engine(1);

unsigned draw(unsigned limit) { return unsigned(random_engine() % limit); }
bool chance(unsigned percent) { return draw(100) < percent; }

unsigned draw_counter() {
  unsigned pick = draw(10);
  if (pick == 0) return 0;
  if (pick == 1) return 7;
  if (pick < 5) return 3 + draw(2);
  return draw(8);
}

unsigned draw_useful() { return chance(45) ? 0 : draw(4); }

uint32_t make_entry(unsigned ctr0, unsigned ctr1, unsigned useful, unsigned tag, unsigned tid) {
  return (ctr0 & 7) | ((ctr1 & 7) << 3) | ((useful & 3) << 6) | ((tag & 0xFFF) << 8) |
         ((tid & 3) << 20);
}

}  // namespace

extern "C" {

// Expected outputs of hc_upd_tage for one u2 input bundle. The flush record
// is left invalid so that the model's LFSR advances only for a tagged
// allocation attempt.
void updt_expect(const svBitVecVal *snap, int valid, int tid, int resolved, int taken,
                 int cut_valid, int cut_offset, int cut_incl, int lfsr, int usealt_ctr,
                 int recent_hit, const svBitVecVal *recent_entry, int *wr_valid,
                 svBitVecVal *wr_entry, svBitVecVal *wr_mask, int *usealt_next, int *attempt,
                 int *bim_step, int *bim_care, int count) {
  hc::Block block = decode_block(snap, unsigned(tid));
  hc::Outcome outcome;
  outcome.resolved = {(resolved & 1) != 0, (resolved & 2) != 0};
  outcome.taken = {(taken & 1) != 0, (taken & 2) != 0};
  outcome.cut.valid = cut_valid != 0;
  outcome.cut.offset = unsigned(cut_offset);
  outcome.cut.inclusive = cut_incl != 0;

  hc::Packet records;
  std::array<uint32_t, hc::kTageTables> base{};
  for (unsigned table = 0; table < hc::kTageTables; table++) {
    hc::TageWrite &record = records.tage[table];
    record.valid = (recent_hit >> table) & 1;
    record.index = block.snapshot.tage.index[table];
    record.entry = uint32_t(get_bits(recent_entry, 22 * table, 22));
    record.mask = hc::kTageEntryMask;
    base[table] = record.valid ? record.entry : block.snapshot.tage.entry[table];
  }
  hc::RecentRows recent;
  recent.accept(records);

  // The LFSR value 0 does not move, so the attempt is seen on a second run
  // from a value with the same bit 2 that does.
  unsigned usealt = (unsigned(usealt_ctr) >> (4 * tid)) & 15;
  uint16_t state = uint16_t(lfsr);
  uint16_t probe = uint16_t(lfsr) | 0x0100;
  hc::Packet packet;
  if (valid) {
    unsigned usealt_probe = usealt;
    packet = hc::train(block, outcome, recent, state, usealt);
    hc::train(block, outcome, recent, probe, usealt_probe);
  }

  for (unsigned word = 0; word < 5; word++) {
    wr_entry[word] = 0;
    wr_mask[word] = 0;
  }
  *wr_valid = 0;
  for (unsigned table = 0; table < hc::kTageTables; table++) {
    const hc::TageWrite &write = packet.tage[table];
    if (!write.valid) continue;
    *wr_valid |= 1 << table;
    put_bits(wr_entry, 22 * table, 22, write.entry);
    put_bits(wr_mask, 22 * table, 22, write.mask);
  }
  *usealt_next = int(usealt);
  *attempt = valid && probe != (uint16_t(lfsr) | 0x0100);
  *bim_step = !block.snapshot.tage.enabled || block.snapshot.tage.provider == 0;
  *bim_care = valid && (trained(block, outcome, 0) || trained(block, outcome, 1));

  if (count && valid) {
    unsigned before = (unsigned(usealt_ctr) >> (4 * tid)) & 15;
    classify(block, outcome, base, packet, before, usealt, *attempt != 0, unsigned(recent_hit));
  }
}

void updt_seed(int seed) { random_engine.seed(uint64_t(seed) * 0x9E3779B97F4A7C15ull + 1); }

// One random u2 bundle. About a third of the snapshots are drawn field by
// field without regard to the prediction rules, the rest as s2 would have
// built them, so that both the rules and every corner of the inputs are met.
void updt_draw(svBitVecVal *snap, int *valid, int *tid, int *resolved, int *taken,
               int *cut_valid, int *cut_offset, int *cut_incl, int *lfsr, int *usealt_ctr,
               int *recent_hit, svBitVecVal *recent_entry) {
  for (unsigned word = 0; word < kSnapWords; word++) snap[word] = 0;
  for (unsigned word = 0; word < 5; word++) recent_entry[word] = 0;
  bool loose = chance(30);
  *valid = chance(95);
  *tid = int(draw(4));
  unsigned thread = unsigned(*tid);

  // Block slots
  unsigned slots = draw(10) == 0 ? 0 : (chance(45) ? 1 : 2);
  unsigned phys0 = draw(2);
  unsigned offset0 = draw(15);
  unsigned offset1 = offset0 + 1 + draw(15 - offset0);
  hc::u128 entry = 0;
  std::array<unsigned, 2> offsets = {offset0, offset1};
  for (unsigned i = 0; i < 2; i++) {
    hc::Slot slot;
    slot.valid = i < slots;
    slot.offset = offsets[i];
    slot.type = chance(80) ? hc::kCond : 1 + draw(5);
    slot.rvc = draw(2);
    slot.target_bits = uint32_t(random_engine()) & 0xFFFFF;
    entry = hc::put_slot(entry, i ? 1 - phys0 : phys0, slot);
  }
  entry = hc::set_field(entry, hc::kTagLsb, hc::kTagWidth, random_engine());
  entry = hc::set_field(entry, hc::kTidLsb, 2, thread);
  entry = hc::set_field(entry, hc::kValidBit, 1, slots != 0);
  put_bits(snap, kSnHit, 1, slots != 0);
  put_bits(snap, kSnEntry, hc::kEntryWidth, entry);
  put_bits(snap, kSnStart, 47, random_engine());
  for (unsigned i = 0; i < slots; i++) {
    put_bits(snap, kSnSvalid + i, 1, 1);
    put_bits(snap, kSnPhys + i, 1, i ? 1 - phys0 : phys0);
  }
  std::array<unsigned, 2> types = {hc::get_slot(entry, phys0).type, hc::get_slot(entry, 1 - phys0).type};

  // Outcome
  *resolved = int((chance(85) ? 1 : 0) | (chance(85) ? 2 : 0));
  *taken = int(draw(4));
  *cut_valid = chance(30);
  *cut_offset = int(draw(16));
  *cut_incl = draw(2);
  *lfsr = int(random_engine() & 0xFFFF);
  unsigned usealt_ctr_value = unsigned(random_engine() & 0xFFFF);
  unsigned own = chance(20) ? (chance(50) ? 0 : 15) : (chance(50) ? 8 : draw(16));
  usealt_ctr_value = (usealt_ctr_value & ~(15u << (4 * thread))) | (own << (4 * thread));
  *usealt_ctr = int(usealt_ctr_value);

  // Lookup
  bool enabled = chance(92);
  unsigned provider = draw(8);
  unsigned hits = provider ? 1u << (provider - 1) : 0;
  for (unsigned table = 1; table + 1 < provider; table++) {
    if (chance(40)) hits |= 1u << (table - 1);
  }
  unsigned alternate = 0;
  for (unsigned table = 1; table < provider; table++) {
    if ((hits >> (table - 1)) & 1) alternate = table;
  }
  std::array<uint32_t, hc::kTageTables> entries{};
  std::array<unsigned, hc::kTageTables> tags{};
  for (unsigned table = 0; table < hc::kTageTables; table++) {
    unsigned index = unsigned(random_engine() & 0x7FF);
    tags[table] = unsigned(random_engine() & 0xFFF);
    bool hit = (hits >> table) & 1;
    unsigned tag = hit || chance(5) ? tags[table] : (tags[table] ^ (1 + draw(0xFFF)));
    unsigned owner = hit || chance(50) ? thread : draw(4);
    if (loose && chance(20)) tag = tags[table];
    entries[table] = make_entry(draw_counter(), draw_counter(), draw_useful(), tag, owner);
    put_bits(snap, kSnTidx + 11 * table, 11, index);
    put_bits(snap, kSnTtag + 12 * table, 12, tags[table]);
    put_bits(snap, kSnTent + 22 * table, 22, entries[table]);
  }
  put_bits(snap, kSnTageEn, 1, enabled);
  put_bits(snap, kSnThit, 7, hits);
  put_bits(snap, kSnProv, 3, provider);
  put_bits(snap, kSnAlt, 3, alternate);

  // Directions of the conditional block slots
  for (unsigned i = 0; i < slots; i++) {
    if (types[i] != hc::kCond) continue;
    unsigned phys = i ? 1 - phys0 : phys0;
    bool bim_taken = draw(2);
    bool provider_taken, alternate_taken, provider_new, final_taken;
    if (loose) {
      provider_taken = draw(2);
      alternate_taken = draw(2);
      provider_new = provider && draw(2);
      final_taken = draw(2);
      if (!provider) provider_taken = alternate_taken;
    } else {
      uint32_t p = provider ? entries[provider - 1] : 0;
      provider_taken = provider ? hc::tage_ctr(p, phys) >= 4 : bim_taken;
      alternate_taken = alternate ? hc::tage_ctr(entries[alternate - 1], phys) >= 4 : bim_taken;
      unsigned counter = hc::tage_ctr(p, phys);
      provider_new = provider && (counter == 3 || counter == 4) && hc::tage_u(p) == 0;
      if (!provider) {
        final_taken = bim_taken;
      } else if (provider_new && own >= 8) {
        final_taken = alternate_taken;
      } else {
        final_taken = provider_taken;
      }
      if (!provider) alternate_taken = bim_taken;
      if (!enabled) final_taken = bim_taken;
    }
    put_bits(snap, kSnPdir + i, 1, provider_taken);
    put_bits(snap, kSnAdir + i, 1, alternate_taken);
    put_bits(snap, kSnNewp + i, 1, provider_new);
    put_bits(snap, kSnFdir + i, 1, final_taken);
  }

  // Recent records, mostly the snapshot entry with a field or two moved
  unsigned records = 0;
  for (unsigned table = 0; table < hc::kTageTables; table++) {
    if (!chance(25)) continue;
    records |= 1u << table;
    uint32_t record = entries[table];
    switch (draw(5)) {
      case 0:
        record = hc::tage_set_u(record, draw(4));
        break;
      case 1:
        record = hc::tage_set_ctr(record, draw(2), draw_counter());
        break;
      case 2:
        record = make_entry(draw_counter(), draw_counter(), draw_useful(), tags[table] ^ (1 + draw(0xFFF)),
                            draw(4));
        break;
      case 3:
        record = make_entry(draw_counter(), draw_counter(), draw_useful(), tags[table], thread);
        break;
      default:
        record = hc::tage_set_u(record, 0);
        break;
    }
    put_bits(recent_entry, 22 * table, 22, record);
  }
  *recent_hit = int(records);
}

// Events counted so far, and the name of each, for the end-of-run check
int updt_events() { return int(kEvents); }
long long updt_event(int index) { return (long long)events[unsigned(index)]; }
const char *updt_event_name(int index) { return kEventNames[unsigned(index)]; }

}  // extern "C"
