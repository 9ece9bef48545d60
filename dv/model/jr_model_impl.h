// Reference model internals

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <limits>
#include <queue>
#include <utility>
#include <vector>

#include "jr_model.h"
#include "jr_model_timing.h"

namespace jr {

constexpr int64_t kNever = std::numeric_limits<int64_t>::max() / 4;
constexpr int kNumTags = 64;
constexpr int kPixelsPerRegion = 16;
constexpr int kTimestampSpan = 2048;
constexpr int64_t kBusyHistoryEdges = 4096;

inline int64_t floor_div(int64_t a, int64_t b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }
inline int64_t ceil_div(int64_t a, int64_t b) { return -floor_div(-a, b); }

// Active lanes of a LANES value
inline int lane_count(int value) { return (value & 3) == 0 ? 1 : ((value & 3) == 1 ? 2 : 4); }

enum TotMode { kTotLinear = 0, kTotDualSlope = 1, kTotBinary = 2 };

// Fields that an entry stores per hit, fixed when its staging row was allocated
struct Layout {
  bool tot = true;
  bool toa = false;
  int fields() const { return (tot ? 1 : 0) + (toa ? 1 : 0); }
};

// Register addresses
enum Address {
  kRegChipId = 0x00,
  kRegLatency = 0x01,
  kRegTotCtrl = 0x02,
  kRegWindowPhase = 0x03,
  kRegLanes = 0x04,
  kRegSizeCap = 0x05,
  kRegBusyHigh = 0x06,
  kRegBusyLow = 0x07,
  kRegServiceRatio = 0x08,
  kRegTagTimeout = 0x09,
  kRegEncCtrl = 0x0A,
  kRegMonCtrl = 0x0B,
  kRegAlignPeriod = 0x0C,
  kRegHitOrMask = 0x0D,
  kRegStreamCtrl = 0x0E,
  kRegFrameLength = 0x0F,
  kRegCalDelay = 0x10,
  kRegCalPhase = 0x11,
  kRegCalWidth = 0x12,
  kRegCalAmp = 0x13,
  kRegPixcfgCol = 0x18,
  kRegPixcfgCtrl = 0x19,
  kRegPixcfgData = 0x1A,
  kRegPixcfgRdata = 0x1B,
  kRegPixcfgStatus = 0x1C,
  kRegStatus = 0x20,
  kRegCmdBadFrames = 0x21,
  kRegCmdLockLoss = 0x22,
  kRegTrigAccepted = 0x23,
  kRegTrigRefused = 0x24,
  kRegTagTimeouts = 0x25,
  kRegReadUnknown = 0x26,
  kRegReadDropped = 0x27,
  kRegEventsSent = 0x28,
  kRegTagsPending = 0x29,
  kRegRdregDropped = 0x2A,
  kRegTrigIgnored = 0x2B,
  kRegMonSel = 0x30,
  kRegMonDataLo = 0x31,
  kRegMonDataHi = 0x32,
  kRegMonClear = 0x33
};

// Matrix

struct Pulse {
  int64_t rise;
  int64_t fall;
};

struct Pixel {
  std::vector<Pulse> pulses;
  size_t pulse_head = 0;
  int count = 0;
  int saturation = 15;
  int mode = kTotLinear;
  int knee = 1;
  int row = -1;
};

enum RowState { kRowUntriggered, kRowTriggered, kRowDropExpired, kRowDropDiscard };

struct StagingRow {
  bool valid = false;
  int64_t window = 0;
  int64_t alloc_bc = 0;
  uint16_t hitmap = 0;
  std::array<uint8_t, kPixelsPerRegion> tot{};
  std::array<uint8_t, kPixelsPerRegion> toa{};
  int mode = kTotLinear;
  bool toa_enable = false;
  int measuring = 0;
  RowState state = kRowUntriggered;
  int tag = -1;
};

struct Entry {
  bool used = false;
  bool triggered = false;
  int64_t window = 0;
  uint16_t hitmap = 0;
  std::array<uint8_t, kPixelsPerRegion> tot{};
  std::array<uint8_t, kPixelsPerRegion> toa{};
  Layout layout;
  int tag = -1;
  int slot_rows = 0;
  int beats_sent = 0;
};

struct Region {
  int id = 0;
  int column = 0;
  int q = 0;
  std::array<Pixel, kPixelsPerRegion> pixels;
  std::array<int64_t, kPixelsPerRegion> next_rise;
  uint16_t measuring = 0;
  uint16_t busy = 0;
  std::array<StagingRow, timing::kStagingRows> rows;
  std::vector<Entry> entries;
  std::array<uint8_t, kNumTags> tag_holds{};
  int used_entries = 0;
  int used_slot_rows = 0;
  int64_t freed_bc = -1;
  int freed_entries = 0;
  int freed_slot_rows = 0;
  bool active = false;
  int64_t scheduled_wake = kNever;
};

struct Record {
  int q = 0;
  int64_t window = 0;
  uint16_t hitmap = 0;
  Layout layout;
  std::array<uint8_t, kPixelsPerRegion> tot{};
  std::array<uint8_t, kPixelsPerRegion> toa{};
};

struct Beat {
  int tag = 0;
  int index = 0;
  bool empty = false;
  bool region_first = false;
  bool region_final = false;
  bool last = false;
  Record record;
};

struct FifoItem {
  Beat beat;
  int64_t visible_edge;
};

// Read tags with the BC each reached the segment, the hold stage and the repeater, and whether the
// segment serves the segment above for its head tag
struct Segment {
  std::deque<std::pair<int, int64_t>> tags;
  bool hold_valid = false;
  Beat hold;
  std::deque<Beat> repeater;
  int64_t head_from_bc = 0;
  bool forwarding = false;
  int64_t forward_from_bc = 0;
};

struct Column {
  int index = 0;
  std::vector<Segment> segments;
  std::deque<FifoItem> fifo;
  int credits = timing::kColumnFifoDepth;
  std::deque<int64_t> credit_returns;
  int outstanding = 0;
  std::deque<int64_t> release_edges;
  std::array<std::vector<uint64_t>, kNumTags> pending;
  std::array<uint32_t, kNumColumnCounters> counters{};
};

struct Trigger {
  int64_t broadcast_bc;
  int64_t window;
  int tag;
  bool discard;
};

struct ConfigStep {
  int64_t bc;
  int column;
  int readback_column;
  uint8_t data;
  bool recirculate;
  bool first_of_pair;
};

struct Interval {
  int64_t from;
  int64_t to;
};

// Periphery

enum TagState { kTagFree, kTagPending, kTagReading };

struct TagEntry {
  TagState state = kTagFree;
  int64_t free_edge = 0;
  int64_t command_bc = 0;
  int64_t window = 0;
  bool bcid_known = false;
  int bcid = 0;
  bool matrix_reset = false;

