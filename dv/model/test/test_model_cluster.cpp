// Reference model self-tests of cluster compression

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "../../top/lane_receiver.h"
#include "../jr_model.h"
#include "model_bench.h"

namespace jr {
namespace test {

namespace {

constexpr int kLatency = 0x01;
constexpr int kTotCtrl = 0x02;
constexpr int kSizeCap = 0x05;
constexpr int kBusyHigh = 0x06;
constexpr int kEncCtrl = 0x0A;
constexpr int kStreamCtrl = 0x0E;

// TOT_CTRL: linear with knee 8, with and without ToA; ENC_CTRL.cluster is bit 1
constexpr int kLinear = 0x080;
constexpr int kLinearToa = 0x180;
constexpr int kCluster = 0x2;
constexpr int kTruncated = 5;

ModelConfig slice() { return ModelConfig{2, 8}; }

std::string field(int value, int width) {
  std::string bits;
  for (int bit = width - 1; bit >= 0; --bit) bits += ((value >> bit) & 1) ? '1' : '0';
  return bits;
}

std::string repeat(const std::string& bits, int count) {
  std::string all;
  for (int k = 0; k < count; ++k) all += bits;
  return all;
}

struct ExpectedHit {
  int col;
  int row;
  int tot;
  int toa;
};

void expect_hits(Checker& check, const Event& event, const std::vector<ExpectedHit>& hits, const std::string& name) {
  check.equal(static_cast<int64_t>(event.hits.size()), static_cast<int64_t>(hits.size()), name + " hits");
  check.equal(event.hit_count, static_cast<int64_t>(hits.size()), name + " hit count of the event end");
  for (size_t k = 0; k < hits.size() && k < event.hits.size(); ++k) {
    const Hit& seen = event.hits[k];
    const ExpectedHit& wanted = hits[k];
    check.check(seen.col == wanted.col && seen.row == wanted.row && seen.tot == wanted.tot && seen.toa == wanted.toa,
                name + " hit " + std::to_string(k) + ": expected (" + std::to_string(wanted.col) + ", " +
                    std::to_string(wanted.row) + ") ToT " + std::to_string(wanted.tot) + " ToA " +
                    std::to_string(wanted.toa) + ", seen (" + std::to_string(seen.col) + ", " +
                    std::to_string(seen.row) + ") ToT " + std::to_string(seen.tot) + " ToA " +
                    std::to_string(seen.toa));
  }
}

void expect_bits(Checker& check, const Event& event, const std::string& bits, const std::string& name) {
  int blocks = static_cast<int>((bits.size() + 63) / 64);
  check.equal(event.data_blocks, blocks, name + " data blocks");
  check.equal(event.last_valid_bits, blocks ? static_cast<int>(bits.size()) - 64 * (blocks - 1) : 0,
              name + " valid bits of the last block");
  bool same = event.payload == payload_from_bits(bits);
  check.check(same, name + " payload bit stream");
  if (!same) {
    std::string seen;
    for (size_t j = 0; j < 64 * event.payload.size(); ++j) seen += (event.payload[j / 64] >> (j % 64) & 1) ? '1' : '0';
    std::printf("      expected %s\n      seen     %s\n", bits.c_str(), seen.c_str());
  }
}

// Trigger window w at command BC w + 20 (latency 20, position 0 of the tag base) and read it 4 BCs later
int trigger_and_read(Bench& bench, int64_t window, int base) {
  trigger(bench, window + 20, base);
  bench.send(window + 24, command::read(base << 2));
  return base << 2;
}

// A hit of ToT t: a pulse from sample 1 of window w, high at the end of t windows
void hit_tot(Bench& bench, int col, int row, int64_t window, int tot) { hit(bench, col, row, window, 12 * tot); }

// Runs at rows 0 and 31, across region boundaries, and a cluster of 17 pixels in one pixel column

void test_rows_and_lengths(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kLatency, 20);
  bench.write(bc, kEncCtrl, kCluster);
  for (int row = 0; row <= 16; ++row) hit_tot(bench, 0, row, 100, 1);
  hit_tot(bench, 1, 30, 100, 1);
  hit_tot(bench, 1, 31, 100, 1);
  hit_tot(bench, 2, 3, 100, 1);
  hit_tot(bench, 2, 4, 100, 1);
  trigger_and_read(bench, 100, 0);
  bench.run_to_bc(300);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 1, "one event");
  if (model.events().empty()) return;
  const Event& event = model.events()[0];
  check.check(event.clustered && event.tot_present && !event.toa_present && !event.busy, "CLUSTERED with ToT");
  check.check(!event.truncated && !event.matrix_reset_end, "no end flags");

