// Jigsaw-ROC reference model

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <vector>

namespace jr {

struct ModelConfig {
  int core_cols;
  int region_rows;
  int num_entries = 24;
  int num_slot_rows = 24;
};

// Chip pixel column, pixel row counted from the periphery, ToT as sent (0 when ToT is absent), the
// window offset of the hit in a frame event (0 in any other event), and ToA as sent (15 for a hit stored
// without ToA, 0 when the event carries no ToA)
struct Hit {
  int col;
  int row;
  int tot;
  int offset = 0;
  int toa = 0;
};

// ToA code of a hit stored without ToA
constexpr int kToaAbsent = 15;

struct Event {
  int tag;
  int bcid;
  bool busy, tag_unknown, matrix_reset_start, tot_present;
  bool toa_present = false;

  // Frame event of streaming mode: STREAM flag and frame length code of the event start
  bool stream = false;
  int frame_code = 0;

  // CLUSTERED flag of the event start; the hits of a clustered event are in run order
  bool clustered = false;

  bool truncated, matrix_reset_end, tag_unknown_end;
  int hit_count;
  int data_blocks;
  int last_valid_bits;
  std::vector<Hit> hits;

  // BCID is unspecified before the first BC reset after a periphery reset and for non-owner reads
  bool bcid_known = false;

  // Payload of each data block, stream bit j in payload bit j mod 64
  std::vector<uint64_t> payload;

  // Clk_480 cycles of the read release and of the event start and end in the event builder, and the BC
  // whose column broadcast carried an owner read (-1 for a read that never went to the columns)
  int64_t read_edge = 0;
  int64_t start_edge = 0;
  int64_t end_edge = 0;
  int64_t dispatch_bc = -1;
};

enum ServiceKind { kServiceRegisterRead = 0x01, kServiceMonitorWord = 0x02 };

struct ServiceWord {
  int kind;
  int index;
  uint32_t value;

  // Cycle in which the word's slot was decided (-1 where the model does not place it)
  int64_t slot_edge = -1;
};

enum ColumnCounter {
  kCounterHits = 0,
  kCounterStagingFull = 1,
  kCounterBufferFull = 2,
  kCounterTagRefused = 3,
  kCounterTagTimeout = 4,
  kCounterTruncated = 5,
  kNumColumnCounters = 6
};

class Model {
 public:
  explicit Model(const ModelConfig& config);
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  // Stimulus, in time order; edge 12 n starts BC n. Give every bit of cmd_i, idle bits included. A command
  // bit changes between edges bit_start_edge - 1 and bit_start_edge, so the edge given first samples it.
  void pixel_pulse(int col, int row, int64_t rise_sample, int64_t fall_sample);
  void cmd_bit(int64_t bit_start_edge, int bit);
  void cmd_frame(int64_t first_bit_edge, uint16_t frame);
  // A reset falls between edges from_edge - 1 and from_edge and rises between to_edge - 1 and to_edge,
  // so clk_480 first samples each change at the edge given
  void matrix_reset(int64_t from_edge, int64_t to_edge);
  void periph_reset(int64_t from_edge, int64_t to_edge);

  // Process every clk_480 edge up to and including this one
  void advance_to(int64_t edge);
  int64_t now() const;

  // Results
  std::deque<Event>& events();
  std::deque<ServiceWord>& register_reads();
  std::deque<ServiceWord>& monitor_words();
  uint64_t column_counter(int col, int counter) const;
  uint32_t reg_value(int address) const;
  bool busy() const;
  bool busy_at(int64_t edge) const;   // busy_o in a recent cycle, up to now()

  // Further predictions
  uint32_t fill_histogram(int bin) const;
  uint8_t pixel_config(int col, int row) const;
  int hit_or(int64_t bc) const;
  int hit_or_at(int64_t edge) const;  // hit_or_o in cycle edge, low from a periphery reset to BC e + 16
  bool cal_strobe(int64_t edge) const;
  bool locked() const;
  int tags_pending() const;

  // Entries and slot rows that region q of a core column holds at the start of BC bc, for the last few
  // BCs up to now() / 12; -1 outside that range
  int entries_used(int core_col, int region, int64_t bc) const;
  int slot_rows_used(int core_col, int region, int64_t bc) const;

  // Slot rows that region q shows from the start of BC bc to its end: the fill at the start of the BC, or 0
  // when a matrix reset is first sampled within the BC, as the reset clears the regions as it falls
  int slot_rows_shown(int core_col, int region, int64_t bc) const;

  // Latency in force in the periphery, which differs from register LATENCY while a write is held
  int latency_in_force() const;
  int64_t leading_edges() const;
  int64_t triggered_leading_edges() const;

  // Debugging aid: called for every output slot decided, with the cycle, the block kind (A alignment,
  // S register read, M monitor word, B event start or data, E event end, I idle), the queue level and
  // the cycle in which the block at the queue head entered the queue (-1 when it is empty)
  using SlotTrace = std::function<void(int64_t edge, char kind, int level, int64_t queued_edge)>;
  void set_slot_trace(SlotTrace trace);

  // Debugging aid: called for every clk_480 cycle out of periphery reset, with the block queue level at
  // the start of the cycle, busy_o in the cycle and the event builder stage at its end (I idle, S stream,
  // T trailer)
  using CycleTrace = std::function<void(int64_t edge, int level, bool busy, char stage)>;
  void set_cycle_trace(CycleTrace trace);

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

// ToT of a hit whose pulse ended high for this many windows, and the count at which it saturates
int tot_from_count(int count, int mode, int knee);
int saturation_count(int mode, int knee);

// Command frames as sent on cmd_i, first symbol in bits 15:8
namespace command {
uint8_t data_symbol(int value);
uint8_t trigger_symbol(int pattern);
uint16_t sync();
uint16_t noop();
uint16_t bcr();
uint16_t trigger(int pattern, int tag_base);
uint16_t read(int tag);
uint16_t cal(int mode);
std::vector<uint16_t> write_register(int address, int value);
std::vector<uint16_t> read_register(int address);
}  // namespace command

}  // namespace jr