  // Frame of streaming mode holding the tag: the window is its first, command_bc its last trigger
  bool stream = false;
  int frame_code = 0;
};

enum ReadKind { kReadOwner, kReadNonOwner, kReadDiscard };

struct Read {
  int tag = 0;
  ReadKind kind = kReadOwner;
  int64_t decode_edge = 0;
  int64_t command_bc = 0;
  bool bcid_known = false;
  int bcid = 0;
  bool matrix_reset_start = false;
  bool closed_by_reset = false;
  int64_t dispatch_bc = -1;
  int64_t available_edge = 0;
  bool stream = false;
  int frame_code = 0;
  int64_t frame_window = 0;
};

// Streaming mode: the frame being named, and the latched values that are in force for it
struct StreamState {
  bool active = false;
  int64_t latch_bc = -1;
  int frame_code = 1;
  bool frame_open = false;
  bool frame_accepted = false;
  int frame_tag = 0;
  int next_tag = 0;
};

// Run of a clustered event: its pixel column in the core column, its first pixel row, and the ToT and
// ToA of each pixel as the event sends them
struct Run {
  int pixel_col = 0;
  int first_row = 0;
  int length = 0;
  std::array<uint8_t, timing::kRunPixelsMax> tot{};
  std::array<uint8_t, timing::kRunPixelsMax> toa{};
};

struct Block {
  int64_t edge;
  int64_t event_serial;
  bool event_end;
};

// Item of the event builder on its way through the encoder: an event start, a region record (dropped
// ones carry their loss report) or an event end
enum ItemKind { kItemStart, kItemRecord, kItemEnd };

struct EncoderItem {
  bool valid = false;
  bool enters_input = true;
  ItemKind kind = kItemStart;
  int blocks = 0;

