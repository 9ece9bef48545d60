// Command sampler scenarios

#include <cinttypes>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../model/jr_model.h"
#include "scenario_helpers.h"
#include "scenarios.h"

namespace harness {

namespace {

using namespace helpers;

constexpr int kFramePhase = 4;
constexpr int kPowerUpReleaseBcs = 24;
constexpr int kPowerUpReleasePhase = 5;
constexpr int kPreambleAfterReleaseBcs = 5;
constexpr int kResetBcs = 20;
constexpr int kSyncFallingBit = 4;
constexpr int kSyncRisingBit = 12;
constexpr int kLateSyncFrames = 4;
constexpr int kLockedLatency = 40;
constexpr int kRandomRuns = 17;
constexpr int64_t kTrafficBcs = 3000;
const std::vector<int> kPreamble = {0, 1, 0, 1};

// Hold cmd_i at its last bit up to phase 4 of BC e + 5, where clk_480 edge 12 e + j first samples the
// release of rst_480_ni, then send the 0101 preamble and exactly eight sync frames. Every bit boundary
// after it meets a clk_480 edge. Returns the edge of the first bit of the first sync frame.
int64_t preamble_and_syncs(Harness& h, int64_t release_edge) {
  int64_t preamble = kEdgesPerBc * (release_edge / kEdgesPerBc + kPreambleAfterReleaseBcs) + kFramePhase;
  int64_t cursor = h.commands().cursor_edge();
  h.check(cursor <= preamble, "the command line is already filled past the preamble at edge " + std::to_string(preamble));
  h.commands().stretch_line(static_cast<int>(preamble - cursor));
  h.commands().insert_bits(kPreamble);
  h.commands().send_sync_frames(kSyncFramesAfterReset);
  return preamble + kEdgesPerCmdBit * static_cast<int64_t>(kPreamble.size());
}

// Release both resets in mid-BC with cmd_i low, as at power-up
int64_t power_up(Harness& h) {
  int64_t release = int64_t{kEdgesPerBc} * kPowerUpReleaseBcs + kPowerUpReleasePhase;
  h.periphery_reset(0, release);
  h.matrix_reset(0, release);
  return preamble_and_syncs(h, release);
}

// Reset the periphery alone while cmd_i is held, falling in the BC after the line filled so far
int64_t periphery_reset_with_preamble(Harness& h, int fall_phase, int release_phase) {
  int64_t fall_bc = h.commands().cursor_edge() / kEdgesPerBc + 1;
  int64_t from = kEdgesPerBc * fall_bc + fall_phase + 1;
  int64_t to = kEdgesPerBc * (fall_bc + kResetBcs) + release_phase;
  h.periphery_reset(from, to);
  int64_t first_sync = preamble_and_syncs(h, to);

  // Enter the reset before queueing, as the reset forgets the commands and reads the host has queued
  h.run_edges(from + 1 - h.edge());
  return first_sync;
}

// Wait for the next owner event of a tag received after the first `before` events
const ReceivedEvent* wait_for_event(Harness& h, int tag, size_t before, int64_t max_bcs) {
  const ReceivedEvent* found = nullptr;
  h.run_until(
      [&] {
        const auto& received = h.scoreboard().received();
        for (size_t i = before; i < received.size(); i++) {
          if (received[i].tag == tag && !received[i].tag_unknown) found = &received[i];
        }
        return found != nullptr;
      },
      max_bcs, "the event of tag " + std::to_string(tag));
  return found;
}

// The commands right after the sync frames: BCR, a LATENCY write and two register reads. Every read is
// compared with the model as it arrives, the LATENCY read also with the value written and the other with
// its reset value. Then the command counters are read, and a trigger of one hit shows that the BCR acted.
void check_commands_after_lock(Harness& h, uint16_t latency, const std::string& other, int run) {
  std::string what = "run " + std::to_string(run) + ": ";
  size_t first = h.scoreboard().register_values().size();
  h.commands().queue({{kFrameBcr}, "bcr"});
  h.write("LATENCY", latency);
  h.read_async(h.registers().address("LATENCY"));
  h.read_async(h.registers().address(other));
  if (!h.run_until([&h] { return h.scoreboard().register_reads_outstanding() == 0; }, 2000,
                   what + "the register reads after the sync frames")) {
    return;
  }

  // Compare the two reads with the values written and at reset
  const auto& values = h.scoreboard().register_values();
  if (!h.check(values.size() == first + 2, what + "expected two register reads")) return;
  char text[160];
  std::snprintf(text, sizeof(text), "%sLATENCY reads %u after the write of %u", what.c_str(), values[first].second, latency);
  h.check(values[first].second == latency, text);
  uint16_t reset = h.registers().by_name(other).reset_value();
  std::snprintf(text, sizeof(text), "%s%s reads 0x%04x, its reset value is 0x%04x", what.c_str(), other.c_str(),
                values[first + 1].second, reset);
  h.check(values[first + 1].second == reset, text);

  // Read the command counters, which the model predicts
  for (const char* name : {"CMD_BAD_FRAMES", "CMD_LOCK_LOSS"}) {
    expect_register(h, name, h.model().reg_value(h.registers().address(name)));
  }

  // Trigger one hit in a window after BCID 0, and read it
  int tag_base = run % 16;
  int64_t command_bc = h.commands().frame_start_bc_at_or_after(h.bc() + latency + 12);
  int64_t window = command_bc - latency;
  int col = (3 * run) % h.pixel_cols();
  int row = (7 * run + 1) % h.pixel_rows();
  size_t before = h.scoreboard().received().size();
  h.hit(col, row, window, 2);
  h.commands().set_read_delay(8);
  h.commands().trigger_at(command_bc, tag_base);
  const ReceivedEvent* event = wait_for_event(h, 4 * tag_base, before, latency + 400);
  if (!h.check(event != nullptr, what + "no event for the trigger after the BCR")) return;
  int bcid = h.bcid_of_window(window);
  std::snprintf(text, sizeof(text), "%sevent of window %" PRId64 " has BCID %d and %zu hits, expected BCID %d and 1 hit",
                what.c_str(), window, event->bcid, event->hits.size(), bcid);
  h.check(bcid >= 0 && event->bcid == bcid && event->hits.size() == 1, text);
}

void report_run(Harness& h, int run, int64_t changes_before, int64_t late_before, int errors_before) {
  char text[160];
  std::snprintf(text, sizeof(text), "run %d: %" PRId64 " of %" PRId64 " line changes with a late first sample, %s", run,
                h.commands().late_samples() - late_before, h.commands().line_changes() - changes_before,
                h.errors() == errors_before ? "commands acted as the model" : "errors above");
  h.progress(text);
}

// Frames in phase 4 after a power-up, with the first sample of one change of the line late in each of
// the first four sync frames: the rising step (bit 12) of syncs 0 and 2 and the falling step (bit 4) of
// syncs 1 and 3
void cmd_late_first_sample_locks(Harness& h) {
  int64_t first_sync = power_up(h);
  for (int sync = 0; sync < kLateSyncFrames; sync++) {
    int bit = sync % 2 == 0 ? kSyncRisingBit : kSyncFallingBit;
    h.commands().delay_first_sample(first_sync + int64_t{kEdgesPerFrame} * sync + kEdgesPerCmdBit * bit);
  }
  h.progress("power-up, then a 0101 preamble and eight sync frames from edge " + std::to_string(first_sync) +
             ", the first four with a late first sample");

  check_commands_after_lock(h, kLockedLatency, "CHIP_ID", 0);
  report_run(h, 0, 0, 0, 0);
  h.check(h.commands().late_samples() == kLateSyncFrames,
          "expected " + std::to_string(kLateSyncFrames) + " late first samples, the line had " +
              std::to_string(h.commands().late_samples()));
  h.drain();
  h.check_counters();
}

// The first sample of every change of the line late or not at random, through a power-up and sixteen
// periphery resets, each with its own seed and followed by exactly eight sync frames and the commands,
// then traffic under triggers
void cmd_late_first_sample_random(Harness& h) {
  const std::vector<std::string> others = {"CHIP_ID", "SIZE_CAP", "TAG_TIMEOUT", "BUSY_HIGH", "ALIGN_PERIOD"};
  std::mt19937 random(h.seed());
  for (int run = 0; run < kRandomRuns; run++) {
    int errors = h.errors();
    int64_t changes = h.commands().line_changes();
    int64_t late = h.commands().late_samples();
    uint32_t seed = h.seed() * 131u + static_cast<uint32_t>(run);
    h.commands().set_random_late_samples(true, seed);
    uint16_t latency = static_cast<uint16_t>(kLatencyMin + random() % 100);
    int64_t first_sync = 0;
    if (run == 0) {
      first_sync = power_up(h);
    } else {
      first_sync = periphery_reset_with_preamble(h, run % kEdgesPerBc, (7 * run) % kEdgesPerBc);
    }
    h.progress("run " + std::to_string(run) + " (late sample seed " + std::to_string(seed) + "): " +
               (run == 0 ? "power-up" : "periphery reset") + ", sync frames from edge " + std::to_string(first_sync) +
               ", LATENCY " + std::to_string(latency));
    check_commands_after_lock(h, latency, others[static_cast<size_t>(run) % others.size()], run);
    report_run(h, run, changes, late, errors);
  }

  // Traffic with every change of the line still late or not at random
  h.progress("traffic with late first samples at random");
  start_traffic(h, 50.0, 1.0, 40);
  run_traffic(h, kTrafficBcs);
  conclude(h);
  int64_t late = h.commands().late_samples();
  int64_t changes = h.commands().line_changes();
  h.progress(std::to_string(late) + " of " + std::to_string(changes) + " line changes had a late first sample");
  h.check(late > 0 && late < changes, "the line changes were not late at random");
}

}  // namespace

std::vector<Scenario> command_sampler_scenarios() {
  std::vector<Scenario> list;
  list.push_back({"cmd_late_first_sample_locks", "commands", cmd_late_first_sample_locks, 50000});
  list.push_back({"cmd_late_first_sample_random", "commands", cmd_late_first_sample_random, 50000});
  return list;
}

}  // namespace harness
