// Reference model event builder, encoder and output lanes

#include <algorithm>

#include "jr_model_impl.h"

namespace jr {

namespace {

int popcount16(uint16_t value) { return __builtin_popcount(value); }

int tree_bits(uint16_t hitmap, int low, int size) {
  if (size == 1) return 0;
  int half = size / 2;
  uint16_t first = static_cast<uint16_t>(hitmap & (((1u << half) - 1) << low));
  uint16_t second = static_cast<uint16_t>(hitmap & (((1u << half) - 1) << (low + half)));
  int bits = (first && second) ? 2 : (first ? 1 : 2);
  if (first) bits += tree_bits(hitmap, low, half);
  if (second) bits += tree_bits(hitmap, low + half, half);
  return bits;
}

void put_tree(BitStream& stream, uint16_t hitmap, int low, int size) {
  if (size == 1) return;
  int half = size / 2;
  uint16_t first = static_cast<uint16_t>(hitmap & (((1u << half) - 1) << low));
  uint16_t second = static_cast<uint16_t>(hitmap & (((1u << half) - 1) << (low + half)));
  if (first && second) {
    stream.put(3, 2);
  } else if (first) {
    stream.put(0, 1);
  } else {
    stream.put(2, 2);
  }
  if (first) put_tree(stream, hitmap, low, half);
  if (second) put_tree(stream, hitmap, low + half, half);
}

}  // namespace

void BitStream::put(uint64_t value, int width) {
  for (int bit = width - 1; bit >= 0; --bit) {
    size_t word = static_cast<size_t>(bits / 64);
    if (word >= words.size()) words.push_back(0);
    if ((value >> bit) & 1) words[word] |= 1ull << (bits % 64);
    ++bits;
  }
}

// Hit data coding. A frame event adds the step 0 code and a window offset to every record.

int Model::Impl::region_code_bits(int step) const {
  if (step == 1) return 1;
  if (step >= 2 && step <= 9) return 5;
  if (!evb.read.stream) return 10;
  return step == 0 ? 3 : 11;
}

int Model::Impl::offset_bits() const { return evb.read.stream ? timing::kFrameOffsetBaseBits + evb.read.frame_code : 0; }

int64_t Model::Impl::record_bits(const Record& record, int column) const {
  bool new_column = column != evb.last_record_column;
  int step = record.q - (new_column ? -1 : evb.previous_q);
  int64_t bits = 1 + (new_column ? 6 : 0) + region_code_bits(step) + offset_bits() +
                 tree_bits(record.hitmap, 0, kPixelsPerRegion);
  int fields = (evb.event.tot_present ? 1 : 0) + (evb.event.toa_present ? 1 : 0);
  bits += timing::kFieldBits * fields * popcount16(record.hitmap);
  return bits;
}

// Address and hitmap of a record, and the hits it adds to the event
void Model::Impl::encode_head(const Record& record, int column) {
  BitStream& stream = evb.stream;
  bool new_column = column != evb.last_record_column;
  int step = record.q - (new_column ? -1 : evb.previous_q);

  // Write the address
  stream.put(new_column ? 1 : 0, 1);
  if (new_column) stream.put(static_cast<uint64_t>(column), 6);
  bool frame = evb.read.stream;
  if (step == 1) {
    stream.put(1, 1);
  } else if (step >= 2 && step <= 9) {
    stream.put(1, 2);
    stream.put(static_cast<uint64_t>(step - 2), 3);
  } else if (frame && step == 0) {
    stream.put(1, 3);
  } else {
    stream.put(0, frame ? 3 : 2);
    stream.put(static_cast<uint64_t>(record.q), 8);
  }

  // Write the window offset, found from the low timestamp bits of the beat and of the frame
  int offset = 0;
  if (frame) {
    int64_t mask = (1 << timing::kBeatTimestampBits) - 1;
    offset = static_cast<int>(((record.window & mask) - (evb.read.frame_window & mask)) & mask);
    stream.put(static_cast<uint64_t>(offset), offset_bits());
  }

  // Write the hitmap tree
  put_tree(stream, record.hitmap, 0, kPixelsPerRegion);
  for (int pixel = 0; pixel < kPixelsPerRegion; ++pixel) {
    if (!(record.hitmap >> pixel & 1)) continue;
    int tot = evb.event.tot_present && record.layout.tot ? record.tot[pixel] : 0;
    int toa = 0;
    if (evb.event.toa_present) toa = record.layout.toa ? record.toa[pixel] : kToaAbsent;
    int pixel_col = column * 8 + (record.q & 1) * 4 + (pixel & 3);
    int pixel_row = (record.q >> 1) * 4 + (pixel >> 2);
    evb.event.hits.push_back({pixel_col, pixel_row, tot, offset, toa});
  }
  evb.last_record_column = column;
  evb.previous_q = record.q;
}

// ToT of every hit of a record in pixel order, then its ToA; a field the entry did not store is sent as
// 0 (ToT) or 15 (ToA), and a field the event does not carry is dropped
void Model::Impl::encode_fields(const Record& record) {
  if (evb.event.tot_present) {
    for (int pixel = 0; pixel < kPixelsPerRegion; ++pixel) {
      if (!(record.hitmap >> pixel & 1)) continue;
      evb.stream.put(record.layout.tot ? record.tot[pixel] : 0, timing::kFieldBits);
    }
  }
  if (evb.event.toa_present) {
    for (int pixel = 0; pixel < kPixelsPerRegion; ++pixel) {
      if (!(record.hitmap >> pixel & 1)) continue;
      evb.stream.put(record.layout.toa ? record.toa[pixel] : kToaAbsent, timing::kFieldBits);
    }
  }
}

// Encoder pipeline and block queue

void Model::Impl::make_item(EncoderItem item) {
  item.valid = true;
  item.event_serial = evb.serial;
  builder_output = item;
}

// A beat before the last of an entry occupies the builder's output register without making an item
void Model::Impl::hold_beat() {
  builder_output = EncoderItem{};
  builder_output.valid = true;
  builder_output.enters_input = false;
}

void Model::Impl::clear_encoder() {
  builder_output = EncoderItem{};
  encoder_input.clear();
  encoder_stages.fill(EncoderItem{});
  packer_output.clear();
  packer_pending = 0;
}

// One cycle of the encoder, every decision on the counts at the start of the cycle. Returns whether the
// builder must hold this cycle.
bool Model::Impl::packer_edge(int64_t edge) {
  size_t output_count = packer_output.size();
  size_t input_count = encoder_input.size();
  bool builder_full = builder_output.valid;

  // Move the head of the output buffer into the block queue; a discard marker just leaves
  if (output_count > 0) {
    const PackerOutput& head = packer_output.front();
    if (head.marker || static_cast<int>(block_queue.size()) < timing::kBlockQueueDepth) {
      if (!head.marker) block_queue.push_back({edge, head.event_serial, head.event_end});

      // Count the event once its end block is in the block queue; a read released later sees it
      if (head.event_end) ++events_sent;

      // Free the tag once its event end is in the block queue, or its discard marker has left
      if (head.free_tag >= 0) {
        tags[head.free_tag].state = kTagFree;
        tags[head.free_tag].free_edge = edge + 1;
      }
      packer_output.pop_front();
    }
  }

  // Packer: a pending second block, then a partial last block in front of the event end, then the item
  EncoderItem& input = encoder_stages[timing::kEncoderStages - 1];
  bool room = static_cast<int>(output_count) < timing::kPackerOutputPlaces;
  bool taken = false;
  if (packer_pending > 0) {
    if (room) {
      packer_output.push_back({false, false, packer_pending_serial, -1});
      --packer_pending;
    }
  } else if (input.valid && input.parts_taken < input.parts.size()) {
    // A part of a clustered item, which leaves the input register with its last part unless it is the
    // item of an event end
    int part_blocks = input.parts[input.parts_taken];
    if (part_blocks == 0 || room) {
      if (part_blocks > 0) {
        packer_output.push_back({false, false, input.event_serial, -1});
        packer_pending = part_blocks - 1;
        packer_pending_serial = input.event_serial;
      }
      ++input.parts_taken;
      if (input.kind != kItemEnd && input.parts_taken == input.parts.size()) taken = true;
    }
  } else if (input.valid && input.kind == kItemEnd && input.partial && !input.flushed) {
    if (room) {
      packer_output.push_back({false, false, input.event_serial, -1});
      input.flushed = true;
    }
  } else if (input.valid) {
    // A record of two parts takes its first part in one step and the rest in the next
    bool first_of_two = input.kind == kItemRecord && input.two_parts && !input.first_taken;
    int part_blocks = input.kind == kItemRecord && input.two_parts && input.first_taken ? input.second_blocks
                                                                                       : input.blocks;
    bool emits = input.kind == kItemEnd || (input.kind == kItemRecord && part_blocks > 0) ||
                 (input.kind == kItemStart && !input.silent);
    if (!emits || room) {
      if (emits && input.kind == kItemEnd) {
        packer_output.push_back({input.silent, !input.silent, input.event_serial, input.free_tag});
      } else if (emits) {
        packer_output.push_back({false, false, input.event_serial, -1});
      }
      if (emits && input.kind == kItemRecord) {
        packer_pending = part_blocks - 1;
        packer_pending_serial = input.event_serial;
      }
      if (first_of_two) {
        input.first_taken = true;
      } else {
        taken = true;
      }
    }
  }

  // Code stages and the packer's input register move together, bubbles included
  if (!input.valid || taken) {
    for (int stage = timing::kEncoderStages - 1; stage > 0; --stage) encoder_stages[stage] = encoder_stages[stage - 1];
    encoder_stages[0] = EncoderItem{};
    if (input_count > 0) {
      encoder_stages[0] = encoder_input.front();
      encoder_input.pop_front();
    }

    // A dropped record reports its loss in its first cycle in the packer's input register
    const EncoderItem& arrived = encoder_stages[timing::kEncoderStages - 1];
    if (arrived.valid && arrived.loss_column >= 0) {
      report_loss(arrived.loss_column, arrived.loss_counter, arrived.loss_amount, edge + 1);
    }
  }

  // The builder's output register passes its item on, and the builder steps, while the input buffer has room
  bool step = !builder_full || static_cast<int>(input_count) < timing::kEncoderInputItems;
  if (builder_full && step && builder_output.enters_input) encoder_input.push_back(builder_output);
  if (step) builder_output = EncoderItem{};
  return !step;
}

// busy_o in cycle x + 1 follows the queue level in cycle x
void Model::Impl::update_busy() {
  int level = static_cast<int>(block_queue.size());
  if (level >= regs[kRegBusyHigh]) {
    busy_state = true;
  } else if (level <= regs[kRegBusyLow]) {
    busy_state = false;
  }
}

// Read queue to event builder

void Model::Impl::move_non_owner_reads(int64_t edge) {
  if (read_queue.empty() || read_queue.front().kind != kReadNonOwner) return;
  if (edge < read_queue.front().decode_edge + timing::kNonOwnerLeaveEdges || edge < read_queue_leave_edge) return;
  if (static_cast<int>(evb_reads.size()) >= timing::kEvbWaitingReads) return;

  // Move one read per cycle at most
  Read read = read_queue.front();
  read_queue.pop_front();
  read_queue_leave_edge = edge + timing::kReadLeaveGapEdges;
  read_queue_owner_edge = edge + timing::kOwnerLeaveGapEdges;
  if (!timing::kNonOwnerPlaceUntilEventEnd) --non_owner_places;
  read.available_edge = edge + timing::kEvbReadEdges;
  evb_reads.push_back(read);
}

void Model::Impl::evb_start(const Read& read, int64_t edge) {
  evb.read = read;
  evb.event = Event{};
  evb.stream = BitStream{};
  evb.column = 0;
  evb.last_record_column = -1;
  evb.previous_q = -1;
  evb.dropping = false;
  evb.record_open = false;
  evb.hits = 0;
  evb.serial = event_serial++;

  // Header fields known at the start
  Event& event = evb.event;
  event.tag = read.tag;
  event.busy = busy_out;
  event.tot_present = !(regs[kRegEncCtrl] & 1);
  event.toa_present = (regs[kRegTotCtrl] >> timing::kToaEnableBit) & 1;
  event.tag_unknown = read.kind == kReadNonOwner;
  event.tag_unknown_end = event.tag_unknown;
  event.bcid_known = read.kind != kReadNonOwner && read.bcid_known;
  event.bcid = event.bcid_known ? read.bcid : -1;
  event.matrix_reset_start = read.matrix_reset_start;
  event.matrix_reset_end = read.matrix_reset_start || read.closed_by_reset;
  event.read_edge = read.decode_edge;
  event.start_edge = edge;
  event.dispatch_bc = read.dispatch_bc;
  event.stream = read.stream;
  event.frame_code = read.stream ? read.frame_code : 0;
  event.clustered = !read.stream && ((regs[kRegEncCtrl] >> timing::kEncCtrlClusterBit) & 1);
  evb.clustered = event.clustered && read.kind == kReadOwner;
  evb.run_column = -1;
  evb.run_open.fill(false);
  evb.reference_row.fill(0);
  evb.truncate = event.busy;
  evb.cap_bits = static_cast<int64_t>(regs[kRegSizeCap]) * 64;

  EncoderItem start;
  start.kind = kItemStart;
  start.silent = read.kind == kReadDiscard;
  make_item(start);
  if (read.kind == kReadNonOwner || read.closed_by_reset) {
    evb.stage = kEvbTrailer;
    evb.action_edge = edge + timing::kEvbEmptyEventEndEdges;
  } else {
    evb.stage = kEvbStream;
    evb.action_edge = edge + timing::kEvbFirstBeatEdges;
  }
}

void Model::Impl::evb_take(const Beat& beat, int64_t edge) {
  Column& column = columns[evb.column];
  column.credit_returns.push_back(edge / timing::kEdgesPerBc + timing::kCreditReturnBcs);
  if (beat.empty) return;
  if (evb.clustered) {
    evb_take_clustered(beat);
    return;
  }

  // Decide a record on its first beat, with the length of the whole record
  int hits = popcount16(beat.record.hitmap);
  int64_t before = evb.stream.bits / 64;
  if (beat.region_first) {
    evb.dropping_record = true;
    evb.dropped_hits = static_cast<uint32_t>(hits);
    if (evb.read.kind == kReadDiscard) {
      evb.dropped_counter = kCounterTagTimeout;
    } else {
      if (!evb.dropping && evb.truncate && evb.stream.bits + record_bits(beat.record, evb.column) > evb.cap_bits) {
        evb.dropping = true;
      }
      evb.dropped_counter = kCounterTruncated;
      evb.dropping_record = evb.dropping;
    }
  }

  // Hold the beats of an entry before its last one, until its record is whole
  if (!beat.region_final) {
    if (!evb.dropping_record) {
      evb.record_open = true;
      evb.open_record = beat.record;
    }
    hold_beat();
    return;
  }
  evb.record_open = false;

  // A dropped record is an item without blocks that carries its loss report
  if (evb.dropping_record) {
    EncoderItem dropped;
    dropped.kind = kItemRecord;
    dropped.loss_column = evb.column;
    dropped.loss_counter = evb.dropped_counter;
    dropped.loss_amount = evb.dropped_hits;
    make_item(dropped);
    return;
  }

  // Code the whole record; the packer offers the blocks that each of its parts completes
  int64_t start_bits = evb.stream.bits;
  encode_head(beat.record, evb.column);
  evb.hits += popcount16(beat.record.hitmap);
  encode_fields(beat.record);
  int64_t first_end = std::min<int64_t>(evb.stream.bits, start_bits + timing::kPackPartBits);
  EncoderItem record;
  record.kind = kItemRecord;
  record.blocks = static_cast<int>(first_end / 64 - before);
  record.two_parts = evb.stream.bits > first_end;
  record.second_blocks = static_cast<int>(evb.stream.bits / 64 - first_end / 64);
  make_item(record);
}

// One cycle of the column merge: empty markers of the current tag are passed at no cost, before and
// after the one beat taken in the cycle
void Model::Impl::evb_stream(int64_t edge) {
  bool taken = false;
  while (true) {
    while (evb.column < num_columns) {
      std::deque<FifoItem>& fifo = columns[evb.column].fifo;
      if (fifo.empty() || fifo.front().visible_edge > edge || !fifo.front().beat.empty) break;
      Beat marker = fifo.front().beat;
      fifo.pop_front();
      evb_take(marker, edge);
      ++evb.column;
    }
    if (evb.column == num_columns) {
      evb.stage = kEvbTrailer;
      evb.action_edge = edge + timing::kEvbEndAfterLastBeatEdges;
      return;
    }
    if (taken) return;

    std::deque<FifoItem>& fifo = columns[evb.column].fifo;
    if (fifo.empty() || fifo.front().visible_edge > edge) return;
    Beat beat = fifo.front().beat;
    fifo.pop_front();
    evb_take(beat, edge);
    taken = true;
    if (!beat.last) return;
    ++evb.column;
  }
}

void Model::Impl::evb_finish(int64_t edge) {
  const Read& read = evb.read;
  Event& event = evb.event;

  // Close the event; the packer flushes a partial last data block in front of the end block, and a
  // discard read ends with a marker
  EncoderItem end;
  if (evb.clustered) end = cluster_item(end_open_runs(), evb.run_column, kItemEnd);
  end.kind = kItemEnd;
  end.silent = read.kind == kReadDiscard;
  end.partial = evb.stream.bits % 64 != 0;
  end.free_tag = read.kind == kReadNonOwner ? -1 : read.tag;
  make_item(end);
  if (read.kind != kReadDiscard) {
    int64_t blocks = (evb.stream.bits + 63) / 64;
    event.hit_count = static_cast<int>(std::min<int64_t>(evb.hits, 65535));
    event.data_blocks = static_cast<int>(blocks);
    event.last_valid_bits = blocks ? static_cast<int>(evb.stream.bits - 64 * (blocks - 1)) : 0;
    event.truncated = evb.dropping;
    event.payload = evb.stream.words;
    event.end_edge = edge;
    events.push_back(event);
    event_sent.push_back({evb.serial, kNever});
  }

  // Give back the read's place
  if (read.kind == kReadNonOwner) {
    if (timing::kNonOwnerPlaceUntilEventEnd) --non_owner_places;
  } else {
    --owner_places;
  }
  evb.stage = kEvbIdle;
  evb.next_start_edge = edge + timing::kEvbNextEventEdges;
}

void Model::Impl::evb_edge(int64_t edge) {
  if (packer_edge(edge)) {
    if (evb.action_edge > edge) ++evb.action_edge;
    if (evb.next_start_edge > edge) ++evb.next_start_edge;
    return;
  }

  switch (evb.stage) {
    case kEvbIdle:
      if (evb_reads.empty() || evb_reads.front().available_edge > edge || edge < evb.next_start_edge) return;
      evb_start(evb_reads.front(), edge);
      evb_reads.pop_front();
      return;
    case kEvbStream:
      if (edge >= evb.action_edge) evb_stream(edge);
      return;
    case kEvbTrailer:
      if (edge >= evb.action_edge) evb_finish(edge);
      return;
  }
}

void Model::Impl::close_reads_for_matrix_reset(int64_t edge) {
  for (Column& column : columns) column.fifo.clear();

  // Drop a record whose last beat was cut
  evb.record_open = false;
  // An end sent in this very cycle had all its beats, and goes out unflagged
  bool end_pending = evb.stage == kEvbTrailer && evb.action_edge > edge;
  if (evb.stage == kEvbStream || (end_pending && evb.read.kind != kReadNonOwner)) {
    evb.event.matrix_reset_end = true;
  }
  if (evb.stage == kEvbStream) {
    evb.stage = kEvbTrailer;
    evb.action_edge = edge + 1;
  }
  for (Read& read : evb_reads) {
    if (read.kind != kReadNonOwner) read.closed_by_reset = true;
  }
  for (Read& read : read_queue) {
    if (read.kind != kReadNonOwner && timing::kFlagQueuedReadsAtMatrixReset) read.matrix_reset_start = true;
  }
  for (TagEntry& entry : tags) {
    if (entry.state == kTagPending) entry.matrix_reset = true;
  }
}

// Monitor words and service slots

void Model::Impl::offer_monitor_word(int64_t edge) {
  if (edge % timing::kEdgesPerBc != timing::kMonitorOfferPhase) return;
  if (!monitor_enabled || monitor_offered || edge < monitor_next_offer_edge || edge < monitor_free_edge) return;
  int64_t cycle = static_cast<int64_t>(num_columns) * kNumColumnCounters + config.num_entries + 1;
  monitor_offered_position = monitor_position;
  monitor_position = (monitor_position + 1) % cycle;
  monitor_offered = true;
  monitor_next_offer_edge = timing::kEdgesPerBc * (edge / timing::kEdgesPerBc + 1);
  monitor_visible_edge = edge + timing::kMonitorOfferEdges;
}

bool Model::Impl::service_ready(int64_t edge) const {
  if (!service_pending.empty() && service_pending.front().ready_edge <= edge) return true;
  return monitor_offered && edge >= monitor_visible_edge;
}

void Model::Impl::fill_monitor_word(int64_t position, int64_t edge) {
  int64_t counter_words = static_cast<int64_t>(num_columns) * kNumColumnCounters;
  if (position < counter_words) {
    int column = static_cast<int>(position / kNumColumnCounters);
    int counter = static_cast<int>(position % kNumColumnCounters);
    monitor_words.push_back({kServiceMonitorWord, 8 * column + counter, counter_snapshot[column][counter], edge});
  } else {
    int bin = static_cast<int>(position - counter_words);
    monitor_words.push_back({kServiceMonitorWord, 0x8000 + bin, histogram_snapshot[bin], edge});
  }
}

// A monitor word carries its counter as it stood at the end of the BC before the one in which its slot
// is decided, which is the snapshot taken at the start of this BC
void Model::Impl::send_service(int64_t edge) {
  if (!service_pending.empty() && service_pending.front().ready_edge <= edge) {
    service_pending.pop_front();
    ++register_read_sent;
    return;
  }
  monitor_offered = false;
  monitor_free_edge = edge + timing::kMonitorTakenEdges;
  fill_monitor_word(monitor_offered_position, edge);
}

// Gearbox cycle of the last byte of the stripe being decided
int64_t Model::Impl::last_byte_edge() const {
  if (gearbox_start == kNever) return kNever;
  return gearbox_start + (timing::kBlockBits * (stripe_index + 1) - 1) / timing::kLaneBits;
}

// Gearbox cycle in which the lanes start the blocks of a stripe
int64_t Model::Impl::gearbox_block_start(int64_t stripe) const {
  return gearbox_start + timing::kBlockBits * stripe / timing::kLaneBits;
}

void Model::Impl::decide_slot(int64_t edge) {
  // Start a stripe, on the new lanes with an alignment stripe after a change of LANES
  if (stripe_lane == 0) {
    if (lanes_change) {
      lanes = lane_count(regs[kRegLanes]);
      slots_since_reserved = 0;
      stripes_since_align = 0;
      lanes_change = false;
    }

    // Align the first stripe, and a later one once the last alignment stripe lies A stripes before it,
    // with A as it stood when lane 0 of the stripe before was decided
    stripe_alignment = stripes_since_align == 0 || stripes_since_align >= align_period;
    stripes_since_align = stripe_alignment ? 1 : stripes_since_align + 1;
    align_period = std::max<int>(regs[kRegAlignPeriod] & 0xFF, timing::kAlignPeriodMin);
    stripe_width = lanes;
  }

  // Reserve the slot once R - 1 slots have passed since the last reserved one, with R as it is now
  int ratio = std::max<int>(regs[kRegServiceRatio] & 0xFF, timing::kServiceRatioMin);
  bool reserved = slots_since_reserved >= ratio - 1;
  slots_since_reserved = reserved ? 0 : slots_since_reserved + 1;
  char kind = stripe_alignment ? 'A' : 'I';
  int level = static_cast<int>(block_queue.size());
  int64_t queued_edge = block_queue.empty() ? -1 : block_queue.front().edge;
  bool register_read = !service_pending.empty() && service_pending.front().ready_edge <= edge;
  if (!stripe_alignment) {
    if (reserved && service_ready(edge)) {
      kind = register_read ? 'S' : 'M';
      send_service(edge);
    } else if (!block_queue.empty() && block_queue.front().edge + timing::kQueueToSlotEdges <= edge) {
      Block block = block_queue.front();
      block_queue.pop_front();
      kind = block.event_end ? 'E' : 'B';
      if (block.event_end) {
        for (auto& sent : event_sent) {
          if (sent.first == block.event_serial) sent.second = last_byte_edge();
        }
      }
    } else if (service_ready(edge)) {
      kind = register_read ? 'S' : 'M';
      send_service(edge);
    }
  }
  if (kind == 'M') monitor_sent.push_back(last_byte_edge());
  if (slot_trace) slot_trace(edge, kind, level, queued_edge);

  // Next lane in the next cycle; the next stripe no more than two stripes ahead of the gearboxes
  next_decision_edge = edge + 1;
  if (++stripe_lane < stripe_width) return;
  if (stripe_index == 0) gearbox_start = edge + timing::kSlotToLaneEdges + 1;
  ++stripe_index;
  stripe_lane = 0;
  if (stripe_index >= timing::kStripesAhead) {
    int64_t started = gearbox_block_start(stripe_index - timing::kStripesAhead);
    next_decision_edge = std::max(next_decision_edge, started + timing::kStripeDecideAfterStartEdges);
  }
}

void Model::Impl::output_edge(int64_t edge) {
  if (edge >= next_decision_edge) decide_slot(edge);
}

}  // namespace jr
