// Whole-matrix hits

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "../model/jr_model.h"
#include "scenario_helpers.h"
#include "scenarios.h"

namespace harness {

namespace {

using namespace helpers;

constexpr int kTrainBcs = 14;
constexpr int kStaggeredBcs = 16;
constexpr int kStaggeredTotBcs = 3;
constexpr int kLoneTriggers = 8;
constexpr int kSmallCap = 2;
constexpr int kSmallBusyHigh = 1;
constexpr int kSmallBusyLow = 0;
constexpr int kTriggersAfterEventBcs = 400;

// Bound on the whole-matrix event: a region sends at most two slot rows, four
// with ToA, and a region row holds two regions
constexpr int kBeatsPerRegionRow = 4;
constexpr int kBeatsPerRegionRowToa = 8;
constexpr int kEventBcsPerBeat = 2;

struct WholeMatrix {
  int lanes_code;
  bool capped;
  int bcs;  // consecutive triggered BCs with every pixel hit
  bool read_counters = true;
  bool staggered = false;  // a quarter of the pixel columns in each BC, with long pulses
  int band_rows = 0;       // only the pixel rows below this one, when not 0
  double trigger_mhz = 0;  // random triggers through the event, when not 0
  bool toa = false;        // ToA on in linear mode
  bool cluster = false;    // ENC_CTRL.cluster set
};

// Events that answer the trigger sent in a command BC: those of its tag that
// start after its frame and before the next trigger of the same tag
std::vector<const ReceivedEvent*> events_of_trigger(Harness& h, int64_t command_bc) {
  const auto& log = h.commands().trigger_log();
  auto sent = std::find_if(log.begin(), log.end(),
                           [command_bc](const TriggerRecord& record) { return record.command_bc == command_bc; });
  if (sent == log.end()) return {};
  auto reused = std::find_if(sent + 1, log.end(), [&sent](const TriggerRecord& record) { return record.tag == sent->tag; });
  int64_t until = reused == log.end() ? INT64_MAX : reused->frame_edge;
  std::vector<const ReceivedEvent*> found;
  for (const ReceivedEvent* event : events_of_tag(h, sent->tag)) {
    if (event->start_edge > sent->frame_edge && event->start_edge < until) found.push_back(event);
  }
  return found;
}

// Busy cycles and pending tags of the model, which the harness holds equal to
// the chip in every cycle
struct EventWatch {
  int64_t counted_from = 0;
  int64_t counted_to = 0;
  int64_t busy_cycles = 0;
  int tags_pending_max = 0;
};

// Every pixel hit in one or more consecutive triggered BCs, then lone hits on
// later triggers whose events must still complete
void whole_matrix(Harness& h, const WholeMatrix& setting) {
  setup(h, kShortLatency, setting.lanes_code);

  // With a cap, half the slots go to monitor words, as two columns alone drain
  // no faster than one lane sends
  if (setting.capped) {
    h.write("SIZE_CAP", kSmallCap);
    h.write("BUSY_HIGH", kSmallBusyHigh);
    h.write("BUSY_LOW", kSmallBusyLow);
    h.write("SERVICE_RATIO", 2);
    h.write("MON_CTRL", 1);
  }
  if (setting.toa) {
    const RegisterMap& map = h.registers();
    h.write("TOT_CTRL", static_cast<uint16_t>(map.by_name("TOT_CTRL").reset_value() | map.field("TOT_CTRL", "toa", 1)));
  }
  if (setting.cluster) {
    const RegisterMap& map = h.registers();
    h.write("ENC_CTRL", static_cast<uint16_t>(map.by_name("ENC_CTRL").reset_value() | map.field("ENC_CTRL", "cluster", 1)));
  }
  h.wait_commands();
  h.commands().set_read_delay(6);

  // Random triggers pick free tags, so the directed ones do too
  bool random_triggers = setting.trigger_mhz > 0;
  EventWatch watch;
  if (random_triggers) {
    h.commands().set_trigger_rate(setting.trigger_mhz / 40.0);
    watch.counted_from = h.model().now() + 1;
    watch.counted_to = watch.counted_from;
    h.set_bc_hook([&h, &watch](int64_t) {
      for (; watch.counted_to <= h.model().now(); watch.counted_to++) {
        watch.busy_cycles += h.model().busy_at(watch.counted_to);
      }
      watch.tags_pending_max = std::max(watch.tags_pending_max, h.model().tags_pending());
    });
  }

  // With a cap, every pixel also a frame earlier, so that the block queue
  // still holds that event's blocks when the builder takes the next one
  int64_t first = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 40);
  if (setting.capped) {
    int64_t lead = first - kBcsPerFrame;
    hit_every_pixel(h, lead - kShortLatency, 2);
    h.commands().trigger_at(lead, 15);
  }

