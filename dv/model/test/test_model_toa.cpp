// Reference model self-tests of time of arrival

#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "../jr_model.h"
#include "model_bench.h"

namespace jr {
namespace test {

namespace {

constexpr int kLatency = 0x01;
constexpr int kTotCtrl = 0x02;
constexpr int kWindowPhase = 0x03;
constexpr int kSizeCap = 0x05;
constexpr int kBusyHigh = 0x06;
constexpr int kTagTimeout = 0x09;
constexpr int kEncCtrl = 0x0A;
constexpr int kStreamCtrl = 0x0E;
constexpr int kCalPhase = 0x11;
constexpr int kPixcfgCol = 0x18;
constexpr int kPixcfgData = 0x1A;
constexpr int kTagTimeouts = 0x25;

// TOT_CTRL values: knee 8, with ToA (bit 8) on or off, linear or binary
constexpr int kLinear = 0x080;
constexpr int kLinearToa = 0x180;
constexpr int kBinary = 0x082;
constexpr int kBinaryToa = 0x182;

ModelConfig slice() { return ModelConfig{2, 8}; }

std::string field(int value, int width) {
  std::string bits;
  for (int bit = width - 1; bit >= 0; --bit) bits += ((value >> bit) & 1) ? '1' : '0';
  return bits;
}

void expect_hit(Checker& check, const Event& event, size_t index, int col, int row, int tot, int toa,
                const std::string& name) {
  if (index >= event.hits.size()) {
    check.check(false, name + " missing");
    return;
  }
  const Hit& hit = event.hits[index];
  check.check(hit.col == col && hit.row == row && hit.tot == tot && hit.toa == toa,
              name + ": expected (" + std::to_string(col) + ", " + std::to_string(row) + ") ToT " + std::to_string(tot) +
                  " ToA " + std::to_string(toa) + ", seen (" + std::to_string(hit.col) + ", " + std::to_string(hit.row) +
                  ") ToT " + std::to_string(hit.tot) + " ToA " + std::to_string(hit.toa));
}

void expect_bits(Checker& check, const Event& event, const std::string& bits, const std::string& name) {
  int blocks = static_cast<int>((bits.size() + 63) / 64);
  check.equal(event.data_blocks, blocks, name + " data blocks");
  check.equal(event.last_valid_bits, blocks ? static_cast<int>(bits.size()) - 64 * (blocks - 1) : 0,
              name + " valid bits of the last block");
  check.check(event.payload == payload_from_bits(bits), name + " payload bit stream");
}

// Hitmap tree of pixels 0 to 11 (pixel rows 0 to 2 of a region) and of all 16 pixels
const std::string kTreeRows012 = "11" "11" "111111" "111111" "0" "111111";
const std::string kTreeAll = std::string(30, '1');

// Fine phase of pulses at every sample of a window, at WINDOW_PHASE 0 and 5, and the first rising step
// of a window with two

void test_fine_phase(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kTotCtrl, kLinearToa);
  bench.write(bc, kLatency, 20);

  // Pixel i of region 0 rises at sample i of window 100 and ends high in that window alone
  for (int pixel = 0; pixel < 12; ++pixel) bench.pulse(pixel % 4, pixel / 4, 12 * 100 + pixel, 12);
  trigger(bench, 120, 0);
  bench.send(124, command::read(0));

  // Windows 211 and later start at phase 5; region 2 gets phases 0, 6 and 11, and 2 with a second step at 8
  bench.write(200, kWindowPhase, 5);
  bench.pulse(0, 4, 12 * 300 + 5, 12);
  bench.pulse(1, 4, 12 * 300 + 5 + 6, 12);
  bench.pulse(2, 4, 12 * 300 + 5 + 11, 12);
  bench.pulse(3, 4, 12 * 300 + 5 + 2, 2);
  bench.pulse(3, 4, 12 * 300 + 5 + 8, 10);
  trigger(bench, 320, 1);
  bench.send(324, command::read(4));
  bench.run_to_bc(500);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 2, "two events");
  if (model.events().size() < 2) return;
  const Event& first = model.events()[0];
  check.check(first.toa_present && first.tot_present, "TOA_PRESENT and TOT_PRESENT");
  check.equal(static_cast<int64_t>(first.hits.size()), 12, "twelve hits");
  for (int pixel = 0; pixel < 12; ++pixel) {
    expect_hit(check, first, pixel, pixel % 4, pixel / 4, 1, pixel, "pixel " + std::to_string(pixel));
  }

