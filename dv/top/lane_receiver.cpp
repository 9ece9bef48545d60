// Lane receiver, deskew and event decoder

#include "lane_receiver.h"

#include <algorithm>
#include <cstdio>

#include "spec_constants.h"

namespace harness {

namespace {

constexpr size_t kRawKeepBits = 4 * kBlockBits;
constexpr int64_t kPeriodSettleEdges = 2 * kBlockQueueDepth * 33 / 4;
constexpr int kSpacingResyncStripes = 4;

int lanes_from_count(int count) { return count == 0 ? 1 : count == 1 ? 2 : 4; }

bool is_alignment(const Block& block) {
  return !block.lost_lock && !block.data && block.valid && block.type() == kBlockAlignment;
}

int alignment_sequence(const Block& block) { return static_cast<int>((block.payload >> 16) & 0xFFFF); }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%016llx", static_cast<unsigned long long>(value));
  return text;
}

class BitReader {
 public:
  BitReader(const std::vector<uint8_t>& bits, size_t size) : bits_(bits), size_(size) {}
  bool done() const { return position_ >= size_; }
  size_t position() const { return position_; }
  bool overrun() const { return overrun_; }

  // Read a field, most significant bit first
  int read(int width) {
    int value = 0;
    for (int i = 0; i < width; i++) {
      if (position_ >= size_) {
        overrun_ = true;
        return 0;
      }
      value = (value << 1) | bits_[position_++];
    }
    return value;
  }

 private:
  const std::vector<uint8_t>& bits_;
  size_t size_;
  size_t position_ = 0;
  bool overrun_ = false;
};

void decode_tree(BitReader& reader, int low, int size, uint16_t& hitmap) {
  if (size == 1) {
    hitmap |= static_cast<uint16_t>(1u << low);
    return;
  }
  bool first = true;
  bool second = false;
  if (reader.read(1)) {
    first = reader.read(1) == 1;
    second = true;
  }
  if (first) decode_tree(reader, low, size / 2, hitmap);
  if (second) decode_tree(reader, low + size / 2, size / 2, hitmap);
}

}  // namespace

void LaneReceiver::push_byte(uint8_t byte, int64_t edge) {
  for (int bit = 0; bit < kLaneWidth; bit++) raw_.push_back((byte >> bit) & 1);
  process(edge);
}

void LaneReceiver::expect_restart() {
  blocks_.clear();
  locked_ = false;
  streak_ = 0;
  restart_ = true;
  history_ = ~0ull;
}

uint64_t LaneReceiver::descramble(size_t position) {
  // A lane that starts after sending zeros goes on from the scrambler state it
  // held (all ones after a reset); after a lock lost in mid-stream, the history
  // is rebuilt from the bits sent before
  if (restart_) {
    bool after_zeros = position < kBlockBits;
    if (!after_zeros) {
      after_zeros = true;
      for (size_t i = position - kBlockBits; i < position; i++) after_zeros = after_zeros && raw_[i] == 0;
    }
    if (!after_zeros) {
      for (size_t i = position - kPayloadBits; i < position; i++) history_ = (history_ << 1) | raw_[i];
    }
    restart_ = false;
  }

  // Undo x^58 + x^39 + 1, payload bit 0 first
  uint64_t payload = 0;
  for (int bit = 0; bit < kPayloadBits; bit++) {
    uint64_t scrambled = raw_[position + 2 + bit];
    uint64_t plain = scrambled ^ ((history_ >> (kScramblerTapNear - 1)) & 1) ^
                     ((history_ >> (kScramblerTapFar - 1)) & 1);
    history_ = (history_ << 1) | scrambled;
    payload |= plain << bit;
  }
  return payload;
}

void LaneReceiver::emit_block(size_t position, int64_t edge) {
  Block block;
  block.valid = raw_[position] != raw_[position + 1];
  block.data = raw_[position] == 0 && raw_[position + 1] == 1;
  block.payload = descramble(position);
  block.edge = edge;
  blocks_.push_back(block);
}

