// Top-level test scenarios

#include "scenarios.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <set>

#include "../model/jr_model.h"
#include "scenario_helpers.h"
#include "spec_constants.h"

namespace harness {

namespace {

using namespace helpers;

constexpr int kDesignLatency = 500;
constexpr double kDesignRateKhz = 95.0;
constexpr double kDesignTriggerMhz = 1.0;

// ---------------------------------------------------------------------------
// Helpers

// Frames in consecutive slots from the first free slot at or after a BC
int64_t place_frames(Harness& h, const std::vector<uint16_t>& frames, int64_t earliest_bc = 0) {
  int64_t first = h.commands().frame_start_bc_at_or_after(
      std::max(h.commands().next_frame_bc() + kBcsPerFrame, earliest_bc));
  int64_t slot = first;
  for (uint16_t frame : frames) {
    h.commands().place_frame(slot, frame);
    slot += kBcsPerFrame;
  }
  return first;
}

// Tag base that differs between neighbouring frames, so directed tags stay unique
int frame_base(Harness& h, int64_t command_bc) {
  int64_t frames = (command_bc - h.commands().next_frame_bc()) / kBcsPerFrame;
  return static_cast<int>(((frames % 16) + 16) % 16);
}

// Value a register holds after a write, from the register table
uint16_t stored_value(const Register& reg, uint16_t written) {
  uint16_t value = written & reg.mask();
  if (reg.name == "LATENCY" && value < kLatencyMin) value = kLatencyMin;
  if ((reg.name == "WINDOW_PHASE" || reg.name == "CAL_PHASE") && value > 11) value = 11;
  return value;
}

// ---------------------------------------------------------------------------
// End to end

void end_to_end(Harness& h, int lanes_code, double rate_khz, int latency, int64_t bcs) {
  setup(h, latency, lanes_code);
  start_traffic(h, rate_khz, kDesignTriggerMhz, 40);
  run_traffic(h, bcs);
  conclude(h);
}

void e2e_low_rate_1_lane(Harness& h) { end_to_end(h, kLanesOne, 10.0, kShortLatency, 1500); }
void e2e_low_rate_2_lanes(Harness& h) { end_to_end(h, kLanesTwo, 10.0, kShortLatency, 1500); }
void e2e_low_rate_4_lanes(Harness& h) { end_to_end(h, kLanesFour, 10.0, kShortLatency, 1500); }
void e2e_design_point_1_lane(Harness& h) { end_to_end(h, kLanesOne, kDesignRateKhz, kDesignLatency, 1500); }
void e2e_design_point_2_lanes(Harness& h) { end_to_end(h, kLanesTwo, kDesignRateKhz, kDesignLatency, 1500); }
void e2e_design_point_4_lanes(Harness& h) { end_to_end(h, kLanesFour, kDesignRateKhz, kDesignLatency, 1500); }

void min_latency_16(Harness& h) {
  setup(h, 5, kLanesFour);
  expect_register(h, "LATENCY", kLatencyMin);
  start_traffic(h, kDesignRateKhz, kDesignTriggerMhz, 8);
  run_traffic(h, 1500);
  conclude(h);
}

void bcr_during_traffic(Harness& h) {
  setup(h, kShortLatency, kLanesTwo);
  start_traffic(h, 50.0, 2.0, 30);

  // A BC reset every few hundred BCs, inside the latency window of open triggers
  for (int round = 0; round < 8; round++) {
    h.run_bcs(230 + 37 * round);
    place_frames(h, {kFrameBcr});
    h.progress("BC reset");
  }
  run_traffic(h, 400);
  conclude(h);
}

void lanes_change(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  start_traffic(h, 50.0, kDesignTriggerMhz, 30);
  for (int code : {kLanesOne, kLanesTwo, kLanesFour, kLanesTwo, kLanesOne}) {
    run_traffic(h, 400);
    h.write("LANES", static_cast<uint16_t>(code));
    h.progress("LANES write " + std::to_string(code));
  }
  run_traffic(h, 600);
  conclude(h);
}

// ---------------------------------------------------------------------------
// Commands and registers

void registers_all(Harness& h) {
  setup(h, kShortLatency, kLanesFour);

  // Reset values of the read-write registers
  for (const auto& reg : h.registers().registers()) {
    if (reg.access != "RW") continue;
    uint16_t expected = reg.name == "LATENCY" ? kShortLatency : reg.name == "LANES" ? kLanesFour
                                                                                     : reg.reset_value();
    expect_register(h, reg.name, expected);
  }
  expect_register(h, "CHIP_ID", h.registers().by_name("CHIP_ID").reset_value());

  // Patterns written and read back in command order, then the reset value again.
  // The reads of one register are waited for together, because an alignment
  // period of 0 holds service data back until the next write.
  for (const auto& reg : h.registers().registers()) {
    if (reg.access != "RW" || reg.name == "LANES") continue;
    uint16_t restore = reg.name == "LATENCY" ? kShortLatency : reg.reset_value();
    std::vector<uint16_t> patterns = {0xFFFF, 0x0000, 0xA5A5, 0x5A5A, restore};
    size_t first = h.scoreboard().register_values().size();
    for (uint16_t pattern : patterns) {
      h.write(reg.name, pattern);
      h.read_async(reg.address);
    }
    h.run_until([&h] { return h.scoreboard().register_reads_outstanding() == 0; }, 4000, reg.name + " reads");
    const auto& values = h.scoreboard().register_values();
    for (size_t i = 0; i < patterns.size() && first + i < values.size(); i++) {
      char text[128];
      std::snprintf(text, sizeof(text), "%s reads 0x%04x after a write of 0x%04x, expected 0x%04x", reg.name.c_str(),
                    values[first + i].second, patterns[i], stored_value(reg, patterns[i]));
      h.check(values[first + i].second == stored_value(reg, patterns[i]), text);
    }
  }

  // Writes to read-only registers are ignored; unused addresses read 0
  h.write("CHIP_ID", 0x1234);
  expect_register(h, "CHIP_ID", h.registers().by_name("CHIP_ID").reset_value());
  for (int address : {0x0E, 0x0F, 0x14, 0x1F, 0x2A, 0x34, 0x80, 0xFF}) {
    if (h.registers().by_address(address)) continue;
    int64_t value = h.read_address(address);
    h.check(value == 0, "unused address " + std::to_string(address) + " reads " + std::to_string(value));
  }

  // Lane count through its register, one step at a time
  for (int code : {kLanesOne, kLanesTwo, 3, kLanesFour}) {
    h.write("LANES", static_cast<uint16_t>(code));
    expect_register(h, "LANES", code);
  }

  // Counters clear
  h.write("MON_CLEAR", 1);
  h.wait_commands();
  conclude(h);
}

void bad_frames(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  int64_t bad = 0;

  // Single bad frames, never four in a row
  std::vector<std::vector<uint16_t>> cases = {
      {make_frame(kSymbolInvalid, kSymbolInvalid)},
      {static_cast<uint16_t>((trigger_frame(8, 0) & 0xFF00) | data_symbol(20))},
      {make_frame(data_symbol(5), data_symbol(3))},
      {make_frame(kSymbolNoop, kSymbolBcr)},
      {make_frame(kSymbolReadLow, kSymbolNoop)},
      {make_frame(kSymbolSyncFirst, data_symbol(1))},
  };
  for (const auto& frames : cases) {
    place_frames(h, frames);
    bad += static_cast<int64_t>(frames.size());
    h.run_bcs(24);
  }

  // An open write ended by a read: one bad frame, and the read is decoded
  auto write = write_register_frames(h.registers().address("CAL_AMP"), 0x155);
  place_frames(h, {write[0], write[1], read_frame(41)});
  bad += 1;
  h.run_bcs(40);
  expect_register(h, "CAL_AMP", 0);

  // A register read split by a trigger frame is still served
  auto read = read_register_frames(h.registers().address("CHIP_ID"));
  h.scoreboard().expect_register_read(h.registers().address("CHIP_ID"));
  int64_t first = place_frames(h, {read[0], trigger_frame(1, 9), read[1]});
  place_frames(h, {read_frame(39)}, first + 16);
  h.run_bcs(60);
  expect_register(h, "CMD_BAD_FRAMES", bad);
  expect_register(h, "CMD_LOCK_LOSS", 0);

  // Four in a row lose lock; frames while unlocked are not counted
  std::vector<uint16_t> four(4, make_frame(kSymbolInvalid, kSymbolInvalid));
  four.push_back(make_frame(kSymbolInvalid, kSymbolInvalid));
  four.push_back(make_frame(kSymbolInvalid, kSymbolInvalid));
  place_frames(h, four);
  bad += 4;
  h.run_bcs(40);
  h.lock();
  h.wait_commands();
  expect_register(h, "CMD_BAD_FRAMES", bad);
  expect_register(h, "CMD_LOCK_LOSS", 1);
  conclude(h);
}

void lock_regain(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  int losses = 0;
  std::vector<uint16_t> four(4, make_frame(kSymbolInvalid, kSymbolInvalid));
  for (int offset = 0; offset < kBitsPerFrame; offset++) {
    for (int phase = offset % 2; phase < kEdgesPerCmdBit; phase += 2) {
      // Lose lock, shift the stream by bits and edges, then lock again
      int64_t first = place_frames(h, four);
      run_to_bc(h, first + 4 * kBcsPerFrame + 1);
      losses++;
      std::vector<int> bits;
      for (int bit = 0; bit < offset; bit++) bits.push_back(bit & 1);
      h.commands().insert_bits(bits);
      h.commands().stretch_line(phase);
      h.lock();
      h.wait_commands();
      expect_register(h, "CHIP_ID", h.registers().by_name("CHIP_ID").reset_value());
    }
    h.progress("relocked at bit offset " + std::to_string(offset));
  }
  expect_register(h, "CMD_LOCK_LOSS", losses);
  expect_register(h, "CMD_BAD_FRAMES", 4 * losses);
  expect_register(h, "STATUS", 1);
  conclude(h);
}

// Pixel configuration chains of one core column, as the harness expects them
struct ColumnChains {
  int rows;
  std::vector<std::vector<uint8_t>> bits;  // chain, position (row 0 bit 0 first)

