// Tag timeout, frame phase, STATUS and alignment scenarios

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "../model/jr_model.h"
#include "scenario_helpers.h"
#include "scenarios.h"
#include "spec_constants.h"

namespace harness {

namespace {

using namespace helpers;

constexpr int64_t kWatchdogEdges = 50000;
constexpr int kBcrToZeroBcs = 4;
constexpr double kTrafficRateKhz = 50.0;
constexpr double kTrafficTriggerMhz = 2.0;

// Place frames in consecutive frame slots from the first slot at or after this BC
int64_t place_from(Harness& h, int64_t bc, const std::vector<uint16_t>& frames) {
  int64_t earliest = std::max(bc, h.commands().next_frame_bc() + kBcsPerFrame);
  int64_t first = h.commands().frame_start_bc_at_or_after(earliest);
  for (size_t i = 0; i < frames.size(); i++) {
    h.commands().place_frame(first + kBcsPerFrame * static_cast<int64_t>(i), frames[i]);
  }
  return first;
}

// Release edge of a command whose last frame was placed in the slot of this BC, for frames in phase
int64_t release_edge(int64_t last_frame_bc) {
  return kEdgesPerBc * (last_frame_bc + kBcsPerFrame) + kCommandReleasePhase;
}

const ReceivedEvent* last_event_of_tag(Harness& h, int tag) {
  auto events = events_of_tag(h, tag);
  return events.empty() ? nullptr : events.back();
}

// ---------------------------------------------------------------------------
// Tag timeout

constexpr int kFirstTimeoutTag = 24;
constexpr int kTimeoutTags = 12;
constexpr int kLoweredTimeout = 20;

// Trigger tags 24 to 35 in twelve consecutive BCs, each over one hit, then lower TAG_TIMEOUT so that
// all twelve are due at once. They time out as 24 and 32 in BC b + 1, 25 and 33 in BC b + 2, and so
// on up to 31 in BC b + 8, b being the BC of the write. Returns b.
int64_t lower_timeout_under_pending_tags(Harness& h) {
  int64_t first = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 20);
  for (int tag = kFirstTimeoutTag; tag < kFirstTimeoutTag + kTimeoutTags; tag++) {
    int64_t command_bc = first + tag - kFirstTimeoutTag;
    h.hit(tag % h.pixel_cols(), tag - kFirstTimeoutTag, command_bc - kShortLatency, 1);
    h.commands().trigger_at(command_bc, tag / kBcsPerFrame);
  }
  auto frames = write_register_frames(h.registers().address("TAG_TIMEOUT"), kLoweredTimeout);
  int64_t write_bc = place_from(h, first + 40, frames);
  int64_t release_bc = write_bc + kBcsPerFrame * static_cast<int64_t>(frames.size());
  h.progress("tags 24 to 35 triggered from command BC " + std::to_string(first) + ", TAG_TIMEOUT lowered in BC " +
             std::to_string(release_bc));
  return release_bc;
}

void timeout_one_per_group(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  h.commands().set_auto_reads(false);

  // Read tag 31 in BC b + 4, while it is still pending: its owner event carries its hit
  int64_t release_bc = lower_timeout_under_pending_tags(h);
  h.commands().place_frame(release_bc, read_frame(31));
  run_to_bc(h, release_bc + 300);
  const ReceivedEvent* owner = last_event_of_tag(h, 31);
  h.check(owner != nullptr && !owner->tag_unknown && owner->hits.size() == 1,
          "the read of tag 31 released in BC b + 4 is not its owner with one hit");
  expect_register(h, "TAG_TIMEOUTS", kTimeoutTags - 1);

  // Read tags 35 and 31 in the BCs of their timeouts, b + 4 and b + 8, after which both are unknown
  h.write("TAG_TIMEOUT", 0);
  h.wait_commands();
  release_bc = lower_timeout_under_pending_tags(h);
  h.commands().place_frame(release_bc, read_frame(35));
  h.commands().place_frame(release_bc + kBcsPerFrame, read_frame(31));
  run_to_bc(h, release_bc + 300);
  for (int tag : {35, 31}) {
    const ReceivedEvent* event = last_event_of_tag(h, tag);
    h.check(event != nullptr && event->tag_unknown && event->hits.empty(),
            "the read of tag " + std::to_string(tag) + " released in the BC of its timeout found the tag pending");
  }
  expect_register(h, "TAG_TIMEOUTS", 2 * kTimeoutTags - 1);
  h.commands().set_auto_reads(true);
  conclude(h);
}

// ---------------------------------------------------------------------------
// Frame phase

// Lose lock, move the frame grid so that every first bit is first sampled at this phase of its BC,
// and lock again
void move_frame_phase(Harness& h, int sample_phase) {
  std::vector<uint16_t> invalid(kBadFramesToLoseLock, make_frame(kSymbolInvalid, kSymbolInvalid));
  int64_t first = place_from(h, 0, invalid);
  run_to_bc(h, first + kBcsPerFrame * (kBadFramesToLoseLock + 1) + 1);
  int phase = static_cast<int>(h.commands().cursor_edge() % kEdgesPerBc);
  int shift = (sample_phase - phase + kEdgesPerBc) % kEdgesPerBc;
  h.commands().stretch_line(shift == 0 ? kEdgesPerBc : shift);
  h.lock();
  h.wait_commands();
  h.check(h.commands().cursor_edge() % kEdgesPerBc == sample_phase, "frame grid not at the sample phase asked for");
}

// A frame first sampled at edge 12 f + 5 changes in phase 4 and starts at command BC f; one first
// sampled at 12 f + 6 changes in phase 5 and starts at f + 1. Each gets a BC reset, a trigger of one
// position over a hit in each of the two windows it could name, and a read.
void frame_phase_4_and_5(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  struct Case {
    int change_phase;
    int tag_base;
  };
  for (const Case& item : {Case{4, 10}, Case{5, 11}}) {
    move_frame_phase(h, item.change_phase + 1);
    int64_t lead = item.change_phase <= kInPhaseLastChangePhase ? 0 : 1;
    std::string what = "first bit changing in phase " + std::to_string(item.change_phase);

    // BC reset, then a trigger frame whose position 0 names command BC slot + lead
    int64_t bcr_slot = place_from(h, h.bc() + 8, {kFrameBcr});
    int64_t slot = h.commands().frame_start_bc_at_or_after(bcr_slot + kShortLatency + 24);
    int tag = item.tag_base * kBcsPerFrame;
    h.hit(0, 2, slot - kShortLatency, 1);
    h.hit(1, 2, slot + 1 - kShortLatency, 1);
    h.commands().place_frame(slot, trigger_frame(8, item.tag_base));
    h.commands().place_frame(slot + 2 * kBcsPerFrame, read_frame(tag));

    // Add a host trigger, whose BCID the harness also checks, only where the host names its BC right
    int64_t host_bc = slot + 4 * kBcsPerFrame;
    if (lead == 0) {
      h.hit(2, 2, host_bc - kShortLatency, 1);
      h.commands().trigger_at(host_bc, -1);
    }
    run_to_bc(h, host_bc + 200);

    const ReceivedEvent* event = last_event_of_tag(h, tag);
    int expected_col = static_cast<int>(lead);
    bool named = event != nullptr && !event->tag_unknown && event->hits.size() == 1 &&
                 event->hits[0].col == expected_col;
    h.check(named, what + ": the trigger did not name command BC " + std::to_string(slot + lead));
    if (event != nullptr) {
      int64_t window = slot + lead - kShortLatency;
      int bcid = static_cast<int>((window - (bcr_slot + lead + kBcrToZeroBcs)) % kBcidModulo);
      h.check(event->bcid == bcid, what + ": BCID " + std::to_string(event->bcid) + ", expected " +
                                       std::to_string(bcid));
    }
    h.progress(what + " done");
  }
  conclude(h);
}

// ---------------------------------------------------------------------------
// STATUS

constexpr int kStatusRounds = 176;
constexpr int kStatusRegionsMax = 8;

// Rounds of 16 to 24 BCs, each with a trigger over one to eight regions, its read and a STATUS read,
// with watermarks of 1 and 0 so that busy_o follows every block in the queue. Each STATUS read must
// return busy_o of the cycle after its release.
void status_busy_after_release(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  write_registers(h, {{"BUSY_HIGH", 1}, {"BUSY_LOW", 0}, {"SIZE_CAP", 0xFFF}});
  int status = h.registers().address("STATUS");
  uint16_t busy_field = h.registers().field("STATUS", "busy", 1);
  auto frames = read_register_frames(status);
  size_t reads_before = h.scoreboard().register_values().size();

  // Place each round while its hits still lie ahead, and note busy_o around each release once the
  // model has passed it
  std::vector<int64_t> releases;
  std::vector<int> expected;
  int changes = 0;
  size_t judged = 0;
  int round = 0;
  int64_t start = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 40);
  h.set_bc_hook([&](int64_t bc) {
    while (round < kStatusRounds && start <= bc + kShortLatency + 30) {
      int tag = round % kNumTags;
      int position = tag % kBcsPerFrame;
      int64_t command_bc = start + position;
      for (int region = 0; region < round % kStatusRegionsMax + 1; region++) {
        h.hit(0, kPixelRowsPerRegion * region, command_bc - kShortLatency, 1);
      }
      h.commands().place_frame(start, trigger_frame(8 >> position, tag / kBcsPerFrame));
      h.commands().place_frame(start + kBcsPerFrame, read_frame(tag));
      h.commands().place_frame(start + 2 * kBcsPerFrame, frames[0]);
      h.commands().place_frame(start + 3 * kBcsPerFrame, frames[1]);
      h.scoreboard().expect_register_read(status);
      releases.push_back(release_edge(start + 3 * kBcsPerFrame));
      start += 4 * kBcsPerFrame + kBcsPerFrame * (round % 3);
      round++;
    }
    while (judged < releases.size() && releases[judged] + 1 <= h.model().now()) {
      int64_t edge = releases[judged++];
      bool before = h.model().busy_at(edge);
      bool after = h.model().busy_at(edge + 1);
      changes += before != after;
      expected.push_back(after ? 1 : 0);
    }
  });
  h.run_until([&] { return judged == static_cast<size_t>(kStatusRounds) &&
                           h.scoreboard().register_reads_outstanding() == 0; },
              int64_t{kStatusRounds} * 30 + 2000, "the STATUS rounds");
  h.set_bc_hook(nullptr);
  h.progress(std::to_string(round) + " rounds placed");

