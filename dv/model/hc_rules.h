// Prediction, history and training rules shared by the checker and the trace runner
#ifndef HC_RULES_H
#define HC_RULES_H

#include <array>
#include <bitset>
#include <cstdint>
#include <deque>

namespace hc {

using u128 = unsigned __int128;

// Geometry
constexpr unsigned kThreads = 4;
constexpr unsigned kBtbWays = 4;
constexpr unsigned kBtbSets = 1024;
constexpr unsigned kBimRows = 512;
constexpr unsigned kSweepRows = 1024;
constexpr unsigned kFtqEntries = 64;
constexpr unsigned kFtqThreadMax = 32;
constexpr unsigned kFtqReserved = 8;
constexpr unsigned kWbufPackets = 4;
constexpr unsigned kRecentRows = 8;
constexpr unsigned kGhrBits = 1024;
constexpr unsigned kPathMask = 0xFFFF;
constexpr unsigned kRasDepth = 16;
constexpr uint16_t kLfsrSeed = 0xACE1;
constexpr uint16_t kLfsrTaps = 0xB400;
constexpr uint64_t kVaddrMask = (uint64_t(1) << 48) - 1;
constexpr unsigned kLastOffset = 15;

// Branch types and flush kinds
enum BranchType : unsigned { kCond = 0, kJump, kCall, kReturn, kIndirect, kIndirectCall };
enum FlushKind : unsigned { kMispredict = 0, kReplay, kRestart, kNotBranch };

// Slot and entry layout
constexpr unsigned kSlotWidth = 31;
constexpr unsigned kSlotTargetLsb = 0;
constexpr unsigned kSlotTargetWidth = 20;
constexpr unsigned kSlotDeltaLsb = 20;
constexpr unsigned kSlotRvcBit = 22;
constexpr unsigned kSlotTypeLsb = 23;
constexpr unsigned kSlotOffsetLsb = 26;
constexpr unsigned kSlotValidBit = 30;
constexpr unsigned kSlotRewriteWidth = 26;  // type, compressed flag, delta and target
constexpr unsigned kDeltaFar = 2;           // indirect target out of reach, next window in s1
constexpr unsigned kTagLsb = 62;
constexpr unsigned kTagWidth = 12;
constexpr unsigned kTidLsb = 74;
constexpr unsigned kValidBit = 76;
constexpr unsigned kEntryWidth = 77;
constexpr uint64_t kBimInitRow = 0x5555555555555555ull;
constexpr unsigned kCounterNew = 2;

// Tagged tables
constexpr unsigned kTageTables = 7;
constexpr unsigned kTageRows = 1024;
constexpr unsigned kTageIndexWidth = 11;
constexpr unsigned kTageTagWidth = 12;
constexpr unsigned kTageEntryWidth = 22;
constexpr unsigned kTageCtr0Lsb = 0;
constexpr unsigned kTageCtr1Lsb = 3;
constexpr unsigned kTageULsb = 6;
constexpr unsigned kTageTagLsb = 8;
constexpr unsigned kTageTidLsb = 20;
constexpr uint32_t kTageEntryMask = (1u << kTageEntryWidth) - 1;
constexpr uint32_t kTageEntryInit = 0x1B;
constexpr uint64_t kTageRowInit = (uint64_t(kTageEntryInit) << kTageEntryWidth) | kTageEntryInit;
constexpr uint64_t kTageRowMask = (uint64_t(1) << (2 * kTageEntryWidth)) - 1;
constexpr std::array<unsigned, kTageTables> kHistoryLength = {5, 11, 25, 57, 127, 285, 640};
constexpr unsigned kFoldIndexWidth = 11;
constexpr unsigned kFoldTag1Width = 12;
constexpr unsigned kFoldTag2Width = 11;
constexpr unsigned kUseAltReset = 8;
constexpr unsigned kUseAltMax = 15;
constexpr unsigned kWaitLimit = 4;
constexpr unsigned kAgePeriodReset = 18;

inline u128 field_mask(unsigned lsb, unsigned width) {
  return ((u128(1) << width) - 1) << lsb;
}
inline uint64_t get_field(u128 value, unsigned lsb, unsigned width) {
  return uint64_t((value >> lsb) & ((u128(1) << width) - 1));
}
inline u128 set_field(u128 value, unsigned lsb, unsigned width, uint64_t field) {
  return (value & ~field_mask(lsb, width)) | ((u128(field) << lsb) & field_mask(lsb, width));
}
const u128 kEntryMask = field_mask(0, kEntryWidth);

struct Slot {
  bool valid = false;
  unsigned offset = 0;
  unsigned type = 0;
  bool rvc = false;
  unsigned delta = 0;
  uint32_t target_bits = 0;  // target[20:1]
};

Slot get_slot(u128 entry, unsigned index);
u128 put_slot(u128 entry, unsigned index, const Slot &slot);
inline unsigned slot_lsb(unsigned index) { return index * kSlotWidth; }
inline bool entry_valid(u128 entry) { return get_field(entry, kValidBit, 1) != 0; }
inline unsigned entry_tid(u128 entry) { return unsigned(get_field(entry, kTidLsb, 2)); }
inline unsigned entry_tag(u128 entry) { return unsigned(get_field(entry, kTagLsb, kTagWidth)); }

// Hashes and address arithmetic
unsigned btb_set(uint64_t pc, unsigned tid);
unsigned btb_tag(uint64_t pc);
unsigned bim_index(uint64_t pc, unsigned tid);
inline unsigned bim_row(unsigned index) { return index >> 4; }
inline unsigned pc_offset(uint64_t pc) { return unsigned(pc >> 1) & 15; }
uint64_t next_window(uint64_t pc);
uint64_t window_pc(uint64_t pc, unsigned offset);
uint64_t rebuild_target(uint64_t pc, const Slot &slot);
bool storable_delta(uint64_t target, uint64_t pc, unsigned &delta);
uint16_t lfsr_next(uint16_t lfsr);
unsigned counter_step(unsigned counter, bool taken);
unsigned saturating_step(unsigned counter, bool up, unsigned max);

// Tagged entry fields
inline unsigned tage_ctr(uint32_t entry, unsigned phys) {
  return (entry >> (phys ? kTageCtr1Lsb : kTageCtr0Lsb)) & 7;
}
inline unsigned tage_u(uint32_t entry) { return (entry >> kTageULsb) & 3; }
inline unsigned tage_tag(uint32_t entry) { return (entry >> kTageTagLsb) & 0xFFF; }
inline unsigned tage_tid(uint32_t entry) { return (entry >> kTageTidLsb) & 3; }
uint32_t tage_set_ctr(uint32_t entry, unsigned phys, unsigned value);
uint32_t tage_set_u(uint32_t entry, unsigned value);
uint32_t tage_new_entry(unsigned tag, unsigned tid, unsigned phys, bool taken);

// Tables, initialized to their post-sweep values
struct Tables {
  std::array<std::array<u128, kBtbSets>, kBtbWays> btb;
  std::array<uint64_t, kBimRows> bim;
  std::array<std::array<uint64_t, kTageRows>, kTageTables> tage;

