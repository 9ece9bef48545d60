// Reference model alone at an operating point

#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "../../top/build_options.h"
#include "../../top/cluster_generator.h"
#include "../../top/command_source.h"
#include "../../top/front_end.h"
#include "../../top/register_map.h"
#include "../../top/spec_constants.h"
#include "../../top/stats/statistics.h"
#include "../jr_model.h"

namespace {

using harness::kEdgesPerBc;
using harness::plusarg;
using stats::kNsPerEdge;

constexpr int kLanesFour = 2;
constexpr int kActiveLanes = 4;
constexpr int kResetBcs = 24;
constexpr int kResetReleasePhase = 5;
constexpr int64_t kReleaseLead = 36;
constexpr int64_t kCommandLead = 4 * kReleaseLead;
constexpr int kGenerationLeadBcs = 6;
constexpr int kBeamArrivalEdge = 1;
constexpr int kReadDelayBcs = 40;
constexpr double kTriggerMhz = 1.0;
constexpr int64_t kProgressBcs = 1000;
constexpr int64_t kWarmupMarginBcs = 64;
constexpr int kDefaultKnee = 8;

// Latencies are taken over events whose window is this many BCs after the clusters start
constexpr int64_t kLoadedAfterBcs = 10;

// Streaming mode, in the order of the chip's streaming runs
constexpr int kStreamFrameBcs = 16;
constexpr int kStreamLatency = 16;
constexpr int64_t kStreamTailBcs = 64;

// Output estimate: blocks of an event enter the block queue evenly from the start block (read taken + 8) to
// the end block (event end + 8), and each lane sends one block per 66 bits, 8.25 cycles
constexpr int64_t kStartBlockEdges = 8;
constexpr int64_t kEncoderEdges = 8;
constexpr double kEdgesPerBlock = 66.0 / 8.0;
constexpr int kAlignPeriodStripes = 64;
constexpr int64_t kSlotToLaneEdges = 4;

// Command line items, handed to the model in time order with the pixel pulses
class Line : public harness::CommandSink {
 public:
  struct Item {
    bool frame = false;
    uint16_t value = 0;
    int length = 0;
  };
  void command_frame(int64_t first_bit_edge, uint16_t frame) override { items.emplace(first_bit_edge, Item{true, frame, 0}); }
  void command_bit(int64_t start_edge, int bit, int length_edges) override {
    items.emplace(start_edge, Item{false, static_cast<uint16_t>(bit), length_edges});
  }
  std::multimap<int64_t, Item> items;
};

// Lanes draining a block queue, one stripe of four slots at a time
class OutputEstimate {
 public:
  // Last-block cycle of an event whose blocks arrive evenly over [first, last]
  int64_t send(int64_t first, int64_t last, int blocks) {
    for (int i = 0; i < blocks; i++) {
      double arrival = blocks > 1 ? first + static_cast<double>(last - first) * i / (blocks - 1) : last;
      if (stripe_time() < arrival) {
        stripe_ = static_cast<int64_t>(std::ceil(arrival / kEdgesPerBlock));
        used_ = 0;
      }
      if (stripe_ % kAlignPeriodStripes == 0 || used_ == kActiveLanes) {
        stripe_++;
        used_ = 0;
        if (stripe_ % kAlignPeriodStripes == 0) stripe_++;
      }
      used_++;
    }
    return static_cast<int64_t>(std::ceil(stripe_time() + kSlotToLaneEdges + kEdgesPerBlock));
  }

