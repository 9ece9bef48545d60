// Time of arrival scenarios

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "../model/jr_model.h"
#include "region_check.h"
#include "scenario_helpers.h"
#include "scenarios.h"
#include "spec_constants.h"

namespace harness {

namespace {

using namespace helpers;

constexpr int kSlotsPerRow = 8;
constexpr int kSlotRowBits = kFieldBits * kSlotsPerRow;
constexpr int kBeatsMax = 4;
constexpr int kCoreColBits = 6;
constexpr int kDirectedLatency = 32;
constexpr int kFrameCodes = 4;
constexpr int kFrameLengthMax = 64;
constexpr int64_t kWatchdogEdges = 50000;
constexpr int64_t kLongWatchdogEdges = 200000;
constexpr int kMismatchesShown = 5;

// Digital injection pixel configuration: trim 16, with and without injection enable
constexpr uint8_t kConfigInject = 0x82;
constexpr uint8_t kConfigQuiet = 0x80;

using Pixel = std::pair<int, int>;  // chip pixel column, pixel row
using Phases = std::map<Pixel, int>;

// ---------------------------------------------------------------------------
// Registers

uint16_t tot_ctrl(Harness& h, int mode, bool toa) {
  const RegisterMap& map = h.registers();
  uint16_t value = map.by_name("TOT_CTRL").reset_value();
  value &= static_cast<uint16_t>(~(map.field("TOT_CTRL", "mode", 0xFFFF) | map.field("TOT_CTRL", "toa", 0xFFFF)));
  return static_cast<uint16_t>(value | map.field("TOT_CTRL", "mode", static_cast<uint16_t>(mode)) |
                               map.field("TOT_CTRL", "toa", toa ? 1 : 0));
}

void write_layout(Harness& h, int mode, bool toa, bool suppress) {
  h.write("TOT_CTRL", tot_ctrl(h, mode, toa));
  h.write("ENC_CTRL", h.registers().field("ENC_CTRL", "tot_suppress", suppress ? 1 : 0));
}

const char* mode_name(int mode) {
  if (mode == kTotLinear) return "linear";
  if (mode == kTotDualSlope) return "dual-slope";
  return "binary";
}

std::string layout_name(int mode, bool toa, bool suppress) {
  return std::string(mode_name(mode)) + (toa ? ", ToA on" : ", ToA off") + (suppress ? ", ToT suppressed" : "");
}

// A register write while directed triggers and reads keep the command source busy: run until its
// frames are on the line, and return the BC by which it has been released
int64_t write_in_traffic(Harness& h, const std::string& name, uint16_t value) {
  h.write(name, value);
  int64_t group = h.commands().groups_queued();
  h.run_until([&h, group] { return h.commands().groups_sent() >= group; }, 2000, "the write of " + name);
  return h.commands().cursor_edge() / kEdgesPerBc + kBcsPerFrame + 1;
}

// Reset, lock, latency and lanes, then ToA on in linear mode
void toa_setup(Harness& h, int latency, int lanes_code) {
  setup(h, latency, lanes_code);
  h.write("TOT_CTRL", tot_ctrl(h, kTotLinear, true));
  h.wait_commands();
}

// Load a configuration byte per pixel column of a core column and pixel row, the same in every core column
void configure_pixels(Harness& h, const std::function<uint8_t(int chain, int row)>& config) {
  h.write("PIXCFG_COL", h.registers().field("PIXCFG_COL", "all", 1));
  h.write("PIXCFG_CTRL", 0);
  int bits = 8 * h.pixel_rows();

  // Bit n of a chain's stream ends at position 8 R - 1 - n, two steps per write
  for (int n = 0; n < bits; n += 2) {
    uint16_t word = 0;
    for (int step = 0; step < 2; step++) {
      int position = bits - 1 - (n + step);
      for (int chain = 0; chain < kPixelColsPerCoreCol; chain++) {
        if ((config(chain, position / 8) >> (position % 8)) & 1) word |= static_cast<uint16_t>(1 << (8 * step + chain));
      }
    }
    h.write("PIXCFG_DATA", word);
  }
  h.wait_commands();
  h.run_bcs(8);
  h.check_pixel_config();
}

// Frames in consecutive command slots from the first free slot at or after a BC
int64_t place_commands(Harness& h, const std::vector<uint16_t>& frames, int64_t earliest_bc) {
  int64_t first = h.commands().frame_start_bc_at_or_after(std::max(h.commands().next_frame_bc() + kBcsPerFrame, earliest_bc));
  int64_t slot = first;
  for (uint16_t frame : frames) {
    h.commands().place_frame(slot, frame);
    slot += kBcsPerFrame;
  }
  return first;
}

// ---------------------------------------------------------------------------
// Region geometry and coded record size

int region_of(int col, int row) { return 2 * (row / kPixelRowsPerRegion) + (col % kPixelColsPerCoreCol) / kPixelColsPerRegion; }
int pixel_of(int col, int row) { return (row % kPixelRowsPerRegion) * kPixelColsPerRegion + col % kPixelColsPerRegion; }

// Bits of the binary tree of a hitmap, halving the pixel range at every level
int tree_bits(uint16_t hitmap, int first, int size) {
  if (size == 1) return 0;
  int half = size / 2;
  uint16_t low = static_cast<uint16_t>((hitmap >> first) & ((1u << half) - 1));
  uint16_t high = static_cast<uint16_t>((hitmap >> (first + half)) & ((1u << half) - 1));
  if (!low && !high) return 0;
  int bits = low && !high ? 1 : 2;
  if (low) bits += tree_bits(hitmap, first, half);
  if (high) bits += tree_bits(hitmap, first + half, half);
  return bits;
}

int region_step_bits(int step) {
  if (step == 1) return 1;
  if (step >= 2 && step <= 9) return 5;
  return 10;
}

int hit_count(uint16_t hitmap) {
  int count = 0;
  for (; hitmap; hitmap &= static_cast<uint16_t>(hitmap - 1)) count++;
  return count;
}

// Coded bits of a record of a triggered event, up to the end of its hitmap, and in all
int record_header_bits(bool new_column, int step, uint16_t hitmap) {
  return 1 + (new_column ? kCoreColBits : 0) + region_step_bits(step) + tree_bits(hitmap, 0, kPixelsPerRegion);
}
int record_bits(bool new_column, int step, uint16_t hitmap, bool tot_present, bool toa_present) {
  int fields = (tot_present ? 1 : 0) + (toa_present ? 1 : 0);
  return record_header_bits(new_column, step, hitmap) + kFieldBits * fields * hit_count(hitmap);
}

// ---------------------------------------------------------------------------
// Events against the triggers that made them

// Owner events received from an index on, each with the window of its trigger, matched per tag in order
struct TriggeredEvent {
  const ReceivedEvent* event;
  int64_t window;
};

std::vector<TriggeredEvent> triggered_events(Harness& h, size_t first_trigger, size_t first_event) {
  std::map<int, std::deque<int64_t>> windows;
  const auto& triggers = h.commands().trigger_log();
  for (size_t i = first_trigger; i < triggers.size(); i++) windows[triggers[i].tag].push_back(triggers[i].window);
  std::vector<TriggeredEvent> found;
  const auto& received = h.scoreboard().received();
  for (size_t i = first_event; i < received.size(); i++) {
    const ReceivedEvent& event = received[i];
    if (event.tag_unknown || event.stream) continue;
    auto& queue = windows[event.tag];
    if (queue.empty()) continue;
    found.push_back({&event, queue.front()});
    queue.pop_front();
  }
  return found;
}

// Every hit of an event against the fine phases placed in its window. With TOA_PRESENT a hit
// carries its phase when its row stored ToA and code 15 when it did not.
int check_event_phases(Harness& h, const ReceivedEvent& event, const Phases& placed, bool stored_toa,
                       const std::string& what) {
  int wrong = 0;
  for (const auto& hit : event.hits) {
    auto found = placed.find({hit.col, hit.row});
    int expected = found == placed.end() ? -1 : (stored_toa ? found->second : kToaAbsent);
    bool match = found != placed.end() && (!event.toa_present || hit.toa == expected);
    h.check(match || wrong >= kMismatchesShown,
            what + ": pixel (" + std::to_string(hit.col) + "," + std::to_string(hit.row) + ") " +
                (found == placed.end() ? "was not hit in the window of tag " + std::to_string(event.tag)
                                       : "has ToA " + std::to_string(hit.toa) + ", expected " + std::to_string(expected)));
    if (!match) wrong++;
  }
  if (wrong > kMismatchesShown) h.error(what + ": " + std::to_string(wrong) + " hits differ in all");
  return wrong;
}

// Drain, check counters and configuration, and the slot pools left empty
void conclude_toa(Harness& h) {
  h.set_bc_hook(nullptr);
  h.drain();
  h.check_counters();
  h.check_pixel_config();
  h.slot_rows().check_empty("at the end");
  h.print_metrics(h.metrics());
}

uint64_t column_total(Harness& h, int counter) {
  uint64_t total = 0;
  for (int col = 0; col < h.core_cols(); col++) total += h.model().column_counter(col, counter);
  return total;
}

// ---------------------------------------------------------------------------
// Digital injection at every CAL_PHASE and WINDOW_PHASE

void digital_phases(Harness& h) {
  toa_setup(h, kDirectedLatency, kLanesFour);
  h.commands().set_read_delay(8);

  // Injection enable in regions of 1 to 16 hits, 14 beats per core column with ToA, so that the columns
  // drain each injection before the next
  auto injected = [](int col, int row) {
    static const std::map<int, int> hits_by_region = {{0, 16}, {3, 5}, {6, 1}, {9, 9}, {12, 12}, {15, 3}};
    auto found = hits_by_region.find(region_of(col, row));
    return found != hits_by_region.end() && pixel_of(col, row) < found->second;
  };
  configure_pixels(h, [&injected](int chain, int row) { return injected(chain, row) ? kConfigInject : kConfigQuiet; });
  std::vector<Pixel> pixels;
  for (int col = 0; col < h.pixel_cols(); col++) {
    for (int row = 0; row < h.pixel_rows(); row++) {
      if (injected(col % kPixelColsPerCoreCol, row)) pixels.push_back({col, row});
    }
  }
  write_registers(h, {{"CAL_DELAY", 0}, {"CAL_WIDTH", 1}});

  // One injection per phase pair, each triggered in the window that holds its first sample
  struct Shot {
    int window_phase;
    int cal_phase;
    bool stored_toa;
    int64_t window;
  };
  std::vector<Shot> shots;
  size_t first_trigger = h.commands().trigger_log().size();
  size_t first_event = h.scoreboard().received().size();

  // The CAL_PHASE write goes out after the CAL frame before it, and each CAL frame after its write, once
  // the injection before it has ended, and in a slot that no trigger still to be sent holds
  std::set<int64_t> trigger_slots;
  int64_t next_cal_bc = 0;
  auto inject = [&](int window_phase, int cal_phase, bool toa) {
    write_in_traffic(h, "CAL_PHASE", static_cast<uint16_t>(cal_phase));
    int64_t frame_bc = h.commands().frame_start_bc_at_or_after(std::max(h.commands().next_frame_bc() + kBcsPerFrame, next_cal_bc));
    while (trigger_slots.count(frame_bc) > 0) frame_bc += kBcsPerFrame;
    h.commands().place_frame(frame_bc, cal_frame(true, false));
    int64_t first_sample = kEdgesPerBc * (frame_bc + kCalBcOffset) + cal_phase;
    int64_t window = (first_sample - window_phase) / kEdgesPerBc;
    int64_t trigger_bc = window + kDirectedLatency;
    trigger_slots.insert(h.commands().frame_start_bc_at_or_after(trigger_bc - kBcsPerFrame + 1));
    h.commands().trigger_at(trigger_bc, -1);
    shots.push_back({window_phase, cal_phase, toa, window});
    next_cal_bc = frame_bc + 2 * kCalBcOffset;
    h.run_until([&h, frame_bc] { return h.commands().cursor_edge() > kEdgesPerBc * frame_bc; }, 200, "the CAL frame");
  };

  // A WINDOW_PHASE write only after the last injected window, as it acts on windows from b - 2
  for (int window_phase = 0; window_phase < kEdgesPerBc; window_phase++) {
    if (!shots.empty()) run_to_bc(h, shots.back().window + 4);
    write_in_traffic(h, "WINDOW_PHASE", static_cast<uint16_t>(window_phase));
    for (int cal_phase = 0; cal_phase < kEdgesPerBc; cal_phase++) inject(window_phase, cal_phase, true);
    h.progress("WINDOW_PHASE " + std::to_string(window_phase) + ": 12 injections");
  }

  // Then once with ToA off, after the last event has left, so the event carries no ToA field
  h.run_bcs(kDirectedLatency + 120);
  write_in_traffic(h, "TOT_CTRL", tot_ctrl(h, kTotLinear, false));
  inject(kEdgesPerBc - 1, 4, false);
  h.drain();

  // Every injected pixel once in the event of its window, with fine phase (CAL_PHASE - WINDOW_PHASE) mod 12
  auto events = triggered_events(h, first_trigger, first_event);
  h.check(events.size() == shots.size(), std::to_string(events.size()) + " events for " + std::to_string(shots.size()) +
                                             " injections");
  int wrong = 0;
  for (const auto& shot : shots) {
    auto found = std::find_if(events.begin(), events.end(), [&shot](const TriggeredEvent& item) { return item.window == shot.window; });
    std::string what = "CAL_PHASE " + std::to_string(shot.cal_phase) + ", WINDOW_PHASE " + std::to_string(shot.window_phase);
    if (!h.check(found != events.end(), what + ": no event")) continue;
    const ReceivedEvent& event = *found->event;
    h.check(event.toa_present == shot.stored_toa, what + ": TOA_PRESENT is " + std::to_string(event.toa_present));
    h.check(event.hits.size() == pixels.size(), what + ": " + std::to_string(event.hits.size()) + " hits, " +
                                                    std::to_string(pixels.size()) + " pixels injected");
    Phases placed;
    int phase = ((shot.cal_phase - shot.window_phase) % kEdgesPerBc + kEdgesPerBc) % kEdgesPerBc;
    for (const auto& pixel : pixels) placed[pixel] = phase;
    wrong += check_event_phases(h, event, placed, shot.stored_toa, what);
  }
  h.progress(std::to_string(shots.size()) + " injections checked, " + std::to_string(wrong) + " hits with a wrong ToA");
  h.check_counters();
  h.check_pixel_config();
}

// ---------------------------------------------------------------------------
// Analog injection and clusters through the front-end model

// Fine phase of a front-end charge arriving at phase arrival of a BC, delayed by timewalk
int timewalk_of(int toa, int arrival, int window_phase) {
  return ((toa + window_phase - arrival) % kEdgesPerBc + kEdgesPerBc) % kEdgesPerBc;
}

void analog_and_clusters(Harness& h) {
  constexpr int kLatency = 100;
  constexpr int kCalPhase = 2;
  constexpr int kAnalogArrivalPhase = (kCalPhase + kAnalogInjectionDelay) % kEdgesPerBc;
  toa_setup(h, kLatency, kLanesFour);
  h.commands().set_read_delay(10);
  auto injected = [](int chain, int row) { return (chain + row) % 3 == 0; };
  configure_pixels(h, [&injected](int chain, int row) { return injected(chain, row) ? kConfigInject : kConfigQuiet; });
  write_registers(h, {{"CAL_DELAY", 2}, {"CAL_WIDTH", 1}, {"CAL_PHASE", kCalPhase}});

  // Falling amplitudes walk later; each injection triggered in the window of its arrival
  const int walk_max = h.front_end().config().timewalk_max_edges;
  std::vector<std::pair<int, double>> mean_walk;
  for (int amplitude : {600, 200, 100, 70}) {
    h.write("CAL_AMP", static_cast<uint16_t>(amplitude));
    h.wait_commands();
    size_t first_trigger = h.commands().trigger_log().size();
    size_t first_event = h.scoreboard().received().size();
    int64_t frame_bc = place_commands(h, {cal_frame(false, true)}, h.bc() + 4);
    int64_t arrival = kEdgesPerBc * (frame_bc + kCalBcOffset + 2) + kCalPhase + kAnalogInjectionDelay;
    int64_t window = arrival / kEdgesPerBc;
    h.commands().trigger_at(window + kLatency, -1);
    run_to_bc(h, window + kLatency + 120);
    auto events = triggered_events(h, first_trigger, first_event);
    if (!h.check(events.size() == 1, "amplitude " + std::to_string(amplitude) + ": expected one event")) continue;
    int64_t walks = 0;
    for (const auto& hit : events[0].event->hits) {
      int walk = timewalk_of(hit.toa, kAnalogArrivalPhase, 0);
      walks += walk;
      h.check(walk <= walk_max, "amplitude " + std::to_string(amplitude) + ": ToA " + std::to_string(hit.toa) +
                                    " is more than the front end's timewalk after the strobe phase");
    }
    size_t hits = events[0].event->hits.size();
    mean_walk.push_back({amplitude, hits ? static_cast<double>(walks) / static_cast<double>(hits) : 0.0});
    char text[128];
    std::snprintf(text, sizeof(text), "analog amplitude %d: %zu hits, mean timewalk %.2f clk_480 cycles", amplitude, hits,
                  mean_walk.back().second);
    h.progress(text);
  }
  if (h.check(mean_walk.size() == 4, "not every amplitude gave its event")) {
    h.check(mean_walk.back().second > mean_walk.front().second,
            "the smallest amplitude does not arrive later on average than the largest");
  }

  // Clusters at a window phase that splits the timewalk range over two windows
  h.write("WINDOW_PHASE", 3);
  h.wait_commands();
  size_t first_event = h.scoreboard().received().size();
  ClusterConfig clusters;
  clusters.pixel_rate_hz = 60e3;
  clusters.threshold_electrons = h.front_end().config().threshold_electrons;
  h.use_clusters(clusters);
  h.commands().set_trigger_rate(0.05);
  run_traffic(h, 1500);
  h.stop_clusters();
  h.commands().set_trigger_rate(0.0);
  run_traffic(h, 200);
  std::map<int, int64_t> by_toa;
  const auto& received = h.scoreboard().received();
  for (size_t i = first_event; i < received.size(); i++) {
    for (const auto& hit : received[i].hits) by_toa[hit.toa]++;
  }
  std::string histogram;
  int outside = 0;
  for (const auto& [toa, count] : by_toa) {
    histogram += " " + std::to_string(toa) + ":" + std::to_string(count);
    if (timewalk_of(toa, 1, 3) > walk_max) outside += static_cast<int>(count);
  }
  h.progress("cluster hits by ToA:" + histogram);
  h.check(outside == 0, std::to_string(outside) + " cluster hits have a ToA outside the beam arrival and its timewalk");
  h.check(by_toa.size() >= 3, "cluster hits show fewer than three ToA values");
  conclude_toa(h);
}

// ---------------------------------------------------------------------------
// Every pixel of the slice in one BC

void every_pixel_one_bc(Harness& h) {
  toa_setup(h, kDirectedLatency, kLanesFour);
  h.commands().set_read_delay(10);
  SlotRowWatch& watch = h.slot_rows();
  struct Setting {
    int mode;
    bool toa;
    bool suppress;
  };
  for (Setting setting : {Setting{kTotLinear, true, false}, Setting{kTotBinary, true, false},
                          Setting{kTotDualSlope, true, true}, Setting{kTotBinary, true, true},
                          Setting{kTotLinear, false, false}}) {
    std::string what = layout_name(setting.mode, setting.toa, setting.suppress);
    write_layout(h, setting.mode, setting.toa, setting.suppress);
    h.wait_commands();
    size_t first_trigger = h.commands().trigger_log().size();
    size_t first_event = h.scoreboard().received().size();
    int64_t trigger_bc = h.commands().frame_start_bc_at_or_after(h.bc() + kDirectedLatency + 8);
    int64_t window = trigger_bc - kDirectedLatency;
    Phases placed;
    for (int col = 0; col < h.pixel_cols(); col++) {
      for (int row = 0; row < h.pixel_rows(); row++) {
        int phase = (col + 5 * row) % kEdgesPerBc;
        if (h.hit(col, row, window, 1 + (col + row) % 5, phase)) placed[{col, row}] = phase;
      }
    }
    h.commands().trigger_at(trigger_bc, -1);
    run_to_bc(h, trigger_bc + 300);
    auto events = triggered_events(h, first_trigger, first_event);
    if (!h.check(events.size() == 1, what + ": expected one event")) continue;
    const ReceivedEvent& event = *events[0].event;
    h.check(event.hits.size() == placed.size(), what + ": " + std::to_string(event.hits.size()) + " hits of " +
                                                    std::to_string(placed.size()) + " pixels");
    h.check(event.toa_present == setting.toa && event.tot_present == !setting.suppress, what + ": wrong flags in the event start");
    check_event_phases(h, event, placed, setting.toa, what);
    h.progress(what + ": every pixel in one event");
  }
  h.check(watch.most() == kBeatsMax, "slot-row fill: the most rows one region held is " + std::to_string(watch.most()) +
                                         ", four-row entries expected");
  conclude_toa(h);
}

// ---------------------------------------------------------------------------
// TOT_CTRL.toa, the ToT mode and ENC_CTRL.tot_suppress written during traffic

// Regions of 1 to 16 hits in rotating regions, every BC, with random fine phases
class RowTraffic {
 public:
  RowTraffic(Harness& h, uint64_t seed) : h_(h), random_(seed) {}

