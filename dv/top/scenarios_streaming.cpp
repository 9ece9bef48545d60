// Streaming mode scenarios

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "../model/jr_model.h"
#include "region_check.h"
#include "scenarios.h"
#include "spec_constants.h"

namespace harness {

namespace {

constexpr int kLanesOne = 0;
constexpr int kLanesTwo = 1;
constexpr int kLanesFour = 2;
constexpr int kFrameCodes = 4;
constexpr int kFrameLengthMax = 64;
constexpr int64_t kProgressBcs = 500;
constexpr int64_t kWatchdogEdges = 50000;
constexpr int64_t kLongWatchdogEdges = 200000;

// Room after a frame for its read to pass the columns, the builder and the lanes
constexpr int kReadoutMarginBcs = 120;

// ---------------------------------------------------------------------------
// Helpers

// Zero the BCID, then wait until the first window a stream can name counts from it
void send_bcr(Harness& h, int latency) {
  h.commands().queue({{kFrameBcr}, "bcr"});
  h.wait_commands();
  h.run_bcs(latency + 2 * kBcsPerFrame);
}

// Reset, lock, set the stream's latency and frame length, and zero the BCID
void stream_setup(Harness& h, int latency, int frame_code, int lanes_code) {
  h.start(lanes_code);
  h.write("LATENCY", static_cast<uint16_t>(latency));
  h.write("FRAME_LENGTH", static_cast<uint16_t>(frame_code));
  h.wait_commands();
  send_bcr(h, latency);
}

void enter_stream(Harness& h) {
  h.write("STREAM_CTRL", 1);
  h.wait_commands();
  h.progress("STREAM_CTRL.enable set");
}

// Clear the enable and wait past the next frame boundary, where the stream ends
void leave_stream(Harness& h) {
  h.write("STREAM_CTRL", 0);
  h.wait_commands();
  h.run_bcs(kFrameLengthMax + 4);
  h.progress("STREAM_CTRL.enable cleared");
}

void start_clusters(Harness& h, double rate_khz) {
  ClusterConfig clusters;
  clusters.pixel_rate_hz = rate_khz * 1e3;
  clusters.threshold_electrons = h.front_end().config().threshold_electrons;
  h.use_clusters(clusters);
}

void run_to_bc(Harness& h, int64_t bc) {
  if (h.bc() < bc) h.run_bcs(bc - h.bc());
}

int64_t stream_events(Harness& h) {
  int64_t count = 0;
  for (const auto& event : h.scoreboard().received()) count += event.stream;
  return count;
}

void run_stream(Harness& h, int64_t bcs) {
  int64_t end = h.bc() + bcs;
  while (h.bc() < end && !h.scoreboard().hung()) {
    h.run_bcs(std::min(kProgressBcs, end - h.bc()));
    char text[160];
    std::snprintf(text, sizeof(text), "stream: %" PRId64 " frame events, %" PRId64 " events compared, %d errors",
                  stream_events(h), h.scoreboard().events_compared(), h.errors());
    h.progress(text);
  }
}

// First window at or after this one that starts a frame of the given length, -1 before any BCR
int64_t frame_start_window(Harness& h, int64_t window, int frame_code) {
  int length = frame_length(frame_code);
  for (int64_t candidate = window; candidate < window + length; candidate++) {
    int bcid = h.bcid_of_window(candidate);
    if (bcid < 0) return -1;
    if (bcid % length == 0) return candidate;
  }
  return -1;
}

// Frames in consecutive command slots from the first free slot at or after a BC
int64_t place_frames(Harness& h, const std::vector<uint16_t>& frames, int64_t earliest_bc) {
  int64_t first = h.commands().frame_start_bc_at_or_after(
      std::max(h.commands().next_frame_bc() + kBcsPerFrame, earliest_bc));
  int64_t slot = first;
  for (uint16_t frame : frames) {
    h.commands().place_frame(slot, frame);
    slot += kBcsPerFrame;
  }
  return first;
}

// Lose lock, shift the command frame grid by some BCs, and lock again
void shift_command_grid(Harness& h, int bcs) {
  std::vector<uint16_t> bad(kBadFramesToLoseLock, make_frame(kSymbolInvalid, kSymbolInvalid));
  int64_t first = place_frames(h, bad, h.bc());
  run_to_bc(h, first + kBadFramesToLoseLock * kBcsPerFrame + 1);
  h.commands().stretch_line(bcs * kEdgesPerBc);
  h.lock();
  h.wait_commands();
  h.progress("command grid shifted by " + std::to_string(bcs) + " BCs");
}

// Every region checker must report no entry or staging row holding a trigger tag
void check_regions_empty(Harness& h, const std::string& when) {
  std::string error;
  std::vector<RegionTriggered> counts = read_region_triggered_counts(error);
  h.check(error.empty(), "region check " + when + ": " + error);
  size_t regions = static_cast<size_t>(h.core_cols() * 2 * h.region_rows());
  if (!h.check(counts.size() == regions, "region check " + when + ": " + std::to_string(counts.size()) +
                                             " region checkers expose chk_triggered_count, the slice has " +
                                             std::to_string(regions) + " regions")) {
    return;
  }
  int holding = 0;
  for (const auto& region : counts) {
    if (h.check(region.count == 0, "region check " + when + ": " + region.scope + " holds " +
                                        std::to_string(region.count) + " triggered entries or rows")) {
      continue;
    }
    holding++;
  }
  h.progress("region check " + when + ": " + std::to_string(regions - holding) + " of " +
             std::to_string(regions) + " regions hold no triggered entry");
}

// Triggered entries and rows summed over every region, and the most that one region holds
void check_regions_hold(Harness& h, int total, int most, const std::string& when) {
  std::string error;
  std::vector<RegionTriggered> counts = read_region_triggered_counts(error);
  int sum = 0;
  int largest = 0;
  for (const auto& region : counts) {
    sum += region.count;
    largest = std::max(largest, region.count);
  }
  h.check(error.empty() && sum == total && largest == most,
          "region check " + when + ": the regions hold " + std::to_string(sum) + " triggered entries or rows, " +
              std::to_string(largest) + " at most in one region, expected " + std::to_string(total) + " and " +
              std::to_string(most) + (error.empty() ? "" : " (" + error + ")"));
}

// Read a register and compare it with a value known from the stimulus alone
void expect_register(Harness& h, const std::string& name, int64_t expected) {
  int64_t value = h.read(name);
  char text[128];
  std::snprintf(text, sizeof(text), "%s reads %" PRId64 ", expected %" PRId64, name.c_str(), value, expected);
  h.check(value == expected, text);
}

bool streaming_now(Harness& h) {
  int64_t status = h.read("STATUS");
  return status >= 0 && ((status >> 3) & 1);
}

struct StreamTally {
  int frames = 0;
  int busy = 0;
  int truncated = 0;
  int matrix_reset = 0;
  int other = 0;
  int unknown = 0;
  int64_t hits = 0;
  std::set<int> codes;
};

StreamTally tally(Harness& h) {
  StreamTally result;
  for (const auto& event : h.scoreboard().received()) {
    if (!event.stream) {
      result.other++;
      result.unknown += event.tag_unknown;
      continue;
    }
    result.frames++;
    result.busy += event.busy;
    result.truncated += event.truncated;
    result.matrix_reset += event.matrix_reset_start || event.matrix_reset_end;
    result.hits += static_cast<int64_t>(event.hits.size());
    result.codes.insert(event.frame_code);
  }
  return result;
}

void print_tally(Harness& h) {
  StreamTally result = tally(h);
  std::string codes;
  for (int code : result.codes) codes += " " + std::to_string(frame_length(code));
  char text[240];
  std::snprintf(text, sizeof(text),
                "%d frame events (%" PRId64 " hits, %d BUSY, %d truncated, %d MATRIX_RESET, lengths%s), "
                "%d other events (%d TAG_UNKNOWN)",
                result.frames, result.hits, result.busy, result.truncated, result.matrix_reset,
                codes.empty() ? " none" : codes.c_str(), result.other, result.unknown);
  h.progress(text);
}

// Leave the mode, read everything out, then check the regions, the registers and the counters
void conclude_stream(Harness& h) {
  h.stop_clusters();
  h.set_bc_hook(nullptr);
  leave_stream(h);
  h.drain();
  h.check(!streaming_now(h), "STATUS.streaming is still set after the exit");
  for (const char* name : {"STREAM_CTRL", "FRAME_LENGTH", "LATENCY", "TRIG_IGNORED", "TAG_TIMEOUTS"}) {
    h.read_async(h.registers().address(name));
  }
  h.wait_commands();
  check_regions_empty(h, "at the end");
  h.check_counters();
  h.check_pixel_config();
  print_tally(h);
  h.check(tally(h).frames > 0, "no frame event was received");
}

// One hit in a rotating pixel of each window, so every frame has hits in every window
void hit_every_window(Harness& h, int step) {
  h.set_bc_hook([&h, step](int64_t bc) {
    int64_t window = bc + 6;
    int pixels = h.pixel_cols() * h.pixel_rows();
    int pixel = static_cast<int>((window * step) % pixels);
    h.hit(pixel / h.pixel_rows(), pixel % h.pixel_rows(), window, 1);
  });
}

// Pixel of region pixel i of region q in a core column
int region_pixel_col(int core_col, int region, int pixel) {
  return core_col * kPixelColsPerCoreCol + (region % 2) * kPixelColsPerRegion + pixel % kPixelColsPerRegion;
}
int region_pixel_row(int region, int pixel) {
  return (region / 2) * kPixelRowsPerRegion + pixel / kPixelColsPerRegion;
}

const ReceivedEvent* frame_event_at(Harness& h, int bcid) {
  for (const auto& event : h.scoreboard().received()) {
    if (event.stream && event.bcid == bcid) return &event;
  }
  return nullptr;
}

// ---------------------------------------------------------------------------
// Frame lengths and lanes

void frame_and_lanes(Harness& h, int frame_code, int lanes_code) {
  int latency = kLatencyMin + 20 * frame_code;
  stream_setup(h, latency, frame_code, lanes_code);
  h.write("MON_CTRL", 1);
  start_clusters(h, 60.0);
  enter_stream(h);
  run_stream(h, 1200);
  h.write("MON_CTRL", 0);
  conclude_stream(h);
  for (const auto& event : h.scoreboard().received()) {
    if (!event.stream) continue;
    if (!h.check(event.frame_code == frame_code, "frame event with length code " + std::to_string(event.frame_code) +
                                                     ", the stream runs code " + std::to_string(frame_code))) {
      break;
    }
  }
}

// ---------------------------------------------------------------------------
// Hits in the last windows of a frame at the minimum latency

void last_windows(Harness& h, int frame_code) {
  int length = frame_length(frame_code);
  stream_setup(h, kLatencyMin, frame_code, kLanesFour);
  enter_stream(h);
  h.run_bcs(2 * length + kLatencyMin);

  for (int round = 0; round < 4; round++) {
    int64_t first = frame_start_window(h, h.bc() + 8, frame_code);
    int64_t last = first + length - 1;
    int core_col = round % h.core_cols();
    int placed_last = 0;

    // Region 2 round holds the last four windows, region 3 the last window whole, region 0 the first
    int region = (2 * round) % (2 * h.region_rows());
    for (int back = 0; back < 4 && back < length; back++) {
      h.hit(region_pixel_col(core_col, region, back), region_pixel_row(region, back), last - back, 1);
      if (back == 0) placed_last++;
    }
    int full = (region + 3) % (2 * h.region_rows());
    for (int pixel = 0; pixel < kPixelsPerRegion; pixel++) {
      h.hit(region_pixel_col(core_col, full, pixel), region_pixel_row(full, pixel), last, 1 + pixel % 3);
      placed_last++;
    }
    int lone = (region + 5) % (2 * h.region_rows());
    h.hit(region_pixel_col(core_col, lone, 6), region_pixel_row(lone, 6), first, 2);

    // Once the last window is triggered and before its read arrives, the four windows of one region,
    // the full region and the lone hit are held as six triggered entries
    run_to_bc(h, last + kLatencyMin + kTriggerDelayK + 4);
    check_regions_hold(h, 6, 4, "before the read of frame " + std::to_string(round));

    // Nothing else is hit, so once the frame is read the regions must be empty while the stream goes on
    run_to_bc(h, last + kLatencyMin + kTriggerDelayK + length + kReadoutMarginBcs);
    check_regions_empty(h, "after frame " + std::to_string(round) + " (BCID " +
                               std::to_string(h.bcid_of_window(first)) + ")");
    const ReceivedEvent* event = frame_event_at(h, h.bcid_of_window(first));
    if (!h.check(event != nullptr, "no frame event with BCID " + std::to_string(h.bcid_of_window(first)))) continue;
    int seen_last = 0;
    for (const auto& hit : event->hits) seen_last += hit.offset == length - 1;
    h.check(seen_last == placed_last, "frame at BCID " + std::to_string(event->bcid) + " carries " +
                                          std::to_string(seen_last) + " hits in its last window, " +
                                          std::to_string(placed_last) + " were placed there");
  }
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// Smallest tag timeouts with every frame length

void small_tag_timeout(Harness& h, int timeout) {
  stream_setup(h, kLatencyMin, 0, kLanesFour);
  h.write("TAG_TIMEOUT", static_cast<uint16_t>(timeout));
  hit_every_window(h, 7);
  for (int code = 0; code < kFrameCodes; code++) {
    h.write("FRAME_LENGTH", static_cast<uint16_t>(code));
    enter_stream(h);
    run_stream(h, 3 * frame_length(code) + kLatencyMin + kTriggerDelayK);
    leave_stream(h);
    h.progress("frame length " + std::to_string(frame_length(code)) + " done with TAG_TIMEOUT " +
               std::to_string(timeout));
  }
  conclude_stream(h);
  expect_register(h, "TAG_TIMEOUTS", 0);
}

// ---------------------------------------------------------------------------
// Mode entry with command-triggered tags pending

void entry_with_pending_tags(Harness& h) {
  constexpr int kLatency = 40;
  stream_setup(h, kLatency, 1, kLanesTwo);
  h.write("TAG_TIMEOUT", 0);
  h.wait_commands();
  h.commands().set_auto_reads(false);

  // Tags 0 to 7 on consecutive BCs, one hit in each window
  int64_t first = h.commands().frame_start_bc_at_or_after(h.bc() + kLatency + 12);
  for (int i = 0; i < 8; i++) {
    h.commands().trigger_at(first + i, i / 4);
    h.hit(i, 2 * i, first + i - kLatency, 1);
  }
  run_to_bc(h, first + 8 + kTriggerDelayK + 4);
  expect_register(h, "TAGS_PENDING", 8);

  // Read 0 to 3 in triggered mode, enter the stream, then read 4 to 7 frames later
  for (int tag = 0; tag < 4; tag++) h.commands().read_tag(tag);
  h.wait_commands();
  enter_stream(h);
  start_clusters(h, 30.0);
  run_stream(h, 200);
  for (int tag = 4; tag < 8; tag++) {
    h.commands().read_tag(tag);
    run_stream(h, 40);
  }
  run_stream(h, 200);
  conclude_stream(h);

  for (int tag = 0; tag < 8; tag++) {
    int owner = 0;
    for (const auto& event : h.scoreboard().received()) {
      if (event.tag != tag || event.stream) continue;
      owner += !event.tag_unknown;
      h.check(!event.tag_unknown && event.hits.size() == 1,
              "tag " + std::to_string(tag) + " of a trigger command gave an event with " +
                  std::to_string(event.hits.size()) + " hits" + (event.tag_unknown ? " and TAG_UNKNOWN" : ""));
    }
    h.check(owner == 1, "tag " + std::to_string(tag) + " of a trigger command gave " + std::to_string(owner) +
                            " owner events");
  }
}

// ---------------------------------------------------------------------------
// LATENCY and FRAME_LENGTH written while streaming

// Place a register write in three command slots from a given slot
void place_write(Harness& h, const std::string& name, uint16_t value, int64_t slot) {
  for (uint16_t frame : write_register_frames(h.registers().address(name), value)) {
    h.commands().place_frame(slot, frame);
    slot += kBcsPerFrame;
  }
}

// An exit write released just after a frame boundary and an entry write before the next one: the
// stream never ends, so nothing is latched
void exit_and_entry_in_one_frame(Harness& h, int latency, int frame_code) {
  h.wait_commands();
  int64_t boundary = frame_start_window(h, h.bc() + 40 - latency, frame_code) + latency;
  int64_t slot = h.commands().frame_start_bc_at_or_after(boundary - 11);
  place_write(h, "STREAM_CTRL", 0, slot);
  place_write(h, "STREAM_CTRL", 1, slot + 3 * kBcsPerFrame);
  run_to_bc(h, slot + 7 * kBcsPerFrame);
  h.check(streaming_now(h), "an exit write and an entry write within one frame ended the stream");
  h.progress("exit and entry writes within one frame");
}

void held_write(Harness& h, const std::string& name, int from, int to, int lanes_code, double rate_khz) {
  bool latency_write = name == "LATENCY";
  int code = latency_write ? 1 : from;
  int latency = latency_write ? from : kLatencyMin;
  stream_setup(h, latency, code, lanes_code);
  start_clusters(h, rate_khz);
  enter_stream(h);
  run_stream(h, 300);

  // The write is held: reads return it, frames keep the latched values
  h.write(name, static_cast<uint16_t>(to));
  expect_register(h, name, to);
  size_t before = h.scoreboard().received().size();
  run_stream(h, 300);
  for (size_t i = before; i < h.scoreboard().received().size() && !latency_write; i++) {
    const ReceivedEvent& event = h.scoreboard().received()[i];
    if (!event.stream) continue;
    h.check(event.frame_code == from, "frame of length code " + std::to_string(event.frame_code) +
                                          " while the write of code " + std::to_string(to) + " is held");
  }
  if (frame_length(code) >= 16) exit_and_entry_in_one_frame(h, latency, code);
  run_stream(h, 200);

  // Exit, then enter again with frames still queued; the entry latches the new value
  leave_stream(h);
  enter_stream(h);
  before = h.scoreboard().received().size();
  run_stream(h, 400);
  bool seen_new = latency_write;
  for (size_t i = before; i < h.scoreboard().received().size(); i++) {
    const ReceivedEvent& event = h.scoreboard().received()[i];
    seen_new = seen_new || (event.stream && event.frame_code == to);
  }
  h.check(seen_new, "no frame of length code " + std::to_string(to) + " after the entry");
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// BC resets inside a frame

void bcr_in_frame(Harness& h, int frame_code, const std::vector<int>& offsets) {
  int length = frame_length(frame_code);
  stream_setup(h, kLatencyMin, frame_code, kLanesFour);
  start_clusters(h, 40.0);
  enter_stream(h);
  run_stream(h, 3 * length);

  for (int offset : offsets) {
    // Find a command slot whose BC reset gives BCID 0 to a window at this offset of its frame
    int64_t slot = -1;
    for (int attempt = 0; attempt < 2 && slot < 0; attempt++) {
      h.wait_commands();
      int64_t candidate = h.commands().frame_start_bc_at_or_after(h.bc() + 20);
      int found_offset = 0;
      for (int i = 0; i <= length / kBcsPerFrame; i++, candidate += kBcsPerFrame) {
        found_offset = h.bcid_of_window(candidate + kBcsPerFrame) % length;
        if (found_offset == offset) {
          slot = candidate;
          break;
        }
      }
      if (slot < 0) shift_command_grid(h, ((offset - found_offset) % kBcsPerFrame + kBcsPerFrame) % kBcsPerFrame);
    }
    if (!h.check(slot >= 0, "no command slot for a BC reset at frame offset " + std::to_string(offset))) continue;
    h.commands().place_frame(slot, kFrameBcr);
    run_to_bc(h, slot + kBcsPerFrame + 3 * length);
    h.progress("BC reset at frame offset " + std::to_string(offset));
  }
  run_stream(h, 200);
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// Single-lane saturation

// Half regions of eight hits in every other window, up to the rate at which the two columns
// drain them, so the lane and not the columns is the limit
void dense_half_regions(Harness& h, int per_two_windows) {
  h.set_bc_hook([&h, per_two_windows](int64_t bc) {
    int64_t window = bc + 6;
    if (window % 2 != 0) return;
    int regions = 2 * h.region_rows();
    for (int i = 0; i < per_two_windows; i++) {
      int64_t index = (window / 2) * per_two_windows + i;
      int core_col = static_cast<int>(index % h.core_cols());
      int region = static_cast<int>((index / h.core_cols()) % regions);
      int half = static_cast<int>((index / 7) % 2);
      for (int pixel = 8 * half; pixel < 8 * half + 8; pixel++) {
        h.hit(region_pixel_col(core_col, region, pixel), region_pixel_row(region, pixel), window, 1);
      }
    }
  });
}

void saturation_one_lane(Harness& h) {
  stream_setup(h, kLatencyMin, 0, kLanesOne);
  h.write("SIZE_CAP", 1);
  h.write("BUSY_HIGH", 32);
  h.write("BUSY_LOW", 8);
  h.wait_commands();
  enter_stream(h);
  dense_half_regions(h, 3);
  run_stream(h, 800);

  // Every pixel in every other window for a while: the columns fall behind and the tags run out
  h.set_bc_hook([&h](int64_t bc) {
    int64_t window = bc + 6;
    if (window % 2 != 0) return;
    for (int col = 0; col < h.pixel_cols(); col++) {
      for (int row = 0; row < h.pixel_rows(); row++) h.hit(col, row, window, 1);
    }
  });
  run_stream(h, 120);
  h.set_bc_hook(nullptr);
  start_clusters(h, 20.0);
  run_stream(h, 1600);
  conclude_stream(h);

  StreamTally result = tally(h);
  h.check(result.busy > 0, "no frame event carried BUSY");
  h.check(result.truncated > 0, "no frame event was truncated");
  int64_t refused = h.read("TRIG_REFUSED");
  h.check(refused > 0, "no frame was refused (TRIG_REFUSED reads " + std::to_string(refused) + ")");
}

// ---------------------------------------------------------------------------
// Resets of one domain in mid-stream

// Command BC that names the window at this offset of a frame, some BCs from now
int64_t bc_naming_offset(Harness& h, int latency, int frame_code, int offset) {
  return frame_start_window(h, h.bc() + 30 - latency, frame_code) + offset + latency;
}

void matrix_reset_in_stream(Harness& h, int offset) {
  constexpr int kCode = 1;
  stream_setup(h, kLatencyMin, kCode, kLanesTwo);
  start_clusters(h, 50.0);
  enter_stream(h);
  run_stream(h, 200);
  h.wait_commands();

  // End the reset in the cycle before a register read is released
  int64_t reset_bc = bc_naming_offset(h, kLatencyMin, kCode, offset);
  int64_t slot = h.commands().frame_start_bc_at_or_after(reset_bc + 12);
  int64_t end_edge = kEdgesPerBc * (slot + 2 * kBcsPerFrame) + kCommandReleasePhase;
  h.matrix_reset(kEdgesPerBc * reset_bc + 3, end_edge);
  int address = h.registers().address("TRIG_ACCEPTED");
  auto read = read_register_frames(address);
  h.scoreboard().expect_register_read(address);
  h.commands().place_frame(slot, read[0]);
  h.commands().place_frame(slot + kBcsPerFrame, read[1]);
  place_write(h, "CAL_AMP", 0x2A5, slot + 2 * kBcsPerFrame);
  h.progress("matrix reset from BC " + std::to_string(reset_bc) + " to edge " + std::to_string(end_edge));
  run_to_bc(h, slot + 6 * kBcsPerFrame);
  expect_register(h, "CAL_AMP", 0x2A5);
  run_stream(h, 300);
  conclude_stream(h);
}

void periphery_reset_in_stream(Harness& h, int offset) {
  constexpr int kCode = 1;
  stream_setup(h, kLatencyMin, kCode, kLanesTwo);
  start_clusters(h, 50.0);
  enter_stream(h);
  run_stream(h, 200);
  h.wait_commands();

  int64_t reset_bc = bc_naming_offset(h, kLatencyMin, kCode, offset);
  int64_t from = kEdgesPerBc * reset_bc + 8;
  int64_t to = from + kEdgesPerBc * 30 + 7;
  h.periphery_reset(from, to);
  h.progress("periphery reset from edge " + std::to_string(from) + " to edge " + std::to_string(to));
  h.run_edges(from + 1 - h.edge());

  // Sync frames up to the end of the reset and eight after it, then the first access
  int64_t frames_before = (to + kEdgesPerBc - h.commands().cursor_edge() + kEdgesPerFrame - 1) / kEdgesPerFrame;
  h.commands().send_sync_frames(static_cast<int>(std::max<int64_t>(0, frames_before)) + kSyncFramesAfterReset);
  expect_register(h, "CHIP_ID", h.registers().by_name("CHIP_ID").reset_value());
  expect_register(h, "STREAM_CTRL", 0);
  h.check(!streaming_now(h), "STATUS.streaming is set after a periphery reset");

  // Stream again
  h.write("LATENCY", kLatencyMin);
  h.write("FRAME_LENGTH", kCode);
  h.wait_commands();
  send_bcr(h, kLatencyMin);
  enter_stream(h);
  run_stream(h, 300);
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// Exit and entry under backpressure

// The two columns of the slice drain about one beat per BC together, which a whole lane carries, so
// every other slot goes to monitor words to make the lane the limit
void exit_entry_backpressure(Harness& h) {
  stream_setup(h, kLatencyMin, 1, kLanesOne);
  h.write("BUSY_HIGH", 32);
  h.write("BUSY_LOW", 8);
  h.write("SERVICE_RATIO", 2);
  h.write("MON_CTRL", 1);
  h.wait_commands();
  enter_stream(h);
  dense_half_regions(h, 3);
  run_stream(h, 400);
  for (int round = 0; round < 4; round++) {
    leave_stream(h);
    if (round % 2 == 1) h.write("FRAME_LENGTH", static_cast<uint16_t>((round + 2) % kFrameCodes));
    enter_stream(h);
    run_stream(h, 200);
    h.progress("exit and entry " + std::to_string(round) + " under backpressure, busy_o " +
               (h.model().busy() ? "high" : "low") + " in the model");
  }
  h.write("MON_CTRL", 0);
  conclude_stream(h);
  h.check(tally(h).busy > 0, "no frame event carried BUSY");
}

// ---------------------------------------------------------------------------
// Calibration and whole-slice hits

// Load one configuration byte into every pixel through the chains of every core column
void configure_every_pixel(Harness& h, uint8_t config) {
  h.write("PIXCFG_COL", 0x8000);
  h.write("PIXCFG_CTRL", 0);
  int bits = 8 * h.pixel_rows();
  for (int n = 0; n < bits; n += 2) {
    uint16_t word = 0;
    for (int step = 0; step < 2; step++) {
      int position = bits - 1 - (n + step);
      if ((config >> (position % 8)) & 1) word |= static_cast<uint16_t>(0xFF << (8 * step));
    }
    h.write("PIXCFG_DATA", word);
  }
  h.wait_commands();
  h.run_bcs(8);
  h.check_pixel_config();
}

void calibration_in_stream(Harness& h) {
  stream_setup(h, kLatencyMin, 2, kLanesFour);
  configure_every_pixel(h, 0x02);
  h.write("CAL_DELAY", 3);
  h.write("CAL_PHASE", 2);
  h.write("CAL_WIDTH", 1);
  h.write("CAL_AMP", 600);
  h.wait_commands();
  enter_stream(h);
  run_stream(h, 100);

  // Digital, analog and both, each into every pixel of the slice
  for (int mode : {1, 2, 3}) {
    place_frames(h, {cal_frame(mode & 1, mode & 2)}, h.bc() + 8);
    run_stream(h, 240);
    h.progress("injection mode " + std::to_string(mode) + " streamed");
  }
  conclude_stream(h);
}

void every_pixel_one_bc(Harness& h) {
  stream_setup(h, kLatencyMin, 0, kLanesFour);
  for (int code : {0, 3}) {
    int length = frame_length(code);
    h.write("FRAME_LENGTH", static_cast<uint16_t>(code));
    enter_stream(h);
    for (int place : {0, length / 2, length - 1}) {
      int64_t first = frame_start_window(h, h.bc() + 8, code);
      for (int col = 0; col < h.pixel_cols(); col++) {
        for (int row = 0; row < h.pixel_rows(); row++) h.hit(col, row, first + place, 2);
      }
      run_to_bc(h, first + length + kLatencyMin + kTriggerDelayK + 2 * kReadoutMarginBcs);
      const ReceivedEvent* event = frame_event_at(h, h.bcid_of_window(first));
      size_t pixels = static_cast<size_t>(h.pixel_cols() * h.pixel_rows());
      h.check(event != nullptr && event->hits.size() == pixels,
              "the frame of a window with every pixel hit (offset " + std::to_string(place) + ", length " +
                  std::to_string(length) + ") did not carry every pixel");
    }
    leave_stream(h);
  }
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// Entries of one frame across the timestamp wrap

// Hits in one region in every window around a wrap of the 11-bit timestamp, so that the region holds
// entries of one tag on both sides of it
int hits_around_wrap(Harness& h, int64_t wrap, int region) {
  constexpr int kReach = 8;
  run_to_bc(h, wrap - kReach - 12);
  for (int64_t window = wrap - kReach; window <= wrap + kReach; window++) {
    int pixel = static_cast<int>((window - wrap + kReach) % kPixelsPerRegion);
    h.hit(region_pixel_col(0, region, pixel), region_pixel_row(region, pixel), window, 1);
  }
  return 2 * kReach + 1;
}

void timestamp_wrap(Harness& h) {
  constexpr int64_t kWrap = int64_t{1} << kTimestampBits;

  // At the maximum latency first, so the frame's read waits about 1,000 BCs
  stream_setup(h, kLatencyMax, 3, kLanesFour);
  enter_stream(h);
  int placed = hits_around_wrap(h, kWrap, 12);
  run_to_bc(h, kWrap + kFrameLengthMax + kLatencyMax + kTriggerDelayK + kReadoutMarginBcs);
  leave_stream(h);

  // Then at L = 16 around the next wrap
  h.write("LATENCY", kLatencyMin);
  h.wait_commands();
  enter_stream(h);
  placed += hits_around_wrap(h, 2 * kWrap, 5);
  run_to_bc(h, 2 * kWrap + kFrameLengthMax + kLatencyMin + kTriggerDelayK + kReadoutMarginBcs);
  conclude_stream(h);
  h.check(tally(h).hits == placed, "the frame events hold " + std::to_string(tally(h).hits) + " hits, " +
                                       std::to_string(placed) + " were placed around the timestamp wraps");
}

// ---------------------------------------------------------------------------
// Trigger and read commands during a stream

void commands_in_stream(Harness& h) {
  constexpr int kLatency = 24;
  stream_setup(h, kLatency, 1, kLanesTwo);
  h.commands().set_read_delay(30);
  h.commands().set_trigger_rate(0.2);
  start_clusters(h, 30.0);
  run_stream(h, 100);

  // Trigger commands and their reads go on across the entry, the stream and the exit, so the
  // command queue is never idle and the mode writes are not waited for
  h.write("STREAM_CTRL", 1);
  run_stream(h, 300);

  // Read the tags that the next frames hold, as their frames are still open or pending
  int frame_reads = 0;
  for (int round = 0; round < 6; round++) {
    int newest = -1;
    for (const auto& event : h.scoreboard().received()) {
      if (event.stream) newest = event.tag;
    }
    if (newest >= 0) {
      h.commands().read_tag((newest + 1) % kNumTags);
      h.commands().read_tag((newest + 2) % kNumTags);
      frame_reads += 2;
    }
    run_stream(h, 60);
  }
  h.check(frame_reads > 0, "no frame event arrived to take a tag from");
  h.write("STREAM_CTRL", 0);
  run_stream(h, 200);
  h.commands().set_trigger_rate(0.0);
  conclude_stream(h);
  int64_t ignored = h.read("TRIG_IGNORED");
  h.check(ignored > 0, "no trigger position was ignored (TRIG_IGNORED reads " + std::to_string(ignored) + ")");
  h.check(tally(h).unknown > 0, "no read of a frame's tag gave a TAG_UNKNOWN event");
}

// ---------------------------------------------------------------------------
// Random stress

void random_stress(Harness& h, uint32_t seed) {
  std::mt19937 random(seed);
  auto draw = [&random](int low, int high) { return low + static_cast<int>(random() % static_cast<uint32_t>(high - low + 1)); };
  stream_setup(h, draw(kLatencyMin, 60), draw(0, kFrameCodes - 1), draw(kLanesOne, kLanesFour));
  start_clusters(h, draw(20, 80));
  enter_stream(h);
  const char* status[] = {"STATUS", "TRIG_ACCEPTED", "TRIG_REFUSED", "TRIG_IGNORED", "EVENTS_SENT", "TAGS_PENDING",
                          "FRAME_LENGTH", "LATENCY", "STREAM_CTRL"};
  int64_t end = h.bc() + 3000;
  while (h.bc() < end && !h.scoreboard().hung()) {
    int action = draw(0, 6);
    std::string what;
    switch (action) {
      case 0: {
        int enable = draw(0, 3) > 0 ? 1 : 0;
        h.write("STREAM_CTRL", static_cast<uint16_t>(enable));
        what = "STREAM_CTRL " + std::to_string(enable);
        break;
      }
      case 1: {
        int code = draw(0, kFrameCodes - 1);
        h.write("FRAME_LENGTH", static_cast<uint16_t>(code));
        what = "FRAME_LENGTH " + std::to_string(code);
        break;
      }
      case 2: {
        int latency = draw(kLatencyMin, 60);
        h.write("LATENCY", static_cast<uint16_t>(latency));
        what = "LATENCY " + std::to_string(latency);
        break;
      }
      case 3:
        h.commands().queue({{kFrameBcr}, "bcr"});
        what = "BC reset";
        break;
      case 4: {
        int tag = draw(0, kNumTags - 1);
        h.commands().read_tag(tag);
        what = "read of tag " + std::to_string(tag);
        break;
      }
      case 5: {
        const char* name = status[draw(0, static_cast<int>(sizeof(status) / sizeof(status[0])) - 1)];
        h.read_async(h.registers().address(name));
        what = std::string("read of ") + name;
        break;
      }
      default: {
        int rate = draw(5, 95);
        start_clusters(h, rate);
        what = "cluster rate " + std::to_string(rate) + " kHz";
        break;
      }
    }
    h.progress("random: " + what);
    run_stream(h, draw(30, 300));
  }
  conclude_stream(h);
}


// ---------------------------------------------------------------------------
// Configuration shift during a stream

// One short hit per window in its own pixel around a PIXCFG_DATA write, and a long pulse across it in
// each core column. A window takes the configuration in force in the BC that handles it, three BCs
// after the window, so the steps in BCs b + 1 and b + 2 of a write released in BC b mask windows
// b - 2 and b - 1, and a mask bit shifted in by the second step acts from window b. A pulse still high
// after the masked windows makes a new leading edge in window b, as does a short hit of window b - 1,
// which ends a few samples into window b.
void config_shift_in_stream(Harness& h, bool load_mask) {
  constexpr int kCode = 3;
  constexpr int kReach = 7;
  stream_setup(h, kLatencyMin, kCode, kLanesFour);
  h.write("PIXCFG_COL", load_mask ? 0x8000 : 0);
  h.write("PIXCFG_CTRL", load_mask ? 0 : 1);
  h.wait_commands();
  enter_stream(h);
  run_stream(h, 100);

  // The write is released in phase 10 of the BC four after its last frame starts
  int64_t slot = h.commands().frame_start_bc_at_or_after(h.bc() + 40);
  place_write(h, "PIXCFG_DATA", load_mask ? 0xFF00 : 0, slot);
  int64_t release = slot + 3 * kBcsPerFrame;

  // Short hits in pixel row 0 of both core columns when the write loads a mask bit there, else in
  // core column 0 from pixel row 4
  std::set<std::tuple<int, int, int64_t>> expected;
  for (int offset = -kReach; offset <= kReach + 1; offset++) {
    int index = offset + kReach;
    int col = load_mask ? index : index % kPixelColsPerCoreCol;
    int row = load_mask ? 0 : 4 + index / kPixelColsPerCoreCol;
    h.hit(col, row, release + offset, 1);
    bool masked = offset == -2 || offset == -1 || (load_mask && offset >= 0);
    if (!masked) expected.insert({col, row, release + offset});

    // The hit of window b - 1 is still high in window b
    if (offset == -1 && !load_mask) expected.insert({col, row, release});
  }

  // Long pulses, the one of core column 1 shifted only by the loading write
  for (int core_col = 0; core_col < 2; core_col++) {
    int col = core_col * kPixelColsPerCoreCol;
    h.hit(col, 20, release - kReach, 2 * kReach);
    expected.insert({col, 20, release - kReach});
    if (core_col == 0 || load_mask) expected.insert({col, 20, release});
  }
  h.progress("configuration write released in BC " + std::to_string(release) + ", hits in windows " +
             std::to_string(release - kReach) + " to " + std::to_string(release + kReach + 1));
  run_stream(h, 3 * kFrameLengthMax + kReadoutMarginBcs);

  // Windows of the delivered hits from their frame BCIDs, as no BC reset follows the setup
  int64_t bcid_origin = release - h.bcid_of_window(release);
  std::set<std::tuple<int, int, int64_t>> delivered;
  for (const auto& event : h.scoreboard().received()) {
    if (!event.stream) continue;
    for (const auto& hit : event.hits) delivered.insert({hit.col, hit.row, bcid_origin + event.bcid + hit.offset});
  }
  for (const auto& [col, row, window] : expected) {
    h.check(delivered.count({col, row, window}) == 1,
            "no hit of pixel (" + std::to_string(col) + "," + std::to_string(row) + ") in window " +
                std::to_string(window) + " (" + std::to_string(window - release) + " from the write)");
  }
  for (const auto& [col, row, window] : delivered) {
    h.check(expected.count({col, row, window}) == 1,
            "hit of pixel (" + std::to_string(col) + "," + std::to_string(row) + ") in window " +
                std::to_string(window) + " (" + std::to_string(window - release) + " from the write) was masked");
  }
  h.progress(std::to_string(delivered.size()) + " hits delivered, " + std::to_string(expected.size()) + " expected");
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// Non-owner reads behind slow frames

// Forget the host reads that the chip dropped for lack of places, once every read has settled, so that
// the drain does not wait for their events
void forget_dropped_reads(Harness& h) {
  h.wait_commands();
  h.run_bcs(kReadoutMarginBcs);
  h.run_until([&h] { return h.scoreboard().settled(h.stream()); }, 8000, "the reads to settle");
  size_t left = h.commands().reads().size();
  h.commands().reads().clear();
  if (left > 0) h.progress("forgot " + std::to_string(left) + " host reads without events");
}

// Frames of dense hits on one lane with half its slots taken by monitor words, so frame events back up
// in the event builder, then a run of read commands of frame tags and free tags. The non-owner reads
// wait behind the frame reads, fill the eight reads of the event builder and the 16 places of the
// read queue, and the rest are dropped. Every read gives a TAG_UNKNOWN event or is counted dropped.
void reads_behind_frames(Harness& h) {
  constexpr int kReads = 40;
  stream_setup(h, kLatencyMin, 3, kLanesOne);
  h.write("SERVICE_RATIO", 2);
  h.write("MON_CTRL", 1);
  h.wait_commands();
  h.scoreboard().set_allow_dropped_reads(true);
  enter_stream(h);
  dense_half_regions(h, 3);
  run_stream(h, 300);
  for (int i = 0; i < kReads; i++) h.commands().read_tag((7 * i) % kNumTags);
  run_stream(h, 400);
  h.write("MON_CTRL", 0);
  leave_stream(h);
  forget_dropped_reads(h);
  conclude_stream(h);

  int64_t dropped = h.read("READ_DROPPED");
  int64_t unknown = tally(h).unknown;
  h.check(dropped > 0, "no read was dropped, so the places were never full");
  h.check(dropped + unknown == kReads, std::to_string(unknown) + " TAG_UNKNOWN events and " + std::to_string(dropped) +
                                           " dropped reads for " + std::to_string(kReads) + " read commands");
}

// ---------------------------------------------------------------------------
// Matrix reset release phases

// A read issued in phase 10 up to the edge that first samples the fall of rst_bx_ni is flagged in its
// end only, and a later one, held through the reset, in its start and end. The reads are those of the
// triggers that matrix_reset_phases places for phase 10 of BCs s - 1, s and s + 1. Each is issued in
// the first of these BCs that its release allows, one BC after the read before it at the earliest.
// Returns whether one of them was issued at the edge that first samples the fall.
bool check_reads_at_start(Harness& h, int64_t start_bc, int64_t from, const std::map<int, int64_t>& read_sent,
                          size_t received_before) {
  constexpr int kReadIssuePhase = 10;
  constexpr int kInPhaseLast = 4;
  const auto& received = h.scoreboard().received();
  bool issued_at_fall = false;
  int64_t previous_issue_bc = start_bc - 2;
  for (int64_t read_bc = start_bc - 1; read_bc <= start_bc + 1; read_bc++) {
    int tag = -1;
    for (const auto& record : h.commands().trigger_log()) {
      if (record.command_bc == read_bc - kTriggerDelayK - 1) tag = record.tag;
    }
    std::string what = "read due in phase 10 of BC " + std::to_string(read_bc) + " (tag " + std::to_string(tag) + ")";
    auto sent = read_sent.find(tag);
    if (!h.check(tag >= 0 && sent != read_sent.end(), what + ": not sent before the reset")) continue;

    // Release in phase 10 of the BC in which the frame's last bit ends, or one later out of phase
    int64_t release_bc = (sent->second + kEdgesPerBc - 1 - kInPhaseLast) / kEdgesPerBc;
    int64_t issue_bc = std::max({read_bc, release_bc + 1, previous_issue_bc + 1});
    previous_issue_bc = issue_bc;
    bool issued = kEdgesPerBc * issue_bc + kReadIssuePhase <= from;
    issued_at_fall |= kEdgesPerBc * issue_bc + kReadIssuePhase == from;

    auto event = std::find_if(received.begin() + static_cast<std::ptrdiff_t>(received_before), received.end(),
                              [tag](const ReceivedEvent& item) { return item.tag == tag && !item.tag_unknown; });
    if (!h.check(event != received.end(), what + ": no event received")) continue;
    h.check(event->matrix_reset_end && event->matrix_reset_start != issued,
            what + ", issued in BC " + std::to_string(issue_bc) +
                (issued ? ": expected MATRIX_RESET in its end only" : ": expected MATRIX_RESET in its start and end"));
  }
  return issued_at_fall;
}

// Matrix resets that start and end at every clk_480 phase, with monitor words sent throughout, so the
// fill histogram shows which occupancy samples each reset clears. MON_CLEAR after each reset keeps a
// disagreement with its own reset. Each reset starts one BC later in a 16-BC frame than the one before,
// so that in streaming mode the starts meet the frame reads at every BC of a frame. In triggered mode
// three owner reads are due on the broadcast around the start, in phase 10 of BCs s - 1, s and s + 1
// for a start in BC s, and five triggers name the windows from m - 1 to m + 3 around the BC m that
// starts at the clk_bx edge that first samples the release.
void matrix_reset_phases(Harness& h, bool stream, const std::vector<std::pair<int, int>>& phases) {
  stream_setup(h, kLatencyMin, 1, kLanesFour);
  h.write("MON_CTRL", 1);
  h.wait_commands();
  start_clusters(h, 30.0);
  if (stream) {
    enter_stream(h);
  } else {
    h.commands().set_read_delay(4);
  }
  run_stream(h, 100);
  int disagreeing = 0;
  int index = 0;
  int reads_at_fall = 0;
  for (auto [start_phase, end_phase] : phases) {
    int errors = h.errors();
    size_t received_before = h.scoreboard().received().size();
    int64_t frame_bc = frame_start_window(h, h.bc() + 40 - kLatencyMin, 1) + kLatencyMin;
    int64_t start_bc = frame_bc + index % frame_length(1);
    int64_t from = kEdgesPerBc * start_bc + start_phase;
    int64_t to = kEdgesPerBc * (start_bc + 10) + end_phase;
    int64_t run_bc = (to + kEdgesPerBc - 1) / kEdgesPerBc + 1;
    if (!stream) {
      // Send a sync frame ahead of the triggers, so that the periodic one cannot delay their reads
      h.commands().place_frame(h.commands().frame_start_bc_at_or_after(start_bc - 24), kFrameSync);
      for (int64_t read_bc = start_bc - 1; read_bc <= start_bc + 1; read_bc++) {
        h.commands().trigger_at(read_bc - kTriggerDelayK - 1, -1);
      }
      for (int64_t window = run_bc - 2; window <= run_bc + 2; window++) h.commands().trigger_at(window + kLatencyMin, -1);
    }
    h.matrix_reset(from, to);

    // Note when the reads around the start were sent, before their events answer them
    run_to_bc(h, start_bc);
    std::map<int, int64_t> read_sent;
    for (const auto& read : h.commands().reads()) read_sent[read.tag] = read.sent_edge;
    run_to_bc(h, start_bc + 160);
    if (!stream) reads_at_fall += check_reads_at_start(h, start_bc, from, read_sent, received_before);

    // Clear the histogram and counters before the next reset
    h.write("MON_CLEAR", 1);
    h.wait_commands();
    disagreeing += h.errors() != errors;
    index++;
    h.progress("matrix reset from phase " + std::to_string(start_phase) + " of BC " + std::to_string(start_bc) +
               " to phase " + std::to_string(end_phase) + ", running from BC " + std::to_string(run_bc) +
               (h.errors() == errors ? ": no error" : ": " + std::to_string(h.errors() - errors) + " errors"));
  }
  h.progress(std::to_string(index) + " matrix resets, " + std::to_string(disagreeing) + " with an error");
  h.write("MON_CTRL", 0);
  if (stream) {
    conclude_stream(h);
    return;
  }
  h.stop_clusters();
  h.drain();
  h.check_counters();
  h.check_pixel_config();
  h.check(h.commands().directed_triggers_missed() == 0, "a directed trigger was placed too late");
  h.check(!h.scoreboard().received().empty(), "no event was received");
  h.progress(std::to_string(reads_at_fall) + " resets met a read issued at the edge that first samples the fall");
  h.check(reads_at_fall > 0, "no read was issued at the edge that first samples the fall of a matrix reset");
}

// Every start phase with every release phase
std::vector<std::pair<int, int>> every_phase_pair() {
  std::vector<std::pair<int, int>> pairs;
  for (int start_phase = 0; start_phase < kEdgesPerBc; start_phase++) {
    for (int end_phase = 0; end_phase < kEdgesPerBc; end_phase++) pairs.push_back({start_phase, end_phase});
  }
  return pairs;
}

// Every start phase with two release phases, so that every release phase comes twice
std::vector<std::pair<int, int>> crossed_phase_pairs() {
  std::vector<std::pair<int, int>> pairs;
  for (int start_phase = 0; start_phase < kEdgesPerBc; start_phase++) {
    pairs.push_back({start_phase, start_phase});
    pairs.push_back({start_phase, kEdgesPerBc - 1 - start_phase});
  }
  return pairs;
}

// ---------------------------------------------------------------------------
// Monitor words beside frame data

// Monitor words at a service ratio, with frame events on a lane count, so words wait for slots
void monitor_words_in_stream(Harness& h, int ratio, int lanes_code, double rate_khz) {
  stream_setup(h, kLatencyMin, 1, lanes_code);
  h.write("SERVICE_RATIO", static_cast<uint16_t>(ratio));
  h.write("MON_CTRL", 1);
  h.wait_commands();
  start_clusters(h, rate_khz);
  enter_stream(h);
  run_stream(h, 1500);
  h.write("MON_CTRL", 0);
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// Tag timeout lowered below the age of pending tags

// Command tags left pending with the timeout off, then a stream with TAG_TIMEOUT written below their
// age; the register reads and the reads of the tags show whether and when they time out
void timeout_lowered(Harness& h, bool stream) {
  constexpr int kLatency = 30;
  stream_setup(h, kLatency, 1, kLanesFour);
  h.write("TAG_TIMEOUT", 0);
  h.wait_commands();
  h.commands().set_auto_reads(false);
  int64_t first = h.commands().frame_start_bc_at_or_after(h.bc() + kLatency + 12);
  for (int i = 0; i < 4; i++) {
    h.commands().trigger_at(first + i, 5);
    h.hit(i, 3 * i, first + i - kLatency, 1);
  }
  run_to_bc(h, first + 300);
  if (stream) enter_stream(h);
  start_clusters(h, 10.0);
  h.write("TAG_TIMEOUT", 50);
  h.wait_commands();
  run_stream(h, 100);
  h.read("TAGS_PENDING");
  h.read("TAG_TIMEOUTS");
  for (int tag = 20; tag < 24; tag++) h.commands().read_tag(tag);
  run_stream(h, 200);
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// Monitor words beside non-owner events

// Read commands of free tags, one every few frames, while monitor words take service slots, with
// the stream off
void monitor_and_unknown_reads(Harness& h, int ratio, int lanes_code, int reads) {
  stream_setup(h, kLatencyMin, 1, lanes_code);
  h.write("SERVICE_RATIO", static_cast<uint16_t>(ratio));
  h.write("MON_CTRL", 1);
  h.wait_commands();
  start_clusters(h, 6.0);
  for (int i = 0; i < 120; i++) {
    if (i < reads) h.commands().read_tag((5 * i) % kNumTags);
    h.run_bcs(4 + (i % 5) * 4);
  }
  run_stream(h, 200);
  h.write("MON_CTRL", 0);
  enter_stream(h);
  run_stream(h, 100);
  conclude_stream(h);
}

// Matrix resets of a few clk_480 cycles from one phase, eight times in a stream under clusters
void short_matrix_resets(Harness& h, int length, int phase) {
  stream_setup(h, kLatencyMin, 1, kLanesFour);
  start_clusters(h, 60.0);
  enter_stream(h);
  run_stream(h, 100);
  for (int round = 0; round < 8; round++) {
    int errors = h.errors();
    int64_t from = kEdgesPerBc * (h.bc() + 10) + phase;
    h.matrix_reset(from, from + length);
    run_stream(h, 120);
    h.progress("matrix reset of " + std::to_string(length) + " cycles from edge " + std::to_string(from) +
               (h.errors() == errors ? ": no error" : ": " + std::to_string(h.errors() - errors) + " errors"));
  }
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// Short periphery resets

// Periphery resets of a few clk_480 cycles to a few BCs, started at the given phases, each followed by
// lock, a register read and, in streaming mode, a new stream. In triggered mode six triggers and their
// reads follow each reset, and at least five of their events must be compared with the model.
void short_periphery_resets(Harness& h, bool stream, const std::vector<int>& lengths, const std::vector<int>& phases) {
  constexpr int kTriggersAfterReset = 6;
  constexpr int kEventsAfterReset = 5;
  stream_setup(h, kLatencyMin, 1, kLanesFour);
  start_clusters(h, 20.0);
  if (stream) enter_stream(h);
  run_stream(h, 100);
  for (int length : lengths) {
    for (int phase : phases) {
      h.wait_commands();
      int64_t from = kEdgesPerBc * (h.bc() + 8) + phase;
      int64_t to = from + length;
      int errors = h.errors();
      h.periphery_reset(from, to);
      h.run_edges(from + 1 - h.edge());
      int64_t frames_before = (to + kEdgesPerBc - h.commands().cursor_edge() + kEdgesPerFrame - 1) / kEdgesPerFrame;
      h.commands().send_sync_frames(static_cast<int>(std::max<int64_t>(0, frames_before)) + kSyncFramesAfterReset);
      expect_register(h, "STREAM_CTRL", 0);
      h.write("LATENCY", kLatencyMin);
      h.write("FRAME_LENGTH", 1);
      h.wait_commands();
      send_bcr(h, kLatencyMin);
      int64_t compared = h.scoreboard().events_compared();
      if (stream) {
        enter_stream(h);
        run_stream(h, 40);
      } else {
        // Trigger six BCs five apart, each with a hit of its own, then wait for their events
        h.commands().set_read_delay(kLatencyMin + 8);
        int64_t first = h.commands().frame_start_bc_at_or_after(h.bc() + 24);
        for (int i = 0; i < kTriggersAfterReset; i++) {
          h.hit(i, 3 * i, first + 5 * i - kLatencyMin, 1);
          h.commands().trigger_at(first + 5 * i, -1);
        }
        run_stream(h, 40);
        h.run_until([&h, compared] { return h.scoreboard().events_compared() - compared >= kTriggersAfterReset; }, 400,
                    "the events of the triggers after the reset");
        int64_t events = h.scoreboard().events_compared() - compared;
        h.check(events >= kEventsAfterReset, std::to_string(events) + " events compared after the reset, expected at least " +
                                                 std::to_string(kEventsAfterReset));
      }
      h.progress("periphery reset of " + std::to_string(length) + " cycles from phase " + std::to_string(phase) +
                 (h.errors() == errors ? ": no error" : ": " + std::to_string(h.errors() - errors) + " errors"));
    }
  }

  // Close the triggered variant on its events, as it makes no frames
  if (stream) {
    conclude_stream(h);
  } else {
    h.stop_clusters();
    h.drain();
    h.check_counters();
    h.check_pixel_config();
    h.check(!h.scoreboard().received().empty(), "no event was received");
    h.check(h.commands().directed_triggers_missed() == 0, "a directed trigger was placed too late");
  }
}

// ---------------------------------------------------------------------------
// Event counter reads beside frame ends

// Reads of EVENTS_SENT at drifting distances from the ends of short frames on two lanes, so that some
// reads are released between the end of an event and the entry of its end block into the block queue
void events_sent_reads(Harness& h) {
  stream_setup(h, kLatencyMin, 0, kLanesTwo);
  start_clusters(h, 60.0);
  enter_stream(h);
  run_stream(h, 40);
  int address = h.registers().address("EVENTS_SENT");
  for (int i = 0; i < 200; i++) {
    h.read_async(address);
    h.run_bcs(9 + i % 7);
  }
  run_stream(h, 40);
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// Matrix reset at the column beats of a frame event

// One frame pattern, hits at offset 6 in core column 0 and at offset 11 in two regions of column 1,
// repeated with a matrix reset that falls one clk_480 edge later each time. The falls cover the cycles
// in which the event builder takes the last beat of column 0 and the two beats of column 1.
void matrix_reset_at_beats(Harness& h) {
  constexpr int kCode = 1;
  constexpr int kResetBcs = 3;
  constexpr int kFirstFallEdge = 730;
  constexpr int kFalls = 10;
  stream_setup(h, kLatencyMin, kCode, kLanesFour);
  enter_stream(h);
  run_stream(h, 40);
  for (int step = 0; step < kFalls; step++) {
    int64_t first = frame_start_window(h, h.bc() + 20, kCode);
    for (int row = 9; row <= 12; row++) h.hit(0, row, first + 6, 1);
    for (int row : {22, 23, 30, 31}) h.hit(10, row, first + 11, 1);
    int64_t from = kEdgesPerBc * first + kFirstFallEdge + step;
    h.matrix_reset(from, from + kEdgesPerBc * kResetBcs);
    h.progress("frame from window " + std::to_string(first) + ", matrix reset from edge " + std::to_string(from));
    run_to_bc(h, first + 120);
  }
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// Periphery reset at the last byte of a frame event

// Periphery reset of a few cycles that ends in phase 5 of a BC on the command frame grid, then lock, set
// up and stream again on one lane. Every command after the sync frames is placed in a fixed slot, so
// that everything after the reset is timed from its end alone.
int64_t periphery_reset_and_restart(Harness& h, int64_t from, int frame_code) {
  constexpr int kResetEdges = 30;
  constexpr int kEndPhase = 5;
  int64_t end_bc = ((from + kResetEdges) / kEdgesPerBc / kBcsPerFrame + 1) * kBcsPerFrame;
  int64_t to = kEdgesPerBc * end_bc + kEndPhase;
  h.periphery_reset(from, to);
  h.run_edges(from + 1 - h.edge());
  int64_t cursor = h.commands().cursor_edge();
  int64_t frames_before = std::max<int64_t>(0, (to + kEdgesPerBc - cursor + kEdgesPerFrame - 1) / kEdgesPerFrame);
  h.commands().send_sync_frames(static_cast<int>(frames_before) + kSyncFramesAfterReset);

  // Read STREAM_CTRL, set the stream up, zero the BCID and enter the stream, each in its own slot
  int64_t slot = cursor / kEdgesPerBc + kBcsPerFrame * (frames_before + kSyncFramesAfterReset);
  int address = h.registers().address("STREAM_CTRL");
  h.scoreboard().expect_register_read(address);
  for (uint16_t frame : read_register_frames(address)) {
    h.commands().place_frame(slot, frame);
    slot += kBcsPerFrame;
  }
  place_write(h, "LATENCY", kLatencyMin, slot);
  place_write(h, "FRAME_LENGTH", static_cast<uint16_t>(frame_code), slot + 3 * kBcsPerFrame);
  place_write(h, "LANES", kLanesOne, slot + 6 * kBcsPerFrame);
  h.commands().place_frame(slot + 9 * kBcsPerFrame, kFrameBcr);
  int64_t entry = h.commands().frame_start_bc_at_or_after(slot + 10 * kBcsPerFrame + kLatencyMin + 2 * kBcsPerFrame);
  place_write(h, "STREAM_CTRL", 1, entry);
  run_to_bc(h, entry + 4 * kBcsPerFrame);
  return to;
}

// One frame pattern on one lane after a periphery reset, with a second periphery reset that starts one
// clk_480 edge later from round to round, across the cycles in which the lane sends the last bytes of
// the frame event. Each round is timed from the end of the reset before it, so the event ends in the
// same cycle every round. An event whose last byte is cut must not be predicted, and one whose last
// byte was sent must arrive.
void periphery_reset_at_last_byte(Harness& h) {
  constexpr int kCode = 1;
  constexpr int kFrameAfterResetBcs = 150;
  constexpr int kFirstFallEdges = 2604;
  constexpr int kFalls = 10;
  stream_setup(h, kLatencyMin, kCode, kLanesOne);
  int64_t end = periphery_reset_and_restart(h, kEdgesPerBc * (h.bc() + 8), kCode);
  for (int fall = 0; fall < kFalls; fall++) {
    int64_t first = frame_start_window(h, end / kEdgesPerBc + kFrameAfterResetBcs, kCode);
    h.check(first > h.bc() + kBcsPerFrame, "the frame after the reset is already due");
    for (int row = 9; row <= 12; row++) h.hit(0, row, first + 6, 1);
    for (int row : {22, 23, 30, 31}) h.hit(10, row, first + 11, 1);
    int64_t from = end + kFirstFallEdges + fall;
    h.progress("frame from window " + std::to_string(first) + " after a reset ending at edge " + std::to_string(end) +
               ", periphery reset from edge " + std::to_string(from));
    end = periphery_reset_and_restart(h, from, kCode);
  }
  run_stream(h, 40);
  conclude_stream(h);
}

// Register reads a few BCs apart on one lane while monitor words flow. Each read is released in phase 10,
// so some of their words are pending just as a slot is decided in phase 0 of the next BC, and a read word
// sent one slot early or late moves the next monitor word into another BC and changes its value.
void register_reads_beside_monitor_words(Harness& h) {
  constexpr int kReads = 150;
  stream_setup(h, kLatencyMin, 1, kLanesOne);
  h.write("SERVICE_RATIO", 2);
  h.write("MON_CTRL", 1);
  h.wait_commands();
  start_clusters(h, 20.0);
  enter_stream(h);
  run_stream(h, 50);
  int address = h.registers().address("TAGS_PENDING");
  for (int i = 0; i < kReads; i++) {
    h.read_async(address);
    h.run_bcs(4 + i % 3);
  }
  h.progress(std::to_string(kReads) + " register reads sent beside monitor words");
  run_stream(h, 100);
  h.write("MON_CTRL", 0);
  conclude_stream(h);
}

// ---------------------------------------------------------------------------
// Discard reads ahead of a non-owner read

// Command triggers of tags in each half of the tag table are left unread and time out, and a read
// command of a free tag is released one BC after each timeout. BUSY_HIGH = 1 on one lane makes busy_o
// show the cycle in which the non-owner event enters the block queue, which follows the end of the
// discard read ahead of it, and so the BC in which the discard read went to the columns.
void discard_read_timing(Harness& h) {
  constexpr int kProbeTag = 63;
  stream_setup(h, kLatencyMin, 1, kLanesOne);
  h.write("BUSY_HIGH", 1);
  h.write("BUSY_LOW", 0);
  h.wait_commands();
  h.commands().set_auto_reads(false);
  for (int timeout : {1, 5}) {
    h.write("TAG_TIMEOUT", static_cast<uint16_t>(timeout));
    h.wait_commands();
    for (int tag : {0, 28, 32, 60}) {
      int64_t first = h.commands().frame_start_bc_at_or_after(h.bc() + 20);
      h.hit(0, tag % h.pixel_rows(), first - kLatencyMin, 1);
      h.commands().trigger_at(first, tag / kBcsPerFrame);

      // Release the read in the first BC after the timeout that a frame start allows
      int64_t timeout_bc = first + kTriggerDelayK + timeout;
      int64_t read_bc = h.commands().frame_start_bc_at_or_after(timeout_bc + 1 - kBcsPerFrame);
      h.commands().place_frame(read_bc, read_frame(kProbeTag));
      h.progress("tag " + std::to_string(tag) + " times out in BC " + std::to_string(timeout_bc) +
                 ", read command released in BC " + std::to_string(read_bc + kBcsPerFrame));
      run_to_bc(h, first + 100);
    }
  }
  h.commands().set_auto_reads(true);
  h.write("TAG_TIMEOUT", 0);
  h.drain();
  h.check_counters();
}

// ---------------------------------------------------------------------------
// Long random mix, outside CI

constexpr int64_t kLongRandomBcs = 16000;
constexpr int kLongRandomSeeds = 1000;

struct LongState {
  std::mt19937 random;
  int latency_register = 0;
  int latency_in_force = 0;
  bool latency_held = false;
  bool streaming = false;
  double rate_khz = 0.0;
  bool pixel_config_loaded = false;
  int64_t first_bcr_bc = 0;

  explicit LongState(uint32_t seed) : random(seed) {}
  int draw(int low, int high) { return low + static_cast<int>(random() % static_cast<uint32_t>(high - low + 1)); }
  bool chance(int percent) { return draw(0, 99) < percent; }
};

// Mostly short latencies, with a share of long ones up to the maximum
int long_latency(LongState& state) {
  int pick = state.draw(0, 99);
  if (pick < 55) return state.draw(kLatencyMin, 64);
  if (pick < 80) return state.draw(65, 300);
  if (pick < 90) return state.draw(900, kLatencyMax - 1);
  return kLatencyMax;
}

double long_rate(LongState& state) {
  int pick = state.draw(0, 99);
  if (pick < 10) return 0.0;
  if (pick < 35) return state.draw(1, 10);
  if (pick < 85) return state.draw(15, 80);
  return state.draw(120, 300);
}

void long_clusters(Harness& h, LongState& state, double rate_khz) {
  state.rate_khz = rate_khz;
  if (rate_khz > 0) start_clusters(h, rate_khz);
  else h.stop_clusters();
}

// A pulse placed directly in the front end, skipped where it would overlap a pulse of the same pixel
bool try_hit(Harness& h, int col, int row, int64_t window, int tot_bcs) {
  int64_t rise = kEdgesPerBc * window + h.window_phase() + 3;
  int64_t length = tot_bcs > 0 ? int64_t{kEdgesPerBc} * tot_bcs : 2;
  return h.front_end().add_pulse({col, row, rise, rise + length});
}

// Latency write that acts at once while the stream is off
void long_write_latency(Harness& h, LongState& state, int latency) {
  h.write("LATENCY", static_cast<uint16_t>(latency));
  state.latency_register = latency;
  state.latency_in_force = latency;
  state.latency_held = false;
}

// Random bytes into the first two pixel rows of every chain, so some pixels are masked or injected
void long_pixel_config(Harness& h, LongState& state) {
  h.write("PIXCFG_COL", 0x8000);
  h.write("PIXCFG_CTRL", 0);
  constexpr int kSteps = 16;
  const int percent_set[8] = {8, 50, 50, 50, 50, 50, 50, 50};
  for (int step = 0; step < kSteps; step += 2) {
    uint16_t word = 0;
    for (int half = 0; half < 2; half++) {
      int bit = (kSteps - 1 - (step + half)) % 8;
      for (int chain = 0; chain < 8; chain++) {
        if (state.chance(percent_set[bit])) word |= static_cast<uint16_t>(1u << (8 * half + chain));
      }
    }
    h.write("PIXCFG_DATA", word);
  }
  h.write("CAL_AMP", static_cast<uint16_t>(state.draw(40, 800)));
  h.wait_commands();
  state.pixel_config_loaded = true;
  h.progress("random configuration in pixel rows 0 and 1");
}

void long_enter(Harness& h, LongState& state) {
  // The first window that the entry names must count from the first BC reset after a periphery reset
  run_to_bc(h, state.first_bcr_bc + state.latency_register + 2 * kBcsPerFrame);
  h.write("STREAM_CTRL", 1);
  h.wait_commands();
  state.streaming = true;
  state.latency_in_force = state.latency_register;
  state.latency_held = false;
  h.commands().set_latency(state.latency_in_force);
  h.progress("STREAM_CTRL.enable set, latency " + std::to_string(state.latency_in_force));
}

void long_leave(Harness& h, LongState& state) {
  h.commands().set_trigger_rate(0.0);
  leave_stream(h);
  state.streaming = false;
  if (state.latency_held || state.latency_register != state.latency_in_force) {
    long_write_latency(h, state, state.latency_register);
    h.wait_commands();
  }
}

// Periphery reset in mid-stream, then lock, set up and stream again
void long_periphery_reset(Harness& h, LongState& state, int frame_code) {
  h.commands().set_trigger_rate(0.0);
  h.wait_commands();
  // Draw a share of resets of a few clk_480 cycles, the others up to 40 BCs, ending at any phase
  int64_t from = kEdgesPerBc * (h.bc() + state.draw(6, 30)) + state.draw(0, 11);
  int64_t to = state.chance(30) ? from + state.draw(2, 48) : from + kEdgesPerBc * state.draw(2, 40) + state.draw(0, 11);
  h.periphery_reset(from, to);
  h.progress("periphery reset from edge " + std::to_string(from) + " to edge " + std::to_string(to));
  h.run_edges(from + 1 - h.edge());
  int64_t frames_before = (to + kEdgesPerBc - h.commands().cursor_edge() + kEdgesPerFrame - 1) / kEdgesPerFrame;
  h.commands().send_sync_frames(static_cast<int>(std::max<int64_t>(0, frames_before)) + kSyncFramesAfterReset);
  expect_register(h, "STREAM_CTRL", 0);
  state.streaming = false;
  state.pixel_config_loaded = false;

  // Registers are back at reset, so set what the stream needs
  int latency = long_latency(state);
  long_write_latency(h, state, latency);
  h.write("FRAME_LENGTH", static_cast<uint16_t>(frame_code));
  h.write("LANES", static_cast<uint16_t>(state.draw(kLanesOne, kLanesFour)));
  h.wait_commands();
  send_bcr(h, latency);
  state.first_bcr_bc = h.bc() - latency - 2 * kBcsPerFrame;
  long_enter(h, state);
}

// Trigger commands while the stream is off: some read at random delays, some left pending unread
void long_command_triggers(Harness& h, LongState& state) {
  h.commands().set_read_delay(state.draw(4, 200));
  h.commands().set_trigger_rate(state.draw(1, 30) / 100.0);
  run_stream(h, state.draw(40, 300));
  h.commands().set_trigger_rate(0.0);
  if (state.chance(50)) {
    h.commands().set_auto_reads(false);
    // Triggers of one frame share its tag base, so name one frame's positions and a base whose tags
    // the host holds free, so that it knows every tag these triggers take
    int64_t first = h.commands().frame_start_bc_at_or_after(h.bc() + 16);
    int count = state.draw(1, kBcsPerFrame);
    int base = state.draw(0, 15);
    auto base_free = [&h, count](int candidate) {
      for (int position = 0; position < count; position++) {
        if (h.commands().tags().state(candidate * kBcsPerFrame + position) != HostTags::State::kFree) return false;
      }
      return true;
    };
    for (int step = 0; step < 16 && !base_free(base); step++) base = (base + 1) % 16;
    if (base_free(base)) {
      for (int position = 0; position < count; position++) h.commands().trigger_at(first + position, base);
    }
    run_to_bc(h, first + count + 16);
    h.commands().set_auto_reads(true);
    h.progress(std::to_string(count) + " trigger commands left pending without reads");
  }
}

// Read every tag that the host triggered and has not read, so no command tag stays pending
void long_read_pending_tags(Harness& h) {
  for (int tag = 0; tag < kNumTags; tag++) {
    if (h.commands().tags().state(tag) == HostTags::State::kTriggered) h.commands().read_tag(tag);
  }
}

// Idle between streams: settle, change lanes, latency and frame length, and trigger by command
void long_idle(Harness& h, LongState& state) {
  if (state.chance(60)) {
    forget_dropped_reads(h);
    h.drain();
    h.progress("idle: drained");
    if (state.chance(50)) {
      int lanes = state.draw(kLanesOne, kLanesFour);
      h.write("LANES", static_cast<uint16_t>(lanes));
      h.progress("idle: LANES " + std::to_string(lanes));
    }
  }
  if (state.chance(50)) long_write_latency(h, state, long_latency(state));
  if (state.chance(60)) h.write("FRAME_LENGTH", static_cast<uint16_t>(state.draw(0, kFrameCodes - 1)));
  if (state.chance(40)) h.write("TAG_TIMEOUT", static_cast<uint16_t>(state.draw(0, 3) == 0 ? 0 : state.draw(1, 120)));
  h.wait_commands();
  long_clusters(h, state, long_rate(state));
  if (state.chance(60)) long_command_triggers(h, state);
}

// Long pulses in one region, with short hits in the windows after them, so later windows of a frame
// reach the buffer before the earlier rows leave staging
void long_pulses(Harness& h, LongState& state) {
  int core_col = state.draw(0, h.core_cols() - 1);
  int region = state.draw(0, 2 * h.region_rows() - 1);
  int64_t window = h.bc() + state.draw(12, 30);
  int pulses = state.draw(1, 4);
  for (int i = 0; i < pulses; i++) {
    int pixel = state.draw(0, kPixelsPerRegion - 1);
    try_hit(h, region_pixel_col(core_col, region, pixel), region_pixel_row(region, pixel), window + i,
            state.draw(14, 62));
  }
  int shorts = state.draw(1, 8);
  for (int i = 0; i < shorts; i++) {
    int pixel = state.draw(0, kPixelsPerRegion - 1);
    try_hit(h, region_pixel_col(core_col, region, pixel), region_pixel_row(region, pixel),
            window + pulses + state.draw(0, 20), state.draw(0, 3));
  }
  h.progress("long pulses in region " + std::to_string(region) + " of core column " + std::to_string(core_col));
}

// Every pixel of the slice, or of one core column, in one window
void long_burst(Harness& h, LongState& state) {
  int64_t window = h.bc() + state.draw(12, 30);
  int only = state.chance(50) ? state.draw(0, h.core_cols() - 1) : -1;
  int placed = 0;
  for (int col = 0; col < h.pixel_cols(); col++) {
    if (only >= 0 && col / kPixelColsPerCoreCol != only) continue;
    for (int row = 0; row < h.pixel_rows(); row++) placed += try_hit(h, col, row, window, state.draw(1, 3));
  }
  h.progress("burst of " + std::to_string(placed) + " hits in window " + std::to_string(window));
}

void long_stream_action(Harness& h, LongState& state, int& frame_code) {
  std::string what;
  int action = state.draw(0, 99);
  if (action < 14) {
    double rate = long_rate(state);
    long_clusters(h, state, rate);
    what = "cluster rate " + std::to_string(static_cast<int>(rate)) + " kHz";
  } else if (action < 20) {
    h.commands().queue({{kFrameBcr}, "bcr"});
    what = "BC reset";
  } else if (action < 26) {
    int tag = state.draw(0, kNumTags - 1);
    h.commands().read_tag(tag);
    what = "read of tag " + std::to_string(tag);
  } else if (action < 31) {
    const char* names[] = {"STATUS", "TRIG_ACCEPTED", "TRIG_REFUSED", "TRIG_IGNORED", "EVENTS_SENT",
                           "TAGS_PENDING", "FRAME_LENGTH", "LATENCY", "STREAM_CTRL", "TAG_TIMEOUTS"};
    const char* name = names[state.draw(0, static_cast<int>(sizeof(names) / sizeof(names[0])) - 1)];
    h.read_async(h.registers().address(name));
    what = std::string("read of ") + name;
  } else if (action < 37) {
    if (state.chance(50)) {
      // An exit and entry may latch it at once, so keep its first window after the first BC reset
      int64_t reach = h.bc() - state.first_bcr_bc - 2 * kBcsPerFrame;
      int latency = static_cast<int>(std::max<int64_t>(kLatencyMin, std::min<int64_t>(long_latency(state), reach)));
      h.write("LATENCY", static_cast<uint16_t>(latency));
      h.commands().set_latency(state.latency_in_force);
      state.latency_register = latency;
      state.latency_held = true;
      what = "held LATENCY " + std::to_string(latency);
    } else {
      frame_code = state.draw(0, kFrameCodes - 1);
      h.write("FRAME_LENGTH", static_cast<uint16_t>(frame_code));
      what = "held FRAME_LENGTH " + std::to_string(frame_code);
    }
  } else if (action < 42) {
    // Exit and entry writes a random time apart: the exit is cancelled or the entry latches
    h.write("STREAM_CTRL", 0);
    h.wait_commands();
    run_stream(h, state.draw(0, 80));
    h.write("STREAM_CTRL", 1);
    h.wait_commands();
    what = "exit and entry writes";
  } else if (action < 48) {
    if (state.chance(40)) {
      h.write("CAL_DELAY", static_cast<uint16_t>(state.draw(0, 40)));
      h.write("CAL_WIDTH", static_cast<uint16_t>(state.draw(0, 12)));
      h.write("CAL_PHASE", static_cast<uint16_t>(state.draw(0, 11)));
    }
    int mode = state.draw(1, 3);
    h.commands().queue({{cal_frame(mode & 1, mode & 2)}, "cal"});
    what = "injection mode " + std::to_string(mode);
  } else if (action < 53) {
    h.wait_commands();
    // End the reset off phase 0, where the model and the chip count the fill histogram differently
    // (stream_matrix_reset_phases)
    int64_t from = kEdgesPerBc * (h.bc() + state.draw(6, 30)) + state.draw(0, 11);
    int64_t to = kEdgesPerBc * (from / kEdgesPerBc + state.draw(1, 40)) + state.draw(1, 11);
    h.matrix_reset(from, to);
    run_to_bc(h, to / kEdgesPerBc + 2);
    what = "matrix reset from edge " + std::to_string(from) + " to edge " + std::to_string(to);
  } else if (action < 55) {
    long_periphery_reset(h, state, frame_code);
    what = "periphery reset";
  } else if (action < 62) {
    if (state.latency_held) {
      what = "no trigger commands while a latency write is held";
    } else {
      h.commands().set_read_delay(state.draw(4, 100));
      h.commands().set_trigger_rate(state.draw(2, 30) / 100.0);
      run_stream(h, state.draw(20, 200));
      h.commands().set_trigger_rate(0.0);
      what = "trigger commands in the stream";
    }
  } else if (action < 67) {
    int mode = state.draw(0, 3);
    int knee = state.draw(0, 15);
    h.write("TOT_CTRL", static_cast<uint16_t>(mode | (knee << 4)));
    what = "TOT_CTRL mode " + std::to_string(mode) + " knee " + std::to_string(knee);
  } else if (action < 70) {
    int suppress = state.draw(0, 1);
    h.write("ENC_CTRL", static_cast<uint16_t>(suppress));
    what = "ENC_CTRL " + std::to_string(suppress);
  } else if (action < 76) {
    const int caps[] = {0, 1, 2, 4, 16, 64, 256};
    int cap = caps[state.draw(0, 6)];
    int high = state.draw(4, 120);
    int low = state.draw(0, high);
    h.write("SIZE_CAP", static_cast<uint16_t>(cap));
    h.write("BUSY_HIGH", static_cast<uint16_t>(high));
    h.write("BUSY_LOW", static_cast<uint16_t>(low));
    int ratio = state.draw(0, 24);
    int monitor = state.draw(0, 1);
    h.write("SERVICE_RATIO", static_cast<uint16_t>(ratio));
    h.write("MON_CTRL", static_cast<uint16_t>(monitor));
    what = "SIZE_CAP " + std::to_string(cap) + ", busy " + std::to_string(high) + " to " + std::to_string(low) +
           ", SERVICE_RATIO " + std::to_string(ratio) + ", MON_CTRL " + std::to_string(monitor);
  } else if (action < 82) {
    long_pulses(h, state);
    what = "long pulses";
  } else if (action < 86) {
    long_burst(h, state);
    what = "burst";
  } else if (action < 90) {
    int timeout = state.draw(0, 3) == 0 ? 0 : state.draw(1, 200);
    h.write("TAG_TIMEOUT", static_cast<uint16_t>(timeout));
    what = "TAG_TIMEOUT " + std::to_string(timeout);
  } else if (action < 93) {
    int column = state.draw(0, h.core_cols() - 1);
    h.write("PIXCFG_COL", static_cast<uint16_t>(state.chance(50) ? 0x8000 : column));
    h.write("PIXCFG_CTRL", 1);
    int words = state.draw(1, 4);
    for (int i = 0; i < words; i++) h.write("PIXCFG_DATA", 0);
    what = std::to_string(words) + " recirculating configuration writes";
  } else {
    long_leave(h, state);
    long_idle(h, state);
    long_enter(h, state);
    what = "exit, idle and entry";
  }
  h.progress("long random: " + what);
}

// Within one frame event a pixel has at most one hit per window, and every offset lies in the frame
void check_frame_hits(Harness& h) {
  int events = 0;
  for (const auto& event : h.scoreboard().received()) {
    if (!event.stream) continue;
    std::set<std::tuple<int, int, int>> seen;
    int length = frame_length(event.frame_code);
    for (const auto& hit : event.hits) {
      if (!h.check(hit.offset >= 0 && hit.offset < length,
                   "frame at BCID " + std::to_string(event.bcid) + " has a hit at offset " +
                       std::to_string(hit.offset) + " of a frame of " + std::to_string(length))) {
        break;
      }
      if (!h.check(seen.insert({hit.col, hit.row, hit.offset}).second,
                   "frame at BCID " + std::to_string(event.bcid) + " carries pixel (" + std::to_string(hit.col) +
                       "," + std::to_string(hit.row) + ") twice at offset " + std::to_string(hit.offset))) {
        break;
      }
    }
    events++;
  }
  h.progress("hits of " + std::to_string(events) + " frame events checked for duplicates");
}

void random_long(Harness& h, uint32_t seed) {
  LongState state(seed * 2654435761u + 12345u);

  // Read commands can outrun the 16 places of non-owner reads, and the model predicts every drop
  h.scoreboard().set_allow_dropped_reads(true);
  int frame_code = state.draw(0, kFrameCodes - 1);
  int latency = long_latency(state);
  stream_setup(h, latency, frame_code, state.draw(kLanesOne, kLanesFour));
  state.first_bcr_bc = h.bc() - latency - 2 * kBcsPerFrame;
  state.latency_register = latency;
  state.latency_in_force = latency;
  if (state.chance(60)) long_pixel_config(h, state);
  h.write("TAG_TIMEOUT", static_cast<uint16_t>(state.draw(0, 3) == 0 ? 0 : state.draw(1, 300)));
  h.wait_commands();
  long_clusters(h, state, long_rate(state));
  if (state.chance(50)) long_command_triggers(h, state);
  long_enter(h, state);

  int64_t end = h.bc() + kLongRandomBcs;
  while (h.bc() < end && !h.scoreboard().hung()) {
    long_stream_action(h, state, frame_code);
    run_stream(h, state.draw(20, 300));
  }
  // Stop monitor words, so that none is still on its way when the run ends
  h.write("MON_CTRL", 0);

  // Let every command tag that the host lost track of time out, and read the others
  h.commands().set_trigger_rate(0.0);
  h.write("TAG_TIMEOUT", 64);
  long_read_pending_tags(h);
  leave_stream(h);
  forget_dropped_reads(h);
  conclude_stream(h);
  check_frame_hits(h);
}

}  // namespace

std::vector<Scenario> streaming_scenarios() {
  std::vector<Scenario> list;
  const char* lane_names[] = {"1_lane", "2_lanes", "4_lanes"};
  for (int code = 0; code < kFrameCodes; code++) {
    for (int lanes_code : {kLanesOne, kLanesTwo, kLanesFour}) {
      list.push_back({"stream_frame" + std::to_string(frame_length(code)) + "_" + lane_names[lanes_code], "streaming",
                      [code, lanes_code](Harness& h) { frame_and_lanes(h, code, lanes_code); }, kWatchdogEdges});
    }
  }
  for (int code = 0; code < kFrameCodes; code++) {
    list.push_back({"stream_last_window_frame" + std::to_string(frame_length(code)), "streaming",
                    [code](Harness& h) { last_windows(h, code); }, kWatchdogEdges});
  }
  for (int timeout : {1, 2, 32}) {
    list.push_back({"stream_tag_timeout_" + std::to_string(timeout), "streaming",
                    [timeout](Harness& h) { small_tag_timeout(h, timeout); }, kWatchdogEdges});
  }
  list.push_back({"stream_entry_with_pending_tags", "streaming", entry_with_pending_tags, kWatchdogEdges});
  list.push_back({"stream_latency_write_20_to_16", "streaming",
                  [](Harness& h) { held_write(h, "LATENCY", 20, 16, kLanesFour, 40.0); }, kWatchdogEdges});
  list.push_back({"stream_latency_write_16_to_20", "streaming",
                  [](Harness& h) { held_write(h, "LATENCY", 16, 20, kLanesFour, 40.0); }, kWatchdogEdges});
  list.push_back({"stream_frame_write_64_to_8", "streaming",
                  [](Harness& h) { held_write(h, "FRAME_LENGTH", 3, 0, kLanesOne, 80.0); }, kLongWatchdogEdges});
  list.push_back({"stream_frame_write_8_to_64", "streaming",
                  [](Harness& h) { held_write(h, "FRAME_LENGTH", 0, 3, kLanesOne, 80.0); }, kLongWatchdogEdges});
  list.push_back({"stream_bcr_in_frame16", "streaming",
                  [](Harness& h) { bcr_in_frame(h, 1, {0, 1, 4, 6, 11, 15}); }, kWatchdogEdges});
  list.push_back({"stream_bcr_in_frame64", "streaming",
                  [](Harness& h) { bcr_in_frame(h, 3, {3, 32, 63}); }, kWatchdogEdges});
  list.push_back({"stream_saturation_1_lane", "streaming", saturation_one_lane, kLongWatchdogEdges});
  for (int offset : {0, 5, 15}) {
    list.push_back({"stream_matrix_reset_offset" + std::to_string(offset), "streaming",
                    [offset](Harness& h) { matrix_reset_in_stream(h, offset); }, kWatchdogEdges});
  }
  for (int offset : {0, 5, 15}) {
    list.push_back({"stream_periphery_reset_offset" + std::to_string(offset), "streaming",
                    [offset](Harness& h) { periphery_reset_in_stream(h, offset); }, kLongWatchdogEdges});
  }
  list.push_back({"stream_exit_entry_backpressure", "streaming", exit_entry_backpressure, kLongWatchdogEdges});
  list.push_back({"stream_calibration", "streaming", calibration_in_stream, kWatchdogEdges});
  list.push_back({"stream_every_pixel_one_bc", "streaming", every_pixel_one_bc, kWatchdogEdges});
  list.push_back({"stream_timestamp_wrap", "streaming", timestamp_wrap, kWatchdogEdges});
  list.push_back({"stream_commands", "streaming", commands_in_stream, kWatchdogEdges});
  for (uint32_t seed : {1u, 2u, 3u}) {
    list.push_back({"stream_random_seed" + std::to_string(seed), "streaming",
                    [seed](Harness& h) { random_stress(h, seed); }, kLongWatchdogEdges});
  }
  list.push_back({"stream_config_recirculate", "streaming",
                  [](Harness& h) { config_shift_in_stream(h, false); }, kWatchdogEdges});
  list.push_back({"stream_config_load_mask", "streaming",
                  [](Harness& h) { config_shift_in_stream(h, true); }, kWatchdogEdges});
  list.push_back({"stream_reads_behind_frames", "streaming", reads_behind_frames, kLongWatchdogEdges});

  list.push_back({"periphery_reset_cycles2_triggered", "streaming_long",
                  [](Harness& h) { short_periphery_resets(h, false, {2}, {0}); }, kLongWatchdogEdges});
  for (int length : {2, 12, 30, 36, 44, 48, 52, 60, 72, 96, 120, 180, 240, 360}) {
    list.push_back({"stream_periphery_reset_cycles" + std::to_string(length), "streaming_long",
                    [length](Harness& h) { short_periphery_resets(h, true, {length}, {0, 4, 8}); }, kLongWatchdogEdges});
    for (int phase = 0; phase < kEdgesPerBc; phase++) {
      list.push_back({"stream_periphery_reset_cycles" + std::to_string(length) + "_phase" + std::to_string(phase),
                      "streaming_long", [length, phase](Harness& h) { short_periphery_resets(h, true, {length}, {phase}); },
                      kLongWatchdogEdges});
    }
  }
  list.push_back({"stream_matrix_reset_phases", "streaming_long",
                  [](Harness& h) { matrix_reset_phases(h, true, every_phase_pair()); }, kLongWatchdogEdges});
  for (int ratio : {0, 2, 3, 5, 24}) {
    for (int lanes_code : {kLanesOne, kLanesFour}) {
      list.push_back({"stream_monitor_ratio" + std::to_string(ratio) + "_lanes" + std::to_string(lanes_code),
                      "streaming_long", [ratio, lanes_code](Harness& h) { monitor_words_in_stream(h, ratio, lanes_code, 40.0); },
                      kLongWatchdogEdges});
    }
  }
  list.push_back({"stream_timeout_lowered", "streaming_long", [](Harness& h) { timeout_lowered(h, true); },
                  kLongWatchdogEdges});
  for (int lanes_code : {kLanesOne, kLanesTwo, kLanesFour}) {
    list.push_back({"monitor_unknown_reads_lanes" + std::to_string(lanes_code), "streaming_long",
                    [lanes_code](Harness& h) { monitor_and_unknown_reads(h, 14, lanes_code, 120); }, kLongWatchdogEdges});
    for (int ratio : {2, 13, 14, 16}) {
      list.push_back({"monitor_ratio" + std::to_string(ratio) + "_lanes" + std::to_string(lanes_code), "streaming_long",
                      [lanes_code, ratio](Harness& h) { monitor_and_unknown_reads(h, ratio, lanes_code, 0); },
                      kLongWatchdogEdges});
      list.push_back({"monitor_ratio" + std::to_string(ratio) + "_lanes" + std::to_string(lanes_code) + "_reads",
                      "streaming_long",
                      [lanes_code, ratio](Harness& h) { monitor_and_unknown_reads(h, ratio, lanes_code, 120); },
                      kLongWatchdogEdges});
    }
  }
  for (int length : {4, 8, 12, 24}) {
    list.push_back({"stream_matrix_reset_cycles" + std::to_string(length), "streaming_long",
                    [length](Harness& h) { short_matrix_resets(h, length, 5); }, kLongWatchdogEdges});
  }
  // Outside CI, one scenario per seed, run by name
  for (uint32_t seed = 1; seed <= kLongRandomSeeds; seed++) {
    list.push_back({"stream_random_long_seed" + std::to_string(seed), "streaming_long",
                    [seed](Harness& h) { random_long(h, seed); }, kLongWatchdogEdges});
  }

  // Reset phase sweeps in triggered mode, after the long mix so that every earlier scenario keeps its
  // seed. The periphery resets take the lengths and start phases of the streaming sweep above, so the
  // release meets every phase of a BC.
  list.push_back({"matrix_reset_phases_triggered", "streaming_long",
                  [](Harness& h) { matrix_reset_phases(h, false, every_phase_pair()); }, kLongWatchdogEdges});

  // The shorter sweeps of CI in triggered mode: every matrix reset start phase with two release phases,
  // and periphery resets of 44 cycles from every start phase, which end in every phase
  list.push_back({"matrix_reset_release_phases", "resets",
                  [](Harness& h) { matrix_reset_phases(h, false, crossed_phase_pairs()); }, kLongWatchdogEdges});
  list.push_back({"periphery_reset_release_phases", "resets",
                  [](Harness& h) { short_periphery_resets(h, false, {44}, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11}); },
                  kLongWatchdogEdges});
  for (int length : {2, 12, 30, 36, 44, 48, 52, 60, 72, 96, 120, 180, 240, 360}) {
    for (int phase = 0; phase < kEdgesPerBc; phase++) {
      list.push_back({"periphery_reset_cycles" + std::to_string(length) + "_triggered_phase" + std::to_string(phase),
                      "streaming_long", [length, phase](Harness& h) { short_periphery_resets(h, false, {length}, {phase}); },
                      kLongWatchdogEdges});
    }
  }

  // Later scenarios go last, so every scenario above keeps its seed
  list.push_back({"stream_events_sent_reads", "streaming", events_sent_reads, kLongWatchdogEdges});
  list.push_back({"stream_matrix_reset_at_beats", "streaming", matrix_reset_at_beats, kLongWatchdogEdges});
  list.push_back({"discard_read_timing", "streaming", discard_read_timing, kLongWatchdogEdges});
  list.push_back({"stream_periphery_reset_at_last_byte", "streaming", periphery_reset_at_last_byte, kLongWatchdogEdges});
  list.push_back({"stream_register_reads_beside_monitor_words", "streaming", register_reads_beside_monitor_words,
                  kLongWatchdogEdges});
  return list;
}

}  // namespace harness