 private:
  double stripe_time() const { return kEdgesPerBlock * static_cast<double>(stripe_); }
  int64_t stripe_ = 1;
  int used_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  std::string size = plusarg(argc, argv, "size", "50x96");
  int core_cols = std::stoi(size.substr(0, size.find('x')));
  int region_rows = std::stoi(size.substr(size.find('x') + 1));
  bool stream = plusarg(argc, argv, "stream", "0") != "0";
  int frame_bcs = std::stoi(plusarg(argc, argv, "frame", std::to_string(kStreamFrameBcs)));
  int latency = std::stoi(plusarg(argc, argv, "latency", stream ? std::to_string(kStreamLatency) : "500"));
  double rate_khz = std::stod(plusarg(argc, argv, "rate_khz", stream ? "4" : "95"));
  int64_t bcs = std::stoll(plusarg(argc, argv, "bcs", "20000"));
  uint32_t seed = static_cast<uint32_t>(std::stoul(plusarg(argc, argv, "seed", "1")));
  std::string events_file = plusarg(argc, argv, "events", "");
  bool toa = plusarg(argc, argv, "toa", "0") != "0";
  bool cluster = plusarg(argc, argv, "cluster", "0") != "0";
  std::string slots_file = plusarg(argc, argv, "slots", "");
  std::string name = "model " + size;
  int frame_code = 0;
  while ((8 << frame_code) < frame_bcs && frame_code < 3) frame_code++;
  if (stream && (8 << frame_code) != frame_bcs) {
    std::printf("FAIL: +frame=%d is no frame length of the chip (8, 16, 32 or 64)\n", frame_bcs);
    return 1;
  }
  if (stream) {
    std::printf("[%s] reference model alone: streaming, %d-BC frames, L = %d, %g kHz per pixel, four lanes, %" PRId64
                " BCs, seed %u\n", name.c_str(), frame_bcs, latency, rate_khz, bcs, seed);
  } else {
    std::printf("[%s] reference model alone: L = %d, %.0f kHz per pixel, 1 MHz triggers, four lanes, %" PRId64
                " BCs, seed %u\n", name.c_str(), latency, rate_khz, bcs, seed);
  }
  if (toa) std::printf("[%s] ToA on (TOT_CTRL.toa written with the latency)\n", name.c_str());
  if (cluster) std::printf("[%s] cluster compression on (ENC_CTRL.cluster written with the latency)\n", name.c_str());
  auto begin = std::chrono::steady_clock::now();

  // Model, registers, command source, front ends and clusters
  jr::ModelConfig config{core_cols, region_rows, 24, 24};
  jr::Model model(config);
  harness::RegisterMap registers(harness::default_register_table());
  Line line;
  harness::CommandSource commands(line, seed * 7919u + 1u);
  int pixel_cols = core_cols * harness::kPixelColsPerCoreCol;
  int pixel_rows = region_rows * harness::kPixelRowsPerRegion;
  harness::FrontEnd front_end(pixel_cols, pixel_rows, harness::FrontEndConfig(), seed * 104729u + 3u);
  front_end.set_trim_source([&model](int col, int row) { return model.pixel_config(col, row) >> 3; });
  std::unique_ptr<harness::ClusterGenerator> clusters;
  stats::RegionRates rates(pixel_cols, pixel_rows);
  stats::SlotData slots(region_rows, config.num_slot_rows);
  bool measure_slot_rows = false;
  std::vector<double> thresholds;
  std::vector<harness::Deposit> deposits;
  std::vector<harness::Pulse> pulses;
  OutputEstimate output;

  // Results
  std::vector<int64_t> event_end_latencies;
  std::vector<int64_t> last_block_latencies;
  int64_t delivered = 0;
  int64_t events = 0;
  int64_t unknown = 0;
  int64_t hit_bits = 0;
  int64_t clustered_events = 0;
  int64_t emitted_events = 0;
  bool measure_tags = false;
  int host_tags_max = 0;
  int chip_tags_max = 0;
  int64_t chip_tags_sum = 0;
  int64_t tag_samples = 0;
  std::vector<uint64_t> slot_row_fill(25, 0);
  int64_t edge = 0;
  int64_t loaded_from_window = -1;
  std::string event_lines;