void LaneReceiver::process(int64_t edge) {
  while (raw_.size() >= position_ + kBlockBits) {
    bool valid = raw_[position_] != raw_[position_ + 1];

    // Hunt: count good headers at one offset; on a bad one, try the next
    // offset from where the streak began, so a lock found late loses no block
    if (!locked_) {
      if (!valid) {
        position_ = streak_ > 0 ? streak_start_ + 1 : position_ + 1;
        streak_ = 0;
        continue;
      }
      if (streak_ == 0) streak_start_ = position_;
      streak_++;
      position_ += kBlockBits;
      if (streak_ < kBlockLockHeaders) continue;

      // Deliver the blocks that made the lock, so none is lost to the hunt
      locked_ = true;
      locks_++;
      restart_ = true;
      for (size_t start = streak_start_; start < position_; start += kBlockBits) emit_block(start, edge);
      continue;
    }

    // Locked: pass blocks on, and drop lock at the first bad header
    if (valid) {
      emit_block(position_, edge);
      position_ += kBlockBits;
      continue;
    }
    Block marker;
    marker.lost_lock = true;
    marker.edge = edge;
    blocks_.push_back(marker);
    locked_ = false;
    lock_losses_++;
    streak_ = 0;
    position_++;
  }

  // Trim the raw buffer, keeping bits for the descrambler history
  size_t keep_from = locked_ || streak_ == 0 ? position_ : streak_start_;
  if (keep_from > 2 * kRawKeepBits) {
    size_t cut = keep_from - kRawKeepBits;
    raw_.erase(raw_.begin(), raw_.begin() + static_cast<std::ptrdiff_t>(cut));
    position_ -= cut;
    streak_start_ = streak_start_ >= cut ? streak_start_ - cut : 0;
  }
}

bool decode_hit_data(const std::vector<uint8_t>& bits, size_t valid_bits, bool tot_present,
                     int core_cols, int region_rows, std::vector<ReceivedHit>& hits,
                     std::string& error, int offset_bits, bool toa_present) {
  BitReader reader(bits, valid_bits);
  bool frame_event = offset_bits > 0;
  int previous_column = -1;
  int previous_region = -1;
  int previous_offset = -1;
  bool first = true;
  while (!reader.done()) {
    size_t record_start = reader.position();
    char where[64];
    std::snprintf(where, sizeof(where), " (record at bit %zu)", record_start);

    // Column
    bool new_column = reader.read(1) == 1;
    if (first && !new_column) {
      error = std::string("first record without a new column") + where;
      return false;
    }
    if (new_column) {
      int column = reader.read(6);
      if (column <= previous_column) {
        error = "core columns not ascending" + std::string(where);
        return false;
      }
      if (column >= core_cols) {
        error = "core column " + std::to_string(column) + " out of range" + where;
        return false;
      }
      previous_column = column;
      previous_region = -1;
    }
    first = false;

    // Region step; a frame event adds 001 for the region of the record before
    int region = 0;
    bool same_region = false;
    if (reader.read(1)) {
      region = previous_region + 1;
    } else if (reader.read(1)) {
      region = previous_region + 2 + reader.read(3);
    } else if (frame_event && reader.read(1)) {
      if (previous_region < 0) {
        error = "step 0 in the first record of a core column" + std::string(where);
        return false;
      }
      region = previous_region;
      same_region = true;
    } else {
      region = reader.read(8);
      if (region <= previous_region) {
        error = "regions not ascending" + std::string(where);
        return false;
      }
      if (region - previous_region <= 9) {
        error = "region step " + std::to_string(region - previous_region) + " sent as a full address" + where;
        return false;
      }
    }
    if (region >= 2 * region_rows) {
      error = "region " + std::to_string(region) + " out of range" + where;
      return false;
    }
    previous_region = region;

    // Window offset, ascending within a region
    int offset = frame_event ? reader.read(offset_bits) : 0;
    if (same_region && offset <= previous_offset) {
      error = "window offset " + std::to_string(offset) + " after " + std::to_string(previous_offset) +
              " in the same region" + where;
      return false;
    }
    previous_offset = offset;

    // Hitmap, then the ToT of every hit, then the ToA of every hit
    uint16_t hitmap = 0;
    decode_tree(reader, 0, kPixelsPerRegion, hitmap);
    size_t first_hit = hits.size();
    for (int pixel = 0; pixel < kPixelsPerRegion; pixel++) {
      if (!(hitmap >> pixel & 1)) continue;
      ReceivedHit hit;
      hit.col = previous_column * kPixelColsPerCoreCol + (region % 2) * kPixelColsPerRegion +
                pixel % kPixelColsPerRegion;
      hit.row = (region / 2) * kPixelRowsPerRegion + pixel / kPixelColsPerRegion;
      hit.tot = tot_present ? reader.read(kFieldBits) : 0;
      hit.offset = offset;
      hits.push_back(hit);
    }
    for (size_t index = first_hit; toa_present && index < hits.size(); index++) {
      hits[index].toa = reader.read(kFieldBits);
      if (hits[index].toa > kToaMax && hits[index].toa != kToaAbsent && !reader.overrun()) {
        error = "ToA code " + std::to_string(hits[index].toa) + ", which is never used" + where;
        return false;
      }
    }
    if (reader.overrun()) {
      error = "record runs past the valid bits" + std::string(where);
      return false;
    }
  }
  return true;
}

