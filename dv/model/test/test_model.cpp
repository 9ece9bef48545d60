// Reference model self-tests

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
constexpr int kTagTimeout = 0x09;
constexpr int kEncCtrl = 0x0A;
constexpr int kChipId = 0x00;
constexpr int kCmdBadFrames = 0x21;
constexpr int kCmdLockLoss = 0x22;
constexpr int kTrigAccepted = 0x23;
constexpr int kTrigRefused = 0x24;
constexpr int kTagTimeouts = 0x25;
constexpr int kReadUnknown = 0x26;
constexpr int kEventsSent = 0x28;
constexpr int kTagsPending = 0x29;
constexpr int kRdregDropped = 0x2A;
constexpr int kLanes = 0x04;
constexpr int kServiceRatio = 0x08;
constexpr int kAlignPeriod = 0x0C;
constexpr int kMonCtrl = 0x0B;
constexpr int kSizeCap = 0x05;
constexpr int kBusyHigh = 0x06;
constexpr int kStreamCtrl = 0x0E;
constexpr int kFrameLength = 0x0F;
constexpr int kStatus = 0x20;
constexpr int kTrigIgnored = 0x2B;
constexpr int kStatusStreaming = 8;

ModelConfig slice() { return ModelConfig{2, 8}; }

// Symbol table and frame builders against the specification's table

void test_symbols(Checker& check) {
  check.equal(command::data_symbol(0), 0x17, "D0");
  check.equal(command::data_symbol(13), 0x3C, "D13");
  check.equal(command::data_symbol(31), 0x72, "D31");
  check.equal(command::trigger_symbol(1), 0x74, "T1");
  check.equal(command::trigger_symbol(8), 0x95, "T8");
  check.equal(command::trigger_symbol(15), 0xA6, "T15");
  check.equal(command::noop(), 0xA9A9, "NOOP frame");
  check.equal(command::bcr(), 0xAAAA, "BCR frame");
  check.equal(command::sync(), 0xF00F, "sync frame");
  check.equal(command::read(0), 0xAC17, "READ_L D0");
  check.equal(command::read(33), 0xB11B, "READ_H D1");
  check.equal(command::cal(1), 0xB81B, "CAL D1");
  std::vector<uint16_t> write = command::write_register(0x01, 20);
  check.equal(static_cast<int64_t>(write.size()), 3, "WRREG frames");
  check.equal(write[0], 0xB217, "WRREG first frame");
  check.equal(write[1], 0x2717, "WRREG second frame");
  check.equal(write[2], 0x1B33, "WRREG third frame");
  std::vector<uint16_t> read = command::read_register(0x29);
  check.equal(read[0], 0xB42B, "RDREG first frame");
  check.equal(read[1], 0x2717, "RDREG second frame");
}

// Linear and dual-slope ToT from the window count

void test_tot(Checker& check) {
  check.equal(tot_from_count(0, 0, 8), 0, "linear n=0");
  check.equal(tot_from_count(7, 0, 8), 7, "linear n=7");
  check.equal(tot_from_count(20, 0, 8), 15, "linear n=20");
  check.equal(saturation_count(0, 8), 15, "linear S");
  check.equal(tot_from_count(8, 1, 8), 8, "dual n=8 knee 8");
  check.equal(tot_from_count(11, 1, 8), 8, "dual n=11 knee 8");
  check.equal(tot_from_count(12, 1, 8), 9, "dual n=12 knee 8");
  check.equal(tot_from_count(35, 1, 8), 14, "dual n=35 knee 8");
  check.equal(tot_from_count(36, 1, 8), 15, "dual n=36 knee 8");
  check.equal(saturation_count(1, 8), 36, "dual S knee 8");
  check.equal(saturation_count(1, 1), 57, "dual S knee 1");
  check.equal(tot_from_count(10, 1, 4), 5, "dual n=10 knee 4");
  check.equal(saturation_count(2, 8), 1, "binary S");
  check.equal(tot_from_count(5, 3, 8), 0, "binary ToT");
}

// One hit, one trigger, one read, and the bit stream of its record

void test_single_hit(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kLatency, 20);
  bench.send(bc, command::bcr());

  // Pixel (3, 5): windows 100 to 102 end high, 103 ends low, so n = 3
  hit(bench, 3, 5, 100, 4 + 2 * 12 + 8);
  trigger(bench, 120, 0);
  bench.send(124, command::read(0));
  bench.run_to_bc(260);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 1, "one event");
  if (model.events().empty()) return;
  const Event& event = model.events().front();
  check.equal(event.tag, 0, "tag");
  check.check(event.bcid_known, "BCID known after BCR");
  check.equal(event.bcid, 100 - 52, "BCID of window 100 with BCR frame at 48");
  check.check(!event.busy && !event.tag_unknown && !event.matrix_reset_start && event.tot_present, "start flags");
  check.check(!event.truncated && !event.matrix_reset_end && !event.tag_unknown_end, "end flags");
  check.equal(event.hit_count, 1, "hit count");
  check.equal(static_cast<int64_t>(event.hits.size()), 1, "hits");
  if (!event.hits.empty()) {
    check.equal(event.hits[0].col, 3, "hit column");
    check.equal(event.hits[0].row, 5, "hit row");
    check.equal(event.hits[0].tot, 3, "hit ToT");
  }

  // New column, column 0, region step 3, hitmap tree of pixel 7, ToT 3
  std::string bits = std::string("1") + "000000" + "01" + "001" + "0" + "10" + "10" + "10" + "0011";
  check.equal(event.data_blocks, 1, "data blocks");
  check.equal(event.last_valid_bits, static_cast<int>(bits.size()), "valid bits");
  check.check(event.payload == payload_from_bits(bits), "payload bit stream");

  // The read goes on the column broadcast of BC c + K + 2, after its own release in BC 128
  check.equal(event.dispatch_bc, 120 + 14 + 2, "broadcast BC of the read");
  expect_counters(check, model, 0, {1, 0, 0, 0, 0, 0});
  expect_counters(check, model, 1, {0, 0, 0, 0, 0, 0});
  check.equal(model.reg_value(kTrigAccepted), 1, "TRIG_ACCEPTED");
  check.equal(model.reg_value(kEventsSent), 1, "EVENTS_SENT");
  check.equal(model.reg_value(kTagsPending), 0, "TAGS_PENDING");
}

// Hit exactly at the latency edge at the timestamp wrap, with the maximum latency

void test_latency_edge(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kLatency, 1023);
  bench.send(bc, command::bcr());

  // Windows 2046, 2047 and 2048 (timestamp 0) in three pixels of region 0
  hit(bench, 0, 0, 2046, 12);
  hit(bench, 1, 0, 2047, 12);
  hit(bench, 2, 0, 2048, 12);

  // Triggers at 3070 and 3071 name 2047 and 2048 and reach the regions at age L + K
  bench.send(3068, command::trigger(0x3, 0));
  bench.send(3072, command::read(2));
  bench.send(3076, command::read(3));
  bench.run_to_bc(3300);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 2, "two events");
  if (model.events().size() < 2) return;
  const Event& first = model.events()[0];
  const Event& second = model.events()[1];
  check.equal(first.tag, 2, "first tag");
  check.equal(first.bcid, (2047 - 52) & 0xFFF, "first BCID");
  check.equal(static_cast<int64_t>(first.hits.size()), 1, "first hits");
  if (!first.hits.empty()) check.check(first.hits[0].col == 1 && first.hits[0].row == 0 && first.hits[0].tot == 1, "first hit");
  check.equal(second.tag, 3, "second tag");
  check.equal(second.bcid, (2048 - 52) & 0xFFF, "second BCID");
  check.equal(static_cast<int64_t>(second.hits.size()), 1, "second hits");
  if (!second.hits.empty()) check.check(second.hits[0].col == 2 && second.hits[0].tot == 1, "second hit");
  expect_counters(check, model, 0, {3, 0, 0, 0, 0, 0});
}

