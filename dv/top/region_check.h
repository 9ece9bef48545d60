// Triggered entries left in the regions

#pragma once

#include <string>
#include <vector>

namespace harness {

// One region checker and the number of its entries and staging rows that hold a trigger tag
struct RegionTriggered {
  std::string scope;
  int count = 0;
};

// Find the count in every region checker of the simulated design, by iterating its scopes
// through the simulator's public access. The signal must be made public at build time.
std::vector<RegionTriggered> read_region_triggered_counts(std::string& error);

}  // namespace harness