  void place(int64_t window) {
    int regions = h_.core_cols() * 2 * h_.region_rows();
    int count = 1 + static_cast<int>(random_() % 2);
    for (int k = 0; k < count; k++) {
      int index = static_cast<int>(random_() % static_cast<uint64_t>(regions));
      int core_col = index / (2 * h_.region_rows());
      int region = index % (2 * h_.region_rows());
      int hits = 1 + static_cast<int>(next_size_++ % kPixelsPerRegion);
      std::vector<int> order(kPixelsPerRegion);
      for (int i = 0; i < kPixelsPerRegion; i++) order[static_cast<size_t>(i)] = i;
      std::shuffle(order.begin(), order.end(), random_);
      for (int i = 0; i < hits; i++) {
        int pixel = order[static_cast<size_t>(i)];
        int col = region_pixel_col(core_col, region, pixel);
        int row = region_pixel_row(region, pixel);
        int phase = static_cast<int>(random_() % kEdgesPerBc);
        if (window <= busy_until_[{col, row}]) continue;
        int tot = static_cast<int>(random_() % 3);
        if (h_.hit(col, row, window, tot, phase)) {
          placed_[window][{col, row}] = phase;
          busy_until_[{col, row}] = window + tot + 2;
        }
      }
    }
  }

  const Phases* placed(int64_t window) const {
    auto found = placed_.find(window);
    return found == placed_.end() ? nullptr : &found->second;
  }

