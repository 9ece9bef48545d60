// Build size and run arguments

#pragma once

#include <cstring>
#include <string>

#include "harness.h"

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

namespace harness {

// Value of +name=value on the command line, or the fallback
inline std::string plusarg(int argc, char** argv, const char* name, const std::string& fallback) {
  std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  }
  return fallback;
}

// Harness options at the matrix size and buffer depths of this build
inline HarnessOptions build_options(const std::string& name, uint32_t seed) {
  HarnessOptions options;
  options.name = name;
  options.seed = seed;
  options.core_cols = JR_CORE_COLS;
  options.region_rows = JR_REGION_ROWS;
  options.num_entries = JR_NUM_ENTRIES;
  options.num_slot_rows = JR_NUM_SLOT_ROWS;
  return options;
}

}  // namespace harness