  // A record longer than one packer part: the blocks that its second part completes, and whether the
  // packer has taken its first part
  bool two_parts = false;
  int second_blocks = 0;
  bool first_taken = false;

  // An item of a clustered event: the blocks that each of its packer parts completes, and the parts
  // taken. An event end takes the parts of its own item before the end itself.
  std::vector<int> parts;
  size_t parts_taken = 0;
  bool silent = false;
  bool partial = false;
  bool flushed = false;
  int64_t event_serial = 0;
  int free_tag = -1;
  int loss_column = -1;
  int loss_counter = 0;
  uint32_t loss_amount = 0;
};

// Place of the packer's output buffer: a block, or the marker that ends a discard read
struct PackerOutput {
  bool marker = false;
  bool event_end = false;
  int64_t event_serial = 0;
  int free_tag = -1;
};

struct LossReport {
  int64_t edge;
  int column;
  int counter;
  uint32_t amount;
};

// A column report of the matrix on its way to the periphery
struct MatrixReport {
  int64_t bc;
  int column;
  int counter;
  uint32_t amount;
};

struct PendingService {
  int64_t ready_edge;
  size_t serial;
};

struct BitStream {
  std::vector<uint64_t> words;
  int64_t bits = 0;
  void put(uint64_t value, int width);
};

enum EvbStage { kEvbIdle, kEvbStream, kEvbTrailer };

struct EventBuilder {
  EvbStage stage = kEvbIdle;
  Read read;
  int column = 0;
  int64_t action_edge = 0;
  int64_t next_start_edge = 0;
  Event event;
  BitStream stream;
  int last_record_column = -1;
  int previous_q = -1;
  bool truncate = false;
  bool dropping = false;
  bool dropping_record = false;
  int dropped_counter = 0;
  uint32_t dropped_hits = 0;
  bool record_open = false;
  Record open_record;
  int64_t cap_bits = 0;
  int64_t hits = 0;
  int64_t serial = 0;

  // Clustered event: the open run of each pixel column of the core column being read, and the
  // reference row of each pixel column for the run records sent
  bool clustered = false;
  int run_column = -1;
  std::array<bool, timing::kPixelColsPerCoreCol> run_open{};
  std::array<Run, timing::kPixelColsPerCoreCol> open_runs{};
  std::array<int, timing::kPixelColsPerCoreCol> reference_row{};
};

enum CmdOpen { kOpenNone, kOpenWrite, kOpenRead };

struct CmdBit {
  int64_t start;
  int value;
};

struct CmdDecoder {
  uint16_t window = 0;
  int64_t bit_count = 0;
  std::array<int64_t, 16> bit_edges{};
  bool locked = false;
  int sync_count = 0;
  int64_t last_sync_bit = 0;
  int frame_bits = 0;
  int bad_run = 0;
  CmdOpen open = kOpenNone;
  int open_stage = 0;
  int open_address = 0;
  int open_data = 0;
};

struct CmdAction {
  int64_t edge;
  int kind;
  int a;
  int b;
  int64_t frame_bc;
};

struct Injection {
  int64_t from;
  int64_t to;
};

struct Model::Impl {
  explicit Impl(const ModelConfig& config);