 private:
  Harness& h_;
  std::mt19937_64 random_;
  uint64_t next_size_ = 0;
  std::map<int64_t, Phases> placed_;
  std::map<Pixel, int64_t> busy_until_;
};

void layout_writes(Harness& h) {
  toa_setup(h, kDirectedLatency, kLanesOne);
  write_registers(h, {{"BUSY_HIGH", 8}, {"BUSY_LOW", 2}, {"SERVICE_RATIO", 2}, {"MON_CTRL", 1}});
  h.commands().set_read_delay(6);
  RowTraffic traffic(h, 41);

  // Triggers at positions 0 and 2 of one frame in four, so the other three carry the two reads and the writes
  h.set_bc_hook([&h, &traffic](int64_t bc) {
    traffic.place(bc + 6);
    int64_t frame = h.commands().frame_start_bc_at_or_after(bc + 6 + kDirectedLatency + 8);
    if ((frame / kBcsPerFrame) % 4 == 0) {
      h.commands().trigger_at(frame, -1);
      h.commands().trigger_at(frame + 2, -1);
    }
  });

  // Every combination, first in an order that changes one setting at a time, then in reverse
  struct Setting {
    int mode;
    bool toa;
    bool suppress;
  };
  std::vector<Setting> order;
  for (int mode : {kTotLinear, kTotDualSlope, kTotBinary}) {
    bool reverse = mode == kTotDualSlope;
    for (int k = 0; k < 4; k++) {
      int code = reverse ? 3 - k : k;
      int gray = code ^ (code >> 1);
      order.push_back({mode, (gray & 1) != 0, (gray & 2) != 0});
    }
  }
  std::vector<Setting> sequence = order;
  sequence.insert(sequence.end(), order.rbegin(), order.rend());

  // Windows allocated under each setting, and the windows too close to a write to tell
  std::vector<std::pair<int64_t, bool>> toa_from;  // window from which rows store ToA as given
  std::vector<std::pair<int64_t, int64_t>> unsure;
  size_t first_trigger = h.commands().trigger_log().size();
  size_t first_event = h.scoreboard().received().size();
  toa_from.push_back({0, true});
  for (const Setting& setting : sequence) {
    int64_t before = h.bc();
    write_in_traffic(h, "TOT_CTRL", tot_ctrl(h, setting.mode, setting.toa));
    int64_t after = write_in_traffic(h, "ENC_CTRL", h.registers().field("ENC_CTRL", "tot_suppress", setting.suppress ? 1 : 0));
    unsure.push_back({before - 4, after + 4});
    toa_from.push_back({after + 4, setting.toa});
    h.progress("written: " + layout_name(setting.mode, setting.toa, setting.suppress));
    run_traffic(h, 90);
  }
  h.set_bc_hook(nullptr);
  h.drain();

  // Each hit's ToA from the setting its row took, away from the writes; the model checks the rest
  auto stored_toa = [&toa_from](int64_t window) {
    bool toa = true;
    for (const auto& [from, value] : toa_from) {
      if (window >= from) toa = value;
    }
    return toa;
  };
  auto near_write = [&unsure](int64_t window) {
    for (const auto& [from, to] : unsure) {
      if (window >= from && window <= to) return true;
    }
    return false;
  };
  int checked = 0;
  std::set<std::pair<bool, bool>> meetings;  // (TOA_PRESENT, stored ToA) seen
  for (const auto& item : triggered_events(h, first_trigger, first_event)) {
    const Phases* placed = traffic.placed(item.window);
    if (!placed || near_write(item.window)) continue;
    bool stored = stored_toa(item.window);
    check_event_phases(h, *item.event, *placed, stored, "window " + std::to_string(item.window));
    meetings.insert({item.event->toa_present, stored});
    checked++;
  }
  h.progress(std::to_string(checked) + " events checked against their placed phases");
  h.check(meetings.size() == 4, "not every pairing of TOA_PRESENT and a row stored with or without ToA was seen");
  h.check(h.scoreboard().events_compared() > 0, "no event was compared");
  h.check(tally_events(h).busy > 0, "no event on the one lane carried BUSY");
  h.write("MON_CTRL", 0);
  h.wait_commands();
  conclude_toa(h);
}

// ---------------------------------------------------------------------------
// Single-lane saturation with 16-hit regions, the cap at each beat boundary

void saturation_caps(Harness& h) {
  constexpr int kPeriod = 16;
  const std::vector<int> regions_hit = {1, 6, 11};
  setup(h, kLatencyMin, kLanesOne);
  write_registers(h, {{"TOT_CTRL", tot_ctrl(h, kTotLinear, true)}, {"BUSY_HIGH", 16}, {"BUSY_LOW", 8},
                      {"SERVICE_RATIO", 2}, {"MON_CTRL", 1}});

  // Records of one event in order, all 16 pixels of three regions per core column
  std::vector<int> record_end;
  std::vector<int> record_header;
  int bits = 0;
  for (int core_col = 0; core_col < h.core_cols(); core_col++) {
    int previous = -1;
    for (int region : regions_hit) {
      record_header.push_back(bits + record_header_bits(previous < 0, region - previous, 0xFFFF));
      bits += record_bits(previous < 0, region - previous, 0xFFFF, true, true);
      record_end.push_back(bits);
      previous = region;
    }
  }

  // Where a cap falls: in the header and hitmap of a record (-1) or in the slots of beat k
  auto cut_of = [&](int cap, size_t& record) {
    int cap_bits = cap * kPayloadBits;
    for (record = 0; record < record_end.size(); record++) {
      if (record_end[record] > cap_bits) break;
    }
    if (record == record_end.size()) return -2;
    if (cap_bits < record_header[record]) return -1;
    return std::min(kBeatsMax - 1, (cap_bits - record_header[record]) / kSlotRowBits);
  };

  h.set_bc_hook([&h, &regions_hit](int64_t bc) {
    int64_t window = bc + 6;
    if (window % kPeriod == 0) {
      for (int core_col = 0; core_col < h.core_cols(); core_col++) {
        for (int region : regions_hit) {
          for (int pixel = 0; pixel < kPixelsPerRegion; pixel++) {
            h.hit(region_pixel_col(core_col, region, pixel), region_pixel_row(region, pixel), window, 1,
                  (pixel + region) % kEdgesPerBc);
          }
        }
      }
    }
    int64_t trigger_bc = bc + 24;
    if ((trigger_bc - kLatencyMin) % kPeriod == 0) h.commands().trigger_at(trigger_bc, -1);
  });
  h.commands().set_read_delay(4);

  // Events follow the triggers one for one, and an event whose trigger came before the write was
  // released may have been read under the cap before it, however late it arrives
  std::set<int> cuts;
  for (int cap = 0; cap <= 8; cap++) {
    int64_t released = write_in_traffic(h, "SIZE_CAP", static_cast<uint16_t>(cap));
    h.run_bcs(3 * kPeriod);
    size_t first_event = 0;
    for (const auto& trigger : h.commands().trigger_log()) {
      if (trigger.command_bc <= released) first_event++;
    }
    run_traffic(h, 400);

    // A BUSY event keeps the records that end within the cap, whole
    size_t record = 0;
    int cut = cut_of(cap, record);
    int busy = 0;
    int wrong = 0;
    const auto& received = h.scoreboard().received();
    for (size_t i = first_event; i < received.size(); i++) {
      const ReceivedEvent& event = received[i];
      if (!event.busy || event.tag_unknown || event.matrix_reset_start) continue;
      busy++;
      size_t expected = kPixelsPerRegion * record;
      if (event.hits.size() != expected || event.truncated != (cut != -2)) wrong++;
    }
    h.check(wrong == 0, "SIZE_CAP " + std::to_string(cap) + ": " + std::to_string(wrong) + " of " + std::to_string(busy) +
                            " BUSY events do not keep exactly the records within the cap");
    if (busy > 0 && cut != -2) cuts.insert(cut);
    h.progress("SIZE_CAP " + std::to_string(cap) + ": " + std::to_string(busy) + " BUSY events, cap in record " +
               std::to_string(record) + (cut == -1 ? " before its slots" : ", beat " + std::to_string(cut)));
  }
  for (int beat = -1; beat < kBeatsMax; beat++) {
    h.check(cuts.count(beat) == 1, beat < 0 ? std::string("no BUSY event had its cap in a record's header")
                                           : "no BUSY event had its cap in beat " + std::to_string(beat) + " of a record");
  }
  h.check(column_total(h, kCounterTruncated) > 0, "the model counts no TRUNCATED hit");
  h.set_bc_hook(nullptr);
  h.run_bcs(kPeriod + 24);
  h.write("MON_CTRL", 0);
  h.wait_commands();
  conclude_toa(h);
}

// ---------------------------------------------------------------------------
// TAG_TIMEOUT of four-beat records

void tag_timeout_records(Harness& h) {
  constexpr int kTimeout = 40;
  toa_setup(h, kDirectedLatency, kLanesFour);
  write_registers(h, {{"TAG_TIMEOUT", kTimeout}});
  h.commands().set_auto_reads(false);

  // Regions of 16, 5 and 1 hits (four, two and one beats); half the tags read, half left to time out
  uint64_t expected_timeout = 0;
  int timed_out_tags = 0;
  for (int round = 0; round < 8; round++) {
    int64_t trigger_bc = h.commands().frame_start_bc_at_or_after(h.bc() + kDirectedLatency + 8);
    int64_t window = trigger_bc - kDirectedLatency;
    int hits = 0;
    for (int core_col = 0; core_col < h.core_cols(); core_col++) {
      for (int region = 0; region < 2 * h.region_rows(); region++) {
        int count = region % 3 == 0 ? kPixelsPerRegion : (region % 3 == 1 ? 5 : 1);
        for (int pixel = 0; pixel < count; pixel++) {
          hits += h.hit(region_pixel_col(core_col, region, pixel), region_pixel_row(region, pixel), window, 2,
                        (pixel * 7 + round) % kEdgesPerBc);
        }
      }
    }
    int base = 2 + round % 8;
    int tag = base * 4;
    h.commands().trigger_at(trigger_bc, base);
    bool read = round % 2 == 1;
    if (read) h.commands().place_frame(trigger_bc + 2 * kBcsPerFrame, read_frame(tag));
    else {
      expected_timeout += static_cast<uint64_t>(hits);
      timed_out_tags++;
    }
    run_to_bc(h, trigger_bc + kTriggerDelayK + kTimeout + 120);
    h.progress("tag " + std::to_string(tag) + (read ? " read" : " left to time out") + " with " + std::to_string(hits) + " hits");
  }
  h.drain();
  h.check(column_total(h, kCounterTagTimeout) == expected_timeout,
          "the model counts " + std::to_string(column_total(h, kCounterTagTimeout)) + " TAG_TIMEOUT hits, " +
              std::to_string(expected_timeout) + " were placed in the tags left to time out");
  expect_register(h, "TAG_TIMEOUTS", timed_out_tags);
  h.check(h.scoreboard().events_compared() == 4, "expected the four read tags as events");
  conclude_toa(h);
}

// ---------------------------------------------------------------------------
// A reset of one domain in mid-record, then an access in the first cycle after it

// Every pixel of the four lowest regions of each core column in one window, triggered and read at once
struct Round {
  int64_t trigger_bc;
  int64_t window;
  Phases placed;
};

Round full_regions_round(Harness& h, int latency, int index) {
  Round round;
  round.trigger_bc = h.commands().frame_start_bc_at_or_after(h.bc() + latency + 8);
  round.window = round.trigger_bc - latency;
  for (int core_col = 0; core_col < h.core_cols(); core_col++) {
    for (int region = 0; region < 4; region++) {
      for (int pixel = 0; pixel < kPixelsPerRegion; pixel++) {
        int col = region_pixel_col(core_col, region, pixel);
        int row = region_pixel_row(region, pixel);
        int phase = (pixel + index) % kEdgesPerBc;
        if (h.hit(col, row, round.window, 1, phase)) round.placed[{col, row}] = phase;
      }
    }
  }
  h.commands().trigger_at(round.trigger_bc, -1);
  return round;
}

// Records of a region are whole: every region in an event has all its placed hits
void check_whole_records(Harness& h, const ReceivedEvent& event, const Phases& placed, const std::string& what) {
  std::map<std::pair<int, int>, int> seen;
  std::map<std::pair<int, int>, int> expected;
  for (const auto& hit : event.hits) seen[{hit.col / kPixelColsPerCoreCol, region_of(hit.col, hit.row)}]++;
  for (const auto& [pixel, phase] : placed) expected[{pixel.first / kPixelColsPerCoreCol, region_of(pixel.first, pixel.second)}]++;
  for (const auto& [region, count] : seen) {
    h.check(count == expected[region], what + ": region " + std::to_string(region.second) + " of core column " +
                                           std::to_string(region.first) + " sent " + std::to_string(count) + " of its " +
                                           std::to_string(expected[region]) + " hits");
  }
}

void matrix_reset_mid_record(Harness& h) {
  constexpr int kLatency = kLatencyMin;
  toa_setup(h, kLatency, kLanesFour);
  h.commands().set_read_delay(0);

  // The reset starts 7 clk_480 cycles later in each round, across the drain of the four-beat records
  int cut_events = 0;
  for (int index = 0; index < 36; index++) {
    size_t first_trigger = h.commands().trigger_log().size();
    size_t first_event = h.scoreboard().received().size();
    Round round = full_regions_round(h, kLatency, index);
    int64_t from = kEdgesPerBc * (round.trigger_bc + kTriggerDelayK + 10) + 7 * index;

    // End the reset, four to five BCs long, in the cycle in which a register read of STATUS is released,
    // so that the read is the first access after it
    int64_t access_frame = h.commands().frame_start_bc_at_or_after(
        (from + 4 * kEdgesPerBc - kCommandReleasePhase + kEdgesPerBc - 1) / kEdgesPerBc - kBcsPerFrame);
    int64_t to = kEdgesPerBc * (access_frame + kBcsPerFrame) + kCommandReleasePhase;
    h.matrix_reset(from, to);
    int status = h.registers().address("STATUS");
    auto status_read = read_register_frames(status);
    h.scoreboard().expect_register_read(status);
    h.commands().place_frame(access_frame - kBcsPerFrame, status_read[0]);
    h.commands().place_frame(access_frame, status_read[1]);
    h.progress("round " + std::to_string(index) + ": matrix reset from edge " + std::to_string(from) + " (BC " +
               std::to_string(from / kEdgesPerBc) + ") to edge " + std::to_string(to));

    // A trigger that reaches the regions in BC m + 1, the first BC the matrix runs after the reset, and
    // a hit in the first window it records, triggered and read
    int64_t m = (to + kEdgesPerBc - 1) / kEdgesPerBc;
    int64_t first_window = m + 1;
    h.commands().trigger_at(m + 1 - kTriggerDelayK, -1);
    // The matrix reads its first sample low, so a pulse rising there has fine phase 1
    Phases after;
    int phase = index % kEdgesPerBc;
    if (h.hit(index % h.pixel_cols(), (index * 5) % h.pixel_rows(), first_window, 1, phase)) {
      after[{index % h.pixel_cols(), (index * 5) % h.pixel_rows()}] = std::max(phase, 1);
    }
    h.commands().trigger_at(first_window + kLatency, -1);
    run_to_bc(h, first_window + kLatency + 160);

    // The periphery sees the matrix in reset up to phase 1 of BC m + 1, so the read shows it
    std::string what = "round " + std::to_string(index);
    uint32_t value = 0;
    uint16_t in_reset = h.registers().field("STATUS", "matrix_reset", 1);
    h.check(h.scoreboard().register_value(status, value) && (value & in_reset) != 0,
            what + ": STATUS read in the first cycle after the matrix reset does not show STATUS.matrix_reset");

    auto events = triggered_events(h, first_trigger, first_event);
    if (!h.check(events.size() == 3, what + ": expected the events of all three triggers")) continue;
    check_whole_records(h, *events[0].event, round.placed, what + ", reset in the drain");
    check_event_phases(h, *events[0].event, round.placed, true, what + ", reset in the drain");
    cut_events += events[0].event->hits.size() < round.placed.size();
    h.check(events[1].event->matrix_reset_start && events[1].event->matrix_reset_end,
            what + ": the trigger that reaches the matrix in its first BC after the reset names a window before it, "
                   "and its event lacks MATRIX_RESET");
    h.check(events[2].event->hits.size() == 1, what + ": the hit in the first window after the reset was not delivered");
    check_event_phases(h, *events[2].event, after, true, what + ", first window after the reset");
  }
  h.progress(std::to_string(cut_events) + " of 36 events lost records to the reset");
  h.check(cut_events > 0, "no reset cut an event");
  conclude_toa(h);
}

void periphery_reset_mid_record(Harness& h) {
  constexpr int kLatency = kLatencyMin;
  toa_setup(h, kLatency, kLanesFour);
  h.commands().set_read_delay(0);
  const int reset_latency = h.registers().by_name("LATENCY").reset_value();

  for (int index = 0; index < 6; index++) {
    std::string what = "round " + std::to_string(index);
    Round round = full_regions_round(h, kLatency, index);
    int64_t from = kEdgesPerBc * (round.trigger_bc + kTriggerDelayK + 10) + 23 * index;
    int64_t to = from + kEdgesPerBc * 20 + 7;
    h.periphery_reset(from, to);
    h.progress(what + ": periphery reset from edge " + std::to_string(from) + " (BC " + std::to_string(from / kEdgesPerBc) +
               ") to edge " + std::to_string(to));

    // A hit in the first window the matrix records after the reset
    int64_t first_window = to / kEdgesPerBc + 10;
    int col = (3 * index) % h.pixel_cols();
    int row = (7 * index + 1) % h.pixel_rows();
    int phase = (index * 5) % kEdgesPerBc;
    h.hit(col, row, first_window, 1, phase);

    // Enter the reset, lock again at once, and write ToA on as the first command; the hit was
    // stored with the reset value of TOT_CTRL, so its event carries code 15
    h.run_edges(from + 1 - h.edge());
    relock_after_reset(h, to);
    size_t first_trigger = h.commands().trigger_log().size();
    size_t first_event = h.scoreboard().received().size();
    h.write("TOT_CTRL", tot_ctrl(h, kTotLinear, true));
    h.commands().queue({{kFrameBcr}, "bcr"});
    h.wait_commands();
    h.commands().trigger_at(first_window + reset_latency, -1);
    run_to_bc(h, first_window + reset_latency + 120);
    auto events = triggered_events(h, first_trigger, first_event);
    if (h.check(events.size() == 1 && events[0].event->hits.size() == 1,
                what + ": the hit in the first window after the periphery reset was not delivered")) {
      check_event_phases(h, *events[0].event, {{{col, row}, phase}}, false, what + ", first window after the reset");
      h.check(events[0].event->toa_present, what + ": the event after the ToA write has no TOA_PRESENT");
    }

    // Back to the short latency for the next round
    h.write("LATENCY", kLatency);
    h.wait_commands();
    h.run_bcs(kLatency + kTriggerDelayK + 4);
  }
  conclude_toa(h);
}

// ---------------------------------------------------------------------------
// TOT_CTRL copy of the matrix at a periphery reset

// Five hits take two slot rows with ToA on and one with the reset value of TOT_CTRL, so the slot-row fill
// shows which value a staging row took. In each round a row of region 0 is allocated in the BC before the
// fall of rst_480_ni and a row of region 1 in the BC of the fall. Both must take ToA, as the matrix keeps
// its copy of TOT_CTRL until it sees the periphery in reset. The harness compares the fill of every region
// with the model in every BC, and the round checks the model.
void periphery_reset_tot_ctrl(Harness& h) {
  constexpr int kHits = 5;
  constexpr int kFallAheadBcs = 12;
  constexpr int kResetBcs = 3;
  constexpr int kRegionBefore = 0;
  constexpr int kRegionAt = 1;
  toa_setup(h, kLatencyMin, kLanesFour);
  const int rows_with_toa = (kHits * 2 + kSlotsPerRow - 1) / kSlotsPerRow;

  for (int phase = 0; phase < kEdgesPerBc; phase++) {
    std::string what = "fall in phase " + std::to_string(phase);

    // The fall in phase j of BC n is first sampled at clk_480 edge 12 n + j + 1
    int64_t fall_bc = h.bc() + kFallAheadBcs;
    int64_t from = kEdgesPerBc * fall_bc + phase + 1;
    int64_t to = from + kEdgesPerBc * kResetBcs;

    // A row allocated in BC t holds the leading edges of window t - 3, each a pulse inside its window
    for (int pixel = 0; pixel < kHits; pixel++) {
      h.hit(region_pixel_col(0, kRegionBefore, pixel), region_pixel_row(kRegionBefore, pixel), fall_bc - 1 - kWindowLagBcs, 0);
      h.hit(region_pixel_col(0, kRegionAt, pixel), region_pixel_row(kRegionAt, pixel), fall_bc - kWindowLagBcs, 0);
    }
    h.periphery_reset(from, to);
    h.progress(what + ": periphery reset from edge " + std::to_string(from) + " (BC " + std::to_string(fall_bc) +
               ") to edge " + std::to_string(to));

    // Each row leaves staging in the BC after its allocation, and the matrix runs BC n + 1 as usual
    run_to_bc(h, fall_bc + 4);
    int before = h.model().slot_rows_shown(0, kRegionBefore, fall_bc + 1);
    int at = h.model().slot_rows_shown(0, kRegionAt, fall_bc + 2);
    h.check(before == rows_with_toa, what + ": the model holds " + std::to_string(before) +
                                         " slot rows for the row allocated before the fall, expected " +
                                         std::to_string(rows_with_toa));
    h.check(at == rows_with_toa, what + ": the model holds " + std::to_string(at) +
                                     " slot rows for the row allocated in the BC of the fall, expected " +
                                     std::to_string(rows_with_toa));

    // Lock again, then ToA on and the short latency for the next round
    relock_after_reset(h, to);
    write_registers(h, {{"TOT_CTRL", tot_ctrl(h, kTotLinear, true)}, {"LATENCY", kLatencyMin}});
  }
  conclude_toa(h);
}

// ---------------------------------------------------------------------------
// The slot pool run full by four-row entries

void slot_pool_full(Harness& h) {
  constexpr int kLatency = 100;
  toa_setup(h, kLatency, kLanesFour);
  h.commands().set_read_delay(20);
  SlotRowWatch& watch = h.slot_rows();

  // Regions 0 to 3 hit in all 16 pixels every other BC, region 4 in 5 pixels every BC; a tenth of them triggered
  h.set_bc_hook([&h](int64_t bc) {
    int64_t window = bc + 6;
    if (window % 2 == 0) {
      for (int core_col = 0; core_col < h.core_cols(); core_col++) {
        for (int region = 0; region < 4; region++) {
          for (int pixel = 0; pixel < kPixelsPerRegion; pixel++) {
            h.hit(region_pixel_col(core_col, region, pixel), region_pixel_row(region, pixel), window, 0,
                  static_cast<int>((window + pixel) % kEdgesPerBc));
          }
        }
      }
    }
    for (int pixel = 0; pixel < 5; pixel++) {
      h.hit(region_pixel_col(0, 4, pixel), region_pixel_row(4, pixel), window, 0, pixel);
    }
    if (window % 20 == 0) h.commands().trigger_at(window + kLatency, -1);
  });
  run_traffic(h, 1200);
  h.set_bc_hook(nullptr);
  h.check(watch.most() == h.num_slot_rows(), "slot-row fill: no region filled its pool of " +
                                                 std::to_string(h.num_slot_rows()) + " rows");
  h.check(watch.full_samples() > 0, "slot-row fill: the pool was never seen full");
  h.check(column_total(h, kCounterBufferFull) > 0, "the model counts no BUFFER_FULL hit");
  conclude_toa(h);
}

// ---------------------------------------------------------------------------
// Streaming with ToA at each frame length

void send_bcr(Harness& h, int latency) {
  h.commands().queue({{kFrameBcr}, "bcr"});
  h.wait_commands();
  h.run_bcs(latency + 2 * kBcsPerFrame);
}

void stream_with_toa(Harness& h, int frame_code) {
  const int latency = kLatencyMin + 8 * frame_code;
  toa_setup(h, latency, kLanesFour);
  h.write("FRAME_LENGTH", static_cast<uint16_t>(frame_code));
  h.wait_commands();
  send_bcr(h, latency);
  SlotRowWatch& watch = h.slot_rows();
  h.write("STREAM_CTRL", 1);
  h.wait_commands();
  h.progress("streaming with frames of " + std::to_string(frame_length(frame_code)) + " BCs");

  // Clusters, with ToA off for a while, so frames hold rows stored both ways
  ClusterConfig clusters;
  clusters.pixel_rate_hz = 20e3;
  clusters.threshold_electrons = h.front_end().config().threshold_electrons;
  h.use_clusters(clusters);
  run_traffic(h, 400);
  h.write("TOT_CTRL", tot_ctrl(h, kTotLinear, false));
  run_traffic(h, 150);
  h.write("TOT_CTRL", tot_ctrl(h, kTotLinear, true));
  run_traffic(h, 300);

  // Then every pixel of two regions every 24 BCs at rotating phases, once the cluster pulses have ended
  h.stop_clusters();
  h.run_bcs(64);
  std::map<int, Phases> placed_by_bcid;
  h.set_bc_hook([&h, &placed_by_bcid](int64_t bc) {
    int64_t window = bc + 6;
    if (window % 24 != 0) return;
    for (int region : {3, 10}) {
      for (int pixel = 0; pixel < kPixelsPerRegion; pixel++) {
        int col = region_pixel_col(1, region, pixel);
        int row = region_pixel_row(region, pixel);
        int phase = static_cast<int>((window / 24 + pixel) % kEdgesPerBc);
        if (h.hit(col, row, window, 1, phase)) placed_by_bcid[h.bcid_of_window(window)][{col, row}] = phase;
      }
    }
  });
  run_traffic(h, 400);
  h.set_bc_hook(nullptr);
  h.write("STREAM_CTRL", 0);
  h.wait_commands();
  h.run_bcs(kFrameLengthMax + 4);
  h.check(watch.most() >= kBeatsMax, "slot-row fill: no region held four slot rows in streaming mode");
  conclude_toa(h);

  // Each placed hit once, in the frame of its window at its offset, with its phase
  int frames = 0;
  int with_toa = 0;
  int64_t absent = 0;
  size_t placed = 0;
  size_t found = 0;
  for (const auto& [bcid, phases] : placed_by_bcid) placed += phases.size();
  for (const auto& event : h.scoreboard().received()) {
    if (!event.stream) continue;
    frames++;
    with_toa += event.toa_present;
    for (const auto& hit : event.hits) {
      absent += event.toa_present && hit.toa == kToaAbsent;
      auto window = placed_by_bcid.find((event.bcid + hit.offset) % kBcidModulo);
      if (window == placed_by_bcid.end()) continue;
      auto pixel = window->second.find({hit.col, hit.row});
      if (pixel == window->second.end()) continue;
      found++;
      h.check(event.toa_present && hit.toa == pixel->second,
              "pixel (" + std::to_string(hit.col) + "," + std::to_string(hit.row) + ") of BCID " +
                  std::to_string(window->first) + " has ToA " + std::to_string(hit.toa) + ", placed at phase " +
                  std::to_string(pixel->second));
    }
  }
  h.progress(std::to_string(frames) + " frame events, " + std::to_string(with_toa) + " with TOA_PRESENT, " +
             std::to_string(absent) + " hits sent with code 15, " + std::to_string(found) + " of " +
             std::to_string(placed) + " placed hits found");
  h.check(frames > 0 && with_toa > 0, "no frame event carried TOA_PRESENT");
  h.check(placed > 0 && found == placed, "not every placed hit came once in the frame of its window");
}

// ---------------------------------------------------------------------------
// Random stress with ToA on

class ToaStress {
 public:
  ToaStress(Harness& h, uint64_t seed) : h_(h), random_(seed) {}