  // Items of regions 2 (pixel column 2, rows 3 and 4), 6 (rows 0 to 15 reach 16 pixels), 8 (row 16) and
  // 14, the last record, which ends the open run at rows 30 and 31
  std::vector<ExpectedHit> hits = {{2, 3, 1, 0}, {2, 4, 1, 0}};
  for (int row = 0; row <= 16; ++row) hits.push_back({0, row, 1, 0});
  hits.push_back({1, 30, 1, 0});
  hits.push_back({1, 31, 1, 0});
  expect_hits(check, event, hits, "rows and lengths");
  std::string bits = std::string("1") + "000000" + "010" + "01" "010" + "0" "01" + repeat("0001", 2);
  bits += std::string("0") + "000" + "00" + "1" "1111" + repeat("0001", 16);
  bits += std::string("0") + "000" + "00" + "0" "00" + "0001";
  bits += std::string("0") + "001" + "1" "000011110" + "0" "01" + repeat("0001", 2);
  check.equal(static_cast<int64_t>(bits.size()), 139, "coded bits");
  expect_bits(check, event, bits, "rows and lengths");
  expect_counters(check, model, 0, {21, 0, 0, 0, 0, 0});
}

// A run waiting above a region without hits, records of the other region column in between, two and
// three runs of one pixel column in one item, and the last record ending runs of both region columns

void test_waiting_and_multiple_runs(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kLatency, 20);
  bench.write(bc, kEncCtrl, kCluster);

  // Core column 0: regions 3, 4, 7, 8 and 9
  hit_tot(bench, 5, 6, 200, 1);
  hit_tot(bench, 5, 7, 200, 1);
  hit_tot(bench, 0, 8, 200, 1);
  hit_tot(bench, 5, 12, 200, 1);
  hit_tot(bench, 6, 13, 200, 1);
  hit_tot(bench, 3, 19, 200, 1);
  hit_tot(bench, 4, 18, 200, 1);
  hit_tot(bench, 4, 19, 200, 1);

  // Core column 1: regions 0, 2 and 4
  for (int row : {2, 3, 5, 7, 9, 11}) hit_tot(bench, 10, row, 200, 1);
  for (int row : {4, 6}) hit_tot(bench, 9, row, 200, 1);
  trigger_and_read(bench, 200, 1);
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 1, "one event");
  if (model.events().empty()) return;
  const Event& event = model.events()[0];
  check.check(event.clustered, "CLUSTERED");
  expect_hits(check, event,
              {{0, 8, 1, 0}, {5, 6, 1, 0}, {5, 7, 1, 0}, {5, 12, 1, 0}, {6, 13, 1, 0}, {3, 19, 1, 0}, {4, 18, 1, 0}, {4, 19, 1, 0},
               {9, 4, 1, 0}, {9, 6, 1, 0}, {10, 2, 1, 0}, {10, 3, 1, 0}, {10, 5, 1, 0}, {10, 7, 1, 0},
               {10, 9, 1, 0}, {10, 11, 1, 0}},
              "waiting and multiple runs");

  // Region 4; region 7 ends the run of region 3 before it starts one at row 12; region 9 ends its own
  // run and the one of region 8
  std::string bits = std::string("1") + "000000" + "000" + "01" "111" + "0" "00" + "0001";
  bits += std::string("0") + "101" + "01" "101" + "0" "01" + repeat("0001", 2);
  bits += std::string("0") + "101" + "01" "011" + "0" "00" + "0001";
  bits += std::string("0") + "110" + "1" "000001101" + "0" "00" + "0001";
  bits += std::string("0") + "011" + "1" "000010011" + "0" "00" + "0001";
  bits += std::string("0") + "100" + "1" "000010010" + "0" "01" + repeat("0001", 2);

  // Region 2 of core column 1 ends two runs of pixel column 1 and two of pixel column 2, region 4 three
  bits += std::string("1") + "000001" + "001" + "01" "011" + "0" "00" + "0001";
  bits += std::string("0") + "001" + "01" "000" + "0" "00" + "0001";
  bits += std::string("0") + "010" + "01" "001" + "0" "01" + repeat("0001", 2);
  bits += std::string("0") + "010" + "01" "000" + "0" "00" + "0001";
  bits += repeat(std::string("0") + "010" + "01" "000" + "0" "00" + "0001", 3);
  check.equal(static_cast<int64_t>(bits.size()), 247, "coded bits");
  expect_bits(check, event, bits, "waiting and multiple runs");
  expect_counters(check, model, 0, {8, 0, 0, 0, 0, 0});
  expect_counters(check, model, 1, {8, 0, 0, 0, 0, 0});
}