// Three staging rows held by long pulses, a fourth BC with a leading edge

void test_staging_full(Checker& check) {
  Bench bench(slice());
  bench.start();
  hit(bench, 0, 0, 100, 120);
  hit(bench, 1, 0, 101, 120);
  hit(bench, 2, 0, 102, 120);
  hit(bench, 3, 0, 103, 24);
  hit(bench, 0, 1, 200, 4);
  bench.run_to_bc(300);
  expect_counters(check, bench.model, 0, {4, 1, 0, 0, 0, 0});
}

// No free entry, then too few slot rows, then binary mode that needs none

void test_buffer_full(Checker& check) {
  {
    ModelConfig config = slice();
    config.num_entries = 2;
    Bench bench(config);
    bench.start();
    hit(bench, 0, 0, 100, 4);
    hit(bench, 1, 0, 101, 4);
    hit(bench, 2, 0, 102, 4);
    bench.run_to_bc(300);
    expect_counters(check, bench.model, 0, {2, 0, 1, 0, 0, 0});

    // Entries expire at age L + K + 1 and are taken again
    hit(bench, 0, 0, 700, 4);
    bench.run_to_bc(800);
    expect_counters(check, bench.model, 0, {3, 0, 1, 0, 0, 0});
  }
  {
    ModelConfig config = slice();
    config.num_slot_rows = 1;
    Bench bench(config);
    bench.start();
    for (int pixel = 0; pixel < 9; ++pixel) hit(bench, pixel % 4, pixel / 4, 100, 4);
    for (int pixel = 0; pixel < 8; ++pixel) hit(bench, 4 + pixel % 4, pixel / 4, 101, 4);
    bench.write(200, kTotCtrl, 0x82);
    for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, 4 + pixel / 4, 300, 4);
    bench.run_to_bc(400);
    expect_counters(check, bench.model, 0, {8 + 16, 0, 9, 0, 0, 0});
  }
}

// A refused trigger frees its entry in step 1; that entry is not taken again in the same BC

void test_refused_trigger(Checker& check) {
  ModelConfig config = slice();
  config.num_entries = 1;
  Bench bench(config);
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);

  // Tag 4 accepted for empty window 60, refused for window 100
  hit(bench, 0, 0, 100, 4);
  trigger(bench, 80, 1);
  trigger(bench, 120, 1);

  // The discard reaches the matrix in BC 134; rows of windows 130 and 131 retire in BCs 134 and 135
  hit(bench, 1, 0, 130, 4);
  hit(bench, 2, 0, 131, 4);
  bench.send(140, command::read(4));
  bench.run_to_bc(300);

  Model& model = bench.model;
  expect_counters(check, model, 0, {2, 0, 1, 1, 0, 0});
  check.equal(model.reg_value(kTrigAccepted), 1, "TRIG_ACCEPTED");
  check.equal(model.reg_value(kTrigRefused), 1, "TRIG_REFUSED");
  check.equal(static_cast<int64_t>(model.events().size()), 1, "event of the accepted trigger");
  if (!model.events().empty()) {
    const Event& event = model.events().front();
    check.check(event.tag == 4 && event.hits.empty() && !event.tag_unknown, "empty owner event of tag 4");
  }
}

// Several records in two core columns, then one record with ToT suppressed

void test_bit_stream(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);

  // A pulse of 12 k samples from sample 1 of window 100 ends high in k windows, so ToT k
  hit(bench, 0, 0, 100, 24);
  hit(bench, 7, 3, 100, 12);
  for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, 24 + pixel / 4, 100, 36);
  hit(bench, 13, 5, 100, 48);
  trigger(bench, 120, 0);
  bench.send(124, command::read(0));
  bench.write(140, kEncCtrl, 1);
  hit(bench, 0, 0, 200, 24);
  trigger(bench, 220, 1);
  bench.send(224, command::read(4));
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 2, "two events");
  if (model.events().size() < 2) return;
  const Event& event = model.events()[0];

  // Region 0 pixel 0; region 1 pixel 15 (step 1); region 12 all pixels (step 11); column 1 region 3 pixel 5
  std::string all_tot;
  for (int pixel = 0; pixel < 16; ++pixel) all_tot += "0011";
  std::string bits = std::string("1") + "000000" + "1" + "0000" + "0010";
  bits += std::string("0") + "1" + "10101010" + "0001";
  bits += std::string("0") + "00" + "00001100" + std::string(30, '1') + all_tot;
  bits += std::string("1") + "000001" + "01" + "010" + "010010" + "0100";
  check.equal(event.data_blocks, 3, "data blocks");
  check.equal(event.last_valid_bits, static_cast<int>(bits.size()) - 128, "valid bits of the last block");
  check.check(event.payload == payload_from_bits(bits), "payload bit stream of four records");
  check.equal(event.hit_count, 19, "hit count");
  check.equal(static_cast<int64_t>(event.hits.size()), 19, "hits");
  if (event.hits.size() == 19) {
    check.check(event.hits[0].col == 0 && event.hits[0].row == 0 && event.hits[0].tot == 2, "first hit");
    check.check(event.hits[1].col == 7 && event.hits[1].row == 3 && event.hits[1].tot == 1, "second hit");
    check.check(event.hits[2].col == 0 && event.hits[2].row == 24 && event.hits[2].tot == 3, "first hit of region 12");
    check.check(event.hits[17].col == 3 && event.hits[17].row == 27 && event.hits[17].tot == 3, "last hit of region 12");
    check.check(event.hits[18].col == 13 && event.hits[18].row == 5 && event.hits[18].tot == 4, "hit of column 1");
  }

  const Event& suppressed = model.events()[1];
  std::string short_bits = std::string("1") + "000000" + "1" + "0000";
  check.check(!suppressed.tot_present, "TOT_PRESENT cleared");
  check.equal(suppressed.last_valid_bits, static_cast<int>(short_bits.size()), "valid bits without ToT");
  check.check(suppressed.payload == payload_from_bits(short_bits), "payload without ToT");
  check.check(suppressed.hits.size() == 1 && suppressed.hits[0].tot == 0, "hit sent without ToT");
}

// A read in the frame right after its trigger, at each trigger position, waits for the read hold

void test_read_after_trigger(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);
  for (int position = 0; position < 4; ++position) {
    int64_t frame = 200 + 40 * position;
    hit(bench, 4 * position, 8, frame + position - 20, 12);
    bench.send(frame, command::trigger(8 >> position, position));
    bench.send(frame + 4, command::read(position << 2 | position));
  }
  bench.run_to_bc(500);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 4, "four events");
  for (size_t k = 0; k < model.events().size() && k < 4; ++k) {
    const Event& event = model.events()[k];
    int position = static_cast<int>(k);
    int64_t command_bc = 200 + 40 * position + position;
    std::string name = "position " + std::to_string(position);
    check.equal(event.tag, position << 2 | position, name + " tag");
    check.equal(event.dispatch_bc, command_bc + 14 + 2, name + " read held until BC c + K + 2");
    check.check(event.hits.size() == 1 && event.hits[0].col == 4 * position && event.hits[0].row == 8, name + " hit");
  }
  expect_counters(check, model, 0, {2, 0, 0, 0, 0, 0});
  expect_counters(check, model, 1, {2, 0, 0, 0, 0, 0});
}

// Dual-slope rows that leave staging one BC before, in, and one BC after the BC their trigger arrives

