// Top-level test scenarios

#pragma once

#include <functional>
#include <string>
#include <vector>

#include "harness.h"

namespace harness {

struct Scenario {
  std::string name;
  std::string suite;
  std::function<void(Harness& harness)> run;
  int64_t watchdog_edges;
};

const std::vector<Scenario>& scenarios();

// Suites of their own files
std::vector<Scenario> reset_sweep_scenarios();
std::vector<Scenario> whole_matrix_scenarios();
std::vector<Scenario> random_stress_scenarios();
std::vector<Scenario> staggered_scenarios();
std::vector<Scenario> full_matrix_scenarios();
std::vector<Scenario> streaming_scenarios();
std::vector<Scenario> toa_scenarios();
std::vector<Scenario> cluster_scenarios();
std::vector<Scenario> periphery_reset_output_scenarios();
std::vector<Scenario> full_matrix_cluster_scenarios();
std::vector<Scenario> command_sampler_scenarios();
std::vector<Scenario> pixel_config_reset_scenarios();

}  // namespace harness
