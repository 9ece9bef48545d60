// Command source for the 160 Mb/s command input

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

namespace harness {

// Symbol table
uint8_t data_symbol(int value);
uint8_t trigger_symbol(int pattern);
int symbol_data_value(uint8_t symbol);  // -1 when not a data symbol
bool symbol_table_matches_specification();

// Frames
uint16_t make_frame(uint8_t first, uint8_t second);
uint16_t trigger_frame(int pattern, int base);
uint16_t read_frame(int tag);
std::vector<uint16_t> write_register_frames(int address, uint16_t data);
std::vector<uint16_t> read_register_frames(int address);
uint16_t cal_frame(bool digital, bool analog);

// Receiver of everything the source puts on the line
class CommandSink {
 public:
  virtual ~CommandSink() = default;
  virtual void command_frame(int64_t first_bit_edge, uint16_t frame) = 0;
  virtual void command_bit(int64_t start_edge, int bit, int length_edges) = 0;
};

struct TriggerRecord {
  int tag = 0;
  int64_t command_bc = 0;
  int64_t window = 0;
  int64_t frame_edge = 0;
};

struct ReadRecord {
  int tag = 0;
  int64_t sent_edge = 0;  // edge after the last bit of the read frame
  bool after_trigger = false;
  bool before_periphery_reset = false;
};

// Host view of the 64 tags
class HostTags {
 public:
  enum class State { kFree, kTriggered, kReading };

  State state(int tag) const { return state_[tag]; }
  const TriggerRecord& trigger(int tag) const { return triggers_[tag]; }
  void triggered(const TriggerRecord& record);
  void read_sent(int tag);
  void answered(int tag);
  void clear();
  int in_use() const;

 private:
  State state_[64] = {};
  TriggerRecord triggers_[64];
};

struct CommandGroup {
  std::vector<uint16_t> frames;
  std::string what;
  int read_tag = -1;
};

class CommandSource {
 public:
  CommandSource(CommandSink& sink, uint32_t seed);

  // Settings
  void set_trigger_rate(double triggers_per_bc) { trigger_probability_ = triggers_per_bc; }
  void set_read_delay(int bcs) { read_delay_bcs_ = bcs; }
  void set_auto_reads(bool enabled) { auto_reads_ = enabled; }
  void set_latency(int bcs) { latency_ = bcs; }
  void set_sync_period(int frames) { sync_period_frames_ = frames; }

  // Queued commands, sent in order between trigger frames
  void queue(const CommandGroup& group) {
    groups_.push_back(group);
    groups_queued_++;
  }
  void write_register(int address, uint16_t data);
  void read_register(int address);
  void read_tag(int tag) { queue({{read_frame(tag)}, "read", tag}); }
  void schedule_read(int64_t command_bc, int tag) { scheduled_reads_.emplace(command_bc, tag); }

  // Directed stimulus
  void send_sync_frames(int count) { sync_frames_owed_ += count; }
  void trigger_at(int64_t command_bc, int base);
  void place_frame(int64_t frame_start_bc, uint16_t frame) { placed_frames_[frame_start_bc] = frame; }
  void insert_bits(const std::vector<int>& bits);
  void stretch_line(int edges);

  // Late first samples: where a bit boundary meets a clk_480 edge, the first of the three samples of a
  // bit that changes the line can still read the bit before. Chosen boundaries by their edge, or every
  // change of the line at random with even odds from a seed of its own.
  void delay_first_sample(int64_t bit_edge) { late_edges_.insert(bit_edge); }
  void set_random_late_samples(bool enabled, uint32_t seed = 0);
  bool first_sample_late(int64_t bit_edge);
  int64_t late_samples() const { return late_samples_; }
  int64_t line_changes() const { return line_changes_; }

  // Forget reads and tags in flight, as a periphery reset does
  void reset_host();

  // Fill the line up to this edge
  void fill_until(int64_t edge);

  // Line position
  int64_t cursor_edge() const { return cursor_edge_; }
  int64_t next_frame_bc() const { return cursor_edge_ / 12; }
  int64_t frame_start_bc_at_or_after(int64_t bc) const;
  bool idle() const;

  // Results
  HostTags& tags() { return tags_; }
  std::deque<ReadRecord>& reads() { return reads_; }
  const std::vector<TriggerRecord>& trigger_log() const { return trigger_log_; }
  int64_t host_tag_overflows() const { return host_tag_overflows_; }
  int64_t frames_sent() const { return frames_sent_; }
  int64_t groups_queued() const { return groups_queued_; }
  int64_t groups_sent() const { return groups_sent_; }
  int64_t directed_triggers_missed() const { return directed_triggers_missed_; }

 private:
  void send_frame(uint16_t frame);
  bool build_trigger_frame(int64_t frame_bc, uint16_t& frame);

  CommandSink& sink_;
  std::mt19937_64 random_;
  int64_t cursor_edge_ = 0;
  int last_bit_ = 0;

  double trigger_probability_ = 0.0;
  int read_delay_bcs_ = 0;
  bool auto_reads_ = true;
  int latency_ = 500;
  int sync_period_frames_ = 32;
  int frames_since_sync_ = 0;
  int sync_frames_owed_ = 0;
  int next_base_ = 0;

  std::deque<CommandGroup> groups_;
  size_t group_frame_ = 0;
  std::multimap<int64_t, int> scheduled_reads_;
  std::map<int64_t, int> directed_triggers_;  // command BC to tag base
  std::map<int64_t, uint16_t> placed_frames_;

  std::set<int64_t> late_edges_;
  bool random_late_ = false;
  std::mt19937 late_random_;
  int64_t late_samples_ = 0;
  int64_t line_changes_ = 0;

  HostTags tags_;
  std::deque<ReadRecord> reads_;
  std::vector<TriggerRecord> trigger_log_;
  int64_t host_tag_overflows_ = 0;
  int64_t frames_sent_ = 0;
  int64_t groups_queued_ = 0;
  int64_t groups_sent_ = 0;
  int64_t directed_triggers_missed_ = 0;
};

}  // namespace harness
