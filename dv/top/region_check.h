// Region checker signals read by the harness

#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

namespace harness {

class Harness;

// One region checker and the number of its entries and staging rows that hold a trigger tag
struct RegionTriggered {
  std::string scope;
  int count = 0;
};

// Find the count in every region checker of the simulated design, by iterating its scopes
// through the simulator's public access. The signal must be made public at build time.
std::vector<RegionTriggered> read_region_triggered_counts(std::string& error);

// One value of a named signal in every region checker, with the region's place in the matrix
struct RegionValue {
  std::string scope;
  int core_col = -1;
  int region = -1;  // q, from the region row and region column of the scope
  int value = 0;
};

// A named checker signal of every region. The scopes are searched once, on the first read, and
// the same handles are read again on every later read of the same simulated design.
class RegionSignal {
 public:
  RegionSignal(std::string name, int width);
  ~RegionSignal();
  RegionSignal(const RegionSignal&) = delete;
  RegionSignal& operator=(const RegionSignal&) = delete;

  // Values in the order of the scopes found; error tells why none could be read
  const std::vector<RegionValue>& read(std::string& error);

 private:
  struct Handles;
  std::string name_;
  int width_;
  std::unique_ptr<Handles> handles_;
  std::vector<RegionValue> values_;
  std::string error_;
};

// Slot rows in use in every region checker, compared with the model at the start of every BC
class SlotRowWatch {
 public:
  explicit SlotRowWatch(Harness& h);

  // Call at the start of every BC: the checkers still show the BC before, which the model has just run
  void sample();

  // Count the samples and report the mismatches beyond the first few
  void report();

  // Every region must hold no slot row
  void check_empty(const std::string& when);

  int most() const { return most_; }
  int64_t full_samples() const { return full_samples_; }

 private:
  Harness& h_;
  RegionSignal signal_;
  bool failed_ = false;
  int64_t samples_ = 0;
  int64_t mismatches_ = 0;
  int64_t full_samples_ = 0;
  int most_ = 0;
};

}  // namespace harness