  void run() {
    latency_ = pick(32, 120);
    toa_setup(h_, latency_, pick(0, 3));
    h_.progress("latency " + std::to_string(latency_));
    int matrix_step = pick(2, kSteps - 2);
    int periphery_step = pick(2, kSteps - 2);
    while (periphery_step == matrix_step) periphery_step = pick(2, kSteps - 2);
    for (int step = 0; step < kSteps && !h_.scoreboard().hung(); step++) {
      int action = step == 0 ? 0 : pick(0, 5);
      if (step == matrix_step) action = 6;
      if (step == periphery_step) action = 7;
      act(action);
    }
    h_.set_bc_hook(nullptr);
    h_.stop_clusters();
    h_.commands().set_trigger_rate(0.0);
    h_.write("MON_CTRL", 0);
    h_.wait_commands();
    conclude_toa(h_);
  }

 private:
  static constexpr int kSteps = 12;
  static constexpr int kClusterSettleBcs = 64;

  int pick(int low, int high) { return std::uniform_int_distribution<int>(low, high)(random_); }
  void say(const std::string& text) { h_.progress("step: " + text); }

  void layout(bool toa) {
    int mode = pick(0, 2);
    bool suppress = pick(0, 3) == 0;
    say("TOT_CTRL and ENC_CTRL: " + layout_name(mode, toa, suppress));
    write_layout(h_, mode, toa, suppress);
  }

