// Cycle-ordered reference model of Hogchoker-BPU, fed with the testbench's events
#ifndef HC_MODEL_H
#define HC_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>

#include "hc_rules.h"

namespace hc {

struct FetchEvent {
  unsigned tid = 0;
  unsigned handle = 0;
  uint64_t start_pc = 0;
  unsigned end_offset = 0;
  bool taken = false;
  uint64_t next_pc = 0;
  unsigned slot_valid = 0;
  unsigned slot_offset = 0;
  unsigned slot_type = 0;
  unsigned slot_taken = 0;
};

struct ResolveEvent {
  unsigned tid = 0;
  unsigned handle = 0;
  unsigned offset = 0;
  bool taken = false;
};

struct FlushEvent {
  unsigned tid = 0;
  unsigned handle = 0;
  FlushRecord record;
};

enum Counter : unsigned { kCounterDropped = 12, kCounterOverrides = 13, kCounterProtoErr = 14 };
constexpr unsigned kCounters = 15;
constexpr unsigned kErrHandle = 1u << 1;
constexpr unsigned kErrOrder = 1u << 2;
constexpr unsigned kCtrlPredEn = 1u << 0;
constexpr unsigned kCtrlRasEn = 1u << 2;

class Model {
 public:
  Model();

  void reset();
  int cycle(int64_t number);
  int ctrl_write(unsigned ctrl);
  int grant(unsigned tid, uint64_t pc);
  int alloc(unsigned tid, unsigned handle);
  int fetch(const FetchEvent &event);
  int packet(bool enqueued, bool dropped);
  int btb_write(unsigned way_enable, unsigned row, u128 data, u128 mask, bool sweep);
  int bim_write(unsigned row, uint64_t data, uint64_t mask, bool sweep);
  int resolve(const ResolveEvent &event);
  int flush(const FlushEvent &event);
  int retire(unsigned tid, unsigned handle, unsigned count);
  int end_cycle();

  uint64_t counter(unsigned index) const;
  unsigned status_errors() const { return errors_; }
  void clear_errors(unsigned w1c) { errors_ &= ~w1c; }

  // The selftest turns printing off and reads the last line instead
  bool echo = true;
  std::string last_mismatch;

  bool sweep_done() const;
  const Tables &tables() const { return tables_; }

  // The self-test preloads BTB entries and watches the stacks through these
  Tables &tables() { return tables_; }
  const ReturnStack &stack(unsigned tid) const { return threads_[tid % kThreads].stack; }

 private:
  struct InFlight {
    Block block;
    Checkpoint checkpoint;
    int64_t grant_cycle = 0;
  };

  struct Entry {
    bool held = false;
    unsigned tid = 0;
    Block block;
    Checkpoint checkpoint;
    bool fetched = false;
    int64_t alloc_cycle = 0;
    int64_t free_from = 0;
    Outcome outcome;
  };

  struct Thread {
    bool active = false;
    uint64_t next_pc = 0;
    History history;
    ReturnStack stack;
    std::deque<InFlight> in_flight;
    std::deque<unsigned> ring;
    int64_t blocked_cycle = -1;
    ThreadStats stats;
  };

  struct TrainJob {
    Block block;
    Outcome outcome;
    int64_t due = 0;
  };

  struct Buffered {
    Packet packet;
    int64_t enqueue_cycle = 0;
    bool btb_done = false;
    bool bim_done = false;
  };

  int mismatch(const std::string &what, const std::string &expected, const std::string &seen);
  int check(bool agree, const std::string &what, const std::string &expected,
            const std::string &seen);
  bool live(unsigned tid, unsigned handle) const;
  unsigned usage(unsigned tid) const;
  void discard(unsigned handle);
  int settle_packet(bool enqueued, bool dropped);
  void protocol_error(unsigned bit);
  const Buffered *writer(bool btb) const;

  Tables tables_;
  std::array<Thread, kThreads> threads_;
  std::array<Entry, kFtqEntries> entries_;
  std::deque<TrainJob> jobs_;
  std::deque<Buffered> buffer_;
  RecentRows recent_;
  uint16_t lfsr_ = kLfsrSeed;
  bool pred_enable_ = true;
  bool ras_enable_ = true;

  uint64_t dropped_ = 0;
  uint64_t proto_errors_ = 0;
  unsigned errors_ = 0;

  unsigned sweep_btb_rows_ = 0;
  unsigned sweep_bim_rows_ = 0;
  bool sweep_done_at_start_ = false;

  // This cycle
  int64_t now_ = 0;
  bool started_ = false;
  size_t buffer_at_start_ = 0;
  bool granted_ = false;
  unsigned grant_tid_ = 0;
  uint64_t grant_pc_ = 0;
  ReturnStack stack_before_grant_;
  bool allocated_ = false;
  bool fetched_ = false;
  bool packet_settled_ = false;
  bool btb_written_ = false;
  bool bim_written_ = false;
  bool sweep_btb_seen_ = false;
  bool sweep_bim_seen_ = false;
};

}  // namespace hc

#endif
