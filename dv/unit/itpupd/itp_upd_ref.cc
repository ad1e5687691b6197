// hc_itp_upd unit reference: the training rules, write buffer and sweeps of
// the indirect-target predictor specification, one call per clock cycle
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>

#include "svdpi.h"

namespace {

constexpr int kTables = 5;
constexpr int kRows = 512;
constexpr int kRecent = 4;
constexpr int kPackets = 4;
constexpr uint16_t kLfsrSeed = 0xB5AD;
constexpr uint16_t kLfsrTaps = 0xB400;
constexpr uint64_t kTargetMask = (uint64_t(1) << 47) - 1;
constexpr uint64_t kUsefulBit = uint64_t(1) << 63;

// Record layout (section Records)
constexpr unsigned kEn = 0, kProv = 6, kAlt = 9, kIdx = 12, kTag = 57, kConf = 117, kU = 127,
                   kPtgt = 132, kAtgt = 179, kUsed = 226;

uint64_t get_bits(const svBitVecVal *vector, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    if ((vector[position / 32] >> (position % 32)) & 1) value |= uint64_t(1) << bit;
  }
  return value;
}

// Entry fields (section Tables and entries)
struct Entry {
  uint64_t target = 0;
  unsigned tag = 0;
  unsigned tid = 0;
  unsigned conf = 0;
  unsigned useful = 0;

  uint64_t pack() const {
    return (target & kTargetMask) | (uint64_t(tag & 0xFFF) << 47) | (uint64_t(tid & 3) << 59) |
           (uint64_t(conf & 3) << 61) | (uint64_t(useful & 1) << 63);
  }
  static Entry unpack(uint64_t bits) {
    Entry entry;
    entry.target = bits & kTargetMask;
    entry.tag = unsigned(bits >> 47) & 0xFFF;
    entry.tid = unsigned(bits >> 59) & 3;
    entry.conf = unsigned(bits >> 61) & 3;
    entry.useful = unsigned(bits >> 63) & 1;
    return entry;
  }
};

struct Write {
  bool valid = false;
  unsigned row = 0;
  uint64_t entry = 0;
};

using Packet = std::array<Write, kTables>;

bool any_write(const Packet &packet) {
  for (const Write &write : packet)
    if (write.valid) return true;
  return false;
}

struct RecentRecord {
  unsigned row;
  uint64_t entry;
};

// Events counted for the directed tests
enum Event {
  kConfUp,
  kConfSaturated,
  kConfDown,
  kTargetReplaced,
  kUsefulSet,
  kUsefulCleared,
  kProviderStale,
  kAllocNone,
  kAllocOnly,
  kAllocLowestOfTwo,
  kAllocSecond,
  kNoAttemptTop,
  kNoAttemptProviderRight,
  kBaseFromRecent,
  kRecentOverridesRecord,
  kRecentCleared,
  kClearWithPush,
  kClearBesidePush,
  kEnqueue,
  kDrop,
  kDropWhileLeaving,
  kMeetBufferWins,
  kMeetSweepWins,
  kAgingStart,
  kAgingEnd,
  kAgingTriggerIgnored,
  kInitEnd,
  kNoRecord,
  kEnableClear,
  kTwoWritePacket,
  kEventCount
};

const char *const kEventNames[kEventCount] = {
    "conf_up",        "conf_saturated",   "conf_down",          "target_replaced",
    "useful_set",     "useful_cleared",   "provider_stale",     "alloc_none",
    "alloc_only",     "alloc_lowest_of_two", "alloc_second",    "no_attempt_top",
    "no_attempt_provider_right", "base_from_recent", "recent_overrides_record", "recent_cleared",
    "clear_with_push", "clear_beside_push", "enqueue",         "drop",               "drop_while_leaving",
    "meet_buffer_wins", "meet_sweep_wins", "aging_start",       "aging_end",
    "aging_trigger_ignored", "init_end",  "no_record",          "enable_clear",
    "two_write_packet"};

struct Model {
  bool init_active = true;
  unsigned init_row = 0;
  uint16_t lfsr = kLfsrSeed;
  std::array<std::deque<RecentRecord>, kTables> recent;
  Packet stage_t4{};
  std::deque<Packet> buffer;
  std::array<bool, kTables> sweep_priority{};
  uint64_t age_count = 0;
  bool aging = false;
  std::array<unsigned, kTables> age_pointer{};
  std::array<bool, kTables> age_done{};
  std::array<uint64_t, kEventCount> events{};
  long cycle = 0;
  bool debug = false;
};