void test_trigger_at_retire(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kTotCtrl, 0x11);
  bench.write(bc, kLatency, 16);

  // n windows high: measurement ends in window w + n, seen in BC w + n + 3, row ready in BC w + n + 4
  for (int window : {100, 200}) {
    hit(bench, 0, 0, window, 12 * 25);
    hit(bench, 4, 0, window, 12 * 26);
    hit(bench, 0, 4, window, 12 * 27);
  }

  // Trigger for window 100 reaches the regions in BC 100 + L + K = 130
  trigger(bench, 116, 0);
  bench.send(160, command::read(0));
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 1, "one event");
  if (!model.events().empty()) {
    const Event& event = model.events().front();
    check.equal(static_cast<int64_t>(event.hits.size()), 3, "hits of rows leaving at BC 129, 130 and 131");
    for (const Hit& hit : event.hits) check.equal(hit.tot, 7, "dual-slope ToT of 25 to 27 windows with knee 1");
  }

  // Untriggered: rows leaving at ages 29 and 30 write entries, the row still in staging at age 31 expires there
  expect_counters(check, model, 0, {5, 0, 0, 0, 0, 0});
}

// A tag left pending past TAG_TIMEOUT is drained and counted, and a later read is not its owner

void test_timeout(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kTagTimeout, 50);
  bench.write(bc, kLatency, 20);
  hit(bench, 0, 0, 100, 12);
  hit(bench, 8, 0, 100, 12);
  hit(bench, 9, 0, 100, 12);
  trigger(bench, 120, 2);
  bench.send(200, command::read(8));
  bench.run_to_bc(400);

  Model& model = bench.model;
  expect_counters(check, model, 0, {1, 0, 0, 0, 1, 0});
  expect_counters(check, model, 1, {2, 0, 0, 0, 2, 0});
  check.equal(model.reg_value(kTagTimeouts), 1, "TAG_TIMEOUTS");
  check.equal(model.reg_value(kReadUnknown), 1, "READ_UNKNOWN");
  check.equal(static_cast<int64_t>(model.events().size()), 1, "only the non-owner event");
  if (!model.events().empty()) {
    const Event& event = model.events().front();
    check.check(event.tag == 8 && event.tag_unknown && event.tag_unknown_end && event.hits.empty(), "TAG_UNKNOWN event");
    check.equal(event.data_blocks, 0, "no data blocks");
  }
}

// Unknown and duplicate reads give TAG_UNKNOWN events in queue order

void test_non_owner_reads(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);
  bench.send(60, command::read(33));
  hit(bench, 4, 4, 101, 12);
  trigger(bench, 121, 2);
  bench.send(124, command::read(9));
  bench.send(128, command::read(9));
  bench.run_to_bc(300);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 3, "three events");
  if (model.events().size() < 3) return;
  const Event& unknown = model.events()[0];
  const Event& owner = model.events()[1];
  const Event& duplicate = model.events()[2];
  check.check(unknown.tag == 33 && unknown.tag_unknown && !unknown.bcid_known, "unknown tag 33");
  check.check(owner.tag == 9 && !owner.tag_unknown && owner.hits.size() == 1, "owner read of tag 9");
  if (!owner.hits.empty()) check.check(owner.hits[0].col == 4 && owner.hits[0].row == 4, "hit of tag 9");
  check.check(duplicate.tag == 9 && duplicate.tag_unknown && duplicate.hits.empty(), "duplicate read of tag 9");
  check.equal(model.reg_value(kReadUnknown), 2, "READ_UNKNOWN");
  check.equal(model.reg_value(kEventsSent), 3, "EVENTS_SENT");
}

// Dual-slope ToT with knee 4 and a ten-window pulse, then binary mode

void test_dual_slope(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kTotCtrl, 0x41);
  bench.write(bc, kLatency, 20);
  hit(bench, 0, 0, 100, 12 * 10);
  trigger(bench, 120, 0);
  bench.send(124, command::read(0));
  bench.write(200, kTotCtrl, 0x02);
  hit(bench, 0, 0, 300, 12 * 10);
  trigger(bench, 320, 1);
  bench.send(324, command::read(4));
  bench.run_to_bc(500);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 2, "two events");
  if (model.events().size() < 2) return;
  const Event& dual = model.events()[0];
  const Event& binary = model.events()[1];
  check.check(dual.hits.size() == 1 && dual.hits[0].tot == 5, "dual-slope ToT 5");
  check.check(binary.hits.size() == 1 && binary.hits[0].tot == 0 && binary.tot_present, "binary ToT sent as 0");
}

// Bad frames, loss of lock, an interrupted register write, and register reads

void test_commands(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  for (int frame = 0; frame < 4; ++frame) bench.send(bc + 4 * frame, 0xC3C3);
  bench.run_to_bc(bc + 20);
  Model& model = bench.model;
  check.check(!model.locked(), "lock lost after four bad frames");
  check.equal(model.reg_value(kCmdBadFrames), 4, "CMD_BAD_FRAMES");
  check.equal(model.reg_value(kCmdLockLoss), 1, "CMD_LOCK_LOSS");

  // Lock again, then a write cut by a NOOP, a write with a trigger frame inside, and reads
  bc = 100;
  for (int frame = 0; frame < 8; ++frame) bench.send(bc + 4 * frame, command::sync());
  bc += 32;
  std::vector<uint16_t> write = command::write_register(kLatency, 77);
  bench.send(bc, write[0]);
  bench.send(bc + 8, write[1]);
  bench.send(bc + 12, write[2]);
  bc += 16;
  bench.send(bc, write[0]);
  bench.send(bc + 4, write[1]);
  bench.send(bc + 8, command::trigger(0x8, 0));
  bench.send(bc + 12, write[2]);
  bc += 16;
  bc = bench.read_register(bc, kChipId);
  bc = bench.read_register(bc, kLatency);
  bc = bench.read_register(bc, kCmdBadFrames);
  bench.write(bc, kLatency, 3);
  bench.run_to_bc(bc + 40);

  check.check(model.locked(), "locked again");
  check.equal(model.reg_value(kLatency), 16, "LATENCY below 16 stores 16");
  check.equal(static_cast<int64_t>(model.register_reads().size()), 3, "three register reads");
  if (model.register_reads().size() == 3) {
    check.equal(model.register_reads()[0].value, 0x4A52, "CHIP_ID");
    check.equal(model.register_reads()[1].value, 77, "LATENCY after the write with a trigger inside");
    check.equal(model.register_reads()[2].value, 4 + 3, "bad frames: four, the cut write, its two orphan frames");
    check.equal(model.register_reads()[0].kind, kServiceRegisterRead, "service kind");
    check.equal(model.register_reads()[1].index, kLatency, "service index");
  }
}

// A matrix reset flags the pending tag and the trigger naming a BC before its end

void test_matrix_reset(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);
  hit(bench, 0, 0, 100, 12);
  trigger(bench, 120, 0);
  bench.model.matrix_reset(12 * 140, 12 * 142);
  trigger(bench, 156, 1);
  hit(bench, 0, 0, 168, 12);
  trigger(bench, 188, 2);
  bench.send(200, command::read(0));
  bench.send(204, command::read(4));
  bench.send(208, command::read(8));
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 3, "three events");
  if (model.events().size() < 3) return;
  const Event& pending = model.events()[0];
  const Event& named = model.events()[1];
  const Event& after = model.events()[2];
  check.check(pending.matrix_reset_start && pending.matrix_reset_end && pending.hits.empty(), "pending tag flagged");
  check.check(named.matrix_reset_start && named.matrix_reset_end, "trigger naming a BC in the reset flagged");
  check.check(!after.matrix_reset_start && !after.matrix_reset_end && after.hits.size() == 1, "later trigger normal");
  expect_counters(check, model, 0, {2, 0, 0, 0, 0, 0});
}

// A read that jr_trig issues in phase 10 of BC 135 meets a matrix reset first sampled at that edge or
// the edge before. Issued at the sampling edge, it goes out and its end alone is flagged; the reset
// sampled one edge earlier holds it, and its start is flagged too. The release is first sampled at the
// clk_bx edge of BC 140, so the matrix runs from BC 141, window 141 is flagged and window 142 is not.

