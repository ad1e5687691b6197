// Branch traces and the immediate-update baseline run
#ifndef HC_TRACE_H
#define HC_TRACE_H

#include <cstdint>
#include <string>
#include <vector>

#include "hc_itp_rules.h"
#include "hc_rules.h"

namespace hc {

struct TraceBranch {
  uint64_t pc = 0;
  unsigned type = 0;
  bool rvc = false;
  bool taken = false;
  uint64_t target = 0;
  uint64_t count = 0;
};

struct Trace {
  uint64_t start_pc = 0;
  std::vector<TraceBranch> branches;
  uint64_t end_pc = 0;
  uint64_t end_count = 0;
};

struct ImageSegment {
  uint64_t base = 0;
  std::vector<uint16_t> halfwords;
};

struct Image {
  std::vector<ImageSegment> segments;

  // Length in bytes of the instruction at pc, or 0 outside every segment
  unsigned length(uint64_t pc) const;
};

struct BaselineResult {
  uint64_t instructions = 0;
  uint64_t cond_branches = 0;
  uint64_t blocks = 0;
  uint64_t returns = 0;
  uint64_t returns_mispredicted = 0;
  uint64_t aging_sweeps = 0;
  ThreadStats stats;

  // Indirect branches as the predictor's counters see them (IND and MISP)
  uint64_t indirect = 0;
  uint64_t indirect_mispredicted = 0;
  uint64_t indirect_used = 0;
  uint64_t itp_aging_sweeps = 0;

  double cond_mpki() const;
  double indirect_mpki() const;
};

bool read_trace(const std::string &path, Trace &trace, std::string &error);
bool read_image(const std::string &path, Image &image, std::string &error);
// With predictor false the indirect-target predictor is left out and blocks keep the BTB target
bool run_baseline(const Trace &trace, const Image &image, BaselineResult &result,
                  std::string &error, bool predictor = true);

}  // namespace hc

#endif