Model model;
int mismatches = 0;

void note(Event event) { model.events[event]++; }

void mismatch(const std::string &what, uint64_t got, uint64_t expected) {
  mismatches++;
  if (mismatches <= 20)
    std::printf("ERROR cycle %ld: %s is %llx, expected %llx\n", model.cycle, what.c_str(),
                (unsigned long long)got, (unsigned long long)expected);
}

void check(const std::string &what, uint64_t got, uint64_t expected) {
  if (got != expected) mismatch(what, got, expected);
}

// Result of t3 for one training
struct Training {
  Packet packet{};
  bool valid = false;
  bool no_record = false;
  bool attempt = false;
  bool found = false;
};

Training train(unsigned tid, bool rec_valid, const svBitVecVal *record, bool ind, bool misp,
               uint64_t outcome_target) {
  Training result;
  result.valid = true;
  if (!rec_valid) {
    result.no_record = true;
    note(kNoRecord);
    return result;
  }
  if (!ind) return result;
  if (!get_bits(record, kEn, 1)) {
    note(kEnableClear);
    return result;
  }

  unsigned provider = unsigned(get_bits(record, kProv, 3));
  unsigned alternate = unsigned(get_bits(record, kAlt, 3));
  uint64_t provider_target = get_bits(record, kPtgt, 47);
  uint64_t alternate_target = get_bits(record, kAtgt, 47);
  uint64_t actual = misp ? outcome_target : get_bits(record, kUsed, 47);

  // Base entries, tables numbered 1 to 5
  std::array<Entry, kTables + 1> base;
  std::array<unsigned, kTables + 1> row{};
  std::array<unsigned, kTables + 1> tag{};
  for (int number = 1; number <= kTables; number++) {
    int index = number - 1;
    row[number] = unsigned(get_bits(record, kIdx + 9 * index, 9));
    tag[number] = unsigned(get_bits(record, kTag + 12 * index, 12));
    Entry seen;
    seen.target = number == int(provider)    ? provider_target
                  : number == int(alternate) ? alternate_target
                                             : 0;
    seen.tag = tag[number];
    seen.tid = tid;
    seen.conf = unsigned(get_bits(record, kConf + 2 * index, 2));
    seen.useful = unsigned(get_bits(record, kU + index, 1));
    base[number] = seen;
    for (const RecentRecord &held : model.recent[index]) {
      if (held.row == row[number]) {
        base[number] = Entry::unpack(held.entry);
        note(kBaseFromRecent);
        if (held.entry != seen.pack()) note(kRecentOverridesRecord);
        break;
      }
    }
  }

  // Provider update
  if (provider >= 1 && provider <= kTables) {
    Entry old_entry = base[provider];
    if (old_entry.tag == tag[provider] && old_entry.tid == tid && old_entry.target != 0) {
      Entry entry = old_entry;
      if (old_entry.target == actual) {
        if (entry.conf < 3) {
          entry.conf++;
          note(kConfUp);
        } else {
          note(kConfSaturated);
        }
      } else if (entry.conf > 0) {
        entry.conf--;
        note(kConfDown);
      } else {
        entry.target = actual;
        note(kTargetReplaced);
      }
      bool alternate_exists = alternate != 0;
      if (provider_target == actual && (!alternate_exists || alternate_target != actual)) {
        entry.useful = 1;
        note(kUsefulSet);
      } else if (provider_target != actual && alternate_exists && alternate_target == actual) {
        entry.useful = 0;
        note(kUsefulCleared);
      }
      if (entry.pack() != old_entry.pack()) {
        Write &write = result.packet[provider - 1];
        write.valid = true;
        write.row = row[provider];
        write.entry = entry.pack();
      }
    } else {
      note(kProviderStale);
    }
  }

  // Allocation
  if (misp) {
    if (provider >= kTables) {
      note(kNoAttemptTop);
    } else if (provider != 0 && provider_target == actual) {
      note(kNoAttemptProviderRight);
    } else {
      result.attempt = true;
      int first = 0, second = 0;
      for (int number = int(provider) + 1; number <= kTables; number++) {
        if (base[number].useful) continue;
        if (!first) first = number;
        else if (!second) second = number;
      }
      int chosen = (second && (model.lfsr & 1)) ? second : first;
      if (!first) note(kAllocNone);
      else if (!second) note(kAllocOnly);
      else note(chosen == second ? kAllocSecond : kAllocLowestOfTwo);
      if (chosen) {
        result.found = true;
        Entry entry;
        entry.target = actual;
        entry.tag = tag[chosen];
        entry.tid = tid;
        Write &write = result.packet[chosen - 1];
        write.valid = true;
        write.row = row[chosen];
        write.entry = entry.pack();
      }
    }
  }
  int writes = 0;
  for (const Write &write : result.packet) writes += write.valid;
  if (writes > 1) note(kTwoWritePacket);
  return result;
}

}  // namespace

