// Reference model random run on the statistical slice

#include <array>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "../jr_model.h"
#include "model_bench.h"

namespace {

using jr::Event;
using jr::ModelConfig;
using jr::test::Bench;
using jr::test::Checker;
using jr::test::kEdgesPerBc;

struct RunConfig {
  int64_t bcs;
  double pixel_rate_khz;
  int latency;
  double trigger_rate_mhz;
  int read_delay_bcs;
  uint32_t seed;
  int lanes = 2;
  int size_cap = 256;
  int busy_high = 48;
  int busy_low = 16;
  int service_ratio = 16;
  bool monitor = false;
  double cluster_probability = 0.0;
  int tot_ctrl = 0x080;
};

// Random pulses, Poisson triggers packed into frames, and a read of each tag some BCs later
void run(const RunConfig& run_config, Checker& check) {
  ModelConfig config{2, 96};
  Bench bench(config);
  int64_t bc = bench.start();
  bc = bench.write(bc, 0x01, run_config.latency);
  bc = bench.write(bc, 0x04, run_config.lanes);
  bc = bench.write(bc, 0x05, run_config.size_cap);
  bc = bench.write(bc, 0x06, run_config.busy_high);
  bc = bench.write(bc, 0x07, run_config.busy_low);
  bc = bench.write(bc, 0x08, run_config.service_ratio);
  bc = bench.write(bc, 0x0B, run_config.monitor ? 1 : 0);
  if (run_config.tot_ctrl != 0x080) bc = bench.write(bc, 0x02, run_config.tot_ctrl);
  bench.send(bc, jr::command::bcr());
  bc += 4;
  const int64_t zero_bc = bc;

  std::mt19937_64 random(run_config.seed);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  const int pixel_cols = 16;
  const int pixel_rows = 384;
  double hit_probability = run_config.pixel_rate_khz * 1e3 / 40e6;
  double trigger_probability = run_config.trigger_rate_mhz * 1e6 / 40e6;
  std::geometric_distribution<int64_t> gap(hit_probability);

  // Pulses, drawn as gaps between hits over the whole slice
  int64_t start_bc = bc + 16;
  int64_t end_bc = start_bc + run_config.bcs;
  int64_t pixel_bcs = (end_bc - start_bc) * pixel_cols * pixel_rows;
  int64_t pulses = 0;
  std::vector<int64_t> next_free(pixel_cols * pixel_rows, 0);
  std::map<std::pair<int, int>, std::set<int64_t>> rises;
  auto add_pulse = [&](int col, int row, int64_t rise) {
    int pixel = row * pixel_cols + col;
    if (rise < next_free[pixel]) return;
    int64_t length = 4 + static_cast<int64_t>(uniform(random) * 12 * 8);
    bench.pulse(col, row, rise, length);
    rises[{col, row}].insert(rise);
    next_free[pixel] = rise + length + 2;
    ++pulses;
  };
  if (run_config.cluster_probability > 0) {
    // Clusters of the eight pixels of one half region
    const int halves = pixel_cols / 4 * pixel_rows / 2;
    std::geometric_distribution<int64_t> cluster_gap(run_config.cluster_probability);
    for (int64_t position = cluster_gap(random); position < (end_bc - start_bc) * halves;
         position += 1 + cluster_gap(random)) {
      int64_t hit_bc = start_bc + position / halves;
      int half = static_cast<int>(position % halves);
      int col = (half % (pixel_cols / 4)) * 4;
      int row = (half / (pixel_cols / 4)) * 2;
      int64_t rise = kEdgesPerBc * hit_bc + static_cast<int64_t>(uniform(random) * 12);
      for (int pixel = 0; pixel < 8; ++pixel) add_pulse(col + pixel % 4, row + pixel / 4, rise);
    }
  } else {
    for (int64_t position = gap(random); position < pixel_bcs; position += 1 + gap(random)) {
      int64_t hit_bc = start_bc + position / (pixel_cols * pixel_rows);
      int pixel = static_cast<int>(position % (pixel_cols * pixel_rows));
      add_pulse(pixel % pixel_cols, pixel / pixel_cols, kEdgesPerBc * hit_bc + static_cast<int64_t>(uniform(random) * 12));
    }
  }

  // Commands: a trigger frame when any of its BCs is triggered, else a due read, else NOOP; sync every 32 frames
  struct PendingRead {
    int64_t due_bc;
    int tag;
  };
  std::deque<PendingRead> reads;
  std::map<int, std::deque<int64_t>> windows_of_tag;
  int next_tag = 0;
  int64_t triggers = 0;
  int frame_count = 0;
  for (int64_t frame_bc = bc; frame_bc < end_bc + 2000; frame_bc += 4, ++frame_count) {
    int pattern = 0;
    if (frame_bc < end_bc) {
      for (int position = 0; position < 4; ++position) {
        if (uniform(random) < trigger_probability) pattern |= 8 >> position;
      }
    }
    if (pattern) {
      // Tags {base, position}: take the next base so that a tag is reused only after 16 frames with triggers
      int base = next_tag;
      next_tag = (next_tag + 1) % 16;
      bench.send(frame_bc, jr::command::trigger(pattern, base));
      for (int position = 0; position < 4; ++position) {
        if (pattern & (8 >> position)) {
          reads.push_back({frame_bc + position + run_config.read_delay_bcs, base << 2 | position});
          windows_of_tag[base << 2 | position].push_back(frame_bc + position - run_config.latency);
          ++triggers;
        }
      }
    } else if (!reads.empty() && reads.front().due_bc <= frame_bc) {
      bench.send(frame_bc, jr::command::read(reads.front().tag));
      reads.pop_front();
    } else if (frame_count % 32 == 0) {
      bench.send(frame_bc, jr::command::sync());
    }
  }

  auto begin = std::chrono::steady_clock::now();
  bench.run_to_bc(end_bc + 2200);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();

  // Events in order with hits in ascending column and region
  jr::Model& model = bench.model;
  int64_t delivered = 0;
  bool ordered = true;
  for (const Event& event : model.events()) {
    delivered += static_cast<int64_t>(event.hits.size());
    for (size_t k = 1; k < event.hits.size(); ++k) {
      const jr::Hit& a = event.hits[k - 1];
      const jr::Hit& b = event.hits[k];
      int core_a = a.col / 8;
      int core_b = b.col / 8;
      int q_a = (a.row / 4) * 2 + (a.col % 8) / 4;
      int q_b = (b.row / 4) * 2 + (b.col % 8) / 4;
      if (core_a > core_b || (core_a == core_b && q_a > q_b)) ordered = false;
    }
  }
  // With ToA on, every hit carries the fine phase of the first rise in its window (WINDOW_PHASE 0)
  bool toa_stored = (run_config.tot_ctrl >> 8) & 1;
  int64_t toa_checked = 0;
  bool toa_exact = true;
  for (const Event& event : model.events()) {
    // Find the window of the event by its BCID among the triggers of its tag, passing refused ones
    if (event.tag_unknown || !event.bcid_known) continue;
    auto& windows = windows_of_tag[event.tag];
    while (!windows.empty() && (windows.front() - zero_bc) % 4096 != event.bcid) windows.pop_front();
    if (windows.empty()) {
      toa_exact = false;
      continue;
    }
    int64_t window = windows.front();
    windows.pop_front();
    if (event.toa_present != toa_stored) toa_exact = false;
    for (const jr::Hit& hit : event.hits) {
      auto pixel = rises.find({hit.col, hit.row});
      int64_t rise = -1;
      if (pixel != rises.end()) {
        auto found = pixel->second.lower_bound(kEdgesPerBc * window);
        if (found != pixel->second.end() && *found < kEdgesPerBc * (window + 1)) rise = *found;
      }
      int expected = toa_stored ? static_cast<int>(rise - kEdgesPerBc * window) : 0;
      if (rise < 0 || hit.toa != expected) toa_exact = false;
      ++toa_checked;
    }
  }

  bool capped = true;
  int busy_events = 0;
  int truncated_events = 0;
  for (const Event& event : model.events()) {
    busy_events += event.busy ? 1 : 0;
    truncated_events += event.truncated ? 1 : 0;
    if (event.truncated && (!event.busy || event.data_blocks > run_config.size_cap)) capped = false;
    if (event.busy && event.data_blocks > run_config.size_cap) capped = false;
  }
  int64_t losses = 0;
  int64_t written = 0;
  for (int col = 0; col < 2; ++col) {
    written += static_cast<int64_t>(model.column_counter(col, jr::kCounterHits));
    for (int counter = jr::kCounterStagingFull; counter < jr::kNumColumnCounters; ++counter) {
      losses += static_cast<int64_t>(model.column_counter(col, counter));
    }
  }
  int64_t triggered = model.triggered_leading_edges();

  std::printf("[model]   %lld BCs in %.2f s (%.0f BCs/s), %lld pulses, %lld leading edges, %lld triggers\n",
              static_cast<long long>(run_config.bcs), seconds, static_cast<double>(run_config.bcs) / seconds,
              static_cast<long long>(pulses), static_cast<long long>(model.leading_edges()),
              static_cast<long long>(triggers));
  std::printf("[model]   %zu events, %lld hits delivered of %lld on triggered BCs, %lld written, %lld lost\n",
              model.events().size(), static_cast<long long>(delivered), static_cast<long long>(triggered),
              static_cast<long long>(written), static_cast<long long>(losses));

  std::printf("[model]   %d events with BUSY, %d truncated, %u refused, %u unknown, %u dropped, %d reads left\n",
              busy_events, truncated_events, model.reg_value(0x24), model.reg_value(0x26), model.reg_value(0x27),
              static_cast<int>(reads.size()));
  check.equal(static_cast<int64_t>(model.events().size()), triggers - model.reg_value(0x27),
              "one event per read, less the dropped reads");
  check.check(capped, "only BUSY events truncated, and none above SIZE_CAP");
  check.check(ordered, "hits in column and region order");
  check.check(toa_exact, "every hit at a pulse of its window, with the ToA of its fine phase when stored (" +
                             std::to_string(toa_checked) + " hits)");
  check.check(delivered <= triggered, "no more hits delivered than leading edges on triggered BCs");
  check.check(delivered + losses >= triggered, "every triggered hit delivered or counted");
  // Rows dropped by a discard trigger are neither written nor lost in staging or buffer
  if (model.reg_value(0x24) == 0)
    check.equal(written + model.column_counter(0, jr::kCounterStagingFull) + model.column_counter(1, jr::kCounterStagingFull) +
                  model.column_counter(0, jr::kCounterBufferFull) + model.column_counter(1, jr::kCounterBufferFull),
              model.leading_edges(), "every leading edge written or lost in staging or buffer");
  int64_t region_losses = 0;
  int64_t periph_losses = 0;
  for (int col = 0; col < 2; ++col) {
    region_losses += static_cast<int64_t>(model.column_counter(col, jr::kCounterStagingFull) +
                                          model.column_counter(col, jr::kCounterBufferFull) +
                                          model.column_counter(col, jr::kCounterTagRefused));
    periph_losses += static_cast<int64_t>(model.column_counter(col, jr::kCounterTagTimeout) +
                                          model.column_counter(col, jr::kCounterTruncated));
  }
  if (region_losses == 0) check.equal(delivered + periph_losses, triggered, "every triggered hit delivered or truncated");
  check.equal(model.tags_pending(), 0, "no tag left pending");
}


struct StreamConfig {
  int64_t bcs;
  double pixel_rate_khz;
  int latency;
  int frame_code;
  uint32_t seed;
  int lanes = 2;
  int size_cap = 256;
  int busy_high = 48;
  int busy_low = 16;
  int tag_timeout = 0;
  double command_probability = 0.0;