  explicit ColumnChains(int pixel_rows)
      : rows(pixel_rows), bits(kPixelColsPerCoreCol, std::vector<uint8_t>(static_cast<size_t>(8 * pixel_rows), 0)) {}

  // One shift step; returns the bits leaving the tails
  uint8_t step(uint8_t data, bool recirculate) {
    uint8_t tails = 0;
    for (int chain = 0; chain < kPixelColsPerCoreCol; chain++) {
      auto& chain_bits = bits[static_cast<size_t>(chain)];
      uint8_t tail = chain_bits.back();
      tails |= static_cast<uint8_t>(tail << chain);
      std::rotate(chain_bits.rbegin(), chain_bits.rbegin() + 1, chain_bits.rend());
      chain_bits[0] = recirculate ? tail : (data >> chain) & 1;
    }
    return tails;
  }

  uint8_t config(int chain, int row) const {
    uint8_t value = 0;
    for (int bit = 0; bit < 8; bit++) {
      value |= static_cast<uint8_t>(bits[static_cast<size_t>(chain)][static_cast<size_t>(8 * row + bit)] << bit);
    }
    return value;
  }
};

// Load wanted configuration bytes of a core column; returns the PIXCFG_DATA words written
std::vector<uint16_t> config_words(const std::vector<std::vector<uint8_t>>& wanted, int rows) {
  // Bit n of a chain's stream ends at position 8 R - 1 - n
  std::vector<uint8_t> steps;
  for (int n = 0; n < 8 * rows; n++) {
    int position = 8 * rows - 1 - n;
    uint8_t data = 0;
    for (int chain = 0; chain < kPixelColsPerCoreCol; chain++) {
      uint8_t bit = (wanted[static_cast<size_t>(chain)][static_cast<size_t>(position / 8)] >> (position % 8)) & 1;
      data |= static_cast<uint8_t>(bit << chain);
    }
    steps.push_back(data);
  }
  std::vector<uint16_t> words;
  for (size_t i = 0; i < steps.size(); i += 2) words.push_back(static_cast<uint16_t>(steps[i] | (steps[i + 1] << 8)));
  return words;
}

void load_column(Harness& h, ColumnChains& chains, int core_col, bool all, const std::vector<std::vector<uint8_t>>& wanted) {
  h.write("PIXCFG_COL", static_cast<uint16_t>(core_col | (all ? 0x8000 : 0)));
  h.write("PIXCFG_CTRL", 0);
  for (uint16_t word : config_words(wanted, h.pixel_rows())) {
    h.write("PIXCFG_DATA", word);
    chains.step(word & 0xFF, false);
    chains.step(word >> 8, false);
  }
  h.wait_commands();
  h.run_bcs(8);
}

void pixel_config(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  std::mt19937 random(7);
  int rows = h.pixel_rows();

  // Load every core column at once with one pattern, then column 0 with another
  std::vector<ColumnChains> chains(static_cast<size_t>(h.core_cols()), ColumnChains(rows));
  std::vector<std::vector<uint8_t>> wanted(kPixelColsPerCoreCol, std::vector<uint8_t>(static_cast<size_t>(rows)));
  for (auto& chain : wanted) {
    for (auto& value : chain) value = static_cast<uint8_t>(random() & 0xFA);  // masks off, hit-OR off
  }
  h.progress("load every core column");
  ColumnChains all_chains(rows);
  load_column(h, all_chains, 0, true, wanted);
  for (auto& column : chains) column = all_chains;
  for (auto& chain : wanted) {
    for (auto& value : chain) value = static_cast<uint8_t>(random() & 0xFE);
  }
  h.progress("load core column 0");
  load_column(h, chains[0], 0, false, wanted);
  h.check_pixel_config();

  // Compare the pins with the harness's own chain image
  auto compare_pins = [&h](const std::vector<ColumnChains>& image) {
    for (int core_col = 0; core_col < h.core_cols(); core_col++) {
      for (int chain = 0; chain < kPixelColsPerCoreCol; chain++) {
        for (int row = 0; row < h.pixel_rows(); row++) {
          uint8_t expected = image[static_cast<size_t>(core_col)].config(chain, row);
          uint8_t model = h.model().pixel_config(core_col * kPixelColsPerCoreCol + chain, row);
          if (!h.check(model == expected, "model pixel configuration differs from the chain image at (" +
                                              std::to_string(core_col * 8 + chain) + "," + std::to_string(row) + ")")) {
            return;
          }
        }
      }
    }
  };
  compare_pins(chains);

  // Read column 0 back with recirculation; the chain must end unchanged
  h.progress("read core column 0 back");
  h.write("PIXCFG_CTRL", 1);
  int address = h.registers().address("PIXCFG_RDATA");
  int mismatches = 0;
  for (int word = 0; word < 4 * rows; word++) {
    h.write("PIXCFG_DATA", 0xFFFF);
    uint8_t first = chains[0].step(0, true);
    uint8_t second = chains[0].step(0, true);
    int64_t value = h.read_address(address);
    uint16_t expected = static_cast<uint16_t>(first | (second << 8));
    if (kConfigReadbackBitLeavingTail && value != expected && mismatches++ < 4) {
      h.check(false, "PIXCFG_RDATA word " + std::to_string(word) + " reads " + std::to_string(value) +
                         ", expected " + std::to_string(expected));
    }
  }
  h.write("PIXCFG_CTRL", 0);
  expect_register(h, "PIXCFG_STATUS", 0);
  compare_pins(chains);
  h.check_pixel_config();

  // Masked pixels make no hits while others do
  h.progress("mask every even pixel row of core column 1, then take data");
  if (h.core_cols() > 1) {
    for (auto& chain : wanted) {
      for (size_t row = 0; row < chain.size(); row++) chain[row] = row % 2 == 0 ? 1 : 0;
    }
    load_column(h, chains[1], 1, false, wanted);
  }
  start_traffic(h, 95.0, kDesignTriggerMhz, 30);
  run_traffic(h, 600);
  conclude(h);
}

void calibration(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  int rows = h.pixel_rows();

  // Injection enable on every fifth pixel of core column 0
  ColumnChains chains(rows);
  std::vector<std::vector<uint8_t>> wanted(kPixelColsPerCoreCol, std::vector<uint8_t>(static_cast<size_t>(rows)));
  for (int chain = 0; chain < kPixelColsPerCoreCol; chain++) {
    for (int row = 0; row < rows; row++) wanted[chain][row] = (chain + row) % 5 == 0 ? 0x82 : 0x80;
  }
  load_column(h, chains, 0, false, wanted);
  h.write("CAL_DELAY", 3);
  h.write("CAL_PHASE", 5);
  h.write("CAL_WIDTH", 2);
  h.write("CAL_AMP", 600);
  h.wait_commands();
  h.commands().set_read_delay(20);

  // Digital, analog and both, each with triggers on the BCs around the injection
  for (bool digital : {true, false, true}) {
    for (bool analog : {false, true}) {
      if (!digital && !analog) continue;
      int64_t frame_bc = place_frames(h, {cal_frame(digital, analog)}, h.bc() + 40);
      int64_t window = frame_bc + kCalBcOffset + 3;
      int64_t trigger_bc = h.commands().frame_start_bc_at_or_after(window + kShortLatency);
      for (int i = 0; i < 8; i++) h.commands().trigger_at(trigger_bc + i, static_cast<int>((frame_bc / 4 + i / 4) % 16));
      // A second CAL while the first is pending is ignored
      place_frames(h, {cal_frame(true, true)}, frame_bc + 4);
      run_to_bc(h, trigger_bc + 200);
      h.progress(std::string("injection digital ") + (digital ? "on" : "off") + ", analog " + (analog ? "on" : "off"));
    }
  }
  expect_register(h, "CAL_AMP", 600);
  conclude(h);
}

void service_ratios(Harness& h) {
  setup(h, kShortLatency, kLanesTwo);
  start_traffic(h, 95.0, 2.0, 20);
  for (int ratio : {2, 5, 16, 1}) {
    h.write("SERVICE_RATIO", static_cast<uint16_t>(ratio));
    h.write("MON_CTRL", 1);
    run_traffic(h, 300);
    for (const char* name : {"CHIP_ID", "LATENCY", "TRIG_ACCEPTED", "EVENTS_SENT", "SERVICE_RATIO"}) {
      h.read_async(h.registers().address(name));
    }
    run_traffic(h, 300);
    h.write("MON_CTRL", 0);
    h.wait_commands();
    char text[128];
    std::snprintf(text, sizeof(text), "service ratio %d: %" PRId64 " service blocks, %" PRId64 " in reserved slots",
                  ratio, h.stream().service_blocks(), h.stream().service_in_reserved_slots());
    h.progress(text);
  }
  h.check(h.stream().service_blocks() > 0, "no service block was seen");
  h.check(h.scoreboard().monitor_compared() > 0, "no monitor word was compared");
  conclude(h);
}

void monitor_at_rest(Harness& h) {
  setup(h, kShortLatency, kLanesOne);

  // Without hits only fill histogram bin 0 moves, by one sample per column and
  // BC, so a word sent in another BC than predicted shows in its value
  for (int ratio : {2, 3, 16}) {
    h.write("SERVICE_RATIO", static_cast<uint16_t>(ratio));
    h.write("MON_CTRL", 1);
    h.wait_commands();
    h.run_bcs(200);
    h.read_async(h.registers().address("CHIP_ID"));
    h.read_async(h.registers().address("SERVICE_RATIO"));
    h.run_bcs(100);
    h.write("MON_CTRL", 0);
    h.wait_commands();
    h.run_bcs(20);
    h.progress("service ratio " + std::to_string(ratio) + ": " + std::to_string(h.scoreboard().monitor_compared()) +
               " monitor words compared");
  }
  h.check(h.scoreboard().monitor_compared() > 0, "no monitor word was compared");
  conclude(h);
}

void hit_or(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  int rows = h.pixel_rows();

  // Hit-OR enable on the pixels of core column 0
  ColumnChains chains(rows);
  std::vector<std::vector<uint8_t>> wanted(kPixelColsPerCoreCol, std::vector<uint8_t>(static_cast<size_t>(rows), 0x04));
  load_column(h, chains, 0, false, wanted);

  // Lone hits on every line, with a changing mask
  for (int mask : {0xF, 0x5, 0xA, 0x0, 0xF}) {
    h.write("HITOR_MASK", static_cast<uint16_t>(mask));
    h.wait_commands();
    for (int i = 0; i < 8; i++) h.hit(i % 8, (i * 5) % rows, h.bc() + 10 + 3 * i, 1);
    h.hit(9, 3, h.bc() + 12, 1);
    h.run_bcs(60);
  }
  start_traffic(h, 95.0, kDesignTriggerMhz, 30);
  run_traffic(h, 500);
  conclude(h);
}

// ---------------------------------------------------------------------------
// Trigger and read corner cases

void tag_limit(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  h.commands().set_read_delay(30);

  // 64 consecutive triggered BCs, one hit in each, then one refused trigger
  int64_t first = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 40);
  int64_t first_window = first - kShortLatency;
  for (int i = 0; i <= kNumTags; i++) {
    int pixel = i * 7;
    h.hit(pixel % h.pixel_cols(), (pixel / h.pixel_cols()) % h.pixel_rows(), first_window + i, 2);
    h.commands().trigger_at(first + i, (i / 4) % 16);
  }
  h.commands().set_auto_reads(false);
  run_to_bc(h, first + kNumTags + kTriggerDelayK + 8);
  expect_register(h, "TAGS_PENDING", kNumTags);
  expect_register(h, "TRIG_ACCEPTED", kNumTags);
  expect_register(h, "TRIG_REFUSED", 1);