bool decode_run_data(const std::vector<uint8_t>& bits, size_t valid_bits, bool tot_present, bool toa_present,
                     int core_cols, int region_rows, std::vector<ReceivedHit>& hits, std::string& error) {
  BitReader reader(bits, valid_bits);
  int pixel_rows = region_rows * kPixelRowsPerRegion;
  int column = -1;
  std::vector<int> reference(kPixelColsPerCoreCol, 0);
  std::vector<int> previous_length(kPixelColsPerCoreCol, 0);
  bool first = true;
  while (!reader.done()) {
    size_t record_start = reader.position();
    char where[64];
    std::snprintf(where, sizeof(where), " (run record at bit %zu)", record_start);

    // Column; a new column restarts the reference rows
    bool new_column = reader.read(1) == 1;
    if (first && !new_column) {
      error = std::string("first run record without a new column") + where;
      return false;
    }
    if (new_column) {
      int next = reader.read(6);
      if (next <= column) {
        error = "core columns not ascending" + std::string(where);
        return false;
      }
      if (next >= core_cols) {
        error = "core column " + std::to_string(next) + " out of range" + where;
        return false;
      }
      column = next;
      std::fill(reference.begin(), reference.end(), 0);
      std::fill(previous_length.begin(), previous_length.end(), 0);
    }
    first = false;

    // Pixel column and row step: 00, 01 and 3 bits of step - 1, or 1 and 9 bits of the step
    int pixel_col = reader.read(kRunPixelColBits);
    int step = 0;
    if (reader.read(1)) {
      step = reader.read(kRunStepLongBits);
      if (step <= kRunStepShortMax && !reader.overrun()) {
        error = "row step " + std::to_string(step) + " sent in the long code" + where;
        return false;
      }
    } else if (reader.read(1)) {
      step = reader.read(kRunStepShortBits) + 1;
    }

    // Length: 0 and 2 bits of n - 1, or 1 and 4 bits of n - 1
    int length = 0;
    if (reader.read(1)) {
      length = reader.read(kRunLengthLongBits) + 1;
      if (length <= kRunLengthShortMax && !reader.overrun()) {
        error = "run length " + std::to_string(length) + " sent in the long code" + where;
        return false;
      }
    } else {
      length = reader.read(kRunLengthShortBits) + 1;
    }
    if (reader.overrun()) {
      error = "run record runs past the valid bits" + std::string(where);
      return false;
    }

    // Place the run; a run that starts right above another is allowed only after a run of 16
    int first_row = reference[pixel_col] + step;
    if (first_row + length > pixel_rows) {
      error = "run of rows " + std::to_string(first_row) + " to " + std::to_string(first_row + length - 1) +
              " out of range" + where;
      return false;
    }
    if (step == 0 && previous_length[pixel_col] > 0 && previous_length[pixel_col] < kRunPixelsMax) {
      error = "run at row " + std::to_string(first_row) + " continues a run of " +
              std::to_string(previous_length[pixel_col]) + " pixels" + where;
      return false;
    }
    reference[pixel_col] = first_row + length;
    previous_length[pixel_col] = length;

    // ToT of every pixel from the bottom up, then the ToA of every pixel
    size_t first_hit = hits.size();
    for (int pixel = 0; pixel < length; pixel++) {
      ReceivedHit hit;
      hit.col = column * kPixelColsPerCoreCol + pixel_col;
      hit.row = first_row + pixel;
      hit.tot = tot_present ? reader.read(kFieldBits) : 0;
      hits.push_back(hit);
    }
    for (size_t index = first_hit; toa_present && index < hits.size(); index++) {
      hits[index].toa = reader.read(kFieldBits);
      if (hits[index].toa > kToaMax && hits[index].toa != kToaAbsent && !reader.overrun()) {
        error = "ToA code " + std::to_string(hits[index].toa) + ", which is never used" + where;
        return false;
      }
    }
    if (reader.overrun()) {
      error = "run record runs past the valid bits" + std::string(where);
      return false;
    }
  }
  return true;
}