void test_matrix_reset_sample_edges(Checker& check) {
  for (int phase : {9, 10}) {
    Bench bench(slice());
    int64_t bc = bench.start();
    bench.write(bc, kLatency, 20);
    hit(bench, 0, 0, 100, 12);
    trigger(bench, 120, 0);
    bench.send(124, command::read(0));
    bench.model.matrix_reset(12 * 135 + phase, 12 * 140);
    hit(bench, 1, 0, 141, 12);
    hit(bench, 2, 0, 142, 12);
    bench.send(160, command::trigger(0x6, 1));
    bench.send(180, command::read(5));
    bench.send(184, command::read(6));
    bench.run_to_bc(400);

    Model& model = bench.model;
    std::string name = "fall sampled in phase " + std::to_string(phase);
    check.equal(static_cast<int64_t>(model.events().size()), 3, name + ": three events");
    if (model.events().size() < 3) continue;
    const Event& held = model.events()[0];
    const Event& first = model.events()[1];
    const Event& second = model.events()[2];
    if (phase == 10) {
      check.equal(held.dispatch_bc, 136, name + ": read on the broadcast of BC 136");
      check.check(!held.matrix_reset_start && held.matrix_reset_end && held.hits.empty(), name + ": end flagged only");
    } else {
      check.check(held.dispatch_bc > 141, name + ": read held until the periphery sees the matrix run");
      check.check(held.matrix_reset_start && held.matrix_reset_end && held.hits.empty(), name + ": start and end flagged");
    }
    check.check(first.matrix_reset_start && first.matrix_reset_end && first.hits.size() == 1,
                name + ": window m + 1 recorded and flagged");
    check.check(!second.matrix_reset_start && !second.matrix_reset_end && second.hits.size() == 1,
                name + ": window m + 2 normal");
  }
}

// Frames starting at phase 4 are in phase; at phase 5 their commands name BCs one later and are
// released one BC later

void test_frame_phase(Checker& check) {
  for (int phase : {4, 5}) {
    Bench bench(slice(), phase);
    int64_t bc = bench.start();
    bench.write(bc, kLatency, 20);
    hit(bench, 0, 0, 100, 12);
    trigger(bench, 120, 0);
    bench.send(160, command::read(0));
    bench.run_to_bc(300);

    Model& model = bench.model;
    std::string name = "phase " + std::to_string(phase);
    check.equal(static_cast<int64_t>(model.events().size()), 1, name + " one event");
    if (model.events().empty()) continue;
    const Event& event = model.events().front();
    check.equal(static_cast<int64_t>(event.hits.size()), phase <= 4 ? 1 : 0, name + " hit of window 100");
    check.equal(event.dispatch_bc, 160 + (phase <= 4 ? 6 : 7), name + " read on the broadcast two BCs after its release");
  }
}

// A trigger that names a window in which the matrix still saw the periphery in reset flags its event

void test_periph_reset_flag(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);
  bench.model.periph_reset(12 * 200 + 5, 12 * 203 + 5);
  for (int frame = 0; frame < 8; ++frame) bench.send(204 + 4 * frame, command::sync());
  bench.write(236, kLatency, 20);
  hit(bench, 0, 0, 204, 12);
  hit(bench, 1, 0, 260, 12);
  trigger(bench, 224, 0);
  trigger(bench, 280, 1);
  bench.send(300, command::read(0));
  bench.send(304, command::read(4));
  bench.run_to_bc(500);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 2, "two events after the periphery reset");
  if (model.events().size() < 2) return;
  const Event& cut = model.events()[0];
  const Event& after = model.events()[1];
  check.check(cut.matrix_reset_start && cut.matrix_reset_end && cut.hits.empty(), "window in the reset flagged");
  check.check(!after.matrix_reset_start && !after.matrix_reset_end && after.hits.size() == 1, "later window normal");
}

// After rst_480_ni rises in BC e, windows up to e + 9 lose their hits, window e + 10 keeps its hit
// and is flagged, and window e + 11 is normal

void test_periph_reset_windows(Checker& check) {
  Bench bench(slice());
  bench.start();
  bench.model.periph_reset(12 * 200 + 5, 12 * 203 + 5);
  for (int frame = 0; frame < 8; ++frame) bench.send(204 + 4 * frame, command::sync());
  bench.write(236, kLatency, 40);
  for (int k = 9; k <= 11; ++k) hit(bench, k, 0, 203 + k, 4);
  bench.send(252, command::trigger(0xE, 2));
  for (int tag = 8; tag <= 10; ++tag) bench.send(260 + 4 * (tag - 8), command::read(tag));
  bench.run_to_bc(500);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 3, "three events after the periphery reset");
  if (model.events().size() < 3) return;
  const Event& lost = model.events()[0];
  const Event& kept = model.events()[1];
  const Event& normal = model.events()[2];
  check.check(lost.matrix_reset_start && lost.matrix_reset_end && lost.hits.empty(), "window e + 9 lost and flagged");
  check.check(kept.matrix_reset_start && kept.matrix_reset_end && kept.hits.size() == 1,
              "window e + 10 kept and flagged");
  check.check(!normal.matrix_reset_start && !normal.matrix_reset_end && normal.hits.size() == 1,
              "window e + 11 normal");
}

// A periphery reset shorter than the report path: the hits written before the matrix saw it are not
// counted, those of windows from e + 10 are

void test_periph_reset_reports(Checker& check) {
  Bench bench(slice());
  bench.start();
  hit(bench, 0, 0, 100, 4);
  hit(bench, 1, 0, 102, 4);
  bench.model.periph_reset(12 * 106, 12 * 107);
  hit(bench, 2, 0, 117, 4);
  bench.run_to_bc(300);
  expect_counters(check, bench.model, 0, {1, 0, 0, 0, 0, 0});
}

// The matrix keeps its copy of LATENCY through BC f, f being the first clk_bx edge to sample the fall of
// rst_480_ni: an entry due to expire in BC 135 at L = 20 expires there when the reset falls in BC 134 or 135,
// in any phase, and the reset frees it in BC 135 when it falls in BC 133

void test_periph_reset_latency_copy(Checker& check) {
  for (int64_t from : {12 * 133 + 5, 12 * 134 + 1, 12 * 135 + 3, 12 * 136, 12 * 136 + 1}) {
    Bench bench(slice());
    int64_t bc = bench.start();
    bench.write(bc, kLatency, 20);
    hit(bench, 0, 0, 100, 4);
    bench.model.periph_reset(from, from + 12 * 20);
    bench.run_to_bc(140);
    std::string name = "fall sampled at edge " + std::to_string(from);
    Model& model = bench.model;
    check.equal(model.entries_used(0, 0, 135), 1, name + ", entry before its expiry BC");
    check.equal(model.entries_used(0, 0, 136), 0, name + ", entry after BC 135");
    check.equal(model.entries_used(0, 0, 139), 0, name + ", entry after the reset");
  }
}

// Rows take TOT_CTRL from the matrix's copy, which keeps the written value through BC f: a row of 16 hits
// with ToA allocated in BC 120 retires in BC 121 with four slot rows when the reset falls in BC 120 in any
// phase, and the matrix frees it in BC f + 1

void test_periph_reset_tot_ctrl_copy(Checker& check) {
  for (int64_t from : {12 * 120 + 1, 12 * 120 + 7, 12 * 121}) {
    Bench bench(slice());
    int64_t bc = bench.start();
    bench.write(bc, kTotCtrl, 0x180);
    for (int pixel = 0; pixel < 16; ++pixel) hit(bench, pixel % 4, pixel / 4, 117, 4);
    bench.model.periph_reset(from, from + 12 * 20);
    bench.run_to_bc(126);
    std::string name = "fall sampled at edge " + std::to_string(from);
    Model& model = bench.model;
    check.equal(model.slot_rows_used(0, 0, 121), 0, name + ", slot rows while the row is in staging");
    check.equal(model.slot_rows_used(0, 0, 122), 4, name + ", slot rows after BC f = 121");
    check.equal(model.slot_rows_used(0, 0, 123), 0, name + ", slot rows after BC f + 1");
  }
}