  // Read every tag
  for (int tag = 0; tag < kNumTags; tag++) h.commands().read_tag(tag);
  h.drain();
  for (int tag = 0; tag < kNumTags; tag++) {
    auto events = events_of_tag(h, tag);
    h.check(events.size() == 1 && events[0]->hits.size() == 1 && !events[0]->tag_unknown,
            "tag " + std::to_string(tag) + " did not give one event with its one hit");
  }
  expect_register(h, "TAGS_PENDING", 0);
  h.check_counters();
  uint64_t refused = 0;
  for (int col = 0; col < h.core_cols(); col++) refused += h.model().column_counter(col, kCounterTagRefused);
  h.check(refused == 1, "the model counts " + std::to_string(refused) + " TAG_REFUSED hits, expected 1");
}

void latency_edge_at_wrap(Harness& h) {
  setup(h, kLatencyMax, kLanesFour);
  h.commands().set_read_delay(20);

  // Hits on every BC around the first timestamp wrap, triggers on every other one
  int64_t wrap = int64_t{1} << kTimestampBits;
  int64_t first_window = std::max(h.bc() + 20, wrap - 24);
  for (int i = 0; i < 48; i++) {
    int64_t window = first_window + i;
    h.hit(i % h.pixel_cols(), (i * 3) % h.pixel_rows(), window, 1);
    if (i % 2 == 0) h.commands().trigger_at(window + kLatencyMax, frame_base(h, window + kLatencyMax));
  }
  run_to_bc(h, first_window + 48 + kLatencyMax + 100);
  h.drain();
  for (const auto& event : h.scoreboard().received()) {
    h.check(event.hits.size() == 1, "event of tag " + std::to_string(event.tag) + " holds " +
                                        std::to_string(event.hits.size()) + " hits at the latency edge, expected 1");
  }
  h.check(h.scoreboard().events_compared() == 24, "expected 24 events at the latency edge");
  h.check_counters();
}

void read_after_trigger(Harness& h) {
  setup(h, 64, kLanesFour);
  h.commands().set_auto_reads(false);

  // For each frame position, the read comes in the very next frame
  for (int position = 0; position < kBcsPerFrame; position++) {
    int64_t frame_bc = h.commands().frame_start_bc_at_or_after(h.bc() + 64 + 30);
    int64_t command_bc = frame_bc + position;
    int base = position + 4;
    int tag = base * 4 + position;
    h.hit(position, 2 * position + 1, command_bc - 64, 3);
    h.commands().trigger_at(command_bc, base);
    h.commands().place_frame(frame_bc + kBcsPerFrame, read_frame(tag));
    run_to_bc(h, frame_bc + 120);
    auto events = events_of_tag(h, tag);
    h.check(events.size() == 1 && events[0]->hits.size() == 1,
            "read right after the trigger at position " + std::to_string(position) + " lost its hit");
  }
  h.drain();
  h.check_counters();
}

void non_owner_reads(Harness& h) {
  setup(h, kShortLatency, kLanesOne);
  h.commands().set_auto_reads(false);
  h.commands().set_read_delay(0);

  // Backlog: eight events of every pixel
  int64_t first = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 40);
  for (int i = 0; i < 8; i++) {
    for (int col = 0; col < h.pixel_cols(); col++) {
      for (int row = 0; row < h.pixel_rows(); row++) h.hit(col, row, first - kShortLatency + 2 * i, 1);
    }
    h.commands().trigger_at(first + 2 * i, i / 2);
  }
  run_to_bc(h, first + 20);
  for (int i = 0; i < 8; i++) h.commands().read_tag((i / 2) * 4 + (2 * i) % 4);