BlockStream::BlockStream(int core_cols, int region_rows, ErrorReport report)
    : core_cols_(core_cols), region_rows_(region_rows), report_(std::move(report)) {}

void BlockStream::error(const std::string& message) { report_("lanes: " + message); }

void BlockStream::expect_restart() {
  for (auto& lane : lanes_) lane.expect_restart();
  aligned_ = false;
  restart_ = true;
  last_sequence_ = -1;
  last_alignment_stripe_ = -1;
  in_event_ = false;
  event_bits_.clear();
}

void BlockStream::set_align_period(int stripes, int64_t edge) {
  // Blocks already queued at a change still follow the old period, so the
  // spacing is not checked until they have left the lanes
  int period = stripes < kAlignPeriodMin ? kAlignPeriodMin : stripes;
  if (period != align_period_) {
    period_changed_edge_ = edge;
    spacing_checks_skipped_ = kSpacingResyncStripes;
  }
  align_period_ = period;
}

bool BlockStream::try_align() {
  // Find an alignment block on lane 0
  auto& first = lanes_[0].blocks();
  while (!first.empty() && !is_alignment(first.front())) {
    const Block& block = first.front();
    if (!block.lost_lock && block.valid && (block.data || block.type() != kBlockIdle)) {
      discarded_before_alignment_++;
      if (!restart_) error("block of type " + hex(block.payload) + " lost before lane alignment");
    }
    first.pop_front();
  }
  if (first.empty()) return false;
  int count = static_cast<int>((first.front().payload >> 10) & 3);
  int lanes = lanes_from_count(count);
  int sequence = alignment_sequence(first.front());

  // Find the same sequence number on every other active lane; a lane that
  // is already past it makes lane 0 wait for the next alignment stripe
  for (int lane = 1; lane < lanes; lane++) {
    auto& queue = lanes_[lane].blocks();
    while (!queue.empty() &&
           !(is_alignment(queue.front()) && alignment_sequence(queue.front()) == sequence)) {
      if (is_alignment(queue.front()) &&
          ((alignment_sequence(queue.front()) - sequence) & 0xFFFF) < 0x8000) {
        first.pop_front();
        return false;
      }
      queue.pop_front();
    }
    if (queue.empty()) return false;
  }

  // The sequence starts at 0 after a reset; slots count from 0 after a reset or a change of lanes
  bool lanes_changed = !restart_ && count != active_count_;
  if (restart_ && sequence != 0) {
    error("first alignment stripe after the reset carries sequence " + std::to_string(sequence));
  }
  if (restart_ || lanes_changed) slot_ = 0;
  if (lanes_changed) last_alignment_stripe_ = -1;
  restart_ = false;
  active_lanes_ = lanes;
  active_count_ = count;
  aligned_ = true;
  return true;
}