  void act(int action) {
    switch (action) {
      case 0: {
        int rate = pick(10, 95);
        say("clusters at " + std::to_string(rate) + " kHz");
        ClusterConfig clusters;
        clusters.pixel_rate_hz = rate * 1e3;
        clusters.threshold_electrons = h_.front_end().config().threshold_electrons;
        h_.use_clusters(clusters);
        h_.commands().set_trigger_rate(pick(10, 300) / 1000.0);
        h_.commands().set_read_delay(pick(0, 60));
        run_traffic(h_, pick(150, 300));
        return;
      }
      case 1: {
        // Full regions every few BCs, many of them triggered
        h_.stop_clusters();
        h_.run_bcs(kClusterSettleBcs);
        int period = pick(2, 6);
        int bcs = pick(40, 120);
        int64_t last = h_.bc() + bcs;
        say("every pixel of alternate regions every " + std::to_string(period) + " BCs for " + std::to_string(bcs) + " BCs");
        Harness& h = h_;
        h.set_bc_hook([&h, period, last](int64_t bc) {
          int64_t window = bc + 6;
          if (window % period != 0 || window >= last) return;
          for (int core_col = 0; core_col < h.core_cols(); core_col++) {
            for (int region = static_cast<int>(window / period) % 2; region < 2 * h.region_rows(); region += 2) {
              for (int pixel = 0; pixel < kPixelsPerRegion; pixel++) {
                h.hit(region_pixel_col(core_col, region, pixel), region_pixel_row(region, pixel), window, 0,
                      static_cast<int>((window + pixel) % kEdgesPerBc));
              }
            }
          }
        });
        h.commands().set_trigger_rate(pick(100, 600) / 1000.0);
        run_traffic(h, bcs + 6);
        h.set_bc_hook(nullptr);
        h.commands().set_trigger_rate(0.02);
        return;
      }
      case 2:
        layout(pick(0, 4) != 0);
        run_traffic(h_, pick(100, 200));
        return;
      case 3: {
        int code = pick(0, 3);
        say("LANES " + std::to_string(code));
        h_.write("LANES", static_cast<uint16_t>(code));
        run_traffic(h_, pick(100, 200));
        return;
      }
      case 4: {
        int cap = pick(0, 8);
        int high = pick(2, 64);
        int low = pick(0, high - 1);
        say("SIZE_CAP " + std::to_string(cap) + ", BUSY_HIGH " + std::to_string(high) + ", BUSY_LOW " + std::to_string(low));
        h_.write("SIZE_CAP", static_cast<uint16_t>(cap));
        h_.write("BUSY_HIGH", static_cast<uint16_t>(high));
        h_.write("BUSY_LOW", static_cast<uint16_t>(low));
        run_traffic(h_, pick(100, 200));
        return;
      }
      case 5: {
        int ratio = pick(1, 16);
        say("SERVICE_RATIO " + std::to_string(ratio) + " with monitor words");
        h_.write("SERVICE_RATIO", static_cast<uint16_t>(ratio));
        h_.write("MON_CTRL", 1);
        run_traffic(h_, pick(100, 200));
        return;
      }
      case 6: {
        int64_t from = h_.edge() + kEdgesPerBc * pick(10, 60) + pick(0, kEdgesPerBc - 1);
        int64_t to = from + kEdgesPerBc * pick(3, 40) + pick(0, kEdgesPerBc - 1);
        say("matrix reset from edge " + std::to_string(from) + " to " + std::to_string(to));
        h_.matrix_reset(from, to);
        run_traffic(h_, pick(150, 300));
        return;
      }
      default: {
        // The reset clears TOT_CTRL, so ToA is written on again after lock
        h_.commands().set_trigger_rate(0.0);
        int64_t from = h_.edge() + kEdgesPerBc * pick(20, 60) + pick(0, kEdgesPerBc - 1);
        int64_t to = from + kEdgesPerBc * pick(3, 40) + pick(0, kEdgesPerBc - 1);
        say("periphery reset from edge " + std::to_string(from) + " to " + std::to_string(to));
        h_.periphery_reset(from, to);
        h_.run_edges(from + 1 - h_.edge());
        relock_after_reset(h_, to);
        h_.commands().queue({{kFrameBcr}, "bcr"});
        h_.write("LATENCY", static_cast<uint16_t>(latency_));
        layout(true);
        h_.wait_commands();
        h_.commands().set_trigger_rate(pick(10, 100) / 1000.0);
        run_traffic(h_, pick(150, 300));
        return;
      }
    }
  }