  // Frame events, timed from the end of their frame's last BC as in the chip's streaming runs
  int64_t loaded_until_window = INT64_MAX;
  std::vector<int64_t> bcr_bcs;
  std::vector<int64_t> frame_end_latencies;
  std::vector<int64_t> frame_block_latencies;
  int64_t frame_events = 0;
  int64_t frame_hits = 0;
  int64_t unplaced_frames = 0;
  int64_t last_first_window = -1;
  auto bcid_of_window = [&bcr_bcs](int64_t window) {
    for (auto it = bcr_bcs.rbegin(); it != bcr_bcs.rend(); ++it) {
      int64_t zero = *it + harness::kBcsPerFrame;
      if (zero <= window) return static_cast<int>((window - zero) % harness::kBcidModulo);
    }
    return -1;
  };
  auto record_frame = [&](const jr::Event& event, int64_t last_block) {
    int64_t now = edge / kEdgesPerBc;
    int64_t first = -1;
    int64_t from = last_first_window + 1;
    for (int64_t window = from; window < from + harness::kBcidModulo && window <= now && first < 0; window++) {
      if (bcid_of_window(window) == event.bcid) first = window;
    }
    if (first >= 0) last_first_window = first;
    int length = 8 << event.frame_code;
    int64_t frame_end_edge = int64_t{kEdgesPerBc} * (first + length);
    bool loaded = first >= 0 && loaded_from_window >= 0 && first >= loaded_from_window &&
                  first + length - 1 <= loaded_until_window;
    if (first < 0) unplaced_frames++;
    if (loaded) {
      frame_end_latencies.push_back(event.end_edge - frame_end_edge);
      frame_block_latencies.push_back(last_block - frame_end_edge);
    }
    char text[200];
    std::snprintf(text, sizeof(text), "%" PRId64 ",%d,%d,%zu,%d,%" PRId64 ",%" PRId64 ",%" PRId64 ",%d\n", frame_events,
                  event.tag, event.bcid, event.hits.size(), event.data_blocks, frame_end_edge, event.end_edge, last_block,
                  loaded ? 1 : 0);
    event_lines += text;
    frame_events++;
    frame_hits += static_cast<int64_t>(event.hits.size());
  };

