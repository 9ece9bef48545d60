// Reference model of the chip

#include "jr_model.h"

#include <algorithm>
#include <stdexcept>

#include "jr_model_impl.h"

namespace jr {

namespace {

struct RegisterField {
  int address;
  uint16_t mask;
  uint16_t reset;
};

// Stored read-write registers
const RegisterField kStoredRegisters[] = {
    {kRegLatency, 0x03FF, 500},     {kRegTotCtrl, 0x01F3, 0x0080},   {kRegWindowPhase, 0x000F, 0},
    {kRegLanes, 0x0003, 2},         {kRegSizeCap, 0x0FFF, 256},      {kRegBusyHigh, 0x00FF, 48},
    {kRegBusyLow, 0x00FF, 16},      {kRegServiceRatio, 0x00FF, 16},  {kRegTagTimeout, 0xFFFF, 4000},
    {kRegEncCtrl, 0x0003, 0},       {kRegMonCtrl, 0x0001, 0},        {kRegAlignPeriod, 0x00FF, 64},
    {kRegHitOrMask, 0x000F, 0x000F}, {kRegStreamCtrl, 0x0001, 0},    {kRegFrameLength, 0x0003, 1},
    {kRegCalDelay, 0x03FF, 0},      {kRegCalPhase, 0x000F, 0},
    {kRegCalWidth, 0x00FF, 4},      {kRegCalAmp, 0x03FF, 0},         {kRegPixcfgCol, 0x803F, 0},
    {kRegPixcfgCtrl, 0x0001, 0},    {kRegMonSel, 0x073F, 0},
};

constexpr uint16_t kChipId = 0x4A52;

}  // namespace

Model::Impl::Impl(const ModelConfig& model_config) : config(model_config) {
  if (config.core_cols < 1 || config.core_cols > 64 || config.region_rows < 1 || config.num_entries < 1 ||
      config.num_slot_rows < 0) {
    throw std::invalid_argument("jr::Model: bad matrix size");
  }
  num_columns = config.core_cols;
  regions_per_column = 2 * config.region_rows;
  num_segments = (config.region_rows + timing::kSegmentRegionRows - 1) / timing::kSegmentRegionRows;
  if (num_segments > 8) throw std::invalid_argument("jr::Model: too many segments");
  pixel_cols = 8 * num_columns;
  pixel_rows = 4 * config.region_rows;

  // Regions and columns
  regions.resize(static_cast<size_t>(num_columns) * regions_per_column);
  for (int column = 0; column < num_columns; ++column) {
    for (int q = 0; q < regions_per_column; ++q) {
      Region& region = regions[column * regions_per_column + q];
      region.id = column * regions_per_column + q;
      region.column = column;
      region.q = q;
      region.entries.resize(config.num_entries);
      region.next_rise.fill(kNever);
    }
  }
  columns.resize(num_columns);
  for (int column = 0; column < num_columns; ++column) {
    columns[column].index = column;
    columns[column].segments.resize(num_segments);
    for (auto& words : columns[column].pending) words.assign((regions_per_column + 63) / 64, 0);
  }

  window_index.resize(kTimestampSpan);
  window_index_window.assign(kTimestampSpan, -kNever);
  expiry_wheel.resize(kTimestampSpan);
  window_edges.assign(kTimestampSpan, {-kNever, 0});
  hit_or_ring.assign(4096, {-kNever, 0});
  histogram.assign(config.num_entries + 1, 0);
  pixel_cfg.assign(pixel_cols, std::vector<uint8_t>(pixel_rows, 0));
  pixel_view = pixel_cfg;
  shift_bcs.resize(num_columns);
  counter_snapshot.assign(num_columns, {});
  histogram_snapshot = histogram;

  reset_registers();
  reset_matrix_config(0);
  end_periph_reset(0);
}

// Registers

void Model::Impl::reset_registers() {
  regs.fill(0);
  for (const RegisterField& field : kStoredRegisters) regs[field.address] = field.reset;
  mon_data_hi = 0;
  periph_latency = regs[kRegLatency];
  monitor_enabled = false;
}

// Give the matrix's copy of LATENCY, TOT_CTRL and WINDOW_PHASE the reset values from this BC on. The
// phase history is kept by window, and a phase that the copy takes in BC x samples windows x - 2 on.
void Model::Impl::reset_matrix_config(int64_t bc) {
  int64_t window = bc - timing::kRegisterToMatrixBcs + timing::kWindowPhaseFirstWindow;
  for (const RegisterField& field : kStoredRegisters) {
    if (field.address == kRegLatency) set_matrix_value(matrix_latency, bc, field.reset);
    if (field.address == kRegTotCtrl) set_matrix_value(matrix_tot_ctrl, bc, field.reset);
    if (field.address == kRegWindowPhase) set_matrix_value(matrix_phase, window, field.reset);
  }
}

int Model::Impl::matrix_value(const std::vector<std::pair<int64_t, int>>& history, int64_t bc) const {
  int value = history.front().second;
  for (const auto& change : history) {
    if (change.first > bc) break;
    value = change.second;
  }
  return value;
}

void Model::Impl::set_matrix_value(std::vector<std::pair<int64_t, int>>& history, int64_t bc, int value) {
  while (!history.empty() && history.back().first >= bc) history.pop_back();
  history.push_back({bc, value});
  while (history.size() > 2 && history[1].first <= matrix_bc - 2 * timing::kWindowLag) history.erase(history.begin());
}

void Model::Impl::count(int column, int counter, uint32_t amount) {
  matrix_reports.push_back({matrix_bc + timing::kReportCaptureBcs, column, counter, amount});
}

// Count the column reports and occupancy samples that the periphery captures in this BC
void Model::Impl::capture_reports(int64_t bc) {
  bool in_reset = periph_in_reset(timing::kEdgesPerBc * bc + timing::kReportCapturePhase);
  bool cleared = occupancy_cleared(bc);

  // A matrix reset clears the reports still on their way to the periphery, like the samples, and a
  // periphery reset every report of the BCs before the matrix saw it
  while (!matrix_reports.empty() && matrix_reports.front().bc <= bc) {
    const MatrixReport& report = matrix_reports.front();
    bool before_reset = false;
    for (const Interval& reset : periph_resets) {
      int64_t seen_bc = ceil_div(reset.from, timing::kEdgesPerBc) + timing::kPeriphResetSeenBcs;
      if (reset.from <= timing::kEdgesPerBc * bc && report.bc - timing::kReportCaptureBcs < seen_bc) before_reset = true;
    }
    if (!in_reset && !cleared && !before_reset) columns[report.column].counters[report.counter] += report.amount;
    matrix_reports.pop_front();
  }
  while (!occupancy_samples.empty() && occupancy_samples.front().first <= bc) {
    if (!in_reset) ++histogram[cleared ? 0 : occupancy_samples.front().second];
    occupancy_samples.pop_front();
  }
}

void Model::Impl::report_loss(int column, int counter, uint32_t amount, int64_t edge) {
  loss_reports.push_back({edge, column, counter, amount});
}

// Column j takes the periphery's loss reports in its own phase, at least two cycles after they were made
void Model::Impl::apply_loss_reports(int64_t edge) {
  int phase = static_cast<int>(edge % timing::kEdgesPerBc) - timing::kPeripheryReportFirstPhase;
  if (phase < 0 || phase >= timing::kPeripheryReportPhases) return;
  for (auto report = loss_reports.begin(); report != loss_reports.end();) {
    if (report->edge + timing::kPeripheryReportMinEdges > edge) break;
    if (report->column % timing::kPeripheryReportPhases != phase) {
      ++report;
      continue;
    }
    columns[report->column].counters[report->counter] += report->amount;
    report = loss_reports.erase(report);
  }
}

void Model::Impl::write_register(int address, int value, int64_t edge) {
  int64_t matrix_from = edge / timing::kEdgesPerBc + timing::kRegisterToMatrixBcs;
  switch (address) {
    case kRegPixcfgData:
      queue_config_steps(value & 0xFFFF, edge);
      return;
    case kRegMonClear:
      if (value & 1) clear_pending = true;
      return;
    default:
      break;
  }
  const RegisterField* field = nullptr;
  for (const RegisterField& candidate : kStoredRegisters) {
    if (candidate.address == address) field = &candidate;
  }
  if (!field) return;
  int stored = value & field->mask;
  if (address == kRegLatency) stored = std::max(stored, 16);
  if (address == kRegWindowPhase || address == kRegCalPhase) stored = std::min(stored, 11);
  int previous = regs[address];
  regs[address] = static_cast<uint16_t>(stored);

  switch (address) {
    case kRegLatency:
      // Hold the value while streaming is selected or in effect; the next entry write latches it
      if (!(regs[kRegStreamCtrl] & 1) && !stream.active) {
        periph_latency = stored;
        set_matrix_value(matrix_latency, matrix_from, stored);
      }
      break;
    case kRegStreamCtrl:
      // Latch LATENCY and FRAME_LENGTH on an entry write
      if ((stored & 1) && !(previous & 1) && !stream.active) {
        periph_latency = regs[kRegLatency];
        stream.frame_code = regs[kRegFrameLength] & 3;
        stream.latch_bc = edge / timing::kEdgesPerBc;
        set_matrix_value(matrix_latency, matrix_from, periph_latency);
      }
      break;
    case kRegTotCtrl:
      set_matrix_value(matrix_tot_ctrl, matrix_from, stored);
      break;
    case kRegWindowPhase:
      set_matrix_value(matrix_phase, edge / timing::kEdgesPerBc + timing::kWindowPhaseFirstWindow, stored);
      break;
    case kRegLanes:
      // Any write that changes the value restarts the stripes, from code 2 to 3 too (Writes during traffic)
      if (stored != previous) lanes_change = true;
      break;
    case kRegMonCtrl:
      if ((stored & 1) && !monitor_enabled) {
        monitor_position = 0;
        int64_t next_bc = edge / timing::kEdgesPerBc + 1;
        monitor_next_offer_edge = std::max(monitor_next_offer_edge, timing::kEdgesPerBc * next_bc);
      }
      monitor_enabled = stored & 1;
      break;
    default:
      break;
  }
}

uint32_t Model::Impl::read_register(int address, int64_t edge, bool side_effects) {
  switch (address) {
    case kRegChipId:
      return kChipId;
    case kRegPixcfgRdata:
      return pixcfg_rdata;
    case kRegPixcfgStatus:
      return config_steps.empty() ? 0 : 1;
    case kRegStatus:
      return (decoder.locked ? 1u : 0u) | (busy_out ? 2u : 0u) | (periph_sees_matrix_reset(edge) ? 4u : 0u) |
             (stream_in_effect(edge / timing::kEdgesPerBc) ? 8u : 0u);
    case kRegCmdBadFrames:
      return cmd_bad_frames;
    case kRegCmdLockLoss:
      return cmd_lock_loss;
    case kRegTrigAccepted:
      return trig_accepted;
    case kRegTrigRefused:
      return trig_refused;
    case kRegTagTimeouts:
      return tag_timeouts;
    case kRegReadUnknown:
      return read_unknown;
    case kRegReadDropped:
      return read_dropped;
    case kRegEventsSent:
      return events_sent;
    case kRegRdregDropped:
      return rdreg_dropped;
    case kRegTrigIgnored:
      return trig_ignored;
    case kRegTagsPending: {
      uint32_t total = 0;
      for (const TagEntry& entry : tags) total += entry.state != kTagFree ? 1 : 0;
      return total;
    }
    case kRegMonDataLo:
      if (side_effects) mon_data_hi = static_cast<uint16_t>(mon_data_sample >> 16);
      return mon_data_sample & 0xFFFF;
    case kRegMonDataHi:
      return mon_data_hi;
    default:
      break;
  }
  for (const RegisterField& field : kStoredRegisters) {
    if (field.address == address) return regs[address];
  }
  return 0;
}

// Resets

bool Model::Impl::periph_in_reset(int64_t edge) const {
  for (const Interval& reset : periph_resets) {
    if (edge >= reset.from && edge < reset.to + timing::kPeriphResetSyncEdges) return true;
  }
  return false;
}

// BC from which the matrix runs again after a matrix reset, m + 1 for the BC m that starts at the
// clk_bx edge that first samples the rise
int64_t Model::Impl::matrix_run_bc(const Interval& reset) const {
  return ceil_div(reset.to, timing::kEdgesPerBc) + timing::kMatrixResetRunBcs;
}

bool Model::Impl::periph_sees_matrix_reset(int64_t edge) const {
  for (const Interval& reset : matrix_resets) {
    int64_t seen_from = reset.from + timing::kMatrixResetSeenEdges;
    int64_t seen_to = timing::kEdgesPerBc * matrix_run_bc(reset) + timing::kMatrixStateSyncEdges;
    if (edge >= seen_from && edge < seen_to) return true;
  }
  return false;
}

// A trigger decoded after a reset began names a window that the reset may have cut when the window
// comes before the flag window the specification gives for that reset
bool Model::Impl::window_in_reset(int64_t window, int64_t edge) const {
  for (const Interval& reset : matrix_resets) {
    int64_t flag_until = ceil_div(reset.to, timing::kEdgesPerBc) + timing::kMatrixResetFlagWindow;
    if (reset.from <= edge && window < flag_until) return true;
  }
  for (const Interval& reset : periph_resets) {
    int64_t flag_until = floor_div(reset.to, timing::kEdgesPerBc) + timing::kPeriphResetFlagWindow;
    if (reset.from <= edge && window < flag_until) return true;
  }
  return false;
}

// A reset that begins after seen_edge is ignored, so that a decision sampled at
// seen_edge does not foresee it
bool Model::Impl::matrix_dead(int64_t bc, int64_t seen_edge) const {
  for (const Interval& reset : matrix_resets) {
    if (reset.from <= seen_edge && bc >= floor_div(reset.from, timing::kEdgesPerBc) && bc < matrix_run_bc(reset)) {
      return true;
    }
  }
  return periph_holds_matrix(bc, seen_edge);
}

// The matrix sees the periphery in reset in this BC, so no read is issued for its broadcast
bool Model::Impl::periph_holds_matrix(int64_t bc, int64_t seen_edge) const {
  for (const Interval& reset : periph_resets) {
    int64_t from_bc = ceil_div(reset.from, timing::kEdgesPerBc) + timing::kPeriphResetSeenBcs;
    int64_t end_bc = floor_div(reset.to, timing::kEdgesPerBc) + timing::kPeriphResetMatrixRunBcs;
    if (reset.from <= seen_edge && bc >= from_bc && bc < end_bc) return true;
  }
  return false;
}

bool Model::Impl::matrix_in_reset(int64_t bc) const {
  for (const Interval& reset : matrix_resets) {
    if (bc >= floor_div(reset.from, timing::kEdgesPerBc) && bc < matrix_run_bc(reset)) return true;
  }
  return false;
}

// The columns sample the occupancy again before the matrix records after a periphery reset
bool Model::Impl::sampler_dead(int64_t bc) const {
  if (matrix_in_reset(bc)) return true;
  for (const Interval& reset : periph_resets) {
    int64_t end_bc = floor_div(reset.to, timing::kEdgesPerBc) + timing::kPeriphResetSamplerRunBcs;
    if (bc >= floor_div(reset.from, timing::kEdgesPerBc) && bc < end_bc) return true;
  }
  return false;
}

// A matrix reset clears the column's sample register, so every sample captured at or after edge a, up
// to BC m + 1, is 0
bool Model::Impl::occupancy_cleared(int64_t bc) const {
  for (const Interval& reset : matrix_resets) {
    if (reset.from <= timing::kEdgesPerBc * bc + timing::kOccupancyCaptureEdge && bc <= matrix_run_bc(reset)) {
      return true;
    }
  }
  return false;
}

// The columns keep sampling through a matrix reset, and find every region empty
bool Model::Impl::columns_sample_in_matrix_reset(int64_t bc) const {
  for (const Interval& reset : periph_resets) {
    int64_t end_bc = floor_div(reset.to, timing::kEdgesPerBc) + timing::kPeriphResetSamplerRunBcs;
    if (bc >= floor_div(reset.from, timing::kEdgesPerBc) && bc < end_bc) return false;
  }
  return true;
}

void Model::Impl::begin_matrix_reset(int64_t edge) {
  // Lose the beats not written into their FIFO before this edge, the first to sample the fall
  for (Column& column : columns) {
    while (!column.fifo.empty() && column.fifo.back().visible_edge >= edge) column.fifo.pop_back();
  }

  // Clear the pixel configuration, which a periphery reset keeps (Pixel configuration)
  for (auto& bits : pixel_cfg) std::fill(bits.begin(), bits.end(), 0);
  for (auto& bits : pixel_view) std::fill(bits.begin(), bits.end(), 0);
  pixcfg_rdata = 0;
}

// The periphery sees the matrix in reset from this cycle
void Model::Impl::see_matrix_reset(int64_t edge) {
  close_reads_for_matrix_reset(edge);

  // Drop the column reports still on their way to the periphery
  matrix_reports.clear();
}

void Model::Impl::begin_periph_reset(int64_t edge) {
  // Drop events, monitor words and register reads that have not left the lanes
  size_t unsent = 0;
  for (const auto& sent : event_sent) unsent += sent.second + timing::kGearboxToLaneEdges >= edge ? 1 : 0;
  for (; unsent > 0 && !events.empty(); --unsent) events.pop_back();
  event_sent.clear();
  size_t unsent_words = 0;
  for (int64_t last_byte : monitor_sent) unsent_words += last_byte + timing::kGearboxToLaneEdges >= edge ? 1 : 0;
  for (; unsent_words > 0 && !monitor_words.empty(); --unsent_words) monitor_words.pop_back();
  monitor_sent.clear();
  size_t unsent_reads = register_read_serial - register_read_sent;
  for (; unsent_reads > 0 && !register_reads.empty(); --unsent_reads) register_reads.pop_back();
  register_read_serial = register_read_sent = 0;
  service_pending.clear();

  // Clear the periphery
  decoder = CmdDecoder{};
  actions.clear();
  tags.fill(TagEntry{});
  bcr_zeros.clear();
  stream = StreamState{};
  stream_ranges.clear();
  read_queue.clear();
  read_queue_leave_edge = 0;
  read_queue_owner_edge = 0;
  evb_reads.clear();
  owner_places = non_owner_places = 0;
  evb = EventBuilder{};
  clear_encoder();
  block_queue.clear();
  busy_state = busy_out = false;
  next_decision_edge = kNever;
  // Triggers already in the column delay line still reach the regions while the matrix runs
  int64_t last_run_bc = ceil_div(edge, timing::kEdgesPerBc) + timing::kPeriphResetSeenBcs - 1;
  while (!triggers.empty() && triggers.back().broadcast_bc > last_run_bc) triggers.pop_back();

  // Finish the configuration step of the BC in which the reset falls, and drop the later ones
  int64_t fall_bc = ceil_div(edge, timing::kEdgesPerBc) - 1;
  while (!config_steps.empty() && config_steps.back().bc > fall_bc) config_steps.pop_back();
  while (!view_steps.empty() && view_steps.back().bc > fall_bc) view_steps.pop_back();
  last_step_bc = -1;
  injections.erase(std::remove_if(injections.begin(), injections.end(),
                                  [edge](const Injection& injection) { return injection.from >= edge; }),
                   injections.end());
  strobes.erase(std::remove_if(strobes.begin(), strobes.end(),
                               [edge](const Injection& strobe) { return strobe.from >= edge; }),
                strobes.end());
  injection_busy_until = -1;
  reset_registers();

  // The matrix keeps its copy of the configuration registers until it sees the periphery in reset
  reset_matrix_config(last_run_bc + 1);

  cmd_bad_frames = cmd_lock_loss = trig_accepted = trig_refused = 0;
  tag_timeouts = read_unknown = read_dropped = events_sent = rdreg_dropped = trig_ignored = 0;
  for (Column& column : columns) {
    column.counters.fill(0);
    column.fifo.clear();
  }
  std::fill(histogram.begin(), histogram.end(), 0);
  loss_reports.clear();
  matrix_reports.clear();
  occupancy_samples.clear();
  clear_pending = false;
  mon_data_sample = 0;
  monitor_offered = false;
  monitor_next_offer_edge = 0;
  monitor_free_edge = 0;
  monitor_visible_edge = 0;
  monitor_position = 0;
}

void Model::Impl::end_periph_reset(int64_t edge) {
  next_decision_edge = edge + timing::kFirstStripeEdges;
  gearbox_start = kNever;
  stripe_index = 0;
  stripe_lane = 0;
  lanes = lane_count(regs[kRegLanes]);
  lanes_change = false;
  slots_since_reserved = 0;
  stripes_since_align = 0;
}

// Time

void Model::Impl::step_edge(int64_t edge) {
  now = edge;

  // Close the BC for the monitor, then run the matrix BC that ends at this edge
  if (edge % timing::kEdgesPerBc == 0) {
    start_bc(edge);
    matrix_step(edge / timing::kEdgesPerBc - 1);
    capture_reports(edge / timing::kEdgesPerBc);
  }

  // Resets sampled first at this edge also flush what the matrix BC just wrote
  for (const Interval& reset : matrix_resets) {
    if (reset.from == edge) begin_matrix_reset(edge);
    if (reset.from + timing::kMatrixResetSeenEdges == edge) see_matrix_reset(edge);
  }
  for (const Interval& reset : periph_resets) {
    if (reset.from == edge) begin_periph_reset(edge);
    if (reset.to + timing::kPeriphResetSyncEdges == edge) end_periph_reset(edge);
  }

  // Decode the command bits sampled by this edge
  while (!cmd_bits.empty() && cmd_bits.front().start + timing::kEdgesPerBit <= edge) {
    CmdBit bit = cmd_bits.front();
    cmd_bits.pop_front();
    if (periph_in_reset(bit.start + 1)) continue;
    decode_bit(bit);
  }

  int level = static_cast<int>(block_queue.size());
  periph_edge(edge);
  if (cycle_trace && !periph_in_reset(edge)) {
    static const char stages[] = {'I', 'S', 'T'};
    cycle_trace(edge, level, busy_out, stages[evb.stage]);
  }

  // Keep the busy_o changes of the last few thousand cycles
  if (busy_changes.empty() || busy_changes.back().second != busy_out) busy_changes.push_back({edge, busy_out});
  while (busy_changes.size() > 1 && busy_changes[1].first < edge - kBusyHistoryEdges) busy_changes.pop_front();

  // Keep a matrix reset as long as a trigger can still name a BC before its end
  auto old = [edge](const Interval& reset) { return reset.to + 2 * kTimestampSpan * timing::kEdgesPerBc < edge; };
  if (!matrix_resets.empty() && old(matrix_resets.front())) matrix_resets.erase(matrix_resets.begin());
  if (!periph_resets.empty() && old(periph_resets.front())) periph_resets.erase(periph_resets.begin());
}

// Counter values at the end of a BC, and MON_CLEAR, which acts at the next BC start
void Model::Impl::start_bc(int64_t edge) {
  if (periph_in_reset(edge)) return;
  for (int column = 0; column < num_columns; ++column) counter_snapshot[column] = columns[column].counters;
  histogram_snapshot = histogram;
  if (!clear_pending) return;
  for (Column& column : columns) column.counters.fill(0);
  std::fill(histogram.begin(), histogram.end(), 0);
  clear_pending = false;
}

void Model::Impl::periph_edge(int64_t edge) {
  busy_out = busy_state;
  if (periph_in_reset(edge)) return;
  update_busy();
  int phase = static_cast<int>(edge % timing::kEdgesPerBc);

  apply_loss_reports(edge);
  if (phase == timing::kTimeoutPhase) timeouts(edge);
  offer_monitor_word(edge);
  while (!actions.empty() && actions.front().edge <= edge) {
    CmdAction action = actions.front();
    actions.pop_front();
    run_action(action);
  }
  if (phase == timing::kStreamPhase) stream_step(edge);
  if (phase == timing::kMonDataSamplePhase) {
    int column = regs[kRegMonSel] & 0x3F;
    int counter = (regs[kRegMonSel] >> 8) & 7;
    bool valid = column < num_columns && counter < kNumColumnCounters;
    mon_data_sample = valid ? columns[column].counters[counter] : 0;
  }

  move_non_owner_reads(edge);
  if (phase == timing::kReadDispatchPhase) {
    dispatch_reads(edge);
    move_non_owner_reads(edge);
  }
  evb_edge(edge);
  output_edge(edge);
  while (!event_sent.empty() && event_sent.front().second < edge) event_sent.pop_front();
  while (!monitor_sent.empty() && monitor_sent.front() < edge) monitor_sent.pop_front();

  // The periphery uses a written value from the cycle after the write is released
  for (const CmdAction& write : released_writes) write_register(write.a, write.b, write.edge);
  released_writes.clear();
}

// Public interface

Model::Model(const ModelConfig& config) : impl_(std::make_unique<Impl>(config)) {}
Model::~Model() = default;

void Model::pixel_pulse(int col, int row, int64_t rise_sample, int64_t fall_sample) {
  Impl& m = *impl_;
  if (col < 0 || col >= m.pixel_cols || row < 0 || row >= m.pixel_rows || fall_sample <= rise_sample) return;
  int q = (row / 4) * 2 + (col % 8) / 4;
  int region_id = (col / 8) * m.regions_per_column + q;
  Pixel& px = m.regions[region_id].pixels[(row % 4) * 4 + col % 4];

  // Keep the pulses sorted and merge overlapping ones
  Pulse pulse{rise_sample, fall_sample};
  auto position = std::upper_bound(px.pulses.begin() + static_cast<std::ptrdiff_t>(px.pulse_head), px.pulses.end(),
                                   pulse, [](const Pulse& a, const Pulse& b) { return a.rise < b.rise; });
  position = px.pulses.insert(position, pulse);
  size_t index = static_cast<size_t>(position - px.pulses.begin());
  if (index > px.pulse_head && px.pulses[index - 1].fall >= pulse.rise) {
    px.pulses[index - 1].fall = std::max(px.pulses[index - 1].fall, pulse.fall);
    px.pulses.erase(px.pulses.begin() + static_cast<std::ptrdiff_t>(index));
    --index;
  }
  while (index + 1 < px.pulses.size() && px.pulses[index + 1].rise <= px.pulses[index].fall) {
    px.pulses[index].fall = std::max(px.pulses[index].fall, px.pulses[index + 1].fall);
    px.pulses.erase(px.pulses.begin() + static_cast<std::ptrdiff_t>(index + 1));
  }

  Region& region = m.regions[region_id];
  int pixel = (row % 4) * 4 + col % 4;
  region.next_rise[pixel] = px.pulses[px.pulse_head].rise;
  m.wake_at(region_id, floor_div(rise_sample - 22, timing::kEdgesPerBc) + timing::kWindowLag);
}

void Model::cmd_bit(int64_t bit_start_edge, int bit) {
  auto& bits = impl_->cmd_bits;
  CmdBit entry{bit_start_edge, bit & 1};
  if (bits.empty() || bits.back().start <= bit_start_edge) {
    bits.push_back(entry);
    return;
  }
  auto position = std::upper_bound(bits.begin(), bits.end(), entry,
                                   [](const CmdBit& a, const CmdBit& b) { return a.start < b.start; });
  bits.insert(position, entry);
}

void Model::cmd_frame(int64_t first_bit_edge, uint16_t frame) {
  for (int bit = 0; bit < timing::kBitsPerFrame; ++bit) {
    cmd_bit(first_bit_edge + timing::kEdgesPerBit * bit, (frame >> (15 - bit)) & 1);
  }
}

void Model::matrix_reset(int64_t from_edge, int64_t to_edge) {
  Impl& m = *impl_;
  m.matrix_resets.push_back({from_edge, to_edge});
  int64_t end_bc = m.matrix_run_bc(m.matrix_resets.back());
  int64_t first_dead = std::min<int64_t>(from_edge, timing::kEdgesPerBc * (end_bc - timing::kWindowLag) - 1);
  m.dead_samples.push_back({first_dead, timing::kEdgesPerBc * end_bc + timing::kMatrixResetFirstSample});
}

void Model::periph_reset(int64_t from_edge, int64_t to_edge) {
  Impl& m = *impl_;
  m.periph_resets.push_back({from_edge, to_edge});
  int64_t record_from = floor_div(to_edge, timing::kEdgesPerBc) + timing::kPeriphResetRecordWindow;
  m.dead_samples.push_back({from_edge, timing::kEdgesPerBc * record_from});
}

void Model::advance_to(int64_t edge) {
  for (int64_t next = impl_->now + 1; next <= edge; ++next) impl_->step_edge(next);
}

int64_t Model::now() const { return impl_->now; }
std::deque<Event>& Model::events() { return impl_->events; }
std::deque<ServiceWord>& Model::register_reads() { return impl_->register_reads; }
std::deque<ServiceWord>& Model::monitor_words() { return impl_->monitor_words; }

uint64_t Model::column_counter(int col, int counter) const {
  if (col < 0 || col >= impl_->num_columns || counter < 0 || counter >= kNumColumnCounters) return 0;
  return impl_->columns[col].counters[counter];
}

uint32_t Model::reg_value(int address) const { return impl_->read_register(address, impl_->now, false); }
bool Model::busy() const { return impl_->busy_out; }

bool Model::busy_at(int64_t edge) const {
  const auto& changes = impl_->busy_changes;
  auto later = [](int64_t value, const std::pair<int64_t, bool>& change) { return value < change.first; };
  auto after = std::upper_bound(changes.begin(), changes.end(), edge, later);
  return after == changes.begin() ? false : std::prev(after)->second;
}
void Model::set_slot_trace(SlotTrace trace) { impl_->slot_trace = std::move(trace); }
void Model::set_cycle_trace(CycleTrace trace) { impl_->cycle_trace = std::move(trace); }

uint32_t Model::fill_histogram(int bin) const {
  if (bin < 0 || bin >= static_cast<int>(impl_->histogram.size())) return 0;
  return impl_->histogram[bin];
}

uint8_t Model::pixel_config(int col, int row) const {
  if (col < 0 || col >= impl_->pixel_cols || row < 0 || row >= impl_->pixel_rows) return 0;
  return impl_->pixel_cfg[col][row];
}

int Model::hit_or(int64_t bc) const {
  const auto& slot = impl_->hit_or_ring[bc & (impl_->hit_or_ring.size() - 1)];
  return slot.first == bc ? slot.second : 0;
}

// A periphery reset holds the hit-OR lines low from the edge that first samples its fall until the BC in
// which the lines of window e + 10, the first that the matrix records again, are driven
int Model::hit_or_at(int64_t edge) const {
  for (const Interval& reset : impl_->periph_resets) {
    int64_t first_bc = floor_div(reset.to, timing::kEdgesPerBc) + timing::kPeriphResetRecordWindow + timing::kHitOrDelayBcs;
    if (edge >= reset.from && edge < timing::kEdgesPerBc * first_bc) return 0;
  }
  return hit_or(floor_div(edge, timing::kEdgesPerBc));
}

bool Model::locked() const { return impl_->decoder.locked; }

bool Model::cal_strobe(int64_t edge) const {
  for (const Injection& strobe : impl_->strobes) {
    if (edge >= strobe.from && edge < strobe.to) return true;
  }
  return false;
}

int Model::tags_pending() const {
  return static_cast<int>(impl_->read_register(kRegTagsPending, impl_->now, false));
}

int Model::entries_used(int core_col, int region, int64_t bc) const {
  return impl_->region_fill(core_col, region, bc, false);
}

int Model::slot_rows_used(int core_col, int region, int64_t bc) const {
  return impl_->region_fill(core_col, region, bc, true);
}

int Model::slot_rows_shown(int core_col, int region, int64_t bc) const {
  for (const Interval& reset : impl_->matrix_resets) {
    if (floor_div(reset.from, timing::kEdgesPerBc) == bc) return 0;
  }
  return impl_->region_fill(core_col, region, bc, true);
}

int Model::latency_in_force() const { return impl_->periph_latency; }

int64_t Model::leading_edges() const { return impl_->leading_edge_count; }
int64_t Model::triggered_leading_edges() const { return impl_->triggered_edge_count; }

}  // namespace jr