  // Unknown read of tag 40 behind the backlog, then reuse of tag 40 while
  // that read still waits
  h.commands().read_tag(40);
  h.wait_commands();
  int64_t reuse = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 20);
  h.hit(3, 3, reuse - kShortLatency, 2);
  h.commands().trigger_at(reuse, 10);
  run_to_bc(h, reuse + 8);
  h.commands().read_tag(40);

  // Duplicate read of tag 20
  int64_t duplicate = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 20);
  h.hit(5, 6, duplicate - kShortLatency, 2);
  h.commands().trigger_at(duplicate, 5);
  run_to_bc(h, duplicate + 8);
  h.commands().read_tag(20);
  h.commands().read_tag(20);
  h.drain();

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
  h.check(unknown.size() == 2 && unknown[0]->tag_unknown && !unknown[1]->tag_unknown && unknown[1]->hits.size() == 1,
          "tag 40: expected an unknown event, then an owner event with one hit");
  auto twice = events_of_tag(h, 20);
  h.check(twice.size() == 2 && !twice[0]->tag_unknown && twice[1]->tag_unknown,
          "tag 20: expected an owner event, then an unknown event");
  auto timed_out = events_of_tag(h, 30);
  h.check(timed_out.size() == 1 && timed_out[0]->tag_unknown, "tag 30: expected one unknown event after the timeout");
  expect_register(h, "TAG_TIMEOUTS", 1);
  expect_register(h, "READ_UNKNOWN", 3);
  h.check_counters();
}

