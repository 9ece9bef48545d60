// Statistics of the long runs

#include "statistics.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <string>

#include "../spec_constants.h"

namespace stats {

namespace {
constexpr int kPixelsPerRegion = harness::kPixelRowsPerRegion * harness::kPixelColsPerRegion;
}  // namespace

RegionRates::RegionRates(int pixel_cols, int pixel_rows)
    : pixel_rows_(pixel_rows), region_rows_(pixel_rows / harness::kPixelRowsPerRegion) {
  size_t regions = static_cast<size_t>(pixel_cols / harness::kPixelColsPerRegion * region_rows_);
  hit_bcs_.assign(regions, 0);
  last_crossing_.assign(regions, -1);
  pixels_now_.assign(regions, 0);
  row_hits_.assign(static_cast<size_t>(region_rows_), std::vector<int64_t>(kPixelsPerRegion + 1, 0));
}

void RegionRates::crossing(const std::vector<harness::Deposit>& deposits, const std::vector<double>& thresholds) {
  // Count a region once per crossing in which one of its pixels passes threshold
  for (const auto& deposit : deposits) {
    if (deposit.electrons <= thresholds[static_cast<size_t>(deposit.col * pixel_rows_ + deposit.row)]) continue;
    size_t region = static_cast<size_t>(deposit.col / harness::kPixelColsPerRegion * region_rows_ +
                                        deposit.row / harness::kPixelRowsPerRegion);
    if (last_crossing_[region] == crossings_) {
      pixels_now_[region]++;
      continue;
    }
    last_crossing_[region] = crossings_;
    hit_bcs_[region]++;
    pixels_now_[region] = 1;
    touched_.push_back(region);
  }

  // Add the pixel count of every region hit in this crossing
  for (size_t region : touched_) {
    int pixels = std::min(pixels_now_[region], kPixelsPerRegion);
    row_hits_[region % static_cast<size_t>(region_rows_)][static_cast<size_t>(pixels)]++;
  }
  touched_.clear();
  crossings_++;
}

double RegionRates::hit_bcs_per_bc(int region) const {
  return crossings_ > 0 ? static_cast<double>(hit_bcs_[static_cast<size_t>(region)]) / static_cast<double>(crossings_)
                        : 0.0;
}

double RegionRates::row_hit_bcs_per_bc(int region) const {
  int row = region % region_rows_;
  int columns = regions() / region_rows_;
  int64_t total = 0;
  for (int column = 0; column < columns; column++) total += hit_bcs_[static_cast<size_t>(column * region_rows_ + row)];
  return crossings_ > 0 ? static_cast<double>(total) / static_cast<double>(crossings_) / columns : 0.0;
}

double RegionRates::mean_hit_bcs_per_bc() const {
  return regions() > 0 ? static_cast<double>(total_hit_bcs()) / static_cast<double>(crossings_) / regions() : 0.0;
}

int64_t RegionRates::total_hit_bcs() const {
  int64_t total = 0;
  for (int64_t count : hit_bcs_) total += count;
  return total;
}

std::vector<double> truncated_poisson(double offered, int entries) {
  // Build the terms A^n / n! by recursion, then normalise over 0..N
  std::vector<double> terms(static_cast<size_t>(entries) + 1);
  terms[0] = 1.0;
  for (int n = 1; n <= entries; n++) terms[static_cast<size_t>(n)] = terms[static_cast<size_t>(n) - 1] * offered / n;
  double sum = 0.0;
  for (double term : terms) sum += term;
  for (double& term : terms) term /= sum;
  return terms;
}

double erlang_loss(double offered, int entries) { return truncated_poisson(offered, entries).back(); }

std::vector<double> predicted_fill(const RegionRates& rates, double hold_bcs, int entries) {
  std::vector<double> fill(static_cast<size_t>(entries) + 1, 0.0);
  for (int region = 0; region < rates.regions(); region++) {
    auto occupancy = truncated_poisson(rates.row_hit_bcs_per_bc(region) * hold_bcs, entries);
    for (size_t n = 0; n < fill.size(); n++) fill[n] += occupancy[n] / rates.regions();
  }
  return fill;
}

HistogramComparison compare_fill(const std::vector<uint64_t>& counts, const std::vector<double>& predicted,
                                 const HistogramTolerance& tolerance) {
  HistogramComparison result;
  for (uint64_t count : counts) result.samples += static_cast<int64_t>(count);
  if (result.samples == 0 || counts.size() != predicted.size()) return result;
  for (size_t n = 0; n < counts.size(); n++) {
    double measured = static_cast<double>(counts[n]) / static_cast<double>(result.samples);
    result.measured_mean += measured * static_cast<double>(n);
    result.predicted_mean += predicted[n] * static_cast<double>(n);
    result.total_variation += 0.5 * std::fabs(measured - predicted[n]);
  }
  double relative = result.predicted_mean > 0 ? std::fabs(result.measured_mean / result.predicted_mean - 1.0) : 1.0;
  result.passed = relative <= tolerance.mean_relative && result.total_variation <= tolerance.total_variation;
  return result;
}

void print_fill(const std::string& name, const std::vector<uint64_t>& counts, const std::vector<double>& predicted) {
  uint64_t samples = 0;
  for (uint64_t count : counts) samples += count;
  std::printf("[%s] fill histogram: occupancy, samples, measured %%, Poisson %%\n", name.c_str());
  for (size_t n = 0; n < counts.size(); n++) {
    double measured = samples > 0 ? 100.0 * static_cast<double>(counts[n]) / static_cast<double>(samples) : 0.0;
    double expected = n < predicted.size() ? 100.0 * predicted[n] : 0.0;
    std::printf("[%s]   %2zu %10" PRIu64 " %8.3f %8.3f\n", name.c_str(), n, counts[n], measured, expected);
  }
}

double percentile(std::vector<int64_t> samples, double fraction) {
  if (samples.empty()) return 0.0;
  std::sort(samples.begin(), samples.end());
  size_t index = static_cast<size_t>(fraction * static_cast<double>(samples.size() - 1) + 0.5);
  return static_cast<double>(samples[index]);
}

int64_t hit_data_bits(int data_blocks, int last_valid_bits) {
  if (data_blocks == 0) return 0;
  return int64_t{data_blocks - 1} * harness::kPayloadBits + last_valid_bits;
}

double ratio(int64_t numerator, int64_t denominator) {
  return denominator != 0 ? static_cast<double>(numerator) / static_cast<double>(denominator) : 0.0;
}

std::string percentiles_ns(const std::vector<int64_t>& edges) {
  char text[120];
  std::snprintf(text, sizeof(text), "p50 %.0f ns, p90 %.0f ns, p99 %.0f ns, max %.0f ns", percentile(edges, 0.5) * kNsPerEdge,
                percentile(edges, 0.9) * kNsPerEdge, percentile(edges, 0.99) * kNsPerEdge, percentile(edges, 1.0) * kNsPerEdge);
  return text;
}

std::vector<uint64_t> column_totals(const jr::Model& model, int core_cols) {
  std::vector<uint64_t> totals(jr::kNumColumnCounters, 0);
  for (int counter = 0; counter < jr::kNumColumnCounters; counter++) {
    for (int col = 0; col < core_cols; col++) totals[static_cast<size_t>(counter)] += model.column_counter(col, counter);
  }
  return totals;
}

std::string counter_list(const std::vector<uint64_t>& totals) {
  const char* names[] = {"hits", "STAGING_FULL", "BUFFER_FULL", "TAG_REFUSED", "TAG_TIMEOUT", "TRUNCATED"};
  std::string list;
  for (size_t counter = 0; counter < totals.size(); counter++) {
    list += std::string(counter ? ", " : "") + names[counter] + " " + std::to_string(totals[counter]);
  }
  return list;
}

void print_offered_load(const std::string& name, const RegionRates& rates, double hold_bcs, int entries) {
  double offered = rates.mean_hit_bcs_per_bc() * hold_bcs;
  std::printf("[%s] regions see %.4f hit BCs per BC (%.2f million per second), A = %.2f entries, B(%d, A) = %.2e\n",
              name.c_str(), rates.mean_hit_bcs_per_bc(), rates.mean_hit_bcs_per_bc() * 40.0, offered, entries,
              erlang_loss(offered, entries));
}

void print_speed(const std::string& name, int64_t bcs, double seconds) {
  std::printf("[%s] %" PRId64 " BCs in %.1f s (%.1f BCs per second)\n", name.c_str(), bcs, seconds,
              seconds > 0 ? static_cast<double>(bcs) / seconds : 0.0);
}

SlotData::SlotData(int region_rows, int slot_rows)
    : slot_rows_(slot_rows), entry_hits_(static_cast<size_t>(region_rows), std::vector<int64_t>(kPixelsPerRegion + 1, 0)) {}

void SlotData::add_regions(std::vector<std::pair<int, int>>& regions) {
  // Count the hits of each region of the event, which is one entry of its triggered BC
  std::sort(regions.begin(), regions.end());
  for (size_t first = 0; first < regions.size();) {
    size_t next = first;
    while (next < regions.size() && regions[next] == regions[first]) next++;
    size_t row = static_cast<size_t>(regions[first].second);
    int hits = std::min(static_cast<int>(next - first), kPixelsPerRegion);
    if (row < entry_hits_.size()) entry_hits_[row][static_cast<size_t>(hits)]++;
    first = next;
  }
  events_++;
}

void SlotData::add_fill(const std::string& name, int slot_rows) {
  auto fill = std::find_if(fills_.begin(), fills_.end(), [&name](const auto& item) { return item.first == name; });
  if (fill == fills_.end()) {
    fills_.emplace_back(name, std::vector<int64_t>(static_cast<size_t>(slot_rows_) + 1, 0));
    fill = fills_.end() - 1;
  }
  int bin = std::max(0, std::min(slot_rows, slot_rows_));
  fill->second[static_cast<size_t>(bin)]++;
}

int64_t SlotData::entries() const {
  int64_t total = 0;
  for (const auto& row : entry_hits_) {
    for (int64_t count : row) total += count;
  }
  return total;
}

int64_t SlotData::fill_samples(const std::string& name) const {
  int64_t total = 0;
  for (const auto& fill : fills_) {
    if (fill.first != name) continue;
    for (int64_t count : fill.second) total += count;
  }
  return total;
}

bool SlotData::write(const std::string& path, const RegionRates& rates, int latency, double hold_bcs, int entries, bool toa,
                     const char* tot_mode, const std::vector<uint64_t>& counters) const {
  std::FILE* file = std::fopen(path.c_str(), "w");
  if (file == nullptr) return false;
  int regions_per_row = rates.region_rows() > 0 ? rates.regions() / rates.region_rows() : 0;
  std::fprintf(file, "# latency=%d hold_bcs=%.1f entries=%d slot_rows=%d toa=%d tot=%s\n", latency, hold_bcs, entries, slot_rows_,
               toa ? 1 : 0, tot_mode);
  std::fprintf(file, "kind,region_row,regions,samples,counts\n");

  // Region hit BCs by pixels over threshold, over every crossing
  for (int row = 0; row < rates.region_rows(); row++) {
    std::fprintf(file, "deposits,%d,%d,%" PRId64, row, regions_per_row, rates.crossings());
    for (int64_t count : rates.row_hit_counts(row)) std::fprintf(file, ",%" PRId64, count);
    std::fprintf(file, "\n");
  }

  // Entries of triggered BCs by hits, from the events
  for (size_t row = 0; row < entry_hits_.size(); row++) {
    std::fprintf(file, "entries,%zu,%d,%" PRId64, row, regions_per_row, events_);
    for (int64_t count : entry_hits_[row]) std::fprintf(file, ",%" PRId64, count);
    std::fprintf(file, "\n");
  }

  // Slot rows in use, one sample per region and BC
  for (const auto& fill : fills_) {
    std::fprintf(file, "%s,-1,%d,%" PRId64, fill.first.c_str(), rates.regions(), fill_samples(fill.first));
    for (int64_t count : fill.second) std::fprintf(file, ",%" PRId64, count);
    std::fprintf(file, "\n");
  }

  // Column counters summed over the columns
  std::fprintf(file, "counters,-1,%d,%" PRId64, rates.regions(), rates.crossings());
  for (uint64_t count : counters) std::fprintf(file, ",%" PRIu64, count);
  std::fprintf(file, "\n");
  bool written = std::ferror(file) == 0;
  return std::fclose(file) == 0 && written;
}

bool write_events(const std::string& path, const char* header, const std::string& lines) {
  std::FILE* file = std::fopen(path.c_str(), "w");
  if (file == nullptr) return false;
  std::fprintf(file, "%s\n%s", header, lines.c_str());
  std::fclose(file);
  return true;
}

}  // namespace stats
