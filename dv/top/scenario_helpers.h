// Helpers shared by the scenario files

#pragma once

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <initializer_list>
#include <string>
#include <utility>
#include <vector>

#include "harness.h"
#include "spec_constants.h"

namespace harness {
namespace helpers {

constexpr int kLanesOne = 0;
constexpr int kLanesTwo = 1;
constexpr int kLanesFour = 2;
constexpr int kShortLatency = 100;
constexpr int64_t kProgressBcs = 1000;

inline void setup(Harness& h, int latency, int lanes_code) {
  h.start(lanes_code);
  h.write("LATENCY", static_cast<uint16_t>(latency));
  h.wait_commands();
}

// Write registers in order, then wait until the chip has taken them
inline void write_registers(Harness& h, std::initializer_list<std::pair<const char*, uint16_t>> values) {
  for (const auto& [name, value] : values) h.write(name, value);
  h.wait_commands();
}

inline void run_traffic(Harness& h, int64_t bcs) {
  int64_t end = h.bc() + bcs;
  while (h.bc() < end && !h.scoreboard().hung()) {
    h.run_bcs(std::min(kProgressBcs, end - h.bc()));
    char text[160];
    std::snprintf(text, sizeof(text), "traffic: %zu triggers, %" PRId64 " events, %d errors",
                  h.commands().trigger_log().size(), h.scoreboard().events_compared(), h.errors());
    h.progress(text);
  }
}

inline void run_to_bc(Harness& h, int64_t bc) {
  if (h.bc() < bc) h.run_bcs(bc - h.bc());
}

inline void start_traffic(Harness& h, double rate_khz, double trigger_mhz, int read_delay_bcs,
                          ClusterConfig clusters = ClusterConfig()) {
  clusters.pixel_rate_hz = rate_khz * 1e3;
  clusters.threshold_electrons = h.front_end().config().threshold_electrons;
  if (rate_khz > 0) h.use_clusters(clusters);
  h.commands().set_trigger_rate(trigger_mhz / 40.0);
  h.commands().set_read_delay(read_delay_bcs);
}

inline void conclude(Harness& h) {
  h.drain();
  h.check_counters();
  h.check_pixel_config();
  h.print_metrics(h.metrics());
}

inline bool expect_register(Harness& h, const std::string& name, int64_t expected) {
  int64_t value = h.read(name);
  char text[128];
  std::snprintf(text, sizeof(text), "%s reads %" PRId64 ", expected %" PRId64, name.c_str(), value,
                expected);
  return h.check(value == expected, text);
}

inline std::vector<const ReceivedEvent*> events_of_tag(Harness& h, int tag) {
  std::vector<const ReceivedEvent*> found;
  for (const auto& event : h.scoreboard().received()) {
    if (event.tag == tag) found.push_back(&event);
  }
  return found;
}

// Pixel (col, row) of region pixel i of region q in a core column
inline int region_pixel_col(int core_col, int region, int pixel) {
  return core_col * kPixelColsPerCoreCol + (region % 2) * kPixelColsPerRegion + pixel % kPixelColsPerRegion;
}
inline int region_pixel_row(int region, int pixel) {
  return (region / 2) * kPixelRowsPerRegion + pixel / kPixelColsPerRegion;
}

inline void hit_every_pixel(Harness& h, int64_t window, int tot_bcs) {
  for (int col = 0; col < h.pixel_cols(); col++) {
    for (int row = 0; row < h.pixel_rows(); row++) h.hit(col, row, window, tot_bcs);
  }
}

// Every pixel pulses once every period BCs, in windows that are multiples of it
inline void storm(Harness& h, int period, int tot_bcs) {
  h.set_bc_hook([&h, period, tot_bcs](int64_t bc) {
    int64_t window = bc + 6;
    if (window % period == 0) hit_every_pixel(h, window, tot_bcs);
  });
}

// Send sync frames until a periphery reset ends and then the number that
// lock needs, so that the first command after them is taken
inline void relock_after_reset(Harness& h, int64_t to) {
  int64_t frames_before = (to + kEdgesPerBc - h.commands().cursor_edge() + kEdgesPerFrame - 1) / kEdgesPerFrame;
  h.commands().send_sync_frames(static_cast<int>(std::max<int64_t>(0, frames_before)) + kSyncFramesAfterReset);
}

// Reset sequences shared by the stress suite and the reset sweeps
// (scenarios_resets.cpp)
void matrix_reset_at(Harness& h, int offset, int phase);
void periphery_reset_traffic(Harness& h);
void periphery_reset_and_resume(Harness& h, int64_t from, const std::string& what);

// Events, truncated events and busy events received so far
struct EventTally {
  int events = 0;
  int busy = 0;
  int truncated = 0;
  int matrix_reset = 0;
  int64_t hits = 0;
};

inline EventTally tally_events(Harness& h) {
  EventTally tally;
  for (const auto& event : h.scoreboard().received()) {
    tally.events++;
    tally.busy += event.busy;
    tally.truncated += event.truncated;
    tally.matrix_reset += event.matrix_reset_start || event.matrix_reset_end;
    tally.hits += static_cast<int64_t>(event.hits.size());
  }
  return tally;
}

inline std::string describe(const EventTally& tally) {
  char text[160];
  std::snprintf(text, sizeof(text), "%d events, %" PRId64 " hits, %d with BUSY, %d truncated, %d with MATRIX_RESET",
                tally.events, tally.hits, tally.busy, tally.truncated, tally.matrix_reset);
  return text;
}

}  // namespace helpers
}  // namespace harness
