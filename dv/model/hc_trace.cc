// Branch traces and the immediate-update baseline run
#include "hc_trace.h"

#include <fstream>
#include <sstream>

namespace hc {

namespace {

bool parse_hex(const std::string &text, uint64_t &value) {
  if (text.empty() || text.size() > 16) return false;
  size_t used = 0;
  try {
    value = std::stoull(text, &used, 16);
  } catch (...) {
    return false;
  }
  return used == text.size();
}

bool parse_dec(const std::string &text, uint64_t &value) {
  if (text.empty()) return false;
  size_t used = 0;
  try {
    value = std::stoull(text, &used, 10);
  } catch (...) {
    return false;
  }
  return used == text.size();
}

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << std::hex << value;
  return text.str();
}

std::string where(const std::string &path, unsigned line) {
  return path + ":" + std::to_string(line) + ": ";
}

}  // namespace

unsigned Image::length(uint64_t pc) const {
  if (pc & 1) return 0;
  for (const ImageSegment &segment : segments) {
    if (pc < segment.base) continue;
    uint64_t index = (pc - segment.base) / 2;
    if (index < segment.halfwords.size()) return (segment.halfwords[index] & 3) == 3 ? 4 : 2;
  }
  return 0;
}

double BaselineResult::cond_mpki() const {
  return instructions ? 1000.0 * double(stats.mispredicted) / double(instructions) : 0.0;
}

double BaselineResult::indirect_mpki() const {
  return instructions ? 1000.0 * double(indirect_mispredicted) / double(instructions) : 0.0;
}

bool read_trace(const std::string &path, Trace &trace, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = path + ": cannot open";
    return false;
  }

  bool have_start = false;
  bool have_end = false;
  std::string text;
  for (unsigned line = 1; std::getline(file, text); line++) {
    std::istringstream fields(text);
    std::vector<std::string> words;
    for (std::string word; fields >> word;) words.push_back(word);
    if (words.empty() || words[0][0] == '#') continue;
    if (have_end) {
      error = where(path, line) + "line after end";
      return false;
    }

    if (words[0] == "start" && words.size() == 2 && !have_start) {
      if (!parse_hex(words[1], trace.start_pc)) break;
      have_start = true;
      continue;
    }
    if (words[0] == "end" && words.size() == 3 && have_start) {
      if (!parse_hex(words[1], trace.end_pc) || !parse_dec(words[2], trace.end_count)) break;
      have_end = true;
      continue;
    }

    TraceBranch branch;
    uint64_t type = 0, rvc = 0, taken = 0;
    bool good = have_start && words.size() == 6 && parse_hex(words[0], branch.pc) &&
                parse_dec(words[1], type) && parse_dec(words[2], rvc) && parse_dec(words[3], taken) &&
                parse_hex(words[4], branch.target) && parse_dec(words[5], branch.count) &&
                type <= kIndirectCall && rvc <= 1 && taken <= 1 && (type == kCond || taken == 1);
    if (!good) {
      error = where(path, line) + "bad line '" + text + "'";
      return false;
    }
    branch.type = unsigned(type);
    branch.rvc = rvc != 0;
    branch.taken = taken != 0;
    trace.branches.push_back(branch);
  }

  if (!have_start || !have_end) {
    error = path + ": missing or bad start or end line";
    return false;
  }
  return true;
}

bool read_image(const std::string &path, Image &image, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = path + ": cannot open";
    return false;
  }

  // Each segment is a base line, a count line and its halfwords
  std::vector<uint64_t> declared;
  std::string text;
  for (unsigned line = 1; std::getline(file, text); line++) {
    std::istringstream fields(text);
    std::vector<std::string> words;
    for (std::string word; fields >> word;) words.push_back(word);
    if (words.empty()) continue;
    bool counted = declared.size() == image.segments.size();
    if (words[0] == "//") {
      if (words.size() == 3 && words[1] == "base") {
        image.segments.emplace_back();
        if (!counted || !parse_hex(words[2], image.segments.back().base)) {
          error = where(path, line) + "misplaced or bad base line";
          return false;
        }
      }
      if (words.size() == 3 && words[1] == "halfwords") {
        uint64_t count = 0;
        if (counted || !parse_dec(words[2], count)) {
          error = where(path, line) + "misplaced or bad halfword count";
          return false;
        }
        declared.push_back(count);
      }
      continue;
    }
    uint64_t value = 0;
    if (image.segments.empty() || !counted || words.size() != 1 || words[0].size() != 4 ||
        !parse_hex(words[0], value)) {
      error = where(path, line) + "bad halfword '" + text + "'";
      return false;
    }
    image.segments.back().halfwords.push_back(uint16_t(value));
  }

  bool good = !image.segments.empty() && declared.size() == image.segments.size();
  for (size_t index = 0; good && index < declared.size(); index++)
    good = declared[index] == image.segments[index].halfwords.size();
  if (!good) {
    error = path + ": base or halfword count missing or wrong";
    return false;
  }
  return true;
}

