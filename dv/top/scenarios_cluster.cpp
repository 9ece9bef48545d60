// Cluster compression scenarios

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <tuple>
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

constexpr int kCoreColBits = 6;
constexpr int kPixelColBits = 3;
constexpr int kRunLengthMax = 16;
constexpr int kDirectedLatency = 32;
constexpr int kDesignLatency = 500;
constexpr double kDesignRateKhz = 95.0;
constexpr double kDesignTriggerMhz = 1.0;
constexpr int kFrameLengthMax = 64;
constexpr int64_t kWatchdogEdges = 50000;
constexpr int64_t kLongWatchdogEdges = 200000;
constexpr int kMismatchesShown = 5;

// Digital injection pixel configuration: trim 16, with and without injection enable
constexpr uint8_t kConfigInject = 0x82;
constexpr uint8_t kConfigQuiet = 0x80;

using Pixel = std::pair<int, int>;  // chip pixel column, pixel row
using Pixels = std::set<Pixel>;

// ---------------------------------------------------------------------------
// Registers

struct Layout {
  int mode = kTotLinear;
  bool toa = false;
  bool suppress = false;
  bool cluster = true;
};

uint16_t tot_ctrl(Harness& h, int mode, bool toa) {
  const RegisterMap& map = h.registers();
  uint16_t value = map.by_name("TOT_CTRL").reset_value();
  value &= static_cast<uint16_t>(~(map.field("TOT_CTRL", "mode", 0xFFFF) | map.field("TOT_CTRL", "toa", 0xFFFF)));
  return static_cast<uint16_t>(value | map.field("TOT_CTRL", "mode", static_cast<uint16_t>(mode)) |
                               map.field("TOT_CTRL", "toa", toa ? 1 : 0));
}

uint16_t enc_ctrl(Harness& h, bool cluster, bool suppress) {
  return static_cast<uint16_t>(h.registers().field("ENC_CTRL", "cluster", cluster ? 1 : 0) |
                               h.registers().field("ENC_CTRL", "tot_suppress", suppress ? 1 : 0));
}

void write_layout(Harness& h, const Layout& layout) {
  h.write("TOT_CTRL", tot_ctrl(h, layout.mode, layout.toa));
  h.write("ENC_CTRL", enc_ctrl(h, layout.cluster, layout.suppress));
}

std::string layout_name(const Layout& layout) {
  const char* mode = layout.mode == kTotLinear ? "linear" : layout.mode == kTotDualSlope ? "dual-slope" : "binary";
  return std::string(mode) + (layout.toa ? ", ToA on" : ", ToA off") + (layout.suppress ? ", ToT suppressed" : "") +
         (layout.cluster ? ", clustered" : ", not clustered");
}

// Reset, lock, latency and lanes, then the layout with clustering on
void cluster_setup(Harness& h, int latency, int lanes_code, bool toa) {
  setup(h, latency, lanes_code);
  Layout layout;
  layout.toa = toa;
  write_layout(h, layout);
  h.wait_commands();
  h.progress("ENC_CTRL.cluster set, " + layout_name(layout));
}