void column_all_pixels(Harness& h) {
  setup(h, kShortLatency, kLanesTwo);
  h.commands().set_read_delay(20);
  int core_col = h.core_cols() - 1;
  int64_t trigger_bc = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 40);
  for (int chain = 0; chain < kPixelColsPerCoreCol; chain++) {
    for (int row = 0; row < h.pixel_rows(); row++) h.hit(core_col * 8 + chain, row, trigger_bc - kShortLatency, 4);
  }
  h.commands().trigger_at(trigger_bc, 2);
  run_to_bc(h, trigger_bc + 200);
  h.drain();
  auto events = events_of_tag(h, 8);
  std::set<std::pair<int, int>> pixels;
  if (!events.empty()) {
    for (const auto& hit : events[0]->hits) pixels.insert({hit.col, hit.row});
  }
  h.check(events.size() == 1 && pixels.size() == static_cast<size_t>(8 * h.pixel_rows()),
          "the event of a full core column does not hold every pixel once");
  h.check_counters();
}

void region_long_tot(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  h.commands().set_read_delay(20);

  // Pixel 0 saturates, then all 16 pixels pulse while it is still high
  int64_t trigger_bc = h.commands().frame_start_bc_at_or_after(h.bc() + kShortLatency + 40);
  int64_t window = trigger_bc - kShortLatency;
  for (int region : {0, 3}) {
    h.hit(region_pixel_col(0, region, 0), region_pixel_row(region, 0), window, 25);
    for (int pixel = 1; pixel < kPixelsPerRegion; pixel++) {
      h.hit(region_pixel_col(0, region, pixel), region_pixel_row(region, pixel), window + 3, 2 + pixel % 5);
    }
    h.hit(region_pixel_col(0, region, 0), region_pixel_row(region, 0), window + 30, 3);
    for (int pixel = 1; pixel < kPixelsPerRegion; pixel++) {
      h.hit(region_pixel_col(0, region, pixel), region_pixel_row(region, pixel), window + 10, 1);
    }
  }
  for (int offset : {0, 3, 10, 30}) h.commands().trigger_at(trigger_bc + offset, offset / 4 + 1);
  run_to_bc(h, trigger_bc + 200);
  h.drain();

  auto hits_of_window = [&h](int offset) -> int {
    int base = offset / 4 + 1;
    int tag = base * 4 + offset % 4;
    auto events = events_of_tag(h, tag);
    return events.size() == 1 ? static_cast<int>(events[0]->hits.size()) : -1;
  };
  h.check(hits_of_window(0) == 2, "window of the long pulses: expected 2 hits");
  h.check(hits_of_window(3) == 30, "window of the 15 overlapping hits per region: expected 30 hits");
  h.check(hits_of_window(30) == 2, "window of the new edge after the long pulse: expected 2 hits");
  h.check_counters();
}