// A configuration step that runs in the BC in which rst_480_ni falls completes in any phase, and no later
// step runs: the two steps of a write released in BC 120 run in BCs 121 and 122, and a reset that falls in
// BC 121 leaves the write half done, one in BC 122 leaves it whole

void test_periph_reset_config_step(Checker& check) {
  struct Case {
    int64_t from;
    int steps;
  };
  for (const Case& item : {Case{12 * 121 + 1, 1}, Case{12 * 122, 1}, Case{12 * 122 + 1, 2}, Case{12 * 123, 2},
                           Case{12 * 121, 0}}) {
    Bench bench(slice());
    int64_t bc = bench.start();
    bench.write(bc, 0x18, 1);
    bench.write(108, 0x1A, 0xFFFF);
    bench.model.periph_reset(item.from, item.from + 12 * 20);
    bench.run_to_bc(200);
    std::string name = "fall sampled at edge " + std::to_string(item.from);
    Model& model = bench.model;
    check.equal(model.pixel_config(8, 0), (1 << item.steps) - 1, name + ", pixel (8, 0)");
    check.equal(model.pixel_config(15, 0), (1 << item.steps) - 1, name + ", pixel (15, 0)");
    check.equal(model.pixel_config(0, 0), 0, name + ", pixel (0, 0) of the other column");
    check.equal(model.pixel_config(8, 1), 0, name + ", pixel (8, 1)");
  }
}

// Monitor words on one lane without hits: offered from phase 1, at most one per BC, each with the
// counts at the end of the BC before the one in which its slot is decided

void test_monitor_words(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kLanes, 0);
  bc = bench.write(bc, kServiceRatio, 3);
  bc = bench.write(bc, kMonCtrl, 1);
  bench.run_to_bc(bc + 400);

  Model& model = bench.model;
  const auto& words = model.monitor_words();
  check.check(words.size() > 100, "monitor words sent");
  int bin_words = 0;
  int64_t previous_edge = -1;
  int64_t previous_bin_edge = -1;
  uint32_t previous_bin_value = 0;
  for (const ServiceWord& word : words) {
    int64_t word_bc = word.slot_edge / kEdgesPerBc;
    int phase = static_cast<int>(word.slot_edge % kEdgesPerBc);

    // Check the offer: the next word is offered in phase 1 of the BC after the one in which the last
    // was taken, or of the same BC when the last was taken in phase 0
    if (previous_edge >= 0) {
      int64_t previous_bc = previous_edge / kEdgesPerBc;
      int64_t offered = kEdgesPerBc * (previous_edge % kEdgesPerBc == 0 ? previous_bc : previous_bc + 1) + 1;
      if (word.slot_edge < offered) {
        check.check(false, "word taken at edge " + std::to_string(word.slot_edge) + " before its offer");
      }
    }
    previous_edge = word.slot_edge;
    if (word.index != 0x8000) {
      if (word.index < 0x8000 && word.value != 0) check.check(false, "counter word without hits is 0");
      continue;
    }

    // Check bin 0 against the slot BC: two samples, one per core column, every BC
    ++bin_words;
    if (previous_bin_edge >= 0) {
      int64_t bcs = word_bc - previous_bin_edge / kEdgesPerBc;
      check.equal(static_cast<int64_t>(word.value - previous_bin_value), 2 * bcs,
                  "bin 0 growth between slots at edges " + std::to_string(previous_bin_edge) + " and " +
                      std::to_string(word.slot_edge) + " (phase " + std::to_string(phase) + ")");
    }
    previous_bin_edge = word.slot_edge;
    previous_bin_value = word.value;
  }
  check.check(bin_words >= 3, "several words of fill histogram bin 0");
}

// Register reads beyond four waiting for a service slot are dropped and counted

void test_register_reads_dropped(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kLatency, 20);
  bc = bench.write(bc, kLanes, 0);
  bc = bench.write(bc, kAlignPeriod, 2);
  bench.write(bc, kServiceRatio, 255);

  // Two events of every pixel keep the block queue busy while six reads arrive
  for (int64_t window : {100, 104}) {
    for (int col = 0; col < 16; ++col) {
      for (int row = 0; row < 32; ++row) hit(bench, col, row, window, 24);
    }
  }
  trigger(bench, 120, 0);
  trigger(bench, 124, 1);
  bench.send(128, command::read(0));
  bench.send(132, command::read(4));
  for (int read = 0; read < 6; ++read) bench.read_register(180 + 8 * read, kChipId);
  bench.run_to_bc(700);
  bench.read_register(700, kRdregDropped);
  bench.run_to_bc(1500);

  Model& model = bench.model;
  int64_t words = static_cast<int64_t>(model.register_reads().size());
  check.check(words >= 1, "the read of RDREG_DROPPED is answered");
  int64_t dropped = words >= 1 ? model.register_reads().back().value : -1;
  check.check(dropped >= 1, "at least one read dropped while the queue was busy");
  check.equal(words - 1 + dropped, 6, "every read answered or dropped");
  check.equal(model.reg_value(kRdregDropped), dropped, "RDREG_DROPPED");
}


// Streaming mode

bool streaming(Model& model) { return model.reg_value(kStatus) & kStatusStreaming; }

void expect_hit(Checker& check, const Event& event, size_t index, int col, int row, int tot, int offset,
                const std::string& name) {
  if (index >= event.hits.size()) {
    check.check(false, name + " missing");
    return;
  }
  const Hit& hit = event.hits[index];
  check.check(hit.col == col && hit.row == row && hit.tot == tot && hit.offset == offset,
              name + ": expected (" + std::to_string(col) + ", " + std::to_string(row) + ") ToT " +
                  std::to_string(tot) + " offset " + std::to_string(offset) + ", seen (" + std::to_string(hit.col) +
                  ", " + std::to_string(hit.row) + ") ToT " + std::to_string(hit.tot) + " offset " +
                  std::to_string(hit.offset));
}

void expect_frame(Checker& check, const Event& event, int tag, int bcid, int code, const std::string& name) {
  check.equal(event.tag, tag, name + " tag");
  check.check(event.stream, name + " STREAM flag");
  check.equal(event.frame_code, code, name + " frame length code");
  check.check(event.bcid_known, name + " BCID known");
  check.equal(event.bcid, bcid, name + " BCID of the first window");
  check.check(!event.tag_unknown && !event.matrix_reset_start && !event.matrix_reset_end, name + " no other flags");
}

// Lock, set LATENCY, reset the BC count in BC 48, pick 8-BC frames and enable streaming in BC 64
void start_stream(Bench& bench, int latency) {
  int64_t bc = bench.start();
  bench.write(bc, kLatency, latency);
  bench.send(48, command::bcr());
  bench.write(52, kFrameLength, 0);
  bench.write(64, kStreamCtrl, 1);
}

