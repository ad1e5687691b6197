// Indirect-target predictor rules
#include "hc_itp_rules.h"

namespace hc {

namespace {

uint64_t slice(uint64_t value, unsigned msb, unsigned lsb) {
  return (value >> lsb) & ((uint64_t(1) << (msb - lsb + 1)) - 1);
}

using RecordBits = std::array<uint32_t, kItpRecordWords>;

void put_bits(RecordBits &bits, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; bit++) {
    if ((value >> bit) & 1) bits[(lsb + bit) / 32] |= 1u << ((lsb + bit) % 32);
  }
}

uint64_t get_bits(const RecordBits &bits, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    value |= uint64_t((bits[(lsb + bit) / 32] >> ((lsb + bit) % 32)) & 1) << bit;
  }
  return value;
}

bool same_fields(const ItpEntry &a, const ItpEntry &b) {
  return a.target == b.target && a.conf == b.conf && a.u == b.u;
}

}  // namespace

uint64_t itp_pack(const ItpEntry &entry) {
  return (entry.target & kItpTargetMask) | (uint64_t(entry.tag & 0xFFF) << kItpTagLsb) |
         (uint64_t(entry.tid & 3) << kItpTidLsb) | (uint64_t(entry.conf & 3) << kItpConfLsb) |
         (uint64_t(entry.u) << kItpUBit);
}

ItpEntry itp_unpack(uint64_t bits) {
  ItpEntry entry;
  entry.target = bits & kItpTargetMask;
  entry.tag = unsigned(bits >> kItpTagLsb) & 0xFFF;
  entry.tid = unsigned(bits >> kItpTidLsb) & 3;
  entry.conf = unsigned(bits >> kItpConfLsb) & 3;
  entry.u = (bits >> kItpUBit) & 1;
  return entry;
}

unsigned itp_index(uint64_t pc, unsigned tid, unsigned fold, unsigned path, unsigned table) {
  unsigned low = path & 0x1FF;
  unsigned rotated = ((low << table) | (low >> (kItpIndexWidth - table))) & 0x1FF;
  unsigned folded = (fold & 0x1FF) ^ ((fold >> 9) & 3);
  return folded ^ unsigned(slice(pc, 13, 5) ^ slice(pc, 22, 14)) ^ rotated ^ ((tid & 3) << 7);
}

unsigned itp_tag(uint64_t pc, unsigned fold1, unsigned fold2) { return tage_tag_hash(pc, fold1, fold2); }

// Table j uses the folds of BPU table j+1, position j in the BPU's arrays
ItpLookup itp_hash(uint64_t pc, unsigned tid, const Folds &folds, unsigned path, bool enabled) {
  ItpLookup lookup;
  lookup.tid = tid & 3;
  lookup.enabled = enabled;
  for (unsigned table = 0; table < kItpTables; table++) {
    unsigned bpu = table + 1;
    lookup.index[table] = itp_index(pc, tid, folds.index[bpu], path, table + 1);
    lookup.tag[table] = itp_tag(pc, folds.tag1[bpu], folds.tag2[bpu]);
  }
  return lookup;
}

bool ItpRecord::operator==(const ItpRecord &other) const {
  return itp_record_bits(*this) == itp_record_bits(other);
}

std::array<uint32_t, kItpRecordWords> itp_record_bits(const ItpRecord &record) {
  RecordBits bits{};
  put_bits(bits, kIrEnBit, 1, record.enabled);
  put_bits(bits, kIrHitLsb, kItpTables, record.hits);
  put_bits(bits, kIrProvLsb, 3, record.provider);
  put_bits(bits, kIrAltLsb, 3, record.alternate);
  for (unsigned table = 0; table < kItpTables; table++) {
    put_bits(bits, kIrIdxLsb + kItpIndexWidth * table, kItpIndexWidth, record.index[table]);
    put_bits(bits, kIrTagLsb + 12 * table, 12, record.tag[table]);
    put_bits(bits, kIrConfLsb + 2 * table, 2, record.conf[table]);
  }
  put_bits(bits, kIrULsb, kItpTables, record.u);
  put_bits(bits, kIrPtgtLsb, 47, record.provider_target);
  put_bits(bits, kIrAtgtLsb, 47, record.alternate_target);
  put_bits(bits, kIrUsedLsb, 47, record.used);
  put_bits(bits, kIrIndBit, 1, record.ind);
  return bits;
}

ItpRecord itp_record_from_bits(const std::array<uint32_t, kItpRecordWords> &bits) {
  ItpRecord record;
  record.enabled = get_bits(bits, kIrEnBit, 1) != 0;
  record.hits = unsigned(get_bits(bits, kIrHitLsb, kItpTables));
  record.provider = unsigned(get_bits(bits, kIrProvLsb, 3));
  record.alternate = unsigned(get_bits(bits, kIrAltLsb, 3));
  for (unsigned table = 0; table < kItpTables; table++) {
    record.index[table] = unsigned(get_bits(bits, kIrIdxLsb + kItpIndexWidth * table, kItpIndexWidth));
    record.tag[table] = unsigned(get_bits(bits, kIrTagLsb + 12 * table, 12));
    record.conf[table] = unsigned(get_bits(bits, kIrConfLsb + 2 * table, 2));
  }
  record.u = unsigned(get_bits(bits, kIrULsb, kItpTables));
  record.provider_target = get_bits(bits, kIrPtgtLsb, 47);
  record.alternate_target = get_bits(bits, kIrAtgtLsb, 47);
  record.used = get_bits(bits, kIrUsedLsb, 47);
  record.ind = get_bits(bits, kIrIndBit, 1) != 0;
  return record;
}

