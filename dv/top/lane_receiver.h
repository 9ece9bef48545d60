// Lane receiver, deskew and event decoder

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

namespace harness {

struct Block {
  bool lost_lock = false;   // marker: the lane lost block lock here
  bool data = false;        // sync header 01
  bool valid = true;        // sync header 01 or 10
  uint64_t payload = 0;
  int64_t edge = 0;         // clk_480 edge at which its last bit was seen
  uint8_t type() const { return static_cast<uint8_t>(payload & 0xFF); }
};

// One lane: de-gearbox, block lock and descrambler
class LaneReceiver {
 public:
  void push_byte(uint8_t byte, int64_t edge);
  void expect_restart();

  std::deque<Block>& blocks() { return blocks_; }
  bool locked() const { return locked_; }
  int64_t locks() const { return locks_; }
  int64_t lock_losses() const { return lock_losses_; }

 private:
  void process(int64_t edge);
  void emit_block(size_t position, int64_t edge);
  uint64_t descramble(size_t position);

  std::vector<uint8_t> raw_;
  size_t position_ = 0;
  size_t streak_start_ = 0;
  int streak_ = 0;
  bool locked_ = false;
  bool restart_ = true;
  uint64_t history_ = ~0ull;
  int64_t locks_ = 0;
  int64_t lock_losses_ = 0;
  std::deque<Block> blocks_;
};

// ToA field of the hit data: 4 bits, fine phases 0 to 11, and 15 for a hit stored without ToA
constexpr int kFieldBits = 4;
constexpr int kToaMax = 11;
constexpr int kToaAbsent = 15;

struct ReceivedHit {
  int col = 0;
  int row = 0;
  int tot = 0;
  int offset = 0;  // window offset in a frame event, else 0
  int toa = 0;     // ToA code as sent, 0 in an event without TOA_PRESENT
};

struct ReceivedEvent {
  int tag = 0;
  int tag_end = 0;
  int bcid = 0;
  bool busy = false;
  bool tag_unknown = false;
  bool matrix_reset_start = false;
  bool tot_present = false;
  bool toa_present = false;
  bool stream = false;
  int frame_code = 0;
  bool clustered = false;
  bool truncated = false;
  bool matrix_reset_end = false;
  bool tag_unknown_end = false;
  int hit_count = 0;
  int data_blocks = 0;
  int last_valid_bits = 0;
  int received_data_blocks = 0;
  std::vector<ReceivedHit> hits;
  int64_t start_edge = 0;
  int64_t end_edge = 0;
};

struct ServiceWord {
  int kind = 0;
  int index = 0;
  uint32_t value = 0;
  int64_t edge = 0;
  int64_t slot = 0;
  bool reserved_slot = false;
};

// Error sink shared by the receiver parts
using ErrorReport = std::function<void(const std::string&)>;

// Hit data of one event, decoded into hits. A frame event has offset_bits of window
// offset in every record (log2 of the frame length), any other event none. With
// TOA_PRESENT every record carries a ToA field after its ToT field.
bool decode_hit_data(const std::vector<uint8_t>& bits, size_t valid_bits, bool tot_present,
                     int core_cols, int region_rows, std::vector<ReceivedHit>& hits,
                     std::string& error, int offset_bits = 0, bool toa_present = false);

// Run records of one clustered event, decoded into hits in stream order. Every run is placed from
// the stream alone, by its pixel column and its row step from the reference row of that pixel column.
bool decode_run_data(const std::vector<uint8_t>& bits, size_t valid_bits, bool tot_present, bool toa_present,
                     int core_cols, int region_rows, std::vector<ReceivedHit>& hits, std::string& error);

// Frame length 8 x 2^code BCs, and the window offset bits of its records
constexpr int kFrameLengthMin = 8;
inline int frame_length(int frame_code) { return kFrameLengthMin << frame_code; }
inline int frame_offset_bits(int frame_code) { return 3 + frame_code; }

// Deskew and destripe of the active lanes, then block decode
class BlockStream {
 public:
  BlockStream(int core_cols, int region_rows, ErrorReport report);

  LaneReceiver& lane(int index) { return lanes_[index]; }
  void process();
  void expect_restart();
  void set_align_period(int stripes, int64_t edge);
  void set_service_ratio(int ratio) { service_ratio_ = ratio < 2 ? 2 : ratio; }

  // Debugging aid: called for every block in slot order, with the kinds of the model's slot trace
  using BlockTrace = std::function<void(int64_t edge, int64_t slot, char kind)>;
  void set_block_trace(BlockTrace trace) { trace_ = std::move(trace); }

  std::deque<ReceivedEvent>& events() { return events_; }
  std::deque<ServiceWord>& service_words() { return service_words_; }
  bool aligned() const { return aligned_; }
  int active_lanes() const { return active_lanes_; }
  bool in_event() const { return in_event_; }
  int64_t blocks() const { return blocks_; }
  int64_t idle_blocks() const { return idle_blocks_; }
  int64_t data_blocks() const { return data_blocks_; }
  int64_t alignment_stripes() const { return alignment_stripes_; }
  int64_t service_blocks() const { return service_blocks_; }
  int64_t service_in_reserved_slots() const { return service_in_reserved_; }
  int64_t event_blocks_in_reserved_slots() const { return event_blocks_in_reserved_; }

 private:
  bool try_align();
  void take_block(const Block& block);
  void error(const std::string& message);

  int core_cols_;
  int region_rows_;
  ErrorReport report_;
  LaneReceiver lanes_[4];

  bool aligned_ = false;
  bool restart_ = true;
  int active_lanes_ = 1;
  int active_count_ = 0;
  int align_period_ = 64;
  int service_ratio_ = 16;
  int64_t stripe_ = 0;
  int64_t last_alignment_stripe_ = -1;
  int64_t period_changed_edge_ = -1000000;
  int spacing_checks_skipped_ = 0;
  int last_sequence_ = -1;
  int64_t slot_ = 0;

  bool in_event_ = false;
  ReceivedEvent event_;
  std::vector<uint8_t> event_bits_;

  std::deque<ReceivedEvent> events_;
  std::deque<ServiceWord> service_words_;
  int64_t blocks_ = 0;
  int64_t idle_blocks_ = 0;
  int64_t data_blocks_ = 0;
  int64_t alignment_stripes_ = 0;
  int64_t service_blocks_ = 0;
  int64_t service_in_reserved_ = 0;
  int64_t event_blocks_in_reserved_ = 0;
  int64_t discarded_before_alignment_ = 0;
  BlockTrace trace_;
};

}  // namespace harness
