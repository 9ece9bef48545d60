// Statistical runs of jr_top

#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "../../model/jr_model.h"
#include "../harness.h"
#include "../region_check.h"
#include "../spec_constants.h"
#include "statistics.h"

namespace harness {
int receiver_selftest();
}

#ifndef JR_CORE_COLS
#define JR_CORE_COLS 2
#endif
#ifndef JR_REGION_ROWS
#define JR_REGION_ROWS 96
#endif
#ifndef JR_NUM_ENTRIES
#define JR_NUM_ENTRIES 24
#endif
#ifndef JR_NUM_SLOT_ROWS
#define JR_NUM_SLOT_ROWS 24
#endif

// Included after the defaults above, which are those of the statistical slice
#include "../build_options.h"

namespace {

using harness::Harness;
using harness::plusarg;
using stats::kNsPerEdge;

constexpr int kLanesFour = 2;
constexpr double kTriggerMhz = 1.0;
constexpr int kReadDelayBcs = 40;
constexpr int kDesignLatency = 500;
constexpr double kDesignRateKhz = 95.0;
constexpr int64_t kProgressBcs = 1000;
constexpr int kTagTableSize = 64;
constexpr int kDefaultKnee = 8;
constexpr int kSlotRowsUsedWidth = 8;
constexpr int kMismatchesShown = 5;

// Streaming mode: the target's frame length, latency and rate
constexpr int kStreamFrameBcs = 16;
constexpr int kStreamLatency = 16;
constexpr double kStreamRateKhz = 4.0;

// Clusters stop this long before the exit write, so that every hit lies in a window the stream names
constexpr int64_t kStreamTailBcs = 64;

// Spare BCs after one cycle of monitor words, which are sent one a BC
constexpr int64_t kMonitorMarginBcs = 64;

// The histogram interval starts once the buffers hold a full latency of hits
constexpr int64_t kWarmupMarginBcs = 64;

// Latencies are taken over events whose window is this many BCs after the clusters start, so the empty
// events of the first L BCs of triggers stay out
constexpr int64_t kLoadedAfterBcs = 10;

// Poisson sizing: an entry is held for L + K BCs
double hold_bcs(int latency) { return latency + harness::kTriggerDelayK; }

struct Point {
  int latency = kDesignLatency;
  double rate_khz = kDesignRateKhz;
  int tot_mode = harness::kTotLinear;
  int64_t bcs = 20000;
  bool histogram_check = true;
  bool counters = true;
  bool stream = false;
  bool toa = false;
  bool cluster = false;
  int frame_bcs = kStreamFrameBcs;
  std::string events_file;
  std::string slots_file;
};

std::string repository_path(const std::string& relative) {
  const char* root = std::getenv("JR_REPO_ROOT");
  return std::string(root ? root : ".") + "/" + relative;
}

// Points of the efficiency table, one a line: latency, rate in kHz, ToT mode, BCs
std::vector<Point> read_points(const std::string& path) {
  std::vector<Point> points;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#' || line.rfind("latency", 0) == 0) continue;
    std::istringstream cells(line);
    std::string latency, rate, mode, bcs;
    std::getline(cells, latency, ',');
    std::getline(cells, rate, ',');
    std::getline(cells, mode, ',');
    std::getline(cells, bcs, ',');
    Point point;
    point.latency = std::stoi(latency);
    point.rate_khz = std::stod(rate);
    point.tot_mode = mode == "dual_slope" ? harness::kTotDualSlope : harness::kTotLinear;
    point.bcs = std::stoll(bcs);
    point.histogram_check = false;
    points.push_back(point);
  }
  return points;
}

// Everything the run watches once per BC, ahead of the scoreboard
class Observer {
 public:
  Observer(Harness& h, int pixel_cols, int pixel_rows)
      : h_(h), rates_(pixel_cols, pixel_rows), slots_(pixel_rows / harness::kPixelRowsPerRegion, h.num_slot_rows()) {}

  void start_clusters(const harness::ClusterConfig& config, uint32_t seed) {
    // Twin of the harness generator: same seed and start, so the same crossings
    clusters_ = std::make_unique<harness::ClusterGenerator>(h_.pixel_cols(), h_.pixel_rows(), config, seed);
    thresholds_.assign(static_cast<size_t>(h_.pixel_cols() * h_.pixel_rows()), 0.0);
    for (int col = 0; col < h_.pixel_cols(); col++) {
      for (int row = 0; row < h_.pixel_rows(); row++) {
        thresholds_[static_cast<size_t>(col * h_.pixel_rows() + row)] = h_.front_end().threshold(col, row);
      }
    }
  }
  void stop_clusters() { clusters_.reset(); }

