// Command source for the 160 Mb/s command input

#include "command_source.h"

#include <algorithm>
#include <bitset>
#include <cstddef>
#include <cstdio>

#include "spec_constants.h"

namespace harness {

namespace {

// Balanced bytes in ascending order, without 0x0F and 0xF0
const std::vector<uint8_t>& balanced_symbols() {
  static std::vector<uint8_t> symbols = [] {
    std::vector<uint8_t> list;
    for (int value = 0; value < 256; value++) {
      if (std::bitset<8>(value).count() != 4 || value == 0x0F || value == 0xF0) continue;
      list.push_back(static_cast<uint8_t>(value));
    }
    return list;
  }();
  return symbols;
}

constexpr int kFirstTriggerSymbol = 32;

}  // namespace

uint8_t data_symbol(int value) { return balanced_symbols().at(value & 31); }

uint8_t trigger_symbol(int pattern) {
  return balanced_symbols().at(kFirstTriggerSymbol + (pattern & 15) - 1);
}

int symbol_data_value(uint8_t symbol) {
  for (int value = 0; value < 32; value++) {
    if (balanced_symbols()[value] == symbol) return value;
  }
  return -1;
}

bool symbol_table_matches_specification() {
  const auto& symbols = balanced_symbols();
  return symbols.size() == 68 && data_symbol(0) == 0x17 && data_symbol(31) == 0x72 &&
         trigger_symbol(1) == 0x74 && trigger_symbol(15) == 0xA6 && symbols[47] == kSymbolNoop &&
         symbols[48] == kSymbolBcr && symbols[49] == kSymbolReadLow &&
         symbols[50] == kSymbolReadHigh && symbols[51] == kSymbolWriteRegister &&
         symbols[52] == kSymbolReadRegister && symbols[53] == kSymbolCal &&
         symbols[54] == kSymbolInvalid && symbols[67] == 0xE8;
}

uint16_t make_frame(uint8_t first, uint8_t second) {
  return static_cast<uint16_t>((first << 8) | second);
}

uint16_t trigger_frame(int pattern, int base) {
  return make_frame(trigger_symbol(pattern), data_symbol(base & 15));
}

uint16_t read_frame(int tag) {
  return make_frame((tag & 32) ? kSymbolReadHigh : kSymbolReadLow, data_symbol(tag & 31));
}

std::vector<uint16_t> write_register_frames(int address, uint16_t data) {
  return {make_frame(kSymbolWriteRegister, data_symbol(address >> 3)),
          make_frame(data_symbol(((address & 7) << 2) | (data >> 14)), data_symbol(data >> 9)),
          make_frame(data_symbol(data >> 4), data_symbol((data & 15) << 1))};
}

std::vector<uint16_t> read_register_frames(int address) {
  return {make_frame(kSymbolReadRegister, data_symbol(address >> 3)),
          make_frame(data_symbol((address & 7) << 2), data_symbol(0))};
}

uint16_t cal_frame(bool digital, bool analog) {
  return make_frame(kSymbolCal, data_symbol((digital ? 1 : 0) | (analog ? 2 : 0)));
}

void HostTags::triggered(const TriggerRecord& record) {
  state_[record.tag] = State::kTriggered;
  triggers_[record.tag] = record;
}

void HostTags::read_sent(int tag) {
  if (state_[tag] == State::kTriggered) state_[tag] = State::kReading;
}

void HostTags::answered(int tag) { state_[tag] = State::kFree; }

void HostTags::clear() {
  for (auto& state : state_) state = State::kFree;
}

int HostTags::in_use() const {
  int count = 0;
  for (auto state : state_) count += state != State::kFree;
  return count;
}

CommandSource::CommandSource(CommandSink& sink, uint32_t seed) : sink_(sink), random_(seed) {}

void CommandSource::write_register(int address, uint16_t data) {
  char what[32];
  std::snprintf(what, sizeof(what), "write 0x%02x", address);
  queue({write_register_frames(address, data), what});
}

void CommandSource::read_register(int address) {
  char what[32];
  std::snprintf(what, sizeof(what), "read 0x%02x", address);
  queue({read_register_frames(address), what});
}

void CommandSource::trigger_at(int64_t command_bc, int base) {
  directed_triggers_[command_bc] = base;
}

void CommandSource::insert_bits(const std::vector<int>& bits) {
  for (int bit : bits) {
    sink_.command_bit(cursor_edge_, bit, kEdgesPerCmdBit);
    cursor_edge_ += kEdgesPerCmdBit;
    last_bit_ = bit;
  }
}

void CommandSource::stretch_line(int edges) {
  if (edges <= 0) return;
  sink_.command_bit(cursor_edge_, last_bit_, edges);
  cursor_edge_ += edges;
}

void CommandSource::set_random_late_samples(bool enabled, uint32_t seed) {
  random_late_ = enabled;
  late_random_.seed(seed);
}

bool CommandSource::first_sample_late(int64_t bit_edge) {
  line_changes_++;
  bool late = late_edges_.erase(bit_edge) > 0;
  if (random_late_) late = (late_random_() & 1) != 0 || late;
  late_samples_ += late;
  return late;
}

int64_t CommandSource::frame_start_bc_at_or_after(int64_t bc) const {
  int64_t first = next_frame_bc();
  if (bc <= first) return first;
  return first + (bc - first + kBcsPerFrame - 1) / kBcsPerFrame * kBcsPerFrame;
}

void CommandSource::reset_host() {
  tags_.clear();
  reads_.clear();
  scheduled_reads_.clear();
  size_t kept = group_frame_ > 0 ? 1 : 0;
  groups_queued_ -= static_cast<int64_t>(groups_.size() - std::min(kept, groups_.size()));
  groups_.erase(groups_.begin() + static_cast<std::ptrdiff_t>(std::min(kept, groups_.size())), groups_.end());
}

bool CommandSource::idle() const {
  return groups_.empty() && scheduled_reads_.empty() && directed_triggers_.empty() &&
         placed_frames_.empty() && sync_frames_owed_ == 0;
}

void CommandSource::send_frame(uint16_t frame) {
  sink_.command_frame(cursor_edge_, frame);
  cursor_edge_ += kEdgesPerFrame;
  last_bit_ = frame & 1;
  frames_sent_++;
  frames_since_sync_ = frame == kFrameSync ? 0 : frames_since_sync_ + 1;
}

bool CommandSource::build_trigger_frame(int64_t frame_bc, uint16_t& frame) {
  // Draw random triggers and take directed ones
  bool wanted[kBcsPerFrame] = {};
  int directed_base = -1;
  for (int position = 0; position < kBcsPerFrame; position++) {
    auto directed = directed_triggers_.find(frame_bc + position);
    if (directed != directed_triggers_.end()) {
      wanted[position] = true;
      directed_base = directed->second;
      directed_triggers_.erase(directed);
      continue;
    }
    if (trigger_probability_ > 0.0 &&
        std::generate_canonical<double, 53>(random_) < trigger_probability_) {
      wanted[position] = true;
    }
  }
  if (!wanted[0] && !wanted[1] && !wanted[2] && !wanted[3]) return false;

  // Pick the tag base that leaves the fewest triggers without a free tag
  int base = directed_base;
  if (base < 0) {
    int best_free = -1;
    for (int step = 0; step < 16; step++) {
      int candidate = (next_base_ + step) % 16;
      int free_count = 0;
      for (int position = 0; position < kBcsPerFrame; position++) {
        free_count += wanted[position] &&
                      tags_.state(candidate * 4 + position) == HostTags::State::kFree;
      }
      if (free_count > best_free) {
        best_free = free_count;
        base = candidate;
      }
    }
    next_base_ = (base + 1) % 16;
    for (int position = 0; position < kBcsPerFrame; position++) {
      if (wanted[position] && tags_.state(base * 4 + position) != HostTags::State::kFree) {
        wanted[position] = false;
        host_tag_overflows_++;
      }
    }
  }

  // Record the triggers, and schedule their reads
  int pattern = 0;
  for (int position = 0; position < kBcsPerFrame; position++) {
    if (!wanted[position]) continue;
    pattern |= 1 << (3 - position);
    TriggerRecord record;
    record.tag = base * 4 + position;
    record.command_bc = frame_bc + position;
    record.window = record.command_bc - latency_;
    record.frame_edge = cursor_edge_;
    trigger_log_.push_back(record);
    if (tags_.state(record.tag) == HostTags::State::kFree) {
      tags_.triggered(record);
      if (auto_reads_) schedule_read(record.command_bc + read_delay_bcs_, record.tag);
    }
  }
  if (pattern == 0) return false;
  frame = trigger_frame(pattern, base);
  return true;
}

void CommandSource::fill_until(int64_t edge) {
  while (cursor_edge_ < edge) {
    int64_t frame_bc = cursor_edge_ / kEdgesPerBc;

    // Drop directed triggers whose frame slot went to another frame
    while (!directed_triggers_.empty() && directed_triggers_.begin()->first < frame_bc) {
      std::printf("WARNING trigger at command BC %lld not sent, its frame slot was taken\n",
                  static_cast<long long>(directed_triggers_.begin()->first));
      directed_triggers_.erase(directed_triggers_.begin());
      directed_triggers_missed_++;
    }

    // Release scheduled reads that are due
    while (!scheduled_reads_.empty() && scheduled_reads_.begin()->first <= frame_bc) {
      read_tag(scheduled_reads_.begin()->second);
      scheduled_reads_.erase(scheduled_reads_.begin());
    }

    // Take a placed frame, then sync owed, then triggers
    auto placed = placed_frames_.find(frame_bc);
    if (placed != placed_frames_.end()) {
      uint16_t frame = placed->second;
      placed_frames_.erase(placed);
      send_frame(frame);

      // A placed read is still a host read, answered in order
      uint8_t first = static_cast<uint8_t>(frame >> 8);
      int value = symbol_data_value(static_cast<uint8_t>(frame & 0xFF));
      if ((first == kSymbolReadLow || first == kSymbolReadHigh) && value >= 0) {
        int tag = (first == kSymbolReadHigh ? 32 : 0) + value;
        reads_.push_back({tag, cursor_edge_, tags_.state(tag) == HostTags::State::kTriggered});
        tags_.read_sent(tag);
      }
      continue;
    }
    placed_frames_.erase(placed_frames_.begin(), placed_frames_.lower_bound(frame_bc));
    if (sync_frames_owed_ > 0 && group_frame_ == 0) {
      sync_frames_owed_--;
      send_frame(kFrameSync);
      continue;
    }
    uint16_t frame = 0;
    if (build_trigger_frame(frame_bc, frame)) {
      send_frame(frame);
      continue;
    }

    // Continue an open command, or keep lock between commands
    bool group_open = group_frame_ > 0;
    if (!group_open && frames_since_sync_ + 1 >= sync_period_frames_) {
      send_frame(kFrameSync);
      continue;
    }
    if (!groups_.empty()) {
      CommandGroup& group = groups_.front();
      send_frame(group.frames[group_frame_++]);
      if (group_frame_ == group.frames.size()) {
        if (group.read_tag >= 0) {
          ReadRecord record;
          record.tag = group.read_tag;
          record.sent_edge = cursor_edge_;
          record.after_trigger = tags_.state(group.read_tag) == HostTags::State::kTriggered;
          reads_.push_back(record);
          tags_.read_sent(group.read_tag);
        }
        groups_.pop_front();
        groups_sent_++;
        group_frame_ = 0;
      }
      continue;
    }
    send_frame(kFrameNoop);
  }
}

}  // namespace harness
