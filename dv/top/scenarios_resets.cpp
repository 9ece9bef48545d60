// Reset start sweeps

#include <string>

#include "scenario_helpers.h"
#include "scenarios.h"

namespace harness {

namespace {

using namespace helpers;

constexpr int kLastOffset = 12;
constexpr int kMatrixPhases[] = {3, 9};
constexpr int kPeripheryPhases[] = {8, 2};

// The tags of matrix_reset_stages, with the reset started offset BCs after the
// reference start and at the given clk_480 phase. Everything timed from the
// reset moves with it, so each tag meets the reset at the same stage.
void matrix_reset_offset(Harness& h, int offset, int phase) {
  setup(h, kShortLatency, kLanesTwo);
  h.commands().set_auto_reads(false);
  int regions = 2 * h.region_rows();
  auto grid = [&h](int64_t bc) { return h.commands().frame_start_bc_at_or_after(bc); };

  // Tag 4 drains every pixel, tag 8 is read behind it, and tag 12 stays unread
  int64_t base = grid(h.bc() + kShortLatency + 40);
  int64_t reset_bc = base + 40 + offset;
  int64_t reset_end_bc = reset_bc + 20;
  hit_every_pixel(h, base - kShortLatency, 2);
  h.commands().trigger_at(base, 1);
  h.hit(1, 1, base + 4 - kShortLatency, 2);
  h.commands().trigger_at(base + 4, 3);
  h.commands().place_frame(base + 16, read_frame(4));
  h.hit(2, 2, base + 28 - kShortLatency, 2);
  h.commands().trigger_at(base + 28, 2);
  h.commands().place_frame(base + 32, read_frame(8));

  // Tag 20 is triggered during the reset and tag 24 just after it, both for BCs
  // before its end, and tag 28 names a BC just after the end
  h.commands().trigger_at(grid(reset_bc + 4), 5);
  h.commands().trigger_at(grid(reset_end_bc + 4), 6);
  int64_t window = grid(reset_end_bc + 4 + kShortLatency) - kShortLatency;
  h.hit(3, 5, window, 2);
  for (int region = 0; region < regions; region++) {
    int pixel = region % kPixelsPerRegion;
    h.hit(region_pixel_col(1, region, pixel), region_pixel_row(region, pixel), window, 1);
  }
  h.commands().trigger_at(window + kShortLatency, 7);

  // Reset, then a register read and the reads of tags 12, 20 and 24
  h.matrix_reset(kEdgesPerBc * reset_bc + phase, kEdgesPerBc * reset_end_bc + 5);
  int64_t access = grid(reset_end_bc) - 2 * kBcsPerFrame;
  auto register_read = read_register_frames(h.registers().address("TRIG_ACCEPTED"));
  h.scoreboard().expect_register_read(h.registers().address("TRIG_ACCEPTED"));
  h.commands().place_frame(access, register_read[0]);
  h.commands().place_frame(access + kBcsPerFrame, register_read[1]);
  h.commands().place_frame(access + 2 * kBcsPerFrame, read_frame(12));
  h.commands().place_frame(access + 4 * kBcsPerFrame, read_frame(20));
  h.commands().place_frame(access + 6 * kBcsPerFrame, read_frame(24));
  h.progress("matrix reset from edge " + std::to_string(kEdgesPerBc * reset_bc + phase) + " (BC " +
             std::to_string(reset_bc) + ", " + std::to_string(offset) + " after the reference start)");
  run_to_bc(h, window + kShortLatency + 8);
  h.commands().read_tag(28);
  h.drain();

  // One event per tag, flagged as the matrix reset rule gives it
  for (int tag : {4, 8, 12, 20, 24, 28}) {
    auto events = events_of_tag(h, tag);
    if (!h.check(events.size() == 1 && !events[0]->tag_unknown,
                 "tag " + std::to_string(tag) + ": expected one owner event")) {
      continue;
    }
    const ReceivedEvent& event = *events[0];
    h.progress("tag " + std::to_string(tag) + ": " + std::to_string(event.hits.size()) + " hits, MATRIX_RESET " +
               (event.matrix_reset_start ? "start " : "") + (event.matrix_reset_end ? "end" : ""));
    if (tag == 4 || tag == 8) {
      h.check(event.matrix_reset_end, "tag " + std::to_string(tag) + ": expected MATRIX_RESET in its end");
    } else if (tag == 28) {
      h.check(!event.matrix_reset_start && !event.matrix_reset_end && event.hits.size() == static_cast<size_t>(regions + 1),
              "tag 28 (first window after the reset): expected every hit and no MATRIX_RESET");
    } else {
      h.check(event.matrix_reset_start && event.matrix_reset_end,
              "tag " + std::to_string(tag) + ": expected MATRIX_RESET in its start and end");
    }
  }
  h.check_counters();
}

// periphery_reset_under_backpressure with the reset started offset BCs after
// its reference start and at the given clk_480 phase
void periphery_reset_offset(Harness& h, int offset, int phase) {
  setup(h, kLatencyMin, kLanesOne);
  h.set_bc_hook([&h](int64_t bc) {
    int64_t window = bc + 6;
    if (window % 4 == 0) hit_every_pixel(h, window, 2);
  });
  h.commands().set_trigger_rate(0.1);
  h.commands().set_read_delay(4);
  run_traffic(h, 800);

  // Reset the periphery alone, 16 BCs after the traffic plus the offset
  int64_t from = kEdgesPerBc * (h.bc() + 16 + offset) + phase;
  int64_t to = from + kEdgesPerBc * 30 + 7;
  h.periphery_reset(from, to);
  h.commands().set_trigger_rate(0.0);
  h.progress("periphery reset from edge " + std::to_string(from) + ", " + std::to_string(offset) +
             " BCs after the reference start");

  // Hits in the first cycles after the reset ends, triggered at the reset latency
  int64_t window = (to - h.window_phase()) / kEdgesPerBc;
  h.pulse(4, 4, to, to + 30);
  h.pulse(5, 5, to + 1, to + 30);
  h.pulse(6, 6, to + 11, to + 30);
  h.set_bc_hook(nullptr);
  h.run_edges(from + 1 - h.edge());

  // Lock again, then the first access in the very next frame
  int64_t frames_before = (to + kEdgesPerBc - h.commands().cursor_edge() + kEdgesPerFrame - 1) / kEdgesPerFrame;
  h.commands().send_sync_frames(static_cast<int>(std::max<int64_t>(0, frames_before)) + kSyncFramesAfterReset);
  int64_t chip_id = h.read("CHIP_ID");
  h.check(chip_id == h.registers().by_name("CHIP_ID").reset_value(), "CHIP_ID reads " + std::to_string(chip_id) +
                                                                         " after the periphery reset");
  int latency = h.registers().by_name("LATENCY").reset_value();
  h.commands().set_read_delay(10);
  h.commands().trigger_at(window + latency, -1);
  h.commands().trigger_at(window + 1 + latency, -1);

  // Then traffic on one lane
  h.commands().queue({{kFrameBcr}, "bcr"});
  h.write("LANES", kLanesOne);
  h.wait_commands();
  ClusterConfig clusters;
  clusters.pixel_rate_hz = 95e3;
  clusters.threshold_electrons = h.front_end().config().threshold_electrons;
  h.use_clusters(clusters);
  h.commands().set_trigger_rate(1.0 / 40.0);
  h.commands().set_read_delay(40);
  run_traffic(h, 400);
  conclude(h);
}

}  // namespace

std::vector<Scenario> reset_sweep_scenarios() {
  std::vector<Scenario> list;
  for (int phase : kMatrixPhases) {
    for (int offset = 0; offset <= kLastOffset; offset++) {
      list.push_back({"matrix_reset_offset" + std::to_string(offset) + "_phase" + std::to_string(phase), "resets",
                      [offset, phase](Harness& h) { matrix_reset_offset(h, offset, phase); }, 50000});
    }
  }
  for (int phase : kPeripheryPhases) {
    for (int offset = 0; offset <= kLastOffset; offset++) {
      list.push_back({"periphery_reset_offset" + std::to_string(offset) + "_phase" + std::to_string(phase), "resets",
                      [offset, phase](Harness& h) { periphery_reset_offset(h, offset, phase); }, 200000});
    }
  }
  return list;
}

}  // namespace harness