// A register write while directed triggers and reads keep the command source busy: run until its
// frames are on the line, and return the BC by which it has been released
int64_t write_in_traffic(Harness& h, const std::string& name, uint16_t value) {
  h.write(name, value);
  int64_t group = h.commands().groups_queued();
  h.run_until([&h, group] { return h.commands().groups_sent() >= group; }, 2000, "the write of " + name);
  return h.commands().cursor_edge() / kEdgesPerBc + kBcsPerFrame + 1;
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

// ---------------------------------------------------------------------------
// Runs and items of an event, from the specification

int region_of(int col, int row) { return 2 * (row / kPixelRowsPerRegion) + (col % kPixelColsPerCoreCol) / kPixelColsPerRegion; }

int row_step_bits(int step) {
  if (step == 0) return 2;
  if (step <= 8) return 5;
  return 10;
}

int length_bits(int length) { return length <= 4 ? 3 : 5; }

struct Run {
  int core_col;
  int pixel_col;  // k in the core column
  int first_row;
  int length;
  auto key() const { return std::make_tuple(core_col, pixel_col, first_row, length); }
  bool operator<(const Run& other) const { return key() < other.key(); }
  bool operator==(const Run& other) const { return key() == other.key(); }
};

struct Item {
  int core_col = 0;
  int region = 0;
  std::vector<Run> runs;
  int bits = 0;
  int hits = 0;
};

// What a BUSY event keeps under a cap
struct Capped {
  int hits = 0;
  int64_t bits = 0;
  bool truncated = false;
  size_t first_dropped = 0;
};

class RunPlan {
 public:
  // Records in event order, each ending runs by the three steps of the run update, and the last
  // record of a core column ending every run still open
  RunPlan(const Pixels& pixels, bool tot_present, bool toa_present) {
    std::map<int, std::set<int>> regions;
    for (const auto& [col, row] : pixels) regions[col / kPixelColsPerCoreCol].insert(region_of(col, row));
    for (const auto& [core_col, records] : regions) {
      struct Open {
        bool valid = false;
        int first_row = 0;
        int length = 0;
      };
      Open open[kPixelColsPerCoreCol];
      int last = *records.rbegin();
      for (int region : records) {
        Item item;
        item.core_col = core_col;
        item.region = region;
        int bottom = kPixelRowsPerRegion * (region / 2);
        auto end_run = [&item, core_col](Open& run, int k) {
          item.runs.push_back({core_col, k, run.first_row, run.length});
          run.valid = false;
        };
        for (int i = 0; i < kPixelColsPerRegion; i++) {
          int k = kPixelColsPerRegion * (region % 2) + i;
          int col = kPixelColsPerCoreCol * core_col + k;
          auto hit = [&pixels, col](int row) { return pixels.count({col, row}) > 0; };
          Open& run = open[k];

          // Continue or end the open run
          if (run.valid && !(run.first_row + run.length == bottom && hit(bottom))) end_run(run, k);

          // Extend or start runs from the bottom row up
          for (int row = bottom; row < bottom + kPixelRowsPerRegion; row++) {
            if (!hit(row)) {
              if (run.valid) end_run(run, k);
              continue;
            }
            if (!run.valid) run = {true, row, 0};
            run.length++;
            if (run.length == kRunLengthMax) end_run(run, k);
          }
        }

        // End every open run at the last record
        if (region == last) {
          for (int k = 0; k < kPixelColsPerCoreCol; k++) {
            if (open[k].valid) end_run(open[k], k);
          }
        }
        std::sort(item.runs.begin(), item.runs.end());
        items_.push_back(item);
      }
    }

    // Coded bits in sending order
    int fields = (tot_present ? 1 : 0) + (toa_present ? 1 : 0);
    int core_col = -1;
    int reference[kPixelColsPerCoreCol] = {};
    for (auto& item : items_) {
      for (const auto& run : item.runs) {
        bool new_column = run.core_col != core_col;
        if (new_column) {
          core_col = run.core_col;
          std::fill(reference, reference + kPixelColsPerCoreCol, 0);
        }
        int step = run.first_row - reference[run.pixel_col];
        if (step < 0) consistent_ = false;
        item.bits += 1 + (new_column ? kCoreColBits : 0) + kPixelColBits + row_step_bits(step) + length_bits(run.length) +
                     kFieldBits * fields * run.length;
        item.hits += run.length;
        reference[run.pixel_col] = run.first_row + run.length;
        for (int row = run.first_row; row < run.first_row + run.length; row++) {
          order_.push_back({kPixelColsPerCoreCol * run.core_col + run.pixel_col, row});
        }
      }
      bits_ += item.bits;
      hits_ += item.hits;
    }

    // The runs of the records must be the runs of the definition, cut every 16 pixels from the bottom
    std::multiset<Run> by_records;
    for (const auto& item : items_) by_records.insert(item.runs.begin(), item.runs.end());
    std::multiset<Run> by_definition;
    for (auto it = pixels.begin(); it != pixels.end();) {
      int col = it->first;
      int first = it->second;
      int length = 1;
      auto next = std::next(it);
      while (next != pixels.end() && next->first == col && next->second == first + length && length < kRunLengthMax) {
        length++;
        next++;
      }
      by_definition.insert({col / kPixelColsPerCoreCol, col % kPixelColsPerCoreCol, first, length});
      it = next;
    }
    if (by_records != by_definition || hits_ != static_cast<int>(pixels.size())) consistent_ = false;
  }

  const std::vector<Item>& items() const { return items_; }
  const std::vector<Pixel>& order() const { return order_; }
  int64_t bits() const { return bits_; }
  int hits() const { return hits_; }
  bool consistent() const { return consistent_; }
  size_t runs() const {
    size_t count = 0;
    for (const auto& item : items_) count += item.runs.size();
    return count;
  }

  // Items in order until the first non-empty one that would end beyond the cap
  Capped capped(int cap) const {
    Capped result;
    result.first_dropped = items_.size();
    int64_t limit = static_cast<int64_t>(cap) * kPayloadBits;
    for (size_t i = 0; i < items_.size(); i++) {
      if (items_[i].runs.empty()) continue;
      if (result.bits + items_[i].bits > limit) {
        result.truncated = true;
        result.first_dropped = i;
        break;
      }
      result.bits += items_[i].bits;
      result.hits += items_[i].hits;
    }
    return result;
  }

  // Index of the last item of each core column
  std::set<size_t> column_last_items() const {
    std::set<size_t> last;
    for (size_t i = 0; i < items_.size(); i++) {
      if (i + 1 == items_.size() || items_[i + 1].core_col != items_[i].core_col) last.insert(i);
    }
    return last;
  }

 private:
  std::vector<Item> items_;
  std::vector<Pixel> order_;
  int64_t bits_ = 0;
  int hits_ = 0;
  bool consistent_ = true;
};

int64_t data_bits(const ReceivedEvent& event) {
  return event.data_blocks == 0 ? 0 : static_cast<int64_t>(event.data_blocks - 1) * kPayloadBits + event.last_valid_bits;
}

std::string pixel_name(const Pixel& pixel) {
  return "(" + std::to_string(pixel.first) + "," + std::to_string(pixel.second) + ")";
}

// ---------------------------------------------------------------------------
// Events against the triggers that made them

struct TriggeredEvent {
  const ReceivedEvent* event;
  int64_t window;
  int64_t command_bc;
};

// Owner events received from an index on, each with the window of its trigger, matched per tag in order
std::vector<TriggeredEvent> triggered_events(Harness& h, size_t first_trigger, size_t first_event) {
  std::map<int, std::deque<const TriggerRecord*>> by_tag;
  const auto& triggers = h.commands().trigger_log();
  for (size_t i = first_trigger; i < triggers.size(); i++) by_tag[triggers[i].tag].push_back(&triggers[i]);
  std::vector<TriggeredEvent> found;
  const auto& received = h.scoreboard().received();
  for (size_t i = first_event; i < received.size(); i++) {
    const ReceivedEvent& event = received[i];
    if (event.tag_unknown || event.stream) continue;
    auto& queue = by_tag[event.tag];
    if (queue.empty()) continue;
    found.push_back({&event, queue.front()->window, queue.front()->command_bc});
    queue.pop_front();
  }
  return found;
}

// An uncut event against the plan of its placed pixels: flag, hits in stream order, count and coded bits.
// A BUSY event is held to the items that the cap keeps.
void check_planned_event(Harness& h, const ReceivedEvent& event, const Pixels& placed, int cap, const std::string& what) {
  RunPlan plan(placed, event.tot_present, event.toa_present);
  if (!h.check(plan.consistent(), what + ": the harness's run plan disagrees with the run definition")) return;
  h.check(event.clustered, what + ": the event lacks CLUSTERED");
  Capped kept = event.busy ? plan.capped(cap) : plan.capped(1 << 20);
  std::vector<Pixel> expected(plan.order().begin(), plan.order().begin() + kept.hits);
  std::vector<Pixel> seen;
  for (const auto& hit : event.hits) seen.push_back({hit.col, hit.row});
  if (seen != expected) {
    size_t first = 0;
    while (first < seen.size() && first < expected.size() && seen[first] == expected[first]) first++;
    h.error(what + ": " + std::to_string(seen.size()) + " hits, " + std::to_string(expected.size()) +
            " expected in run order; first difference at hit " + std::to_string(first) + ", seen " +
            (first < seen.size() ? pixel_name(seen[first]) : "none") + ", expected " +
            (first < expected.size() ? pixel_name(expected[first]) : "none"));
  }
  h.check(data_bits(event) == kept.bits, what + ": " + std::to_string(data_bits(event)) + " bits of hit data, the run records of " +
                                             std::to_string(kept.hits) + " hits take " + std::to_string(kept.bits));
  h.check(event.truncated == kept.truncated, what + ": TRUNCATED is " + std::to_string(event.truncated) + ", expected " +
                                                 std::to_string(kept.truncated));
}

// Every event received carries CLUSTERED as expected, and some owner event carried hits
void check_all_clustered(Harness& h, size_t first_event, bool expected, const std::string& what) {
  int wrong = 0;
  int owner = 0;
  int64_t hits = 0;
  int64_t bits = 0;
  const auto& received = h.scoreboard().received();
  for (size_t i = first_event; i < received.size(); i++) {
    const ReceivedEvent& event = received[i];
    if (event.stream) continue;
    if (event.clustered != expected && wrong++ < kMismatchesShown) {
      h.error(what + ": event of tag " + std::to_string(event.tag) + " has CLUSTERED " + std::to_string(event.clustered));
    }
    if (event.tag_unknown) continue;
    owner++;
    hits += static_cast<int64_t>(event.hits.size());
    bits += data_bits(event);
  }
  h.check(wrong == 0, what + ": " + std::to_string(wrong) + " events with a wrong CLUSTERED flag");
  h.check(owner > 0 && hits > 0, what + ": no owner event with hits");
  char text[200];
  std::snprintf(text, sizeof(text), "%s: %d owner events, %" PRId64 " hits, %.2f bits of hit data per hit", what.c_str(),
                owner, hits, hits > 0 ? static_cast<double>(bits) / static_cast<double>(hits) : 0.0);
  h.progress(text);
}

// SIZE_CAP as the model holds it, for events whose reads are taken after the last write of it
int size_cap(Harness& h) { return static_cast<int>(h.model().reg_value(h.registers().address("SIZE_CAP"))); }

uint64_t column_total(Harness& h, int counter) {
  uint64_t total = 0;
  for (int col = 0; col < h.core_cols(); col++) total += h.model().column_counter(col, counter);
  return total;
}

// Place a set of pixels in one window, with ToT of one to three BCs and phases that vary by pixel
Pixels place_pixels(Harness& h, const Pixels& pixels, int64_t window) {
  Pixels placed;
  for (const auto& [col, row] : pixels) {
    if (h.hit(col, row, window, 1 + (col + row) % 3, (col + 5 * row) % kEdgesPerBc)) placed.insert({col, row});
  }
  return placed;
}

// A vertical segment of hits in one pixel column
void add_segment(Pixels& pixels, int core_col, int pixel_col, int first_row, int length) {
  for (int row = first_row; row < first_row + length; row++) {
    pixels.insert({kPixelColsPerCoreCol * core_col + pixel_col, row});
  }
}

// Every pixel of a region, or of some of its pixel columns
void add_region(Pixels& pixels, int core_col, int region, int pixel_cols = kPixelColsPerRegion, int rows = kPixelRowsPerRegion) {
  for (int i = 0; i < pixel_cols; i++) {
    add_segment(pixels, core_col, kPixelColsPerRegion * (region % 2) + i, kPixelRowsPerRegion * (region / 2), rows);
  }
}

// Trigger one window of placed pixels, run until its event is out, and check it against the plan
void directed_event(Harness& h, const Pixels& pixels, int latency, const std::string& what) {
  size_t first_trigger = h.commands().trigger_log().size();
  size_t first_event = h.scoreboard().received().size();
  int64_t trigger_bc = h.commands().frame_start_bc_at_or_after(h.bc() + latency + 8);
  int64_t window = trigger_bc - latency;
  Pixels placed = place_pixels(h, pixels, window);
  h.check(placed.size() == pixels.size(), what + ": " + std::to_string(pixels.size() - placed.size()) + " pixels could not be placed");
  h.commands().trigger_at(trigger_bc, -1);
  run_to_bc(h, trigger_bc + 200);
  auto events = triggered_events(h, first_trigger, first_event);
  if (!h.check(events.size() == 1, what + ": expected one event")) return;
  RunPlan plan(placed, events[0].event->tot_present, events[0].event->toa_present);
  check_planned_event(h, *events[0].event, placed, size_cap(h), what);
  h.progress(what + ": " + std::to_string(placed.size()) + " hits in " + std::to_string(plan.runs()) + " runs, " +
             std::to_string(plan.bits()) + " bits");
}

// ---------------------------------------------------------------------------
// Design point with clustering on

void design_point(Harness& h, int lanes_code, bool toa) {
  cluster_setup(h, kDesignLatency, lanes_code, toa);
  start_traffic(h, kDesignRateKhz, kDesignTriggerMhz, 40);
  run_traffic(h, 1500);
  conclude(h);
  check_all_clustered(h, 0, true, "design point");
}

// ---------------------------------------------------------------------------
// Run placement: first and last rows, far apart and adjacent, 16 and 17 pixels, every pixel column

std::vector<std::pair<std::string, Pixels>> placement_patterns(Harness& h) {
  int top = h.pixel_rows() - 1;
  std::vector<std::pair<std::string, Pixels>> patterns;
  Pixels pixels;

  // First and last rows
  add_segment(pixels, 0, 0, 0, 1);
  add_segment(pixels, 0, 0, top, 1);
  add_segment(pixels, 0, 7, 0, 3);
  add_segment(pixels, 0, 7, top - 2, 3);
  add_segment(pixels, 1, 3, 0, 1);
  add_segment(pixels, 1, 3, top, 1);
  patterns.push_back({"first and last rows", pixels});

  // Far apart, at the same place in their regions, and with the longest steps
  pixels.clear();
  add_segment(pixels, 0, 0, 5, 1);
  add_segment(pixels, 0, 0, 21, 1);
  add_segment(pixels, 0, 1, 1, 2);
  add_segment(pixels, 0, 1, top - 1, 1);
  add_segment(pixels, 1, 5, top, 1);
  add_segment(pixels, 1, 6, 2, 2);
  add_segment(pixels, 1, 6, 18, 2);
  patterns.push_back({"far apart", pixels});

  // Adjacent runs, one pixel apart, across and inside regions
  pixels.clear();
  add_segment(pixels, 0, 2, 4, 2);
  add_segment(pixels, 0, 2, 7, 2);
  add_segment(pixels, 0, 4, 3, 1);
  add_segment(pixels, 0, 4, 5, 1);
  add_segment(pixels, 0, 5, 10, 2);
  add_segment(pixels, 0, 5, 13, 1);
  add_segment(pixels, 0, 5, 15, 2);
  for (int row = 0; row < h.pixel_rows(); row += 2) add_segment(pixels, 1, 1, row, 1);
  patterns.push_back({"adjacent", pixels});

  // Runs of 16 and 17, aligned to regions and not, and a whole pixel column
  pixels.clear();
  add_segment(pixels, 0, 0, 0, 16);
  add_segment(pixels, 0, 1, 3, 16);
  add_segment(pixels, 0, 2, 8, 17);
  add_segment(pixels, 0, 3, 0, h.pixel_rows());
  add_segment(pixels, 0, 4, 0, 17);
  add_segment(pixels, 0, 5, top - 16, 17);
  add_segment(pixels, 1, 7, 1, 17);
  add_segment(pixels, 1, 6, 16, 16);
  patterns.push_back({"runs of 16 and 17", pixels});

  // Every pixel column of both core columns, with runs of rising and falling length
  pixels.clear();
  for (int k = 0; k < kPixelColsPerCoreCol; k++) {
    add_segment(pixels, 0, k, 3 * k, k + 1);
    add_segment(pixels, 1, k, 2 * k + 1, kPixelColsPerCoreCol - k);
    add_segment(pixels, 1, k, 20 + k % 3, 2);
  }
  patterns.push_back({"every pixel column", pixels});
  return patterns;
}

void run_placements(Harness& h) {
  cluster_setup(h, kDirectedLatency, kLanesFour, false);
  h.commands().set_read_delay(8);
  auto patterns = placement_patterns(h);
  for (const Layout& layout : {Layout{kTotLinear, false, false, true}, Layout{kTotLinear, true, false, true},
                               Layout{kTotBinary, true, true, true}}) {
    write_layout(h, layout);
    h.wait_commands();
    for (const auto& [name, pixels] : patterns) directed_event(h, pixels, kDirectedLatency, name + ", " + layout_name(layout));
  }
  conclude(h);
  check_all_clustered(h, 0, true, "run placements");
}

// ---------------------------------------------------------------------------
// Single-lane saturation with the cap swept across the items of an event

// Per core column: a waiting run continued, runs ended in their own record, two runs of one pixel column
// in one record, and a last record that ends runs of both region columns
Pixels saturation_pattern(Harness& h) {
  Pixels pixels;
  for (int core_col = 0; core_col < h.core_cols(); core_col++) {
    add_region(pixels, core_col, 1);
    add_region(pixels, core_col, 3, kPixelColsPerRegion, 2);
    add_region(pixels, core_col, 4, kPixelColsPerRegion, 3);
    add_region(pixels, core_col, 8);
    add_segment(pixels, core_col, 5, 16, 1);
    add_segment(pixels, core_col, 5, 18, 1);
    add_region(pixels, core_col, 13);
  }
  return pixels;
}

// Where a cap falls in the items of the plan
std::string cap_place(const RunPlan& plan, int cap) {
  Capped kept = plan.capped(cap);
  if (!kept.truncated) return "beyond every item";
  size_t index = kept.first_dropped;
  const Item& item = plan.items()[index];
  size_t first_non_empty = 0;
  while (plan.items()[first_non_empty].runs.empty()) first_non_empty++;
  if (index == first_non_empty) return "in the first item";
  if (plan.column_last_items().count(index) > 0) return "in the last item of core column " + std::to_string(item.core_col);
  if (item.bits > 118) return "inside an item of more than one packer step";
  return "in another item";
}

void saturation_caps(Harness& h) {
  constexpr int kPairPeriod = 96;
  constexpr int kPairsPerCap = 2;
  setup(h, kLatencyMin, kLanesOne);
  write_registers(h, {{"TOT_CTRL", tot_ctrl(h, kTotLinear, true)}, {"ENC_CTRL", enc_ctrl(h, true, false)},
                      {"BUSY_HIGH", 1}, {"BUSY_LOW", 0}, {"SERVICE_RATIO", 2}, {"MON_CTRL", 1}});
  h.commands().set_read_delay(0);
  Pixels pattern = saturation_pattern(h);
  RunPlan plan(pattern, true, true);
  h.check(plan.consistent(), "the harness's run plan disagrees with the run definition");
  std::string sizes;
  for (const auto& item : plan.items()) sizes += " " + std::to_string(item.bits);
  h.progress("items of the pattern in bits:" + sizes + ", " + std::to_string(plan.bits()) + " in all");
  int caps = static_cast<int>((plan.bits() + kPayloadBits - 1) / kPayloadBits) + 1;

  // Pairs of events four BCs apart, the second read while the first still fills the lane, so it carries BUSY
  std::set<std::string> places;
  int busy_events = 0;
  for (int cap = 0; cap <= caps; cap++) {
    write_registers(h, {{"SIZE_CAP", static_cast<uint16_t>(cap)}});
    size_t first_trigger = h.commands().trigger_log().size();
    size_t first_event = h.scoreboard().received().size();
    std::map<int64_t, Pixels> placed;
    for (int pair = 0; pair < kPairsPerCap; pair++) {
      int64_t trigger_bc = h.commands().frame_start_bc_at_or_after(h.bc() + kLatencyMin + 8);
      for (int64_t window : {trigger_bc - kLatencyMin, trigger_bc + kBcsPerFrame - kLatencyMin}) {
        placed[window] = place_pixels(h, pattern, window);
        h.commands().trigger_at(window + kLatencyMin, -1);
      }
      h.run_bcs(kPairPeriod);
    }
    int busy = 0;
    for (const auto& item : triggered_events(h, first_trigger, first_event)) {
      const Pixels& pixels = placed[item.window];
      check_planned_event(h, *item.event, pixels, cap, "SIZE_CAP " + std::to_string(cap) + ", window " + std::to_string(item.window));
      busy += item.event->busy;
    }
    if (busy > 0) places.insert(cap_place(plan, cap));
    busy_events += busy;
    h.progress("SIZE_CAP " + std::to_string(cap) + ": " + std::to_string(busy) + " BUSY events, cap " + cap_place(plan, cap));
  }
  for (const char* place : {"in the first item", "inside an item of more than one packer step", "in the last item of core column 0",
                            "in the last item of core column 1", "beyond every item"}) {
    h.check(places.count(place) == 1, std::string("no BUSY event had its cap ") + place);
  }
  h.check(column_total(h, kCounterTruncated) > 0, "the model counts no TRUNCATED hit");
  h.write("MON_CTRL", 0);
  h.wait_commands();
  conclude(h);
  check_all_clustered(h, 0, true, "saturation");
}

// ---------------------------------------------------------------------------
// Matrix resets across BUSY clustered events, so that the cap meets the item of the event end

void saturation_matrix_resets(Harness& h) {
  constexpr int kLatency = kLatencyMin;
  constexpr int kRounds = 30;
  const int caps[] = {0, 1, 3, 256};
  setup(h, kLatency, kLanesOne);
  write_registers(h, {{"TOT_CTRL", tot_ctrl(h, kTotLinear, true)}, {"ENC_CTRL", enc_ctrl(h, true, false)},
                      {"BUSY_HIGH", 1}, {"BUSY_LOW", 0}, {"SERVICE_RATIO", 2}, {"MON_CTRL", 1}});
  h.commands().set_read_delay(0);

  // A filler event keeps the lane busy when the read of the cut event is taken
  Pixels filler;
  for (int core_col = 0; core_col < h.core_cols(); core_col++) {
    for (int region = 8; region < 10; region++) add_region(filler, core_col, region);
  }
  Pixels target;
  for (int core_col = 0; core_col < h.core_cols(); core_col++) {
    for (int region = 0; region < 4; region++) add_region(target, core_col, region);
  }

  int cut = 0;
  int cut_truncated = 0;
  int cut_open = 0;
  for (int round = 0; round < kRounds; round++) {
    int cap = caps[round % 4];
    write_registers(h, {{"SIZE_CAP", static_cast<uint16_t>(cap)}});
    size_t first_trigger = h.commands().trigger_log().size();
    size_t first_event = h.scoreboard().received().size();
    int64_t trigger_bc = h.commands().frame_start_bc_at_or_after(h.bc() + kLatency + 8);
    place_pixels(h, filler, trigger_bc - kLatency);
    h.commands().trigger_at(trigger_bc, -1);
    Pixels placed = place_pixels(h, target, trigger_bc + kBcsPerFrame - kLatency);
    h.commands().trigger_at(trigger_bc + kBcsPerFrame, -1);

    // The reset starts 13 clk_480 cycles later in each round, across the drain of the cut event
    int64_t from = kEdgesPerBc * (trigger_bc + kBcsPerFrame + kTriggerDelayK + 24) + 13 * round;
    int64_t to = from + 4 * kEdgesPerBc + 5;
    h.matrix_reset(from, to);
    run_to_bc(h, trigger_bc + 280);

    auto events = triggered_events(h, first_trigger, first_event);
    std::string what = "round " + std::to_string(round) + ", SIZE_CAP " + std::to_string(cap);
    if (!h.check(events.size() == 2, what + ": expected two events")) continue;
    const ReceivedEvent& event = *events[1].event;
    h.check(event.clustered, what + ": the cut event lacks CLUSTERED");
    h.progress(what + ": " + std::to_string(event.hits.size()) + " of " + std::to_string(placed.size()) + " hits sent" +
               (event.busy ? ", BUSY" : "") + (event.truncated ? ", TRUNCATED" : "") + (event.matrix_reset_end ? ", MATRIX_RESET" : ""));
    if (!event.matrix_reset_end || event.hits.size() == placed.size()) continue;
    cut++;
    cut_truncated += event.busy && event.truncated;

    // Without truncation a cut event sends whole regions, a prefix of its records, in the bits of their runs
    if (event.truncated) continue;
    Pixels seen;
    for (const auto& hit : event.hits) seen.insert({hit.col, hit.row});
    RunPlan plan(seen, event.tot_present, event.toa_present);
    h.check(data_bits(event) == plan.bits(), what + ": " + std::to_string(data_bits(event)) + " bits of hit data, the runs of the " +
                                                 std::to_string(seen.size()) + " hits sent take " + std::to_string(plan.bits()));
    std::set<std::pair<int, int>> regions_seen;
    for (const auto& [col, row] : seen) regions_seen.insert({col / kPixelColsPerCoreCol, region_of(col, row)});
    for (const auto& [core_col, region] : regions_seen) {
      for (const auto& [col, row] : placed) {
        if (col / kPixelColsPerCoreCol == core_col && region_of(col, row) == region && seen.count({col, row}) == 0) {
          h.error(what + ": region " + std::to_string(region) + " of core column " + std::to_string(core_col) + " was sent in part");
          break;
        }
      }
    }

    // A run that reached the top of its region below a record that was not taken was open at the cut
    for (const auto& [col, row] : seen) {
      if (row % kPixelRowsPerRegion == kPixelRowsPerRegion - 1 && placed.count({col, row + 1}) && !seen.count({col, row + 1})) {
        cut_open++;
        break;
      }
    }
  }
  h.progress(std::to_string(cut) + " of " + std::to_string(kRounds) + " events cut by a reset, " +
             std::to_string(cut_truncated) + " of them BUSY and truncated, " + std::to_string(cut_open) +
             " sent without truncation with runs still open at the cut");
  h.check(cut_truncated > 0, "no BUSY event cut by a reset was truncated");
  h.check(cut_open > 0, "no event cut by a reset had runs open at the cut");
  h.write("MON_CTRL", 0);
  h.wait_commands();
  conclude(h);
}

// ---------------------------------------------------------------------------
// Records of both region columns back to back and with gaps

std::vector<std::pair<std::string, Pixels>> region_column_patterns() {
  std::vector<std::pair<std::string, Pixels>> patterns;
  Pixels pixels;

  // Regions 2, 7 and 8: the run of region 2 waits over region 4, which has no hits, and region 8 ends it
  add_region(pixels, 1, 2, 2);
  add_region(pixels, 1, 7, 2);
  add_region(pixels, 1, 8, 2);
  patterns.push_back({"regions 2, 7, 8", pixels});

  // Alternating region columns, each continuing its own runs
  pixels.clear();
  for (int region = 2; region < 8; region++) add_segment(pixels, 1, region % 2 == 0 ? 0 : 4, 4 * (region / 2), 4);
  add_segment(pixels, 1, 0, 16, 1);
  patterns.push_back({"alternating columns continued", pixels});

  // Waiting runs in both region columns, each ended by the next record of its own region column
  pixels.clear();
  add_segment(pixels, 1, 7, 0, 4);
  add_segment(pixels, 1, 0, 4, 4);
  add_segment(pixels, 1, 7, 8, 4);
  add_segment(pixels, 1, 0, 12, 1);
  add_segment(pixels, 1, 7, 16, 4);
  add_segment(pixels, 1, 3, 28, 4);
  patterns.push_back({"waiting runs in both columns", pixels});

  // Runs of 16 through eight records in turn, then new runs right above them
  pixels.clear();
  for (int region = 0; region < 8; region++) add_region(pixels, 1, region, 2);
  add_region(pixels, 1, 8, 2);
  add_segment(pixels, 1, 4, 16, 2);
  patterns.push_back({"runs of 16 in turn", pixels});

  // One pixel column of each region, every region of the core column
  pixels.clear();
  for (int region = 0; region < 16; region++) {
    add_segment(pixels, 1, 4 * (region % 2) + (region / 2) % 4, 4 * (region / 2), 4);
  }
  patterns.push_back({"every region", pixels});
  return patterns;
}

void region_column_orders(Harness& h) {
  cluster_setup(h, kDirectedLatency, kLanesFour, false);
  h.commands().set_read_delay(0);

  // Core column 0 full, so core column 1's FIFO is full of one-beat records when the builder reaches it,
  // then core column 0 empty, so they come one per BC
  Pixels load;
  for (int region = 0; region < 16; region++) add_region(load, 0, region);
  for (bool loaded : {true, false}) {
    for (const auto& [name, pixels] : region_column_patterns()) {
      Pixels event = pixels;
      if (loaded) event.insert(load.begin(), load.end());
      directed_event(h, event, kDirectedLatency, name + (loaded ? ", back to back" : ", with gaps"));
    }
  }
  conclude(h);
  check_all_clustered(h, 0, true, "region column orders");
}

// ---------------------------------------------------------------------------
// Every even pixel row injected

void even_rows(Harness& h, int lanes_code) {
  constexpr int kInjections = 12;
  constexpr int kInjectionPeriod = 16;
  cluster_setup(h, kDirectedLatency, lanes_code, false);
  if (lanes_code == kLanesFour) write_registers(h, {{"BUSY_HIGH", 4}, {"BUSY_LOW", 1}});
  h.commands().set_read_delay(4);
  configure_pixels(h, [](int, int row) { return row % 2 == 0 ? kConfigInject : kConfigQuiet; });
  write_registers(h, {{"CAL_DELAY", 0}, {"CAL_WIDTH", 1}, {"CAL_PHASE", 0}});
  Pixels injected;
  for (int col = 0; col < h.pixel_cols(); col++) {
    for (int row = 0; row < h.pixel_rows(); row += 2) injected.insert({col, row});
  }

  // Count the cycles of busy_o, which the harness holds equal to the model's in every cycle
  int64_t busy_cycles = 0;
  auto count_busy = [&h, &busy_cycles](int64_t) {
    for (int64_t edge = h.edge() - kEdgesPerBc; edge < h.edge(); edge++) {
      if (edge >= 0 && edge <= h.model().now()) busy_cycles += h.model().busy_at(edge);
    }
  };

  // Injections every 16 BCs, first unclustered for comparison, each triggered in the window of its first sample
  for (bool cluster : {false, true}) {
    write_registers(h, {{"ENC_CTRL", enc_ctrl(h, cluster, false)}});
    busy_cycles = 0;
    h.set_bc_hook(count_busy);
    size_t first_trigger = h.commands().trigger_log().size();
    size_t first_event = h.scoreboard().received().size();
    int64_t frame_bc = h.commands().frame_start_bc_at_or_after(h.bc() + 8);
    const BlockStream& stream = h.stream();
    int64_t blocks_before = stream.blocks() - stream.idle_blocks() - stream.service_blocks();
    int64_t slots_before = stream.blocks() + stream.alignment_stripes() * stream.active_lanes();
    for (int shot = 0; shot < kInjections; shot++) {
      int64_t cal_bc = frame_bc + kInjectionPeriod * shot;
      h.commands().place_frame(cal_bc, cal_frame(true, false));
      int64_t window = (kEdgesPerBc * (cal_bc + kCalBcOffset) - h.window_phase()) / kEdgesPerBc;
      h.commands().trigger_at(window + kDirectedLatency, -1);
    }
    run_to_bc(h, frame_bc + kInjectionPeriod * kInjections + kDirectedLatency + 60);
    h.drain();
    h.set_bc_hook(nullptr);
    int64_t event_blocks = stream.blocks() - stream.idle_blocks() - stream.service_blocks() - blocks_before;
    int64_t slots = stream.blocks() + stream.alignment_stripes() * stream.active_lanes() - slots_before;

    int64_t hits = 0;
    int64_t bits = 0;
    int busy = 0;
    auto events = triggered_events(h, first_trigger, first_event);
    h.check(events.size() == kInjections, std::to_string(events.size()) + " events for " + std::to_string(kInjections) + " injections");
    for (const auto& item : events) {
      const ReceivedEvent& event = *item.event;
      busy += event.busy;
      hits += static_cast<int64_t>(event.hits.size());
      bits += data_bits(event);
      if (cluster) check_planned_event(h, event, injected, size_cap(h), "injection in window " + std::to_string(item.window));
      else h.check(event.hits.size() == injected.size(), "unclustered injection: " + std::to_string(event.hits.size()) + " hits of " + std::to_string(injected.size()));
    }
    char text[300];
    std::snprintf(text, sizeof(text), "%s: %zu events, %d with BUSY, busy_o high in %" PRId64 " cycles, %.2f bits of hit data per hit"
                  " (%" PRId64 " bits, %" PRId64 " hits), %" PRId64 " event blocks in %" PRId64 " slots from the first injection"
                  " to the drain, lane load %.4f",
                  cluster ? "clustered" : "unclustered", events.size(), busy, busy_cycles,
                  hits > 0 ? static_cast<double>(bits) / static_cast<double>(hits) : 0.0, bits, hits, event_blocks, slots,
                  slots > 0 ? static_cast<double>(event_blocks) / static_cast<double>(slots) : 0.0);
    h.progress(text);
    if (cluster) h.check(busy_cycles > 0, "busy_o never rose during the clustered injections");
    if (cluster && lanes_code == kLanesOne) h.check(busy > 0, "no clustered event of even rows carried BUSY");
  }
  conclude(h);
}

// ---------------------------------------------------------------------------
// Every pixel of the slice in one BC

void every_pixel_one_bc(Harness& h) {
  cluster_setup(h, kDirectedLatency, kLanesFour, false);
  h.commands().set_read_delay(10);
  Pixels all;
  for (int col = 0; col < h.pixel_cols(); col++) {
    for (int row = 0; row < h.pixel_rows(); row++) all.insert({col, row});
  }
  for (const Layout& layout : {Layout{kTotLinear, false, false, true}, Layout{kTotLinear, true, false, true},
                               Layout{kTotDualSlope, true, true, true}, Layout{kTotBinary, false, true, true}}) {
    write_layout(h, layout);
    h.wait_commands();
    directed_event(h, all, kDirectedLatency, "every pixel, " + layout_name(layout));
  }
  conclude(h);
  check_all_clustered(h, 0, true, "every pixel");
}

// ---------------------------------------------------------------------------
// ENC_CTRL.cluster written during traffic

void writes_during_traffic(Harness& h, int lanes_code) {
  constexpr int kWrites = 16;
  setup(h, kShortLatency, lanes_code);
  write_registers(h, {{"TOT_CTRL", tot_ctrl(h, kTotLinear, true)}, {"SERVICE_RATIO", 4}, {"MON_CTRL", 1}});
  start_traffic(h, 60.0, 2.0, 20);
  size_t first_trigger = h.commands().trigger_log().size();
  size_t first_event = h.scoreboard().received().size();

  // Each write released at a BC: events that started before it keep the old flag, and events whose
  // trigger was sent after it take the new one
  std::vector<std::pair<int64_t, bool>> writes;
  bool cluster = false;
  for (int index = 0; index < kWrites; index++) {
    run_traffic(h, 80 + 23 * (index % 5));
    cluster = !cluster;
    bool suppress = index % 4 == 3;
    int64_t released = write_in_traffic(h, "ENC_CTRL", enc_ctrl(h, cluster, suppress));
    writes.push_back({released, cluster});
    h.progress(std::string("ENC_CTRL.cluster written ") + (cluster ? "1" : "0") + (suppress ? " with ToT suppressed" : ""));
  }
  run_traffic(h, 200);
  h.stop_clusters();
  h.commands().set_trigger_rate(0.0);
  h.write("MON_CTRL", 0);
  h.wait_commands();
  conclude(h);

  int checked = 0;
  int wrong = 0;
  int seen[2] = {};
  for (const auto& item : triggered_events(h, first_trigger, first_event)) {
    int64_t started_bc = item.event->start_edge / kEdgesPerBc;
    bool expected = false;
    bool sure = true;
    for (const auto& [released, value] : writes) {
      if (item.command_bc > released) expected = value;
      else if (started_bc >= released - 2 * kBcsPerFrame - 2) sure = false;
    }
    if (!sure) continue;
    checked++;
    seen[item.event->clustered ? 1 : 0]++;
    if (item.event->clustered != expected && wrong++ < kMismatchesShown) {
      h.error("event of tag " + std::to_string(item.event->tag) + " triggered at BC " + std::to_string(item.command_bc) +
              " has CLUSTERED " + std::to_string(item.event->clustered) + ", the writes before it give " + std::to_string(expected));
    }
  }
  h.progress(std::to_string(checked) + " events away from the writes checked: " + std::to_string(seen[1]) + " clustered, " +
             std::to_string(seen[0]) + " not");
  h.check(wrong == 0, std::to_string(wrong) + " events carry a CLUSTERED flag other than the write before their trigger");
  h.check(seen[0] > 0 && seen[1] > 0, "not both settings of ENC_CTRL.cluster gave events");
}

// ---------------------------------------------------------------------------
// Streaming with ENC_CTRL.cluster set

void streaming(Harness& h) {
  constexpr int kFrameCode = 1;
  constexpr int kLatency = 36;
  setup(h, kLatency, kLanesFour);
  write_registers(h, {{"FRAME_LENGTH", kFrameCode}, {"TOT_CTRL", tot_ctrl(h, kTotLinear, true)},
                      {"ENC_CTRL", enc_ctrl(h, true, false)}});
  h.commands().queue({{kFrameBcr}, "bcr"});
  h.wait_commands();
  h.run_bcs(kLatency + 2 * kBcsPerFrame);

  // Triggered events before the stream, clustered
  start_traffic(h, kDesignRateKhz, 4.0, 20);
  run_traffic(h, 400);
  h.commands().set_trigger_rate(0.0);
  h.drain();
  size_t before_stream = h.scoreboard().received().size();
  check_all_clustered(h, 0, true, "before the stream");

  // Frames with the register set, then cleared and set again inside the stream
  h.write("STREAM_CTRL", 1);
  h.wait_commands();
  start_traffic(h, kDesignRateKhz, 0.0, 0);
  run_traffic(h, 300);
  write_registers(h, {{"ENC_CTRL", enc_ctrl(h, false, false)}});
  run_traffic(h, 100);
  write_registers(h, {{"ENC_CTRL", enc_ctrl(h, true, false)}});
  run_traffic(h, 300);
  h.stop_clusters();
  h.write("STREAM_CTRL", 0);
  h.wait_commands();
  h.run_bcs(kFrameLengthMax + 4);
  h.drain();

  int frames = 0;
  int clustered = 0;
  int64_t hits = 0;
  const auto& received = h.scoreboard().received();
  for (size_t i = before_stream; i < received.size(); i++) {
    if (!received[i].stream) continue;
    frames++;
    clustered += received[i].clustered;
    hits += static_cast<int64_t>(received[i].hits.size());
  }
  h.progress(std::to_string(frames) + " frame events with " + std::to_string(hits) + " hits, " + std::to_string(clustered) +
             " with CLUSTERED");
  h.check(frames > 0 && hits > 0, "no frame event with hits");
  h.check(clustered == 0, std::to_string(clustered) + " frame events carry CLUSTERED");

  // Triggered again after the stream, clustered
  size_t after_stream = h.scoreboard().received().size();
  start_traffic(h, kDesignRateKhz, 4.0, 20);
  run_traffic(h, 400);
  conclude(h);
  check_all_clustered(h, after_stream, true, "after the stream");
}

// ---------------------------------------------------------------------------
// Discard reads and non-owner reads

void tag_timeout(Harness& h) {
  constexpr int kTimeout = 40;
  cluster_setup(h, kDirectedLatency, kLanesFour, true);
  write_registers(h, {{"TAG_TIMEOUT", kTimeout}});
  h.commands().set_auto_reads(false);

  // Half the tags read, half left to time out, with runs open across regions
  uint64_t expected_timeout = 0;
  int timed_out_tags = 0;
  std::map<int, Pixels> read_tags;
  for (int round = 0; round < 8; round++) {
    int64_t trigger_bc = h.commands().frame_start_bc_at_or_after(h.bc() + kDirectedLatency + 8);
    Pixels pixels;
    for (int core_col = 0; core_col < h.core_cols(); core_col++) {
      add_region(pixels, core_col, round % 4);
      add_region(pixels, core_col, round % 4 + 2, 2 + round % 3, 2);
      add_segment(pixels, core_col, round % 8, 12, 1 + round);
    }
    Pixels placed = place_pixels(h, pixels, trigger_bc - kDirectedLatency);
    int base = 2 + round;
    int tag = base * 4;
    h.commands().trigger_at(trigger_bc, base);
    bool read = round % 2 == 1;
    if (read) {
      h.commands().place_frame(trigger_bc + 2 * kBcsPerFrame, read_frame(tag));
      read_tags[tag] = placed;
    } else {
      expected_timeout += placed.size();
      timed_out_tags++;
    }
    run_to_bc(h, trigger_bc + kTriggerDelayK + kTimeout + 120);
    h.progress("tag " + std::to_string(tag) + (read ? " read" : " left to time out") + " with " + std::to_string(placed.size()) + " hits");
  }
  h.drain();
  for (const auto& [tag, placed] : read_tags) {
    auto events = events_of_tag(h, tag);
    if (h.check(events.size() == 1, "tag " + std::to_string(tag) + ": expected one event")) {
      check_planned_event(h, *events[0], placed, size_cap(h), "tag " + std::to_string(tag));
    }
  }
  h.check(column_total(h, kCounterTagTimeout) == expected_timeout,
          "the model counts " + std::to_string(column_total(h, kCounterTagTimeout)) + " TAG_TIMEOUT hits, " +
              std::to_string(expected_timeout) + " were placed in the tags left to time out");
  expect_register(h, "TAG_TIMEOUTS", timed_out_tags);
  conclude(h);
}

void non_owner_reads(Harness& h) {
  cluster_setup(h, kShortLatency, kLanesOne, false);
  h.commands().set_auto_reads(false);
  h.commands().set_read_delay(0);

  // Backlog: eight events of every pixel
  int64_t first = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 40);
  for (int i = 0; i < 8; i++) {
    hit_every_pixel(h, first - kShortLatency + 2 * i, 1);
    h.commands().trigger_at(first + 2 * i, i / 2);
  }
  run_to_bc(h, first + 20);
  for (int i = 0; i < 8; i++) h.commands().read_tag((i / 2) * 4 + (2 * i) % 4);

  // Unknown read of tag 40 behind the backlog, then its reuse while that read still waits
  h.commands().read_tag(40);
  h.wait_commands();
  int64_t reuse = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 20);
  for (int row = 3; row < 9; row++) h.hit(3, row, reuse - kShortLatency, 2);
  h.commands().trigger_at(reuse, 10);
  run_to_bc(h, reuse + 8);
  h.commands().read_tag(40);

  // Duplicate read of tag 20, with ENC_CTRL.cluster cleared between the two
  int64_t duplicate = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 20);
  h.hit(5, 6, duplicate - kShortLatency, 2);
  h.hit(5, 7, duplicate - kShortLatency, 2);
  h.commands().trigger_at(duplicate, 5);
  run_to_bc(h, duplicate + 8);
  h.commands().read_tag(20);
  h.drain();
  write_registers(h, {{"ENC_CTRL", enc_ctrl(h, false, false)}});
  h.commands().read_tag(20);
  h.drain();
  write_registers(h, {{"ENC_CTRL", enc_ctrl(h, true, false)}});

  // Timeout discard, then a late read
  h.write("TAG_TIMEOUT", 200);
  h.wait_commands();
  int64_t late = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 20);
  for (int i = 0; i < 3; i++) h.hit(10 + i, 7, late - kShortLatency + 2, 2);
  h.commands().trigger_at(late + 2, 7);
  run_to_bc(h, late + kTriggerDelayK + 260);
  h.commands().read_tag(30);
  h.drain();

  auto unknown = events_of_tag(h, 40);
  h.check(unknown.size() == 2 && unknown[0]->tag_unknown && unknown[0]->clustered && !unknown[1]->tag_unknown &&
              unknown[1]->clustered && unknown[1]->hits.size() == 6,
          "tag 40: expected a clustered unknown event, then a clustered owner event with six hits");
  auto twice = events_of_tag(h, 20);
  h.check(twice.size() == 2 && !twice[0]->tag_unknown && twice[0]->clustered && twice[1]->tag_unknown && !twice[1]->clustered,
          "tag 20: expected a clustered owner event, then an unknown event without CLUSTERED");
  auto timed_out = events_of_tag(h, 30);
  h.check(timed_out.size() == 1 && timed_out[0]->tag_unknown && timed_out[0]->clustered,
          "tag 30: expected one clustered unknown event after the timeout");
  expect_register(h, "TAG_TIMEOUTS", 1);
  expect_register(h, "READ_UNKNOWN", 3);
  h.check_counters();
}

