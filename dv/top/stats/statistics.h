// Statistics of the long runs

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "../../model/jr_model.h"
#include "../cluster_generator.h"

namespace stats {

constexpr double kNsPerEdge = 1000.0 / 480.0;

// Limits of the fill-histogram check against the Poisson prediction
struct HistogramTolerance {
  double mean_relative = 0.05;       // measured mean occupancy against the predicted mean
  double total_variation = 0.05;     // half the sum of absolute bin differences
};

// Region hit BCs, from the deposits of every crossing that pass a pixel threshold
class RegionRates {
 public:
  RegionRates(int pixel_cols, int pixel_rows);
  void crossing(const std::vector<harness::Deposit>& deposits, const std::vector<double>& thresholds);
  int regions() const { return static_cast<int>(hit_bcs_.size()); }
  int64_t crossings() const { return crossings_; }
  double hit_bcs_per_bc(int region) const;
  double row_hit_bcs_per_bc(int region) const;
  double mean_hit_bcs_per_bc() const;
  int64_t total_hit_bcs() const;

 private:
  int pixel_rows_;
  int region_rows_;
  std::vector<int64_t> hit_bcs_;
  std::vector<int64_t> last_crossing_;
  int64_t crossings_ = 0;
};

// Occupancy of an Erlang loss system of N entries with offered load A
std::vector<double> truncated_poisson(double offered, int entries);
double erlang_loss(double offered, int entries);

// Occupancy expected of a sampler that takes every region equally often. The rate of each region is the
// mean of its region row, as the track angle and so the cluster size depend on the row alone.
std::vector<double> predicted_fill(const RegionRates& rates, double hold_bcs, int entries);

struct HistogramComparison {
  int64_t samples = 0;
  double measured_mean = 0.0;
  double predicted_mean = 0.0;
  double total_variation = 0.0;
  bool passed = false;
};

HistogramComparison compare_fill(const std::vector<uint64_t>& counts, const std::vector<double>& predicted,
                                 const HistogramTolerance& tolerance);
void print_fill(const std::string& name, const std::vector<uint64_t>& counts, const std::vector<double>& predicted);

// Percentile of samples, nearest rank as the harness takes it
double percentile(std::vector<int64_t> samples, double fraction);

// Median, 90th and 99th percentile and maximum of clk_480 edge counts, in ns
std::string percentiles_ns(const std::vector<int64_t>& edges);

// Column counters of the model summed over the columns, and their names and totals as one list
std::vector<uint64_t> column_totals(const jr::Model& model, int core_cols);
std::string counter_list(const std::vector<uint64_t>& totals);

// Offered load of the regions against their latency buffer of the given entries
void print_offered_load(const std::string& name, const RegionRates& rates, double hold_bcs, int entries);

// Simulation speed of a run
void print_speed(const std::string& name, int64_t bcs, double seconds);

// Event lines under their header line; false when the file cannot be written
bool write_events(const std::string& path, const char* header, const std::string& lines);

}  // namespace stats