  // Event and slot counts of the lanes, taken at the start and end of the traffic
  struct LaneCount {
    int64_t event_blocks = 0;
    int64_t slots = 0;
  };
  LaneCount lane_count() const {
    const harness::BlockStream& stream = h_.stream();
    LaneCount count;
    count.event_blocks = stream.blocks() - stream.idle_blocks() - stream.service_blocks();
    count.slots = stream.blocks() + stream.alignment_stripes() * stream.active_lanes();
    return count;
  }
  void set_loaded_from_window(int64_t window) { loaded_from_window_ = window; }
  void measure_tags(bool on) { measure_tags_ = on; }

  // Frame events are timed from the end of their frame's last BC, and counted as loaded when every window of
  // the frame lies between the loaded windows. Their first windows follow this one.
  void measure_frames(int64_t after_window) {
    frames_ = true;
    last_first_window_ = after_window;
  }
  void set_loaded_until_window(int64_t window) { loaded_until_window_ = window; }

  // Slot rows in use in every region checker, sampled every BC and compared with the model
  void measure_slot_rows(bool on) {
    if (on && !slot_signal_) slot_signal_ = std::make_unique<harness::RegionSignal>("chk_slot_rows_used", kSlotRowsUsedWidth);
    measure_slot_rows_ = on;
  }

  void bc(int64_t) {
    // Count region hit BCs of this crossing
    if (clusters_) {
      deposits_.clear();
      clusters_->crossing(deposits_);
      rates_.crossing(deposits_, thresholds_);
    }

    if (measure_slot_rows_) sample_slot_rows();

    // Keep the latest value of every fill-histogram bin and of every column counter
    for (const auto& word : h_.stream().service_words()) {
      if (word.kind == harness::kServiceMonitorWord && word.index < harness::kMonitorHistogramBase) {
        counter_words_[word.index] = word.value;
      }
      if (word.kind != harness::kServiceMonitorWord || word.index < harness::kMonitorHistogramBase) continue;
      bins_[word.index - harness::kMonitorHistogramBase] = word.value;
      monitor_words_++;
    }

    // Host reads as they are sent, with the window of their trigger
    for (const auto& read : h_.commands().reads()) {
      if (read.sent_edge <= last_read_edge_) continue;
      read_sent_edge_[read.tag] = read.sent_edge;
      read_loaded_[read.tag] = read.after_trigger && loaded_from_window_ >= 0 &&
                               h_.commands().tags().trigger(read.tag).window >= loaded_from_window_;
      last_read_edge_ = read.sent_edge;
    }

    // Chip events of triggers that name windows with clusters; the tag is not reused before this BC
    const auto& received = h_.scoreboard().received();
    for (; received_seen_ < received.size(); received_seen_++) {
      const auto& event = received[received_seen_];
      if (event.clustered) clustered_events_++;
      if (!event.tag_unknown && !event.stream) {
        owner_events_++;
        owner_hits_ += static_cast<int64_t>(event.hits.size());
        hit_bits_ += stats::hit_data_bits(event.data_blocks, event.last_valid_bits);
      }
      if (frames_) {
        record_frame(event);
        continue;
      }
      auto sent = read_sent_edge_.find(event.tag);
      if (sent == read_sent_edge_.end()) continue;
      bool loaded = read_loaded_[event.tag];
      if (loaded) chip_loaded_latencies_.push_back(event.end_edge - sent->second);
      if (loaded && !event.tag_unknown) slots_.add_event(event.hits);
      char line[160];
      std::snprintf(line, sizeof(line), "%zu,%d,%d,%d,%" PRId64 ",%" PRId64 ",%d\n", received_seen_, event.tag,
                    event.hit_count, event.data_blocks, sent->second, event.end_edge, loaded ? 1 : 0);
      event_lines_ += line;
    }

    // Tags in use by the host, and pending in the model
    if (measure_tags_) {
      int host = h_.commands().tags().in_use();
      int chip = h_.model().tags_pending();
      host_tags_max_ = std::max(host_tags_max_, host);
      chip_tags_max_ = std::max(chip_tags_max_, chip);
      chip_tags_sum_ += chip;
      tag_samples_++;
    }
  }

  std::vector<uint64_t> bins(int entries) const {
    std::vector<uint64_t> values(static_cast<size_t>(entries) + 1, 0);
    for (const auto& bin : bins_) {
      if (bin.first >= 0 && bin.first <= entries) values[static_cast<size_t>(bin.first)] = bin.second;
    }
    return values;
  }
  size_t bins_seen() const { return bins_.size(); }