// Row steps 0 to 9 in pixel columns 6 and 7, and run lengths 4 and 5 in pixel column 0

void test_row_steps(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kLatency, 20);
  bench.write(bc, kEncCtrl, kCluster);
  for (int row : {0, 2, 5, 9, 14, 20, 27}) hit_tot(bench, 7, row, 300, 1);
  for (int row : {7, 16, 26}) hit_tot(bench, 6, row, 300, 1);
  for (int row : {0, 1, 2, 3, 5, 6, 7, 8, 9}) hit_tot(bench, 0, row, 300, 1);
  trigger_and_read(bench, 300, 2);
  bench.run_to_bc(500);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 1, "one event");
  if (model.events().empty()) return;
  const Event& event = model.events()[0];
  std::vector<ExpectedHit> hits = {{7, 0, 1, 0}, {7, 2, 1, 0}, {0, 0, 1, 0}, {0, 1, 1, 0}, {0, 2, 1, 0}, {0, 3, 1, 0},
                                   {7, 5, 1, 0}, {0, 5, 1, 0}, {0, 6, 1, 0}, {0, 7, 1, 0}, {0, 8, 1, 0}, {0, 9, 1, 0},
                                   {6, 7, 1, 0}, {7, 9, 1, 0}, {7, 14, 1, 0}, {6, 16, 1, 0}, {7, 20, 1, 0},
                                   {6, 26, 1, 0}, {7, 27, 1, 0}};
  expect_hits(check, event, hits, "row steps");

  // Items of regions 1, 2, 3, 4, 5, 7, 9, 11 and 13
  std::string bits = std::string("1") + "000000" + "111" + "00" + "0" "00" + "0001";
  bits += std::string("0") + "111" + "01" "000" + "0" "00" + "0001";
  bits += std::string("0") + "000" + "00" + "0" "11" + repeat("0001", 4);
  bits += std::string("0") + "111" + "01" "001" + "0" "00" + "0001";
  bits += std::string("0") + "000" + "01" "000" + "1" "0100" + repeat("0001", 5);
  bits += std::string("0") + "110" + "01" "110" + "0" "00" + "0001";
  bits += std::string("0") + "111" + "01" "010" + "0" "00" + "0001";
  bits += std::string("0") + "111" + "01" "011" + "0" "00" + "0001";
  bits += std::string("0") + "110" + "01" "111" + "0" "00" + "0001";
  bits += std::string("0") + "111" + "01" "100" + "0" "00" + "0001";
  bits += std::string("0") + "110" + "1" "000001001" + "0" "00" + "0001";
  bits += std::string("0") + "111" + "01" "101" + "0" "00" + "0001";
  check.equal(static_cast<int64_t>(bits.size()), 227, "coded bits");
  expect_bits(check, event, bits, "row steps");
}

// A line of hits at row 12 across both core columns: one run in every pixel column, ToT k + 1 in pixel
// column k

void test_every_pixel_column(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kLatency, 20);
  bench.write(bc, kEncCtrl, kCluster);
  for (int col = 0; col < 16; ++col) hit_tot(bench, col, 12, 400, col % 8 + 1);
  trigger_and_read(bench, 400, 3);
  bench.run_to_bc(600);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 1, "one event");
  if (model.events().empty()) return;
  const Event& event = model.events()[0];
  std::vector<ExpectedHit> hits;
  for (int col = 0; col < 16; ++col) hits.push_back({col, 12, col % 8 + 1, 0});
  expect_hits(check, event, hits, "every pixel column");
  std::string bits;
  for (int core = 0; core < 2; ++core) {
    for (int k = 0; k < 8; ++k) {
      bits += k == 0 ? std::string("1") + field(core, 6) : std::string("0");
      bits += field(k, 3) + "1" "000001100" + "0" "00" + field(k + 1, 4);
    }
  }
  check.equal(static_cast<int64_t>(bits.size()), 348, "coded bits");
  expect_bits(check, event, bits, "every pixel column");
  expect_counters(check, model, 0, {8, 0, 0, 0, 0, 0});
  expect_counters(check, model, 1, {8, 0, 0, 0, 0, 0});
}

