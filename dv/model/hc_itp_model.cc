// Cycle model of the indirect-target predictor
#include "hc_itp_model.h"

namespace hc {

bool ItpModel::Buffered::finished() const {
  for (unsigned table = 0; table < kItpTables; table++) {
    if (packet.write[table].valid && !done[table]) return false;
  }
  return true;
}

bool ItpModel::init_done() const {
  for (unsigned rows : init_rows_) {
    if (rows < kItpRows) return false;
  }
  return true;
}

void ItpModel::init_write(unsigned table) {
  unsigned &rows = init_rows_[table % kItpTables];
  tables_[table % kItpTables][rows % kItpRows] = 0;
  rows++;
}

uint64_t ItpModel::counter(unsigned index) const {
  if (index < 3 * kThreads) {
    unsigned tid = index / 3;
    switch (index % 3) {
      case 0: return ind_[tid];
      case 1: return misp_[tid];
      default: return used_[tid];
    }
  }
  switch (index) {
    case kItpCounterOverrides: return overrides_;
    case kItpCounterAllocs: return allocs_;
    case kItpCounterAllocFail: return alloc_fail_;
    case kItpCounterDropped: return dropped_;
    case kItpCounterNoRecord: return no_record_;
    default: return 0;
  }
}

ItpPrediction ItpModel::port() const {
  ItpPrediction result;
  result.hit = i3_.present && i3_.valid && i3_.record.enabled && i3_.prediction.hit;
  result.target = result.hit ? i3_.prediction.target : 0;
  return result;
}

const ItpCycle &ItpModel::step(int64_t now, const ItpInputs &inputs) {
  cycle_ = ItpCycle();
  cycle_.port = port();
  const size_t held = buffer_.size();
  const bool initializing = !init_done();
  const bool buffer_ready = !buffer_.empty() && buffer_.front().enqueue_cycle < now;
  const bool sweeping = age_running_ && age_start_ <= now;

  // Write ports: the oldest packet and the aging sweep, the priority bit picks one when both have a write
  for (unsigned table = 0; table < kItpTables; table++) {
    bool from_buffer = buffer_ready && buffer_.front().packet.write[table].valid && !buffer_.front().done[table];
    bool from_sweep = sweeping && age_pointer_[table] < kItpRows;
    if (from_buffer && from_sweep) {
      from_buffer = !sweep_first_[table];
      from_sweep = sweep_first_[table];
      sweep_first_[table] = !sweep_first_[table];
    }

    ItpTableWrite &write = cycle_.writes[table];
    if (from_buffer) {
      const ItpWrite &packet_write = buffer_.front().packet.write[table];
      write = ItpTableWrite{true, packet_write.row, packet_write.entry, kItpEntryMask, kItpSourceBuffer};
      buffer_.front().done[table] = true;
    } else if (from_sweep) {
      write = ItpTableWrite{true, age_pointer_[table], 0, kItpUMask, kItpSourceAging};
      age_pointer_[table]++;
    }
  }

  // i1: the RAM read returns the table as at the start of the cycle, and a write
  // to the same row this cycle replaces it (all zeros for an aging write)
  Lookup fresh;
  if (inputs.lookup) {
    fresh.present = true;
    fresh.valid = !initializing;
    std::array<uint64_t, kItpTables> entries{};
    for (unsigned table = 0; table < kItpTables; table++) {
      unsigned row = inputs.request.index[table] % kItpRows;
      const ItpTableWrite &write = cycle_.writes[table];
      entries[table] = tables_[table][row];
      if (write.valid && write.row == row) entries[table] = write.source == kItpSourceBuffer ? write.data : 0;
    }
    fresh.record = itp_select(inputs.request, fresh.valid, entries, fresh.prediction);
    cycle_.lookup_valid = fresh.valid;
    cycle_.rows = inputs.request.index;
    cycle_.tags = inputs.request.tag;
  }

  // t1: the retired handle's record is read and its valid bit cleared. An allocation of the
  // same handle in this cycle wins, and the training finds no record.
  if (inputs.retire) {
    unsigned handle = inputs.retire_handle % kItpHandles;
    bool met = inputs.alloc && inputs.alloc_handle % kItpHandles == handle;
    trainings_.push_back({now + 2, inputs.retire_tid & 3, record_valid_[handle] && !met, records_[handle]});
    record_valid_[handle] = false;
  }

  // i3: the allocation writes the block's record, and wins over a training read of its handle
  if (inputs.alloc) {
    unsigned handle = inputs.alloc_handle % kItpHandles;
    ItpRecord record = i3_.record;
    record.used = inputs.alloc_target & kItpTargetMask;
    record.ind = inputs.alloc_ind;
    records_[handle] = record;
    record_valid_[handle] = i3_.valid;
    cycle_.record = true;
    cycle_.record_handle = handle;
    cycle_.record_valid = i3_.valid;
    cycle_.record_data = record;
    if (inputs.alloc_ind && cycle_.port.hit) used_[inputs.alloc_tid & 3]++;
    if (inputs.alloc_ovr) overrides_++;
  }

  // t3: counters, packet, LFSR and aging count
  bool trigger = false;
  ItpPacket packet;
  if (!trainings_.empty() && trainings_.front().due == now) {
    Training training = trainings_.front();
    trainings_.pop_front();
    ItpOutcome outcome = inputs.outcome ? inputs.outcome_value : ItpOutcome();
    ind_[training.tid] += outcome.ind;
    misp_[training.tid] += outcome.misp;
    if (!training.valid) {
      no_record_++;
    } else {
      ItpTraining result;
      packet = itp_train(training.record, training.tid, outcome, recent_, lfsr_, result);
      if (result.trained) providers_[training.record.provider]++;
      if (result.attempt) (result.allocated ? allocs_ : alloc_fail_)++;
    }
    if (inputs.age_enable && outcome.ind) {
      age_count_++;
      if (age_count_ >= (uint64_t(1) << (inputs.age_period & 31))) {
        age_count_ = 0;
        trigger = !sweeping && !initializing;
      }
    }
    cycle_.train = true;
    cycle_.train_record_valid = training.valid;
  }

  // Aging writes clear u in the records held at the start of the cycle, then t3 pushes its own
  for (unsigned table = 0; table < kItpTables; table++) {
    const ItpTableWrite &write = cycle_.writes[table];
    if (write.valid && write.source == kItpSourceAging) recent_.clear_u(table, write.row);
  }
  recent_.push(packet);

  // The oldest packet leaves with its last write, then t4 enqueues or drops
  if (buffer_ready && buffer_.front().finished()) buffer_.pop_front();
  if (staged_ && staged_due_ == now) {
    if (held < kItpPackets) {
      Buffered buffered;
      buffered.packet = staged_packet_;
      buffered.enqueue_cycle = now;
      buffer_.push_back(buffered);
      cycle_.enqueue = true;
    } else {
      dropped_++;
      cycle_.drop = true;
    }
  }
  staged_ = !packet.empty();
  staged_due_ = now + 1;
  staged_packet_ = packet;

  // Table writes land at the end of the cycle
  for (unsigned table = 0; table < kItpTables; table++) {
    const ItpTableWrite &write = cycle_.writes[table];
    if (!write.valid) continue;
    uint64_t &row = tables_[table][write.row];
    row = (row & ~write.mask) | (write.data & write.mask);
  }

  // The sweep runs up to and including its last write
  if (sweeping) {
    bool finished = true;
    for (unsigned pointer : age_pointer_) finished &= pointer >= kItpRows;
    if (finished) age_running_ = false;
  }
  if (trigger) {
    age_running_ = true;
    age_start_ = now + 1;
    age_pointer_.fill(0);
  }

  i3_ = i2_;
  i2_ = fresh;
  return cycle_;
}

}  // namespace hc
