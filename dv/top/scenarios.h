// Top-level test scenarios

#pragma once

#include <string>
#include <vector>

#include "harness.h"

namespace harness {

struct Scenario {
  std::string name;
  std::string suite;
  void (*run)(Harness& harness);
  int64_t watchdog_edges;
};

const std::vector<Scenario>& scenarios();

}  // namespace harness