  // Geometry
  ModelConfig config;
  int num_columns = 0;
  int regions_per_column = 0;
  int num_segments = 0;
  int pixel_cols = 0;
  int pixel_rows = 0;

  int64_t now = -1;

  // Stimulus
  std::priority_queue<std::pair<int64_t, int>, std::vector<std::pair<int64_t, int>>,
                      std::greater<std::pair<int64_t, int>>>
      wakeups;
  std::deque<CmdBit> cmd_bits;
  std::vector<Interval> matrix_resets;
  std::vector<Interval> periph_resets;
  std::vector<Interval> dead_samples;

  // Matrix state
  std::vector<Region> regions;
  std::vector<Column> columns;
  std::vector<int> active;
  std::vector<std::vector<int>> window_index;
  std::vector<int64_t> window_index_window;
  std::vector<std::vector<std::pair<int, int64_t>>> expiry_wheel;
  std::deque<Trigger> triggers;
  std::vector<std::pair<int64_t, int>> matrix_latency;
  std::vector<std::pair<int64_t, int>> matrix_tot_ctrl;
  std::vector<std::pair<int64_t, int>> matrix_phase;
  int64_t matrix_bc = -1;
  bool matrix_was_dead = false;
  bool occupancy_pointer_held = false;
  int64_t occupancy_origin = 0;
  std::vector<uint32_t> histogram;

  // Entries and slot rows of every region at the start of each of the last few BCs
  static constexpr int kFillHistory = 8;
  std::array<int64_t, kFillHistory> fill_bc{};
  std::array<std::vector<uint8_t>, kFillHistory> entry_fill;
  std::array<std::vector<uint8_t>, kFillHistory> slot_row_fill;

  // Pixel configuration (current, and as seen by the samplers three BCs later)
  std::vector<std::vector<uint8_t>> pixel_cfg;
  std::vector<std::vector<uint8_t>> pixel_view;
  std::deque<ConfigStep> config_steps;
  std::deque<ConfigStep> view_steps;
  std::vector<std::deque<int64_t>> shift_bcs;
  int64_t last_step_bc = -1;
  uint16_t pixcfg_rdata = 0;

  // Calibration
  std::vector<Injection> injections;
  std::vector<Injection> strobes;
  int64_t injection_busy_until = -1;

  // Hit-OR
  std::vector<std::pair<int64_t, int>> hit_or_ring;

  // Statistics
  int64_t leading_edge_count = 0;
  int64_t triggered_edge_count = 0;
  std::vector<std::pair<int64_t, int64_t>> window_edges;

  // Command decoder and tags
  CmdDecoder decoder;
  std::deque<CmdAction> actions;
  std::vector<CmdAction> released_writes;
  std::array<TagEntry, kNumTags> tags;
  std::vector<int64_t> bcr_zeros;

  // Streaming mode, the latency in force in the periphery, and the command BC ranges of the streams
  StreamState stream;
  int periph_latency = 500;
  std::vector<Interval> stream_ranges;

  // Read queue and event builder
  std::deque<Read> read_queue;
  int64_t read_queue_leave_edge = 0;
  int64_t read_queue_owner_edge = 0;
  std::deque<Read> evb_reads;
  int owner_places = 0;
  int non_owner_places = 0;
  EventBuilder evb;
  int64_t event_serial = 0;

