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

int region_code_bits(int step) {
  if (step == 1) return 1;
  if (step >= 2 && step <= 9) return 5;
  return 10;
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

// Hit data coding

int64_t Model::Impl::record_bits(const Record& record, int column) const {
  bool new_column = column != evb.last_record_column;
  int step = record.q - (new_column ? -1 : evb.previous_q);
  int64_t bits = 1 + (new_column ? 6 : 0) + region_code_bits(step) + tree_bits(record.hitmap, 0, kPixelsPerRegion);
  if (evb.event.tot_present) bits += 4 * popcount16(record.hitmap);
  return bits;
}

void Model::Impl::encode_record(const Record& record, int column) {
  BitStream& stream = evb.stream;
  bool new_column = column != evb.last_record_column;
  int step = record.q - (new_column ? -1 : evb.previous_q);

  // Write the address
  stream.put(new_column ? 1 : 0, 1);
  if (new_column) stream.put(static_cast<uint64_t>(column), 6);
  if (step == 1) {
    stream.put(1, 1);
  } else if (step >= 2 && step <= 9) {
    stream.put(1, 2);
    stream.put(static_cast<uint64_t>(step - 2), 3);
  } else {
    stream.put(0, 2);
    stream.put(static_cast<uint64_t>(record.q), 8);
  }

  // Write the hitmap tree and the ToT
  put_tree(stream, record.hitmap, 0, kPixelsPerRegion);
  for (int pixel = 0; pixel < kPixelsPerRegion; ++pixel) {
    if (!(record.hitmap >> pixel & 1)) continue;
    int tot = evb.event.tot_present ? record.tot[pixel] : 0;
    if (evb.event.tot_present) stream.put(static_cast<uint64_t>(tot), 4);
    int pixel_col = column * 8 + (record.q & 1) * 4 + (pixel & 3);
    int pixel_row = (record.q >> 1) * 4 + (pixel >> 2);
    evb.event.hits.push_back({pixel_col, pixel_row, tot});
  }
  evb.last_record_column = column;
  evb.previous_q = record.q;
}

// Block queue

void Model::Impl::push_blocks(int64_t edge, int count, bool event_end) {
  for (int block = 0; block < count; ++block) {
    encoder_pipe.push_back({edge, evb.serial, event_end && block == count - 1});
  }
}

bool Model::Impl::stalled() const {
  return static_cast<int>(block_queue.size() + encoder_pipe.size()) >= timing::kQueueStallLevel;
}

// busy_o in cycle x is this state after cycle x - 1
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
  while (!read_queue.empty() && read_queue.front().kind == kReadNonOwner && read_queue.front().decode_edge <= edge) {
    Read read = read_queue.front();
    read_queue.pop_front();
    if (!timing::kNonOwnerPlaceUntilEventEnd) --non_owner_places;
    read.available_edge = edge + timing::kEvbReadEdges;
    evb_reads.push_back(read);
  }
}

void Model::Impl::evb_start(const Read& read, int64_t edge) {
  evb.read = read;
  evb.event = Event{};
  evb.stream = BitStream{};
  evb.column = 0;
  evb.last_record_column = -1;
  evb.previous_q = -1;
  evb.dropping = false;
  evb.hits = 0;
  evb.serial = event_serial++;

  // Header fields known at the start
  Event& event = evb.event;
  event.tag = read.tag;
  event.busy = busy_out;
  event.tot_present = !(regs[kRegEncCtrl] & 1);
  event.tag_unknown = read.kind == kReadNonOwner;
  event.tag_unknown_end = event.tag_unknown;
  event.bcid_known = read.kind != kReadNonOwner && read.bcid_known;
  event.bcid = event.bcid_known ? read.bcid : -1;
  event.matrix_reset_start = read.matrix_reset_start;
  event.matrix_reset_end = read.matrix_reset_start || read.closed_by_reset;
  event.read_edge = read.decode_edge;
  event.start_edge = edge;
  evb.truncate = event.busy;
  evb.cap_bits = static_cast<int64_t>(regs[kRegSizeCap]) * 64;

  if (read.kind != kReadDiscard) push_blocks(edge + timing::kEncoderEdges, 1, false);
  if (read.kind == kReadNonOwner || read.closed_by_reset) {
    evb.stage = kEvbTrailer;
    evb.action_edge = edge + 1;
  } else {
    evb.stage = kEvbSelect;
    evb.action_edge = edge + timing::kEvbHeaderToSelectEdges;
  }
}

void Model::Impl::evb_take(const Beat& beat, int64_t edge) {
  Column& column = columns[evb.column];
  column.credit_returns.push_back(edge / timing::kEdgesPerBc + timing::kCreditReturnBcs);
  if (!beat.region_final || beat.empty) return;

  int hits = popcount16(beat.record.hitmap);
  if (evb.read.kind == kReadDiscard) {
    count(evb.column, kCounterTagTimeout, hits);
    return;
  }
  if (!evb.dropping && evb.truncate && evb.stream.bits + record_bits(beat.record, evb.column) > evb.cap_bits) {
    evb.dropping = true;
  }
  if (evb.dropping) {
    count(evb.column, kCounterTruncated, hits);
    return;
  }

  // Code the record and queue the blocks it completes
  int64_t before = evb.stream.bits / 64;
  encode_record(beat.record, evb.column);
  evb.hits += hits;
  int completed = static_cast<int>(evb.stream.bits / 64 - before);
  if (completed) push_blocks(edge + timing::kEncoderEdges, completed, false);
}

