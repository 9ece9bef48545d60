// Reference model pixel regions

#include <algorithm>

#include "jr_model_impl.h"

namespace jr {

int saturation_count(int mode, int knee) {
  if (mode >= kTotBinary) return 1;
  if (mode == kTotDualSlope) return knee + 4 * (15 - knee);
  return 15;
}

int tot_from_count(int count, int mode, int knee) {
  if (mode >= kTotBinary) return 0;
  if (mode == kTotDualSlope && count > knee) return std::min(knee + (count - knee) / 4, 15);
  return std::min(count, 15);
}

namespace {

int popcount16(uint16_t value) { return __builtin_popcount(value); }

// Slot rows of an entry: its 4-bit fields packed eight to a row
int slot_rows_for(int hits, const Layout& layout) {
  return (hits * layout.fields() + timing::kSlotsPerSlotRow - 1) / timing::kSlotsPerSlotRow;
}

uint32_t sample_span(int64_t from, int64_t to, int64_t base) {
  int64_t low = std::max<int64_t>(from, base);
  int64_t high = std::min<int64_t>(to, base + 13);
  if (low >= high) return 0;
  uint32_t width_mask = (high - low >= 32) ? 0xFFFFFFFFu : ((1u << (high - low)) - 1);
  return width_mask << (low - base);
}

}  // namespace

// Activity list

void Model::Impl::activate(int region_id) {
  Region& region = regions[region_id];
  if (region.active) return;
  region.active = true;
  active.push_back(region_id);
}

void Model::Impl::wake_at(int region_id, int64_t bc) {
  Region& region = regions[region_id];
  if (bc <= matrix_bc + 1) {
    activate(region_id);
    return;
  }
  if (bc >= region.scheduled_wake) return;
  region.scheduled_wake = bc;
  wakeups.push({bc, region_id});
}

// Count the triggered rows and entries of each tag; the region has the tag while its count is not 0
void Model::Impl::set_pending(Region& region, int tag, bool value) {
  uint8_t& holds = region.tag_holds[tag];
  holds = static_cast<uint8_t>(value ? holds + 1 : holds - 1);
  uint64_t& word = columns[region.column].pending[tag][region.q >> 6];
  uint64_t bit = 1ull << (region.q & 63);
  word = holds ? (word | bit) : (word & ~bit);
}

void Model::Impl::free_entry(Region& region, Entry& entry, int64_t bc) {
  entry.used = false;
  --region.used_entries;
  region.used_slot_rows -= entry.slot_rows;
  if (region.freed_bc != bc) {
    region.freed_bc = bc;
    region.freed_entries = 0;
    region.freed_slot_rows = 0;
  }
  ++region.freed_entries;
  region.freed_slot_rows += entry.slot_rows;
}

int Model::Impl::pixel_config_view(int pixel_col, int pixel_row) const { return pixel_view[pixel_col][pixel_row]; }

// Step 1: trigger match against rows and entries of the named BC

void Model::Impl::trigger_match(const Trigger& trigger, int64_t bc) {
  size_t slot = static_cast<size_t>(trigger.window & (kTimestampSpan - 1));
  if (window_index_window[slot] != trigger.window) return;
  for (int region_id : window_index[slot]) {
    Region& region = regions[region_id];
    for (StagingRow& row : region.rows) {
      if (!row.valid || row.window != trigger.window || row.state != kRowUntriggered) continue;
      if (trigger.discard) {
        row.state = kRowDropDiscard;
      } else {
        row.state = kRowTriggered;
        row.tag = trigger.tag;
        set_pending(region, trigger.tag, true);
      }
    }
    for (Entry& entry : region.entries) {
      if (!entry.used || entry.triggered || entry.window != trigger.window) continue;
      if (trigger.discard) {
        count(region.column, kCounterTagRefused, popcount16(entry.hitmap));
        free_entry(region, entry, bc);
      } else {
        entry.triggered = true;
        entry.tag = trigger.tag;
        set_pending(region, trigger.tag, true);
      }
    }
  }
}

// Step 2: expiry of waiting entries

// A rescan after a latency change also books the new expiry BC of every entry that stays
void Model::Impl::expire_entries(Region& region, int64_t bc, bool rescan) {
  int window = latency_at(bc) + timing::kTriggerDelay;
  for (Entry& entry : region.entries) {
    if (!entry.used || entry.triggered) continue;
    if (bc - entry.window > window) {
      free_entry(region, entry, bc);
    } else if (rescan) {
      int64_t due = entry.window + window + 1;
      expiry_wheel[due & (kTimestampSpan - 1)].push_back({region.id, due});
    }
  }
}

void Model::Impl::reschedule_expiry(int64_t bc) {
  for (Region& region : regions) {
    if (region.used_entries > 0) expire_entries(region, bc, true);
  }
}

// Step 3: one beat of the triggered entry of the read tag. A region can hold several in streaming
// mode: an entry whose first beat has gone is finished first, then the oldest is sent.

Entry* Model::Impl::triggered_entry(Region& region, int tag) {
  Entry* oldest = nullptr;
  for (Entry& entry : region.entries) {
    if (!entry.used || !entry.triggered || entry.tag != tag) continue;
    if (entry.beats_sent > 0) return &entry;
    if (!oldest || entry.window < oldest->window) oldest = &entry;
  }
  return oldest;
}

// Ready for a grant: an entry of the tag, and no staging row of the tag with an older timestamp
bool Model::Impl::region_ready(Region& region, int tag) {
  const Entry* entry = triggered_entry(region, tag);
  if (!entry) return false;
  if (entry->beats_sent > 0) return true;
  for (const StagingRow& row : region.rows) {
    if (row.valid && row.state == kRowTriggered && row.tag == tag && row.window < entry->window) return false;
  }
  return true;
}

Beat Model::Impl::drain(Region& region, int tag, int64_t bc) {
  Entry& entry = *triggered_entry(region, tag);
  Beat beat;
  beat.tag = tag;
  int beats = std::max(entry.slot_rows, 1);
  beat.index = entry.beats_sent;
  beat.region_first = entry.beats_sent == 0;
  beat.record.q = region.q;
  beat.record.window = entry.window;
  beat.record.hitmap = entry.hitmap;
  beat.record.layout = entry.layout;
  beat.record.tot = entry.tot;
  beat.record.toa = entry.toa;
  if (++entry.beats_sent < beats) return beat;
  beat.region_final = true;
  free_entry(region, entry, bc);
  set_pending(region, tag, false);
  return beat;
}

// Samples of one window of one pixel: bit 0 is the sample before the window, bit 12 its last

uint32_t Model::Impl::window_samples(Region& region, int pixel, int64_t low, int64_t bc) {
  Pixel& px = region.pixels[pixel];
  int64_t base = low - 1;

  // Drop pulses that ended before the window
  while (px.pulse_head < px.pulses.size() && px.pulses[px.pulse_head].fall <= base) ++px.pulse_head;
  if (px.pulse_head == px.pulses.size() && px.pulse_head > 0) {
    px.pulses.clear();
    px.pulse_head = 0;
  }
  region.next_rise[pixel] = px.pulse_head < px.pulses.size() ? px.pulses[px.pulse_head].rise : kNever;

  uint32_t bits = 0;
  for (size_t k = px.pulse_head; k < px.pulses.size() && px.pulses[k].rise <= low + 11; ++k) {
    bits |= sample_span(px.pulses[k].rise, px.pulses[k].fall, base);
  }

  // Apply injection and masks
  int pixel_col = region.column * 8 + (region.q & 1) * 4 + (pixel & 3);
  int pixel_row = (region.q >> 1) * 4 + (pixel >> 2);
  int cfg = pixel_config_view(pixel_col, pixel_row);
  uint32_t injected = 0;
  if (cfg & 2) {
    for (const Injection& injection : injections) injected |= sample_span(injection.from, injection.to, base);
  }
  bits |= injected;
  if (cfg & 1) bits = 0;

  // A window handled in a BC in which the column shifts is seen low, and so is its last sample as the
  // sample before the next window
  for (int64_t shift_bc : shift_bcs[region.column]) {
    if (shift_bc == bc) bits = 0;
    if (shift_bc == bc - 1) bits &= ~1u;
  }
  for (const Interval& dead : dead_samples) bits &= ~sample_span(dead.from, dead.to, base);
  return bits;
}

// Steps 2, 4 and 5 of one region

void Model::Impl::region_step(Region& region, int64_t bc) {
  int latency = latency_at(bc);
  int64_t window = bc - timing::kWindowLag;

  // Expire untriggered rows
  for (StagingRow& row : region.rows) {
    if (row.valid && row.state == kRowUntriggered && bc - row.window > latency + timing::kTriggerDelay) {
      row.state = kRowDropExpired;
    }
  }

  // Retire the oldest ready row
  StagingRow* oldest = nullptr;
  for (StagingRow& row : region.rows) {
    if (!row.valid || row.measuring > 0 || bc < row.alloc_bc + 1) continue;
    if (!oldest || row.window < oldest->window) oldest = &row;
  }
  if (oldest) {
    StagingRow& row = *oldest;
    int hits = popcount16(row.hitmap);
    if (row.state == kRowDropDiscard) {
      count(region.column, kCounterTagRefused, hits);
    } else if (row.state != kRowDropExpired) {
      Layout layout;
      layout.tot = row.mode < kTotBinary;
      layout.toa = row.toa_enable;
      int slot_rows = slot_rows_for(hits, layout);
      int freed_entries = region.freed_bc == bc ? region.freed_entries : 0;
      int freed_slot_rows = region.freed_bc == bc ? region.freed_slot_rows : 0;
      bool fits = config.num_entries - region.used_entries - freed_entries >= 1 &&
                  config.num_slot_rows - region.used_slot_rows - freed_slot_rows >= slot_rows;
      if (fits) {
        Entry* entry = nullptr;
        for (Entry& candidate : region.entries) {
          if (!candidate.used) {
            entry = &candidate;
            break;
          }
        }
        entry->used = true;
        entry->triggered = row.state == kRowTriggered;
        entry->window = row.window;
        entry->hitmap = row.hitmap;
        entry->tot = row.tot;
        entry->toa = row.toa;
        entry->layout = layout;
        entry->tag = row.tag;
        entry->slot_rows = slot_rows;
        entry->beats_sent = 0;
        ++region.used_entries;
        region.used_slot_rows += slot_rows;
        count(region.column, kCounterHits, hits);
        if (!entry->triggered) {
          int64_t due = row.window + latency + timing::kTriggerDelay + 1;
          expiry_wheel[due & (kTimestampSpan - 1)].push_back({region.id, due});
        }
      } else {
        count(region.column, kCounterBufferFull, hits);
        if (row.state == kRowTriggered) set_pending(region, row.tag, false);
      }
    }
    row.valid = false;
  }

  // Sample the window and count ToT
  int phase = matrix_value(matrix_phase, window);
  int64_t low = timing::kEdgesPerBc * window + phase;
  uint16_t edges = 0;
  uint16_t last_high = 0;
  std::array<uint8_t, kPixelsPerRegion> fine_phase{};
  uint16_t work = region.measuring | region.busy;
  for (int pixel = 0; pixel < kPixelsPerRegion; ++pixel) {
    if (region.next_rise[pixel] <= low + 11 || !injections.empty()) work |= 1 << pixel;
  }
  for (int pixel = 0; work; ++pixel, work >>= 1) {
    if (!(work & 1)) continue;
    Pixel& px = region.pixels[pixel];
    uint16_t bit = static_cast<uint16_t>(1 << pixel);
    uint32_t bits = window_samples(region, pixel, low, bc);
    uint32_t steps = bits & ~(bits << 1) & 0x1FFE;
    bool rising = steps != 0;
    bool last = (bits >> 12) & 1;

    if (region.busy & bit) {
      if (!last) region.busy &= ~bit;
      continue;
    }
    if (region.measuring & bit) {
      bool saturated = false;
      if (last) {
        ++px.count;
        saturated = px.count >= px.saturation;
        if (!saturated) continue;
      }
      region.measuring &= ~bit;
      if (saturated) region.busy |= bit;
      if (px.row >= 0) {
        StagingRow& row = region.rows[px.row];
        row.tot[pixel] = static_cast<uint8_t>(tot_from_count(px.count, px.mode, px.knee));
        --row.measuring;
      }
      px.row = -1;
      continue;
    }
    if (rising) {
      edges |= 1 << pixel;
      if (last) last_high |= 1 << pixel;

      // Fine phase: position of the first rising step in the window, bit 1 being the window's first sample
      fine_phase[pixel] = static_cast<uint8_t>(__builtin_ctz(steps) - 1);
    }
  }
  if (!edges) return;

  // Count leading edges and drive the hit-OR lines
  int edge_count = popcount16(edges);
  leading_edge_count += edge_count;
  auto& slot = window_edges[window & (kTimestampSpan - 1)];
  if (slot.first != window) slot = {window, 0};
  slot.second += edge_count;
  int lines = 0;
  for (int pixel = 0; pixel < kPixelsPerRegion; ++pixel) {
    if (!(edges >> pixel & 1)) continue;
    int pixel_col = region.column * 8 + (region.q & 1) * 4 + (pixel & 3);
    int pixel_row = (region.q >> 1) * 4 + (pixel >> 2);
    if (pixel_config_view(pixel_col, pixel_row) & 4) lines |= 1 << (2 * (pixel_row & 1) + (pixel_col & 1));
  }
  lines &= regs[kRegHitOrMask];
  if (lines) {
    auto& hit_or = hit_or_ring[(window + timing::kHitOrDelayBcs) & (hit_or_ring.size() - 1)];
    if (hit_or.first != window + timing::kHitOrDelayBcs) hit_or = {window + timing::kHitOrDelayBcs, 0};
    hit_or.second |= lines;
  }

  // Allocate a staging row for the leading edges
  int tot_ctrl = matrix_value(matrix_tot_ctrl, bc);
  int mode = tot_ctrl & 3;
  int knee = std::max((tot_ctrl >> 4) & 15, 1);
  bool toa_enable = (tot_ctrl >> timing::kToaEnableBit) & 1;
  int saturation = saturation_count(mode, knee);
  int row_index = -1;
  for (int index = 0; index < timing::kStagingRows; ++index) {
    if (!region.rows[index].valid) {
      row_index = index;
      break;
    }
  }
  if (row_index >= 0) {
    StagingRow& row = region.rows[row_index];
    row = StagingRow{};
    row.valid = true;
    row.window = window;
    row.alloc_bc = bc;
    row.hitmap = edges;
    row.mode = mode;
    row.toa_enable = toa_enable;
    for (int pixel = 0; pixel < kPixelsPerRegion; ++pixel) {
      row.toa[pixel] = static_cast<uint8_t>(toa_enable && (edges >> pixel & 1) ? fine_phase[pixel] : kToaAbsent);
    }
    size_t index_slot = static_cast<size_t>(window & (kTimestampSpan - 1));
    if (window_index_window[index_slot] != window) {
      window_index_window[index_slot] = window;
      window_index[index_slot].clear();
    }
    window_index[index_slot].push_back(region.id);
  } else {
    count(region.column, kCounterStagingFull, edge_count);
  }

  // Start the measurement of each leading edge
  for (int pixel = 0; pixel < kPixelsPerRegion; ++pixel) {
    if (!(edges >> pixel & 1)) continue;
    Pixel& px = region.pixels[pixel];
    px.mode = mode;
    px.knee = knee;
    px.saturation = saturation;
    px.count = (last_high >> pixel) & 1;
    px.row = -1;
    bool ended = px.count == 0 || px.count >= saturation;
    if (ended) {
      if (px.count >= saturation) region.busy |= static_cast<uint16_t>(1 << pixel);
      if (row_index >= 0) region.rows[row_index].tot[pixel] = static_cast<uint8_t>(tot_from_count(px.count, mode, knee));
      continue;
    }
    region.measuring |= static_cast<uint16_t>(1 << pixel);
    if (row_index >= 0) {
      px.row = row_index;
      ++region.rows[row_index].measuring;
    }
  }
}

bool Model::Impl::region_idle(const Region& region, int64_t bc) const {
  for (const StagingRow& row : region.rows) {
    if (row.valid) return false;
  }
  (void)bc;
  return !region.measuring && !region.busy;
}

// Pixel configuration shift step

void Model::Impl::apply_config_step(const ConfigStep& step, std::vector<std::vector<uint8_t>>& store, bool capture) {
  uint8_t tail_bits = 0;
  for (int column = 0; column < num_columns; ++column) {
    if (step.column >= 0 && step.column != column) continue;
    uint8_t column_tail = 0;
    for (int chain = 0; chain < 8; ++chain) {
      std::vector<uint8_t>& bits = store[column * 8 + chain];
      int tail = bits.empty() ? 0 : bits.back() >> 7;
      int carry = step.recirculate ? tail : (step.data >> chain) & 1;
      for (uint8_t& byte : bits) {
        int out = byte >> 7;
        byte = static_cast<uint8_t>(byte << 1 | carry);
        carry = out;
      }
      column_tail |= static_cast<uint8_t>(tail << chain);
    }
    if (column == step.readback_column) tail_bits = column_tail;
  }
  if (!capture) return;
  if (step.readback_column < num_columns && (step.column < 0 || step.column == step.readback_column)) {
    pixcfg_rdata = step.first_of_pair ? static_cast<uint16_t>((pixcfg_rdata & 0xFF00) | tail_bits)
                                      : static_cast<uint16_t>((pixcfg_rdata & 0x00FF) | tail_bits << 8);
  }
  if (step.column < 0) {
    for (auto& list : shift_bcs) list.push_back(step.bc);
  } else if (step.column < num_columns) {
    shift_bcs[step.column].push_back(step.bc);
  }
}

// Occupancy samples for the fill histogram

void Model::Impl::sample_occupancy(int64_t bc) {
  int64_t position = bc - occupancy_origin + timing::kOccupancyPointerLead;
  int q = static_cast<int>(((position % regions_per_column) + regions_per_column) % regions_per_column);
  for (int column = 0; column < num_columns; ++column) {
    int bin = regions[column * regions_per_column + q].used_entries;
    occupancy_samples.push_back({bc + timing::kOccupancyCaptureBcs, bin});
  }
}

// Region fill at the start of a BC, kept for the checker signals of the testbench

void Model::Impl::record_fill(int64_t bc) {
  size_t slot = static_cast<size_t>(bc & (kFillHistory - 1));
  fill_bc[slot] = bc;
  entry_fill[slot].resize(regions.size());
  slot_row_fill[slot].resize(regions.size());
  for (size_t id = 0; id < regions.size(); ++id) {
    entry_fill[slot][id] = static_cast<uint8_t>(regions[id].used_entries);
    slot_row_fill[slot][id] = static_cast<uint8_t>(regions[id].used_slot_rows);
  }
}

int Model::Impl::region_fill(int column, int q, int64_t bc, bool slot_rows) const {
  if (column < 0 || column >= num_columns || q < 0 || q >= regions_per_column) return -1;
  size_t id = static_cast<size_t>(column * regions_per_column + q);

  // The BC after the last one run starts with the regions as they stand
  if (bc == matrix_bc + 1) return slot_rows ? regions[id].used_slot_rows : regions[id].used_entries;
  size_t slot = static_cast<size_t>(bc & (kFillHistory - 1));
  if (bc < 0 || bc > matrix_bc || fill_bc[slot] != bc || entry_fill[slot].empty()) return -1;
  return slot_rows ? slot_row_fill[slot][id] : entry_fill[slot][id];
}

// One matrix BC

void Model::Impl::matrix_step(int64_t bc) {
  record_fill(bc);
  matrix_bc = bc;

  // Restart the occupancy pointer when the matrix leaves reset
  bool held = matrix_in_reset(bc);
  if (!held && occupancy_pointer_held) occupancy_origin = bc;
  occupancy_pointer_held = held;
  bool sampling = !sampler_dead(bc);

  // Hold the matrix cleared while it is in reset or sees the periphery in reset
  if (matrix_dead(bc)) {
    if (!matrix_was_dead) clear_matrix();
    matrix_was_dead = true;
    while (!triggers.empty() && triggers.front().broadcast_bc <= bc) triggers.pop_front();
    while (!config_steps.empty() && config_steps.front().bc <= bc) config_steps.pop_front();
    while (!view_steps.empty() && view_steps.front().bc <= bc) view_steps.pop_front();
    if (sampling) {
      sample_occupancy(bc);
    } else if (columns_sample_in_matrix_reset(bc)) {
      for (int column = 0; column < num_columns; ++column) occupancy_samples.push_back({bc + timing::kOccupancyCaptureBcs, 0});
    }
    return;
  }
  matrix_was_dead = false;

  // Wake regions with pulses ahead
  while (!wakeups.empty() && wakeups.top().first <= bc) {
    auto [wake_bc, region_id] = wakeups.top();
    wakeups.pop();
    if (regions[region_id].scheduled_wake == wake_bc) regions[region_id].scheduled_wake = kNever;
    activate(region_id);
  }

  // Shift configuration chains. A window takes the configuration in force in the BC that handles it,
  // so the samplers see a step from the BC after it.
  while (!config_steps.empty() && config_steps.front().bc <= bc) {
    if (config_steps.front().bc == bc) apply_config_step(config_steps.front(), pixel_cfg, true);
    config_steps.pop_front();
  }
  while (!view_steps.empty() && view_steps.front().bc < bc) {
    apply_config_step(view_steps.front(), pixel_view, false);
    view_steps.pop_front();
  }
  for (auto& list : shift_bcs) {
    while (!list.empty() && list.front() < bc - 2 * timing::kWindowLag) list.pop_front();
  }
  while (!injections.empty() && injections.front().to < timing::kEdgesPerBc * (bc - 2 * timing::kWindowLag)) {
    injections.erase(injections.begin());
  }
  while (!dead_samples.empty() && dead_samples.front().to < timing::kEdgesPerBc * (bc - 2 * timing::kWindowLag)) {
    dead_samples.erase(dead_samples.begin());
  }

  // Rescan waiting entries when the latency changes
  if (bc > 0 && latency_at(bc) != latency_at(bc - 1)) reschedule_expiry(bc);

  // Match the trigger of this BC
  while (!triggers.empty() && triggers.front().broadcast_bc < bc) triggers.pop_front();
  if (!triggers.empty() && triggers.front().broadcast_bc == bc) {
    trigger_match(triggers.front(), bc);
    triggers.pop_front();
  }

  // Expire waiting entries due now
  auto& bucket = expiry_wheel[bc & (kTimestampSpan - 1)];
  if (!bucket.empty()) {
    std::vector<std::pair<int, int64_t>> due;
    due.swap(bucket);
    for (auto [region_id, due_bc] : due) {
      if (due_bc == bc) {
        expire_entries(regions[region_id], bc, false);
      } else if (due_bc > bc) {
        bucket.push_back({region_id, due_bc});
      }
    }
  }

  // Drain one beat per segment and column
  for (Column& column : columns) column_step(column, bc);

  // Expire rows, retire and allocate in the active regions
  for (size_t index = 0; index < active.size();) {
    Region& region = regions[active[index]];
    region_step(region, bc);
    if (!region_idle(region, bc)) {
      ++index;
      continue;
    }
    int64_t next_rise = *std::min_element(region.next_rise.begin(), region.next_rise.end());
    int64_t wake = next_rise == kNever ? kNever : floor_div(next_rise - 22, timing::kEdgesPerBc) + timing::kWindowLag;
    if (wake <= bc + 1 || !injections.empty()) {
      ++index;
      continue;
    }
    region.active = false;
    active[index] = active.back();
    active.pop_back();
    if (wake != kNever) wake_at(region.id, wake);
  }

  sample_occupancy(bc);
}

void Model::Impl::clear_matrix() {
  for (Region& region : regions) {
    for (Pixel& px : region.pixels) {
      px.count = 0;
      px.row = -1;
    }
    region.measuring = 0;
    region.busy = 0;
    for (StagingRow& row : region.rows) row.valid = false;
    for (Entry& entry : region.entries) entry.used = false;
    region.tag_holds.fill(0);
    region.used_entries = 0;
    region.used_slot_rows = 0;
    region.freed_bc = -1;
  }
  for (Column& column : columns) {
    for (Segment& segment : column.segments) segment = Segment{};
    column.credits = timing::kColumnFifoDepth;
    column.credit_returns.clear();
    column.outstanding = 0;
    column.release_edges.clear();
    for (auto& words : column.pending) std::fill(words.begin(), words.end(), 0);
  }
  for (auto& bucket : expiry_wheel) bucket.clear();
  for (auto& list : window_index) list.clear();
  std::fill(window_index_window.begin(), window_index_window.end(), -kNever);
}

}  // namespace jr