// ---------------------------------------------------------------------------
// A reset of one domain in the middle of a clustered event, then an access in the first cycle after it

struct Round {
  int64_t trigger_bc;
  int64_t window;
  Pixels placed;
};

// Every pixel of the four lowest regions of each core column in one window, triggered and read at once
Round low_regions_round(Harness& h, int latency) {
  Round round;
  round.trigger_bc = h.commands().frame_start_bc_at_or_after(h.bc() + latency + 8);
  round.window = round.trigger_bc - latency;
  Pixels pixels;
  for (int core_col = 0; core_col < h.core_cols(); core_col++) {
    for (int region = 0; region < 4; region++) add_region(pixels, core_col, region);
  }
  round.placed = place_pixels(h, pixels, round.window);
  h.commands().trigger_at(round.trigger_bc, -1);
  return round;
}

void matrix_reset_mid_event(Harness& h) {
  constexpr int kLatency = kLatencyMin;
  constexpr int kRounds = 36;
  cluster_setup(h, kLatency, kLanesFour, true);
  h.commands().set_read_delay(0);

  // The reset starts 7 clk_480 cycles later in each round, across the drain of the records
  int cut_events = 0;
  int open_at_cut = 0;
  for (int index = 0; index < kRounds; index++) {
    size_t first_trigger = h.commands().trigger_log().size();
    size_t first_event = h.scoreboard().received().size();
    Round round = low_regions_round(h, kLatency);
    int64_t from = kEdgesPerBc * (round.trigger_bc + kTriggerDelayK + 10) + 7 * index;

    // End the reset in the cycle in which a register read of STATUS is released
    int64_t access_frame = h.commands().frame_start_bc_at_or_after(
        (from + 4 * kEdgesPerBc - kCommandReleasePhase + kEdgesPerBc - 1) / kEdgesPerBc - kBcsPerFrame);
    int64_t to = kEdgesPerBc * (access_frame + kBcsPerFrame) + kCommandReleasePhase;
    h.matrix_reset(from, to);
    int status = h.registers().address("STATUS");
    auto status_read = read_register_frames(status);
    h.scoreboard().expect_register_read(status);
    h.commands().place_frame(access_frame - kBcsPerFrame, status_read[0]);
    h.commands().place_frame(access_frame, status_read[1]);

    // A hit in the first window the matrix records after the reset, triggered and read
    int64_t m = (to + kEdgesPerBc - 1) / kEdgesPerBc;
    int64_t first_window = m + 1;
    Pixels after;
    add_segment(after, index % h.core_cols(), index % kPixelColsPerCoreCol, (index * 5) % (h.pixel_rows() - 2), 2);
    after = place_pixels(h, after, first_window);
    h.commands().trigger_at(first_window + kLatency, -1);
    run_to_bc(h, first_window + kLatency + 160);

    std::string what = "round " + std::to_string(index);
    uint32_t value = 0;
    uint16_t in_reset = h.registers().field("STATUS", "matrix_reset", 1);
    h.check(h.scoreboard().register_value(status, value) && (value & in_reset) != 0,
            what + ": STATUS read in the first cycle after the matrix reset does not show STATUS.matrix_reset");

    auto events = triggered_events(h, first_trigger, first_event);
    if (!h.check(events.size() == 2, what + ": expected the events of both triggers")) continue;
    const ReceivedEvent& event = *events[0].event;
    h.check(event.clustered, what + ": the cut event lacks CLUSTERED");
    Pixels seen;
    for (const auto& hit : event.hits) seen.insert({hit.col, hit.row});
    if (seen.size() < round.placed.size()) {
      cut_events++;

      // Whole regions, in the bits of the runs of the hits sent
      RunPlan plan(seen, event.tot_present, event.toa_present);
      h.check(data_bits(event) == plan.bits(), what + ": " + std::to_string(data_bits(event)) + " bits of hit data, the runs of the " +
                                                   std::to_string(seen.size()) + " hits sent take " + std::to_string(plan.bits()));
      std::map<std::pair<int, int>, int> per_region;
      for (const auto& [col, row] : seen) per_region[{col / kPixelColsPerCoreCol, region_of(col, row)}]++;
      for (const auto& [region, count] : per_region) {
        h.check(count == kPixelsPerRegion, what + ": region " + std::to_string(region.second) + " of core column " +
                                               std::to_string(region.first) + " sent " + std::to_string(count) + " hits");
      }
      for (const auto& [col, row] : seen) {
        if (row % kPixelRowsPerRegion == kPixelRowsPerRegion - 1 && round.placed.count({col, row + 1}) && !seen.count({col, row + 1})) {
          open_at_cut++;
          break;
        }
      }
    } else {
      check_planned_event(h, event, round.placed, size_cap(h), what + ", event not cut");
    }
    check_planned_event(h, *events[1].event, after, size_cap(h), what + ", first window after the reset");
  }
  h.progress(std::to_string(cut_events) + " of " + std::to_string(kRounds) + " events lost records to the reset, " +
             std::to_string(open_at_cut) + " with runs open at the cut");
  h.check(cut_events > 0, "no reset cut an event");
  h.check(open_at_cut > 0, "no reset cut an event with runs open");
  conclude(h);
}