  const stats::RegionRates& rates() const { return rates_; }
  const stats::SlotData& slots() const { return slots_; }
  int64_t slot_samples() const { return slot_samples_; }
  int64_t slot_mismatches() const { return slot_mismatches_; }
  int slot_rows_most() const { return slot_rows_most_; }
  double slot_rows_mean() const { return slot_samples_ ? static_cast<double>(slot_rows_sum_) / slot_samples_ : 0.0; }
  const std::string& slot_error() const { return slot_error_; }
  const std::map<int, uint32_t>& counter_words() const { return counter_words_; }
  void clear_counter_words() { counter_words_.clear(); }
  const std::vector<int64_t>& frame_latencies() const { return frame_latencies_; }
  int64_t frame_events() const { return frame_events_; }
  int64_t frame_hits() const { return frame_hits_; }
  int64_t other_events() const { return other_events_; }
  int64_t unplaced_frames() const { return unplaced_frames_; }
  const std::vector<int64_t>& chip_loaded_latencies() const { return chip_loaded_latencies_; }
  const std::string& event_lines() const { return event_lines_; }
  int64_t clustered_events() const { return clustered_events_; }
  int64_t received_events() const { return static_cast<int64_t>(received_seen_); }
  int64_t owner_events() const { return owner_events_; }
  int64_t owner_hits() const { return owner_hits_; }
  int64_t hit_bits() const { return hit_bits_; }
  int64_t monitor_words() const { return monitor_words_; }
  int host_tags_max() const { return host_tags_max_; }
  int chip_tags_max() const { return chip_tags_max_; }
  double chip_tags_mean() const { return tag_samples_ ? static_cast<double>(chip_tags_sum_) / tag_samples_ : 0.0; }

 private:
  // First window of a frame event, from its BCID and the BC resets the host sent, -1 when none fits. Frame
  // events come in frame order, so each is placed after the one before, however long it waited, and the
  // first after the window given to measure_frames.
  int64_t first_window(int bcid) const {
    int64_t from = last_first_window_ + 1;
    for (int64_t window = from; window < from + harness::kBcidModulo && window <= h_.bc(); window++) {
      if (h_.bcid_of_window(window) == bcid) return window;
    }
    return -1;
  }

  // The checkers still show the BC before, which the model has just run
  void sample_slot_rows() {
    int64_t bc = h_.bc() - 1;
    if (bc < 1 || !slot_error_.empty()) return;
    std::string error;
    const auto& values = slot_signal_->read(error);
    size_t regions = static_cast<size_t>(rates_.regions());
    if (!error.empty() || values.size() != regions) {
      slot_error_ = error.empty() ? std::to_string(values.size()) + " region checkers expose chk_slot_rows_used, the matrix has " +
                                        std::to_string(regions) + " regions"
                                  : error;
      return;
    }
    for (const auto& region : values) {
      int expected = h_.model().slot_rows_used(region.core_col, region.region, bc);
      slots_.add_fill("chip_fill", region.value);
      slot_samples_++;
      slot_rows_sum_ += region.value;
      slot_rows_most_ = std::max(slot_rows_most_, region.value);
      if (expected == region.value) continue;
      slot_mismatches_++;
      if (slot_mismatches_ <= kMismatchesShown) {
        h_.error("slot-row fill of " + region.scope + " at the start of BC " + std::to_string(bc) + " is " +
                 std::to_string(region.value) + ", the model holds " + std::to_string(expected));
      }
    }
  }

  void record_frame(const harness::ReceivedEvent& event) {
    if (!event.stream) {
      other_events_++;
      return;
    }
    int64_t first = first_window(event.bcid);
    if (first >= 0) last_first_window_ = first;
    int length = harness::frame_length(event.frame_code);
    int64_t frame_end_edge = int64_t{harness::kEdgesPerBc} * (first + length);
    bool loaded = first >= 0 && loaded_from_window_ >= 0 && first >= loaded_from_window_ &&
                  first + length - 1 <= loaded_until_window_;
    if (first < 0) unplaced_frames_++;
    if (loaded) frame_latencies_.push_back(event.end_edge - frame_end_edge);
    frame_hits_ += static_cast<int64_t>(event.hits.size());
    char line[200];
    std::snprintf(line, sizeof(line), "%" PRId64 ",%d,%d,%zu,%d,%" PRId64 ",%" PRId64 ",%d\n", frame_events_, event.tag,
                  event.bcid, event.hits.size(), event.data_blocks, frame_end_edge, event.end_edge, loaded ? 1 : 0);
    event_lines_ += line;
    frame_events_++;
  }