  // Compare each answer with busy_o, which the harness checks against the model in every cycle
  std::vector<uint32_t> values;
  const auto& answers = h.scoreboard().register_values();
  for (size_t i = reads_before; i < answers.size(); i++) {
    if (answers[i].first == status) values.push_back(answers[i].second);
  }
  h.check(values.size() == releases.size() && expected.size() == releases.size(),
          std::to_string(values.size()) + " STATUS answers and " + std::to_string(expected.size()) + " judged for " +
              std::to_string(releases.size()) + " reads");
  int wrong = 0;
  for (size_t i = 0; i < values.size() && i < expected.size(); i++) {
    int seen = (values[i] & busy_field) != 0;
    if (seen != expected[i] && wrong++ < 4) {
      h.error("STATUS read released at edge " + std::to_string(releases[i]) + " returned busy " + std::to_string(seen) +
              ", busy_o in the next cycle was " + std::to_string(expected[i]));
    }
  }
  h.progress(std::to_string(changes) + " of " + std::to_string(releases.size()) +
             " STATUS reads released in the cycle before busy_o changed");
  h.check(changes > 0, "no STATUS read was released in the cycle before busy_o changed");
  conclude(h);
}

// A matrix reset whose fall is first sampled at edge a is seen by the periphery from cycle a + 1.
// STATUS.matrix_reset is sampled in the cycle after the release, so a read released in cycle a or
// a + 1 returns matrix_reset 1 and one released in cycle a - 1 returns 0.
void status_matrix_reset_at_release(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  int status = h.registers().address("STATUS");
  uint16_t in_reset = h.registers().field("STATUS", "matrix_reset", 1);
  for (int early : {1, 0, -1}) {
    size_t reads_before = h.scoreboard().register_values().size();
    int64_t first = place_from(h, h.bc() + 8, read_register_frames(status));
    h.scoreboard().expect_register_read(status);
    int64_t release = release_edge(first + kBcsPerFrame);
    h.matrix_reset(release - early, release + 3 * kEdgesPerBc);
    run_to_bc(h, release / kEdgesPerBc + 200);

    const auto& answers = h.scoreboard().register_values();
    bool answered = answers.size() > reads_before && answers.back().first == status;
    bool seen = answered && (answers.back().second & in_reset) != 0;
    h.check(answered && seen == (early >= 0), "STATUS read released at edge " + std::to_string(release) +
                                                  " with the reset fall first sampled at edge " +
                                                  std::to_string(release - early) + " returned matrix_reset " +
                                                  std::to_string(seen));
  }
  conclude(h);
}