  Tables();
  unsigned bim_entry(unsigned index) const;
  uint32_t tage_entry(unsigned table, unsigned index) const;
};

// Folded histories of one thread, table i at position i-1
struct Folds {
  std::array<unsigned, kTageTables> index{};
  std::array<unsigned, kTageTables> tag1{};
  std::array<unsigned, kTageTables> tag2{};

  bool operator==(const Folds &other) const {
    return index == other.index && tag1 == other.tag1 && tag2 == other.tag2;
  }
  bool operator!=(const Folds &other) const { return !(*this == other); }
};

unsigned fold_push(unsigned fold, unsigned width, unsigned length, bool in, bool out);

// Fast prediction
struct BlockSlot {
  unsigned offset = 0;
  unsigned type = 0;
  bool rvc = false;
  bool taken = false;
  unsigned phys = 0;
};

// A slot in the window before the block is cut at its end
struct WindowSlot {
  unsigned offset = 0;
  unsigned type = 0;
  bool rvc = false;
  unsigned phys = 0;
  uint64_t target = 0;
  bool bim_taken = false;
};

// Tagged part of the snapshot. Directions are per block slot.
struct TageSnapshot {
  bool enabled = false;
  std::array<unsigned, kTageTables> index{};
  std::array<unsigned, kTageTables> tag{};
  std::array<uint32_t, kTageTables> entry{};
  unsigned hits = 0;
  unsigned provider = 0;
  unsigned alternate = 0;
  std::array<bool, 2> provider_taken{};
  std::array<bool, 2> alternate_taken{};
  std::array<bool, 2> provider_new{};
  std::array<bool, 2> final_taken{};