void BlockStream::process() {
  while (true) {
    // Lanes outside the active set carry nothing
    if (!aligned_ && !try_align()) return;
    for (int lane = active_lanes_; lane < kNumLanes; lane++) lanes_[lane].blocks().clear();

    bool ready = true;
    for (int lane = 0; lane < active_lanes_; lane++) ready = ready && !lanes_[lane].blocks().empty();
    if (!ready) return;

    // A LANES write, even of the same lane count, starts with an alignment stripe on lane 0
    const Block& head = lanes_[0].blocks().front();
    if (is_alignment(head) && static_cast<int>((head.payload >> 10) & 3) != active_count_) {
      aligned_ = false;
      continue;
    }

    // Take one stripe
    Block stripe[kNumLanes];
    bool lost = false;
    for (int lane = 0; lane < active_lanes_; lane++) {
      stripe[lane] = lanes_[lane].blocks().front();
      lanes_[lane].blocks().pop_front();
      lost = lost || stripe[lane].lost_lock;
    }
    if (lost) {
      error("an active lane lost block lock");
      aligned_ = false;
      restart_ = true;
      continue;
    }

    // Check an alignment stripe
    if (is_alignment(stripe[0])) {
      int sequence = alignment_sequence(stripe[0]);
      for (int lane = 0; lane < active_lanes_; lane++) {
        const Block& block = stripe[lane];
        if (!is_alignment(block) || alignment_sequence(block) != sequence ||
            static_cast<int>((block.payload >> 8) & 3) != lane) {
          error("alignment stripe broken on lane " + std::to_string(lane) + ": " + hex(block.payload));
        }
      }
      if (last_sequence_ >= 0 && sequence != ((last_sequence_ + 1) & 0xFFFF)) {
        error("alignment sequence " + std::to_string(sequence) + " after " +
              std::to_string(last_sequence_));
      }
      // The group count in flight at a period write is not specified, so the
      // spacing is checked again once one spacing has matched the new period
      int64_t spacing = stripe_ - last_alignment_stripe_;
      if (spacing_checks_skipped_ > 0) {
        spacing_checks_skipped_ = spacing == align_period_ ? 0 : spacing_checks_skipped_ - 1;
      }
      bool settled = stripe[0].edge > period_changed_edge_ + kPeriodSettleEdges && spacing_checks_skipped_ == 0;
      if (settled && last_alignment_stripe_ >= 0 && spacing != align_period_) {
        error("alignment stripes " + std::to_string(spacing) +
              " stripes apart, expected " + std::to_string(align_period_));
      }
      last_sequence_ = sequence;
      last_alignment_stripe_ = stripe_;
      alignment_stripes_++;
      stripe_++;
      if (trace_) {
        for (int lane = 0; lane < active_lanes_; lane++) trace_(stripe[lane].edge, slot_ + lane, 'A');
      }
      slot_ += active_lanes_;
      continue;
    }

    // Pass the blocks on in slot order
    for (int lane = 0; lane < active_lanes_; lane++) {
      if (is_alignment(stripe[lane])) error("alignment block outside an alignment stripe");
      else take_block(stripe[lane]);
      slot_++;
    }
    stripe_++;
  }
}