// Items of 284 bits (three packer parts) and 147 bits (two parts) with ToT and ToA

void test_long_items(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kLatency, 20);
  bc = bench.write(bc, kTotCtrl, kLinearToa);
  bench.write(bc, kEncCtrl, kCluster);
  std::vector<int64_t> end_queued;
  bench.model.set_slot_trace([&end_queued](int64_t, char kind, int, int64_t queued_edge) {
    if (kind == 'E') end_queued.push_back(queued_edge);
  });

  // Pulses from sample p = row mod 12 of window 500, high at the end of that window only: ToT 1, ToA p
  for (int row = 0; row < 16; ++row) {
    bench.pulse(0, row, 12 * 500 + row % 12, 12);
    bench.pulse(1, row, 12 * 500 + row % 12, 12);
    bench.pulse(2, 16 + row, 12 * 500 + (16 + row) % 12, 12);
  }
  trigger_and_read(bench, 500, 4);
  bench.run_to_bc(700);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 1, "one event");
  check.equal(static_cast<int64_t>(end_queued.size()), 1, "one event end block");
  if (model.events().empty() || end_queued.empty()) return;
  const Event& event = model.events()[0];
  check.check(event.clustered && event.tot_present && event.toa_present, "CLUSTERED with ToT and ToA");
  std::vector<ExpectedHit> hits;
  for (int col = 0; col < 2; ++col) {
    for (int row = 0; row < 16; ++row) hits.push_back({col, row, 1, row % 12});
  }
  for (int row = 16; row < 32; ++row) hits.push_back({2, row, 1, row % 12});
  expect_hits(check, event, hits, "long items");

  // Region 6 ends both runs of 16 (145 + 139 bits), region 14 the run of pixel column 2 (147 bits)
  std::string toa_low;
  std::string toa_high;
  for (int row = 0; row < 16; ++row) toa_low += field(row % 12, 4);
  for (int row = 16; row < 32; ++row) toa_high += field(row % 12, 4);
  std::string bits = std::string("1") + "000000" + "000" + "00" + "1" "1111" + repeat("0001", 16) + toa_low;
  bits += std::string("0") + "001" + "00" + "1" "1111" + repeat("0001", 16) + toa_low;
  bits += std::string("0") + "010" + "1" "000010000" + "1" "1111" + repeat("0001", 16) + toa_high;
  check.equal(static_cast<int64_t>(bits.size()), 431, "coded bits");
  expect_bits(check, event, bits, "long items");

  // The last item, bits 284 to 430, is two parts: the first completes blocks 4 and 5, the second none.
  // With the second block and the partial last block, the end block enters the queue 11 cycles after
  // the end, two more than behind a record of one part.
  check.equal(end_queued[0] - event.end_edge, 11, "end block into the queue");
}

// SIZE_CAP of one block in a BUSY event: the item that crosses bit 64 is dropped with every later one

