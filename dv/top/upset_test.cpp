// Forced upset in one register copy

#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <string>

#include "../model/jr_model.h"
#include "harness.h"
#include "spec_constants.h"
#include "verilated_vpi.h"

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
#define JR_STRING_OF(name) #name
#define JR_STRING(name) JR_STRING_OF(name)

namespace {

std::string plusarg(int argc, char** argv, const char* name) {
  std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  }
  return "";
}

// Flip one bit of a signal through VPI; false when the path is not found
bool flip_bit(const std::string& path, int bit) {
  vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
  if (!handle) return false;
  s_vpi_value value;
  value.format = vpiIntVal;
  vpi_get_value(handle, &value);
  value.value.integer ^= 1 << bit;
  vpi_put_value(handle, &value, nullptr, vpiNoDelay);
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  harness::save_command_line(argc, argv);
  uint32_t seed = static_cast<uint32_t>(std::stoul(plusarg(argc, argv, "seed").empty() ? "1" : plusarg(argc, argv, "seed")));

  // Paths of two copies of the LATENCY register, from the command line or the build
  std::string copies[2] = {plusarg(argc, argv, "upset_path_a"), plusarg(argc, argv, "upset_path_b")};
#ifdef JR_UPSET_PATH_A
  if (copies[0].empty()) copies[0] = JR_STRING(JR_UPSET_PATH_A);
#endif
#ifdef JR_UPSET_PATH_B
  if (copies[1].empty()) copies[1] = JR_STRING(JR_UPSET_PATH_B);
#endif

  harness::HarnessOptions options;
  options.name = "register_upset";
  options.seed = seed;
  options.core_cols = JR_CORE_COLS;
  options.region_rows = JR_REGION_ROWS;
  options.num_entries = JR_NUM_ENTRIES;
  options.num_slot_rows = JR_NUM_SLOT_ROWS;
  harness::Harness h(options);
  h.start(2);
  h.write("LATENCY", 200);
  h.wait_commands();
  h.check(h.read("LATENCY") == 200, "LATENCY does not read 200 before the upset");

  // Upset one copy, then the other, each while traffic runs
  for (const auto& path : copies) {
    if (!h.check(!path.empty() && flip_bit(path, 3),
                 "register copy '" + path + "' not found (set +upset_path_a= and +upset_path_b=)")) {
      break;
    }
    h.progress("flipped bit 3 of " + path);
    h.run_edges(2);
    h.check(h.read("LATENCY") == 200, "LATENCY reads a wrong value after an upset in " + path);
    h.commands().set_trigger_rate(1.0 / 40.0);
    h.commands().set_read_delay(30);
    harness::ClusterConfig clusters;
    clusters.pixel_rate_hz = 50e3;
    h.use_clusters(clusters);
    h.run_bcs(800);
  }
  h.drain();
  h.check_counters();
  int errors = h.finish();
  std::printf("%s\n", errors == 0 ? "1 passed, 0 failed" : "0 passed, 1 failed");
  return errors == 0 ? 0 : 1;
}