// ---------------------------------------------------------------------------
// Alignment stripes

// Lane 0 decisions of the model and lane 0 alignment blocks of the chip, by stripe
struct AlignmentLog {
  std::vector<int64_t> model_edges;
  std::vector<bool> model_aligned;
  int64_t model_slots = 0;
  std::vector<std::pair<int64_t, int64_t>> chip;  // edge on the lane, stripe since the receiver aligned
};

constexpr int kLanesActive = 4;

void watch_alignment(Harness& h, AlignmentLog& log) {
  h.model().set_slot_trace([&log](int64_t edge, char kind, int, int64_t) {
    if (log.model_slots++ % kLanesActive != 0) return;
    log.model_edges.push_back(edge);
    log.model_aligned.push_back(kind == 'A');
  });
  h.stream().set_block_trace([&log](int64_t edge, int64_t slot, char kind) {
    if (kind == 'A' && slot % kLanesActive == 0) log.chip.emplace_back(edge, slot / kLanesActive);
  });
}

// Pair a chip alignment stripe with the model's latest one decided shortly before it on the lanes,
// then compare the stripe counts from that pair to every other chip alignment stripe. The first ones
// after a reset are skipped as anchors, because the receiver stamps the blocks it held before block
// lock with the cycle of the lock.
void compare_alignment(Harness& h, const AlignmentLog& log) {
  std::vector<std::pair<int64_t, int64_t>> model;
  for (size_t stripe = 0; stripe < log.model_aligned.size(); stripe++) {
    if (log.model_aligned[stripe]) model.emplace_back(log.model_edges[stripe], static_cast<int64_t>(stripe));
  }
  constexpr int64_t kPairWindowEdges = 100;
  int64_t chip_anchor = -1;
  int64_t model_anchor = -1;
  for (size_t i = 0; i < log.chip.size() && chip_anchor < 0; i++) {
    for (size_t k = 0; k < model.size(); k++) {
      int64_t lead = log.chip[i].first - model[k].first;
      if (lead >= 0 && lead <= kPairWindowEdges) {
        chip_anchor = static_cast<int64_t>(i);
        model_anchor = static_cast<int64_t>(k);
      }
    }
  }
  if (!h.check(chip_anchor >= 0, "no chip alignment stripe follows a model one on the lanes")) return;
  size_t compared = 0;
  for (size_t i = 0; i < log.chip.size(); i++) {
    int64_t index = model_anchor + static_cast<int64_t>(i) - chip_anchor;
    int64_t chip_stripes = log.chip[i].second - log.chip[static_cast<size_t>(chip_anchor)].second;
    if (index < 0 || index >= static_cast<int64_t>(model.size())) {
      h.error("alignment stripe " + std::to_string(chip_stripes) + " stripes from the paired one has no model stripe");
      break;
    }
    int64_t model_stripes = model[static_cast<size_t>(index)].second - model[static_cast<size_t>(model_anchor)].second;
    if (chip_stripes != model_stripes) {
      h.error("alignment stripe on the lanes at edge " + std::to_string(log.chip[i].first) + " lies " +
              std::to_string(chip_stripes) + " stripes from the paired one, the model's (decided at edge " +
              std::to_string(model[static_cast<size_t>(index)].first) + ") " + std::to_string(model_stripes));
      break;
    }
    compared++;
  }
  h.progress(std::to_string(compared) + " alignment stripes compared with the model");
}