  // Work at the start of every BC, in the harness's order: commands, clusters, release, model, host
  auto bc_start = [&](bool advance) {
    int64_t bc = edge / kEdgesPerBc;
    commands.fill_until(edge + kCommandLead);
    if (clusters) {
      deposits.clear();
      clusters->crossing(deposits);
      rates.crossing(deposits, thresholds);
      int64_t arrival = kEdgesPerBc * (bc + kGenerationLeadBcs) + kBeamArrivalEdge;
      for (const auto& deposit : deposits) front_end.charge(deposit.col, deposit.row, deposit.electrons, arrival);
    }

    // Pulses and line items up to the release horizon, in time order
    int64_t horizon = edge + kReleaseLead;
    pulses.clear();
    front_end.release_until(horizon, pulses);
    size_t next = 0;
    while (true) {
      bool have_item = !line.items.empty() && line.items.begin()->first <= horizon;
      bool have_pulse = next < pulses.size();
      if (!have_item && !have_pulse) break;
      if (have_pulse && (!have_item || pulses[next].rise <= line.items.begin()->first)) {
        const auto& pulse = pulses[next++];
        model.pixel_pulse(pulse.col, pulse.row, pulse.rise, pulse.fall);
        continue;
      }
      auto item = *line.items.begin();
      line.items.erase(line.items.begin());
      if (item.second.frame) {
        model.cmd_frame(item.first, item.second.value);

        if (item.second.value == harness::kFrameBcr) bcr_bcs.push_back(harness::command_frame_bc(item.first));
      } else {
        for (int offset = 0; offset + harness::kEdgesPerCmdBit <= item.second.length; offset += harness::kEdgesPerCmdBit) {
          model.cmd_bit(item.first + offset, item.second.value);
        }
      }
    }
    if (!advance) return;
    model.advance_to(edge);

    // Answer host reads with the events the model sends
    auto& predicted = model.events();
    while (!predicted.empty()) {
      jr::Event event = predicted.front();
      predicted.pop_front();
      emitted_events++;
      if (event.clustered) clustered_events++;
      auto& reads = commands.reads();
      auto match = std::find_if(reads.begin(), reads.end(), [&](const harness::ReadRecord& read) { return read.tag == event.tag; });
      int64_t last_block = output.send(event.start_edge + kStartBlockEdges, event.end_edge + kEncoderEdges, event.data_blocks + 2);
      if (event.stream) {
        record_frame(event, last_block);
        continue;
      }
      if (match == reads.end()) continue;
      events++;
      bool loaded = match->after_trigger && loaded_from_window >= 0 &&
                    commands.tags().trigger(match->tag).window >= loaded_from_window;
      if (loaded) {
        event_end_latencies.push_back(event.end_edge - match->sent_edge);
        last_block_latencies.push_back(last_block - match->sent_edge);
      }
      char text[160];
      std::snprintf(text, sizeof(text), "%" PRId64 ",%d,%zu,%d,%" PRId64 ",%" PRId64 ",%" PRId64 ",%d\n", events - 1, event.tag,
                    event.hits.size(), event.data_blocks, match->sent_edge, event.end_edge, last_block, loaded ? 1 : 0);
      event_lines += text;
      if (event.tag_unknown) {
        unknown++;
      } else {
        delivered += static_cast<int64_t>(event.hits.size());
        hit_bits += stats::hit_data_bits(event.data_blocks, event.last_valid_bits);
      }
      if (loaded && !event.tag_unknown) slots.add_event(event.hits);
      if (match->after_trigger) commands.tags().answered(match->tag);
      reads.erase(match);
    }
    model.register_reads().clear();
    model.monitor_words().clear();

    // Slot rows of every region in the BC before, as the chip's checkers show them
    if (measure_slot_rows && bc > 0) {
      for (int col = 0; col < core_cols; col++) {
        for (int region = 0; region < 2 * region_rows; region++) slots.add_fill("model_fill", model.slot_rows_used(col, region, bc - 1));
      }
    }

    if (measure_tags) {
      // Slot rows in use in every region at the start of the BC
      for (int col = 0; col < core_cols; col++) {
        for (int q = 0; q < 2 * region_rows; q++) {
          int used = model.slot_rows_used(col, q, bc);
          if (used >= 0) slot_row_fill[static_cast<size_t>(std::min(used, 24))]++;
        }
      }
      host_tags_max = std::max(host_tags_max, commands.tags().in_use());
      chip_tags_max = std::max(chip_tags_max, model.tags_pending());
      chip_tags_sum += model.tags_pending();
      tag_samples++;
    }
  };

  // Time in clk_480 edges, so that waits end on the same edges as in the harness
  auto run_edges = [&](int64_t count) {
    if (edge == 0) bc_start(false);
    for (int64_t i = 0; i < count; i++) {
      edge++;
      if (edge % kEdgesPerBc == 0) bc_start(true);
    }
  };
  auto run_until = [&](const std::function<bool()>& done, int64_t max_bcs) {
    int64_t limit = edge + max_bcs * kEdgesPerBc;
    while (!done() && edge < limit) run_edges(kEdgesPerBc);
  };
  auto run_bcs = [&](int64_t count, const char* what) {
    int64_t end = edge / kEdgesPerBc + count;
    while (edge / kEdgesPerBc < end) {
      run_edges(kEdgesPerBc * std::min(kProgressBcs, end - edge / kEdgesPerBc));
      double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
      std::printf("[%s BC %" PRId64 "] %s: %zu triggers, %" PRId64 " events, %.0f s\n", name.c_str(), edge / kEdgesPerBc,
                  what, commands.trigger_log().size(), events, seconds);
      std::fflush(stdout);
    }
  };
  auto wait_commands = [&]() {
    run_until([&] { return commands.idle(); }, 20000);
    int64_t done = commands.cursor_edge() + harness::kEdgesPerFrame;
    run_until([&] { return edge >= done; }, 20000);
  };
  auto start_clusters = [&]() {
    harness::ClusterConfig cluster_config;
    cluster_config.pixel_rate_hz = rate_khz * 1e3;
    cluster_config.threshold_electrons = front_end.config().threshold_electrons;
    clusters = std::make_unique<harness::ClusterGenerator>(pixel_cols, pixel_rows, cluster_config, seed * 15485863u + 5u);
    thresholds.assign(static_cast<size_t>(pixel_cols * pixel_rows), 0.0);
    for (int col = 0; col < pixel_cols; col++) {
      for (int row = 0; row < pixel_rows; row++) thresholds[static_cast<size_t>(col * pixel_rows + row)] = front_end.threshold(col, row);
    }
    std::printf("[%s] clusters: %.3f tracks per BC, %.2f pixels per track\n", name.c_str(), clusters->tracks_per_bc(),
                clusters->mean_pixels_per_track());
  };
  auto write = [&](const char* register_name, uint16_t value) {
    commands.write_register(registers.address(register_name), value);
    if (std::string(register_name) == "LATENCY") commands.set_latency(std::max<int>(harness::kLatencyMin, value & 0x3FF));
  };

