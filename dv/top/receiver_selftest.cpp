// Lane receiver self-test against a reference transmitter

#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "lane_receiver.h"
#include "spec_constants.h"

namespace {

using harness::BlockStream;
using harness::ReceivedHit;

constexpr int kCoreCols = 3;
constexpr int kRegionRows = 8;

struct Record {
  int core_col;
  int region;
  uint16_t hitmap;
  std::vector<int> tots;
  int offset = 0;
  std::vector<int> toas;
};

struct TestEvent {
  int tag;
  int bcid;
  bool tot_present;
  std::vector<Record> records;
  bool stream = false;
  int frame_code = 0;
  bool toa_present = false;
  bool clustered = false;
};

class BitWriter {
 public:
  void put(int value, int width) {
    for (int bit = width - 1; bit >= 0; bit--) bits.push_back((value >> bit) & 1);
  }
  std::vector<uint8_t> bits;
};

void encode_tree(BitWriter& writer, uint16_t hitmap, int low, int size) {
  if (size == 1) return;
  int half = size / 2;
  bool first = (hitmap >> low) & ((1u << half) - 1);
  bool second = (hitmap >> (low + half)) & ((1u << half) - 1);
  if (first && second) writer.put(3, 2);
  else if (second) writer.put(2, 2);
  else writer.put(0, 1);
  if (first) encode_tree(writer, hitmap, low, half);
  if (second) encode_tree(writer, hitmap, low + half, half);
}

// Hit data of an event, written from the format tables
std::vector<uint8_t> encode_hits(const TestEvent& event, std::vector<ReceivedHit>& hits) {
  BitWriter writer;
  int previous_col = -1;
  int previous_region = -1;
  for (const auto& record : event.records) {
    bool new_col = record.core_col != previous_col;
    writer.put(new_col, 1);
    if (new_col) {
      writer.put(record.core_col, 6);
      previous_region = -1;
    }
    int step = record.region - previous_region;
    if (step == 1) writer.put(1, 1);
    else if (step >= 2 && step <= 9) {
      writer.put(1, 2);
      writer.put(step - 2, 3);
    } else if (event.stream && step == 0) {
      writer.put(1, 3);
    } else {
      writer.put(0, event.stream ? 3 : 2);
      writer.put(record.region, 8);
    }
    if (event.stream) writer.put(record.offset, 3 + event.frame_code);
    encode_tree(writer, record.hitmap, 0, 16);
    size_t hit_index = 0;
    for (int pixel = 0; pixel < 16; pixel++) {
      if (!((record.hitmap >> pixel) & 1)) continue;
      int tot = event.tot_present ? record.tots[hit_index] : 0;
      int toa = event.toa_present ? record.toas[hit_index] : 0;
      hit_index++;
      if (event.tot_present) writer.put(tot, 4);
      hits.push_back({record.core_col * 8 + (record.region % 2) * 4 + pixel % 4,
                      (record.region / 2) * 4 + pixel / 4, tot, event.stream ? record.offset : 0, toa});
    }
    for (size_t index = 0; event.toa_present && index < record.toas.size(); index++) writer.put(record.toas[index], 4);
    previous_col = record.core_col;
    previous_region = record.region;
  }
  return writer.bits;
}

struct TxBlock {
  bool data;
  uint64_t payload;
};

class Transmitter {
 public:
  explicit Transmitter(int lanes) : lanes_(lanes) {
    for (auto& state : scrambler_) state = ~0ull;
  }

  void queue(const TxBlock& block) { queue_.push_back(block); }
  size_t pending() const { return queue_.size(); }

  // One clk_480 cycle: eight bits on each lane
  uint32_t cycle() {
    uint32_t word = 0;
    for (int lane = 0; lane < 4; lane++) {
      if (lane >= lanes_) continue;
      while (bits_[lane].size() < 8) refill();
      uint8_t byte = 0;
      for (int bit = 0; bit < 8; bit++) {
        byte |= static_cast<uint8_t>(bits_[lane].front() << bit);
        bits_[lane].pop_front();
      }
      word |= static_cast<uint32_t>(byte) << (8 * lane);
    }
    return word;
  }