void idle_matrix_wake(Harness& h) {
  setup(h, kShortLatency, kLanesFour);
  h.commands().set_read_delay(20);
  int regions = 2 * h.region_rows();

  // A hit in every region in the first BC after idle, near the timestamp wrap and after a BC reset
  int64_t wrap = int64_t{1} << kTimestampBits;
  std::vector<int64_t> windows = {h.bc() + kShortLatency + 60, wrap - 1, wrap + 200};
  for (size_t round = 0; round < windows.size(); round++) {
    int64_t window = std::max(windows[round], h.bc() + 40);
    if (round == 2) {
      int64_t bcr = place_frames(h, {kFrameBcr}, window - 12);
      window = bcr + kBcsPerFrame;
    }
    for (int core_col = 0; core_col < h.core_cols(); core_col++) {
      for (int region = 0; region < regions; region++) {
        int pixel = (region * 5 + core_col) % kPixelsPerRegion;
        h.hit(region_pixel_col(core_col, region, pixel), region_pixel_row(region, pixel), window, 2,
              (region + core_col) % kEdgesPerBc);
      }
    }
    int64_t trigger_bc = window + kShortLatency;
    h.commands().trigger_at(trigger_bc, static_cast<int>(round + 1));
    run_to_bc(h, trigger_bc + 160);
    h.progress("every region woke at window " + std::to_string(window));
  }

  // A lone hit in an idle region at each sampling phase
  for (int phase = 0; phase < kEdgesPerBc; phase++) {
    int64_t window = h.bc() + 40;
    int region = phase % regions;
    h.hit(region_pixel_col(0, region, phase), region_pixel_row(region, phase), window, 1, phase);
    h.commands().trigger_at(window + kShortLatency, 8 + phase % 8);
    run_to_bc(h, window + kShortLatency + 60);
  }
  h.drain();
  size_t full = 0;
  for (const auto& event : h.scoreboard().received()) {
    full += event.hits.size() == static_cast<size_t>(regions * h.core_cols());
  }
  h.check(full == 3, "expected three events with a hit in every region, saw " + std::to_string(full));
  h.check_counters();
}

void readout_stuck(Harness& h) {
  setup(h, 32, kLanesFour);
  h.commands().set_auto_reads(false);
  int regions = 2 * h.region_rows();

  // Two tags per round. The trigger position steps the drain by one BC against
  // the frame grid of the reads, and the second read follows by 0 to 7 frames.
  for (int round = 0; round < 24; round++) {
    int position = round % 3;
    int64_t frame_bc = h.commands().frame_start_bc_at_or_after(h.bc() + 32 + 30);
    int64_t trigger_bc = frame_bc + position;
    for (int k = 0; k < 2; k++) {
      for (int region = k; region < regions; region += 3) {
        int pixel = (region + round) % kPixelsPerRegion;
        h.hit(region_pixel_col(round % h.core_cols(), region, pixel), region_pixel_row(region, pixel),
              trigger_bc + k - 32, 2);
      }
    }
    int base = round % 16;
    h.commands().trigger_at(trigger_bc, base);
    h.commands().trigger_at(trigger_bc + 1, base);
    int64_t read_bc = h.commands().frame_start_bc_at_or_after(trigger_bc + 8);
    h.commands().place_frame(read_bc, read_frame(base * 4 + position));
    h.commands().place_frame(read_bc + kBcsPerFrame * (1 + round / 3), read_frame(base * 4 + position + 1));
    run_to_bc(h, read_bc + 4 * kBcsPerFrame * 3 + 80);
    if (h.scoreboard().hung()) break;
  }
  h.drain();
  h.check(h.scoreboard().received().size() == 48,
          "expected 48 events from the readout rounds");
  h.check_counters();
}

// ---------------------------------------------------------------------------
// Saturation and resets