void Model::Impl::evb_finish(int64_t edge) {
  const Read& read = evb.read;
  Event& event = evb.event;

  // Close the event
  if (read.kind != kReadDiscard) {
    int64_t blocks = (evb.stream.bits + 63) / 64;
    int partial = (evb.stream.bits % 64) != 0 ? 1 : 0;
    push_blocks(edge + timing::kEncoderEdges, partial + 1, true);
    event.hit_count = static_cast<int>(std::min<int64_t>(evb.hits, 65535));
    event.data_blocks = static_cast<int>(blocks);
    event.last_valid_bits = blocks ? static_cast<int>(evb.stream.bits - 64 * (blocks - 1)) : 0;
    event.truncated = evb.dropping;
    event.payload = evb.stream.words;
    event.end_edge = edge;
    events.push_back(event);
    event_sent.push_back({evb.serial, kNever});
    ++events_sent;
  }

  // Free the tag and the read's place
  if (read.kind == kReadNonOwner) {
    if (timing::kNonOwnerPlaceUntilEventEnd) --non_owner_places;
  } else {
    --owner_places;
    tags[read.tag].state = kTagFree;
    tags[read.tag].free_edge = edge + 1;
  }
  evb.stage = kEvbIdle;
  evb.next_start_edge = edge + timing::kEvbNextEventEdges;
}

void Model::Impl::evb_edge(int64_t edge) {
  if (evb.stage == kEvbIdle) {
    if (evb_reads.empty() || evb_reads.front().available_edge > edge || edge < evb.next_start_edge || stalled()) return;
    Read read = evb_reads.front();
    evb_reads.pop_front();
    evb_start(read, edge);
    return;
  }
  if (edge < evb.action_edge || stalled()) return;

  if (evb.stage == kEvbTrailer) {
    evb_finish(edge);
    return;
  }

  // Pass empty markers of the current tag, then stop at the next column with hits
  if (evb.stage == kEvbSelect) {
    while (true) {
      if (evb.column == num_columns) {
        evb_finish(edge);
        return;
      }
      std::deque<FifoItem>& fifo = columns[evb.column].fifo;
      if (fifo.empty() || fifo.front().visible_edge > edge) return;
      if (!fifo.front().beat.empty) break;
      Beat beat = fifo.front().beat;
      fifo.pop_front();
      evb_take(beat, edge);
      ++evb.column;
    }
    evb.stage = kEvbStream;
    evb.action_edge = edge + timing::kEvbSwitchEdges;
    return;
  }

  // Take one beat per cycle up to the column's last beat
  std::deque<FifoItem>& fifo = columns[evb.column].fifo;
  if (fifo.empty() || fifo.front().visible_edge > edge) return;
  Beat beat = fifo.front().beat;
  fifo.pop_front();
  evb_take(beat, edge);
  if (beat.last) {
    ++evb.column;
    evb.stage = kEvbSelect;
    evb.action_edge = edge + 1;
  }
}

void Model::Impl::close_reads_for_matrix_reset(int64_t edge) {
  for (Column& column : columns) column.fifo.clear();
  if (evb.stage == kEvbSelect || evb.stage == kEvbStream) {
    evb.event.matrix_reset_end = true;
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

// Output slots

bool Model::Impl::service_ready(int64_t edge) const {
  if (!service_pending.empty() && service_pending.front().ready_edge <= edge) return true;
  return monitor_enabled;
}

void Model::Impl::send_service(int64_t edge) {
  if (!service_pending.empty() && service_pending.front().ready_edge <= edge) {
    service_pending.pop_front();
    ++register_read_sent;
    return;
  }
  int64_t counter_words = static_cast<int64_t>(num_columns) * kNumColumnCounters;
  int64_t cycle = counter_words + config.num_entries + 1;
  int64_t position = monitor_position++ % cycle;
  if (monitor_position >= cycle) monitor_position = 0;
  if (position < counter_words) {
    int column = static_cast<int>(position / kNumColumnCounters);
    int counter = static_cast<int>(position % kNumColumnCounters);
    monitor_words.push_back({kServiceMonitorWord, 8 * column + counter, columns[column].counters[counter]});
  } else {
    int bin = static_cast<int>(position - counter_words);
    monitor_words.push_back({kServiceMonitorWord, 0x8000 + bin, histogram[bin]});
  }
}

void Model::Impl::output_edge(int64_t edge) {
  while (!encoder_pipe.empty() && encoder_pipe.front().edge <= edge) {
    block_queue.push_back(encoder_pipe.front());
    encoder_pipe.pop_front();
  }
  if (edge < next_stripe_edge) return;

  // Start an alignment stripe on the new lanes after a LANES write
  if (lanes_change) {
    int count = regs[kRegLanes] & 3;
    lanes = count == 0 ? 1 : (count == 1 ? 2 : 4);
    slot_index = 0;
    stripes_since_align = 0;
    lanes_change = false;
  }
  int period = std::max<int>(regs[kRegAlignPeriod] & 0xFF, 1);
  bool alignment = stripes_since_align == 0;
  stripes_since_align = (stripes_since_align + 1) % period;

  int ratio = std::max<int>(regs[kRegServiceRatio] & 0xFF, 2);
  for (int lane = 0; lane < lanes; ++lane) {
    int64_t slot = slot_index++;
    if (alignment) continue;
    if (slot % ratio == ratio - 1 && service_ready(edge)) {
      send_service(edge);
      continue;
    }
    if (!block_queue.empty() && block_queue.front().edge + timing::kQueueToSlotEdges <= edge) {
      Block block = block_queue.front();
      block_queue.pop_front();
      if (block.event_end) {
        for (auto& sent : event_sent) {
          if (sent.first == block.event_serial) sent.second = edge + timing::kSlotToLaneEdges;
        }
      }
      continue;
    }
    if (service_ready(edge)) send_service(edge);
  }

  ++stripe_time;
  next_stripe_edge = stripe_epoch + (timing::kEdgesPerFourBlocks * stripe_time) / 4;
}

}  // namespace jr