  // 127 coded bits: the packer takes the record in two parts
  std::string bits = std::string("1") + "000000" + "1" + kTreeRows012;
  for (int pixel = 0; pixel < 12; ++pixel) bits += "0001";
  for (int pixel = 0; pixel < 12; ++pixel) bits += field(pixel, 4);
  check.equal(static_cast<int64_t>(bits.size()), 127, "record length");
  expect_bits(check, first, bits, "twelve-hit record");
  expect_counters(check, model, 0, {16, 0, 0, 0, 0, 0});

  const Event& second = model.events()[1];
  check.equal(static_cast<int64_t>(second.hits.size()), 4, "four hits at WINDOW_PHASE 5");
  expect_hit(check, second, 0, 0, 4, 1, 0, "phase 0");
  expect_hit(check, second, 1, 1, 4, 1, 6, "phase 6");
  expect_hit(check, second, 2, 2, 4, 1, 11, "phase 11");
  expect_hit(check, second, 3, 3, 4, 1, 2, "first of two rising steps");
}

// Digital injection at every CAL_PHASE with WINDOW_PHASE 0 and 7 gives (CAL_PHASE - WINDOW_PHASE) mod 12

void test_injection(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kTotCtrl, kLinearToa);
  bc = bench.write(bc, kLatency, 20);

  // Injection enable in pixel row 0 of chain 0 of every core column: the next to last shift step of 256
  bc = bench.write(bc, kPixcfgCol, 0x8000);
  for (int word = 0; word < 128; ++word) bc = bench.write(bc, kPixcfgData, word == 127 ? 0x0001 : 0);

  struct Shot {
    int window_phase;
    int cal_phase;
    int tag;
  };
  std::vector<Shot> shots;
  int64_t base = (bc + 3) / 4 * 4 + 8;
  for (int window_phase : {0, 7}) {
    for (int cal_phase = 0; cal_phase < 12; ++cal_phase, base += 120) {
      bench.write(base, kWindowPhase, window_phase);
      bench.write(base + 12, kCalPhase, cal_phase);

      // Injection from sample 12 (base + 40) + CAL_PHASE, in window base + 40 or the one before
      bench.send(base + 28, command::cal(1));
      int64_t window = base + 40 - (cal_phase < window_phase ? 1 : 0);
      int position = static_cast<int>((window + 20) % 4);
      int tag_base = static_cast<int>(shots.size() % 16);
      trigger(bench, window + 20, tag_base);
      bench.send(base + 64, command::read(tag_base << 2 | position));
      shots.push_back({window_phase, cal_phase, tag_base << 2 | position});
    }
  }
  bench.run_to_bc(base + 200);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), static_cast<int64_t>(shots.size()), "one event per injection");
  for (size_t k = 0; k < model.events().size() && k < shots.size(); ++k) {
    const Event& event = model.events()[k];
    const Shot& shot = shots[k];
    int toa = ((shot.cal_phase - shot.window_phase) % 12 + 12) % 12;
    std::string name = "CAL_PHASE " + std::to_string(shot.cal_phase) + " WINDOW_PHASE " + std::to_string(shot.window_phase);
    check.equal(event.tag, shot.tag, name + " tag");
    check.equal(static_cast<int64_t>(event.hits.size()), 2, name + " two injected pixels");
    expect_hit(check, event, 0, 0, 0, 4, toa, name + " core column 0");
    expect_hit(check, event, 1, 8, 0, 4, toa, name + " core column 1");
  }
}

// Slot rows ceil(hits x fields / 8) per entry, and BUFFER_FULL when fewer are free