  // ToA on in linear mode with the default knee, in the place of the chip's statistical runs
  auto write_tot_ctrl = [&]() {
    if (!toa) return;
    write("TOT_CTRL", static_cast<uint16_t>(registers.field("TOT_CTRL", "mode", 0) | registers.field("TOT_CTRL", "knee", kDefaultKnee) |
                                            registers.field("TOT_CTRL", "toa", 1)));
  };

  // Cluster compression on, in the place of the chip's statistical runs
  auto write_enc_ctrl = [&]() {
    if (cluster) write("ENC_CTRL", registers.field("ENC_CTRL", "cluster", 1));
  };

  // Event blocks and slots of the lanes as the model decides them, counted while the flag is set
  bool count_slots = false;
  int64_t slots_counted = 0;
  int64_t event_blocks_counted = 0;
  model.set_slot_trace([&](int64_t, char kind, int, int64_t) {
    if (!count_slots) return;
    slots_counted++;
    if (kind == 'B' || kind == 'E') event_blocks_counted++;
  });

  // Print the slot-row fill of the regions, sampled in every BC of the traffic
  auto print_slot_row_fill = [&]() {
    uint64_t samples = 0;
    double sum = 0.0;
    for (size_t rows = 0; rows < slot_row_fill.size(); rows++) {
      samples += slot_row_fill[rows];
      sum += static_cast<double>(rows) * static_cast<double>(slot_row_fill[rows]);
    }
    if (samples == 0) return;
    std::printf("[%s] slot-row fill: %" PRIu64 " region samples, mean %.4f rows\n", name.c_str(), samples,
                sum / static_cast<double>(samples));
    uint64_t at_least = samples;
    for (size_t rows = 0; rows < slot_row_fill.size(); rows++) {
      if (slot_row_fill[rows] > 0) {
        std::printf("[%s]   %2zu rows: fraction %.3e, %zu or more %.3e\n", name.c_str(), rows,
                    static_cast<double>(slot_row_fill[rows]) / static_cast<double>(samples), rows,
                    static_cast<double>(at_least) / static_cast<double>(samples));
      }
      at_least -= slot_row_fill[rows];
    }
  };

  // Reset and lock as the harness does, zero the BCID, then four lanes
  commands.stretch_line(static_cast<int>(seed % 4) * kEdgesPerBc + static_cast<int>(seed / 4 % 3));
  int64_t release = int64_t{kEdgesPerBc} * kResetBcs + kResetReleasePhase;
  model.periph_reset(0, release);
  model.matrix_reset(0, release);
  commands.send_sync_frames(static_cast<int>(release / harness::kEdgesPerFrame) + harness::kSyncFramesAfterReset + 2);
  run_edges(release + kEdgesPerBc);
  commands.queue({{harness::kFrameBcr}, "bcr"});
  write("LANES", kLanesFour);
  wait_commands();