 private:
  // Next stripe: alignment, or queued blocks and idles
  void refill() {
    bool alignment = stripe_ % period_ == 0;
    for (int lane = 0; lane < lanes_; lane++) {
      TxBlock block{false, harness::kBlockIdle};
      int count = lanes_ == 1 ? 0 : lanes_ == 2 ? 1 : 2;
      if (alignment) {
        block.payload = harness::kBlockAlignment | (uint64_t(lane) << 8) | (uint64_t(count) << 10) |
                        (uint64_t(sequence_ & 0xFFFF) << 16);
      } else if (!queue_.empty()) {
        block = queue_.front();
        queue_.pop_front();
      }
      send(lane, block);
    }
    if (alignment) sequence_++;
    stripe_++;
  }

  void send(int lane, const TxBlock& block) {
    bits_[lane].push_back(block.data ? 0 : 1);
    bits_[lane].push_back(block.data ? 1 : 0);
    for (int bit = 0; bit < 64; bit++) {
      uint64_t plain = (block.payload >> bit) & 1;
      uint64_t& state = scrambler_[lane];
      uint64_t scrambled = plain ^ ((state >> 38) & 1) ^ ((state >> 57) & 1);
      state = (state << 1) | scrambled;
      bits_[lane].push_back(static_cast<uint8_t>(scrambled));
    }
  }