void periphery_reset_mid_event(Harness& h) {
  constexpr int kLatency = kLatencyMin;
  constexpr int kRounds = 6;
  cluster_setup(h, kLatency, kLanesFour, true);
  h.commands().set_read_delay(0);
  const int reset_latency = h.registers().by_name("LATENCY").reset_value();

  for (int index = 0; index < kRounds; index++) {
    std::string what = "round " + std::to_string(index);
    Round round = low_regions_round(h, kLatency);
    int64_t from = kEdgesPerBc * (round.trigger_bc + kTriggerDelayK + 10) + 23 * index;
    int64_t to = from + kEdgesPerBc * 20 + 7;
    h.periphery_reset(from, to);
    h.progress(what + ": periphery reset from edge " + std::to_string(from) + " to edge " + std::to_string(to));

    // A vertical pair in the first window the matrix records after the reset
    int64_t first_window = to / kEdgesPerBc + 10;
    Pixels after;
    add_segment(after, index % h.core_cols(), (3 * index) % kPixelColsPerCoreCol, 3 + (4 * index) % 24, 2);
    after = place_pixels(h, after, first_window);

    // Lock again and write ENC_CTRL.cluster as the first command, as the reset cleared it
    h.run_edges(from + 1 - h.edge());
    relock_after_reset(h, to);
    size_t first_trigger = h.commands().trigger_log().size();
    size_t first_event = h.scoreboard().received().size();
    h.write("ENC_CTRL", enc_ctrl(h, true, false));
    h.commands().queue({{kFrameBcr}, "bcr"});
    h.wait_commands();
    h.commands().trigger_at(first_window + reset_latency, -1);
    run_to_bc(h, first_window + reset_latency + 120);
    auto events = triggered_events(h, first_trigger, first_event);
    if (h.check(events.size() == 1, what + ": expected the event of the first window after the reset")) {
      check_planned_event(h, *events[0].event, after, size_cap(h), what + ", first window after the periphery reset");
    }

    // Back to the short latency and ToA for the next round
    write_registers(h, {{"LATENCY", kLatency}, {"TOT_CTRL", tot_ctrl(h, kTotLinear, true)}});
    h.run_bcs(kLatency + kTriggerDelayK + 4);
  }
  conclude(h);
}