// An 8-BC frame with hits in windows 0, 3 and 7 of one region, then an empty frame
void test_stream_frame(Checker& check) {
  Bench bench(slice());
  start_stream(bench, 20);
  bench.write(80, kStreamCtrl, 0);

  // BCID 0 is BC 52, so with L = 20 frames start in BCs 8 k; entry write in BC 76, entry BC 80, window 60
  hit(bench, 5, 4, 60, 24);
  hit(bench, 4, 6, 63, 12);
  hit(bench, 7, 7, 67, 36);

  Model& model = bench.model;
  bench.run_to_bc(79);
  check.check(!streaming(model), "not streaming before the entry BC 80");
  bench.run_to_bc(80);
  check.check(streaming(model), "streaming in the entry BC 80");
  check.equal(model.reg_value(kStreamCtrl), 1, "STREAM_CTRL");
  check.equal(model.reg_value(kFrameLength), 0, "FRAME_LENGTH");
  bench.run_to_bc(95);
  check.check(streaming(model), "streaming up to the BC before the exit BC 96");
  bench.run_to_bc(96);
  check.check(!streaming(model), "not streaming in the exit BC 96");
  bench.run_to_bc(300);

  check.equal(static_cast<int64_t>(model.events().size()), 2, "two frame events");
  if (model.events().size() < 2) return;
  const Event& first = model.events()[0];
  expect_frame(check, first, 0, 8, 0, "first frame");
  check.equal(first.hit_count, 3, "first frame hit count");
  expect_hit(check, first, 0, 5, 4, 2, 0, "hit of window offset 0");
  expect_hit(check, first, 1, 4, 6, 1, 3, "hit of window offset 3");
  expect_hit(check, first, 2, 7, 7, 3, 7, "hit of window offset 7");

  // Region 3 three times: step 4 from -1, then step 0; 3 offset bits each
  std::string bits = std::string("1") + "000000" + "01" + "010" + "000" + "00010" + "0010";
  bits += std::string("0") + "001" + "011" + "10000" + "0001";
  bits += std::string("0") + "001" + "111" + "10101010" + "0011";
  check.equal(first.data_blocks, 1, "first frame data blocks");
  check.equal(first.last_valid_bits, static_cast<int>(bits.size()), "first frame valid bits");
  check.check(first.payload == payload_from_bits(bits), "first frame payload bit stream");

  // The read is queued in BC 88 and held until the last window's trigger time 87 + K + 2
  check.equal(first.dispatch_bc, 87 + 14 + 2, "first frame read on the broadcast");

  const Event& second = model.events()[1];
  expect_frame(check, second, 1, 16, 0, "heartbeat frame");
  check.check(second.hits.empty() && second.data_blocks == 0 && second.last_valid_bits == 0, "heartbeat without data");
  check.equal(second.dispatch_bc, 95 + 14 + 2, "heartbeat read on the broadcast");

  check.equal(model.reg_value(kTrigAccepted), 2, "TRIG_ACCEPTED counts frames");
  check.equal(model.reg_value(kEventsSent), 2, "EVENTS_SENT");
  check.equal(model.reg_value(kTagsPending), 0, "TAGS_PENDING");
  check.equal(model.triggered_leading_edges(), 3, "triggered leading edges");
  expect_counters(check, model, 0, {3, 0, 0, 0, 0, 0});
}

// A BC reset ends a 16-BC frame after 12 windows, and the window of BCID 0 starts the next
void test_stream_bcr_cut(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);
  bench.send(48, command::bcr());
  bench.write(52, kStreamCtrl, 1);
  bench.send(92, command::bcr());
  bench.write(116, kStreamCtrl, 0);

  // Entry BC 72 (window 52, BCID 0); frames 52, 68, then 84 to 95 cut by BCID 0 at BC 96; exit BC 132
  hit(bench, 0, 0, 90, 12);
  hit(bench, 0, 0, 95, 12);
  hit(bench, 9, 0, 96, 12);
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 4, "four frame events");
  if (model.events().size() < 4) return;
  expect_frame(check, model.events()[0], 0, 0, 1, "frame of window 52");
  expect_frame(check, model.events()[1], 1, 16, 1, "frame of window 68");
  const Event& cut = model.events()[2];
  const Event& after = model.events()[3];
  expect_frame(check, cut, 2, 32, 1, "cut frame");
  expect_frame(check, after, 3, 0, 1, "frame of BCID 0");
  check.check(model.events()[0].hits.empty() && model.events()[1].hits.empty(), "first two frames empty");

  expect_hit(check, cut, 0, 0, 0, 1, 6, "cut frame hit of offset 6");
  expect_hit(check, cut, 1, 0, 0, 1, 11, "cut frame hit of offset 11");
  std::string bits = std::string("1") + "000000" + "1" + "0110" + "0000" + "0001";
  bits += std::string("0") + "001" + "1011" + "0000" + "0001";
  check.check(cut.payload == payload_from_bits(bits) && cut.last_valid_bits == static_cast<int>(bits.size()),
              "cut frame payload with 4 offset bits");
  check.equal(cut.dispatch_bc, 115 + 14 + 2, "cut frame read held by its last window 95");

  expect_hit(check, after, 0, 9, 0, 1, 0, "hit of BCID 0");
  std::string after_bits = std::string("1") + "000001" + "1" + "0000" + "00010" + "0001";
  check.check(after.payload == payload_from_bits(after_bits), "payload of the frame of BCID 0");
  check.equal(model.reg_value(kTrigAccepted), 4, "TRIG_ACCEPTED");
}

// Every tag pending from trigger commands: a frame is refused, a freed tag is taken, and the next refused
void test_stream_refused(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.send(bc, command::bcr());
  bench.write(40, kLatency, 20);
  for (int base = 0; base < 16; ++base) bench.send(56 + 4 * base, command::trigger(0xF, base));
  bench.write(124, kStreamCtrl, 1);
  bench.send(144, command::read(5));
  bench.write(188, kStreamCtrl, 0);

  // BCID 0 is BC 40: entry BC 140 (window 120); frames 120 and 136 refused while tag 5 is read, 152 on
  // tag 5, 168 refused; exit BC 204
  hit(bench, 0, 0, 140, 12);
  hit(bench, 1, 0, 154, 12);
  hit(bench, 2, 0, 170, 12);
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(model.reg_value(kTrigAccepted), 65, "TRIG_ACCEPTED: 64 triggers and one frame");
  check.equal(model.reg_value(kTrigRefused), 3, "TRIG_REFUSED: three frames");
  check.equal(static_cast<int64_t>(model.events().size()), 2, "command read and one frame event");
  if (model.events().size() < 2) return;
  const Event& command_event = model.events()[0];
  check.check(command_event.tag == 5 && !command_event.stream && !command_event.tag_unknown, "owner read of tag 5");
  check.check(command_event.end_edge > 12 * 157 && command_event.end_edge < 12 * 171,
              "tag 5 freed between the frame starts of BCs 156 and 172");
  const Event& frame = model.events()[1];
  expect_frame(check, frame, 5, 112, 1, "frame on the freed tag");
  check.equal(static_cast<int64_t>(frame.hits.size()), 1, "one hit in the accepted frame");
  expect_hit(check, frame, 0, 1, 0, 1, 2, "hit of offset 2");
  expect_counters(check, model, 0, {3, 0, 0, 2, 0, 0});
  check.equal(model.tags_pending(), 63, "63 command tags still pending");
}