void test_slot_rows(Checker& check) {
  ModelConfig config = slice();
  config.num_slot_rows = 4;
  Bench bench(config);
  int64_t bc = bench.start();
  bc = bench.write(bc, kTotCtrl, kLinearToa);
  bench.write(bc, kLatency, 20);

  // Region 0: 16 hits take all four rows, one more hit finds none
  for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, pixel / 4, 100, 4);
  hit(bench, 0, 0, 101, 4);

  // Region 1: 4, 5 and 1 hits take 1, 2 and 1 rows, then one more hit finds none
  for (int pixel = 0; pixel < 4; ++pixel) hit(bench, 4 + pixel, 0, 100, 4);
  for (int pixel = 0; pixel < 5; ++pixel) hit(bench, 4 + pixel % 4, 1 + pixel / 4, 101, 4);
  hit(bench, 7, 3, 102, 4);
  hit(bench, 6, 3, 103, 4);

  // Rows of windows 100 to 103 retire in BCs 104 to 107
  Model& model = bench.model;
  bench.run_to_bc(110);
  check.equal(model.slot_rows_used(0, 0, 104), 0, "region 0 before the retire");
  check.equal(model.slot_rows_used(0, 0, 105), 4, "region 0 with 16 hits");
  check.equal(model.entries_used(0, 0, 106), 1, "region 0 entries");
  check.equal(model.slot_rows_used(0, 1, 105), 1, "region 1 with 4 hits");
  check.equal(model.slot_rows_used(0, 1, 106), 3, "region 1 with 4 and 5 hits");
  check.equal(model.slot_rows_used(0, 1, 107), 4, "region 1 full");
  check.equal(model.slot_rows_used(0, 1, 108), 4, "region 1 after the refused row");
  check.equal(model.entries_used(0, 1, 108), 3, "region 1 entries");
  check.equal(model.slot_rows_used(0, 0, 120), -1, "a BC not yet run");

  // Untriggered entries expire in BC w + L + K + 1; binary rows with ToA store one field per hit
  bench.write(140, kTotCtrl, kBinaryToa);
  for (int pixel = 0; pixel < 16; ++pixel) {
    hit(bench, pixel % 4, pixel / 4, 200, 4);
    hit(bench, pixel % 4, pixel / 4, 201, 4);
  }
  hit(bench, 3, 3, 202, 4);
  bench.run_to_bc(208);
  check.equal(model.slot_rows_used(0, 0, 205), 2, "binary ToA row of 16 hits");
  check.equal(model.slot_rows_used(0, 0, 206), 4, "two binary ToA rows");
  check.equal(model.slot_rows_used(0, 1, 206), 0, "region 1 expired");

  // Binary rows without ToA store nothing, linear rows without ToA one field per hit
  bench.write(240, kTotCtrl, kBinary);
  for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, pixel / 4, 300, 4);
  bench.write(320, kTotCtrl, kLinear);
  for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, pixel / 4, 400, 4);
  bench.run_to_bc(306);
  check.equal(model.slot_rows_used(0, 0, 305), 0, "binary row without ToA");
  check.equal(model.entries_used(0, 0, 305), 1, "binary row takes an entry");
  bench.run_to_bc(406);
  check.equal(model.slot_rows_used(0, 0, 405), 2, "linear row of 16 hits without ToA");
  bench.run_to_bc(500);
  expect_counters(check, model, 0, {16 + 4 + 5 + 1 + 32 + 16 + 16, 0, 3, 0, 0, 0});
}

// Records of each layout in events with and without TOA_PRESENT and TOT_PRESENT

