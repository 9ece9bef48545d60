// Top-level test runner

#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <set>
#include <string>
#include <vector>

#include "command_source.h"
#include "harness.h"
#include "scenarios.h"

namespace harness {
int receiver_selftest();
}

#ifndef JR_CORE_COLS
#define JR_CORE_COLS 2
#endif
#ifndef JR_REGION_ROWS
#define JR_REGION_ROWS 8
#endif
#ifndef JR_NUM_ENTRIES
#define JR_NUM_ENTRIES 24
#endif
#ifndef JR_NUM_SLOT_ROWS
#define JR_NUM_SLOT_ROWS 24
#endif
#ifndef JR_TOP_SUITE
#define JR_TOP_SUITE flow
#endif
#define JR_STRING_OF(name) #name
#define JR_STRING(name) JR_STRING_OF(name)

namespace {

std::string plusarg(int argc, char** argv, const char* name, const std::string& fallback) {
  std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  }
  return fallback;
}

}  // namespace

int main(int argc, char** argv) {
  using harness::Harness;
  harness::save_command_line(argc, argv);
  uint32_t seed = static_cast<uint32_t>(std::stoul(plusarg(argc, argv, "seed", "1")));
  std::string suite = plusarg(argc, argv, "suite", JR_STRING(JR_TOP_SUITE));
  std::string only = plusarg(argc, argv, "test", "");
  std::printf("jr_top %dx%d, suite %s, seed %u\n", JR_CORE_COLS, JR_REGION_ROWS, suite.c_str(), seed);

  // Check the harness's own symbol table and lane receiver before anything relies on them
  if (!harness::symbol_table_matches_specification()) {
    std::printf("FAIL: the harness command symbol table does not match the specification\n");
    return 1;
  }
  if (harness::receiver_selftest() != 0) {
    std::printf("FAIL: the lane receiver does not decode its reference transmitter\n");
    return 1;
  }

  // Suites of the ci run, each also a coverage part
  const std::set<std::string> ci_suites = {"flow", "commands", "corners", "stress", "resets", "matrix", "random",
                                           "streaming", "toa", "cluster"};

  // Streaming, ToA, cluster, later reset, clustered full-matrix, command sampler and then pixel configuration
  // reset scenarios follow the others, so every earlier scenario keeps its seed
  std::vector<harness::Scenario> all = harness::scenarios();
  for (const auto& scenario : harness::streaming_scenarios()) all.push_back(scenario);
  for (const auto& scenario : harness::toa_scenarios()) all.push_back(scenario);
  for (const auto& scenario : harness::cluster_scenarios()) all.push_back(scenario);
  for (const auto& scenario : harness::periphery_reset_output_scenarios()) all.push_back(scenario);
  for (const auto& scenario : harness::full_matrix_cluster_scenarios()) all.push_back(scenario);
  for (const auto& scenario : harness::command_sampler_scenarios()) all.push_back(scenario);
  for (const auto& scenario : harness::pixel_config_reset_scenarios()) all.push_back(scenario);

  // List the scenarios of the suite by name and stop (+list=1)
  if (plusarg(argc, argv, "list", "0") == "1") {
    for (const auto& scenario : all) {
      bool in_suite = scenario.suite == suite || (suite == "ci" && ci_suites.count(scenario.suite) > 0);
      if (in_suite) std::printf("scenario %s\n", scenario.name.c_str());
    }
    return 0;
  }

  int passed = 0;
  int failed = 0;
  int index = 0;
  for (const auto& scenario : all) {
    index++;
    bool in_suite = scenario.suite == suite || (suite == "ci" && ci_suites.count(scenario.suite) > 0);
    if (only.empty() ? !in_suite : scenario.name != only) continue;
    harness::HarnessOptions options;
    options.name = scenario.name;
    options.seed = seed * 1000u + static_cast<uint32_t>(index);
    options.core_cols = JR_CORE_COLS;
    options.region_rows = JR_REGION_ROWS;
    options.num_entries = JR_NUM_ENTRIES;
    options.num_slot_rows = JR_NUM_SLOT_ROWS;
    options.watchdog_edges = scenario.watchdog_edges;
    options.check_slot_rows = true;

    // Run one scenario on a fresh chip and model
    std::printf("=== %s (seed %u)\n", scenario.name.c_str(), options.seed);
    std::fflush(stdout);
    auto begin = std::chrono::steady_clock::now();
    int errors = 0;
    int64_t bcs = 0;
    {
      Harness harness(options);
      scenario.run(harness);
      errors = harness.finish();
      bcs = harness.bc();
    }
    double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    std::printf("=== %s: %s, %" PRId64 " BCs in %.1f s (%.0f BCs per second)\n",
                scenario.name.c_str(), errors == 0 ? "PASS" : "FAIL", bcs, seconds,
                seconds > 0 ? static_cast<double>(bcs) / seconds : 0.0);
    std::fflush(stdout);
    if (errors == 0) passed++;
    else failed++;
  }

  if (passed + failed == 0) {
    std::printf("FAIL: no scenario named %s in suite %s\n", only.c_str(), suite.c_str());
    return 1;
  }
  std::printf("%s: %d passed, %d failed\n", suite.c_str(), passed, failed);
  return failed == 0 ? 0 : 1;
}