  Harness& h_;
  stats::RegionRates rates_;
  stats::SlotData slots_;
  std::unique_ptr<harness::RegionSignal> slot_signal_;
  bool measure_slot_rows_ = false;
  std::string slot_error_;
  int64_t slot_samples_ = 0;
  int64_t slot_mismatches_ = 0;
  int64_t slot_rows_sum_ = 0;
  int slot_rows_most_ = 0;
  std::unique_ptr<harness::ClusterGenerator> clusters_;
  std::vector<harness::Deposit> deposits_;
  std::vector<double> thresholds_;
  std::map<int, uint32_t> bins_;
  int64_t monitor_words_ = 0;
  std::map<int, int64_t> read_sent_edge_;
  std::map<int, bool> read_loaded_;
  int64_t loaded_from_window_ = -1;
  size_t received_seen_ = 0;
  std::vector<int64_t> chip_loaded_latencies_;
  std::string event_lines_;
  int64_t last_read_edge_ = -1;
  int64_t clustered_events_ = 0;
  int64_t owner_events_ = 0;
  int64_t owner_hits_ = 0;
  int64_t hit_bits_ = 0;
  bool measure_tags_ = false;
  bool frames_ = false;
  int64_t loaded_until_window_ = INT64_MAX;
  int64_t last_first_window_ = -1;
  std::map<int, uint32_t> counter_words_;
  std::vector<int64_t> frame_latencies_;
  int64_t frame_events_ = 0;
  int64_t frame_hits_ = 0;
  int64_t other_events_ = 0;
  int64_t unplaced_frames_ = 0;
  int host_tags_max_ = 0;
  int chip_tags_max_ = 0;
  int64_t chip_tags_sum_ = 0;
  int64_t tag_samples_ = 0;
};

void run_traffic(Harness& h, int64_t bcs, const std::string& what) {
  int64_t end = h.bc() + bcs;
  while (h.bc() < end && !h.scoreboard().hung()) {
    h.run_bcs(std::min(kProgressBcs, end - h.bc()));
    char text[200];
    std::snprintf(text, sizeof(text), "%s: %zu triggers, %" PRId64 " events, %d errors", what.c_str(),
                  h.commands().trigger_log().size(), h.scoreboard().events_compared(), h.errors());
    h.progress(text);
  }
}

const char* mode_name(int mode) { return mode == harness::kTotDualSlope ? "dual_slope" : "linear"; }

struct CounterReadback {
  int seen = 0;
  int equal = 0;
  int expected = 0;
};

// Send one full cycle of monitor words once the counters stand still, and compare the last word of every
// column counter with the model's own counter. Each word is also compared with the model by the scoreboard.
CounterReadback read_counters_by_monitor(Harness& h, Observer& observer) {
  observer.clear_counter_words();
  h.write("MON_CTRL", 1);
  h.wait_commands();
  int64_t monitor_cycle = int64_t{h.core_cols()} * harness::kCountersPerColumn + h.num_entries() + 1;
  h.run_bcs(monitor_cycle + kMonitorMarginBcs);
  h.write("MON_CTRL", 0);
  h.wait_commands();
  h.run_until([&h] { return h.scoreboard().settled(h.stream()); }, 4000, "the last monitor words");

  CounterReadback readback;
  readback.expected = h.core_cols() * harness::kCountersPerColumn;
  const std::map<int, uint32_t>& words = observer.counter_words();
  std::vector<uint64_t> chip_totals(harness::kCountersPerColumn, 0);
  for (int counter = 0; counter < harness::kCountersPerColumn; counter++) {
    for (int col = 0; col < h.core_cols(); col++) {
      uint64_t expected = h.model().column_counter(col, counter);
      auto word = words.find(col * 8 + counter);
      if (!h.check(word != words.end(), "no monitor word of column " + std::to_string(col) + " counter " +
                                            std::to_string(counter) + " arrived at the end of the run")) {
        continue;
      }
      readback.seen++;
      chip_totals[static_cast<size_t>(counter)] += word->second;
      if (h.check(word->second == expected, "column " + std::to_string(col) + " counter " + std::to_string(counter) +
                                                 " sent " + std::to_string(word->second) + ", the model holds " +
                                                 std::to_string(expected))) {
        readback.equal++;
      }
    }
  }
  h.progress("column counters of the chip: " + stats::counter_list(chip_totals));
  h.progress("column counters of the model: " + stats::counter_list(stats::column_totals(h.model(), h.core_cols())));
  return readback;
}

// ToT mode, knee and ToA enable, written only when they differ from the reset value
void write_tot_ctrl(Harness& h, const Point& point) {
  if (point.tot_mode == harness::kTotLinear && !point.toa) return;
  const harness::RegisterMap& map = h.registers();
  uint16_t value = static_cast<uint16_t>(map.field("TOT_CTRL", "mode", static_cast<uint16_t>(point.tot_mode)) |
                                         map.field("TOT_CTRL", "knee", kDefaultKnee) |
                                         map.field("TOT_CTRL", "toa", point.toa ? 1 : 0));
  h.write("TOT_CTRL", value);
}

// Cluster compression, written only when on
void write_enc_ctrl(Harness& h, const Point& point) {
  if (point.cluster) h.write("ENC_CTRL", h.registers().field("ENC_CTRL", "cluster", 1));
}

// Clusters at the point's pixel rate, on the chip and in the observer's twin generator
void start_clusters(Harness& h, Observer& observer, const Point& point, uint32_t seed) {
  harness::ClusterConfig clusters;
  clusters.pixel_rate_hz = point.rate_khz * 1e3;
  clusters.threshold_electrons = h.front_end().config().threshold_electrons;
  observer.start_clusters(clusters, seed * 15485863u + 5u);
  observer.set_loaded_from_window(h.bc() + kLoadedAfterBcs);
  h.use_clusters(clusters);
}