void test_layouts(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);

  // Stored without ToA, read with TOA_PRESENT: code 15
  bench.pulse(0, 0, 12 * 100 + 3, 12);
  bench.write(104, kTotCtrl, kLinearToa);
  trigger(bench, 120, 0);
  bench.send(124, command::read(0));

  // Stored with ToA, read without TOA_PRESENT: the ToA is dropped
  bench.pulse(1, 0, 12 * 150 + 5, 12);
  trigger(bench, 170, 1);
  bench.write(172, kTotCtrl, kLinear);
  bench.send(188, command::read(6));

  // ToA alone, with ToT suppressed
  bench.write(200, kTotCtrl, kLinearToa);
  bench.write(212, kEncCtrl, 1);
  bench.pulse(2, 0, 12 * 260 + 7, 12);
  trigger(bench, 280, 2);
  bench.send(284, command::read(8));

  // Binary row with ToA: ToT sent as 0
  bench.write(300, kTotCtrl, kBinaryToa);
  bench.write(312, kEncCtrl, 0);
  bench.pulse(0, 0, 12 * 350, 12);
  bench.pulse(3, 0, 12 * 350 + 11, 12);
  trigger(bench, 370, 3);
  bench.send(376, command::read(14));
  bench.run_to_bc(500);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 4, "four events");
  if (model.events().size() < 4) return;

  const Event& absent = model.events()[0];
  check.check(absent.toa_present && absent.tot_present, "first event carries ToT and ToA");
  expect_hit(check, absent, 0, 0, 0, 1, kToaAbsent, "hit stored without ToA");
  expect_bits(check, absent, std::string("1") + "000000" + "1" + "0000" + "0001" + "1111", "code 15");

  const Event& dropped = model.events()[1];
  check.check(!dropped.toa_present && dropped.tot_present, "second event without TOA_PRESENT");
  expect_hit(check, dropped, 0, 1, 0, 1, 0, "hit stored with ToA");
  expect_bits(check, dropped, std::string("1") + "000000" + "1" + "00010" + "0001", "stored ToA dropped");

  const Event& toa_only = model.events()[2];
  check.check(toa_only.toa_present && !toa_only.tot_present, "third event carries ToA alone");
  expect_hit(check, toa_only, 0, 2, 0, 0, 7, "hit with ToA alone");
  expect_bits(check, toa_only, std::string("1") + "000000" + "1" + "00100" + "0111", "ToA without ToT");

  const Event& binary = model.events()[3];
  check.check(binary.toa_present && binary.tot_present, "fourth event carries ToT and ToA");
  expect_hit(check, binary, 0, 0, 0, 0, 0, "binary hit at phase 0");
  expect_hit(check, binary, 1, 3, 0, 0, 11, "binary hit at phase 11");
  expect_bits(check, binary, std::string("1") + "000000" + "1" + "0011010" + "0000" "0000" + "0000" "1011",
              "binary row with ToA");
}

// One column entry of r slot rows takes max(r, 1) beats; a record over 118 bits takes the packer two steps

void test_beats_and_parts(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kTotCtrl, kLinearToa);
  bench.write(bc, kLatency, 20);

  // Event end blocks in the order they reach the slots, with the cycle each entered the block queue
  std::vector<int64_t> end_queued;
  bench.model.set_slot_trace([&end_queued](int64_t, char kind, int, int64_t queued_edge) {
    if (kind == 'E') end_queued.push_back(queued_edge);
  });

  // 12 hits with ToA (3 beats, 127 bits), 16 hits with ToA (4 beats, 166 bits), 4 hits with ToA (1 beat, 48 bits)
  for (int pixel = 0; pixel < 12; ++pixel) hit(bench, pixel % 4, pixel / 4, 100, 12);
  trigger(bench, 120, 0);
  bench.send(124, command::read(0));
  for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, pixel / 4, 200, 12);
  trigger(bench, 220, 1);
  bench.send(224, command::read(4));
  for (int pixel = 0; pixel < 4; ++pixel) hit(bench, pixel, 0, 300, 12);
  trigger(bench, 320, 2);
  bench.send(324, command::read(8));

  // The same 12 and 16 hits without ToA (2 beats each, 79 and 102 bits)
  bench.write(340, kTotCtrl, kLinear);
  for (int pixel = 0; pixel < 12; ++pixel) hit(bench, pixel % 4, pixel / 4, 400, 12);
  trigger(bench, 420, 3);
  bench.send(424, command::read(12));
  for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, pixel / 4, 500, 12);
  trigger(bench, 520, 4);
  bench.send(524, command::read(16));
  bench.run_to_bc(700);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 5, "five events");
  check.equal(static_cast<int64_t>(end_queued.size()), 5, "five event end blocks");
  if (model.events().size() < 5 || end_queued.size() < 5) return;
  const char* names[] = {"12 hits with ToA", "16 hits with ToA", "4 hits with ToA", "12 hits", "16 hits"};
  const int beats[] = {3, 4, 1, 2, 2};
  const int bits[] = {127, 166, 48, 79, 102};

  // The builder makes the record with its last beat, one beat per BC, and ends the event a cycle later.
  // Its end block enters the queue 9 cycles after that, or 10 behind a record of two packer parts.
  for (int k = 0; k < 5; ++k) {
    const Event& event = model.events()[k];
    std::string name = names[k];
    check.equal(event.last_valid_bits + 64 * (event.data_blocks - 1), bits[k], name + " coded bits");
    check.equal(event.end_edge - event.start_edge - 12 * (beats[k] - 1), model.events()[2].end_edge - model.events()[2].start_edge,
                name + " one BC per beat");
    check.equal(end_queued[k] - event.end_edge, bits[k] > 118 ? 10 : 9, name + " end block into the queue");
  }
}

