// Region checker signals read by the harness

#include "region_check.h"

#include <algorithm>
#include <cstdlib>
#include <cstring>
#include <set>
#include <utility>

#include "../model/jr_model.h"
#include "harness.h"
#include "verilated_vpi.h"

namespace harness {

namespace {

constexpr const char* kCountName = "chk_triggered_count";
constexpr int kCountWidth = 8;
constexpr const char* kSlotRowsName = "chk_slot_rows_used";
constexpr int kSlotRowsWidth = 8;
constexpr int64_t kMismatchesShown = 5;

vpiHandle signal_named(vpiHandle scope, const char* name) {
  for (int kind : {vpiReg, vpiNet}) {
    vpiHandle iterator = vpi_iterate(kind, scope);
    if (!iterator) continue;
    while (vpiHandle child = vpi_scan(iterator)) {
      const char* child_name = vpi_get_str(vpiName, child);
      if (child_name && std::strcmp(child_name, name) == 0) {
        vpi_free_object(iterator);
        return child;
      }
    }
  }
  return nullptr;
}

struct Found {
  std::string scope;
  vpiHandle signal;
};

// Generate blocks show as internal scopes, instances as modules; visit each scope once
void visit(vpiHandle scope, const char* name, std::set<std::string>& seen, std::vector<Found>& found) {
  const char* full_name = vpi_get_str(vpiFullName, scope);
  std::string scope_name = full_name ? full_name : "";
  if (!seen.insert(scope_name).second) return;
  if (vpiHandle signal = signal_named(scope, name)) found.push_back({scope_name, signal});

  for (int kind : {vpiModule, vpiInternalScope}) {
    vpiHandle children = vpi_iterate(kind, scope);
    if (!children) continue;
    while (vpiHandle child = vpi_scan(children)) visit(child, name, seen, found);
  }
}

std::vector<Found> find_signals(const char* name, int width, std::string& error) {
  std::vector<Found> found;
  std::set<std::string> seen;
  vpiHandle tops = vpi_iterate(vpiModule, nullptr);
  if (!tops) {
    error = "the simulator lists no top scope through public access";
    return found;
  }
  while (vpiHandle top = vpi_scan(tops)) visit(top, name, seen, found);
  for (const auto& item : found) {
    int size = vpi_get(vpiSize, item.signal);
    if (size != width && error.empty()) {
      error = item.scope + "." + name + " is " + std::to_string(size) + " bits wide, expected " + std::to_string(width);
    }
  }
  return found;
}

int value_of(vpiHandle signal) {
  s_vpi_value value;
  value.format = vpiIntVal;
  vpi_get_value(signal, &value);
  return value.value.integer;
}

// Core column, region row and region column from the first three indices of a scope name,
// as in jr_top.gen_col[j].u_core_col.g_row[r].g_col[c]...
bool place_of(const std::string& scope, int& core_col, int& region) {
  int indices[3];
  int count = 0;
  size_t position = 0;
  while (count < 3 && (position = scope.find('[', position)) != std::string::npos) {
    indices[count++] = std::atoi(scope.c_str() + position + 1);
    position++;
  }
  if (count < 3) return false;
  core_col = indices[0];
  region = 2 * indices[1] + indices[2];
  return true;
}

}  // namespace

std::vector<RegionTriggered> read_region_triggered_counts(std::string& error) {
  std::vector<RegionTriggered> counts;
  for (const auto& item : find_signals(kCountName, kCountWidth, error)) {
    counts.push_back({item.scope, value_of(item.signal)});
  }
  return counts;
}

struct RegionSignal::Handles {
  bool searched = false;
  std::vector<vpiHandle> signals;
};

RegionSignal::RegionSignal(std::string name, int width)
    : name_(std::move(name)), width_(width), handles_(std::make_unique<Handles>()) {}

RegionSignal::~RegionSignal() = default;

const std::vector<RegionValue>& RegionSignal::read(std::string& error) {
  // Search the scopes once
  if (!handles_->searched) {
    handles_->searched = true;
    for (const auto& item : find_signals(name_.c_str(), width_, error_)) {
      RegionValue value;
      value.scope = item.scope;
      if (!place_of(item.scope, value.core_col, value.region) && error_.empty()) {
        error_ = "no core column and region in the scope name " + item.scope;
      }
      values_.push_back(value);
      handles_->signals.push_back(item.signal);
    }
    if (values_.empty() && error_.empty()) error_ = "no region checker exposes " + name_;
  }

  // Read every handle again
  error = error_;
  for (size_t i = 0; i < values_.size(); i++) values_[i].value = value_of(handles_->signals[i]);
  return values_;
}

SlotRowWatch::SlotRowWatch(Harness& h) : h_(h), signal_(kSlotRowsName, kSlotRowsWidth) {}

void SlotRowWatch::sample() {
  int64_t bc = h_.bc() - 1;
  if (bc < 1 || failed_) return;
  std::string error;
  const auto& values = signal_.read(error);
  size_t regions = static_cast<size_t>(h_.core_cols() * 2 * h_.region_rows());
  if (!h_.check(error.empty() && values.size() == regions,
                "slot-row fill: " + (error.empty() ? std::to_string(values.size()) + " region checkers expose " +
                                                         kSlotRowsName + ", the matrix has " + std::to_string(regions) +
                                                         " regions"
                                                   : error))) {
    failed_ = true;
    return;
  }
  for (const auto& region : values) {
    int expected = h_.model().slot_rows_shown(region.core_col, region.region, bc);
    samples_++;
    most_ = std::max(most_, region.value);
    if (region.value >= h_.num_slot_rows()) full_samples_++;
    if (expected == region.value) continue;
    mismatches_++;
    if (mismatches_ <= kMismatchesShown) {
      h_.error("slot-row fill of " + region.scope + " (column " + std::to_string(region.core_col) + ", region " +
               std::to_string(region.region) + ") in BC " + std::to_string(bc) + " is " + std::to_string(region.value) +
               ", the model holds " + std::to_string(expected));
    }
  }
}

void SlotRowWatch::report() {
  if (mismatches_ > kMismatchesShown) h_.error("slot-row fill differs from the model in " + std::to_string(mismatches_) + " samples");
  h_.progress("slot-row fill: " + std::to_string(samples_) + " samples, most " + std::to_string(most_) + " of " +
              std::to_string(h_.num_slot_rows()) + " rows, " + std::to_string(full_samples_) + " samples of a full pool, " +
              std::to_string(mismatches_) + " differ from the model");
  h_.check(samples_ > 0, "slot-row fill: no sample was read");
}

void SlotRowWatch::check_empty(const std::string& when) {
  std::string error;
  const auto& values = signal_.read(error);
  if (!h_.check(error.empty() && !values.empty(), "slot-row fill " + when + ": " + error)) return;
  int holding = 0;
  for (const auto& region : values) holding += region.value != 0;
  h_.check(holding == 0, "slot-row fill " + when + ": " + std::to_string(holding) + " regions still hold slot rows");
}

}  // namespace harness