// One operating point on a fresh chip; returns its error count
int run_point(const harness::HarnessOptions& options, const Point& point) {
  auto begin = std::chrono::steady_clock::now();
  Harness h(options);
  Observer observer(h, h.pixel_cols(), h.pixel_rows());
  h.set_bc_hook([&observer](int64_t bc) { observer.bc(bc); });
  const std::string& name = options.name;

  // Set up four lanes, the latency, the ToT mode and monitor words
  h.start(kLanesFour);
  h.write("LATENCY", static_cast<uint16_t>(point.latency));
  write_tot_ctrl(h, point);
  write_enc_ctrl(h, point);
  h.write("MON_CTRL", 1);
  h.wait_commands();

  // Clusters at the pixel rate, Poisson triggers at 1 MHz, reads 1 us after each trigger
  start_clusters(h, observer, point, options.seed);
  h.commands().set_trigger_rate(kTriggerMhz / 40.0);
  h.commands().set_read_delay(kReadDelayBcs);
  observer.measure_tags(true);

  // Fill the buffers, then measure the histogram between two snapshots. A snapshot is as old as one cycle
  // of monitor words, one word a BC, so the warm-up is longer by that cycle.
  int64_t monitor_cycle = int64_t{h.core_cols()} * harness::kCountersPerColumn + h.num_entries() + 1;
  int64_t warmup = static_cast<int64_t>(hold_bcs(point.latency)) + kWarmupMarginBcs + monitor_cycle;
  run_traffic(h, warmup, "warm-up");
  std::vector<uint64_t> first = observer.bins(h.num_entries());
  bool first_complete = observer.bins_seen() == static_cast<size_t>(h.num_entries()) + 1;
  bool slot_rows = !point.slots_file.empty();
  observer.measure_slot_rows(slot_rows);
  Observer::LaneCount lanes_before = observer.lane_count();
  run_traffic(h, point.bcs, "traffic");
  Observer::LaneCount lanes_after = observer.lane_count();
  observer.measure_slot_rows(false);
  std::vector<uint64_t> last = observer.bins(h.num_entries());
  observer.stop_clusters();
  observer.measure_tags(false);

  // Drain, then compare every counter with the model
  h.write("MON_CTRL", 0);
  CounterReadback readback;
  if (point.counters) {
    h.drain(int64_t{20} * point.latency + 20000);
    h.check_counters();
  } else {
    // On a large matrix the counters come back as one cycle of monitor words, as register reads of every
    // column's counters take thousands of BCs
    h.drain(int64_t{20} * point.latency + 20000);
    readback = read_counters_by_monitor(h, observer);
  }
  int64_t refused = h.read("TRIG_REFUSED");
  h.check(refused == 0, "TRIG_REFUSED reads " + std::to_string(refused) + " at the end of the run");

  // Efficiency, latency and losses
  harness::Metrics metrics = h.metrics();
  h.print_metrics(metrics);
  std::string losses = stats::counter_list(stats::column_totals(h.model(), h.core_cols()));
  h.progress("column counters (model, equal to the chip when no error is reported): " + losses);

  // Read to last block over the events with clusters
  const std::vector<int64_t>& chip_latencies = observer.chip_loaded_latencies();
  std::printf("[%s] metrics: events with clusters, chip read to last block %s (%zu events)\n", name.c_str(),
              stats::percentiles_ns(chip_latencies).c_str(), chip_latencies.size());
  std::printf("[%s] metrics: tags in use by the host max %d, pending in the model max %d, mean %.1f, of %d\n", name.c_str(),
              observer.host_tags_max(), observer.chip_tags_max(), observer.chip_tags_mean(), kTagTableSize);
  h.check(metrics.host_tag_overflows == 0, "the host ran out of free tags");

  // Hit data per hit over every owner event, and event blocks over the lane slots of the traffic
  double bits_per_hit = stats::ratio(observer.hit_bits(), observer.owner_hits());
  int64_t lane_blocks = lanes_after.event_blocks - lanes_before.event_blocks;
  int64_t lane_slots = lanes_after.slots - lanes_before.slots;
  double lane_load = stats::ratio(lane_blocks, lane_slots);
  std::printf("[%s] metrics: hit data %.3f bits per hit (%" PRId64 " bits, %" PRId64 " hits, %" PRId64 " owner events), "
              "%" PRId64 " of %" PRId64 " events CLUSTERED; lane load %.4f (%" PRId64 " event blocks in %" PRId64
              " slots of the traffic)\n",
              name.c_str(), bits_per_hit, observer.hit_bits(), observer.owner_hits(), observer.owner_events(),
              observer.clustered_events(), observer.received_events(), lane_load, lane_blocks, lane_slots);
  h.check(observer.clustered_events() == (point.cluster ? observer.received_events() : 0),
          std::to_string(observer.clustered_events()) + " of " + std::to_string(observer.received_events()) +
              " events carry CLUSTERED with ENC_CTRL.cluster " + (point.cluster ? "set" : "clear"));

  // Fill histogram of the chip against the Poisson prediction
  const stats::RegionRates& rates = observer.rates();
  std::vector<uint64_t> counts(last.size());
  for (size_t n = 0; n < last.size(); n++) counts[n] = static_cast<uint64_t>(static_cast<uint32_t>(last[n] - first[n]));
  std::vector<double> predicted = stats::predicted_fill(rates, hold_bcs(point.latency), h.num_entries());
  stats::HistogramTolerance tolerance;
  stats::HistogramComparison fill = stats::compare_fill(counts, predicted, tolerance);
  stats::print_offered_load(name, rates, hold_bcs(point.latency), h.num_entries());
  stats::print_fill(name, counts, predicted);
  std::printf("[%s] fill histogram: %" PRId64 " samples from %" PRId64 " monitor words, mean %.3f measured, %.3f predicted, "
              "total variation %.4f (limits %.0f%% and %.2f)\n",
              name.c_str(), fill.samples, observer.monitor_words(), fill.measured_mean, fill.predicted_mean,
              fill.total_variation, 100.0 * tolerance.mean_relative, tolerance.total_variation);
  if (point.histogram_check) {
    h.check(first_complete, "no complete fill histogram arrived before the measurement started");
    h.check(fill.samples > 0, "the fill histogram counted no samples");
    h.check(fill.passed, "the fill histogram departs from the Poisson prediction beyond its limits");
  }
  if (!point.events_file.empty() &&
      h.check(stats::write_events(point.events_file, "index,tag,hits,data_blocks,read_sent_edge,end_edge,loaded",
                                  observer.event_lines()),
              "cannot write " + point.events_file)) {
    h.progress("events written to " + point.events_file);
  }

  // Slot rows in use against the model, and the data of the slot pool computation
  if (slot_rows) {
    std::printf("[%s] slot-row fill: %" PRId64 " samples, mean %.3f, most %d of %d rows, %" PRId64
                " differ from the model; %" PRId64 " triggered entries counted\n",
                name.c_str(), observer.slot_samples(), observer.slot_rows_mean(), observer.slot_rows_most(), h.num_slot_rows(),
                observer.slot_mismatches(), observer.slots().entries());
    h.check(observer.slot_error().empty(), "slot-row fill: " + observer.slot_error());
    h.check(observer.slot_samples() > 0, "slot-row fill: no sample was read");
    h.check(observer.slot_mismatches() == 0,
            "slot-row fill differs from the model in " + std::to_string(observer.slot_mismatches()) + " samples");
    if (h.check(observer.slots().write(point.slots_file, rates, point.latency, hold_bcs(point.latency), h.num_entries(),
                                       point.toa, mode_name(point.tot_mode), stats::column_totals(h.model(), h.core_cols())),
                "cannot write " + point.slots_file)) {
      h.progress("hits per entry and slot-row fill written to " + point.slots_file);
    }
  }
  h.check(!chip_latencies.empty(), "no event with clusters arrived");
  h.check(stats::percentile(chip_latencies, 0.99) * kNsPerEdge < 10000.0, "read to last block is 10 us or more at p99");
  if (point.latency * point.rate_khz <= kDesignLatency * kDesignRateKhz) {
    h.check(metrics.efficiency >= 0.99, "hit efficiency below 99%");
  }

  // One line for the table
  std::printf("RESULT latency=%d rate_khz=%.0f tot=%s toa=%d cluster=%d efficiency=%.5f delivered=%" PRId64 " triggered=%" PRId64
              " events=%" PRId64 " p50_ns=%.0f p99_ns=%.0f loaded_p99_ns=%.0f pending_tags_max=%d fill_mean=%.3f"
              " fill_predicted=%.3f fill_tv=%.4f slot_rows_mean=%.3f slot_rows_most=%d hit_bits=%" PRId64 " hits=%" PRId64
              " bits_per_hit=%.3f event_blocks=%" PRId64 " slots=%" PRId64 " lane_load=%.4f counters=%s counters_seen=%d"
              " counters_equal=%d counters_expected=%d bcs=%" PRId64 " errors=%d\n",
              point.latency, point.rate_khz, mode_name(point.tot_mode), point.toa ? 1 : 0, point.cluster ? 1 : 0,
              metrics.efficiency,
              metrics.delivered_hits, metrics.triggered_edges, metrics.events, metrics.latency_p50_ns, metrics.latency_p99_ns,
              stats::percentile(chip_latencies, 0.99) * kNsPerEdge, observer.chip_tags_max(), fill.measured_mean,
              fill.predicted_mean, fill.total_variation, observer.slot_rows_mean(), observer.slot_rows_most(),
              observer.hit_bits(), observer.owner_hits(), bits_per_hit, lane_blocks, lane_slots, lane_load,
              point.counters ? "registers" : "monitor", readback.seen, readback.equal, readback.expected, h.bc(),
              h.errors());
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  stats::print_speed(name, h.bc(), seconds);
  return h.finish();
}