// A BUSY event keeps or drops whole records at SIZE_CAP, and counts the hits of a dropped record once

void test_truncation(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kTotCtrl, kLinearToa);
  bc = bench.write(bc, kLatency, 20);
  bc = bench.write(bc, kBusyHigh, 0);
  bench.write(bc, kSizeCap, 3);

  // Region 0 with 16 hits (166 bits) fits three blocks, region 1 with 4 hits (42 bits more) does not
  for (int window : {100, 200}) {
    for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, pixel / 4, window, 12);
    for (int pixel = 0; pixel < 4; ++pixel) hit(bench, 4 + pixel, 0, window, 12);
  }
  trigger(bench, 120, 0);
  bench.send(124, command::read(0));

  // Two blocks: the first record is dropped, and every later one with it
  bench.write(140, kSizeCap, 2);
  trigger(bench, 220, 1);
  bench.send(224, command::read(4));
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 2, "two events");
  if (model.events().size() < 2) return;
  const Event& kept = model.events()[0];
  check.check(kept.busy && kept.truncated, "BUSY and TRUNCATED at three blocks");
  check.equal(kept.hit_count, 16, "hits of the kept record");
  std::string bits = std::string("1") + "000000" + "1" + kTreeAll;
  for (int pixel = 0; pixel < 16; ++pixel) bits += "0001";
  for (int pixel = 0; pixel < 16; ++pixel) bits += "0001";
  expect_bits(check, kept, bits, "kept four-beat record");

  const Event& empty = model.events()[1];
  check.check(empty.busy && empty.truncated, "BUSY and TRUNCATED at two blocks");
  check.check(empty.hit_count == 0 && empty.data_blocks == 0 && empty.hits.empty(), "every record dropped");
  expect_counters(check, model, 0, {40, 0, 0, 0, 0, 4 + 20});
}

// A timed-out tag counts the hits of a four-beat record once

void test_timeout(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kTotCtrl, kLinearToa);
  bc = bench.write(bc, kTagTimeout, 50);
  bench.write(bc, kLatency, 20);
  for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, pixel / 4, 100, 12);
  for (int pixel = 0; pixel < 5; ++pixel) hit(bench, 8 + pixel % 4, pixel / 4, 100, 12);
  trigger(bench, 120, 2);
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(model.reg_value(kTagTimeouts), 1, "TAG_TIMEOUTS");
  check.check(model.events().empty(), "no event");
  expect_counters(check, model, 0, {16, 0, 0, 0, 16, 0});
  expect_counters(check, model, 1, {5, 0, 0, 0, 5, 0});
}

// A matrix reset after the first beats of a four-beat record drops the record whole

void test_matrix_reset_record(Checker& check) {
  auto run = [](Bench& bench) {
    int64_t bc = bench.start();
    bc = bench.write(bc, kTotCtrl, kLinearToa);
    bench.write(bc, kLatency, 20);
    for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, pixel / 4, 100, 12);
    trigger(bench, 120, 0);
    bench.send(124, command::read(0));
  };

  // The record is made in the cycle its last beat is taken, one cycle before the event end
  Bench whole(slice());
  run(whole);
  whole.run_to_bc(300);
  check.equal(static_cast<int64_t>(whole.model.events().size()), 1, "event without the reset");
  if (whole.model.events().empty()) return;
  int64_t last_beat = whole.model.events()[0].end_edge - 1;

  // The reset is first sampled six cycles before the last beat, after the third
  Bench cut(slice());
  run(cut);
  cut.model.matrix_reset(last_beat - 6, last_beat + 60);
  cut.run_to_bc(400);
  Model& model = cut.model;
  check.equal(static_cast<int64_t>(model.events().size()), 1, "event cut by the reset");
  if (model.events().empty()) return;
  const Event& event = model.events()[0];
  check.check(event.matrix_reset_end && !event.matrix_reset_start, "MATRIX_RESET in the event end");
  check.check(event.hits.empty() && event.hit_count == 0 && event.data_blocks == 0, "record dropped whole");
  check.check(!event.truncated, "not TRUNCATED");
  expect_counters(check, model, 0, {16, 0, 0, 0, 0, 0});
  check.equal(model.slot_rows_used(0, 0, model.now() / 12), 0, "slot rows cleared");
}