extern "C" {

void itp_ref_reset() {
  std::array<uint64_t, kEventCount> events = model.events;
  bool debug = model.debug;
  long cycle = model.cycle;
  model = Model();
  model.events = events;
  model.debug = debug;
  model.cycle = cycle;
}

void itp_ref_debug(int on) { model.debug = on != 0; }
int itp_ref_mismatches() { return mismatches; }
int itp_ref_events() { return kEventCount; }
const char *itp_ref_event_name(int index) { return kEventNames[index]; }
long long itp_ref_event(int index) { return (long long)model.events[index]; }
int itp_ref_buffer_size() { return int(model.buffer.size()); }

// A recent-write record of a table holds the row
int itp_ref_recent_hit(int table_number, int row) {
  for (const RecentRecord &held : model.recent[table_number - 1])
    if (int(held.row) == row) return 1;
  return 0;
}

// One clock cycle with the internal reset released. The inputs are those of
// the cycle and the outputs those of the DUT before the edge. Returns the
// mismatches of the cycle.
int itp_ref_cycle(int train_valid, int train_tid, int rec_valid, const svBitVecVal *record,
                  int oc_valid, int oc_ind, int oc_misp, long long oc_target, int age_en,
                  int age_period, int wr_en, const svBitVecVal *wr_row,
                  const svBitVecVal *wr_data, const svBitVecVal *wr_mask, int wr_age, int wr_init,
                  int init_busy, int age_busy, int lfsr, int stat_valid, int stat_tid,
                  int stat_ind, int stat_misp, int stat_no_record, int stat_alloc,
                  int stat_alloc_fail, int pkt_enqueue, int pkt_drop) {
  int before = mismatches;
  model.cycle++;

  // Write ports
  std::array<bool, kTables> buffer_go{};
  std::array<bool, kTables> age_go{};
  std::array<bool, kTables> meet{};
  unsigned expected_en = 0, expected_age = 0;
  for (int index = 0; index < kTables; index++) {
    uint64_t row = 0, data = 0, mask = 0;
    bool enable = false;
    if (model.init_active) {
      enable = true;
      row = model.init_row;
      mask = ~uint64_t(0);
    } else {
      bool buffer_wants = !model.buffer.empty() && model.buffer.front()[index].valid;
      bool sweep_wants = model.aging && !model.age_done[index];
      meet[index] = buffer_wants && sweep_wants;
      if (meet[index]) {
        if (model.sweep_priority[index]) {
          age_go[index] = true;
          note(kMeetSweepWins);
        } else {
          buffer_go[index] = true;
          note(kMeetBufferWins);
        }
      } else {
        buffer_go[index] = buffer_wants;
        age_go[index] = sweep_wants;
      }
      if (buffer_go[index]) {
        const Write &write = model.buffer.front()[index];
        enable = true;
        row = write.row;
        data = write.entry;
        mask = ~uint64_t(0);
      } else if (age_go[index]) {
        enable = true;
        row = model.age_pointer[index];
        mask = kUsefulBit;
      }
    }
    expected_en |= unsigned(enable) << index;
    expected_age |= unsigned(age_go[index]) << index;
    if (enable && (wr_en >> index & 1)) {
      std::string name = "T" + std::to_string(index + 1) + " write ";
      check(name + "row", get_bits(wr_row, 9 * index, 9), row);
      check(name + "data", get_bits(wr_data, 64 * index, 64), data);
      check(name + "mask", get_bits(wr_mask, 64 * index, 64), mask);
    }
  }
  check("wr_en", unsigned(wr_en), expected_en);
  check("wr_age", unsigned(wr_age), expected_age);
  check("wr_init", unsigned(wr_init), model.init_active);
  check("init_busy", unsigned(init_busy), model.init_active);
  check("age_busy", unsigned(age_busy), model.aging);
  check("lfsr", unsigned(lfsr), model.lfsr);

  // t4
  bool packet_t4 = any_write(model.stage_t4);
  bool full = model.buffer.size() == kPackets;
  check("pkt_enqueue_t4", unsigned(pkt_enqueue), packet_t4 && !full);
  check("pkt_drop_t4", unsigned(pkt_drop), packet_t4 && full);

  // t3
  Training training;
  bool trains = train_valid && oc_valid;
  if (trains)
    training = train(unsigned(train_tid), rec_valid != 0, record, oc_ind != 0, oc_misp != 0,
                     uint64_t(oc_target) & kTargetMask);
  check("stat_valid_t3", unsigned(stat_valid), trains);
  if (trains) check("stat_tid_t3", unsigned(stat_tid), unsigned(train_tid));
  check("stat_ind_t3", unsigned(stat_ind), trains && oc_ind);
  check("stat_misp_t3", unsigned(stat_misp), trains && oc_misp);
  check("stat_no_record_t3", unsigned(stat_no_record), training.no_record);
  check("stat_alloc_t3", unsigned(stat_alloc), training.attempt && training.found);
  check("stat_alloc_fail_t3", unsigned(stat_alloc_fail), training.attempt && !training.found);

  // Recent-write records: clear held records of swept rows, then push
  for (int index = 0; index < kTables; index++) {
    if (!age_go[index]) continue;
    for (RecentRecord &held : model.recent[index]) {
      if (held.row == model.age_pointer[index] && (held.entry & kUsefulBit)) {
        held.entry &= ~kUsefulBit;
        note(kRecentCleared);
        if (training.packet[index].valid)
          note(training.packet[index].row == held.row ? kClearWithPush : kClearBesidePush);
      }
    }
  }
  for (int index = 0; index < kTables; index++) {
    const Write &write = training.packet[index];
    if (!write.valid) continue;
    model.recent[index].push_front({write.row, write.entry});
    if (model.recent[index].size() > kRecent) model.recent[index].pop_back();
  }

  // Write buffer
  bool leaving = false;
  if (!model.buffer.empty()) {
    Packet &head = model.buffer.front();
    bool left = false;
    for (int index = 0; index < kTables; index++) {
      if (buffer_go[index]) head[index].valid = false;
    }
    left = !any_write(head);
    if (left) {
      model.buffer.pop_front();
      leaving = true;
    }
  }
  if (packet_t4) {
    if (full) {
      note(kDrop);
      if (leaving) note(kDropWhileLeaving);
    } else {
      note(kEnqueue);
      model.buffer.push_back(model.stage_t4);
    }
  }
  model.stage_t4 = training.packet;
  for (int index = 0; index < kTables; index++)
    if (meet[index]) model.sweep_priority[index] = !model.sweep_priority[index];

  // LFSR
  if (training.attempt)
    model.lfsr = uint16_t((model.lfsr >> 1) ^ ((model.lfsr & 1) ? kLfsrTaps : 0));

  // Aging sweep rows
  bool was_aging = model.aging;
  if (model.aging) {
    bool all_done = true;
    for (int index = 0; index < kTables; index++) {
      if (age_go[index]) {
        if (model.age_pointer[index] == kRows - 1) model.age_done[index] = true;
        model.age_pointer[index] = (model.age_pointer[index] + 1) % kRows;
      }
      all_done = all_done && model.age_done[index];
    }
    if (all_done) {
      model.aging = false;
      note(kAgingEnd);
    }
  }

  // Aging count
  if (age_en && trains && oc_ind) {
    model.age_count++;
    if (model.age_count >= (uint64_t(1) << unsigned(age_period))) {
      model.age_count = 0;
      if (was_aging || model.init_active) {
        note(kAgingTriggerIgnored);
      } else {
        model.aging = true;
        model.age_pointer.fill(0);
        model.age_done.fill(false);
        note(kAgingStart);
      }
    }
  }

  // Initialization sweep
  if (model.init_active) {
    model.init_row++;
    if (model.init_row == kRows) {
      model.init_active = false;
      note(kInitEnd);
    }
  }

  if (model.debug)
    std::printf("ref %ld: buffer %zu aging %d lfsr %04x count %llu\n", model.cycle,
                model.buffer.size(), model.aging, model.lfsr,
                (unsigned long long)model.age_count);
  return mismatches - before;
}

}  // extern "C"
