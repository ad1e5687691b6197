// hc_ghr unit reference: per-thread history buffer, head, path and fresh folds
#include <cstdint>
#include <cstdio>
#include <cstring>

#include "svdpi.h"

namespace {

constexpr unsigned kThreads = 4;
constexpr unsigned kBits = 1024;
constexpr unsigned kPointerMask = kBits - 1;
constexpr unsigned kPathMask = 0xFFFF;
constexpr unsigned kTables = 7;
constexpr unsigned kLength[kTables] = {5, 11, 25, 57, 127, 285, 640};
constexpr unsigned kLongest = 640;
constexpr unsigned kWords = kLongest / 64 + 2;
constexpr unsigned kIndexWidth = 11;
constexpr unsigned kTag1Width = 12;
constexpr unsigned kTag2Width = 11;
constexpr unsigned kIndexLsb = 0;
constexpr unsigned kTag1Lsb = 77;
constexpr unsigned kTag2Lsb = 161;
constexpr unsigned kFoldBits = 238;
constexpr unsigned kCond = 0;
constexpr unsigned kMispredict = 0;
constexpr unsigned kRestart = 2;

struct Thread {
  uint8_t bits[kBits];
  unsigned head;
  unsigned path;
  unsigned wraps;
  bool stale;
  uint32_t folds[(kFoldBits + 31) / 32];
};

Thread threads[kThreads];

void push(Thread &thread, unsigned bit) {
  thread.bits[thread.head] = bit & 1;
  thread.head = (thread.head + 1) & kPointerMask;
  if (thread.head == 0) thread.wraps++;
  thread.stale = true;
}

void shift_path(Thread &thread, unsigned bits) {
  thread.path = ((thread.path << 2) | (bits & 3)) & kPathMask;
}

// Newest bits first: bit j of the result is ghist[head-1-j]
void newest_first(const Thread &thread, uint64_t *words) {
  memset(words, 0, kWords * sizeof(uint64_t));
  for (unsigned age = 0; age < kLongest; age++) {
    if (thread.bits[(thread.head + kBits - 1 - age) & kPointerMask]) {
      words[age / 64] |= uint64_t(1) << (age % 64);
    }
  }
}

uint64_t extract(const uint64_t *words, unsigned lsb, unsigned width) {
  unsigned word = lsb / 64;
  unsigned shift = lsb % 64;
  uint64_t value = words[word] >> shift;
  if (shift != 0) value |= words[word + 1] << (64 - shift);
  return value & ((uint64_t(1) << width) - 1);
}

// F(W, L) adds the history up in chunks of W bits
unsigned chunk_fold(const uint64_t *words, unsigned width, unsigned length) {
  unsigned fold = 0;
  for (unsigned lsb = 0; lsb < length; lsb += width) {
    unsigned take = length - lsb < width ? length - lsb : width;
    fold ^= unsigned(extract(words, lsb, take));
  }
  return fold;
}

// The same fold bit by bit, only for the self-test
unsigned bit_fold(const uint64_t *words, unsigned width, unsigned length) {
  unsigned fold = 0;
  for (unsigned age = 0; age < length; age++) {
    if ((words[age / 64] >> (age % 64)) & 1) fold ^= 1u << (age % width);
  }
  return fold;
}

void put_field(uint32_t *vector, unsigned lsb, unsigned width, unsigned value) {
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

void refresh(Thread &thread) {
  if (!thread.stale) return;
  uint64_t words[kWords];
  newest_first(thread, words);
  memset(thread.folds, 0, sizeof(thread.folds));
  for (unsigned table = 0; table < kTables; table++) {
    unsigned length = kLength[table];
    put_field(thread.folds, kIndexLsb + table * kIndexWidth, kIndexWidth,
              chunk_fold(words, kIndexWidth, length));
    put_field(thread.folds, kTag1Lsb + table * kTag1Width, kTag1Width,
              chunk_fold(words, kTag1Width, length));
    put_field(thread.folds, kTag2Lsb + table * kTag2Width, kTag2Width,
              chunk_fold(words, kTag2Width, length));
  }
  thread.stale = false;
}

Thread &thread_of(int tid) { return threads[unsigned(tid) % kThreads]; }

// The buffer is filled with junk, so that only a restart gives a thread a known history
void scramble(Thread &thread, unsigned seed) {
  uint32_t state = seed * 2654435761u + 1;
  for (unsigned position = 0; position < kBits; position++) {
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    thread.bits[position] = state & 1;
  }
  thread.head = state % kBits;
  thread.path = (state >> 10) & kPathMask;
  thread.wraps = 0;
  thread.stale = true;
}

}  // namespace

extern "C" {

void ghr_ref_reset(int seed) {
  for (unsigned tid = 0; tid < kThreads; tid++) scramble(threads[tid], unsigned(seed) + tid);
}

// s1 push, and an override from the block's checkpointed head and path
void ghr_ref_push(int tid, int count, int bits, int path_shift, int path_bits) {
  Thread &thread = thread_of(tid);
  for (int k = 0; k < count; k++) push(thread, unsigned(bits) >> k);
  if (path_shift) shift_path(thread, unsigned(path_bits));
}

void ghr_ref_override(int tid, int head, int path, int count, int bits, int path_shift,
                      int path_bits) {
  Thread &thread = thread_of(tid);
  thread.head = unsigned(head) & kPointerMask;
  thread.path = unsigned(path) & kPathMask;
  thread.stale = true;
  ghr_ref_push(tid, count, bits, path_shift, path_bits);
}

// Flush repair: checkpoint, slots below the offset in offset order, the flush's own bit.
// Returns the number of bits pushed.
int ghr_ref_repair(int tid, int kind, int offset, int type, int taken, int head, int path,
                   int window_bits, int slot_valid, int slot_offset, int slot_type,
                   int slot_taken) {
  Thread &thread = thread_of(tid);
  if (unsigned(kind) == kRestart) {
    memset(thread.bits, 0, sizeof(thread.bits));
    thread.head = 0;
    thread.path = 0;
    thread.stale = true;
    return 0;
  }

  thread.head = unsigned(head) & kPointerMask;
  thread.path = unsigned(path) & kPathMask;
  thread.stale = true;

  unsigned order[2] = {0, 1};
  unsigned offsets[2] = {unsigned(slot_offset) & 15, (unsigned(slot_offset) >> 4) & 15};
  if (offsets[1] < offsets[0]) {
    order[0] = 1;
    order[1] = 0;
  }
  int pushed = 0;
  for (unsigned slot : order) {
    bool valid = (slot_valid >> slot) & 1;
    bool conditional = ((unsigned(slot_type) >> (3 * slot)) & 7) == kCond;
    if (valid && conditional && offsets[slot] < unsigned(offset)) {
      push(thread, unsigned(slot_taken) >> slot);
      pushed++;
    }
  }

  if (unsigned(kind) == kMispredict && unsigned(type) == kCond) {
    push(thread, unsigned(taken));
    pushed++;
  }
  if (unsigned(kind) == kMispredict && taken) {
    shift_path(thread, (unsigned(offset) ^ unsigned(window_bits)) & 3);
  }
  return pushed;
}

int ghr_ref_head(int tid) { return int(thread_of(tid).head); }
int ghr_ref_path(int tid) { return int(thread_of(tid).path); }
int ghr_ref_wraps(int tid) { return int(thread_of(tid).wraps); }

void ghr_ref_folds(int tid, svBitVecVal *folds) {
  Thread &thread = thread_of(tid);
  refresh(thread);
  memcpy(folds, thread.folds, sizeof(thread.folds));
}

// Chunked folds against the definition on random histories, and the
// incremental rule of the specification against both. Returns the error count.
int ghr_ref_selftest(int seed) {
  int errors = 0;
  Thread thread;
  scramble(thread, unsigned(seed));
  unsigned incremental[kTables][3];
  uint64_t words[kWords];
  const unsigned widths[3] = {kIndexWidth, kTag1Width, kTag2Width};
  newest_first(thread, words);
  for (unsigned table = 0; table < kTables; table++) {
    for (unsigned kind = 0; kind < 3; kind++) {
      incremental[table][kind] = bit_fold(words, widths[kind], kLength[table]);
    }
  }

  uint32_t state = unsigned(seed) | 1;
  for (unsigned step = 0; step < 3000; step++) {
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    unsigned bit = state & 1;
    for (unsigned table = 0; table < kTables; table++) {
      unsigned length = kLength[table];
      unsigned out = thread.bits[(thread.head + kBits - length) & kPointerMask];
      for (unsigned kind = 0; kind < 3; kind++) {
        unsigned width = widths[kind];
        unsigned mask = (1u << width) - 1;
        unsigned fold = incremental[table][kind];
        fold = ((fold << 1) | (fold >> (width - 1))) & mask;
        incremental[table][kind] = fold ^ bit ^ (out << (length % width));
      }
    }
    push(thread, bit);
    newest_first(thread, words);
    for (unsigned table = 0; table < kTables; table++) {
      for (unsigned kind = 0; kind < 3; kind++) {
        unsigned chunk = chunk_fold(words, widths[kind], kLength[table]);
        unsigned bits = bit_fold(words, widths[kind], kLength[table]);
        if (chunk != bits || chunk != incremental[table][kind]) {
          if (errors < 5) {
            printf("ERROR selftest step %u table %u fold %u: chunk %x bits %x incremental %x\n",
                   step, table + 1, kind, chunk, bits, incremental[table][kind]);
          }
          errors++;
        }
      }
    }
  }
  return errors;
}

}  // extern "C"
