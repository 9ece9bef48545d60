// Whole-matrix hits

#include <string>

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

struct WholeMatrix {
  int lanes_code;
  bool capped;
  int bcs;  // consecutive triggered BCs with every pixel hit
  bool read_counters = true;
  bool staggered = false;  // a quarter of the pixel columns in each BC, with long pulses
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
  h.wait_commands();
  h.commands().set_read_delay(6);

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
    } else {
      hit_every_pixel(h, window, setting.bcs == 1 ? 3 : 0);
    }
    h.commands().trigger_at(first + i, static_cast<int>(i / kBcsPerFrame));
  }

  // Lone hits on later triggers, one frame apart, while the train still drains
  int64_t later = h.commands().frame_start_bc_at_or_after(first + setting.bcs + 8);
  for (int i = 0; i < kLoneTriggers; i++) {
    int64_t command_bc = later + kBcsPerFrame * i + i % kBcsPerFrame;
    h.hit((5 * i) % h.pixel_cols(), (7 * i + 3) % h.pixel_rows(), command_bc - kShortLatency, 2);
    h.commands().trigger_at(command_bc, 8 + i);
  }
  h.progress("every pixel hit in " + std::to_string(setting.bcs) + " BCs from window " +
             std::to_string(first - kShortLatency));
  run_to_bc(h, later + kBcsPerFrame * kLoneTriggers + kTriggerDelayK + 40);
  if (setting.capped) {
    h.write("MON_CTRL", 0);
    h.wait_commands();
  }
  bool drained = h.drain();
  h.check(drained, "the events of the whole-matrix hits did not complete");
  h.progress(describe(tally_events(h)));

  // One event per trigger, and a lone hit in each later event
  for (int tag = 0; tag < setting.bcs; tag++) {
    auto events = events_of_tag(h, tag);
    h.check(events.size() == 1 && !events[0]->tag_unknown,
            "tag " + std::to_string(tag) + " of the train did not give one owner event");
  }
  if (setting.bcs == 1 && !setting.capped) {
    auto events = events_of_tag(h, 0);
    h.check(!events.empty() && events[0]->hits.size() == static_cast<size_t>(h.pixel_cols() * h.pixel_rows()),
            "the whole-matrix event does not hold every pixel");
  }
  // Busy and truncation must come on one lane
  if (setting.capped && setting.lanes_code == kLanesOne) {
    EventTally tally = tally_events(h);
    h.check(tally.busy > 0, "no event start carried BUSY");
    h.check(tally.truncated > 0, "no event was truncated");
  }
  for (int i = 0; i < kLoneTriggers; i++) {
    int tag = (8 + i) * kBcsPerFrame + i % kBcsPerFrame;
    auto events = events_of_tag(h, tag);
    h.check(events.size() == 1 && !events[0]->tag_unknown,
            "later tag " + std::to_string(tag) + " did not give one owner event");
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

// Outside the ci run, for the full matrix only
std::vector<Scenario> full_matrix_scenarios() {
  WholeMatrix full{kLanesFour, false, 1, false};
  return {{"whole_matrix_bc_full_chip", "full", [full](Harness& h) { whole_matrix(h, full); }, 2000000}};
}

}  // namespace harness