  int lanes_;
  int period_ = 8;
  int64_t stripe_ = 0;
  int sequence_ = 0;
  uint64_t scrambler_[4];
  std::deque<uint8_t> bits_[4];
  std::deque<TxBlock> queue_;
};

// Bits written by hand, first bit on the left; spaces only separate fields
std::vector<uint8_t> bits_of(const std::string& text) {
  std::vector<uint8_t> bits;
  for (char c : text) {
    if (c == '0' || c == '1') bits.push_back(static_cast<uint8_t>(c - '0'));
  }
  return bits;
}

struct CodedEvent {
  TestEvent header;
  std::vector<uint8_t> bits;
  std::vector<ReceivedHit> hits;
};

// Frame events coded field by field from the hit data table
std::vector<CodedEvent> hand_coded_frame_events() {
  std::vector<CodedEvent> events;

  // 16-BC frame, 4 offset bits, ToT present
  CodedEvent frame16{{21, 48, true, {}, true, 1}, {}, {}};
  std::string all_pixels = "11 11 11 11 11 11 11 11 11 11 11 11 11 11 11";
  std::string tots = "0000 0001 0010 0011 0100 0101 0110 0111 1000 1001 1010 1011 1100 1101 1110 1111";
  frame16.bits = bits_of(
      "1 000000 1 0101 0000 1001"                 // column 0, q 0, offset 5, pixel 0, ToT 9
      "0 001 1111 " + all_pixels + " " + tots +   // q 0 again, offset 15, every pixel
      "0 01001 0000 10101010 0011"                // q 3 (step 3), offset 0, pixel 15, ToT 3
      "0 001 0111 01100010 0001 1110"             // q 3 again, offset 7, pixels 0 and 5
      "1 000010 000 00001110 1001 0000 0000"      // column 2, q 14, offset 9, pixel 0, ToT 0
      "0 1 1001 001010 0111");                    // q 15, offset 9, pixel 3, ToT 7
  frame16.hits.push_back({0, 0, 9, 5});
  for (int pixel = 0; pixel < 16; pixel++) frame16.hits.push_back({pixel % 4, pixel / 4, pixel, 15});
  frame16.hits.push_back({7, 7, 3, 0});
  frame16.hits.push_back({4, 4, 1, 7});
  frame16.hits.push_back({5, 5, 14, 7});
  frame16.hits.push_back({16, 28, 0, 9});
  frame16.hits.push_back({23, 28, 7, 9});
  events.push_back(frame16);

  // 64-BC frame, 6 offset bits, no ToT
  CodedEvent frame64{{63, 4032, false, {}, true, 3}, {}, {}};
  frame64.bits = bits_of(
      "1 000001 1 111111 0000"     // column 1, q 0, offset 63, pixel 0
      "0 01111 000000 0000");      // q 9 (step 9), offset 0, pixel 0
  frame64.hits.push_back({8, 0, 0, 63});
  frame64.hits.push_back({12, 16, 0, 0});
  events.push_back(frame64);

  // 8-BC frame without hits
  events.push_back({{0, 8, true, {}, true, 0}, {}, {}});

  // Triggered event with ToT and ToA: pixels 0 and 3 of q 0, then all of q 1
  CodedEvent toa{{5, 100, true, {}, false, 0, true}, {}, {}};
  std::string tot_all = "0001 0001 0001 0001 0001 0001 0001 0001 0001 0001 0001 0001 0001 0001 0001 0001";
  std::string toa_all = "0000 0001 0010 0011 0100 0101 0110 0111 1000 1001 1010 1011 1111 1111 1111 1111";
  toa.bits = bits_of(
      "1 000001 1 0011010 0011 0100 1111 1011"      // column 1, q 0, pixels 0 and 3, ToT 3 and 4, ToA 15 and 11
      "0 1 " + all_pixels + " " + tot_all + " " + toa_all);  // q 1, every pixel
  toa.hits.push_back({8, 0, 3, 0, 15});
  toa.hits.push_back({11, 0, 4, 0, 11});
  for (int pixel = 0; pixel < 16; pixel++) toa.hits.push_back({12 + pixel % 4, pixel / 4, 1, 0, pixel < 12 ? pixel : 15});
  events.push_back(toa);

  // 32-BC frame with ToA and without ToT
  CodedEvent frame_toa{{9, 64, false, {}, true, 2, true}, {}, {}};
  frame_toa.bits = bits_of(
      "1 000000 1 00111 0000 0101"   // column 0, q 0, offset 7, pixel 0, ToA 5
      "0 001 11111 00010 1111");     // q 0 again, offset 31, pixel 1, ToA 15
  frame_toa.hits.push_back({0, 0, 0, 7, 5});
  frame_toa.hits.push_back({1, 0, 0, 31, 15});
  events.push_back(frame_toa);
  return events;
}

// Clustered events coded run record by run record from the run record table
std::vector<CodedEvent> hand_coded_run_events() {
  std::vector<CodedEvent> events;

  // ToT present: runs of 4, 16 and 1 in pixel column 5 of core column 2, and one at the top row
  CodedEvent runs{{30, 200, true, {}, false, 0, false, true}, {}, {}};
  runs.bits = bits_of(
      "1 000010 101 00 0 11 0001 0010 0011 0100"                // column 2, pixel column 5, rows 0 to 3
      "0 101 01 000 1 1111 0000 0001 0010 0011 0100 0101 0110 0111"
      "  1000 1001 1010 1011 1100 1101 1110 1111"               // step 1: rows 5 to 20
      "0 101 00 0 00 1111"                                      // step 0 after a run of 16: row 21
      "0 000 1 000011111 0 00 0000");                           // pixel column 0, step 31: row 31
  for (int row = 0; row < 4; row++) runs.hits.push_back({21, row, row + 1});
  for (int row = 5; row <= 20; row++) runs.hits.push_back({21, row, row - 5});
  runs.hits.push_back({21, 21, 15});
  runs.hits.push_back({16, 31, 0});
  events.push_back(runs);

  // ToT and ToA in two core columns, steps 8, 1 and 22, and a run of 5
  CodedEvent toa{{31, 300, true, {}, false, 0, true, true}, {}, {}};
  toa.bits = bits_of(
      "1 000000 011 01 111 0 01 0001 0010 0101 1111"           // column 0, pixel column 3, rows 8 and 9
      "0 011 01 000 0 00 0011 1011"                             // step 1 from row 10: row 11
      "1 000001 111 1 000010110 1 0100"                         // column 1, pixel column 7, rows 22 to 26
      "  0000 0001 0010 0011 0100 0110 0111 1000 1001 1010");
  toa.hits.push_back({3, 8, 1, 0, 5});
  toa.hits.push_back({3, 9, 2, 0, 15});
  toa.hits.push_back({3, 11, 3, 0, 11});
  for (int pixel = 0; pixel < 5; pixel++) toa.hits.push_back({15, 22 + pixel, pixel, 0, 6 + pixel});
  events.push_back(toa);

  // ToA without ToT, and an event without runs
  CodedEvent toa_only{{32, 301, false, {}, false, 0, true, true}, {}, {}};
  toa_only.bits = bits_of("1 000000 000 00 0 00 0111");
  toa_only.hits.push_back({0, 0, 0, 0, 7});
  events.push_back(toa_only);
  events.push_back({{33, 302, true, {}, false, 0, false, true}, {}, {}});
  return events;
}

// Run record streams that break the format must be refused
int malformed_run_records() {
  struct Case {
    const char* what;
    const char* bits;
    bool tot_present;
    bool toa_present;
  };
  const Case cases[] = {
      {"a first run record without a new column", "0 000 00 0 00", false, false},
      {"step 3 in the long code", "1 000000 000 1 000000011 0 00", false, false},
      {"length 2 in the long code", "1 000000 000 00 1 0001", false, false},
      {"a run past the top row", "1 000000 000 1 000011111 0 01", false, false},
      {"step 0 after a run of 2", "1 000000 000 00 0 01  0 000 00 0 00", false, false},
      {"a core column out of range", "1 000011 000 00 0 00", false, false},
      {"core columns not ascending", "1 000001 000 00 0 00  1 000001 001 00 0 00", false, false},
      {"a run cut inside its ToT", "1 000000 000 00 0 00 01", true, false},
      {"ToA code 13", "1 000000 000 00 0 00 0001 1101", true, true},
  };
  int errors = 0;
  for (const auto& item : cases) {
    std::vector<uint8_t> bits = bits_of(item.bits);
    std::vector<ReceivedHit> hits;
    std::string error;
    if (harness::decode_run_data(bits, bits.size(), item.tot_present, item.toa_present, kCoreCols, kRegionRows, hits,
                                 error)) {
      std::printf("ERROR run records with %s were accepted\n", item.what);
      errors++;
    }
  }
  return errors;
}

// Record streams that break the frame format must be refused
int malformed_frame_records() {
  struct Case {
    const char* what;
    const char* bits;
    int frame_code;
  };
  const Case cases[] = {
      {"step 0 at a new column", "1 000000 001 0000 0000", 0},
      {"step 0 without a later offset", "1 000000 1 0101 0000  0 001 0101 0000", 1},
      {"step 5 as a full address", "1 000000 1 000 0000 0000  0 000 00000101 000 0000", 0},
      {"full address not ascending", "1 000000 000 00001010 000 0000  0 000 00001010 001 0000", 0},
  };
  int errors = 0;
  for (const auto& item : cases) {
    std::vector<uint8_t> bits = bits_of(item.bits);
    std::vector<ReceivedHit> hits;
    std::string error;
    if (harness::decode_hit_data(bits, bits.size(), false, kCoreCols, kRegionRows, hits, error,
                                 harness::frame_offset_bits(item.frame_code))) {
      std::printf("ERROR frame records with %s were accepted\n", item.what);
      errors++;
    }
  }

  // ToA codes 12 to 14 are never sent, and a record cut inside its ToA field runs past the valid bits
  const char* toa_cases[] = {"1 000000 1 0000 0001 1100", "1 000000 1 0000 0001 1110", "1 000000 1 0000 0001 11"};
  for (const char* text : toa_cases) {
    std::vector<uint8_t> bits = bits_of(text);
    std::vector<ReceivedHit> hits;
    std::string error;
    if (harness::decode_hit_data(bits, bits.size(), true, kCoreCols, kRegionRows, hits, error, 0, true)) {
      std::printf("ERROR ToA record %s was accepted\n", text);
      errors++;
    }
  }
  return errors;
}

// Random frame event: several windows of one region in ascending offset, coded by the writer above
TestEvent random_frame_event(std::mt19937& random, int index) {
  int code = index % 4;
  int length = 8 << code;
  TestEvent event{(index * 5) % 64, (index * length) % 4096, index % 3 != 1, {}, true, code, index % 5 < 2};
  for (int col = 0; col < kCoreCols; col++) {
    int region = -1;
    while (true) {
      region += 1 + static_cast<int>(random() % (index % 2 ? 3 : 12));
      if (region >= 2 * kRegionRows || random() % 4 == 0) break;
      int offset = static_cast<int>(random() % length);
      while (offset < length) {
        uint16_t hitmap = static_cast<uint16_t>(random() & 0xFFFF);
        if (hitmap == 0) hitmap = 0x8000;
        Record record{col, region, hitmap, {}, offset, {}};
        for (int pixel = 0; pixel < 16; pixel++) {
          if ((hitmap >> pixel) & 1) record.tots.push_back(static_cast<int>(random() % 16));
          if ((hitmap >> pixel) & 1) record.toas.push_back(static_cast<int>(random() % 13) == 12 ? 15 : static_cast<int>(random() % 12));
        }
        event.records.push_back(record);
        if (random() % 2 == 0) break;
        offset += 1 + static_cast<int>(random() % 9);
      }
    }
  }
  return event;
}

void queue_event(Transmitter& transmitter, const TestEvent& event, const std::vector<uint8_t>& bits, size_t hits) {
  size_t blocks = (bits.size() + 63) / 64;
  int valid = bits.empty() ? 0 : static_cast<int>(bits.size() - (blocks - 1) * 64);

  // Start, data and end blocks, with service words in between
  transmitter.queue({false, harness::kBlockEventStart | (uint64_t(event.tag) << 8) | (uint64_t(event.bcid) << 16) |
                                (uint64_t(event.tot_present) << 31) | (uint64_t(event.stream) << 32) |
                                (uint64_t(event.frame_code) << 33) | (uint64_t(event.toa_present) << 35) |
                                (uint64_t(event.clustered) << 36)});
  for (size_t block = 0; block < blocks; block++) {
    uint64_t payload = 0;
    for (size_t bit = 0; bit < 64 && block * 64 + bit < bits.size(); bit++) {
      payload |= uint64_t(bits[block * 64 + bit]) << bit;
    }
    transmitter.queue({true, payload});
    if (block == 1) transmitter.queue({false, harness::kBlockService | (1ull << 8) | (7ull << 16) | (0xBEEFull << 32)});
  }
  transmitter.queue({false, harness::kBlockEventEnd | (uint64_t(event.tag) << 8) | (uint64_t(hits) << 16) |
                                (uint64_t(valid) << 32) | (uint64_t(blocks) << 44)});
}

}  // namespace