ItpRecord itp_select(const ItpLookup &lookup, bool valid, const std::array<uint64_t, kItpTables> &entries,
                     ItpPrediction &prediction) {
  ItpRecord record;
  record.enabled = lookup.enabled;
  record.index = lookup.index;
  record.tag = lookup.tag;

  // Hits, provider and alternate. A zero target never hits, so swept entries
  // cannot provide address 0 to thread 0.
  std::array<ItpEntry, kItpTables> entry{};
  for (unsigned table = kItpTables; table-- > 0;) {
    entry[table] = itp_unpack(entries[table]);
    record.conf[table] = entry[table].conf;
    record.u |= unsigned(entry[table].u) << table;
    bool hit = valid && entry[table].tag == lookup.tag[table] && entry[table].tid == lookup.tid &&
               entry[table].target != 0;
    if (!hit) continue;
    record.hits |= 1u << table;
    if (!record.provider) {
      record.provider = table + 1;
    } else if (!record.alternate) {
      record.alternate = table + 1;
    }
  }
  if (record.provider) record.provider_target = entry[record.provider - 1].target;
  if (record.alternate) record.alternate_target = entry[record.alternate - 1].target;

  // A provider at confidence 0 defers to the alternate
  prediction.hit = record.provider != 0;
  bool use_alternate = record.provider && record.alternate && entry[record.provider - 1].conf == 0;
  prediction.target = use_alternate ? record.alternate_target : record.provider_target;
  return record;
}

bool ItpPacket::empty() const {
  for (const ItpWrite &one : write) {
    if (one.valid) return false;
  }
  return true;
}

void ItpRecent::push(const ItpPacket &packet) {
  for (unsigned table = 0; table < kItpTables; table++) {
    const ItpWrite &write = packet.write[table];
    if (!write.valid) continue;
    auto &records = records_[table];
    records.push_front({write.row, write.entry});
    if (records.size() > kItpRecent) records.pop_back();
  }
}

const uint64_t *ItpRecent::find(unsigned table, unsigned row) const {
  for (const Record &record : records_[table]) {
    if (record.row == row) return &record.entry;
  }
  return nullptr;
}

void ItpRecent::clear_u(unsigned table, unsigned row) {
  for (Record &record : records_[table]) {
    if (record.row == row) record.entry &= ~kItpUMask;
  }
}

void ItpRecent::clear() {
  for (auto &records : records_) records.clear();
}

ItpOutcome itp_outcome(const Block &block, const Outcome &outcome) {
  const FlushRecord &record = outcome.record;
  ItpOutcome result;
  result.misp = record.valid && record.kind == kMispredict &&
                (record.type == kIndirect || record.type == kIndirectCall);
  result.target = result.misp ? itp_target(record.pc) : 0;
  result.ind = result.misp || (!record.valid && ends_indirect(block));
  return result;
}

ItpPacket itp_train(const ItpRecord &record, unsigned tid, const ItpOutcome &outcome,
                    const ItpRecent &recent, uint16_t &lfsr, ItpTraining &training) {
  ItpPacket packet;
  training = ItpTraining();
  if (!outcome.ind || !record.enabled) return packet;
  training.trained = true;
  const uint64_t actual = outcome.misp ? outcome.target & kItpTargetMask : record.used;
  const unsigned provider = record.provider;
  const unsigned alternate = record.alternate;

  // Base entries: the newest recent write of the row, or the entry as recorded
  std::array<ItpEntry, kItpTables> base{};
  for (unsigned table = 0; table < kItpTables; table++) {
    if (const uint64_t *newest = recent.find(table, record.index[table])) {
      base[table] = itp_unpack(*newest);
      continue;
    }
    ItpEntry &entry = base[table];
    entry.target = table + 1 == provider ? record.provider_target
                   : table + 1 == alternate ? record.alternate_target
                                            : 0;
    entry.tag = record.tag[table];
    entry.tid = tid & 3;
    entry.conf = record.conf[table];
    entry.u = (record.u >> table) & 1;
  }

  // Provider update
  if (provider) {
    const ItpEntry &old = base[provider - 1];
    if (old.tag == record.tag[provider - 1] && old.tid == (tid & 3) && old.target != 0) {
      ItpEntry updated = old;
      if (old.target == actual) {
        updated.conf = old.conf < 3 ? old.conf + 1 : 3;
      } else if (old.conf > 0) {
        updated.conf = old.conf - 1;
      } else {
        updated.target = actual;
      }
      bool alternate_right = alternate && record.alternate_target == actual;
      if (record.provider_target == actual && !alternate_right) {
        updated.u = true;
      } else if (record.provider_target != actual && alternate_right) {
        updated.u = false;
      }
      if (!same_fields(updated, old)) {
        packet.write[provider - 1] = ItpWrite{true, record.index[provider - 1], itp_pack(updated)};
      }
    }
  }

  // Allocation above the provider. A provider that held the actual target lost
  // only through the confidence choice, and a longer entry would not help.
  bool provider_right = provider && record.provider_target == actual;
  if (outcome.misp && provider < kItpTables && !provider_right) {
    training.attempt = true;
    std::array<unsigned, kItpTables> candidate{};
    unsigned candidates = 0;
    for (unsigned table = provider; table < kItpTables; table++) {
      if (!base[table].u) candidate[candidates++] = table;
    }
    if (candidates) {
      unsigned chosen = candidate[candidates > 1 && (lfsr & 1) ? 1 : 0];
      ItpEntry fresh;
      fresh.target = actual;
      fresh.tag = record.tag[chosen];
      fresh.tid = tid & 3;
      packet.write[chosen] = ItpWrite{true, record.index[chosen], itp_pack(fresh)};
      training.allocated = true;
      training.chosen = chosen + 1;
    }
    lfsr = lfsr_next(lfsr);
  }
  return packet;
}

}  // namespace hc