// Stripes from the last alignment stripe to the first stripe that can take a write released at this
// edge, the stripe after the first lane 0 decision that follows the release
int64_t distance_at_write(const AlignmentLog& log, int64_t release) {
  size_t stripe = 1;
  while (stripe < log.model_edges.size() && log.model_edges[stripe - 1] <= release) stripe++;
  size_t last = stripe - 1;
  while (last > 0 && !log.model_aligned[last]) last--;
  return static_cast<int64_t>(stripe - last);
}

// ALIGN_PERIOD written during traffic, each write placed soon after an alignment stripe: lowered
// from 64 to 8 at about 25 stripes, raised to 32, lowered to 1 (acting as 2), raised to 64 and lowered
// to 5
void align_period_writes_mid_stream(Harness& h) {
  AlignmentLog log;
  watch_alignment(h, log);
  setup(h, kShortLatency, kLanesFour);
  start_traffic(h, kTrafficRateKhz, kTrafficTriggerMhz, 30);
  run_traffic(h, 400);

  int address = h.registers().address("ALIGN_PERIOD");
  int period = h.registers().by_name("ALIGN_PERIOD").reset_value();
  for (int value : {8, 32, 1, 64, 5}) {
    // Wait for the model's next alignment stripe, then write at the first free frame slot
    auto alignments = [&log] { return std::count(log.model_aligned.begin(), log.model_aligned.end(), true); };
    auto seen = alignments();
    h.run_until([&] { return alignments() > seen; }, 400, "an alignment stripe");
    auto frames = write_register_frames(address, static_cast<uint16_t>(value));
    int64_t first = place_from(h, h.bc(), frames);
    int64_t release = release_edge(first + kBcsPerFrame * static_cast<int64_t>(frames.size() - 1));
    run_to_bc(h, release / kEdgesPerBc + 200);

    int effective = std::max(value, kAlignPeriodMin);
    int64_t distance = distance_at_write(log, release);
    h.progress("ALIGN_PERIOD " + std::to_string(value) + " released at edge " + std::to_string(release) + ", " +
               std::to_string(distance) + " stripes after the last alignment stripe");
    if (effective < period) {
      h.check(distance > effective, "the write lowering ALIGN_PERIOD to " + std::to_string(value) +
                                        " came no later than its new period after an alignment stripe");
    }
    period = effective;
  }

  h.commands().set_trigger_rate(0.0);
  h.stop_clusters();
  run_traffic(h, 400);
  compare_alignment(h, log);
  h.model().set_slot_trace(nullptr);
  h.stream().set_block_trace(nullptr);
  conclude(h);
}

}  // namespace

std::vector<Scenario> spec_rule_scenarios() {
  return {
      {"timeout_one_per_group", "corners", timeout_one_per_group, kWatchdogEdges},
      {"frame_phase_4_and_5", "commands", frame_phase_4_and_5, kWatchdogEdges},
      {"status_busy_after_release", "commands", status_busy_after_release, kWatchdogEdges},
      {"status_matrix_reset_at_release", "commands", status_matrix_reset_at_release, kWatchdogEdges},
      {"align_period_writes_mid_stream", "flow", align_period_writes_mid_stream, kWatchdogEdges},
  };
}

}  // namespace harness
