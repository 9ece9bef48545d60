// Reference model core column readout

#include <algorithm>

#include "jr_model_impl.h"

namespace jr {

int Model::Impl::lowest_pending(const Column& column, int tag, int low, int high) const {
  const std::vector<uint64_t>& words = column.pending[tag];
  for (int word = low >> 6; word <= (high - 1) >> 6; ++word) {
    uint64_t bits = words[word];
    if (word == low >> 6) bits &= ~0ull << (low & 63);
    if (word == (high - 1) >> 6 && ((high & 63) != 0)) bits &= (1ull << (high & 63)) - 1;
    if (bits) return word * 64 + __builtin_ctzll(bits);
  }
  return -1;
}

// One BC of a core column: send to the FIFO, then each segment from the periphery up. Every decision
// uses the hold stages and repeaters as they stood at the start of the BC.
void Model::Impl::column_step(Column& column, int64_t bc) {
  while (!column.credit_returns.empty() && column.credit_returns.front() <= bc) {
    ++column.credits;
    column.credit_returns.pop_front();
  }

  bool work = false;
  std::array<int, 8> repeater_start{};
  std::array<bool, 8> hold_start{};
  for (int s = 0; s < num_segments; ++s) {
    const Segment& segment = column.segments[s];
    repeater_start[s] = static_cast<int>(segment.repeater.size());
    hold_start[s] = segment.hold_valid;
    if (!segment.tags.empty() || !segment.repeater.empty() || segment.hold_valid) work = true;
  }
  if (!work) return;

  // Send the oldest beat of segment 0 into the output register, which writes it into the FIFO unless the
  // periphery is in reset
  std::deque<Beat>& foot = column.segments[0].repeater;
  if (repeater_start[0] > 0 && column.credits > 0) {
    Beat beat = foot.front();
    foot.pop_front();
    --column.credits;
    int64_t write_edge = timing::kEdgesPerBc * (bc + 1) + timing::kFifoWritePhase;
    if (!periph_in_reset(write_edge)) {
      column.fifo.push_back({beat, write_edge + timing::kFifoReadAfterWriteEdges});
      if (beat.last) column.release_edges.push_back(write_edge);
    }
  }

  for (int s = 0; s < num_segments; ++s) {
    Segment& segment = column.segments[s];
    if (segment.tags.empty()) continue;
    int tag = segment.tags.front().first;
    if (bc < std::max(segment.tags.front().second + timing::kReadTagToGrantBcs, segment.head_from_bc)) continue;
    int low = s * 2 * timing::kSegmentRegionRows;
    int high = std::min(low + 2 * timing::kSegmentRegionRows, regions_per_column);

    // Grant the lowest own region with the tag when it is ready; the held beat moves down
    if (!segment.forwarding) {
      int q = lowest_pending(column, tag, low, high);
      if (q < 0) {
        segment.forwarding = true;
        segment.forward_from_bc = bc + 1;
        continue;
      }
      Region& region = regions[column.index * regions_per_column + q];
      if (region_ready(region, tag) && (!hold_start[s] || repeater_start[s] < timing::kRepeaterBeats)) {
        Beat beat = drain(region, tag, bc);
        if (segment.hold_valid) segment.repeater.push_back(segment.hold);
        segment.hold = beat;
        segment.hold_valid = true;
      }
      continue;
    }
    if (bc < segment.forward_from_bc || repeater_start[s] >= timing::kRepeaterBeats) continue;

    // Forward from the segment above; above the top segment there is always an empty last marker
    Beat marker;
    marker.tag = tag;
    marker.empty = true;
    marker.last = true;
    bool top = s + 1 == num_segments;
    std::deque<Beat>* above = top ? nullptr : &column.segments[s + 1].repeater;
    if (!top && (repeater_start[s + 1] == 0 || above->front().tag != tag)) continue;
    const Beat& next = top ? marker : above->front();
    Beat moved;
    if (segment.hold_valid) {
      moved = segment.hold;
      segment.hold_valid = false;
      if (next.empty) {
        moved.last = true;
        if (!top) above->pop_front();
      }
    } else {
      moved = next;
      if (!top) above->pop_front();
    }
    segment.repeater.push_back(moved);

    // End the tag with its last beat; the next head tag follows from the next BC
    if (moved.last) {
      segment.tags.pop_front();
      segment.forwarding = false;
      segment.head_from_bc = bc + 1;
    }
  }
}

// Put the owner read at the head of the read queue on the column broadcast of the next BC

void Model::Impl::dispatch_reads(int64_t edge) {
  for (Column& column : columns) {
    while (!column.release_edges.empty() && column.release_edges.front() <= edge) {
      --column.outstanding;
      column.release_edges.pop_front();
    }
  }
  int64_t bc = edge / timing::kEdgesPerBc + 1;
  // The conditions are sampled now, so a reset that begins after this cycle does not hold the read. A
  // read issued in the cycle that first samples the fall of rst_bx_ni still goes out.
  if (periph_sees_matrix_reset(edge) || periph_holds_matrix(bc, edge)) return;
  if (read_queue.empty()) return;

  Read& read = read_queue.front();
  if (read.kind == kReadNonOwner) return;
  if (edge < read_queue_owner_edge) return;
  if (bc < read.decode_edge / timing::kEdgesPerBc + timing::kReadReleaseToBroadcastBcs) return;
  if (bc < read.command_bc + timing::kTriggerDelay + timing::kReadHoldMargin) return;
  for (const Column& column : columns) {
    if (column.outstanding >= timing::kSegmentTagQueue) return;
  }
  if (static_cast<int>(evb_reads.size()) >= timing::kEvbWaitingReads) return;

  for (Column& column : columns) {
    ++column.outstanding;
    for (Segment& segment : column.segments) segment.tags.push_back({read.tag, bc + timing::kBroadcastToRegionBcs});
  }
  read.dispatch_bc = bc;
  read.available_edge = edge + timing::kEvbReadEdges;
  evb_reads.push_back(read);
  read_queue.pop_front();
  read_queue_leave_edge = edge + timing::kReadLeaveGapEdges;
  read_queue_owner_edge = edge + timing::kOwnerLeaveGapEdges;
}

}  // namespace jr