  // Streaming mode in the order of the chip's streaming runs, so that its frames pair one to one with theirs
  if (stream) {
    write("LATENCY", static_cast<uint16_t>(latency));
    write("FRAME_LENGTH", static_cast<uint16_t>(frame_code));
    write_tot_ctrl();
    write_enc_ctrl();
    wait_commands();
    commands.queue({{harness::kFrameBcr}, "bcr"});
    wait_commands();
    run_edges(int64_t{kEdgesPerBc} * (latency + 2 * harness::kBcsPerFrame));
    last_first_window = edge / kEdgesPerBc - latency;
    write("STREAM_CTRL", 1);
    wait_commands();
    run_edges(int64_t{kEdgesPerBc} * (frame_bcs + latency));

    // Clusters for the traffic, then a tail in which their last hits are named
    start_clusters();
    loaded_from_window = edge / kEdgesPerBc + kLoadedAfterBcs;
    measure_tags = true;
    run_bcs(bcs, "traffic");
    loaded_until_window = edge / kEdgesPerBc - 1;
    measure_tags = false;
    clusters.reset();
    run_edges(int64_t{kEdgesPerBc} * (kStreamTailBcs + latency));
    write("STREAM_CTRL", 0);
    wait_commands();
    run_edges(int64_t{kEdgesPerBc} * (frame_bcs + 4));

    // Every frame read out, then the counters settle
    run_until([&] { return commands.idle() && model.tags_pending() == 0 && model.events().empty(); }, 40000);
    run_bcs(latency + harness::kTriggerDelayK + 32, "drain");
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();

    // Efficiency over every leading edge, losses and frame timing
    int64_t generated = model.leading_edges();
    int64_t triggered = model.triggered_leading_edges();
    double efficiency = generated > 0 ? static_cast<double>(frame_hits) / static_cast<double>(generated) : 0.0;
    std::vector<uint64_t> counter_totals = stats::column_totals(model, core_cols);
    std::string losses = stats::counter_list(counter_totals);
    std::string totals;
    for (size_t counter = 0; counter < counter_totals.size(); counter++) {
      totals += std::string(" counter") + std::to_string(counter) + "=" + std::to_string(counter_totals[counter]);
    }
    uint32_t refused = model.reg_value(registers.address("TRIG_REFUSED"));
    std::printf("[%s] prediction: efficiency %.5f (%" PRId64 " of %" PRId64 " leading edges in %" PRId64
                " frame events; %" PRId64 " on windows of accepted frames), TRIG_REFUSED %u, tags pending max %d, mean %.1f\n",
                name.c_str(), efficiency, frame_hits, generated, frame_events, triggered, refused, chip_tags_max,
                tag_samples ? static_cast<double>(chip_tags_sum) / tag_samples : 0.0);
    std::printf("[%s] prediction: column counters %s\n", name.c_str(), losses.c_str());
    auto line = [&](const char* what, const std::vector<int64_t>& values) {
      std::printf("[%s] prediction: frames with clusters, end of frame to %s %s (%zu events)\n", name.c_str(), what,
                  stats::percentiles_ns(values).c_str(), values.size());
    };
    line("event end", frame_end_latencies);
    line("last block (lane estimate)", frame_block_latencies);
    print_slot_row_fill();
    stats::print_speed(name, edge / kEdgesPerBc, seconds);
    bool written = true;
    if (!events_file.empty()) {
      written = stats::write_events(events_file, "index,tag,bcid,hits,data_blocks,frame_end_edge,event_end_edge,last_block_edge,loaded",
                                    event_lines);
      if (written) std::printf("[%s] events written to %s\n", name.c_str(), events_file.c_str());
    }
    std::printf("RESULT stream=1 frame=%d latency=%d rate_khz=%g delivered=%" PRId64 " generated=%" PRId64
                " efficiency=%.5f frames=%" PRId64 " loaded_frames=%zu p99_end_ns=%.0f p99_block_ns=%.0f%s"
                " trig_refused=%u pending_tags_max=%d traffic_bcs=%" PRId64 " bcs=%" PRId64 "\n",
                frame_bcs, latency, rate_khz, frame_hits, generated, efficiency, frame_events, frame_end_latencies.size(),
                stats::percentile(frame_end_latencies, 0.99) * kNsPerEdge,
                stats::percentile(frame_block_latencies, 0.99) * kNsPerEdge, totals.c_str(), refused, chip_tags_max, bcs,
                edge / kEdgesPerBc);

    // The run itself fails only when it could not measure; the targets are for the report
    bool complete = written && generated > 0 && unplaced_frames == 0 && !frame_end_latencies.empty() &&
                    model.events().empty() && model.tags_pending() == 0;
    std::printf("model prediction: %s\n", complete ? "complete" : "INCOMPLETE (no hits, unplaced frames or frames left)");
    return complete ? 0 : 1;
  }