// Streaming mode on a fresh chip: frames of every window, one event each, without trigger commands
int run_stream_point(const harness::HarnessOptions& options, const Point& point) {
  auto begin = std::chrono::steady_clock::now();
  Harness h(options);
  Observer observer(h, h.pixel_cols(), h.pixel_rows());
  h.set_bc_hook([&observer](int64_t bc) { observer.bc(bc); });
  const std::string& name = options.name;
  int frame_code = 0;
  while (harness::frame_length(frame_code) < point.frame_bcs) frame_code++;

  // Set up four lanes, the latency and the frame length
  h.start(kLanesFour);
  h.write("LATENCY", static_cast<uint16_t>(point.latency));
  h.write("FRAME_LENGTH", static_cast<uint16_t>(frame_code));
  write_tot_ctrl(h, point);
  write_enc_ctrl(h, point);
  h.wait_commands();

  // Zero the BCID at least L + 4 BCs before the entry, so that every frame starts on a known BCID
  h.commands().queue({{harness::kFrameBcr}, "bcr"});
  h.wait_commands();
  h.run_bcs(point.latency + 2 * harness::kBcsPerFrame);

  // Enter the stream and wait until its first frame has started
  observer.measure_frames(h.bc() - point.latency);
  h.write("STREAM_CTRL", 1);
  h.wait_commands();
  h.run_bcs(point.frame_bcs + point.latency);
  h.progress("streaming mode entered");

  // Clusters at the pixel rate
  start_clusters(h, observer, point, options.seed);
  observer.measure_tags(true);
  run_traffic(h, point.bcs, "traffic");

  // Stop the clusters, let their last hits be named, then leave the stream at the next frame boundary
  observer.set_loaded_until_window(h.bc() - 1);
  observer.stop_clusters();
  observer.measure_tags(false);
  h.stop_clusters();
  h.run_bcs(kStreamTailBcs + point.latency);
  h.write("STREAM_CTRL", 0);
  h.wait_commands();
  h.run_bcs(point.frame_bcs + 4);
  h.progress("streaming mode left");

  // Wait for every frame event, then let the counters settle
  h.run_until([&h] { return h.commands().idle() && h.scoreboard().settled(h.stream()); },
              int64_t{20} * point.latency + 20000, "every frame event");
  h.run_bcs(point.latency + harness::kTriggerDelayK + 32);

  // Send one full cycle of monitor words and compare every column counter with the model
  CounterReadback readback = read_counters_by_monitor(h, observer);
  int64_t refused = h.read("TRIG_REFUSED");
  int64_t ignored = h.read("TRIG_IGNORED");

  // Efficiency over every leading edge of the run, all of which lie in windows of the stream
  int64_t generated = h.model().leading_edges();
  int64_t triggered = h.model().triggered_leading_edges();
  int64_t delivered = observer.frame_hits();
  double efficiency = generated > 0 ? static_cast<double>(delivered) / static_cast<double>(generated) : 0.0;
  std::printf("[%s] metrics: efficiency %.5f (%" PRId64 " of %" PRId64 " leading edges delivered in %" PRId64
              " frame events; %" PRId64 " on windows of accepted frames), TRIG_REFUSED %" PRId64 ", TRIG_IGNORED %" PRId64
              "\n", name.c_str(), efficiency, delivered, generated, observer.frame_events(), triggered, refused, ignored);
  h.check(generated > 0, "no leading edge was generated");
  h.check(observer.other_events() == 0, std::to_string(observer.other_events()) + " events without the STREAM flag");
  h.check(observer.unplaced_frames() == 0,
          std::to_string(observer.unplaced_frames()) + " frame events whose BCID names no recent window");

  // End of frame to last block over the frames with clusters
  const std::vector<int64_t>& latencies = observer.frame_latencies();
  double p99_ns = stats::percentile(latencies, 0.99) * kNsPerEdge;
  std::printf("[%s] metrics: frames with clusters, end of frame to last block %s (%zu events)\n", name.c_str(),
              stats::percentiles_ns(latencies).c_str(), latencies.size());
  std::printf("[%s] metrics: tags pending in the model max %d, mean %.1f, of %d\n", name.c_str(), observer.chip_tags_max(),
              observer.chip_tags_mean(), kTagTableSize);
  h.check(!latencies.empty(), "no frame event with clusters arrived");

  if (!point.events_file.empty() &&
      h.check(stats::write_events(point.events_file, "index,tag,bcid,hits,data_blocks,frame_end_edge,end_edge,loaded",
                                  observer.event_lines()),
              "cannot write " + point.events_file)) {
    h.progress("events written to " + point.events_file);
  }

  // One line for the report
  int errors = h.finish();
  std::printf("RESULT stream=1 frame=%d latency=%d rate_khz=%g delivered=%" PRId64 " generated=%" PRId64
              " efficiency=%.5f frames=%" PRId64 " loaded_frames=%zu p99_ns=%.0f counters_seen=%d counters_equal=%d"
              " counters_expected=%d trig_refused=%" PRId64 " pending_tags_max=%d traffic_bcs=%" PRId64 " bcs=%" PRId64
              " errors=%d\n",
              point.frame_bcs, point.latency, point.rate_khz, delivered, generated, efficiency, observer.frame_events(),
              latencies.size(), p99_ns, readback.seen, readback.equal, readback.expected,
              refused, observer.chip_tags_max(), point.bcs, h.bc(), errors);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  stats::print_speed(name, h.bc(), seconds);
  return errors;
}

}  // namespace

