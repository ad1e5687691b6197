// Immediate-update baseline with TAGE, the return stack and the indirect-target predictor on,
// and once more without the predictor: hc_model_run NAME... (reads NAME.btr and NAME.img)
#include <cstdio>
#include <string>
#include <vector>

#include "hc_trace.h"

namespace {

std::string mpki(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.3f", value);
  return text;
}

}  // namespace

int main(int argc, char **argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s NAME...  (reads NAME.btr and NAME.img)\n", argv[0]);
    return 2;
  }

  std::printf("%-24s %12s %12s %12s %12s %10s %10s %10s %10s %10s %10s %10s %10s\n", "trace", "instructions",
              "cond", "cond_seen", "cond_misp", "cond_mpki", "returns", "ret_misp", "ind", "ind_misp", "ind_mpki",
              "btb_misp", "btb_mpki");
  int status = 0;
  std::vector<std::string> results;
  for (int arg = 1; arg < argc; arg++) {
    std::string name = argv[arg];
    hc::Trace trace;
    hc::Image image;
    hc::BaselineResult result;
    hc::BaselineResult alone;
    std::string error;
    if (!hc::read_trace(name + ".btr", trace, error) || !hc::read_image(name + ".img", image, error) ||
        !hc::run_baseline(trace, image, result, error) || !hc::run_baseline(trace, image, alone, error, false)) {
      std::fprintf(stderr, "%s\n", error.c_str());
      status = 1;
      continue;
    }

    std::string label = name.substr(name.find_last_of('/') + 1);
    std::printf("%-24s %12llu %12llu %12llu %12llu %10.3f %10llu %10llu %10llu %10llu %10.3f %10llu %10.3f\n",
                label.c_str(), static_cast<unsigned long long>(result.instructions),
                static_cast<unsigned long long>(result.cond_branches),
                static_cast<unsigned long long>(result.stats.cond),
                static_cast<unsigned long long>(result.stats.mispredicted), result.cond_mpki(),
                static_cast<unsigned long long>(result.returns),
                static_cast<unsigned long long>(result.returns_mispredicted),
                static_cast<unsigned long long>(result.indirect),
                static_cast<unsigned long long>(result.indirect_mispredicted), result.indirect_mpki(),
                static_cast<unsigned long long>(alone.indirect_mispredicted), alone.indirect_mpki());
    results.push_back("mpki " + label + " " + std::to_string(result.cond_branches) + " " +
                      std::to_string(result.stats.mispredicted) + " " +
                      std::to_string(result.instructions) + " " + mpki(result.cond_mpki()));
    results.push_back("itp " + label + " " + std::to_string(result.indirect) + " " +
                      std::to_string(result.indirect_mispredicted) + " " +
                      std::to_string(alone.indirect_mispredicted) + " " + std::to_string(result.instructions) +
                      " " + mpki(result.indirect_mpki()) + " " + mpki(alone.indirect_mpki()));
  }

  // Lines for scripts. mpki: trace, conditional branches, mispredictions, instructions, MPKI.
  // itp: trace, indirect branches, target mispredictions with the predictor and without it,
  // instructions, and the two MPKI figures.
  for (const std::string &line : results) std::printf("%s\n", line.c_str());
  return status;
}