  // Latency and monitor words, as the statistical runs of the design set them
  write("LATENCY", static_cast<uint16_t>(latency));
  write_tot_ctrl();
  write_enc_ctrl();
  write("MON_CTRL", 1);
  wait_commands();

  // Clusters and triggers
  start_clusters();
  commands.set_trigger_rate(kTriggerMhz / 40.0);
  commands.set_read_delay(kReadDelayBcs);
  loaded_from_window = edge / kEdgesPerBc + kLoadedAfterBcs;
  measure_tags = true;

  // Warm up as long as the design-point runs, then measure between two histogram snapshots
  double hold = latency + harness::kTriggerDelayK;
  int64_t monitor_cycle = int64_t{core_cols} * harness::kCountersPerColumn + 25;
  run_bcs(static_cast<int64_t>(hold) + kWarmupMarginBcs + monitor_cycle, "warm-up");
  std::vector<uint64_t> first(25), last(25);
  for (int bin = 0; bin <= 24; bin++) first[static_cast<size_t>(bin)] = model.fill_histogram(bin);
  measure_slot_rows = !slots_file.empty();
  count_slots = true;
  run_bcs(bcs, "traffic");
  count_slots = false;
  measure_slot_rows = false;
  for (int bin = 0; bin <= 24; bin++) last[static_cast<size_t>(bin)] = model.fill_histogram(bin);
  measure_tags = false;

  // Drain every read, then let untriggered hits expire
  commands.set_trigger_rate(0.0);
  clusters.reset();
  write("MON_CTRL", 0);
  run_until([&] { return commands.idle() && commands.reads().empty(); }, 40000);
  run_bcs(latency + harness::kTriggerDelayK + 32, "drain");
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();

  // Efficiency and losses
  int64_t triggered = model.triggered_leading_edges();
  double efficiency = triggered > 0 ? static_cast<double>(delivered) / static_cast<double>(triggered) : 0.0;
  std::string losses = stats::counter_list(stats::column_totals(model, core_cols));
  uint32_t refused = model.reg_value(registers.address("TRIG_REFUSED"));
  std::printf("[%s] prediction: efficiency %.4f (%" PRId64 " of %" PRId64 " leading edges on triggered BCs), %zu triggers, "
              "%" PRId64 " events, %" PRId64 " unknown tags, %zu reads unanswered\n", name.c_str(), efficiency, delivered,
              triggered, commands.trigger_log().size(), events, unknown, commands.reads().size());
  std::printf("[%s] prediction: column counters %s; TRIG_REFUSED %u, host tag overflows %" PRId64 "\n", name.c_str(),
              losses.c_str(), refused, commands.host_tag_overflows());
  std::printf("[%s] prediction: tags in use by the host max %d, pending max %d, mean %.1f, of 64\n", name.c_str(),
              host_tags_max, chip_tags_max, tag_samples ? static_cast<double>(chip_tags_sum) / tag_samples : 0.0);
  std::printf("[%s] prediction: events with clusters, read to event end %s (%zu events)\n", name.c_str(),
              stats::percentiles_ns(event_end_latencies).c_str(), event_end_latencies.size());
  std::printf("[%s] prediction: events with clusters, read to last block (lane estimate) %s\n", name.c_str(),
              stats::percentiles_ns(last_block_latencies).c_str());
  double bits_per_hit = stats::ratio(hit_bits, delivered);
  double lane_load = stats::ratio(event_blocks_counted, slots_counted);
  std::printf("[%s] prediction: hit data %.3f bits per hit (%" PRId64 " bits, %" PRId64 " hits, %" PRId64 " owner events), "
              "%" PRId64 " of %" PRId64 " events CLUSTERED; lane load %.4f (%" PRId64 " event blocks in %" PRId64
              " slots of the traffic)\n",
              name.c_str(), bits_per_hit, hit_bits, delivered, events - unknown, clustered_events, emitted_events, lane_load,
              event_blocks_counted, slots_counted);
  std::printf("RESULT size=%s latency=%d rate_khz=%.0f toa=%d cluster=%d efficiency=%.5f delivered=%" PRId64
              " triggered=%" PRId64 " hit_bits=%" PRId64 " hits=%" PRId64 " bits_per_hit=%.3f event_blocks=%" PRId64
              " slots=%" PRId64 " lane_load=%.4f bcs=%" PRId64 "\n",
              size.c_str(), latency, rate_khz, toa ? 1 : 0, cluster ? 1 : 0, efficiency, delivered, triggered, hit_bits,
              delivered, bits_per_hit, event_blocks_counted, slots_counted, lane_load, bcs);

