// Triggered entries left in the regions

#include "region_check.h"

#include <cstring>
#include <set>

#include "verilated_vpi.h"

namespace harness {

namespace {

constexpr const char* kCountName = "chk_triggered_count";
constexpr int kCountWidth = 8;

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

// Generate blocks show as internal scopes, instances as modules; visit each scope once
void visit(vpiHandle scope, std::set<std::string>& seen, std::vector<RegionTriggered>& found,
           std::string& error) {
  const char* full_name = vpi_get_str(vpiFullName, scope);
  std::string name = full_name ? full_name : "";
  if (!seen.insert(name).second) return;

  // Read the count of a checker scope
  if (vpiHandle signal = signal_named(scope, kCountName)) {
    int width = vpi_get(vpiSize, signal);
    if (width != kCountWidth && error.empty()) {
      error = name + "." + kCountName + " is " + std::to_string(width) + " bits wide, expected " +
              std::to_string(kCountWidth);
    }
    s_vpi_value value;
    value.format = vpiIntVal;
    vpi_get_value(signal, &value);
    found.push_back({name, value.value.integer});
  }

  for (int kind : {vpiModule, vpiInternalScope}) {
    vpiHandle children = vpi_iterate(kind, scope);
    if (!children) continue;
    while (vpiHandle child = vpi_scan(children)) visit(child, seen, found, error);
  }
}

}  // namespace

std::vector<RegionTriggered> read_region_triggered_counts(std::string& error) {
  std::vector<RegionTriggered> found;
  std::set<std::string> seen;
  vpiHandle tops = vpi_iterate(vpiModule, nullptr);
  if (!tops) {
    error = "the simulator lists no top scope through public access";
    return found;
  }
  while (vpiHandle top = vpi_scan(tops)) visit(top, seen, found, error);
  return found;
}

}  // namespace harness