// Every pixel hit every period BCs, and every such BC triggered, for a number
// of BCs, then the events that carried BUSY and that were truncated
EventTally triggered_storm(Harness& h, int period, int64_t bcs) {
  h.set_bc_hook([&h, period](int64_t bc) {
    int64_t window = bc + 6;
    if (window % period == 0) hit_every_pixel(h, window, 2);
    int64_t trigger_bc = bc + 24;
    if ((trigger_bc - kLatencyMin) % period == 0) h.commands().trigger_at(trigger_bc, -1);
  });
  h.commands().set_read_delay(4);
  run_traffic(h, bcs);
  h.set_bc_hook(nullptr);

  EventTally tally = tally_events(h);
  h.progress("busy events " + std::to_string(tally.busy) + ", truncated events " + std::to_string(tally.truncated));
  return tally;
}

void single_lane_saturation(Harness& h) {
  // One lane with half its slots reserved for monitor words, because a 2-column
  // slice drains at most two beats per BC, which a whole lane carries
  setup(h, kLatencyMin, kLanesOne);
  write_registers(h, {{"SIZE_CAP", 4}, {"BUSY_HIGH", 24}, {"BUSY_LOW", 8}, {"SERVICE_RATIO", 2}, {"MON_CTRL", 1}});

  EventTally tally = triggered_storm(h, 4, 1500);
  h.write("MON_CTRL", 0);
  h.wait_commands();
  h.check(tally.busy > 0, "the lane never became busy");
  h.check(tally.truncated > 0, "no event was truncated");
  conclude(h);
}

void busy_without_service(Harness& h) {
  // Low watermarks make busy and truncation without a saturated lane, so no
  // service word takes a slot
  setup(h, kLatencyMin, kLanesOne);
  write_registers(h, {{"SIZE_CAP", 2}, {"BUSY_HIGH", 3}, {"BUSY_LOW", 1}});

  EventTally tally = triggered_storm(h, 8, 1200);
  h.check(tally.busy > 0, "no event start carried BUSY");
  h.check(tally.truncated > 0, "no event was truncated");
  conclude(h);
}

void reads_into_saturated_lane(Harness& h) {
  // One lane with every other slot reserved for monitor words
  setup(h, kLatencyMin, kLanesOne);
  write_registers(h, {{"SERVICE_RATIO", 2}, {"MON_CTRL", 1}});

  // Every pixel hit every other BC, and a read of each trigger at 1 MHz
  auto storm_hook = [&h](int64_t bc) {
    int64_t window = bc + 6;
    if (window % 2 == 0) {
      for (int col = 0; col < h.pixel_cols(); col++) {
        for (int row = 0; row < h.pixel_rows(); row++) h.hit(col, row, window, 1);
      }
    }
    if (bc % 40 == 0) h.commands().trigger_at(bc + 24, -1);
  };
  h.set_bc_hook(storm_hook);
  h.commands().set_read_delay(2);
  run_traffic(h, 2000);
  h.set_bc_hook(nullptr);
  h.write("MON_CTRL", 0);
  h.wait_commands();
  conclude(h);
}

void periphery_reset_under_backpressure(Harness& h) {
  periphery_reset_traffic(h);
  periphery_reset_and_resume(h, h.edge() + 200, "periphery reset");
  run_traffic(h, 800);
  conclude(h);
}

void matrix_reset_in_flight(Harness& h) {
  setup(h, kShortLatency, kLanesTwo);
  start_traffic(h, 95.0, 2.0, 20);
  run_traffic(h, 800);

  // Reset the matrix alone with tags pending and in readout
  int64_t from = h.edge() + 200;
  int64_t to = from + 12 * 20 + 5;
  h.matrix_reset(from, to);
  h.progress("matrix reset");

  // Triggers in the first frames after the reset ends, naming BCs before and after its end
  int64_t after = h.commands().frame_start_bc_at_or_after(to / 12 + 1);
  h.commands().trigger_at(after, 15);
  h.commands().trigger_at(after + 4, 14);
  int64_t first_window = to / 12 + 1;
  h.hit(7, 7, first_window, 2, 0);
  h.hit(8, 8, first_window + 1, 2, 0);
  h.commands().trigger_at(first_window + kShortLatency, -1);
  h.commands().trigger_at(first_window + 1 + kShortLatency, -1);
  run_traffic(h, 800);
  conclude(h);
}

void matrix_reset_stages(Harness& h) {
  matrix_reset_at(h, 0, 3);
  int regions = 2 * h.region_rows();

  // Flags as the matrix reset rule gives them
  auto flags = [&h](int tag, bool start, bool end, const std::string& what) {
    auto events = events_of_tag(h, tag);
    bool match = events.size() == 1 && events[0]->matrix_reset_start == start &&
                 events[0]->matrix_reset_end == end && !events[0]->tag_unknown;
    h.check(match, "tag " + std::to_string(tag) + " (" + what + "): expected one event with MATRIX_RESET " +
                       (start ? "in start and end" : "in its end only"));
  };
  flags(4, false, true, "in the columns at the reset");
  auto held = events_of_tag(h, 8);
  h.check(held.size() == 1 && held[0]->matrix_reset_end, "tag 8 (read held at the reset): expected MATRIX_RESET in its end");
  flags(12, true, true, "pending at the reset");
  flags(20, true, true, "triggered during the reset");
  flags(24, true, true, "triggered after the reset for a BC before its end");
  auto fresh = events_of_tag(h, 28);
  h.check(fresh.size() == 1 && !fresh[0]->matrix_reset_start && !fresh[0]->matrix_reset_end &&
              fresh[0]->hits.size() == static_cast<size_t>(regions + 1),
          "the first window after the reset: expected one event without MATRIX_RESET and every hit");
  h.check_counters();
}

