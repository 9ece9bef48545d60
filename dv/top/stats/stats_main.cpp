// Statistical runs of jr_top

#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "../../model/jr_model.h"
#include "../harness.h"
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

namespace {

using harness::Harness;

constexpr int kLanesFour = 2;
constexpr double kTriggerMhz = 1.0;
constexpr int kReadDelayBcs = 40;
constexpr int kDesignLatency = 500;
constexpr double kDesignRateKhz = 95.0;
constexpr int64_t kProgressBcs = 1000;
constexpr int kTagTableSize = 64;
constexpr int kDefaultKnee = 8;
constexpr double kNsPerEdge = 1000.0 / 480.0;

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
  std::string events_file;
};

std::string plusarg(int argc, char** argv, const char* name, const std::string& fallback) {
  std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  }
  return fallback;
}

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
  Observer(Harness& h, int pixel_cols, int pixel_rows) : h_(h), rates_(pixel_cols, pixel_rows) {}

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
  void set_loaded_from_window(int64_t window) { loaded_from_window_ = window; }
  void measure_tags(bool on) { measure_tags_ = on; }

  void bc(int64_t) {
    // Count region hit BCs of this crossing
    if (clusters_) {
      deposits_.clear();
      clusters_->crossing(deposits_);
      rates_.crossing(deposits_, thresholds_);
    }

    // Keep the latest value of every fill-histogram bin
    for (const auto& word : h_.stream().service_words()) {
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
      auto sent = read_sent_edge_.find(event.tag);
      if (sent == read_sent_edge_.end()) continue;
      bool loaded = read_loaded_[event.tag];
      if (loaded) chip_loaded_latencies_.push_back(event.end_edge - sent->second);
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
  const std::vector<int64_t>& chip_loaded_latencies() const { return chip_loaded_latencies_; }
  const std::string& event_lines() const { return event_lines_; }
  int64_t monitor_words() const { return monitor_words_; }
  int host_tags_max() const { return host_tags_max_; }
  int chip_tags_max() const { return chip_tags_max_; }
  double chip_tags_mean() const { return tag_samples_ ? static_cast<double>(chip_tags_sum_) / tag_samples_ : 0.0; }

 private:
  Harness& h_;
  stats::RegionRates rates_;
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
  bool measure_tags_ = false;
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
  if (point.tot_mode != harness::kTotLinear) {
    h.write("TOT_CTRL", static_cast<uint16_t>(point.tot_mode | (kDefaultKnee << 4)));
  }
  h.write("MON_CTRL", 1);
  h.wait_commands();

  // Clusters at the pixel rate, Poisson triggers at 1 MHz, reads 1 us after each trigger
  harness::ClusterConfig clusters;
  clusters.pixel_rate_hz = point.rate_khz * 1e3;
  clusters.threshold_electrons = h.front_end().config().threshold_electrons;
  observer.start_clusters(clusters, options.seed * 15485863u + 5u);
  observer.set_loaded_from_window(h.bc() + kLoadedAfterBcs);
  h.use_clusters(clusters);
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
  run_traffic(h, point.bcs, "traffic");
  std::vector<uint64_t> last = observer.bins(h.num_entries());
  observer.stop_clusters();
  observer.measure_tags(false);

  // Drain, then compare every counter with the model
  h.write("MON_CTRL", 0);
  if (point.counters) {
    h.drain(int64_t{20} * point.latency + 20000);
    h.check_counters();
  } else {
    // On a large matrix only wait for the reads, as reading every column's counters takes thousands of BCs
    h.commands().set_trigger_rate(0.0);
    h.stop_clusters();
    h.run_until([&h] { return h.commands().idle() && h.commands().reads().empty() && h.scoreboard().settled(h.stream()); },
                int64_t{20} * point.latency + 20000, "every host read to be answered");
    h.progress("column counters not read back on this size");
  }
  int64_t refused = h.read("TRIG_REFUSED");
  h.check(refused == 0, "TRIG_REFUSED reads " + std::to_string(refused) + " at the end of the run");

  // Efficiency, latency and losses
  harness::Metrics metrics = h.metrics();
  h.print_metrics(metrics);
  const char* counter_names[] = {"hits", "STAGING_FULL", "BUFFER_FULL", "TAG_REFUSED", "TAG_TIMEOUT", "TRUNCATED"};
  std::string losses;
  for (int counter = 0; counter < harness::kCountersPerColumn; counter++) {
    uint64_t total = 0;
    for (int col = 0; col < h.core_cols(); col++) total += h.model().column_counter(col, counter);
    losses += std::string(counter ? ", " : "") + counter_names[counter] + " " + std::to_string(total);
  }
  h.progress("column counters (model, equal to the chip when no error is reported): " + losses);

  // Read to last block over the events with clusters
  const std::vector<int64_t>& chip_latencies = observer.chip_loaded_latencies();
  std::printf("[%s] metrics: events with clusters, chip read to last block p50 %.0f ns, p90 %.0f ns, p99 %.0f ns, "
              "max %.0f ns (%zu events)\n",
              name.c_str(), stats::percentile(chip_latencies, 0.50) * kNsPerEdge,
              stats::percentile(chip_latencies, 0.90) * kNsPerEdge, stats::percentile(chip_latencies, 0.99) * kNsPerEdge,
              stats::percentile(chip_latencies, 1.0) * kNsPerEdge, chip_latencies.size());
  std::printf("[%s] metrics: tags in use by the host max %d, pending in the model max %d, mean %.1f, of %d\n", name.c_str(),
              observer.host_tags_max(), observer.chip_tags_max(), observer.chip_tags_mean(), kTagTableSize);
  h.check(metrics.host_tag_overflows == 0, "the host ran out of free tags");

  // Fill histogram of the chip against the Poisson prediction
  const stats::RegionRates& rates = observer.rates();
  std::vector<uint64_t> counts(last.size());
  for (size_t n = 0; n < last.size(); n++) counts[n] = static_cast<uint64_t>(static_cast<uint32_t>(last[n] - first[n]));
  std::vector<double> predicted = stats::predicted_fill(rates, hold_bcs(point.latency), h.num_entries());
  stats::HistogramTolerance tolerance;
  stats::HistogramComparison fill = stats::compare_fill(counts, predicted, tolerance);
  double offered = rates.mean_hit_bcs_per_bc() * hold_bcs(point.latency);
  std::printf("[%s] regions see %.4f hit BCs per BC (%.2f million per second), A = %.2f entries, B(%d, A) = %.2e\n",
              name.c_str(), rates.mean_hit_bcs_per_bc(), rates.mean_hit_bcs_per_bc() * 40.0, offered, h.num_entries(),
              stats::erlang_loss(offered, h.num_entries()));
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
  if (!point.events_file.empty()) {
    std::FILE* file = std::fopen(point.events_file.c_str(), "w");
    if (h.check(file != nullptr, "cannot write " + point.events_file)) {
      std::fprintf(file, "index,tag,hits,data_blocks,read_sent_edge,end_edge,loaded\n%s", observer.event_lines().c_str());
      std::fclose(file);
      h.progress("events written to " + point.events_file);
    }
  }
  h.check(!chip_latencies.empty(), "no event with clusters arrived");
  h.check(stats::percentile(chip_latencies, 0.99) * kNsPerEdge < 10000.0, "read to last block is 10 us or more at p99");
  if (point.latency * point.rate_khz <= kDesignLatency * kDesignRateKhz) {
    h.check(metrics.efficiency >= 0.99, "hit efficiency below 99%");
  }

  // One line for the table
  std::printf("RESULT latency=%d rate_khz=%.0f tot=%s efficiency=%.5f delivered=%" PRId64 " triggered=%" PRId64
              " events=%" PRId64 " p50_ns=%.0f p99_ns=%.0f loaded_p99_ns=%.0f pending_tags_max=%d fill_mean=%.3f"
              " fill_predicted=%.3f fill_tv=%.4f bcs=%" PRId64 " errors=%d\n",
              point.latency, point.rate_khz, mode_name(point.tot_mode), metrics.efficiency, metrics.delivered_hits,
              metrics.triggered_edges, metrics.events, metrics.latency_p50_ns, metrics.latency_p99_ns,
              stats::percentile(chip_latencies, 0.99) * kNsPerEdge, observer.chip_tags_max(), fill.measured_mean,
              fill.predicted_mean, fill.total_variation, h.bc(), h.errors());
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("[%s] %" PRId64 " BCs in %.1f s (%.1f BCs per second)\n", name.c_str(), h.bc(), seconds,
              seconds > 0 ? static_cast<double>(h.bc()) / seconds : 0.0);
  return h.finish();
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
    point.latency = std::stoi(plusarg(argc, argv, "latency", std::to_string(kDesignLatency)));
    point.rate_khz = std::stod(plusarg(argc, argv, "rate_khz", "95"));
    point.tot_mode = plusarg(argc, argv, "tot", "linear") == "dual_slope" ? harness::kTotDualSlope : harness::kTotLinear;
    point.bcs = std::stoll(plusarg(argc, argv, "bcs", "20000"));
    point.counters = plusarg(argc, argv, "counters", "1") != "0";
    point.events_file = plusarg(argc, argv, "events", "");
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

  int passed = 0;
  int failed = 0;
  for (size_t i = 0; i < points.size(); i++) {
    const Point& point = points[i];
    harness::HarnessOptions options;
    char name[96];
    std::snprintf(name, sizeof(name), "L%d %.0fkHz %s", point.latency, point.rate_khz, mode_name(point.tot_mode));
    options.name = name;
    options.seed = seed * 1000u + static_cast<uint32_t>(numbers[i]);
    options.core_cols = JR_CORE_COLS;
    options.region_rows = JR_REGION_ROWS;
    options.num_entries = JR_NUM_ENTRIES;
    options.num_slot_rows = JR_NUM_SLOT_ROWS;
    options.watchdog_edges = 200000;

    std::printf("=== %s (seed %u)\n", name, options.seed);
    std::fflush(stdout);
    auto begin = std::chrono::steady_clock::now();
    int errors = run_point(options, point);
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    std::printf("=== %s: %s in %.1f s\n", name, errors == 0 ? "PASS" : "FAIL", seconds);
    std::fflush(stdout);
    if (errors == 0) passed++;
    else failed++;
  }
  std::printf("statistics: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
