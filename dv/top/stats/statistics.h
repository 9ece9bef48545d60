// Statistics of the long runs

#pragma once

#include <cstdint>
#include <string>
#include <utility>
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
  int region_rows() const { return region_rows_; }

  // Region hit BCs of a region row by the number of pixels over threshold (index 0 unused)
  const std::vector<int64_t>& row_hit_counts(int region_row) const { return row_hits_[static_cast<size_t>(region_row)]; }

 private:
  int pixel_rows_;
  int region_rows_;
  std::vector<int64_t> hit_bcs_;
  std::vector<int64_t> last_crossing_;
  std::vector<int> pixels_now_;
  std::vector<size_t> touched_;
  std::vector<std::vector<int64_t>> row_hits_;
  int64_t crossings_ = 0;
};

// Hits per latency-buffer entry and slot-row fill of a run, written for dv/top/stats/slot_pool.py
class SlotData {
 public:
  SlotData(int region_rows, int slot_rows);

  // Add the hits of one triggered event, one entry per region that holds any
  template <typename HitList>
  void add_event(const HitList& hits) {
    std::vector<std::pair<int, int>> regions;
    for (const auto& hit : hits) regions.emplace_back(hit.col / kRegionCols, hit.row / kRegionRows);
    add_regions(regions);
  }

  // Add one sample of the slot rows a region holds, to the fill named
  void add_fill(const std::string& name, int slot_rows);

  int64_t entries() const;
  int64_t fill_samples(const std::string& name) const;

  // Counter totals of the run (hits, STAGING_FULL, BUFFER_FULL and so on) go in a line of their own
  bool write(const std::string& path, const RegionRates& rates, int latency, double hold_bcs, int entries, bool toa,
             const char* tot_mode, const std::vector<uint64_t>& counters) const;

 private:
  static constexpr int kRegionCols = 4;
  static constexpr int kRegionRows = 4;
  void add_regions(std::vector<std::pair<int, int>>& regions);

  int slot_rows_;
  int64_t events_ = 0;
  std::vector<std::vector<int64_t>> entry_hits_;
  std::vector<std::pair<std::string, std::vector<int64_t>>> fills_;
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

// Hit data bits of an event from its event end: full data blocks and the valid bits of the last
int64_t hit_data_bits(int data_blocks, int last_valid_bits);

// Quotient, 0 when the divisor is 0
double ratio(int64_t numerator, int64_t denominator);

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