  // Every pixel in each BC of the train; pulses of two clk_480 cycles let a
  // pixel make a new edge in the next BC. Staggered, every pixel is hit every
  // fourth BC and stays high for three, so that the rows of four BCs wait in
  // the three staging rows of every region at once.
  for (int i = 0; i < setting.bcs; i++) {
    int64_t window = first - kShortLatency + i;
    if (setting.staggered) {
      for (int col = i % kPixelColsPerRegion; col < h.pixel_cols(); col += kPixelColsPerRegion) {
        for (int row = 0; row < h.pixel_rows(); row++) h.hit(col, row, window, kStaggeredTotBcs);
      }
    } else if (setting.band_rows > 0) {
      for (int col = 0; col < h.pixel_cols(); col++) {
        for (int row = 0; row < setting.band_rows; row++) h.hit(col, row, window, 3);
      }
    } else {
      hit_every_pixel(h, window, setting.bcs == 1 ? 3 : 0);
    }
    h.commands().trigger_at(first + i, random_triggers ? -1 : static_cast<int>(i / kBcsPerFrame));
  }

  // Lone hits on later triggers, one frame apart, while the train still drains
  int64_t later = h.commands().frame_start_bc_at_or_after(first + setting.bcs + 8);
  std::vector<int64_t> lone_bcs;
  for (int i = 0; i < kLoneTriggers; i++) {
    int64_t command_bc = later + kBcsPerFrame * i + i % kBcsPerFrame;
    h.hit((5 * i) % h.pixel_cols(), (7 * i + 3) % h.pixel_rows(), command_bc - kShortLatency, 2);
    h.commands().trigger_at(command_bc, random_triggers ? -1 : 8 + i);
    lone_bcs.push_back(command_bc);
  }
  h.progress("pixels hit in " + std::to_string(setting.bcs) + " BCs from window " +
             std::to_string(first - kShortLatency));
  run_to_bc(h, later + kBcsPerFrame * kLoneTriggers + kTriggerDelayK + 40);

  // Keep the random triggers going until the event has arrived, and for a while after it
  if (random_triggers) {
    int beats = setting.toa ? kBeatsPerRegionRowToa : kBeatsPerRegionRow;
    int64_t limit = h.bc() + kEventBcsPerBeat * h.core_cols() * h.region_rows() * beats + 4000;
    while (events_of_trigger(h, first).empty() && h.bc() < limit && !h.scoreboard().hung()) {
      h.run_bcs(std::min(kProgressBcs, limit - h.bc()));
      h.progress("waiting for the whole-matrix event: " + std::to_string(h.commands().trigger_log().size()) +
                 " triggers, " + std::to_string(h.scoreboard().events_compared()) + " events, " +
                 std::to_string(h.model().tags_pending()) + " tags pending");
    }
    run_traffic(h, kTriggersAfterEventBcs);
  }
  if (setting.capped) {
    h.write("MON_CTRL", 0);
    h.wait_commands();
  }
  bool drained = h.drain();
  h.set_bc_hook(nullptr);
  h.check(drained, "the events of the whole-matrix hits did not complete");
  h.progress(describe(tally_events(h)));

  // One event per trigger, and a lone hit in each later event
  for (int i = 0; i < setting.bcs; i++) {
    auto events = events_of_trigger(h, first + i);
    h.check(events.size() == 1 && !events[0]->tag_unknown,
            "trigger " + std::to_string(i) + " of the train did not give one owner event");
  }
  if (setting.bcs == 1 && !setting.capped) {
    auto events = events_of_trigger(h, first);
    int rows = setting.band_rows > 0 ? setting.band_rows : h.pixel_rows();
    h.check(!events.empty() && events[0]->hits.size() == static_cast<size_t>(h.pixel_cols() * rows),
            "the event of the hit BC does not hold every hit pixel");
    if (!events.empty()) {
      h.progress("whole-matrix event of tag " + std::to_string(events[0]->tag) + ": " +
                 std::to_string(events[0]->hits.size()) + " hits, start at BC " +
                 std::to_string(events[0]->start_edge / kEdgesPerBc) + ", end at BC " +
                 std::to_string(events[0]->end_edge / kEdgesPerBc));
    }
  }
  // Every event clustered, and the whole-matrix event's hit data
  if (setting.cluster) {
    int clustered = 0;
    for (const auto& event : h.scoreboard().received()) clustered += event.clustered;
    h.check(clustered == tally_events(h).events, std::to_string(clustered) + " of " + std::to_string(tally_events(h).events) +
                                                     " events carry CLUSTERED");
    auto events = events_of_trigger(h, first);
    if (!events.empty() && !events[0]->hits.empty()) {
      const ReceivedEvent& event = *events[0];
      int64_t bits = event.data_blocks == 0 ? 0 : int64_t{event.data_blocks - 1} * kPayloadBits + event.last_valid_bits;
      h.progress("whole-matrix event clustered: " + std::to_string(clustered) + " events CLUSTERED, " +
                 std::to_string(event.data_blocks) + " data blocks, " + std::to_string(bits) + " bits of hit data for " +
                 std::to_string(event.hits.size()) + " hits");
    }
  }