// Each correct-path block is predicted with the current tables, tagged
// tables and the indirect-target predictor included, and then trained at once
// with its real outcome, as if it retired straight away. History and return
// stack are repaired from the block's flush record. An aging sweep clears its
// column, or the predictor's u bits, in one step.
bool run_baseline(const Trace &trace, const Image &image, BaselineResult &result,
                  std::string &error, bool predictor) {
  Tables tables;
  ReturnStack stack;
  History history;
  RecentRows no_records;
  uint16_t lfsr = kLfsrSeed;
  unsigned usealt = kUseAltReset;
  uint64_t age_count = 0;
  unsigned age_column = 7;
  std::array<std::array<uint64_t, kItpRows>, kItpTables> itp_tables{};
  ItpRecent itp_no_records;
  uint16_t itp_lfsr = kItpLfsrSeed;
  uint64_t itp_age_count = 0;

  result = BaselineResult();
  result.instructions = trace.end_count;
  for (const TraceBranch &branch : trace.branches) {
    result.instructions += branch.count;
    if (branch.type == kCond) result.cond_branches++;
  }

  uint64_t pc = trace.start_pc;
  uint64_t instruction_start = pc;
  size_t cursor = 0;
  const size_t total = trace.branches.size();

  while (cursor < total) {
    Block block = predict_final(tables, 0, pc, true, &stack, history, true, usealt);

    // The predictor's target replaces that of a block ending at an indirect slot
    ItpRecord itp_record;
    if (predictor) {
      ItpLookup lookup = itp_hash(pc, 0, history.folds, history.path, true);
      std::array<uint64_t, kItpTables> entries{};
      for (unsigned table = 0; table < kItpTables; table++) entries[table] = itp_tables[table][lookup.index[table]];
      ItpPrediction prediction;
      itp_record = itp_select(lookup, true, entries, prediction);
      if (ends_indirect(block) && prediction.hit) {
        block.next_pc = itp_pc(prediction.target);
        result.indirect_used++;
      }
      itp_record.used = itp_target(block.next_pc);
      itp_record.ind = ends_indirect(block);
    }
    Checkpoint checkpoint = push_block(history, block);
    stack_block(stack, block, checkpoint);
    Outcome outcome;
    uint64_t next = 0;
    uint64_t count = 0;
    unsigned slot = 0;

    auto cut_at = [&outcome](unsigned kind, unsigned offset) {
      outcome.record.valid = true;
      outcome.record.kind = kind;
      outcome.record.offset = offset;
      outcome.cut = Cut{true, offset, true};
    };

    for (;;) {
      const TraceBranch *real = nullptr;
      if (cursor < total && (trace.branches[cursor].pc >> 5) == (pc >> 5)) real = &trace.branches[cursor];
      if (real && real->pc < pc) {
        error = "trace branch at " + hex(real->pc) + " lies before block start";
        return false;
      }
      unsigned real_offset = real ? pc_offset(real->pc) : 16;
      unsigned slot_offset = slot < block.slots ? block.slot[slot].offset : 16;

      // Sequential flow leaves the window
      if (!real && slot_offset == 16) {
        next = next_window(pc);
        break;
      }

      // Predicted slot where the real path has no branch
      if (slot_offset < real_offset) {
        cut_at(kNotBranch, slot_offset);
        uint64_t address = window_pc(pc, slot_offset);
        next = instruction_start;
        while (next <= address) {
          unsigned length = image.length(next);
          if (!length) {
            error = "image does not cover " + hex(next);
            return false;
          }
          next += length;
        }
        outcome.record.pc = next;
        break;
      }

      // Real branch, with or without a slot
      cursor++;
      count += real->count;
      instruction_start = real->target;
      bool with_slot = real_offset == slot_offset;
      const BlockSlot *predicted = with_slot ? &block.slot[slot] : nullptr;
      bool wrong = with_slot ? real->type != predicted->type || real->taken != predicted->taken ||
                                   (real->taken && real->target != block.next_pc)
                             : real->taken;
      if (real->type == kReturn) {
        result.returns++;
        if (wrong) result.returns_mispredicted++;
      }
      if (with_slot) {
        outcome.resolved[slot] = true;
        outcome.taken[slot] = real->taken;
        slot++;
      }
      if (wrong) {
        cut_at(kMispredict, real_offset);
        outcome.record.type = real->type;
        outcome.record.rvc = real->rvc;
        outcome.record.taken = real->taken;
        outcome.record.pc = real->target;
      }
      if (wrong || real->taken) {
        next = real->target;
        break;
      }
    }

    if (outcome.record.valid) {
      repair(history, checkpoint, block, outcome.record);
      repair_stack(stack, checkpoint, block, outcome.record);
    }
    apply(tables, train(block, outcome, no_records, lfsr, usealt));
    count_retire(result.stats, block, outcome, unsigned(count));

    ItpOutcome indirect = itp_outcome(block, outcome);
    result.indirect += indirect.ind;
    result.indirect_mispredicted += indirect.misp;
    if (predictor) {
      ItpTraining training;
      ItpPacket packet = itp_train(itp_record, 0, indirect, itp_no_records, itp_lfsr, training);
      for (unsigned table = 0; table < kItpTables; table++) {
        const ItpWrite &write = packet.write[table];
        if (write.valid) itp_tables[table][write.row] = write.entry;
      }
      if (indirect.ind && ++itp_age_count >= (uint64_t(1) << kItpAgePeriodReset)) {
        itp_age_count = 0;
        for (auto &table : itp_tables) {
          for (uint64_t &entry : table) entry &= ~kItpUMask;
        }
        result.itp_aging_sweeps++;
      }
    }

    age_count += retired_cond(block, outcome);
    if (age_count >= (uint64_t(1) << kAgePeriodReset)) {
      age_count = 0;
      age_rows(tables, age_column);
      age_column ^= 1;
      result.aging_sweeps++;
    }
    result.blocks++;
    pc = next;
  }
  return true;
}

}  // namespace hc