// The matrix frees its rows at a periphery reset from BC f + 1, f being the first clk_bx edge to sample
// the fall, for a fall in phase 11 (edge 12 f) and in phase 4 of BC f - 1 (edge 12 (f - 1) + 5)

void test_periph_reset_fill(Checker& check) {
  for (int64_t from : {12 * 110, 12 * 109 + 5}) {
    Bench bench(slice());
    int64_t bc = bench.start();
    bench.write(bc, kTotCtrl, kLinearToa);
    for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, pixel / 4, 100, 4);
    bench.model.periph_reset(from, from + 12 * 20);
    bench.run_to_bc(115);
    std::string name = "fall sampled at edge " + std::to_string(from);
    Model& model = bench.model;
    check.equal(model.slot_rows_used(0, 0, 110), 4, name + ", BC 110");
    check.equal(model.slot_rows_used(0, 0, 111), 4, name + ", BC 111 after BC f = 110 ran");
    check.equal(model.slot_rows_used(0, 0, 112), 0, name + ", BC 112 after BC f + 1 freed the rows");
    check.equal(model.entries_used(0, 0, 112), 0, name + ", entries");
  }
}

// A frame event whose region holds rows stored before and after a TOT_CTRL.toa write

void test_stream_layouts(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);
  bench.send(48, command::bcr());
  bench.write(52, kStreamCtrl, 1);

  // BCID 0 is BC 52: entry BC 72 (window 52), 16-BC frames; rows from BC 77 on store ToA, exit BC 104
  bench.write(64, kTotCtrl, kLinearToa);
  bench.write(80, kStreamCtrl, 0);
  bench.pulse(0, 0, 12 * 68 + 2, 12);
  bench.pulse(1, 0, 12 * 78 + 2, 12);
  bench.run_to_bc(300);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 2, "two frame events");
  if (model.events().size() < 2) return;
  const Event& heartbeat = model.events()[0];
  check.check(heartbeat.stream && heartbeat.tag == 0 && heartbeat.hits.empty(), "first frame without hits");
  const Event& event = model.events()[1];
  check.check(event.stream && event.tag == 1 && event.toa_present, "second frame with TOA_PRESENT");
  expect_hit(check, event, 0, 0, 0, 1, kToaAbsent, "window 68 stored without ToA");
  expect_hit(check, event, 1, 1, 0, 1, 2, "window 78 stored with ToA");
  if (event.hits.size() == 2) check.check(event.hits[0].offset == 0 && event.hits[1].offset == 10, "window offsets");
  std::string bits = std::string("1") + "000000" + "1" + "0000" + "0000" + "0001" + "1111";
  bits += std::string("0") + "001" + "1010" + "00010" + "0001" + "0010";
  expect_bits(check, event, bits, "records of both layouts");
}

}  // namespace

}  // namespace test
}  // namespace jr

int main() {
  using jr::test::Checker;
  struct Case {
    const char* name;
    std::function<void(Checker&)> run;
  };
  const std::vector<Case> cases = {
      {"fine phase of pulses", jr::test::test_fine_phase},
      {"fine phase of digital injection", jr::test::test_injection},
      {"slot rows by layout", jr::test::test_slot_rows},
      {"record layouts", jr::test::test_layouts},
      {"beats and packer parts", jr::test::test_beats_and_parts},
      {"truncation of whole records", jr::test::test_truncation},
      {"timeout of a four-beat record", jr::test::test_timeout},
      {"matrix reset in a record", jr::test::test_matrix_reset_record},
      {"slot rows at a periphery reset", jr::test::test_periph_reset_fill},
      {"stream: layouts in one frame", jr::test::test_stream_layouts},
  };

  int failed_cases = 0;
  int checks = 0;
  int failed_checks = 0;
  for (const Case& test : cases) {
    Checker check;
    std::printf("[model] %s\n", test.name);
    test.run(check);
    checks += check.passed() + check.failed();
    failed_checks += check.failed();
    if (check.failed()) ++failed_cases;
    std::printf("[model]   %d checks, %d failed\n", check.passed() + check.failed(), check.failed());
  }
  std::printf("[model] %s: %zu cases, %d failed; %d checks, %d failed\n", failed_cases ? "FAIL" : "PASS",
              cases.size(), failed_cases, checks, failed_checks);
  return failed_cases ? 1 : 0;
}