  // Busy and truncation must come on one lane
  if (setting.capped && setting.lanes_code == kLanesOne) {
    EventTally tally = tally_events(h);
    h.check(tally.busy > 0, "no event start carried BUSY");
    h.check(tally.truncated > 0, "no event was truncated");
  }
  for (int64_t command_bc : lone_bcs) {
    auto events = events_of_trigger(h, command_bc);
    h.check(events.size() == 1 && !events[0]->tag_unknown,
            "the later trigger at command BC " + std::to_string(command_bc) + " did not give one owner event");
  }
  if (random_triggers) {
    h.progress("busy_o high in " + std::to_string(watch.busy_cycles) + " of " +
               std::to_string(watch.counted_to - watch.counted_from) +
               " cycles, at most " + std::to_string(watch.tags_pending_max) + " tags pending, " +
               std::to_string(h.commands().trigger_log().size()) + " triggers sent, " +
               std::to_string(h.commands().host_tag_overflows()) + " held back for want of a free tag, " +
               std::to_string(h.model().reg_value(h.registers().address("TRIG_REFUSED"))) + " refused");
  }

  // Reading every column's counters takes thousands of BCs on the full matrix
  if (setting.read_counters) {
    h.check_counters();
  } else {
    h.progress("column counters not read back on this size");
  }
}

}  // namespace

std::vector<Scenario> whole_matrix_scenarios() {
  std::vector<Scenario> list;
  for (int bcs : {1, kTrainBcs}) {
    for (int lanes_code : {kLanesOne, kLanesFour}) {
      for (bool capped : {false, true}) {
        std::string name = std::string(bcs == 1 ? "whole_matrix_bc" : "whole_matrix_train") +
                           (lanes_code == kLanesOne ? "_1_lane" : "_4_lanes") + (capped ? "_capped" : "");
        WholeMatrix setting{lanes_code, capped, bcs};
        list.push_back({name, "matrix", [setting](Harness& h) { whole_matrix(h, setting); }, 200000});
      }
    }
  }
  return list;
}

// Registered after the random suite, so that the seeds of the earlier suites stay
std::vector<Scenario> staggered_scenarios() {
  std::vector<Scenario> list;
  for (int lanes_code : {kLanesOne, kLanesFour}) {
    WholeMatrix setting{lanes_code, false, kStaggeredBcs, true, true};
    list.push_back({std::string("whole_matrix_staggered") + (lanes_code == kLanesOne ? "_1_lane" : "_4_lanes"),
                    "matrix", [setting](Harness& h) { whole_matrix(h, setting); }, 200000});
  }
  return list;
}

// Outside the ci run. A whole-matrix event drains one beat per BC from each
// column in column order, about 19,000 BCs on the full matrix, so the band of
// the two lowest region rows (eight beats per column, which the column FIFOs
// hold) is the short case there. The event under random triggers runs on the
// 50 x 8 and 2 x 96 builds, with every counter read back.
std::vector<Scenario> full_matrix_scenarios() {
  WholeMatrix full{kLanesFour, false, 1, false};
  WholeMatrix band{kLanesFour, false, 1, false};
  band.band_rows = 2 * kPixelRowsPerRegion;
  WholeMatrix triggered{kLanesFour, false, 1};
  triggered.trigger_mhz = 1.0;
  WholeMatrix triggered_toa = triggered;
  triggered_toa.toa = true;
  WholeMatrix triggered_cluster = triggered;
  triggered_cluster.cluster = true;
  WholeMatrix triggered_toa_cluster = triggered_toa;
  triggered_toa_cluster.cluster = true;
  return {{"whole_matrix_bc_full_chip", "full", [full](Harness& h) { whole_matrix(h, full); }, 2000000},
          {"bottom_band_bc_full_chip", "full", [band](Harness& h) { whole_matrix(h, band); }, 2000000},
          {"whole_matrix_bc_random_triggers", "full", [triggered](Harness& h) { whole_matrix(h, triggered); },
           2000000},
          {"whole_matrix_bc_random_triggers_toa", "full",
           [triggered_toa](Harness& h) { whole_matrix(h, triggered_toa); }, 2000000},
          {"whole_matrix_bc_random_triggers_cluster", "full",
           [triggered_cluster](Harness& h) { whole_matrix(h, triggered_cluster); }, 2000000},
          {"whole_matrix_bc_random_triggers_toa_cluster", "full",
           [triggered_toa_cluster](Harness& h) { whole_matrix(h, triggered_toa_cluster); }, 2000000}};
}

}  // namespace harness