namespace harness {

int receiver_selftest() {
  std::mt19937 random(11);
  int errors = malformed_frame_records() + malformed_run_records();
  int events_checked = 0;
  for (int lanes : {1, 2, 4}) {
    BlockStream stream(kCoreCols, kRegionRows, [&errors](const std::string& text) {
      errors++;
      std::printf("ERROR %s\n", text.c_str());
    });
    Transmitter transmitter(lanes);

    // Random events, including empty ones and a full region, then frame events
    std::vector<TestEvent> sent;
    std::vector<std::vector<ReceivedHit>> expected_hits;
    for (int e = 0; e < 90; e++) {
      TestEvent event{e % 64, (e * 37) % 4096, e % 3 != 0, {}, false, 0, e % 4 >= 2};
      if (e >= 60) {
        event = random_frame_event(random, e);
      } else {
        for (int col = 0; col < kCoreCols; col++) {
          int region = -1;
          while (true) {
            region += 1 + static_cast<int>(random() % (e % 2 ? 3 : 12));
            if (region >= 2 * kRegionRows || random() % 4 == 0) break;
            uint16_t hitmap = e == 5 ? 0xFFFF : static_cast<uint16_t>(random() & 0xFFFF);
            if (hitmap == 0) hitmap = 1;
            Record record{col, region, hitmap, {}, 0, {}};
            for (int pixel = 0; pixel < 16; pixel++) {
              if (!((hitmap >> pixel) & 1)) continue;
              record.tots.push_back(static_cast<int>(random() % 16));
              record.toas.push_back(random() % 4 == 0 ? 15 : static_cast<int>(random() % 12));
            }
            event.records.push_back(record);
          }
        }
      }
      std::vector<ReceivedHit> hits;
      std::vector<uint8_t> bits = encode_hits(event, hits);
      queue_event(transmitter, event, bits, hits.size());
      sent.push_back(event);
      expected_hits.push_back(hits);
    }
    for (const auto& coded : hand_coded_frame_events()) {
      queue_event(transmitter, coded.header, coded.bits, coded.hits.size());
      sent.push_back(coded.header);
      expected_hits.push_back(coded.hits);
    }
    for (const auto& coded : hand_coded_run_events()) {
      queue_event(transmitter, coded.header, coded.bits, coded.hits.size());
      sent.push_back(coded.header);
      expected_hits.push_back(coded.hits);
    }

    // Zeros first, as in reset, then the stream at an odd start
    for (int i = 0; i < 37; i++) {
      for (int lane = 0; lane < 4; lane++) stream.lane(lane).push_byte(0, i);
    }
    stream.set_align_period(8, 0);
    for (int64_t cycle = 0; cycle < 60000; cycle++) {
      uint32_t word = transmitter.cycle();
      for (int lane = 0; lane < 4; lane++) stream.lane(lane).push_byte(static_cast<uint8_t>(word >> (8 * lane)), cycle);
      stream.process();
    }

    // Compare
    auto& events = stream.events();
    if (events.size() != sent.size()) {
      std::printf("ERROR %d lanes: %zu events decoded, %zu sent\n", lanes, events.size(), sent.size());
      errors++;
    }
    for (size_t i = 0; i < events.size() && i < sent.size(); i++) {
      const auto& event = events[i];
      bool same = event.tag == sent[i].tag && event.bcid == sent[i].bcid && event.stream == sent[i].stream &&
                  event.frame_code == sent[i].frame_code && event.toa_present == sent[i].toa_present &&
                  event.clustered == sent[i].clustered &&
                  event.hits.size() == expected_hits[i].size();
      for (size_t h = 0; same && h < event.hits.size(); h++) {
        const ReceivedHit& wanted = expected_hits[i][h];
        same = event.hits[h].col == wanted.col && event.hits[h].row == wanted.row && event.hits[h].tot == wanted.tot &&
               event.hits[h].offset == wanted.offset && event.hits[h].toa == wanted.toa;
      }
      if (!same) {
        const char* kind = sent[i].stream ? "frame" : sent[i].clustered ? "clustered" : "triggered";
        std::printf("ERROR %d lanes: %s event %zu decoded wrongly\n", lanes, kind, i);
        errors++;
      }
      events_checked++;
    }
  }
  std::printf("receiver self-test: %d events checked, %d errors\n", events_checked, errors);
  return errors;
}

}  // namespace harness

#ifdef JR_RECEIVER_SELFTEST_MAIN
int main() {
  int errors = harness::receiver_selftest();
  std::printf("%s\n", errors == 0 ? "1 passed, 0 failed" : "0 passed, 1 failed");
  return errors == 0 ? 0 : 1;
}
#endif