// ---------------------------------------------------------------------------
// Random mixes with clustering on

class ClusterStress {
 public:
  ClusterStress(Harness& h, uint64_t seed) : h_(h), random_(seed) {}

  void run() {
    latency_ = pick(32, 120);
    setup(h_, latency_, pick(0, 3));
    layout(true);
    h_.wait_commands();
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
    conclude(h_);
    int clustered = 0;
    for (const auto& event : h_.scoreboard().received()) clustered += event.clustered && !event.tag_unknown && !event.hits.empty();
    h_.progress(std::to_string(clustered) + " clustered owner events with hits");
    h_.check(clustered > 0, "no clustered owner event with hits");
  }

 private:
  static constexpr int kSteps = 12;
  static constexpr int kClusterSettleBcs = 64;

  int pick(int low, int high) { return std::uniform_int_distribution<int>(low, high)(random_); }
  void say(const std::string& text) { h_.progress("step: " + text); }

  // ToT mode, ToA and ToT suppression at random, clustering on in four of five
  void layout(bool cluster) {
    Layout layout;
    layout.mode = pick(0, 2);
    layout.toa = pick(0, 1) == 1;
    layout.suppress = pick(0, 3) == 0;
    layout.cluster = cluster;
    say("TOT_CTRL and ENC_CTRL: " + layout_name(layout));
    write_layout(h_, layout);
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
        // Vertical bars of random length every few BCs, many of them triggered
        h_.stop_clusters();
        h_.run_bcs(kClusterSettleBcs);
        int period = pick(2, 6);
        int bcs = pick(40, 120);
        int64_t last = h_.bc() + bcs;
        uint64_t seed = random_();
        say("vertical bars every " + std::to_string(period) + " BCs for " + std::to_string(bcs) + " BCs");
        Harness& h = h_;
        h.set_bc_hook([&h, period, last, seed](int64_t bc) {
          int64_t window = bc + 6;
          if (window % period != 0 || window >= last) return;
          std::mt19937_64 bars(seed + static_cast<uint64_t>(window));
          for (int bar = 0; bar < 6; bar++) {
            int col = static_cast<int>(bars() % static_cast<uint64_t>(h.pixel_cols()));
            int length = 1 + static_cast<int>(bars() % 20);
            int first = static_cast<int>(bars() % static_cast<uint64_t>(h.pixel_rows()));
            for (int row = first; row < std::min(first + length, h.pixel_rows()); row++) {
              h.hit(col, row, window, 0, static_cast<int>((window + row) % kEdgesPerBc));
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
        // The reset clears ENC_CTRL and TOT_CTRL, so the layout is written again after lock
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

constexpr uint64_t kClusterStressSeeds[] = {5, 13, 29};

}  // namespace

std::vector<Scenario> cluster_scenarios() {
  std::vector<Scenario> list;
  list.push_back({"cluster_design_point_1_lane", "cluster", [](Harness& h) { design_point(h, kLanesOne, false); }, kWatchdogEdges});
  list.push_back({"cluster_design_point_4_lanes", "cluster", [](Harness& h) { design_point(h, kLanesFour, false); }, kWatchdogEdges});
  list.push_back({"cluster_design_point_toa_1_lane", "cluster", [](Harness& h) { design_point(h, kLanesOne, true); }, kWatchdogEdges});
  list.push_back({"cluster_design_point_toa_4_lanes", "cluster", [](Harness& h) { design_point(h, kLanesFour, true); }, kWatchdogEdges});
  list.push_back({"cluster_run_placements", "cluster", run_placements, kWatchdogEdges});
  list.push_back({"cluster_saturation_caps_1_lane", "cluster", saturation_caps, kLongWatchdogEdges});
  list.push_back({"cluster_saturation_matrix_resets_1_lane", "cluster", saturation_matrix_resets, kLongWatchdogEdges});
  list.push_back({"cluster_region_column_orders", "cluster", region_column_orders, kWatchdogEdges});
  list.push_back({"cluster_even_rows_1_lane", "cluster", [](Harness& h) { even_rows(h, kLanesOne); }, kLongWatchdogEdges});
  list.push_back({"cluster_even_rows_4_lanes", "cluster", [](Harness& h) { even_rows(h, kLanesFour); }, kLongWatchdogEdges});
  list.push_back({"cluster_every_pixel_one_bc", "cluster", every_pixel_one_bc, kWatchdogEdges});
  list.push_back({"cluster_writes_during_traffic_1_lane", "cluster", [](Harness& h) { writes_during_traffic(h, kLanesOne); }, kLongWatchdogEdges});
  list.push_back({"cluster_writes_during_traffic_4_lanes", "cluster", [](Harness& h) { writes_during_traffic(h, kLanesFour); }, kLongWatchdogEdges});
  list.push_back({"cluster_streaming", "cluster", streaming, kLongWatchdogEdges});
  list.push_back({"cluster_tag_timeout", "cluster", tag_timeout, kWatchdogEdges});
  list.push_back({"cluster_non_owner_reads", "cluster", non_owner_reads, kLongWatchdogEdges});
  list.push_back({"cluster_matrix_reset_mid_event", "cluster", matrix_reset_mid_event, kWatchdogEdges});
  list.push_back({"cluster_periphery_reset_mid_event", "cluster", periphery_reset_mid_event, kWatchdogEdges});
  for (uint64_t seed : kClusterStressSeeds) {
    list.push_back({"cluster_random_" + std::to_string(seed), "cluster", [seed](Harness& h) { ClusterStress(h, seed).run(); },
                    kLongWatchdogEdges});
  }
  return list;
}

}  // namespace harness
