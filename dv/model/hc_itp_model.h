// Cycle model of the indirect-target predictor, stepped once per cycle by the BPU model
#ifndef HC_ITP_MODEL_H
#define HC_ITP_MODEL_H

#include <array>
#include <cstdint>
#include <deque>

#include "hc_itp_rules.h"

namespace hc {

enum ItpSource : unsigned { kItpSourceBuffer = 0, kItpSourceAging, kItpSourceInit };

enum ItpCounter : unsigned {
  kItpCounterOverrides = 12,
  kItpCounterAllocs,
  kItpCounterAllocFail,
  kItpCounterDropped,
  kItpCounterNoRecord,
};
constexpr unsigned kItpCounters = 17;

struct ItpTableWrite {
  bool valid = false;
  unsigned row = 0;
  uint64_t data = 0;
  uint64_t mask = 0;
  unsigned source = 0;
};

// The BPU's side of one cycle. Targets are pc[47:1].
struct ItpInputs {
  bool lookup = false;
  ItpLookup request;
  bool alloc = false;
  unsigned alloc_tid = 0;
  unsigned alloc_handle = 0;
  bool alloc_ind = false;
  bool alloc_ovr = false;
  uint64_t alloc_target = 0;
  bool retire = false;
  unsigned retire_tid = 0;
  unsigned retire_handle = 0;
  bool outcome = false;
  ItpOutcome outcome_value;
  bool age_enable = true;
  unsigned age_period = kItpAgePeriodReset;
};

// What the predictor shows in one cycle
struct ItpCycle {
  bool lookup_valid = false;
  std::array<unsigned, kItpTables> rows{};
  std::array<unsigned, kItpTables> tags{};
  ItpPrediction port;
  bool record = false;
  unsigned record_handle = 0;
  bool record_valid = false;
  ItpRecord record_data;
  bool enqueue = false;
  bool drop = false;
  std::array<ItpTableWrite, kItpTables> writes{};
  bool train = false;
  bool train_record_valid = false;
};

class ItpModel {
 public:
  // itp_hit and itp_target of the current cycle, before step
  ItpPrediction port() const;

  // One whole cycle, after the BPU's s3 has taken port()
  const ItpCycle &step(int64_t now, const ItpInputs &inputs);
  const ItpCycle &cycle() const { return cycle_; }

  // The initialization sweep is checked write by write as the testbench reports it
  unsigned init_rows(unsigned table) const { return init_rows_[table % kItpTables]; }
  bool init_done() const;
  void init_write(unsigned table);

  uint64_t counter(unsigned index) const;
  uint16_t lfsr() const { return lfsr_; }
  uint64_t provider_count(unsigned table) const { return table <= kItpTables ? providers_[table] : 0; }

  // Self-test access
  std::array<std::array<uint64_t, kItpRows>, kItpTables> &tables() { return tables_; }
  ItpRecent &recent() { return recent_; }
  bool aging() const { return age_running_; }
  unsigned age_pointer(unsigned table) const { return age_pointer_[table % kItpTables]; }
  bool sweep_first(unsigned table) const { return sweep_first_[table % kItpTables]; }
  size_t buffered() const { return buffer_.size(); }
  bool record_valid(unsigned handle) const { return record_valid_[handle % kItpHandles]; }
  const ItpRecord &record(unsigned handle) const { return records_[handle % kItpHandles]; }
  uint64_t age_count() const { return age_count_; }

 private:
  struct Lookup {
    bool present = false;
    bool valid = false;
    ItpRecord record;
    ItpPrediction prediction;
  };

  struct Training {
    int64_t due = 0;
    unsigned tid = 0;
    bool valid = false;
    ItpRecord record;
  };

  struct Buffered {
    ItpPacket packet;
    int64_t enqueue_cycle = 0;
    std::array<bool, kItpTables> done{};

    bool finished() const;
  };

  std::array<std::array<uint64_t, kItpRows>, kItpTables> tables_{};
  std::array<unsigned, kItpTables> init_rows_{};

  Lookup i2_;
  Lookup i3_;

  std::array<ItpRecord, kItpHandles> records_{};
  std::array<bool, kItpHandles> record_valid_{};
  std::deque<Training> trainings_;

  bool staged_ = false;
  int64_t staged_due_ = 0;
  ItpPacket staged_packet_;
  std::deque<Buffered> buffer_;
  ItpRecent recent_;
  uint16_t lfsr_ = kItpLfsrSeed;

  // Port priority of each table, set when the sweep wins the next meeting
  std::array<bool, kItpTables> sweep_first_{};

  uint64_t age_count_ = 0;
  bool age_running_ = false;
  int64_t age_start_ = 0;
  std::array<unsigned, kItpTables> age_pointer_{};

  std::array<uint64_t, kThreads> ind_{};
  std::array<uint64_t, kThreads> misp_{};
  std::array<uint64_t, kThreads> used_{};
  uint64_t overrides_ = 0;
  uint64_t allocs_ = 0;
  uint64_t alloc_fail_ = 0;
  uint64_t dropped_ = 0;
  uint64_t no_record_ = 0;
  std::array<uint64_t, kItpTables + 1> providers_{};

  ItpCycle cycle_;
};

}  // namespace hc

#endif
