// Cycle-ordered reference model of Hogchoker-BPU, fed with the testbench's events
#ifndef HC_MODEL_H
#define HC_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <utility>
#include <vector>

#include "hc_itp_model.h"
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
constexpr unsigned kCtrlTageEn = 1u << 1;
constexpr unsigned kCtrlRasEn = 1u << 2;
constexpr unsigned kCtrlAgeEn = 1u << 3;

// Source of a tagged table write
enum TageSource : unsigned { kSourceBuffer = 0, kSourceAging, kSourceInit };

// The BPU's exports to the indirect-target predictor. Targets are 48-bit PCs.
struct AllocExport {
  bool valid = false;
  unsigned tid = 0;
  unsigned handle = 0;
  bool ind = false;
  bool ovr = false;
  uint64_t target = 0;
};

struct RetireExport {
  bool valid = false;
  int64_t due = 0;
  unsigned tid = 0;
  unsigned handle = 0;
};

struct OutcomeExport {
  bool valid = false;
  int64_t due = 0;
  bool ind = false;
  bool misp = false;
  uint64_t target = 0;
};

// The outcome export of a retired block
OutcomeExport indirect_outcome(const Block &block, const Outcome &outcome);

class Model {
 public:
  Model();

  void reset();
  int cycle(int64_t number);
  int ctrl_write(unsigned ctrl);
  int age_period(unsigned period);
  int tage_read(bool valid, const std::array<unsigned, kTageTables> &rows);
  int override_event(unsigned tid);
  int grant(unsigned tid, uint64_t pc);
  int alloc(unsigned tid, unsigned handle);
  int fetch(const FetchEvent &event);
  int packet(bool enqueued, bool dropped);
  int btb_write(unsigned way_enable, unsigned row, u128 data, u128 mask, bool sweep);
  int bim_write(unsigned row, uint64_t data, uint64_t mask, bool sweep);
  int tage_write(unsigned table, unsigned row, uint64_t data, uint64_t mask, unsigned source);
  int resolve(const ResolveEvent &event);
  int flush(const FlushEvent &event);
  int retire(unsigned tid, unsigned handle, unsigned count);
  int end_cycle();

  // Indirect-target predictor: its control writes and its own events
  int itp_ctrl_write(unsigned ctrl);
  int itp_age_period(unsigned period);
  int itp_lookup(bool valid, const std::array<unsigned, kItpTables> &rows,
                 const std::array<unsigned, kItpTables> &tags);
  int itp_predict(bool hit, uint64_t target);
  int itp_record(unsigned handle, bool valid, const std::array<uint32_t, kItpRecordWords> &data);
  int itp_packet(bool enqueued, bool dropped);
  int itp_write(unsigned table, unsigned row, uint64_t data, uint64_t mask, unsigned source);
  const ItpModel &itp() const { return itp_; }
  ItpModel &itp() { return itp_; }
  uint16_t itp_lfsr() const { return itp_lfsr_start_; }

  // What this cycle must show at the predictor and its port group, for flows
  // that are not about those events
  const ItpCycle &itp_expected();
  const AllocExport &alloc_expected();
  const RetireExport &retire_expected();
  const OutcomeExport &outcome_expected();
  bool ind_override_expected(unsigned &tid);

  // Indirect-target predictor port of the BPU
  int itp_ind_override(bool valid, unsigned tid);
  int itp_alloc(unsigned tid, unsigned handle, bool ind, bool ovr, uint64_t target);
  int itp_retire(unsigned tid, unsigned handle);
  int itp_outcome(bool ind, bool misp, uint64_t target);
  void itp_enable(bool on) { itp_attached_ = on; }

  // A retire or outcome that the testbench drives into the predictor in a cycle whose
  // export is idle, given before the cycle's first event
  int itp_port_retire(unsigned tid, unsigned handle);
  int itp_port_outcome(bool ind, bool misp, uint64_t target);
  bool itp_attached() const { return itp_attached_; }

  uint64_t counter(unsigned index) const;

  // Trained conditional slots by provider, 0 for the bimodal base
  uint64_t provider_count(unsigned table) const { return table <= kTageTables ? providers_[table] : 0; }
  unsigned usealt(unsigned tid) const { return usealt_start_[tid % kThreads]; }
  unsigned status_errors() const { return errors_; }
  void clear_errors(unsigned w1c) { errors_ &= ~w1c; }

  // The selftest turns printing off and reads the last line instead
  bool echo = true;
  std::string last_mismatch;

  bool sweep_done() const;
  const Tables &tables() const { return tables_; }

  // The self-test preloads table entries and watches thread state through these
  Tables &tables() { return tables_; }
  const ReturnStack &stack(unsigned tid) const { return threads_[tid % kThreads].stack; }
  const History &history(unsigned tid) const { return threads_[tid % kThreads].history; }
  uint64_t next_pc(unsigned tid) const { return threads_[tid % kThreads].next_pc; }
  bool aging() const { return age_running_; }
  unsigned aging_column() const { return age_column_; }
  bool sweep_first(unsigned table) const { return sweep_first_[table % kTageTables]; }
  unsigned blocked_run() const { return blocked_cycles_; }

  // Rows the s1 read of this cycle must show, for flows that are not about the read
  bool expected_read(std::array<unsigned, kTageTables> &rows);

