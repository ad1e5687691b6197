// Indirect-target predictor rules shared by the cycle model and the trace runner
#ifndef HC_ITP_RULES_H
#define HC_ITP_RULES_H

#include <array>
#include <cstdint>
#include <deque>

#include "hc_rules.h"

namespace hc {

// Geometry
constexpr unsigned kItpTables = 5;
constexpr unsigned kItpRows = 512;
constexpr unsigned kItpIndexWidth = 9;
constexpr unsigned kItpHandles = 64;
constexpr unsigned kItpPackets = 4;
constexpr unsigned kItpRecent = 4;
constexpr uint16_t kItpLfsrSeed = 0xB5AD;
constexpr unsigned kItpAgePeriodReset = 10;
constexpr uint64_t kItpTargetMask = (uint64_t(1) << 47) - 1;

// Entry layout
constexpr unsigned kItpTagLsb = 47;
constexpr unsigned kItpTidLsb = 59;
constexpr unsigned kItpConfLsb = 61;
constexpr unsigned kItpUBit = 63;
constexpr uint64_t kItpEntryMask = ~uint64_t(0);
constexpr uint64_t kItpUMask = uint64_t(1) << kItpUBit;

// Record layout
constexpr unsigned kItpRecordWidth = 274;
constexpr unsigned kItpRecordWords = 9;
constexpr unsigned kIrEnBit = 0;
constexpr unsigned kIrHitLsb = 1;
constexpr unsigned kIrProvLsb = 6;
constexpr unsigned kIrAltLsb = 9;
constexpr unsigned kIrIdxLsb = 12;
constexpr unsigned kIrTagLsb = 57;
constexpr unsigned kIrConfLsb = 117;
constexpr unsigned kIrULsb = 127;
constexpr unsigned kIrPtgtLsb = 132;
constexpr unsigned kIrAtgtLsb = 179;
constexpr unsigned kIrUsedLsb = 226;
constexpr unsigned kIrIndBit = 273;

// Targets are pc[47:1] throughout, as the tables hold them
struct ItpEntry {
  uint64_t target = 0;
  unsigned tag = 0;
  unsigned tid = 0;
  unsigned conf = 0;
  bool u = false;
};

uint64_t itp_pack(const ItpEntry &entry);
ItpEntry itp_unpack(uint64_t bits);
inline uint64_t itp_target(uint64_t pc) { return (pc >> 1) & kItpTargetMask; }
inline uint64_t itp_pc(uint64_t target) { return (target & kItpTargetMask) << 1; }

// i1 hashes of table j (1 to 5), from the folds of BPU table j+1
unsigned itp_index(uint64_t pc, unsigned tid, unsigned fold, unsigned path, unsigned table);
unsigned itp_tag(uint64_t pc, unsigned fold1, unsigned fold2);

struct ItpLookup {
  unsigned tid = 0;
  bool enabled = false;
  std::array<unsigned, kItpTables> index{};
  std::array<unsigned, kItpTables> tag{};
};

ItpLookup itp_hash(uint64_t pc, unsigned tid, const Folds &folds, unsigned path, bool enabled);

// Per-handle record. The lookup part is filled in i2, used and ind at the allocation.
struct ItpRecord {
  bool enabled = false;
  unsigned hits = 0;
  unsigned provider = 0;
  unsigned alternate = 0;
  std::array<unsigned, kItpTables> index{};
  std::array<unsigned, kItpTables> tag{};
  std::array<unsigned, kItpTables> conf{};
  unsigned u = 0;
  uint64_t provider_target = 0;
  uint64_t alternate_target = 0;
  uint64_t used = 0;
  bool ind = false;

  bool operator==(const ItpRecord &other) const;
  bool operator!=(const ItpRecord &other) const { return !(*this == other); }
};

std::array<uint32_t, kItpRecordWords> itp_record_bits(const ItpRecord &record);
ItpRecord itp_record_from_bits(const std::array<uint32_t, kItpRecordWords> &bits);

// i2: hits, provider, alternate and the predicted target of the entries as read
struct ItpPrediction {
  bool hit = false;
  uint64_t target = 0;
};

ItpRecord itp_select(const ItpLookup &lookup, bool valid, const std::array<uint64_t, kItpTables> &entries,
                     ItpPrediction &prediction);

// Training
struct ItpOutcome {
  bool ind = false;
  bool misp = false;
  uint64_t target = 0;
};

struct ItpWrite {
  bool valid = false;
  unsigned row = 0;
  uint64_t entry = 0;
};

struct ItpPacket {
  std::array<ItpWrite, kItpTables> write{};

  bool empty() const;
};

// Recent-write records of the last four packet writes per table, newest first
class ItpRecent {
 public:
  struct Record {
    unsigned row;
    uint64_t entry;
  };

  void push(const ItpPacket &packet);
  const uint64_t *find(unsigned table, unsigned row) const;
  void clear_u(unsigned table, unsigned row);
  void clear();
  const std::deque<Record> &records(unsigned table) const { return records_[table % kItpTables]; }

 private:
  std::array<std::deque<Record>, kItpTables> records_;
};

struct ItpTraining {
  bool trained = false;
  bool attempt = false;
  bool allocated = false;
  unsigned chosen = 0;
};

// The outcome of a retired block as the BPU exports it
ItpOutcome itp_outcome(const Block &block, const Outcome &outcome);

// t3 of one training of thread tid with a valid record. The LFSR steps once per attempt.
ItpPacket itp_train(const ItpRecord &record, unsigned tid, const ItpOutcome &outcome,
                    const ItpRecent &recent, uint16_t &lfsr, ItpTraining &training);

}  // namespace hc

#endif