  // Fill histogram of the model against the Poisson prediction
  std::vector<uint64_t> counts(first.size());
  for (size_t n = 0; n < counts.size(); n++) counts[n] = last[n] - first[n];
  std::vector<double> predicted = stats::predicted_fill(rates, hold, 24);
  stats::HistogramTolerance tolerance;
  stats::HistogramComparison fill = stats::compare_fill(counts, predicted, tolerance);
  stats::print_offered_load(name, rates, hold, 24);
  stats::print_fill(name, counts, predicted);
  print_slot_row_fill();
  std::printf("[%s] fill histogram: %" PRId64 " samples, mean %.3f model, %.3f Poisson, total variation %.4f (limits %.0f%% and %.2f)\n",
              name.c_str(), fill.samples, fill.measured_mean, fill.predicted_mean, fill.total_variation,
              100.0 * tolerance.mean_relative, tolerance.total_variation);
  stats::print_speed(name, edge / kEdgesPerBc, seconds);

  if (!events_file.empty() &&
      stats::write_events(events_file, "index,tag,hits,data_blocks,read_sent_edge,event_end_edge,last_block_edge,loaded",
                          event_lines)) {
    std::printf("[%s] events written to %s\n", name.c_str(), events_file.c_str());
  }
  bool slots_written = true;
  if (!slots_file.empty()) {
    slots_written = slots.write(slots_file, rates, latency, hold, 24, toa, "linear", stats::column_totals(model, core_cols));
    std::printf("[%s] %" PRId64 " triggered entries and %" PRId64 " slot-row samples %s %s\n", name.c_str(), slots.entries(),
                slots.fill_samples("model_fill"), slots_written ? "written to" : "NOT written to", slots_file.c_str());
  }

  // Design-point targets of the prediction
  int passed = 0;
  int failed = 0;
  auto target = [&](bool met, const char* what) {
    std::printf("[%s] %s: %s\n", name.c_str(), what, met ? "met" : "MISSED");
    (met ? passed : failed)++;
  };
  target(efficiency >= 0.99, "hit efficiency at least 99%");
  target(refused == 0 && commands.host_tag_overflows() == 0, "no tag-table overflow");
  target(stats::percentile(last_block_latencies, 0.99) * kNsPerEdge < 10000.0, "read to last block under 10 us at p99");
  target(fill.passed, "fill histogram within its limits of the Poisson prediction");
  target(commands.reads().empty(), "every read answered");
  target(clustered_events == (cluster ? emitted_events : 0), "CLUSTERED in every event exactly when ENC_CTRL.cluster is set");
  if (!slots_file.empty()) target(slots_written && slots.entries() > 0, "hits per entry and slot-row fill written");
  std::printf("model prediction: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