  Harness& h_;
  std::mt19937_64 random_;
  int latency_ = 100;
};

constexpr uint64_t kToaStressSeeds[] = {7, 19, 31};

}  // namespace

std::vector<Scenario> toa_scenarios() {
  std::vector<Scenario> list;
  list.push_back({"toa_digital_phases", "toa", digital_phases, kWatchdogEdges});
  list.push_back({"toa_analog_and_clusters", "toa", analog_and_clusters, kWatchdogEdges});
  list.push_back({"toa_every_pixel_one_bc", "toa", every_pixel_one_bc, kWatchdogEdges});
  list.push_back({"toa_layout_writes_1_lane", "toa", layout_writes, kLongWatchdogEdges});
  list.push_back({"toa_saturation_caps_1_lane", "toa", saturation_caps, kLongWatchdogEdges});
  list.push_back({"toa_tag_timeout_records", "toa", tag_timeout_records, kWatchdogEdges});
  list.push_back({"toa_matrix_reset_mid_record", "toa", matrix_reset_mid_record, kWatchdogEdges});
  list.push_back({"toa_periphery_reset_mid_record", "toa", periphery_reset_mid_record, kWatchdogEdges});
  list.push_back({"toa_slot_pool_full", "toa", slot_pool_full, kWatchdogEdges});
  for (int code = 0; code < kFrameCodes; code++) {
    list.push_back({"toa_stream_frame" + std::to_string(frame_length(code)), "toa",
                    [code](Harness& h) { stream_with_toa(h, code); }, kLongWatchdogEdges});
  }
  for (uint64_t seed : kToaStressSeeds) {
    list.push_back({"toa_random_" + std::to_string(seed), "toa", [seed](Harness& h) { ToaStress(h, seed).run(); },
                    kLongWatchdogEdges});
  }
  list.push_back({"toa_periphery_reset_tot_ctrl", "toa", periphery_reset_tot_ctrl, kWatchdogEdges});
  return list;
}

}  // namespace harness