  // Encoder pipeline, block queue and lanes
  EncoderItem builder_output;
  std::deque<EncoderItem> encoder_input;
  std::array<EncoderItem, timing::kEncoderStages> encoder_stages{};
  std::deque<PackerOutput> packer_output;
  int packer_pending = 0;
  int64_t packer_pending_serial = 0;
  std::deque<Block> block_queue;
  Model::SlotTrace slot_trace;
  Model::CycleTrace cycle_trace;
  bool busy_state = false;
  bool busy_out = false;
  std::deque<std::pair<int64_t, bool>> busy_changes;
  int64_t stripe_index = 0;
  int stripe_lane = 0;
  int stripe_width = 1;
  bool stripe_alignment = false;
  int64_t next_decision_edge = kNever;
  int64_t gearbox_start = kNever;
  int lanes = 4;
  int slots_since_reserved = 0;
  int stripes_since_align = 0;
  int align_period = 64;
  bool lanes_change = false;
  std::deque<std::pair<int64_t, int64_t>> event_sent;
  std::deque<int64_t> monitor_sent;
  std::deque<PendingService> service_pending;

  // Monitor words and counter updates
  bool monitor_enabled = false;
  bool monitor_offered = false;
  int64_t monitor_next_offer_edge = 0;
  int64_t monitor_free_edge = 0;
  int64_t monitor_visible_edge = 0;
  int64_t monitor_position = 0;
  int64_t monitor_offered_position = 0;
  std::vector<std::array<uint32_t, kNumColumnCounters>> counter_snapshot;
  std::vector<uint32_t> histogram_snapshot;
  std::deque<LossReport> loss_reports;
  std::deque<MatrixReport> matrix_reports;
  std::deque<std::pair<int64_t, int>> occupancy_samples;
  bool clear_pending = false;
  uint32_t mon_data_sample = 0;

  // Registers and counters
  std::array<uint16_t, 256> regs{};
  uint16_t mon_data_hi = 0;
  uint16_t cmd_bad_frames = 0;
  uint16_t cmd_lock_loss = 0;
  uint16_t trig_accepted = 0;
  uint16_t trig_refused = 0;
  uint16_t tag_timeouts = 0;
  uint16_t read_unknown = 0;
  uint16_t read_dropped = 0;
  uint16_t events_sent = 0;
  uint16_t rdreg_dropped = 0;
  uint16_t trig_ignored = 0;

  // Results
  std::deque<Event> events;
  std::deque<ServiceWord> register_reads;
  std::deque<ServiceWord> monitor_words;
  size_t register_read_serial = 0;
  size_t register_read_sent = 0;

  // Time and resets
  void step_edge(int64_t edge);
  bool periph_in_reset(int64_t edge) const;
  bool periph_sees_matrix_reset(int64_t edge) const;
  int64_t matrix_run_bc(const Interval& reset) const;
  bool matrix_dead(int64_t bc, int64_t seen_edge = kNever) const;
  bool periph_holds_matrix(int64_t bc, int64_t seen_edge) const;
  bool sampler_dead(int64_t bc) const;
  bool matrix_in_reset(int64_t bc) const;
  bool occupancy_cleared(int64_t bc) const;
  bool columns_sample_in_matrix_reset(int64_t bc) const;
  bool window_in_reset(int64_t window, int64_t edge) const;
  void begin_periph_reset(int64_t edge);
  void end_periph_reset(int64_t edge);
  void begin_matrix_reset(int64_t edge);
  void see_matrix_reset(int64_t edge);
  void clear_matrix();

  // Registers
  void reset_registers();
  void reset_matrix_config(int64_t bc);
  void write_register(int address, int value, int64_t edge);
  uint32_t read_register(int address, int64_t edge, bool side_effects);
  int matrix_value(const std::vector<std::pair<int64_t, int>>& history, int64_t bc) const;
  void set_matrix_value(std::vector<std::pair<int64_t, int>>& history, int64_t bc, int value);
  int latency_at(int64_t bc) const { return matrix_value(matrix_latency, bc); }
  void count(int column, int counter, uint32_t amount);
  void report_loss(int column, int counter, uint32_t amount, int64_t edge);
  void capture_reports(int64_t bc);
  void apply_loss_reports(int64_t edge);
  void start_bc(int64_t edge);