void test_cap(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bc = bench.write(bc, kLatency, 20);
  bc = bench.write(bc, kBusyHigh, 0);
  bc = bench.write(bc, kSizeCap, 1);
  bench.write(bc, kEncCtrl, kCluster);
  hit_tot(bench, 0, 0, 600, 1);
  hit_tot(bench, 0, 1, 600, 1);
  for (int row : {4, 5, 6}) hit_tot(bench, 1, row, 600, 1);
  for (int row : {8, 9, 10}) hit_tot(bench, 2, row, 600, 1);
  hit_tot(bench, 3, 12, 600, 1);
  for (int row = 0; row <= 4; ++row) hit_tot(bench, 8, row, 600, 1);
  trigger_and_read(bench, 600, 5);

  // Cycles in which TRUNCATED of core column 1 changes
  std::vector<std::pair<int64_t, uint64_t>> changes;
  uint64_t last = 0;
  Model& model = bench.model;
  model.set_cycle_trace([&](int64_t edge, int, bool, char) {
    uint64_t value = model.column_counter(1, kTruncated);
    if (value != last) changes.push_back({edge, value});
    last = value;
  });
  bench.run_to_bc(800);

  check.equal(static_cast<int64_t>(model.events().size()), 1, "one event");
  if (model.events().empty()) return;
  const Event& event = model.events()[0];
  check.check(event.clustered && event.busy && event.truncated, "CLUSTERED, BUSY and TRUNCATED");
  expect_hits(check, event, {{0, 0, 1, 0}, {0, 1, 1, 0}, {1, 4, 1, 0}, {1, 5, 1, 0}, {1, 6, 1, 0}}, "cap");

  // Items of regions 0 (23 bits) and 2 (24 bits) are sent; the one of region 4 would end at bit 71
  std::string bits = std::string("1") + "000000" + "000" + "00" + "0" "01" + repeat("0001", 2);
  bits += std::string("0") + "001" + "01" "011" + "0" "10" + repeat("0001", 3);
  expect_bits(check, event, bits, "cap");
  expect_counters(check, model, 0, {9, 0, 0, 0, 0, 4});
  expect_counters(check, model, 1, {5, 0, 0, 0, 0, 5});

  // The dropped item of core column 1 is the record made in the cycle before the end (x = end - 1). It
  // is held in the packer's input register from x + 7 and counts in the first phase 2 two cycles later.
  check.equal(static_cast<int64_t>(changes.size()), 1, "one change of TRUNCATED in core column 1");
  if (changes.empty()) return;
  int64_t update = event.end_edge + 8;
  while (update % kEdgesPerBc != 2) ++update;
  check.equal(changes[0].first, update, "cycle in which TRUNCATED of core column 1 counts");
}

// A matrix reset cuts the event after the record of region 0, whose run of rows 0 to 3 is still open:
// the event end sends it as its own item, or drops it under the cap

void test_matrix_reset(Checker& check) {
  auto run = [](Bench& bench, bool capped) {
    int64_t bc = bench.start();
    bc = bench.write(bc, kLatency, 20);
    if (capped) {
      bc = bench.write(bc, kBusyHigh, 0);
      bc = bench.write(bc, kSizeCap, 0);
    }
    bench.write(bc, kEncCtrl, kCluster);
    for (int row : {0, 1, 2, 3, 20, 21}) hit_tot(bench, 0, row, 700, 1);
    trigger_and_read(bench, 700, 6);
  };

  // The last beat, of region 10, is taken in the cycle before the end
  Bench whole(slice());
  run(whole, false);
  whole.run_to_bc(900);
  check.equal(static_cast<int64_t>(whole.model.events().size()), 1, "event without the reset");
  if (whole.model.events().empty()) return;
  const Event& uncut = whole.model.events()[0];
  expect_hits(check, uncut, {{0, 0, 1, 0}, {0, 1, 1, 0}, {0, 2, 1, 0}, {0, 3, 1, 0}, {0, 20, 1, 0}, {0, 21, 1, 0}},
              "without the reset");
  int64_t last_beat = uncut.end_edge - 1;

  // The reset is first sampled six cycles before the last beat, which it cuts, and a BC after the first
  for (bool capped : {false, true}) {
    std::string name = capped ? "capped end item" : "end item";
    Bench cut(slice());
    run(cut, capped);
    std::vector<int64_t> end_queued;
    cut.model.set_slot_trace([&end_queued](int64_t, char kind, int, int64_t queued_edge) {
      if (kind == 'E') end_queued.push_back(queued_edge);
    });
    cut.model.matrix_reset(last_beat - 6, last_beat + 60);
    cut.run_to_bc(1000);
    Model& model = cut.model;
    check.equal(static_cast<int64_t>(model.events().size()), 1, name + ": one event");
    check.equal(static_cast<int64_t>(end_queued.size()), 1, name + ": one event end block");
    if (model.events().empty() || end_queued.empty()) continue;
    const Event& event = model.events()[0];
    check.check(event.clustered && event.matrix_reset_end && !event.matrix_reset_start,
                name + ": CLUSTERED, MATRIX_RESET in the end only");
    if (!capped) {
      check.check(!event.truncated, name + ": not TRUNCATED");
      expect_hits(check, event, {{0, 0, 1, 0}, {0, 1, 1, 0}, {0, 2, 1, 0}, {0, 3, 1, 0}}, name);
      expect_bits(check, event, std::string("1") + "000000" + "000" + "00" + "0" "11" + repeat("0001", 4), name);
      expect_counters(check, model, 0, {6, 0, 0, 0, 0, 0});

      // One part of 31 bits, the partial block and the end: one cycle more than an end without an item
      check.equal(end_queued[0] - event.end_edge, 10, name + ": end block into the queue");
    } else {
      check.check(event.busy && event.truncated, name + ": BUSY and TRUNCATED");
      expect_hits(check, event, {}, name);
      expect_bits(check, event, "", name);
      expect_counters(check, model, 0, {6, 0, 0, 0, 0, 4});

      // The dropped item takes one step and no partial block follows
      check.equal(end_queued[0] - event.end_edge, 9, name + ": end block into the queue");
    }
  }
}

