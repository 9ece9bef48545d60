// Reset start sweeps

#include <cinttypes>
#include <cstdio>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "../model/jr_model.h"
#include "region_check.h"
#include "scenario_helpers.h"
#include "scenarios.h"

namespace harness {

namespace helpers {

// Tag 4 drains every pixel through the columns when the matrix reset starts,
// tag 8 is read but held by the read hold margin, and tag 12 is pending and
// unread. Tag 20 is triggered during the reset and tag 24 just after it, both
// for BCs before its end, and tag 28 names a BC just after the end. The reset
// starts offset BCs after BC 40 of the sequence, at a clk_480 phase, and
// everything timed from it moves with it, so each tag meets the reset at the
// same stage.
void matrix_reset_at(Harness& h, int offset, int phase) {
  setup(h, kShortLatency, kLanesTwo);
  h.commands().set_auto_reads(false);
  int regions = 2 * h.region_rows();
  auto grid = [&h](int64_t bc) { return h.commands().frame_start_bc_at_or_after(bc); };

  // Tags before the reset
  int64_t base = grid(h.bc() + kShortLatency + 40);
  int64_t reset_bc = base + 40 + offset;
  int64_t reset_end_bc = reset_bc + 20;
  hit_every_pixel(h, base - kShortLatency, 2);
  h.commands().trigger_at(base, 1);
  h.hit(1, 1, base + 4 - kShortLatency, 2);
  h.commands().trigger_at(base + 4, 3);
  h.commands().place_frame(base + 16, read_frame(4));
  h.hit(2, 2, base + 28 - kShortLatency, 2);
  h.commands().trigger_at(base + 28, 2);
  h.commands().place_frame(base + 32, read_frame(8));

  // Tags during and after the reset
  h.commands().trigger_at(grid(reset_bc + 4), 5);
  h.commands().trigger_at(grid(reset_end_bc + 4), 6);
  int64_t window = grid(reset_end_bc + 4 + kShortLatency) - kShortLatency;
  h.hit(3, 5, window, 2);
  for (int region = 0; region < regions; region++) {
    int pixel = region % kPixelsPerRegion;
    h.hit(region_pixel_col(1, region, pixel), region_pixel_row(region, pixel), window, 1);
  }
  h.commands().trigger_at(window + kShortLatency, 7);

  // Reset, then a register read released in the first cycles after its end and
  // the reads of tags 12, 20 and 24
  h.matrix_reset(kEdgesPerBc * reset_bc + phase, kEdgesPerBc * reset_end_bc + 5);
  int64_t access = grid(reset_end_bc) - 2 * kBcsPerFrame;
  auto register_read = read_register_frames(h.registers().address("TRIG_ACCEPTED"));
  h.scoreboard().expect_register_read(h.registers().address("TRIG_ACCEPTED"));
  h.commands().place_frame(access, register_read[0]);
  h.commands().place_frame(access + kBcsPerFrame, register_read[1]);
  h.commands().place_frame(access + 2 * kBcsPerFrame, read_frame(12));
  h.commands().place_frame(access + 4 * kBcsPerFrame, read_frame(20));
  h.commands().place_frame(access + 6 * kBcsPerFrame, read_frame(24));
  h.progress("matrix reset from edge " + std::to_string(kEdgesPerBc * reset_bc + phase) + " (BC " +
             std::to_string(reset_bc) + ", " + std::to_string(offset) + " after the reference start)");
  run_to_bc(h, window + kShortLatency + 8);
  h.commands().read_tag(28);
  h.drain();
}

// Every pixel hit every fourth BC into one lane, with a tenth of the BCs triggered
void periphery_reset_traffic(Harness& h) {
  setup(h, kLatencyMin, kLanesOne);
  storm(h, 4, 2);
  h.commands().set_trigger_rate(0.1);
  h.commands().set_read_delay(4);
  run_traffic(h, 800);
}

// Reset the periphery alone from an edge for 30 BCs, with hits in the first
// cycles after it, then lock again, read a register in the very next frame,
// trigger the hits at the reset latency and resume design-point traffic on one lane
void periphery_reset_and_resume(Harness& h, int64_t from, const std::string& what) {
  int64_t to = from + kEdgesPerBc * 30 + 7;
  h.periphery_reset(from, to);
  h.commands().set_trigger_rate(0.0);
  h.progress(what);

  // Hits in the first cycles after the reset ends
  int64_t window = (to - h.window_phase()) / kEdgesPerBc;
  h.pulse(4, 4, to, to + 30);
  h.pulse(5, 5, to + 1, to + 30);
  h.pulse(6, 6, to + 11, to + 30);
  h.set_bc_hook(nullptr);

  // Enter the reset first, as it forgets the register reads the host expects
  h.run_edges(from + 1 - h.edge());

  // Lock again, then the first access and the triggers of the hits
  relock_after_reset(h, to);
  expect_register(h, "CHIP_ID", h.registers().by_name("CHIP_ID").reset_value());
  int latency = h.registers().by_name("LATENCY").reset_value();
  h.commands().set_read_delay(10);
  h.commands().trigger_at(window + latency, -1);
  h.commands().trigger_at(window + 1 + latency, -1);

  // Then traffic on one lane
  h.commands().queue({{kFrameBcr}, "bcr"});
  h.write("LANES", kLanesOne);
  h.wait_commands();
  start_traffic(h, 95.0, 1.0, 40);
}

}  // namespace helpers

namespace {

using namespace helpers;

constexpr int kLastOffset = 12;
constexpr int kMatrixPhases[] = {3, 9};
constexpr int kPeripheryPhases[] = {8, 2};

// The tags of matrix_reset_stages, with the reset started offset BCs after the
// reference start and at the given clk_480 phase
void matrix_reset_offset(Harness& h, int offset, int phase) {
  matrix_reset_at(h, offset, phase);
  int regions = 2 * h.region_rows();

  // One event per tag, flagged as the matrix reset rule gives it
  for (int tag : {4, 8, 12, 20, 24, 28}) {
    auto events = events_of_tag(h, tag);
    if (!h.check(events.size() == 1 && !events[0]->tag_unknown,
                 "tag " + std::to_string(tag) + ": expected one owner event")) {
      continue;
    }
    const ReceivedEvent& event = *events[0];
    h.progress("tag " + std::to_string(tag) + ": " + std::to_string(event.hits.size()) + " hits, MATRIX_RESET " +
               (event.matrix_reset_start ? "start " : "") + (event.matrix_reset_end ? "end" : ""));
    if (tag == 4 || tag == 8) {
      h.check(event.matrix_reset_end, "tag " + std::to_string(tag) + ": expected MATRIX_RESET in its end");
    } else if (tag == 28) {
      h.check(!event.matrix_reset_start && !event.matrix_reset_end && event.hits.size() == static_cast<size_t>(regions + 1),
              "tag 28 (first window after the reset): expected every hit and no MATRIX_RESET");
    } else {
      h.check(event.matrix_reset_start && event.matrix_reset_end,
              "tag " + std::to_string(tag) + ": expected MATRIX_RESET in its start and end");
    }
  }
  h.check_counters();
}

// periphery_reset_under_backpressure with the reset started offset BCs after
// its reference start and at the given clk_480 phase
void periphery_reset_offset(Harness& h, int offset, int phase) {
  periphery_reset_traffic(h);
  int64_t from = kEdgesPerBc * (h.bc() + 16 + offset) + phase;
  periphery_reset_and_resume(h, from, "periphery reset from edge " + std::to_string(from) + ", " +
                                          std::to_string(offset) + " BCs after the reference start");
  run_traffic(h, 400);
  conclude(h);
}

// TOT_CTRL at its reset value with the ToA bit set or cleared
uint16_t tot_ctrl_with_toa(Harness& h, bool toa) {
  const RegisterMap& map = h.registers();
  uint16_t value = map.by_name("TOT_CTRL").reset_value();
  value &= static_cast<uint16_t>(~map.field("TOT_CTRL", "toa", 0xFFFF));
  return static_cast<uint16_t>(value | map.field("TOT_CTRL", "toa", toa ? 1 : 0));
}

// Pixels held high through the release of a matrix reset, at every
// WINDOW_PHASE, with ToA on in every second round. Each pulse rises before
// rst_bx_ni falls and falls in BC m + 8, where BC m starts at the clk_bx edge
// that first samples the rise, and each pixel pulses again in window m + 20.
// Windows m + 1 to m + 3 and m + 20 are triggered and read, and the events
// are compared with the model as they arrive.
void matrix_reset_pulse_held_phases(Harness& h) {
  constexpr int kHeldFallBc = 8;
  constexpr int kLaterWindow = 20;
  setup(h, kShortLatency, kLanesFour);
  h.commands().set_read_delay(30);
  const std::vector<std::pair<int, int>> pixels = {
      {region_pixel_col(0, 0, 5), region_pixel_row(0, 5)},
      {region_pixel_col(1, 3, 10), region_pixel_row(3, 10)},
      {region_pixel_col(0, 10, 15), region_pixel_row(10, 15)},
      {region_pixel_col(1, 15, 0), region_pixel_row(15, 0)},
  };
  std::string summary;

  for (int phase = 0; phase < kEdgesPerBc; phase++) {
    bool toa = phase % 2 == 1;
    write_registers(h, {{"WINDOW_PHASE", static_cast<uint16_t>(phase)}, {"TOT_CTRL", tot_ctrl_with_toa(h, toa)}});
    int errors = h.errors();
    size_t received_before = h.scoreboard().received().size();

    // Reset, held pulses, later pulses and triggers
    int64_t from_bc = h.commands().frame_start_bc_at_or_after(h.bc() + 40);
    int64_t from = kEdgesPerBc * from_bc + 3;
    int64_t to = kEdgesPerBc * (from_bc + 20) + 6;
    int64_t release_bc = (to + kEdgesPerBc - 1) / kEdgesPerBc;
    h.matrix_reset(from, to);
    for (auto [col, row] : pixels) {
      h.pulse(col, row, kEdgesPerBc * (from_bc - 2) + 4, kEdgesPerBc * (release_bc + kHeldFallBc) + 5);
      h.hit(col, row, release_bc + kLaterWindow, 2);
    }
    std::vector<int64_t> windows = {release_bc + 1, release_bc + 2, release_bc + 3, release_bc + kLaterWindow};
    for (int64_t window : windows) h.commands().trigger_at(window + kShortLatency, -1);
    run_to_bc(h, release_bc + kLaterWindow + kShortLatency + 120);

    // Report the hits of each triggered window
    std::string outcome;
    const auto& received = h.scoreboard().received();
    for (int64_t window : windows) {
      std::string name = "m+" + std::to_string(window - release_bc);
      int tag = -1;
      for (const auto& record : h.commands().trigger_log()) {
        if (record.window == window) tag = record.tag;
      }
      auto event = std::find_if(received.begin() + static_cast<std::ptrdiff_t>(received_before), received.end(),
                                [tag](const ReceivedEvent& item) { return item.tag == tag && !item.tag_unknown; });
      if (!h.check(tag >= 0 && event != received.end(), "WINDOW_PHASE " + std::to_string(phase) + ", window " +
                                                             name + ": no event received")) {
        continue;
      }
      std::string codes;
      for (const auto& hit : event->hits) {
        codes += (codes.empty() ? "" : ",") + std::to_string(hit.tot);
        if (event->toa_present) codes += "/" + std::to_string(hit.toa);
      }
      if (!codes.empty()) codes = (event->toa_present ? " (ToT/ToA " : " (ToT ") + codes + ")";
      outcome += " " + name + ": " + std::to_string(event->hits.size()) + " hits" + codes +
                 (event->matrix_reset_start ? " MR-start" : "") + (event->matrix_reset_end ? " MR-end" : "") +
                 (event->toa_present ? " TOA" : "") + ";";
    }
    std::string line = "WINDOW_PHASE " + std::to_string(phase) + (toa ? ", ToA on," : ", ToA off,") + outcome +
                       (h.errors() == errors ? " no error" : " " + std::to_string(h.errors() - errors) + " errors");
    h.progress(line);
    summary += "\n  " + line;
  }

  h.drain();
  h.check_counters();
  h.check(h.commands().directed_triggers_missed() == 0, "a directed trigger was placed too late");
  h.progress("held pulses through the matrix reset release:" + summary);
}

// Hit-OR enable, and nothing else, in every pixel
void enable_hit_or_everywhere(Harness& h) {
  constexpr uint8_t kHitOrEnable = 0x04;
  h.write("PIXCFG_COL", h.registers().field("PIXCFG_COL", "all", 1));
  h.write("PIXCFG_CTRL", 0);

  // Bit n of a chain's stream ends at position 8 R - 1 - n, two steps per write, the same in every chain
  int bits = 8 * h.pixel_rows();
  for (int n = 0; n < bits; n += 2) {
    uint16_t word = 0;
    for (int step = 0; step < 2; step++) {
      int position = bits - 1 - (n + step);
      if ((kHitOrEnable >> (position % 8)) & 1) word |= static_cast<uint16_t>(0xFF << (8 * step));
    }
    h.write("PIXCFG_DATA", word);
  }
  h.wait_commands();
  h.run_bcs(8);
  h.check_pixel_config();
}

// Lone hits on a changing set of hit-OR lines in every window, through periphery resets of 2, 13 and 40
// clk_480 cycles that fall in every phase of a BC. The harness compares hit_or_o with the model in every
// cycle, in the resets too, so the lines must be low from the edge that first samples the fall and show
// the hits again from the first window the matrix records after the reset.
void hit_or_periphery_resets(Harness& h) {
  constexpr int kResetLengths[] = {2, 13, 40};
  constexpr int kFallAheadBcs = 16;
  constexpr int kAfterBcs = 40;
  setup(h, kShortLatency, kLanesFour);
  enable_hit_or_everywhere(h);

  // Window w hits the lines of the bits of (w mod 15) + 1, each in a 2 x 2 block of its own
  int blocks = (h.pixel_cols() / 2) * (h.pixel_rows() / 2);
  h.set_bc_hook([&h, blocks](int64_t bc) {
    int64_t window = bc + 6;
    int lines = static_cast<int>(window % 15) + 1;
    int block = static_cast<int>(window % blocks);
    int col = 2 * (block % (h.pixel_cols() / 2));
    int row = 2 * (block / (h.pixel_cols() / 2));
    for (int line = 0; line < 4; line++) {
      if ((lines >> line) & 1) h.hit(col + (line & 1), row + (line >> 1), window, 0);
    }
  });
  h.run_bcs(60);

  // Count the BCs around each reset whose lines the reset holds low, and those driven before and after it
  int rounds = 0;
  int64_t held_low = 0;
  int64_t driven = 0;
  for (int length : kResetLengths) {
    for (int phase = 0; phase < kEdgesPerBc; phase++) {
      int errors = h.errors();
      int64_t fall_bc = h.bc() + kFallAheadBcs;
      int64_t from = kEdgesPerBc * fall_bc + phase + 1;
      int64_t to = from + length;
      h.periphery_reset(from, to);
      h.run_edges(from + 1 - h.edge());
      relock_after_reset(h, to);
      h.wait_commands();
      h.run_bcs(kAfterBcs);
      for (int64_t bc = fall_bc - 4; bc < h.bc() - 1; bc++) {
        int last_cycle = h.model().hit_or_at(kEdgesPerBc * bc + kEdgesPerBc - 1);
        held_low += h.model().hit_or(bc) != 0 && last_cycle == 0;
        driven += last_cycle != 0;
      }
      rounds++;
      h.progress("periphery reset of " + std::to_string(length) + " cycles falling in phase " + std::to_string(phase) +
                 (h.errors() == errors ? ": hit_or_o as the model" : ": " + std::to_string(h.errors() - errors) + " errors"));
    }
  }
  h.set_bc_hook(nullptr);
  h.progress(std::to_string(held_low) + " BCs with lines held low by a reset, " + std::to_string(driven) +
             " BCs with lines driven around the resets");
  h.check(rounds == 3 * kEdgesPerBc, "not every periphery reset was run");
  h.check(held_low > 0 && driven > 0, "the resets held no hit-OR line low, or no line was driven around them");
  conclude(h);
}

// Configuration bytes of a core column by chain and pixel row. Chain bit p is bit p mod 8 of pixel row
// p / 8, from the column foot, and a step moves every bit one place toward the tail.
using ColumnBytes = std::vector<std::vector<uint8_t>>;

ColumnBytes model_column(Harness& h, int core_col) {
  ColumnBytes column(kPixelColsPerCoreCol, std::vector<uint8_t>(static_cast<size_t>(h.pixel_rows())));
  for (int chain = 0; chain < kPixelColsPerCoreCol; chain++) {
    for (int row = 0; row < h.pixel_rows(); row++) {
      column[static_cast<size_t>(chain)][static_cast<size_t>(row)] = h.model().pixel_config(kPixelColsPerCoreCol * core_col + chain, row);
    }
  }
  return column;
}

void shift_column(ColumnBytes& column, uint8_t data) {
  for (size_t chain = 0; chain < column.size(); chain++) {
    int carry = (data >> chain) & 1;
    for (uint8_t& byte : column[chain]) {
      int out = byte >> 7;
      byte = static_cast<uint8_t>(byte << 1 | carry);
      carry = out;
    }
  }
}

// Load a core column alone; the n-th bit shifted into a chain ends at chain bit 8 R - 1 - n
void load_core_column(Harness& h, int core_col, const ColumnBytes& wanted) {
  int bits = 8 * h.pixel_rows();
  h.write("PIXCFG_COL", static_cast<uint16_t>(core_col));
  h.write("PIXCFG_CTRL", 0);
  for (int n = 0; n < bits; n += 2) {
    uint16_t word = 0;
    for (int step = 0; step < 2; step++) {
      int position = bits - 1 - (n + step);
      for (int chain = 0; chain < kPixelColsPerCoreCol; chain++) {
        int bit = (wanted[static_cast<size_t>(chain)][static_cast<size_t>(position / 8)] >> (position % 8)) & 1;
        word |= static_cast<uint16_t>(bit << (8 * step + chain));
      }
    }
    h.write("PIXCFG_DATA", word);
  }
  h.wait_commands();
  h.run_bcs(8);
}

// Read a core column back through PIXCFG_RDATA with recirculation, which leaves it as it was. The j-th
// tail bit read is chain bit 8 R - 1 - j. Returns no chains when a read went missing.
ColumnBytes read_back_column(Harness& h, int core_col) {
  int rows = h.pixel_rows();
  int address = h.registers().address("PIXCFG_RDATA");
  h.write("PIXCFG_COL", static_cast<uint16_t>(core_col));
  h.write("PIXCFG_CTRL", 1);
  size_t first = h.scoreboard().register_values().size();
  for (int word = 0; word < 4 * rows; word++) {
    h.write("PIXCFG_DATA", 0);
    h.read_async(address);
  }
  h.write("PIXCFG_CTRL", 0);
  if (!h.run_until([&h] { return h.scoreboard().register_reads_outstanding() == 0; }, 24 * 4 * rows + 2000,
                   "the readback of core column " + std::to_string(core_col))) {
    return {};
  }
  const auto& values = h.scoreboard().register_values();
  if (!h.check(values.size() == first + static_cast<size_t>(4 * rows), "PIXCFG_RDATA reads went missing")) return {};

  ColumnBytes column(kPixelColsPerCoreCol, std::vector<uint8_t>(static_cast<size_t>(rows), 0));
  for (int j = 0; j < 8 * rows; j++) {
    uint32_t tails = values[first + static_cast<size_t>(j / 2)].second >> (8 * (j % 2));
    int position = 8 * rows - 1 - j;
    for (int chain = 0; chain < kPixelColsPerCoreCol; chain++) {
      uint8_t bit = static_cast<uint8_t>(((tails >> chain) & 1) << (position % 8));
      column[static_cast<size_t>(chain)][static_cast<size_t>(position / 8)] |= bit;
    }
  }
  return column;
}

// Count the bits in which a column differs from the expected one, and report the first few pixels
int compare_columns(Harness& h, int core_col, const ColumnBytes& seen, const ColumnBytes& expected, const std::string& what) {
  if (seen.empty()) return -1;
  int differing = 0;
  int reported = 0;
  for (int chain = 0; chain < kPixelColsPerCoreCol; chain++) {
    for (int row = 0; row < h.pixel_rows(); row++) {
      uint8_t got = seen[static_cast<size_t>(chain)][static_cast<size_t>(row)];
      uint8_t want = expected[static_cast<size_t>(chain)][static_cast<size_t>(row)];
      differing += __builtin_popcount(got ^ want);
      if (got != want && reported++ < 3) {
        char text[160];
        std::snprintf(text, sizeof(text), "%s: pixel (%d,%d) reads 0x%02x, expected 0x%02x", what.c_str(),
                      kPixelColsPerCoreCol * core_col + chain, row, got, want);
        h.error(text);
      }
    }
  }
  h.check(differing == 0, what + ": " + std::to_string(differing) + " configuration bits differ");
  return differing;
}

// Number of whole steps of a PIXCFG_DATA word that take a column from one image to another, or -1
int steps_between(const ColumnBytes& before, const ColumnBytes& after, uint16_t word) {
  ColumnBytes column = before;
  for (int steps = 0; steps <= 2; steps++) {
    if (column == after) return steps;
    if (steps < 2) shift_column(column, static_cast<uint8_t>(word >> (8 * steps)));
  }
  return -1;
}

// Slot rows that the checker of one region shows, or -1 when it cannot be read
int chip_slot_rows(RegionSignal& signal, int core_col, int region) {
  std::string error;
  for (const auto& value : signal.read(error)) {
    if (value.core_col == core_col && value.region == region) return value.value;
  }
  return -1;
}

// Periphery resets that fall in each phase of the BC of the first and of the second shift step of a
// PIXCFG_DATA write to core column 0. The step of that BC completes and the next one never runs, so the
// column moves by whole steps and is read back after the reset against the model and the harness's own
// chain image. A column that differs is loaded again, so that every case starts from a known state.
// Hits in core column 1 show the matrix copy of TOT_CTRL (ToA on), WINDOW_PHASE (6) and LATENCY (16) kept
// through BC f: a row of 16 hits late in window n - 3 under phase 6, which phase 0 would put in window
// n - 2, is allocated in the BC n of the fall and retires in BC f with four slot rows, and an entry due to
// expire in BC n expires. The harness also compares the slot rows of every region with the model in every
// BC.
void periphery_reset_during_pixcfg_step(Harness& h) {
  constexpr uint16_t kLinearToa = 0x180;
  constexpr uint16_t kWindowPhase = 6;
  constexpr int kLateInWindow = 8;
  constexpr int kResetBcs = 20;
  constexpr int kExpiryAge = kLatencyMin + kTriggerDelayK + 1;
  setup(h, kLatencyMin, kLanesFour);
  std::mt19937 random(h.seed());
  RegionSignal slot_signal("chk_slot_rows_used", 8);
  int rows = h.pixel_rows();

  // Load both core columns, column 1 without masks so that its hits are seen
  std::vector<ColumnBytes> image(2, ColumnBytes(kPixelColsPerCoreCol, std::vector<uint8_t>(static_cast<size_t>(rows))));
  for (int core_col = 0; core_col < 2; core_col++) {
    for (auto& chain : image[static_cast<size_t>(core_col)]) {
      for (auto& value : chain) value = static_cast<uint8_t>(random() & (core_col == 0 ? 0xFF : 0xFE));
    }
    h.progress("load core column " + std::to_string(core_col));
    load_core_column(h, core_col, image[static_cast<size_t>(core_col)]);
    compare_columns(h, core_col, model_column(h, core_col), image[static_cast<size_t>(core_col)],
                    "model after the load of core column " + std::to_string(core_col));
  }
  h.check_pixel_config();

  int cases = 0;
  int failed_cases = 0;
  for (int step = 1; step <= 2; step++) {
    for (int phase = 0; phase < kEdgesPerBc; phase++) {
      int errors = h.errors();
      std::string what = "reset in phase " + std::to_string(phase) + " of the BC of step " + std::to_string(step);
      write_registers(h, {{"LATENCY", kLatencyMin},
                          {"TOT_CTRL", kLinearToa},
                          {"WINDOW_PHASE", kWindowPhase},
                          {"PIXCFG_COL", 0},
                          {"PIXCFG_CTRL", 0}});

      // A write whose steps run in BCs b + 1 and b + 2, and the reset in the BC of the chosen step
      uint16_t word = static_cast<uint16_t>(random());
      int64_t slot = h.commands().frame_start_bc_at_or_after(h.bc() + 40);
      for (uint16_t frame : write_register_frames(h.registers().address("PIXCFG_DATA"), word)) {
        h.commands().place_frame(slot, frame);
        slot += kBcsPerFrame;
      }
      int64_t release_bc = slot;
      int64_t reset_bc = release_bc + step;
      int64_t from = kEdgesPerBc * reset_bc + phase + 1;
      int64_t to = from + kEdgesPerBc * kResetBcs + 7;
      h.periphery_reset(from, to);
      ColumnBytes before = image[0];
      for (int done = 0; done < step; done++) shift_column(image[0], static_cast<uint8_t>(word >> (8 * done)));

      // Hits of core column 1 allocated in the BC of the fall, and an entry that expires in it
      for (int pixel = 0; pixel < kPixelsPerRegion; pixel++) {
        h.hit(region_pixel_col(1, 0, pixel), region_pixel_row(0, pixel), reset_bc - kWindowLagBcs, 0, kLateInWindow);
      }
      for (int pixel = 0; pixel < kPixelsPerRegion / 2; pixel++) {
        h.hit(region_pixel_col(1, 1, pixel), region_pixel_row(1, pixel), reset_bc - kExpiryAge, 0);
      }

      // Slot rows of the two regions after the BC of the fall and after BC f, in the chip and the model. Up to
      // clk_480 edge 12 (t + 1) the checkers show the fill at the start of BC t.
      h.run_edges(kEdgesPerBc * (reset_bc + 2) - h.edge());
      int entry_chip = chip_slot_rows(slot_signal, 1, 1);
      int entry_model = h.model().slot_rows_used(1, 1, reset_bc + 1);
      h.run_edges(kEdgesPerBc * (reset_bc + 3) - h.edge());
      int row_chip = chip_slot_rows(slot_signal, 1, 0);
      int row_model = h.model().slot_rows_used(1, 0, reset_bc + 2);
      h.check(row_model == 4 && entry_model == 0,
              what + ": the model does not keep the copy of TOT_CTRL, WINDOW_PHASE and LATENCY through BC f");

      // Lock again, then read column 0 back
      relock_after_reset(h, to);
      h.wait_commands();
      ColumnBytes expected = model_column(h, 0);
      compare_columns(h, 0, expected, image[0], what + ", model against whole steps");
      ColumnBytes seen = read_back_column(h, 0);
      int differing = compare_columns(h, 0, seen, expected, what + ", readback");
      compare_columns(h, 0, model_column(h, 0), expected, what + ", model after the readback");
      h.check_pixel_config();
      cases++;

      char text[240];
      std::snprintf(text, sizeof(text),
                    "%s: column 0 moved by %d steps, expected %d, %d bits differ from the model; slot rows of the row of "
                    "the fall BC %d (model %d), of the expiring entry %d (model %d); %s",
                    what.c_str(), seen.empty() ? -1 : steps_between(before, seen, word), step, differing, row_chip, row_model,
                    entry_chip, entry_model,
                    h.errors() == errors ? "no error" : (std::to_string(h.errors() - errors) + " errors").c_str());
      h.progress(text);
      if (h.errors() == errors) continue;

      // Start the next case from the harness's image in chip and model alike
      failed_cases++;
      load_core_column(h, 0, image[0]);
      compare_columns(h, 0, model_column(h, 0), image[0], "model after loading core column 0 again");
    }
  }

  // Column 1 has kept its load through every reset and readback
  compare_columns(h, 1, read_back_column(h, 1), image[1], "core column 1 readback");
  h.check(cases == 2 * kEdgesPerBc, "not every reset case was run");
  h.progress(std::to_string(cases - failed_cases) + " of " + std::to_string(cases) + " reset cases without an error");
  conclude(h);
}

}  // namespace

std::vector<Scenario> pixel_config_reset_scenarios() {
  std::vector<Scenario> list;
  list.push_back({"periphery_reset_during_pixcfg_step", "resets", periphery_reset_during_pixcfg_step, 50000});
  return list;
}

std::vector<Scenario> periphery_reset_output_scenarios() {
  std::vector<Scenario> list;
  list.push_back({"hit_or_periphery_resets", "resets", hit_or_periphery_resets, 50000});
  return list;
}

std::vector<Scenario> reset_sweep_scenarios() {
  std::vector<Scenario> list;
  list.push_back({"matrix_reset_pulse_held_phases", "resets", matrix_reset_pulse_held_phases, 50000});
  for (int phase : kMatrixPhases) {
    for (int offset = 0; offset <= kLastOffset; offset++) {
      list.push_back({"matrix_reset_offset" + std::to_string(offset) + "_phase" + std::to_string(phase), "resets",
                      [offset, phase](Harness& h) { matrix_reset_offset(h, offset, phase); }, 50000});
    }
  }
  for (int phase : kPeripheryPhases) {
    for (int offset = 0; offset <= kLastOffset; offset++) {
      list.push_back({"periphery_reset_offset" + std::to_string(offset) + "_phase" + std::to_string(phase), "resets",
                      [offset, phase](Harness& h) { periphery_reset_offset(h, offset, phase); }, 200000});
    }
  }
  return list;
}

}  // namespace harness
