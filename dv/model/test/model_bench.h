// Reference model test bench

#pragma once

#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "../jr_model.h"

namespace jr {
namespace test {

constexpr int kEdgesPerBc = 12;

class Checker {
 public:
  void check(bool condition, const std::string& what) {
    if (condition) {
      ++passed_;
    } else {
      ++failed_;
      std::printf("    FAIL %s\n", what.c_str());
    }
  }

  void equal(int64_t seen, int64_t expected, const std::string& what) {
    check(seen == expected, what + ": expected " + std::to_string(expected) + ", seen " + std::to_string(seen));
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  int passed_ = 0;
  int failed_ = 0;
};

// Drives the model with frames on the frame grid of the sync frames (command BCs 4 k), each starting
// at the given phase of its BC. Every frame slot without a command carries NOOP, as cmd_i never stops.
class Bench {
 public:
  explicit Bench(const ModelConfig& config, int frame_phase = 0) : model(config), frame_phase_(frame_phase) {}

  // Reset both domains over BCs 0 and 1, then lock with eight sync frames from BC 4
  int64_t start() {
    model.periph_reset(0, 2 * kEdgesPerBc);
    model.matrix_reset(0, 2 * kEdgesPerBc);
    for (int frame = 0; frame < 8; ++frame) send(4 + 4 * frame, command::sync());
    return 36;
  }

  void send(int64_t bc, uint16_t frame) { frames_[bc] = frame; }

  int64_t write(int64_t bc, int address, int value) {
    for (uint16_t frame : command::write_register(address, value)) {
      send(bc, frame);
      bc += 4;
    }
    return bc;
  }

  int64_t read_register(int64_t bc, int address) {
    for (uint16_t frame : command::read_register(address)) {
      send(bc, frame);
      bc += 4;
    }
    return bc;
  }

  // A pulse that starts at the given sample and stays high for this many samples
  void pulse(int col, int row, int64_t rise, int64_t length) { model.pixel_pulse(col, row, rise, rise + length); }

  void run_to_bc(int64_t bc) {
    for (; next_frame_ < bc; next_frame_ += 4) {
      auto found = frames_.find(next_frame_);
      uint16_t frame = found == frames_.end() ? command::noop() : found->second;
      model.cmd_frame(kEdgesPerBc * next_frame_ + frame_phase_, frame);
    }
    model.advance_to(kEdgesPerBc * bc);
  }

  Model model;

 private:
  std::map<int64_t, uint16_t> frames_;
  int64_t next_frame_ = 4;
  int frame_phase_ = 0;
};

// Trigger frame for one command BC: frame at 4 floor(c / 4), tag {base, c mod 4}
inline void trigger(Bench& bench, int64_t command_bc, int base) {
  int position = static_cast<int>(command_bc % 4);
  bench.send(command_bc - position, command::trigger(8 >> position, base));
}

// Hit pulse that starts one sample into window w and stays high for this many samples
inline void hit(Bench& bench, int col, int row, int64_t window, int64_t length) {
  bench.pulse(col, row, kEdgesPerBc * window + 1, length);
}

// Payload words of a hit data stream written as bits, first bit on the left
inline std::vector<uint64_t> payload_from_bits(const std::string& bits) {
  std::vector<uint64_t> words((bits.size() + 63) / 64, 0);
  for (size_t j = 0; j < bits.size(); ++j) {
    if (bits[j] == '1') words[j / 64] |= 1ull << (j % 64);
  }
  return words;
}

inline void expect_counters(Checker& check, Model& model, int col, const std::vector<uint64_t>& expected) {
  static const char* names[] = {"hits", "STAGING_FULL", "BUFFER_FULL", "TAG_REFUSED", "TAG_TIMEOUT", "TRUNCATED"};
  for (int counter = 0; counter < kNumColumnCounters; ++counter) {
    check.equal(static_cast<int64_t>(model.column_counter(col, counter)), static_cast<int64_t>(expected[counter]),
                std::string("column ") + std::to_string(col) + " " + names[counter]);
  }
}

}  // namespace test
}  // namespace jr