  unsigned row(unsigned table) const { return index[table] >> 1; }
};

struct Snapshot {
  bool hit = false;
  unsigned way = 0;
  unsigned valids = 0;
  u128 entry = 0;
  unsigned bim_entry = 0;
  TageSnapshot tage;
};

struct Block {
  unsigned tid = 0;
  uint64_t start_pc = 0;
  unsigned end_offset = kLastOffset;
  bool taken = false;
  uint64_t next_pc = 0;
  unsigned slots = 0;
  std::array<BlockSlot, 2> slot{};
  unsigned window_slots = 0;
  std::array<WindowSlot, 2> window{};
  Snapshot snapshot;
};

// The final block is taken at an indirect jump or call
inline bool ends_indirect(const Block &block) {
  if (!block.taken || block.slots == 0) return false;
  unsigned type = block.slot[block.slots - 1].type;
  return type == kIndirect || type == kIndirectCall;
}

// Speculative return stack of one thread
struct ReturnStack {
  std::array<uint64_t, kRasDepth> entries{};
  unsigned ptr = 0;

  uint64_t top() const { return entries[ptr]; }
  void push(uint64_t address);
  void pop();
};

// A return takes its next PC from the stack top only when a stack is passed
// in, which is how CTRL.RAS_EN reaches the prediction.
Block predict(const Tables &tables, unsigned tid, uint64_t pc, bool enabled,
              const ReturnStack *stack = nullptr);

// Speculative history. A push updates the folds in place.
struct History {
  std::bitset<kGhrBits> bits;
  unsigned head = 0;
  unsigned path = 0;
  Folds folds;

  bool newest(unsigned age) const { return bits[(head + kGhrBits - 1 - age) % kGhrBits]; }
  void push(bool taken);
  void shift_path(uint64_t branch_pc);
};

unsigned fresh_fold(const History &history, unsigned width, unsigned length);
Folds fresh_folds(const History &history);

struct Checkpoint {
  unsigned head = 0;
  unsigned path = 0;
  unsigned ras_ptr = 0;
  uint64_t ras_top = 0;
  Folds folds;
};

// Tagged lookup: hashes from the pre-block folds (s1), the entries as read,
// then provider, alternate and the final block (s2). tage_final returns
// whether the final block overrides the fast one.
unsigned tage_index(uint64_t pc, unsigned tid, unsigned fold, unsigned path, unsigned table);
unsigned tage_tag_hash(uint64_t pc, unsigned fold1, unsigned fold2);
void tage_hash(Block &block, const Folds &folds, unsigned path, bool enabled);
void tage_read(Block &block, const Tables &tables);
bool tage_final(Block &block, unsigned usealt);

// Fast prediction, tagged read and s2 in one step, for immediate-update runs
Block predict_final(const Tables &tables, unsigned tid, uint64_t pc, bool enabled,
                    const ReturnStack *stack, const History &history, bool tage_enabled,
                    unsigned usealt);

struct FlushRecord {
  bool valid = false;
  unsigned kind = 0;
  unsigned offset = 0;
  unsigned type = 0;
  bool rvc = false;
  bool taken = false;
  uint64_t pc = 0;
};

Checkpoint push_block(History &history, const Block &block);
void repair(History &history, const Checkpoint &checkpoint, const Block &block,
            const FlushRecord &flush);

// Stack operation of a block in s1 and its repair on flush
uint64_t return_address(uint64_t branch_pc, bool rvc);
void stack_block(ReturnStack &stack, const Block &block, Checkpoint &checkpoint);
void repair_stack(ReturnStack &stack, const Checkpoint &checkpoint, const Block &block,
                  const FlushRecord &flush);

// Outcome of a block as training sees it
struct Cut {
  bool valid = false;
  unsigned offset = 0;
  bool inclusive = false;