int main(int argc, char** argv) {
  harness::save_command_line(argc, argv);
  uint32_t seed = static_cast<uint32_t>(std::stoul(plusarg(argc, argv, "seed", "1")));
  std::string points_file = plusarg(argc, argv, "points", "");
  std::printf("jr_top %dx%d statistics, seed %u\n", JR_CORE_COLS, JR_REGION_ROWS, seed);

  // Check the harness's own symbol table and lane receiver first
  if (!harness::symbol_table_matches_specification() || harness::receiver_selftest() != 0) {
    std::printf("FAIL: the harness does not pass its own self-checks\n");
    return 1;
  }

  // The design point, or rows of a points file
  std::vector<Point> points;
  std::vector<int> numbers;
  if (points_file.empty()) {
    Point point;
    point.stream = plusarg(argc, argv, "stream", "0") != "0";
    point.frame_bcs = std::stoi(plusarg(argc, argv, "frame", std::to_string(kStreamFrameBcs)));
    int latency = point.stream ? kStreamLatency : kDesignLatency;
    point.latency = std::stoi(plusarg(argc, argv, "latency", std::to_string(latency)));
    point.rate_khz = std::stod(plusarg(argc, argv, "rate_khz", point.stream ? std::to_string(kStreamRateKhz) : "95"));
    point.tot_mode = plusarg(argc, argv, "tot", "linear") == "dual_slope" ? harness::kTotDualSlope : harness::kTotLinear;
    point.bcs = std::stoll(plusarg(argc, argv, "bcs", "20000"));
    point.counters = plusarg(argc, argv, "counters", "1") != "0";
    point.events_file = plusarg(argc, argv, "events", "");
    point.toa = plusarg(argc, argv, "toa", "0") != "0";
    point.cluster = plusarg(argc, argv, "cluster", "0") != "0";
    point.slots_file = plusarg(argc, argv, "slots", "");
    points.push_back(point);
    numbers.push_back(0);
  } else {
    std::vector<Point> all = read_points(repository_path(points_file));
    std::string only = plusarg(argc, argv, "point", "");
    for (size_t i = 0; i < all.size(); i++) {
      if (!only.empty() && std::stoul(only) != i) continue;
      points.push_back(all[i]);
      numbers.push_back(static_cast<int>(i));
    }
  }
  if (points.empty()) {
    std::printf("FAIL: no point to run\n");
    return 1;
  }
  if (points[0].stream && (points[0].frame_bcs < 8 || points[0].frame_bcs > 64 ||
                           (points[0].frame_bcs & (points[0].frame_bcs - 1)) != 0)) {
    std::printf("FAIL: +frame=%d is no frame length of the chip (8, 16, 32 or 64)\n", points[0].frame_bcs);
    return 1;
  }

  int passed = 0;
  int failed = 0;
  for (size_t i = 0; i < points.size(); i++) {
    const Point& point = points[i];
    char name[96];
    if (point.stream) {
      std::snprintf(name, sizeof(name), "stream F%d L%d %gkHz", point.frame_bcs, point.latency, point.rate_khz);
    } else {
      std::snprintf(name, sizeof(name), "L%d %.0fkHz %s%s%s", point.latency, point.rate_khz, mode_name(point.tot_mode),
                    point.toa ? " toa" : "", point.cluster ? " cluster" : "");
    }
    harness::HarnessOptions options = harness::build_options(name, seed * 1000u + static_cast<uint32_t>(numbers[i]));
    options.watchdog_edges = 200000;

    std::printf("=== %s (seed %u)\n", name, options.seed);
    std::fflush(stdout);
    auto begin = std::chrono::steady_clock::now();
    int errors = point.stream ? run_stream_point(options, point) : run_point(options, point);
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    std::printf("=== %s: %s in %.1f s\n", name, errors == 0 ? "PASS" : "FAIL", seconds);
    std::fflush(stdout);
    if (errors == 0) passed++;
    else failed++;
  }
  std::printf("statistics: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