// Trigger positions in the stream are ignored, read commands never own a frame's tag
void test_stream_commands(Checker& check) {
  Bench bench(slice());
  start_stream(bench, 21);

  // Entry BC 81 (window 60, BCID 8), frames start in BCs 8 k + 1
  bench.send(80, command::trigger(0xF, 4));
  bench.send(84, command::read(0));
  bench.send(88, command::read(16));
  std::vector<uint16_t> stop = command::write_register(kStreamCtrl, 0);
  bench.send(92, stop[0]);
  bench.send(96, command::trigger(0xF, 6));
  bench.send(100, stop[1]);
  bench.send(104, stop[2]);

  // The stop write is released in BC 108, so the exit BC is 113
  bench.send(112, command::trigger(0xF, 8));
  bench.send(116, command::read(33));
  bench.send(120, command::read(34));
  bench.send(124, command::read(35));
  hit(bench, 0, 0, 59, 12);
  hit(bench, 8, 0, 60, 12);
  hit(bench, 1, 0, 92, 12);
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(model.reg_value(kTrigIgnored), 3 + 4 + 1, "TRIG_IGNORED");
  check.equal(model.reg_value(kTrigAccepted), 1 + 4 + 3, "TRIG_ACCEPTED: four triggers and four frames");
  check.equal(model.reg_value(kTrigRefused), 0, "TRIG_REFUSED");
  check.equal(model.reg_value(kReadUnknown), 1, "READ_UNKNOWN");
  check.equal(static_cast<int64_t>(model.events().size()), 9, "nine events");
  if (model.events().size() < 9) return;
  const auto& events = model.events();

  check.check(events[0].tag == 0 && events[0].tag_unknown && !events[0].stream, "read of a frame's tag is not its owner");
  expect_frame(check, events[1], 0, 8, 0, "first frame");
  expect_hit(check, events[1], 0, 8, 0, 1, 0, "first frame hit");
  check.check(events[2].tag == 16 && !events[2].stream && !events[2].tag_unknown, "owner read of tag 16 in the stream");
  check.equal(events[2].bcid, 7, "tag 16 BCID of window 59");
  expect_hit(check, events[2], 0, 0, 0, 1, 0, "hit of window 59");
  for (int frame = 1; frame < 4; ++frame) {
    expect_frame(check, events[2 + frame], frame, 8 + 8 * frame, 0, "frame " + std::to_string(frame));
  }
  check.check(events[6].tag == 33 && !events[6].stream && events[6].bcid == 40, "tag 33 names window 92");
  expect_hit(check, events[6], 0, 1, 0, 1, 0, "hit of window 92");
  check.check(events[7].tag == 34 && events[8].tag == 35 && events[7].hits.empty(), "tags 34 and 35");
  check.equal(model.tags_pending(), 0, "TAGS_PENDING");
}

// A read command released in phase 10 of the BC that queues a frame read is queued first
void test_stream_read_order(Checker& check) {
  Bench bench(slice());
  start_stream(bench, 20);

  // Entry BC 80; the read of tag 63 and the first frame read are both queued in BC 88; exit BC 104
  bench.send(84, command::read(63));
  bench.write(92, kStreamCtrl, 0);
  bench.run_to_bc(300);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 4, "unknown read and three frames");
  if (model.events().size() < 4) return;
  const Event& unknown = model.events()[0];
  check.check(unknown.tag == 63 && unknown.tag_unknown && !unknown.stream, "TAG_UNKNOWN event of tag 63 first");
  check.check(unknown.start_edge < 12 * 90, "non-owner read not held behind the frame read");
  for (int frame = 0; frame < 3; ++frame) {
    expect_frame(check, model.events()[1 + frame], frame, 8 + 8 * frame, 0, "frame " + std::to_string(frame));
  }
  check.equal(model.reg_value(kReadUnknown), 1, "READ_UNKNOWN");
}

// A command trigger released in phase 10 of the entry BC takes its tag first; entry BC is after the
// write's BC; the rotation wraps to a freed tag
void test_stream_rotation(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);
  bench.send(48, command::bcr());
  bench.write(52, kFrameLength, 0);

  // The entry write is released in BC 80, which names a frame start, so the entry BC is 88
  bench.write(68, kStreamCtrl, 1);
  bench.send(84, command::trigger(0x8, 0));
  bench.send(92, command::read(0));
  bench.write(640, kStreamCtrl, 0);
  Model& model = bench.model;
  bench.run_to_bc(87);
  check.check(!streaming(model), "no entry before the frame start after the entry write");
  bench.run_to_bc(88);
  check.check(streaming(model), "entry in BC 88, not in the BC 80 of the entry write");
  bench.run_to_bc(1000);

  check.equal(static_cast<int64_t>(model.events().size()), 72, "one command event and 71 frames");
  if (model.events().size() < 72) return;
  check.check(model.events()[0].tag == 0 && !model.events()[0].stream, "command trigger kept tag 0");
  int wrong = 0;
  for (int frame = 0; frame < 71; ++frame) {
    const Event& event = model.events()[1 + frame];
    if (event.tag != (frame + 1) % 64 || !event.stream || event.bcid != 16 + 8 * frame || !event.hits.empty()) {
      if (++wrong <= 3) expect_frame(check, event, (frame + 1) % 64, 16 + 8 * frame, 0, "frame " + std::to_string(frame));
    }
  }
  check.equal(wrong, 0, "frames with an unexpected tag or BCID");
  check.equal(model.reg_value(kTrigAccepted), 72, "TRIG_ACCEPTED");
  check.equal(model.tags_pending(), 0, "TAGS_PENDING");
}

// A LATENCY write while streaming is held: reads return it, windows are named with the latched value,
// and the next entry latches it
void test_stream_held_latency(Checker& check) {
  Bench bench(slice());
  start_stream(bench, 20);
  bench.write(84, kLatency, 30);
  bench.write(96, kStreamCtrl, 0);
  bench.read_register(108, kLatency);

  // Exit BC 112; a trigger at 120 still names window 100 with latency 20
  bench.send(120, command::trigger(0x8, 10));
  bench.send(124, command::read(40));

  // The entry write released in BC 140 latches 30: entry BC 146 names window 116 (BCID 64)
  bench.write(128, kStreamCtrl, 1);
  bench.write(144, kStreamCtrl, 0);
  hit(bench, 0, 0, 90, 12);
  hit(bench, 1, 0, 100, 12);
  hit(bench, 2, 0, 117, 12);
  Model& model = bench.model;
  bench.run_to_bc(130);
  check.equal(model.reg_value(kLatency), 30, "LATENCY reads the held value after the exit");
  check.equal(model.latency_in_force(), 20, "latency 20 still in force after the exit");
  bench.run_to_bc(400);

  check.equal(model.reg_value(kLatency), 30, "LATENCY reads the held value");
  check.equal(model.latency_in_force(), 30, "latency in force latched by the second entry");
  check.check(model.register_reads().size() == 1 && model.register_reads()[0].value == 30, "register read of LATENCY");
  check.equal(static_cast<int64_t>(model.events().size()), 7, "four frames, one trigger, two frames");
  if (model.events().size() < 7) return;
  const auto& events = model.events();
  for (int frame = 0; frame < 4; ++frame) {
    expect_frame(check, events[frame], frame, 8 + 8 * frame, 0, "first stream frame " + std::to_string(frame));
  }
  expect_hit(check, events[3], 0, 0, 0, 1, 6, "hit of window 90");
  check.check(events[4].tag == 40 && !events[4].stream && events[4].bcid == 48, "trigger names window 100");
  expect_hit(check, events[4], 0, 1, 0, 1, 0, "hit of window 100");
  expect_frame(check, events[5], 4, 64, 0, "second stream first frame");
  expect_hit(check, events[5], 0, 2, 0, 1, 1, "hit of window 117");
  expect_frame(check, events[6], 5, 72, 0, "second stream last frame");
  check.equal(static_cast<int64_t>(events[3].hits.size() + events[4].hits.size() + events[5].hits.size()), 3,
              "each hit once");
}

// The older staging row of a tag holds the region's grant until it is an entry (dual-slope, 57 windows)
void test_stream_region_order(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 16);
  bench.send(48, command::bcr());
  bench.write(52, kTotCtrl, 0x11);
  bench.write(64, kFrameLength, 0);
  bench.write(76, kStreamCtrl, 1);
  bench.write(92, kStreamCtrl, 0);

  // Entry BC 92 (window 76); the read reaches the segment in BC 123; the row of window 76 is written in
  // BC 136, while the entry of window 77 waits
  hit(bench, 0, 0, 76, 12 * 57);
  hit(bench, 1, 0, 77, 12);
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 2, "two frame events");
  if (model.events().empty()) return;
  const Event& event = model.events()[0];
  expect_frame(check, event, 0, 24, 0, "frame of window 76");
  check.equal(event.dispatch_bc, 99 + 14 + 2, "read on the broadcast");
  check.equal(static_cast<int64_t>(event.hits.size()), 2, "both hits");
  expect_hit(check, event, 0, 0, 0, 15, 0, "saturated hit of window 76 first");
  expect_hit(check, event, 1, 1, 0, 1, 1, "hit of window 77 second");
  std::string bits = std::string("1") + "000000" + "1" + "000" + "0000" + "1111";
  bits += std::string("0") + "001" + "001" + "00010" + "0001";
  check.check(event.payload == payload_from_bits(bits), "payload in window order");
  expect_counters(check, model, 0, {2, 0, 0, 0, 0, 0});
}