// CLUSTERED is 0 in frame events, which keep their region records, and is sampled in non-owner events

void test_flag(Checker& check) {
  Bench bench(slice());
  int64_t bc = bench.start();
  bench.write(bc, kLatency, 20);
  bench.send(48, command::bcr());
  bench.write(52, kStreamCtrl, 1);

  // BCID 0 is BC 52: entry BC 72 (window 52), 16-BC frames, exit BC 104
  bench.write(64, kEncCtrl, kCluster);
  bench.write(80, kStreamCtrl, 0);
  bench.pulse(0, 0, 12 * 68 + 2, 12);
  bench.pulse(1, 0, 12 * 78 + 2, 12);

  // Reads of tags that were never triggered, with and without ENC_CTRL.cluster
  bench.send(200, command::read(60));
  bench.write(220, kEncCtrl, 0);
  bench.send(260, command::read(61));
  bench.run_to_bc(400);

  Model& model = bench.model;
  check.equal(static_cast<int64_t>(model.events().size()), 4, "four events");
  if (model.events().size() < 4) return;
  const Event& heartbeat = model.events()[0];
  check.check(heartbeat.stream && !heartbeat.clustered && heartbeat.hits.empty(), "first frame without hits");
  const Event& frame = model.events()[1];
  check.check(frame.stream && !frame.clustered, "frame event not clustered");
  expect_hits(check, frame, {{0, 0, 1, 0}, {1, 0, 1, 0}}, "frame event");
  std::string bits = std::string("1") + "000000" + "1" + "0000" + "0000" + "0001";
  bits += std::string("0") + "001" + "1010" + "00010" + "0001";
  expect_bits(check, frame, bits, "region records of the frame event");
  const Event& unknown = model.events()[2];
  check.check(unknown.tag == 60 && unknown.tag_unknown && unknown.clustered, "non-owner read with CLUSTERED");
  check.check(unknown.hits.empty() && unknown.data_blocks == 0, "non-owner read without data");
  const Event& plain = model.events()[3];
  check.check(plain.tag == 61 && plain.tag_unknown && !plain.clustered, "non-owner read without CLUSTERED");
}

// Random vertical clusters read once with and once without ENC_CTRL.cluster: every clustered event holds
// the hits of its unclustered twin, and the lane receiver places every run from the stream alone

