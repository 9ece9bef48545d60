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

// One BC of a core column: output to the FIFO, then each segment from the periphery up.
// Every decision uses the repeater levels at the start of the BC, as a registered ready would.
void Model::Impl::column_step(Column& column, int64_t bc) {
  while (!column.credit_returns.empty() && column.credit_returns.front() <= bc) {
    ++column.credits;
    column.credit_returns.pop_front();
  }

  bool work = false;
  for (const Segment& segment : column.segments) {
    if (!segment.tags.empty() || !segment.repeater.empty()) work = true;
  }
  if (!work) return;

  std::array<int, 8> occupancy{};
  for (int s = 0; s < num_segments; ++s) {
    for (const Beat& beat : column.segments[s].repeater) {
      occupancy[s] += timing::kGrantCountsBeatsInFlight || beat.ready_bc <= bc ? 1 : 0;
    }
  }

  // Send one beat to the FIFO; a beat that may still be the last waits until that is known
  std::deque<Beat>& foot = column.segments[0].repeater;
  bool known = !foot.empty() && (foot.front().last || !foot.front().hold || foot.size() >= 2);
  bool send = known && foot.front().ready_bc <= bc && (timing::kCreditAtGrant || column.credits > 0);
  if (send) {
    Beat beat = foot.front();
    foot.pop_front();
    if (!timing::kCreditAtGrant) --column.credits;
    int64_t write_edge = timing::kEdgesPerBc * (bc + 1) + timing::kFifoWritePhase;
    column.fifo.push_back({beat, write_edge + timing::kFifoReadAfterWriteEdges});
    if (beat.last) column.release_edges.push_back(write_edge);
  }

  for (int s = 0; s < num_segments; ++s) {
    Segment& segment = column.segments[s];
    if (segment.tags.empty() || segment.tags.front().second + timing::kReadTagToGrantBcs > bc) continue;
    if (bc < segment.next_tag_bc) continue;
    int tag = segment.tags.front().first;
    bool room = occupancy[s] < timing::kSegmentHeldBeats;
    bool ready = room && (!timing::kCreditAtGrant || column.credits > 0);
    int low = s * 2 * timing::kSegmentRegionRows;
    int high = std::min(low + 2 * timing::kSegmentRegionRows, regions_per_column);

    // Grant the lowest own region holding the tag, or forward from the segment above
    int q = lowest_pending(column, tag, low, high);
    if (q >= 0) {
      Region& region = regions[column.index * regions_per_column + q];
      if (ready && triggered_entry(region, tag)) {
        Beat beat = drain(region, tag, bc);
        if (timing::kCreditAtGrant) --column.credits;
        q = lowest_pending(column, tag, low, high);
        bool top_segment = s + 1 == num_segments;
        bool last_in_top = q < 0 && top_segment;
        beat.ready_bc = bc + (last_in_top ? timing::kTopLastGrantToOutputBcs : timing::kGrantToOutputBcs);
        beat.hold = q < 0 && !top_segment;
        segment.last_grant_tag = tag;
        segment.last_grant_bc = bc;
        segment.repeater.push_back(beat);
        ready = false;
      }
    } else if (s + 1 < num_segments) {
      std::deque<Beat>& above = column.segments[s + 1].repeater;
      if (room && !above.empty() && above.front().tag == tag && above.front().ready_bc <= bc) {
        Beat beat = above.front();
        above.pop_front();
        beat.ready_bc = bc + 1;
        beat.hold = true;
        segment.repeater.push_back(beat);
        ready = false;
      }
    }
    if (q >= 0) continue;

    // End the tag once the segment above has ended it and nothing of it is left above
    if (s + 1 < num_segments) {
      const Segment& upper = column.segments[s + 1];
      if (upper.done_bc[tag] >= bc) continue;
      bool left = std::any_of(upper.repeater.begin(), upper.repeater.end(),
                              [tag](const Beat& beat) { return beat.tag == tag; });
      if (left) continue;
    }
    if (s == 0) {
      auto last = std::find_if(segment.repeater.rbegin(), segment.repeater.rend(),
                               [tag](const Beat& beat) { return beat.tag == tag; });
      if (last != segment.repeater.rend()) {
        last->last = true;
      } else if (ready) {
        Beat marker;
        marker.tag = tag;
        marker.empty = true;
        marker.last = true;
        marker.ready_bc = bc + timing::kMarkerToOutputBcs;
        if (timing::kCreditAtGrant) --column.credits;
        segment.repeater.push_back(marker);
      } else {
        continue;
      }
    }
    segment.done_bc[tag] = bc;
    segment.tags.pop_front();

    // Hold the next tag after the last grant of this one
    if (segment.last_grant_tag == tag) {
      segment.next_tag_bc = segment.last_grant_bc + timing::kLastGrantToNextTagBcs;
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
  // The conditions are sampled now, so a reset that begins after this cycle does not hold the read
  if (periph_sees_matrix_reset(edge) || matrix_dead(bc, edge)) return;
  if (read_queue.empty()) return;

  Read& read = read_queue.front();
  if (read.kind == kReadNonOwner) return;
  if (bc < read.decode_edge / timing::kEdgesPerBc + timing::kReadReleaseToBroadcastBcs) return;
  if (bc < read.command_bc + timing::kTriggerDelay + timing::kReadHoldMargin) return;
  for (const Column& column : columns) {
    if (column.outstanding >= timing::kSegmentTagQueue) return;
  }

  for (Column& column : columns) {
    ++column.outstanding;
    for (Segment& segment : column.segments) {
      segment.tags.push_back({read.tag, bc + timing::kBroadcastToRegionBcs});
      segment.done_bc[read.tag] = kNever;
    }
  }
  read.dispatch_bc = bc;
  read.available_edge = edge + timing::kEvbReadEdges;
  evb_reads.push_back(read);
  read_queue.pop_front();
}

}  // namespace jr