// A short hit on every BC around the end of a reset, each BC triggered. Every
// hit must be delivered, or its event carry MATRIX_RESET, and the model decides
// which.
void release_windows(Harness& h, bool periphery) {
  setup(h, kShortLatency, kLanesFour);
  h.commands().set_read_delay(30);
  constexpr int kBefore = 4;
  constexpr int kAfter = 32;
  int64_t from_bc = h.commands().frame_start_bc_at_or_after(h.bc() + 40);
  int64_t to = kEdgesPerBc * (from_bc + 20) + 5;
  int64_t to_bc = to / kEdgesPerBc;
  if (periphery) {
    h.periphery_reset(kEdgesPerBc * from_bc + 3, to);
  } else {
    h.matrix_reset(kEdgesPerBc * from_bc + 3, to);
  }
  for (int k = -kBefore; k < kAfter; k++) {
    int index = k + kBefore;
    h.hit(index % h.pixel_cols(), (2 * index + index / h.pixel_cols()) % h.pixel_rows(), to_bc + k, 1, 4);
  }

  // Enter the reset, and after a periphery reset lock again and set the latency
  h.run_edges(kEdgesPerBc * from_bc + 4 - h.edge());
  if (periphery) {
    relock_after_reset(h, to);
    h.wait_commands();
    h.write("LATENCY", kShortLatency);
  }
  int64_t first_trigger = h.commands().frame_start_bc_at_or_after(to_bc - kBefore + kShortLatency);
  int64_t first_window = first_trigger - kShortLatency;
  for (int64_t window = first_window; window < to_bc + kAfter; window++) {
    h.commands().trigger_at(window + kShortLatency, static_cast<int>((window - first_window) / kBcsPerFrame));
  }
  run_to_bc(h, to_bc + kAfter + kShortLatency + 80);
  h.drain();

  // Report each window, and check the reset exemption
  std::string outcome;
  for (int64_t window = first_window; window < to_bc + kAfter; window++) {
    int tag = static_cast<int>(window - first_window);
    auto events = events_of_tag(h, tag);
    if (!h.check(events.size() == 1, "window " + std::to_string(window - to_bc) + " gave no single event")) continue;
    bool flagged = events[0]->matrix_reset_start || events[0]->matrix_reset_end;
    bool hit = events[0]->hits.size() == 1;
    outcome += " " + std::to_string(window - to_bc) + (hit ? "h" : "-") + (flagged ? "f" : "");
    h.check(hit || flagged,
            "window " + std::to_string(window - to_bc) + " after the reset lost its hit without MATRIX_RESET");
  }
  h.progress("windows from the BC of the reset end (h hit, f MATRIX_RESET):" + outcome);
  h.check_counters();
}

void matrix_reset_release(Harness& h) { release_windows(h, false); }
void periphery_reset_release(Harness& h) { release_windows(h, true); }

// Append the suites kept in their own files
std::vector<Scenario> with_other_suites(std::vector<Scenario> list) {
  for (const auto& part : {reset_sweep_scenarios(), whole_matrix_scenarios(), random_stress_scenarios(),
                           staggered_scenarios(), full_matrix_scenarios()}) {
    list.insert(list.end(), part.begin(), part.end());
  }
  return list;
}

}  // namespace

const std::vector<Scenario>& scenarios() {
  static const std::vector<Scenario> list = with_other_suites({
      {"e2e_low_rate_1_lane", "flow", e2e_low_rate_1_lane, 50000},
      {"e2e_low_rate_2_lanes", "flow", e2e_low_rate_2_lanes, 50000},
      {"e2e_low_rate_4_lanes", "flow", e2e_low_rate_4_lanes, 50000},
      {"e2e_design_point_1_lane", "flow", e2e_design_point_1_lane, 50000},
      {"e2e_design_point_2_lanes", "flow", e2e_design_point_2_lanes, 50000},
      {"e2e_design_point_4_lanes", "flow", e2e_design_point_4_lanes, 50000},
      {"min_latency_16", "flow", min_latency_16, 50000},
      {"bcr_during_traffic", "flow", bcr_during_traffic, 50000},
      {"lanes_change", "flow", lanes_change, 50000},
      {"registers_all", "commands", registers_all, 50000},
      {"bad_frames", "commands", bad_frames, 50000},
      {"lock_regain", "commands", lock_regain, 50000},
      {"pixel_config", "commands", pixel_config, 50000},
      {"calibration", "commands", calibration, 50000},
      {"service_ratios", "commands", service_ratios, 50000},
      {"monitor_at_rest", "commands", monitor_at_rest, 50000},
      {"hit_or", "commands", hit_or, 50000},
      {"tag_limit", "corners", tag_limit, 50000},
      {"latency_edge_at_wrap", "corners", latency_edge_at_wrap, 50000},
      {"read_after_trigger", "corners", read_after_trigger, 50000},
      {"non_owner_reads", "corners", non_owner_reads, 200000},
      {"column_all_pixels", "corners", column_all_pixels, 50000},
      {"region_long_tot", "corners", region_long_tot, 50000},
      {"idle_matrix_wake", "corners", idle_matrix_wake, 50000},
      {"readout_stuck", "corners", readout_stuck, 20000},
      {"single_lane_saturation", "stress", single_lane_saturation, 200000},
      {"busy_without_service", "stress", busy_without_service, 200000},
      {"reads_into_saturated_lane", "stress", reads_into_saturated_lane, 200000},
      {"periphery_reset_under_backpressure", "stress", periphery_reset_under_backpressure, 200000},
      {"matrix_reset_in_flight", "stress", matrix_reset_in_flight, 50000},
      {"matrix_reset_stages", "stress", matrix_reset_stages, 50000},
      {"matrix_reset_release", "stress", matrix_reset_release, 50000},
      {"periphery_reset_release", "stress", periphery_reset_release, 50000},
  });
  return list;
}

}  // namespace harness
