// Reference model command decoder and trigger table

#include <algorithm>
#include <array>

#include "jr_model_impl.h"

namespace jr {

namespace {

enum SymbolKind {
  kSymbolData,
  kSymbolTrigger,
  kSymbolNoop,
  kSymbolBcr,
  kSymbolReadLow,
  kSymbolReadHigh,
  kSymbolWrite,
  kSymbolRead,
  kSymbolCal,
  kSymbolSyncFirst,
  kSymbolSyncSecond,
  kSymbolInvalid
};

struct Symbol {
  SymbolKind kind = kSymbolInvalid;
  int value = 0;
};

constexpr uint8_t kSyncFirst = 0xF0;
constexpr uint8_t kSyncSecond = 0x0F;

// Build the symbol table: the byte values with four ones, 0x0F and 0xF0 aside, in ascending order
struct SymbolTable {
  std::array<uint8_t, 68> code{};
  std::array<Symbol, 256> decode{};
  SymbolTable() {
    int index = 0;
    for (int value = 0; value < 256; ++value) {
      if (__builtin_popcount(value) != 4 || value == kSyncFirst || value == kSyncSecond) continue;
      code[index] = static_cast<uint8_t>(value);
      Symbol& symbol = decode[value];
      if (index < 32) {
        symbol = {kSymbolData, index};
      } else if (index < 47) {
        symbol = {kSymbolTrigger, index - 31};
      } else if (index < 54) {
        static const SymbolKind commands[] = {kSymbolNoop,  kSymbolBcr,  kSymbolReadLow, kSymbolReadHigh,
                                              kSymbolWrite, kSymbolRead, kSymbolCal};
        symbol = {commands[index - 47], 0};
      }
      ++index;
    }
    decode[kSyncFirst] = {kSymbolSyncFirst, 0};
    decode[kSyncSecond] = {kSymbolSyncSecond, 0};
  }
};

const SymbolTable& symbols() {
  static const SymbolTable table;
  return table;
}

enum ActionKind { kActionTrigger, kActionRead, kActionWrite, kActionRegisterRead, kActionCal, kActionBcr };

constexpr int kIndexNoop = 47;
constexpr int kIndexBcr = 48;
constexpr int kIndexReadLow = 49;
constexpr int kIndexReadHigh = 50;
constexpr int kIndexWrite = 51;
constexpr int kIndexRegisterRead = 52;
constexpr int kIndexCal = 53;

uint16_t pair(uint8_t first, uint8_t second) { return static_cast<uint16_t>(first << 8 | second); }

}  // namespace

// Frame builders

namespace command {

uint8_t data_symbol(int value) { return symbols().code[value & 31]; }
uint8_t trigger_symbol(int pattern) { return symbols().code[31 + (pattern & 15)]; }
uint16_t sync() { return pair(kSyncFirst, kSyncSecond); }
uint16_t noop() { return pair(symbols().code[kIndexNoop], symbols().code[kIndexNoop]); }
uint16_t bcr() { return pair(symbols().code[kIndexBcr], symbols().code[kIndexBcr]); }
uint16_t trigger(int pattern, int tag_base) { return pair(trigger_symbol(pattern), data_symbol(tag_base & 15)); }

uint16_t read(int tag) {
  int first = (tag & 32) ? kIndexReadHigh : kIndexReadLow;
  return pair(symbols().code[first], data_symbol(tag & 31));
}

uint16_t cal(int mode) { return pair(symbols().code[kIndexCal], data_symbol(mode)); }

std::vector<uint16_t> write_register(int address, int value) {
  return {pair(symbols().code[kIndexWrite], data_symbol(address >> 3)),
          pair(data_symbol((address & 7) << 2 | ((value >> 14) & 3)), data_symbol(value >> 9)),
          pair(data_symbol(value >> 4), data_symbol((value & 15) << 1))};
}

std::vector<uint16_t> read_register(int address) {
  return {pair(symbols().code[kIndexRegisterRead], data_symbol(address >> 3)),
          pair(data_symbol((address & 7) << 2), data_symbol(0))};
}

}  // namespace command

// Bit level: sync search, lock and framing

void Model::Impl::decode_bit(const CmdBit& bit) {
  CmdDecoder& d = decoder;
  d.window = static_cast<uint16_t>(d.window << 1 | (bit.value & 1));
  d.bit_edges[d.bit_count % 16] = bit.start;
  ++d.bit_count;

  if (!d.locked) {
    if (d.bit_count < timing::kBitsPerFrame) return;
    bool expected = d.sync_count > 0 && d.bit_count == d.last_sync_bit + timing::kBitsPerFrame;
    if (d.window == command::sync()) {
      d.sync_count = expected ? d.sync_count + 1 : 1;
      d.last_sync_bit = d.bit_count;
      if (d.sync_count >= timing::kSyncFramesToLock) {
        d.locked = true;
        d.frame_bits = 0;
        d.bad_run = 0;
        d.open = kOpenNone;
      }
    } else if (expected) {
      d.sync_count = 0;
    }
    return;
  }

  if (++d.frame_bits < timing::kBitsPerFrame) return;
  d.frame_bits = 0;
  int64_t first_edge = d.bit_edges[(d.bit_count - timing::kBitsPerFrame) % 16];
  decode_frame(d.window, first_edge);
}

void Model::Impl::bad_frame() {
  CmdDecoder& d = decoder;
  if (cmd_bad_frames != 0xFFFF) ++cmd_bad_frames;
  d.open = kOpenNone;
  if (++d.bad_run < timing::kBadFramesToLoseLock) return;
  d.locked = false;
  d.sync_count = 0;
  d.bad_run = 0;
  if (cmd_lock_loss != 0xFFFF) ++cmd_lock_loss;
}

void Model::Impl::schedule(int64_t edge, int kind, int a, int b, int64_t frame_bc) {
  actions.push_back({edge, kind, a, b, frame_bc});
}

// Frame level: command decode

void Model::Impl::decode_frame(uint16_t frame, int64_t first_edge) {
  CmdDecoder& d = decoder;
  const Symbol first = symbols().decode[frame >> 8];
  const Symbol second = symbols().decode[frame & 0xFF];
  int64_t change_edge = first_edge - timing::kCmdSampleAfterChangeEdges;
  int64_t frame_bc = floor_div(change_edge + (timing::kEdgesPerBc - 1 - timing::kCmdInPhaseLast), timing::kEdgesPerBc);
  int64_t edge = timing::kEdgesPerBc * (frame_bc + timing::kCmdReleaseBcs) + timing::kCmdReleasePhase;

  // Drop frames with an unknown or unfitting symbol
  bool sync = first.kind == kSymbolSyncFirst && second.kind == kSymbolSyncSecond;
  bool fits = false;
  switch (first.kind) {
    case kSymbolData:
      fits = second.kind == kSymbolData && d.open != kOpenNone;
      break;
    case kSymbolTrigger:
      fits = second.kind == kSymbolData && second.value < 16;
      break;
    case kSymbolReadLow:
    case kSymbolReadHigh:
    case kSymbolWrite:
    case kSymbolRead:
    case kSymbolCal:
      fits = second.kind == kSymbolData;
      break;
    case kSymbolNoop:
    case kSymbolBcr:
      fits = second.kind == first.kind;
      break;
    default:
      fits = sync;
      break;
  }
  if (!fits) {
    bad_frame();
    return;
  }
  d.bad_run = 0;

  // Continue an open register command
  if (first.kind == kSymbolData) {
    if (d.open == kOpenWrite && d.open_stage == 1) {
      d.open_address |= first.value >> 2;
      d.open_data = (first.value & 3) << 14 | second.value << 9;
      d.open_stage = 2;
    } else if (d.open == kOpenWrite) {
      d.open_data |= first.value << 4 | second.value >> 1;
      schedule(edge, kActionWrite, d.open_address, d.open_data, frame_bc);
      d.open = kOpenNone;
    } else {
      d.open_address |= first.value >> 2;
      schedule(edge, kActionRegisterRead, d.open_address, 0, frame_bc);
      d.open = kOpenNone;
    }
    return;
  }

  // Triggers leave an open command alone
  if (first.kind == kSymbolTrigger) {
    schedule(edge, kActionTrigger, first.value, second.value, frame_bc);
    return;
  }

  // Any other frame ends an open command, which counts as one bad frame
  if (d.open != kOpenNone) {
    if (cmd_bad_frames != 0xFFFF) ++cmd_bad_frames;
    d.open = kOpenNone;
  }

  switch (first.kind) {
    case kSymbolReadLow:
      schedule(edge, kActionRead, second.value, 0, frame_bc);
      break;
    case kSymbolReadHigh:
      schedule(edge, kActionRead, 32 | second.value, 0, frame_bc);
      break;
    case kSymbolWrite:
      d.open = kOpenWrite;
      d.open_stage = 1;
      d.open_address = second.value << 3;
      break;
    case kSymbolRead:
      d.open = kOpenRead;
      d.open_stage = 1;
      d.open_address = second.value << 3;
      break;
    case kSymbolCal:
      schedule(edge, kActionCal, second.value, 0, frame_bc);
      break;
    case kSymbolBcr:
      schedule(edge, kActionBcr, 0, 0, frame_bc);
      break;
    default:
      break;
  }
}

void Model::Impl::run_action(const CmdAction& action) {
  switch (action.kind) {
    case kActionTrigger:
      accept_triggers(action.a, action.b, action.frame_bc, action.edge);
      break;
    case kActionRead:
      read_request(action.a, action.edge);
      break;
    case kActionWrite:
      released_writes.push_back(action);
      break;
    case kActionRegisterRead: {
      if (static_cast<int>(service_pending.size()) >= timing::kRegisterReadsWaiting) {
        if (rdreg_dropped != 0xFFFF) ++rdreg_dropped;
        break;
      }
      uint32_t value = read_register(action.a, action.edge, true);
      register_reads.push_back({kServiceRegisterRead, action.a, value});
      service_pending.push_back({action.edge + timing::kServiceWordEdges, register_read_serial++});
      break;
    }
    case kActionCal:
      calibrate(action.a, action.frame_bc, action.edge);
      break;
    case kActionBcr:
      bc_reset(action.frame_bc);
      break;
    default:
      break;
  }
}

// Trigger table

bool Model::Impl::bcid_of(int64_t window, int& bcid) const {
  for (auto it = bcr_zeros.rbegin(); it != bcr_zeros.rend(); ++it) {
    if (*it <= window) {
      bcid = static_cast<int>((window - *it) & 0xFFF);
      return true;
    }
  }
  return false;
}

// Keep the triggers in broadcast order: positions before a stream can be released after its entry
void Model::Impl::add_trigger(const Trigger& trigger) {
  auto later = [](const Trigger& a, const Trigger& b) { return a.broadcast_bc < b.broadcast_bc; };
  triggers.insert(std::upper_bound(triggers.begin(), triggers.end(), trigger, later), trigger);
}

bool Model::Impl::in_stream(int64_t command_bc) const {
  for (const Interval& range : stream_ranges) {
    if (command_bc >= range.from && command_bc < range.to) return true;
  }
  return false;
}

void Model::Impl::accept_triggers(int pattern, int base, int64_t frame_bc, int64_t edge) {
  int latency = periph_latency;
  for (int position = 0; position < 4; ++position) {
    if (!(pattern & (8 >> position))) continue;
    int64_t command_bc = frame_bc + position;

    // Ignore positions whose command BC lies in a stream
    if (in_stream(command_bc)) {
      if (trig_ignored != 0xFFFF) ++trig_ignored;
      continue;
    }

    int64_t window = command_bc - latency;
    int tag = base << 2 | position;
    TagEntry& entry = tags[tag];
    bool accepted = entry.state == kTagFree && entry.free_edge <= edge;

    // Record the accepted tag
    if (accepted) {
      entry.state = kTagPending;
      entry.command_bc = command_bc;
      entry.window = window;
      entry.bcid_known = bcid_of(window, entry.bcid);
      entry.matrix_reset = window_in_reset(window, edge);
      entry.stream = false;
      ++trig_accepted;
      const auto& slot = window_edges[window & (kTimestampSpan - 1)];
      if (slot.first == window) triggered_edge_count += slot.second;
    } else if (trig_refused != 0xFFFF) {
      ++trig_refused;
    }

    add_trigger({command_bc + timing::kTriggerDelay, window, tag, !accepted});
  }
}

void Model::Impl::read_request(int tag, int64_t edge) {
  TagEntry& entry = tags[tag];
  Read read;
  read.tag = tag;
  read.decode_edge = edge;

  // Hand the tag to an owner read, unless a frame holds it
  if (entry.state == kTagPending && !entry.stream) {
    entry.state = kTagReading;
    read.kind = kReadOwner;
    read.command_bc = entry.command_bc;
    read.bcid_known = entry.bcid_known;
    read.bcid = entry.bcid;
    read.matrix_reset_start = entry.matrix_reset;
    ++owner_places;
    read_queue.push_back(read);
    return;
  }

  // Queue a non-owner read, or drop it when its places are taken
  bool dropped = non_owner_places >= timing::kNonOwnerReadPlaces;
  if (read_unknown != 0xFFFF) ++read_unknown;
  if (dropped) {
    if (read_dropped != 0xFFFF) ++read_dropped;
    return;
  }
  read.kind = kReadNonOwner;
  ++non_owner_places;
  read_queue.push_back(read);
}

void Model::Impl::timeouts(int64_t edge) {
  int timeout = regs[kRegTagTimeout];
  if (timeout == 0) return;
  int64_t bc = edge / timing::kEdgesPerBc;

  // Time out the lowest due tag of each group, in ascending tag order
  std::array<bool, kNumTags / timing::kTimeoutGroupTags> group_done{};
  for (int tag = 0; tag < kNumTags; ++tag) {
    TagEntry& entry = tags[tag];
    bool& done = group_done[tag / timing::kTimeoutGroupTags];
    if (done || entry.state != kTagPending || bc < entry.command_bc + timing::kTriggerDelay + timeout) continue;
    done = true;
    entry.state = kTagReading;
    Read read;
    read.tag = tag;
    read.kind = kReadDiscard;
    read.decode_edge = edge;
    read.command_bc = entry.command_bc;
    read.matrix_reset_start = entry.matrix_reset;
    ++owner_places;
    read_queue.push_back(read);
    if (tag_timeouts != 0xFFFF) ++tag_timeouts;
  }
}

void Model::Impl::bc_reset(int64_t frame_bc) { bcr_zeros.push_back(frame_bc + timing::kBcrToZeroBcs); }

// Streaming mode

// Owner read of the frame that ended with the window named in the BC before
void Model::Impl::queue_frame_read(int64_t edge) {
  if (!stream.frame_open) return;
  stream.frame_open = false;
  if (!stream.frame_accepted) return;
  TagEntry& entry = tags[stream.frame_tag];
  if (entry.state != kTagPending) return;
  entry.state = kTagReading;
  Read read;
  read.tag = stream.frame_tag;
  read.kind = kReadOwner;
  read.decode_edge = edge;
  read.command_bc = entry.command_bc;
  read.bcid_known = entry.bcid_known;
  read.bcid = entry.bcid;
  read.matrix_reset_start = entry.matrix_reset;
  read.stream = true;
  read.frame_code = entry.frame_code;
  read.frame_window = entry.window;
  ++owner_places;
  read_queue.push_back(read);
}

// Take the first free tag after the last accepted frame's tag, or refuse the frame
void Model::Impl::take_frame_tag(int64_t window, int64_t edge) {
  stream.frame_open = true;
  stream.frame_accepted = false;
  for (int step = 0; step < kNumTags; ++step) {
    int tag = (stream.next_tag + step) % kNumTags;
    const TagEntry& candidate = tags[tag];
    if (candidate.state != kTagFree || candidate.free_edge > edge) continue;
    stream.frame_accepted = true;
    stream.frame_tag = tag;
    break;
  }
  if (!stream.frame_accepted) {
    if (trig_refused != 0xFFFF) ++trig_refused;
    return;
  }

  stream.next_tag = (stream.frame_tag + 1) % kNumTags;
  TagEntry& entry = tags[stream.frame_tag];
  entry.state = kTagPending;
  entry.window = window;
  entry.bcid_known = bcid_of(window, entry.bcid);
  entry.matrix_reset = false;
  entry.stream = true;
  entry.frame_code = stream.frame_code;
  ++trig_accepted;
}

// Whether BC bc belongs to the stream, as phase 11 of that BC will decide it. A register read
// released in phase 10 of BC bc reports this, because no other command is released with it.
bool Model::Impl::stream_in_effect(int64_t bc) const {
  bool enable = regs[kRegStreamCtrl] & 1;
  if (!stream.active && !enable) return false;
  int bcid = 0;
  bool known = bcid_of(bc - periph_latency, bcid);
  int length = timing::kFrameLengthBase << stream.frame_code;
  bool boundary = known && bcid % length == 0;
  if (!stream.active) return boundary && bc >= stream.latch_bc + timing::kStreamEntryAfterLatchBcs;
  return !(boundary && !enable);
}

// Phase 11 of every BC: mode decision, frame tag, frame read, and the internal trigger of the BC
void Model::Impl::stream_step(int64_t edge) {
  int64_t bc = edge / timing::kEdgesPerBc;
  if (!stream.active && !(regs[kRegStreamCtrl] & 1)) return;

  // Find whether the window named now starts a frame. Before the first BC reset the BCIDs are
  // unspecified, and the model takes no window as a frame start, so streaming is not entered.
  int64_t window = bc - periph_latency;
  int bcid = 0;
  bool known = bcid_of(window, bcid);
  int length = timing::kFrameLengthBase << stream.frame_code;
  bool boundary = known && bcid % length == 0;

  // Enter or leave at a frame boundary
  bool enable = regs[kRegStreamCtrl] & 1;
  if (!stream.active) {
    if (!boundary || bc < stream.latch_bc + timing::kStreamEntryAfterLatchBcs) return;
    stream.active = true;
    stream.frame_open = false;
    stream_ranges.push_back({bc, kNever});
  } else if (boundary && !enable) {
    queue_frame_read(edge);
    stream.active = false;
    stream_ranges.back().to = bc;
    return;
  }

  // Close the running frame and open the next
  if (boundary) {
    queue_frame_read(edge);
    take_frame_tag(window, edge);
  }

  // Name the window; every trigger of an accepted frame refreshes its tag's trigger time
  int tag = stream.frame_accepted ? stream.frame_tag : 0;
  if (stream.frame_accepted) {
    TagEntry& entry = tags[tag];
    entry.command_bc = bc;
    if (window_in_reset(window, edge)) entry.matrix_reset = true;
    const auto& slot = window_edges[window & (kTimestampSpan - 1)];
    if (slot.first == window) triggered_edge_count += slot.second;
  }
  add_trigger({bc + timing::kTriggerDelay, window, tag, !stream.frame_accepted});

  // Forget streams that no trigger command can still name
  while (stream_ranges.size() > 1 && stream_ranges.front().to < bc - 2 * timing::kCmdReleaseBcs) {
    stream_ranges.erase(stream_ranges.begin());
  }
}

// Calibration

void Model::Impl::calibrate(int mode, int64_t frame_bc, int64_t edge) {
  if (edge < injection_busy_until || (mode & 3) == 0) return;
  int width = std::max<int>(regs[kRegCalWidth], 1) * timing::kEdgesPerBc;
  int64_t start = timing::kEdgesPerBc * (frame_bc + timing::kCalDelayBase + regs[kRegCalDelay]) + regs[kRegCalPhase];
  injection_busy_until = start + width;
  if (mode & 2) strobes.push_back({start, start + width});
  if (!(mode & 1)) return;
  injections.push_back({start, start + width});
  int64_t wake = floor_div(start - 2 * timing::kEdgesPerBc + 2, timing::kEdgesPerBc) + timing::kWindowLag;
  for (Region& region : regions) wake_at(region.id, wake);
}

// Pixel configuration steps

void Model::Impl::queue_config_steps(int value, int64_t edge) {
  int64_t bc = edge / timing::kEdgesPerBc;
  int column = (regs[kRegPixcfgCol] & 0x8000) ? -1 : (regs[kRegPixcfgCol] & 0x3F);
  int readback = regs[kRegPixcfgCol] & 0x3F;
  bool recirculate = regs[kRegPixcfgCtrl] & 1;
  for (int step = 0; step < 2; ++step) {
    int64_t step_bc = std::max(bc + timing::kPixcfgFirstStepBcs, last_step_bc + 1);
    last_step_bc = step_bc;
    ConfigStep entry{step_bc, column, readback, static_cast<uint8_t>(value >> (8 * step)), recirculate, step == 0};
    config_steps.push_back(entry);
    view_steps.push_back(entry);
  }
}

}  // namespace jr