  // A second stream with another latency and frame length, both written while the first one runs
  int next_latency = 0;
  int next_frame_code = 0;
  int tot_ctrl = 0x080;
};

struct StreamSpan {
  int latency;
  int frame_code;
  int64_t latch_bc;
  int64_t entry_bc;
  int64_t exit_bc;
  int64_t exit_release_bc;
};

// First BC from this one whose window c - L starts a frame, when BCID 0 is BC zero_bc
int64_t frame_boundary(int64_t from, int latency, int frame_code, int64_t zero_bc) {
  int64_t bc = from;
  while ((bc - latency - zero_bc) % (8 << frame_code) != 0) ++bc;
  return bc;
}

// Streaming run: pulses only in windows that the stream names, trigger commands (all ignored) and read
// commands (never owners) while it runs
void run_stream(const StreamConfig& run_config, Checker& check) {
  ModelConfig config{2, 96};
  Bench bench(config);
  int64_t bc = bench.start();
  bc = bench.write(bc, 0x01, run_config.latency);
  bc = bench.write(bc, 0x04, run_config.lanes);
  bc = bench.write(bc, 0x05, run_config.size_cap);
  bc = bench.write(bc, 0x06, run_config.busy_high);
  bc = bench.write(bc, 0x07, run_config.busy_low);
  bc = bench.write(bc, 0x09, run_config.tag_timeout);
  bc = bench.write(bc, 0x0F, run_config.frame_code);
  if (run_config.tot_ctrl != 0x080) bc = bench.write(bc, 0x02, run_config.tot_ctrl);
  int64_t zero_bc = bc + 4;
  bench.send(bc, jr::command::bcr());

  // Plan the streams: entry at the first frame start after the entry write's BC, exit at the first
  // frame start from the stop write's BC, which is kept off the frame starts
  std::set<int64_t> write_bcs;
  auto write = [&](int64_t at, int address, int value) {
    for (int frame = 0; frame < 3; ++frame) write_bcs.insert(at + 4 * frame);
    return bench.write(at, address, value);
  };
  auto align = [](int64_t at) { return (at + 3) / 4 * 4; };
  std::vector<StreamSpan> spans;
  int longest = std::max(run_config.latency, run_config.next_latency);
  int64_t enable_bc = align(zero_bc + longest + 4);
  int stream_count = run_config.next_latency ? 2 : 1;
  for (int index = 0; index < stream_count; ++index) {
    StreamSpan span;
    span.latency = index ? run_config.next_latency : run_config.latency;
    span.frame_code = index ? run_config.next_frame_code : run_config.frame_code;
    span.latch_bc = write(enable_bc, 0x0E, 1);
    span.entry_bc = frame_boundary(span.latch_bc + 1, span.latency, span.frame_code, zero_bc);

    // Held writes for the next stream
    if (index + 1 < stream_count) {
      int64_t held_bc = write(align(span.entry_bc + 40), 0x01, run_config.next_latency);
      write(held_bc, 0x0F, run_config.next_frame_code);
    }

    int64_t stop_bc = align(span.entry_bc + run_config.bcs / stream_count);
    if (frame_boundary(stop_bc + 12, span.latency, span.frame_code, zero_bc) == stop_bc + 12) stop_bc += 4;
    span.exit_release_bc = write(stop_bc, 0x0E, 0);
    span.exit_bc = frame_boundary(span.exit_release_bc, span.latency, span.frame_code, zero_bc);
    spans.push_back(span);
    enable_bc = align(span.exit_bc + 20);
  }

  std::mt19937_64 random(run_config.seed);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  const int pixel_cols = 16;
  const int pixel_rows = 384;
  std::geometric_distribution<int64_t> gap(run_config.pixel_rate_khz * 1e3 / 40e6);
  std::map<std::pair<int, int>, std::set<int64_t>> rises;
  std::vector<int64_t> next_free(pixel_cols * pixel_rows, 0);
  int64_t pulses = 0;
  int64_t trigger_positions = 0;
  int64_t read_commands = 0;
  for (const StreamSpan& span : spans) {
    // Pulses rising in the named windows. After a longer latency is latched, the windows before the
    // latch may already have expired under the old one, uncounted like any latency write in traffic.
    int64_t first_window = span.entry_bc - span.latency;
    if (&span != &spans.front()) first_window = std::max(first_window, span.latch_bc + 1);
    int64_t end_window = span.exit_bc - span.latency;
    int64_t pixel_bcs = (end_window - first_window) * pixel_cols * pixel_rows;
    for (int64_t position = gap(random); position < pixel_bcs; position += 1 + gap(random)) {
      int64_t hit_bc = first_window + position / (pixel_cols * pixel_rows);
      int pixel = static_cast<int>(position % (pixel_cols * pixel_rows));
      int col = pixel % pixel_cols;
      int row = pixel / pixel_cols;
      int64_t rise = kEdgesPerBc * hit_bc + static_cast<int64_t>(uniform(random) * 12);
      if (rise < next_free[pixel]) continue;
      int64_t length = 4 + static_cast<int64_t>(uniform(random) * 12 * 8);
      bench.pulse(col, row, rise, length);
      rises[{col, row}].insert(rise);
      next_free[pixel] = rise + length + 2;
      ++pulses;
    }

    // Commands in the frames the writes leave free
    for (int64_t frame_bc = align(span.entry_bc + 1); frame_bc < span.exit_release_bc - 16; frame_bc += 4) {
      if (write_bcs.count(frame_bc) || uniform(random) >= run_config.command_probability) continue;
      if (uniform(random) < 0.5) {
        int pattern = 1 + static_cast<int>(random() % 15);
        bench.send(frame_bc, jr::command::trigger(pattern, static_cast<int>(random() % 16)));
        trigger_positions += __builtin_popcount(pattern);
      } else {
        bench.send(frame_bc, jr::command::read(static_cast<int>(random() % 64)));
        ++read_commands;
      }
    }
  }
  int64_t stop_bc = spans.back().exit_bc;
  auto span_of = [&spans](int64_t read_bc) -> const StreamSpan* {
    for (const StreamSpan& span : spans) {
      if (read_bc > span.entry_bc && read_bc <= span.exit_bc) return &span;
    }
    return nullptr;
  };

  auto begin = std::chrono::steady_clock::now();
  jr::Model& model = bench.model;
  bool streaming_seen = true;
  for (const StreamSpan& span : spans) {
    // A STATUS read released in BC c reports whether c lies in the stream
    bench.run_to_bc(span.entry_bc - 1);
    streaming_seen = streaming_seen && !(model.reg_value(0x20) & 8);
    bench.run_to_bc(span.entry_bc);
    streaming_seen = streaming_seen && (model.reg_value(0x20) & 8);
    bench.run_to_bc(span.exit_bc - 1);
    streaming_seen = streaming_seen && (model.reg_value(0x20) & 8);
    bench.run_to_bc(span.exit_bc);
    streaming_seen = streaming_seen && !(model.reg_value(0x20) & 8);
  }

  // Drain every frame; an overloaded stream takes a while
  int64_t drained_bc = stop_bc + 1000;
  bench.run_to_bc(drained_bc);
  while (model.tags_pending() > 0 && drained_bc < stop_bc + 5 * run_config.bcs) {
    drained_bc += 1000;
    bench.run_to_bc(drained_bc);
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();

  // Check every frame event against the stimulus
  int64_t delivered = 0;
  int64_t frames = 0;
  int64_t unknown = 0;
  bool ordered = true;
  bool known_hits = true;
  bool capped = true;
  bool held = true;
  bool rotation = true;
  bool grid = true;
  bool no_refusal_gap = true;
  bool toa_exact = true;
  std::set<std::tuple<int, int, int64_t>> seen;
  int64_t duplicates = 0;
  std::map<int, int64_t> tag_end;
  bool in_span = true;
  const jr::Event* previous = nullptr;
  const StreamSpan* previous_span = nullptr;
  for (const jr::Event& event : model.events()) {
    if (!event.stream) {
      unknown += event.tag_unknown && event.hits.empty() ? 1 : 0;
      continue;
    }
    ++frames;

    // Find the stream that queued the read, and its latched latency and frame length
    int64_t read_bc = event.read_edge / kEdgesPerBc;
    const StreamSpan* span = span_of(read_bc);
    if (!span) {
      in_span = false;
      continue;
    }
    const int frame_length = 8 << span->frame_code;
    if (span != previous_span) previous = nullptr;
    previous_span = span;
    delivered += static_cast<int64_t>(event.hits.size());
    if (event.truncated && !event.busy) capped = false;
    if (event.busy && event.data_blocks > run_config.size_cap) capped = false;

    // Queued in the BC after its last window was named, held by that window's trigger time
    if (event.read_edge % kEdgesPerBc != 11 || event.dispatch_bc < read_bc - 1 + 14 + 2 || event.dispatch_bc < read_bc + 2) {
      held = false;
    }

    // A tag is not given to a new frame until the event of its last frame has ended
    int64_t first_bc = read_bc - frame_length;
    auto last = tag_end.find(event.tag);
    if (last != tag_end.end() && kEdgesPerBc * first_bc + 11 <= last->second) rotation = false;
    tag_end[event.tag] = event.end_edge;

    // Frames on the BCID grid, one frame length apart unless frames were refused between
    if (event.bcid % frame_length != 0 || event.frame_code != span->frame_code) grid = false;
    if (previous) {
      int step = (event.bcid - previous->bcid) & 0xFFF;
      if (step == 0 || step % frame_length != 0) grid = false;
      if (step != frame_length) no_refusal_gap = false;
    }
    previous = &event;

    // Hits in column, region and window order, each at a pulse that rises in its window
    int64_t last_window = read_bc - 1 - span->latency;
    for (size_t k = 0; k < event.hits.size(); ++k) {
      const jr::Hit& hit = event.hits[k];
      if (k > 0) {
        const jr::Hit& before = event.hits[k - 1];
        auto key = [](const jr::Hit& h) { return std::make_tuple(h.col / 8, (h.row / 4) * 2 + (h.col % 8) / 4, h.offset); };
        if (key(before) > key(hit)) ordered = false;
      }
      int64_t coded = zero_bc + event.bcid + hit.offset;
      int64_t window = last_window - (((last_window - coded) % 4096) + 4096) % 4096;
      auto pixel = rises.find({hit.col, hit.row});
      bool found = false;
      if (pixel != rises.end()) {
        auto rise = pixel->second.lower_bound(kEdgesPerBc * window);
        found = rise != pixel->second.end() && *rise < kEdgesPerBc * (window + 1);
        if (found && hit.toa != (event.toa_present ? static_cast<int>(*rise - kEdgesPerBc * window) : 0)) toa_exact = false;
      }
      if (!found) known_hits = false;
      if (!seen.insert({hit.col, hit.row, window}).second) ++duplicates;
    }
  }

  int64_t losses = 0;
  std::array<int64_t, jr::kNumColumnCounters> totals{};
  for (int col = 0; col < 2; ++col) {
    for (int counter = 0; counter < jr::kNumColumnCounters; ++counter) {
      totals[counter] += static_cast<int64_t>(model.column_counter(col, counter));
    }
  }
  for (int counter = jr::kCounterStagingFull; counter < jr::kNumColumnCounters; ++counter) losses += totals[counter];
  uint32_t accepted = model.reg_value(0x23);
  uint32_t refused = model.reg_value(0x24);

  std::printf("[model]   %lld BCs in %.2f s, drained %lld BCs after the stop, %lld pulses, %lld leading edges, "
              "%lld frames, %u refused\n",
              static_cast<long long>(run_config.bcs), seconds, static_cast<long long>(drained_bc - stop_bc),
              static_cast<long long>(pulses), static_cast<long long>(model.leading_edges()),
              static_cast<long long>(frames), refused);
  std::printf("[model]   %lld hits delivered, %lld staging full, %lld buffer full, %lld refused, %lld truncated, "
              "%u trigger positions ignored, %u unknown reads\n",
              static_cast<long long>(delivered), static_cast<long long>(totals[jr::kCounterStagingFull]),
              static_cast<long long>(totals[jr::kCounterBufferFull]), static_cast<long long>(totals[jr::kCounterTagRefused]),
              static_cast<long long>(totals[jr::kCounterTruncated]), model.reg_value(0x2B), model.reg_value(0x26));
  check.check(streaming_seen, "streaming in effect before the exit");
  check.check(!(model.reg_value(0x20) & 8), "streaming ended");
  check.equal(frames, accepted, "one event per accepted frame");
  check.check(in_span, "every frame read queued inside a stream");
  int64_t expected_frames = 0;
  for (const StreamSpan& span : spans) expected_frames += (span.exit_bc - span.entry_bc) >> (3 + span.frame_code);
  check.equal(frames + refused, expected_frames, "accepted and refused frames of the planned streams");
  check.equal(unknown, read_commands - model.reg_value(0x27), "one TAG_UNKNOWN event per read command kept");
  check.equal(model.reg_value(0x2B), trigger_positions, "every trigger position ignored");
  check.equal(model.reg_value(0x25), 0, "no frame timed out");
  check.equal(totals[jr::kCounterTagTimeout], 0, "no TAG_TIMEOUT hits");
  check.equal(delivered + losses, model.leading_edges(), "every hit delivered once or counted once");
  check.equal(duplicates, 0, "no hit delivered twice");
  check.check(known_hits, "every delivered hit at a pulse rising in its window");
  check.check(toa_exact, "every delivered hit with the ToA of its fine phase when stored");
  check.check(ordered, "hits in column, region and window order");
  check.check(capped, "only BUSY events truncated, and none above SIZE_CAP");
  check.check(held, "frame reads queued in phase 11 and held by the last window");
  check.check(rotation, "no tag given to a frame before its last event ended");
  check.check(grid, "frames on the BCID grid");
  if (refused == 0) check.check(no_refusal_gap, "consecutive frames without refusals");
  if (refused == 0) check.equal(totals[jr::kCounterTagRefused], 0, "no TAG_REFUSED hits without refused frames");
  check.equal(model.tags_pending(), 0, "no tag left pending");
}

}  // namespace

int main(int argc, char** argv) {
  bool long_run = argc > 1 && std::string(argv[1]) == "--long";
  int64_t bcs = long_run ? 1000000 : 20000;
  const RunConfig runs[] = {
      {bcs, 10.0, 500, 1.0, 200, 1},
      {bcs, 95.0, 500, 1.0, 200, 2},
      {bcs / 2, 95.0, 1023, 1.0, 300, 3},
      {bcs / 2, 95.0, 16, 1.0, 60, 4},
      // One lane with every second slot taken by monitor words, beyond its bandwidth
      {bcs / 2, 0.0, 100, 2.0, 40, 5, 0, 4, 24, 8, 2, true, 6.0 / 384},
      // ToA on at the design point, and on one lane past its bandwidth with four-beat records
      {bcs, 95.0, 500, 1.0, 200, 7, 2, 256, 48, 16, 16, false, 0.0, 0x180},
      {bcs / 2, 0.0, 100, 2.0, 40, 8, 0, 4, 24, 8, 2, true, 6.0 / 384, 0x180},
  };
  int failed_runs = 0;
  int checks = 0;
  int failed_checks = 0;
  for (const RunConfig& run_config : runs) {
    std::printf("[model] random run: %.0f kHz per pixel, %.3f clusters per half region, latency %d, %.1f MHz triggers, "
                "%d lanes setting, TOT_CTRL 0x%03x, seed %u\n",
                run_config.pixel_rate_khz, run_config.cluster_probability, run_config.latency,
                run_config.trigger_rate_mhz, run_config.lanes, run_config.tot_ctrl, run_config.seed);
    Checker check;
    run(run_config, check);
    checks += check.passed() + check.failed();
    failed_checks += check.failed();
    if (check.failed()) ++failed_runs;
  }

  const StreamConfig stream_runs[] = {
      {bcs, 4.0, 16, 1, 11, 2, 256, 48, 16, 20, 0.05},
      {bcs, 10.0, 100, 0, 12, 1, 256, 48, 16, 0, 0.2},
      {bcs / 2, 4.0, 1023, 2, 14, 2, 256, 48, 16, 1, 0.1},
      // Held LATENCY and FRAME_LENGTH writes, exit, and entry with the held values
      {bcs, 4.0, 100, 1, 15, 2, 256, 48, 16, 40, 0.05, 20, 3},
      {bcs, 4.0, 16, 3, 16, 2, 256, 48, 16, 40, 0.05, 300, 0},
      // Beyond the column bandwidth on one lane: refused frames, BUSY and truncation
      {bcs / 4, 40.0, 500, 3, 13, 0, 2, 1, 0, 4000, 0.02},
      // ToA on
      {bcs, 4.0, 16, 1, 17, 2, 256, 48, 16, 20, 0.05, 0, 0, 0x180},
  };
  for (const StreamConfig& run_config : stream_runs) {
    std::printf("[model] streaming run: %.0f kHz per pixel, latency %d, %d-BC frames, %d lanes setting, TOT_CTRL 0x%03x, "
                "seed %u\n",
                run_config.pixel_rate_khz, run_config.latency, 8 << run_config.frame_code, run_config.lanes,
                run_config.tot_ctrl, run_config.seed);
    if (run_config.next_latency) {
      std::printf("[model]   then latency %d, %d-BC frames written while streaming\n", run_config.next_latency,
                  8 << run_config.next_frame_code);
    }
    Checker check;
    run_stream(run_config, check);
    checks += check.passed() + check.failed();
    failed_checks += check.failed();
    if (check.failed()) ++failed_runs;
  }
  size_t total_runs = sizeof(runs) / sizeof(runs[0]) + sizeof(stream_runs) / sizeof(stream_runs[0]);
  std::printf("[model] %s: %zu runs, %d failed; %d checks, %d failed\n", failed_runs ? "FAIL" : "PASS", total_runs,
              failed_runs, checks, failed_checks);
  return failed_runs ? 1 : 0;
}