// A BUSY frame event truncated at one data block, where the offset bits push a record past the cap
void test_stream_truncation(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);
  bench.write(48, kFrameLength, 0);
  bench.write(60, kSizeCap, 1);
  bench.write(72, kBusyHigh, 0);
  bench.send(84, command::bcr());
  bench.write(88, kStreamCtrl, 1);
  bench.write(100, kStreamCtrl, 0);

  // BCID 0 is BC 88: entry BC 108 (window 88), exit BC 116
  hit(bench, 5, 4, 88, 24);
  hit(bench, 4, 6, 91, 12);
  hit(bench, 4, 4, 93, 12);
  hit(bench, 7, 7, 95, 36);
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 1, "one frame event");
  if (model.events().empty()) return;
  const Event& event = model.events()[0];
  expect_frame(check, event, 0, 0, 0, "busy frame");
  check.check(event.busy && event.truncated, "BUSY and TRUNCATED");
  check.equal(event.hit_count, 3, "three hits sent");
  std::string bits = std::string("1") + "000000" + "01" + "010" + "000" + "00010" + "0010";
  bits += std::string("0") + "001" + "011" + "10000" + "0001";
  bits += std::string("0") + "001" + "101" + "0000" + "0001";
  check.equal(event.data_blocks, 1, "one data block");
  check.equal(event.last_valid_bits, static_cast<int>(bits.size()), "valid bits of the three records");
  check.check(event.payload == payload_from_bits(bits), "payload of the three records");
  expect_counters(check, model, 0, {4, 0, 0, 0, 0, 1});
}

// A matrix reset in mid-stream flags the frames it can have cut, and the stream goes on
void test_stream_matrix_reset(Checker& check) {
  Bench bench(slice());
  start_stream(bench, 20);
  bench.write(120, kStreamCtrl, 0);

  // Frames of windows 60 to 115 on tags 0 to 6; the matrix runs again from BC 92 + 1, exit BC 136
  bench.model.matrix_reset(12 * 90 + 3, 12 * 92);
  hit(bench, 0, 0, 70, 12);
  hit(bench, 1, 0, 100, 12);
  Model& model = bench.model;
  bench.run_to_bc(96);
  check.check(streaming(model), "still streaming after the matrix reset");
  bench.run_to_bc(400);

  check.equal(static_cast<int64_t>(model.events().size()), 7, "seven frame events");
  if (model.events().size() < 7) return;
  for (int frame = 0; frame < 5; ++frame) {
    const Event& event = model.events()[frame];
    std::string name = "frame " + std::to_string(frame);
    check.check(event.stream && event.tag == frame && event.bcid == 8 + 8 * frame, name + " tag and BCID");
    check.check(event.matrix_reset_start && event.matrix_reset_end && event.hits.empty(), name + " flagged, no hits");
  }
  expect_frame(check, model.events()[5], 5, 48, 0, "frame after the reset");
  expect_hit(check, model.events()[5], 0, 1, 0, 1, 0, "hit of window 100");
  expect_frame(check, model.events()[6], 6, 56, 0, "last frame");
}

// A periphery reset ends the stream at once, sends no event of the frames in flight, and leaves
// triggered mode
void test_stream_periph_reset(Checker& check) {
  Bench bench(slice());
  start_stream(bench, 20);
  hit(bench, 0, 0, 70, 12);
  bench.model.periph_reset(12 * 100 + 5, 12 * 103 + 5);
  for (int frame = 0; frame < 8; ++frame) bench.send(104 + 4 * frame, command::sync());
  bench.write(136, kLatency, 20);
  bench.send(160, command::trigger(0x8, 0));
  bench.send(164, command::read(0));
  hit(bench, 1, 0, 140, 12);
  Model& model = bench.model;
  bench.run_to_bc(96);
  check.check(streaming(model), "streaming before the reset");
  bench.run_to_bc(400);

  check.check(!streaming(model), "triggered mode after the reset");
  check.equal(model.reg_value(kStreamCtrl), 0, "STREAM_CTRL cleared");
  check.equal(model.reg_value(kFrameLength), 1, "FRAME_LENGTH back to 1");
  check.equal(static_cast<int64_t>(model.events().size()), 1, "only the triggered event after the reset");
  if (model.events().empty()) return;
  const Event& event = model.events()[0];
  check.check(event.tag == 0 && !event.stream && event.hits.size() == 1, "trigger after the reset");
  expect_hit(check, event, 0, 1, 0, 1, 0, "hit of window 140");
  check.equal(model.reg_value(kTrigIgnored), 0, "TRIG_IGNORED");
  check.equal(model.tags_pending(), 0, "TAGS_PENDING");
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
      {"symbol table", jr::test::test_symbols},
      {"ToT modes", jr::test::test_tot},
      {"one hit, one trigger, one read", jr::test::test_single_hit},
      {"latency edge at timestamp wrap", jr::test::test_latency_edge},
      {"hit data bit stream", jr::test::test_bit_stream},
      {"read in the frame after its trigger", jr::test::test_read_after_trigger},
      {"trigger as a row leaves staging", jr::test::test_trigger_at_retire},
      {"staging full", jr::test::test_staging_full},
      {"buffer full", jr::test::test_buffer_full},
      {"refused trigger", jr::test::test_refused_trigger},
      {"timeout discard", jr::test::test_timeout},
      {"non-owner reads", jr::test::test_non_owner_reads},
      {"dual-slope ToT", jr::test::test_dual_slope},
      {"commands and registers", jr::test::test_commands},
      {"matrix reset", jr::test::test_matrix_reset},
      {"matrix reset sample edges", jr::test::test_matrix_reset_sample_edges},
      {"frame phase", jr::test::test_frame_phase},
      {"periphery reset flag", jr::test::test_periph_reset_flag},
      {"register reads dropped", jr::test::test_register_reads_dropped},
      {"periphery reset windows", jr::test::test_periph_reset_windows},
      {"periphery reset reports", jr::test::test_periph_reset_reports},
      {"periphery reset and the latency copy", jr::test::test_periph_reset_latency_copy},
      {"periphery reset and the TOT_CTRL copy", jr::test::test_periph_reset_tot_ctrl_copy},
      {"periphery reset during a configuration step", jr::test::test_periph_reset_config_step},
      {"monitor words", jr::test::test_monitor_words},
      {"stream: 8-BC frame", jr::test::test_stream_frame},
      {"stream: BC reset cuts a frame", jr::test::test_stream_bcr_cut},
      {"stream: refused frames", jr::test::test_stream_refused},
      {"stream: trigger and read commands", jr::test::test_stream_commands},
      {"stream: tag rotation", jr::test::test_stream_rotation},
      {"stream: read command and frame read in one BC", jr::test::test_stream_read_order},
      {"stream: held LATENCY", jr::test::test_stream_held_latency},
      {"stream: region order", jr::test::test_stream_region_order},
      {"stream: truncation", jr::test::test_stream_truncation},
      {"stream: matrix reset", jr::test::test_stream_matrix_reset},
      {"stream: periphery reset", jr::test::test_stream_periph_reset},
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