 private:
  struct InFlight {
    Block block;
    Checkpoint checkpoint;
    int64_t grant_cycle = 0;
    bool overridden = false;
    bool ind_override = false;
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

    // Blocks and entries that still count for credit, by last counted cycle
    std::deque<int64_t> leaving;

    // The s1 stack operation lands one cycle after the model's grant
    ReturnStack stack_before_grant;
    int64_t grant_cycle = -1;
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
    std::array<bool, kTageTables> tage_done{};

    bool finished() const;
  };

  struct ReadRows {
    bool valid = false;
    int64_t cycle = 0;
    std::array<unsigned, kTageTables> rows{};
  };

  int mismatch(const std::string &what, const std::string &expected, const std::string &seen);
  int check(bool agree, const std::string &what, const std::string &expected,
            const std::string &seen);
  bool live(unsigned tid, unsigned handle) const;
  unsigned lowest_free() const;
  bool predictor_hit(uint64_t &target) const;
  unsigned usage(unsigned tid) const;
  void discard(unsigned handle);
  void leave(Thread &thread, size_t count, int64_t until);
  void advance();
  void apply_override(unsigned tid);
  int settle_packet(bool enqueued, bool dropped);
  void protocol_error(unsigned bit);
  const Buffered *writer(bool btb) const;
  const Buffered *tage_writer(unsigned table) const;
  bool read_row(unsigned table, unsigned row) const;
  bool age_done(unsigned table) const { return age_pointer_[table] >= kTageRows; }

  Tables tables_;
  std::array<Thread, kThreads> threads_;
  std::array<Entry, kFtqEntries> entries_;
  std::deque<TrainJob> jobs_;
  std::deque<Buffered> buffer_;
  RecentRows recent_;
  uint16_t lfsr_ = kLfsrSeed;
  std::array<uint64_t, kTageTables + 1> providers_{};
  bool pred_enable_ = true;
  bool ras_enable_ = true;
  bool tage_enable_ = true;
  std::array<unsigned, kThreads> usealt_{kUseAltReset, kUseAltReset, kUseAltReset, kUseAltReset};

  // AGE_EN and AGE_PERIOD take effect in the cycle after the write
  bool age_enable_ = true;
  unsigned age_period_ = kAgePeriodReset;
  bool next_age_enable_ = true;
  unsigned next_age_period_ = kAgePeriodReset;

  uint64_t dropped_ = 0;
  uint64_t overrides_ = 0;
  uint64_t proto_errors_ = 0;
  unsigned errors_ = 0;

  unsigned sweep_btb_rows_ = 0;
  unsigned sweep_bim_rows_ = 0;
  std::array<unsigned, kTageTables> sweep_tage_rows_{};
  bool sweep_done_at_start_ = false;

  // Training between u2 and u3
  bool staged_ = false;
  Packet staged_packet_;

  // Aging
  uint64_t age_count_ = 0;
  bool age_trigger_ = false;
  bool age_running_ = false;
  int64_t age_start_ = 0;
  unsigned age_column_ = 7;
  unsigned age_next_column_ = 7;
  std::array<unsigned, kTageTables> age_pointer_{};

  // Port priority of each tagged table, set when the sweep wins the next meeting
  std::array<bool, kTageTables> sweep_first_{};

  // Write wait bound
  unsigned blocked_cycles_ = 0;
  int64_t stall_cycle_ = -1;

  ReadRows next_read_;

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
  bool advanced_ = false;
  std::array<unsigned, kThreads> usealt_start_{kUseAltReset, kUseAltReset, kUseAltReset, kUseAltReset};
  ReadRows read_;
  bool read_seen_ = false;
  bool override_due_ = false;
  unsigned override_tid_ = 0;
  bool override_seen_ = false;
  std::array<unsigned, kTageTables> tage_written_{};  // 1 + source, 0 for none
  std::vector<std::pair<unsigned, unsigned>> aged_rows_;

  // Predictor port. Detached, s3 sees no hit and only the BPU's exports are checked.
  bool itp_attached_ = true;
  ItpModel itp_;
  bool itp_enable_ = true;
  bool itp_age_enable_ = true;
  bool next_itp_age_enable_ = true;
  unsigned itp_age_period_ = kItpAgePeriodReset;
  unsigned next_itp_age_period_ = kItpAgePeriodReset;
  bool itp_request_valid_ = false;
  int64_t itp_request_cycle_ = 0;
  ItpLookup itp_request_;
  uint16_t itp_lfsr_start_ = kItpLfsrSeed;
  bool itp_lookup_seen_ = false;
  bool itp_predict_seen_ = false;
  bool itp_record_seen_ = false;
  bool itp_packet_seen_ = false;
  std::array<unsigned, kItpTables> itp_written_{};  // 1 + source, 0 for none
  std::deque<RetireExport> retire_exports_;
  std::deque<OutcomeExport> outcome_exports_;
  AllocExport alloc_export_;
  RetireExport retire_export_;
  OutcomeExport outcome_export_;
  RetireExport port_retire_;
  OutcomeExport port_outcome_;
  bool port_clash_ = false;
  bool ind_override_due_ = false;
  unsigned ind_override_tid_ = 0;
  bool ind_override_seen_ = false;
  bool alloc_export_seen_ = false;
  bool retire_export_seen_ = false;
  bool outcome_export_seen_ = false;
};

}  // namespace hc

#endif