  bool covers(unsigned offset) const;
};

struct Outcome {
  std::array<bool, 2> resolved{};
  std::array<bool, 2> taken{};
  Cut cut;
  FlushRecord record;
};

// Training packet
struct BtbWrite {
  bool valid = false;
  unsigned way = 0;
  unsigned set = 0;
  u128 data = 0;  // the whole entry after the write
  u128 mask = 0;
};

struct BimWrite {
  bool valid = false;
  unsigned index = 0;
  unsigned entry = 0;  // the whole 4-bit entry after the write
  unsigned mask = 0;   // entry bits written

  unsigned row() const { return bim_row(index); }
  uint64_t row_data() const { return uint64_t(entry) << (4 * (index & 15)); }
  uint64_t row_mask() const { return uint64_t(mask) << (4 * (index & 15)); }
};

struct TageWrite {
  bool valid = false;
  unsigned index = 0;   // 11-bit index, row index >> 1
  uint32_t entry = 0;   // the whole entry after the write
  uint32_t mask = 0;    // entry bits written

  unsigned row() const { return index >> 1; }
  unsigned shift() const { return (index & 1) * kTageEntryWidth; }
  uint64_t row_data() const { return uint64_t(entry) << shift(); }
  uint64_t row_mask() const { return uint64_t(mask) << shift(); }
};

struct Packet {
  BtbWrite btb;
  BimWrite bim;
  std::array<TageWrite, kTageTables> tage{};

  bool empty() const;
};

u128 btb_compare_mask(const BtbWrite &write);

class RecentRows {
 public:
  void accept(const Packet &packet, int64_t cycle = 0);
  const u128 *btb(unsigned set, unsigned way) const;
  const unsigned *bim(unsigned index) const;
  const uint32_t *tage(unsigned table, unsigned index) const;

  // Aging write of one row: records accepted before the given cycle lose the column bit
  void clear_column(unsigned table, unsigned row, unsigned column, int64_t before);

 private:
  struct BtbRecord {
    unsigned set;
    unsigned way;
    u128 entry;
  };
  struct BimRecord {
    unsigned index;
    unsigned entry;
  };
  struct TageRecord {
    unsigned index;
    uint32_t entry;
    int64_t cycle;
  };
  std::deque<BtbRecord> btb_records_;
  std::deque<BimRecord> bim_records_;
  std::array<std::deque<TageRecord>, kTageTables> tage_records_;
};

// Training of one retired block in u2. The LFSR advances at most once and
// usealt is the thread's use-alternate counter.
Packet train(const Block &block, const Outcome &outcome, const RecentRows &recent,
             uint16_t &lfsr, unsigned &usealt);
Packet train(const Block &block, const Outcome &outcome, const RecentRows &recent,
             uint16_t &lfsr);
void apply(Tables &tables, const Packet &packet);
void age_rows(Tables &tables, unsigned column);

// Statistics
struct ThreadStats {
  uint64_t retired = 0;
  uint64_t cond = 0;
  uint64_t mispredicted = 0;
};

void count_retire(ThreadStats &stats, const Block &block, const Outcome &outcome,
                  unsigned count);
unsigned retired_cond(const Block &block, const Outcome &outcome);

}  // namespace hc

#endif
