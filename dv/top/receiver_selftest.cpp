// Lane receiver self-test against a reference transmitter

#include <cstdio>
#include <deque>
#include <random>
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
};

struct TestEvent {
  int tag;
  int bcid;
  bool tot_present;
  std::vector<Record> records;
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
    } else {
      writer.put(0, 2);
      writer.put(record.region, 8);
    }
    encode_tree(writer, record.hitmap, 0, 16);
    size_t tot_index = 0;
    for (int pixel = 0; pixel < 16; pixel++) {
      if (!((record.hitmap >> pixel) & 1)) continue;
      int tot = event.tot_present ? record.tots[tot_index++] : 0;
      if (event.tot_present) writer.put(tot, 4);
      hits.push_back({record.core_col * 8 + (record.region % 2) * 4 + pixel % 4,
                      (record.region / 2) * 4 + pixel / 4, tot});
    }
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

}  // namespace

namespace harness {

int receiver_selftest() {
  std::mt19937 random(11);
  int errors = 0;
  int events_checked = 0;
  for (int lanes : {1, 2, 4}) {
    BlockStream stream(kCoreCols, kRegionRows, [&errors](const std::string& text) {
      errors++;
      std::printf("ERROR %s\n", text.c_str());
    });
    Transmitter transmitter(lanes);

    // Random events, including empty ones and a full region
    std::vector<TestEvent> sent;
    std::vector<std::vector<ReceivedHit>> expected_hits;
    for (int e = 0; e < 60; e++) {
      TestEvent event{e % 64, (e * 37) % 4096, e % 3 != 0, {}};
      for (int col = 0; col < kCoreCols; col++) {
        int region = -1;
        while (true) {
          region += 1 + static_cast<int>(random() % (e % 2 ? 3 : 12));
          if (region >= 2 * kRegionRows || random() % 4 == 0) break;
          uint16_t hitmap = e == 5 ? 0xFFFF : static_cast<uint16_t>(random() & 0xFFFF);
          if (hitmap == 0) hitmap = 1;
          Record record{col, region, hitmap, {}};
          for (int pixel = 0; pixel < 16; pixel++) {
            if ((hitmap >> pixel) & 1) record.tots.push_back(static_cast<int>(random() % 16));
          }
          event.records.push_back(record);
        }
      }
      std::vector<ReceivedHit> hits;
      std::vector<uint8_t> bits = encode_hits(event, hits);
      size_t blocks = (bits.size() + 63) / 64;
      int valid = bits.empty() ? 0 : static_cast<int>(bits.size() - (blocks - 1) * 64);

      // Start, data and end blocks, with service words in between
      transmitter.queue({false, harness::kBlockEventStart | (uint64_t(event.tag) << 8) |
                                    (uint64_t(event.bcid) << 16) | (uint64_t(event.tot_present) << 31)});
      for (size_t block = 0; block < blocks; block++) {
        uint64_t payload = 0;
        for (size_t bit = 0; bit < 64 && block * 64 + bit < bits.size(); bit++) {
          payload |= uint64_t(bits[block * 64 + bit]) << bit;
        }
        transmitter.queue({true, payload});
        if (block == 1) transmitter.queue({false, harness::kBlockService | (1ull << 8) | (7ull << 16) | (0xBEEFull << 32)});
      }
      transmitter.queue({false, harness::kBlockEventEnd | (uint64_t(event.tag) << 8) |
                                    (uint64_t(hits.size()) << 16) | (uint64_t(valid) << 32) |
                                    (uint64_t(blocks) << 44)});
      sent.push_back(event);
      expected_hits.push_back(hits);
    }

    // Zeros first, as in reset, then the stream at an odd start
    for (int i = 0; i < 37; i++) {
      for (int lane = 0; lane < 4; lane++) stream.lane(lane).push_byte(0, i);
    }
    stream.set_align_period(8, 0);
    for (int64_t cycle = 0; cycle < 40000; cycle++) {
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
      bool same = event.tag == sent[i].tag && event.bcid == sent[i].bcid &&
                  event.hits.size() == expected_hits[i].size();
      for (size_t h = 0; same && h < event.hits.size(); h++) {
        same = event.hits[h].col == expected_hits[i][h].col && event.hits[h].row == expected_hits[i][h].row &&
               event.hits[h].tot == expected_hits[i][h].tot;
      }
      if (!same) {
        std::printf("ERROR %d lanes: event %zu decoded wrongly\n", lanes, i);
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