void BlockStream::take_block(const Block& block) {
  blocks_++;
  if (trace_) {
    char kind = 'B';
    if (!block.data) {
      switch (block.type()) {
        case kBlockIdle: kind = 'I'; break;
        case kBlockEventEnd: kind = 'E'; break;
        case kBlockService: kind = ((block.payload >> 8) & 0xFF) == kServiceRegisterRead ? 'S' : 'M'; break;
        default: break;
      }
    }
    trace_(block.edge, slot_, kind);
  }
  bool reserved = slot_ % service_ratio_ == service_ratio_ - 1;

  // Data block
  if (block.data) {
    data_blocks_++;
    if (reserved) event_blocks_in_reserved_++;
    if (!in_event_) {
      error("data block outside an event: " + hex(block.payload));
      return;
    }
    event_.received_data_blocks++;
    for (int bit = 0; bit < kPayloadBits; bit++) event_bits_.push_back((block.payload >> bit) & 1);
    return;
  }

  // Control blocks
  uint64_t payload = block.payload;
  switch (block.type()) {
    case kBlockIdle:
      idle_blocks_++;
      if (payload >> 8) error("idle block with payload " + hex(payload));
      return;

    case kBlockService: {
      ServiceWord word;
      word.kind = static_cast<int>((payload >> 8) & 0xFF);
      word.index = static_cast<int>((payload >> 16) & 0xFFFF);
      word.value = static_cast<uint32_t>(payload >> 32);
      word.edge = block.edge;
      word.slot = slot_;
      word.reserved_slot = reserved;
      service_blocks_++;
      if (reserved) service_in_reserved_++;
      if (word.kind != kServiceRegisterRead && word.kind != kServiceMonitorWord) {
        error("service block of kind " + std::to_string(word.kind));
      }
      service_words_.push_back(word);
      return;
    }

    case kBlockEventStart:
      if (reserved) event_blocks_in_reserved_++;
      if (in_event_) error("event start inside an event of tag " + std::to_string(event_.tag));
      if (payload & ~0x1FFFFF3FFFull) error("event start with unused bits set: " + hex(payload));
      event_ = ReceivedEvent();
      event_.tag = static_cast<int>((payload >> 8) & 63);
      event_.bcid = static_cast<int>((payload >> 16) & 0xFFF);
      event_.busy = (payload >> 28) & 1;
      event_.tag_unknown = (payload >> 29) & 1;
      event_.matrix_reset_start = (payload >> 30) & 1;
      event_.tot_present = (payload >> 31) & 1;
      event_.stream = (payload >> 32) & 1;
      event_.frame_code = static_cast<int>((payload >> 33) & 3);
      event_.toa_present = (payload >> 35) & 1;
      event_.clustered = (payload >> 36) & 1;
      if (!event_.stream && event_.frame_code != 0) {
        error("event start of tag " + std::to_string(event_.tag) + " carries a frame length code without STREAM");
      }
      if (event_.stream && event_.clustered) {
        error("frame event of tag " + std::to_string(event_.tag) + " carries CLUSTERED");
      }
      event_.start_edge = block.edge;
      event_bits_.clear();
      in_event_ = true;
      return;

    case kBlockEventEnd: {
      if (reserved) event_blocks_in_reserved_++;
      if (!in_event_) {
        error("event end outside an event: " + hex(payload));
        return;
      }
      in_event_ = false;
      if (payload & ~0x0FFFF77FFFFF3FFFull) error("event end with unused bits set: " + hex(payload));
      event_.tag_end = static_cast<int>((payload >> 8) & 63);
      event_.hit_count = static_cast<int>((payload >> 16) & 0xFFFF);
      event_.last_valid_bits = static_cast<int>((payload >> 32) & 0x7F);
      event_.truncated = (payload >> 40) & 1;
      event_.matrix_reset_end = (payload >> 41) & 1;
      event_.tag_unknown_end = (payload >> 42) & 1;
      event_.data_blocks = static_cast<int>((payload >> 44) & 0xFFFF);
      event_.end_edge = block.edge;

      // Check the structure against the event end
      std::string where = "event of tag " + std::to_string(event_.tag) + ": ";
      if (event_.tag_end != event_.tag) error(where + "event end carries tag " + std::to_string(event_.tag_end));
      if (event_.data_blocks != event_.received_data_blocks) {
        error(where + std::to_string(event_.received_data_blocks) + " data blocks, event end says " +
              std::to_string(event_.data_blocks));
      }
      size_t valid_bits = 0;
      if (event_.received_data_blocks > 0) {
        if (event_.last_valid_bits < 1 || event_.last_valid_bits > kPayloadBits) {
          error(where + "last block valid bits " + std::to_string(event_.last_valid_bits));
        } else {
          valid_bits = static_cast<size_t>(event_.received_data_blocks - 1) * kPayloadBits +
                       static_cast<size_t>(event_.last_valid_bits);
        }
      } else if (event_.last_valid_bits != 0) {
        error(where + "valid bits " + std::to_string(event_.last_valid_bits) + " without data");
      }
      for (size_t bit = valid_bits; bit < event_bits_.size(); bit++) {
        if (event_bits_[bit]) {
          error(where + "padding bit " + std::to_string(bit) + " is set");
          break;
        }
      }
      std::string decode_error;
      int offset_bits = event_.stream ? frame_offset_bits(event_.frame_code) : 0;
      bool decoded = event_.clustered
                         ? decode_run_data(event_bits_, valid_bits, event_.tot_present, event_.toa_present, core_cols_,
                                           region_rows_, event_.hits, decode_error)
                         : decode_hit_data(event_bits_, valid_bits, event_.tot_present, core_cols_, region_rows_,
                                           event_.hits, decode_error, offset_bits, event_.toa_present);
      if (!decoded) error(where + decode_error);
      int hits = static_cast<int>(event_.hits.size());
      if (event_.hit_count != (hits > kHitCountMax ? kHitCountMax : hits)) {
        error(where + std::to_string(hits) + " hits decoded, event end says " +
              std::to_string(event_.hit_count));
      }
      if (event_.tag_unknown && (event_.received_data_blocks > 0)) {
        error(where + "TAG_UNKNOWN event with data");
      }
      events_.push_back(event_);
      return;
    }

    default:
      error("control block of unknown type: " + hex(payload));
      return;
  }
}

}  // namespace harness
