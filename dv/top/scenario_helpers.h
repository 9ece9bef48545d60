// Helpers shared by the scenario files

#pragma once

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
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

inline void conclude(Harness& h) {
  h.drain();
  h.check_counters();
  h.check_pixel_config();
  h.print_metrics(h.metrics());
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