  // Commands
  void decode_bit(const CmdBit& bit);
  void decode_frame(uint16_t frame, int64_t first_edge);
  void bad_frame();
  void schedule(int64_t edge, int kind, int a, int b, int64_t frame_bc);
  void run_action(const CmdAction& action);
  void accept_triggers(int pattern, int base, int64_t frame_bc, int64_t edge);
  void read_request(int tag, int64_t edge);
  void bc_reset(int64_t frame_bc);
  void add_trigger(const Trigger& trigger);
  bool in_stream(int64_t command_bc) const;
  void stream_step(int64_t edge);
  bool stream_in_effect(int64_t bc) const;
  void queue_frame_read(int64_t edge);
  void take_frame_tag(int64_t window, int64_t edge);
  void calibrate(int mode, int64_t frame_bc, int64_t edge);
  void queue_config_steps(int value, int64_t edge);
  bool bcid_of(int64_t window, int& bcid) const;

  // Matrix
  void matrix_step(int64_t bc);
  void activate(int region_id);
  void wake_at(int region_id, int64_t bc);
  void trigger_match(const Trigger& trigger, int64_t bc);
  void expire_entries(Region& region, int64_t bc, bool rescan);
  void region_step(Region& region, int64_t bc);
  bool region_idle(const Region& region, int64_t bc) const;
  uint32_t window_samples(Region& region, int pixel, int64_t low, int64_t bc);
  void free_entry(Region& region, Entry& entry, int64_t bc);
  void set_pending(Region& region, int tag, bool value);
  void apply_config_step(const ConfigStep& step, std::vector<std::vector<uint8_t>>& store, bool capture);
  void sample_occupancy(int64_t bc);
  void record_fill(int64_t bc);
  int region_fill(int column, int q, int64_t bc, bool slot_rows) const;
  void reschedule_expiry(int64_t bc);
  int pixel_config_view(int pixel_col, int pixel_row) const;

  // Columns
  void column_step(Column& column, int64_t bc);
  int lowest_pending(const Column& column, int tag, int low, int high) const;
  Entry* triggered_entry(Region& region, int tag);
  bool region_ready(Region& region, int tag);
  Beat drain(Region& region, int tag, int64_t bc);
  void dispatch_reads(int64_t edge);

  // Event builder and output
  void periph_edge(int64_t edge);
  void move_non_owner_reads(int64_t edge);
  void timeouts(int64_t edge);
  bool packer_edge(int64_t edge);
  void evb_edge(int64_t edge);
  void evb_start(const Read& read, int64_t edge);
  void evb_stream(int64_t edge);
  void evb_take(const Beat& beat, int64_t edge);
  void evb_finish(int64_t edge);
  int region_code_bits(int step) const;
  int offset_bits() const;
  int64_t record_bits(const Record& record, int column) const;
  void encode_head(const Record& record, int column);
  void encode_fields(const Record& record);
  std::vector<Run> update_runs(const Record& record, int column, bool column_last);
  std::vector<Run> end_open_runs();
  int64_t run_bits(const Run& run, int column, const std::array<int, timing::kPixelColsPerCoreCol>& reference,
                   int last_column) const;
  void encode_run(const Run& run, int column);
  EncoderItem cluster_item(const std::vector<Run>& runs, int column, ItemKind kind);
  void evb_take_clustered(const Beat& beat);
  void make_item(EncoderItem item);
  void hold_beat();
  void clear_encoder();
  void output_edge(int64_t edge);
  void decide_slot(int64_t edge);
  int64_t gearbox_block_start(int64_t stripe) const;
  int64_t last_byte_edge() const;
  bool service_ready(int64_t edge) const;
  void send_service(int64_t edge);
  void offer_monitor_word(int64_t edge);
  void fill_monitor_word(int64_t position, int64_t edge);
  void update_busy();
  void close_reads_for_matrix_reset(int64_t edge);
};

}  // namespace jr