void test_random_against_regions(Checker& check) {
  for (bool toa : {false, true}) {
    std::string name = toa ? "with ToA" : "without ToA";
    Bench clustered(slice());
    Bench plain(slice());
    std::mt19937 random(toa ? 7 : 3);
    for (Bench* bench : {&clustered, &plain}) {
      int64_t bc = bench->start();
      bc = bench->write(bc, kLatency, 20);
      if (toa) bc = bench->write(bc, kTotCtrl, kLinearToa);
      bench->write(bc, kEncCtrl, bench == &clustered ? kCluster : 0);
    }

    // Each event: a few clusters one or two pixel columns wide and up to 20 rows tall, ToT 1 to 4
    const int events = 120;
    for (int index = 0; index < events; ++index) {
      int64_t window = 100 + 60 * index;
      std::map<std::pair<int, int>, std::pair<int, int>> pixels;
      int clusters = 1 + static_cast<int>(random() % 16);
      for (int cluster = 0; cluster < clusters; ++cluster) {
        int col = static_cast<int>(random() % 16);
        int width = 1 + static_cast<int>(random() % 2);
        int row = static_cast<int>(random() % 32);
        int height = 1 + static_cast<int>(random() % 20);
        for (int c = col; c < col + width && c < 16; ++c) {
          for (int r = row; r < row + height && r < 32; ++r) {
            pixels[{c, r}] = {1 + static_cast<int>(random() % 4), static_cast<int>(random() % 12)};
          }
        }
      }
      for (const auto& pixel : pixels) {
        for (Bench* bench : {&clustered, &plain}) {
          bench->pulse(pixel.first.first, pixel.first.second, 12 * window + pixel.second.second, 12 * pixel.second.first);
        }
      }
      for (Bench* bench : {&clustered, &plain}) trigger_and_read(*bench, window, index % 16);
    }
    clustered.run_to_bc(100 + 60 * events + 200);
    plain.run_to_bc(100 + 60 * events + 200);

    auto& with_runs = clustered.model.events();
    auto& with_records = plain.model.events();
    check.equal(static_cast<int64_t>(with_runs.size()), events, name + ": clustered events");
    check.equal(static_cast<int64_t>(with_records.size()), events, name + ": unclustered events");
    for (size_t k = 0; k < with_runs.size() && k < with_records.size(); ++k) {
      const Event& runs = with_runs[k];
      const Event& records = with_records[k];
      std::string which = name + " event " + std::to_string(k);
      check.check(runs.clustered && !records.clustered, which + ": CLUSTERED");
      check.check(!runs.truncated && !runs.busy, which + ": neither BUSY nor TRUNCATED");
      check.equal(runs.hit_count, records.hit_count, which + ": hit count");

      // The same hits, with the same ToT and ToA
      auto key = [](const Hit& hit) { return std::make_tuple(hit.col, hit.row, hit.tot, hit.toa); };
      std::vector<std::tuple<int, int, int, int>> seen;
      std::vector<std::tuple<int, int, int, int>> wanted;
      for (const Hit& hit : runs.hits) seen.push_back(key(hit));
      for (const Hit& hit : records.hits) wanted.push_back(key(hit));
      std::sort(seen.begin(), seen.end());
      std::sort(wanted.begin(), wanted.end());
      check.check(seen == wanted, which + ": hits of the unclustered event");

      // The receiver decodes the payload into the model's hits, in stream order
      std::vector<uint8_t> bits;
      for (int64_t j = 0; j < 64 * static_cast<int64_t>(runs.payload.size()); ++j) {
        bits.push_back(static_cast<uint8_t>(runs.payload[j / 64] >> (j % 64) & 1));
      }
      size_t valid = runs.data_blocks ? static_cast<size_t>(64 * (runs.data_blocks - 1) + runs.last_valid_bits) : 0;
      std::vector<harness::ReceivedHit> decoded;
      std::string error;
      bool ok = harness::decode_run_data(bits, valid, runs.tot_present, runs.toa_present, 2, 8, decoded, error);
      check.check(ok, which + ": run records decode" + (ok ? "" : ": " + error));
      bool same = decoded.size() == runs.hits.size();
      for (size_t h = 0; same && h < decoded.size(); ++h) {
        same = decoded[h].col == runs.hits[h].col && decoded[h].row == runs.hits[h].row &&
               decoded[h].tot == runs.hits[h].tot && decoded[h].toa == runs.hits[h].toa;
      }
      check.check(same, which + ": decoded hits in the model's order");
    }
    for (int col = 0; col < 2; ++col) {
      for (int counter = 0; counter < kNumColumnCounters; ++counter) {
        check.equal(static_cast<int64_t>(clustered.model.column_counter(col, counter)),
                    static_cast<int64_t>(plain.model.column_counter(col, counter)),
                    name + ": column " + std::to_string(col) + " counter " + std::to_string(counter));
      }
    }
  }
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
      {"runs at rows 0 and 31, of 16 and 17 pixels", jr::test::test_rows_and_lengths},
      {"waiting runs and several runs per item", jr::test::test_waiting_and_multiple_runs},
      {"row steps and run lengths", jr::test::test_row_steps},
      {"every pixel column of both core columns", jr::test::test_every_pixel_column},
      {"items of two and three packer parts", jr::test::test_long_items},
      {"size cap inside an item", jr::test::test_cap},
      {"event end item after a matrix reset", jr::test::test_matrix_reset},
      {"CLUSTERED flag", jr::test::test_flag},
      {"random clusters against region records", jr::test::test_random_against_regions},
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
