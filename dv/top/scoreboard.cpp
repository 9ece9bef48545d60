// Scoreboard against the reference model

#include "scoreboard.h"

#include <cstdio>
#include <sstream>

#include "../model/jr_model.h"
#include "spec_constants.h"

namespace harness {

namespace {

constexpr int kDetailedMismatchesMax = 5;
constexpr size_t kHitsShownMax = 24;
constexpr size_t kResyncWindow = 6;

std::string describe(const ReceivedEvent& event) {
  std::ostringstream text;
  text << "tag " << event.tag << " bcid " << event.bcid << " flags start " << event.busy
       << event.tag_unknown << event.matrix_reset_start << event.tot_present << event.toa_present;
  if (event.stream) text << " stream frame code " << event.frame_code;
  if (event.clustered) text << " clustered";
  text << " end "
       << event.truncated << event.matrix_reset_end << event.tag_unknown_end << " hits "
       << event.hit_count << " blocks " << event.data_blocks << " valid " << event.last_valid_bits;
  return text.str();
}

std::string describe(const jr::Event& event) {
  std::ostringstream text;
  text << "tag " << event.tag << " bcid " << event.bcid << " flags start " << event.busy
       << event.tag_unknown << event.matrix_reset_start << event.tot_present << event.toa_present;
  if (event.stream) text << " stream frame code " << event.frame_code;
  if (event.clustered) text << " clustered";
  text << " end "
       << event.truncated << event.matrix_reset_end << event.tag_unknown_end << " hits "
       << event.hit_count << " blocks " << event.data_blocks << " valid " << event.last_valid_bits;
  return text.str();
}

}  // namespace

Scoreboard::Scoreboard(jr::Model& model, CommandSource& commands, ErrorReport report)
    : model_(model), commands_(commands), report_(std::move(report)) {}

void Scoreboard::error(const std::string& message) { report_("scoreboard: " + message); }

bool Scoreboard::register_value(int address, uint32_t& value) const {
  for (auto it = register_values_.rbegin(); it != register_values_.rend(); ++it) {
    if (it->first == address) {
      value = it->second;
      return true;
    }
  }
  return false;
}

void Scoreboard::compare_event(const ReceivedEvent& received) {
  // Skip predicted events that never came, when a later one carries this tag,
  // so that one lost event does not fail every comparison after it
  auto& predicted = model_.events();
  size_t match = 0;
  while (match < predicted.size() && match < kResyncWindow && predicted[match].tag != received.tag) match++;
  if (match > 0 && match < predicted.size() && match < kResyncWindow) {
    for (size_t i = 0; i < match; i++) {
      error("predicted event of tag " + std::to_string(predicted.front().tag) + " did not arrive: " +
            describe(predicted.front()));
      predicted.pop_front();
    }
  } else if (match > 0 && predicted.size() >= kResyncWindow) {
    // No prediction carries this tag soon: the event is an extra one
    error("event that the model does not predict: " + describe(received));
    if (!received.stream) check_read_order(received);
    return;
  }

  // Frame events come from the chip's own reads and answer no host read
  jr::Event expected = predicted.front();
  predicted.pop_front();
  events_compared_++;
  if (!expected.stream) check_read_order(received);

  // Header and trailer fields
  std::vector<std::string> differences;
  auto field = [&](const char* name, long long seen, long long wanted) {
    if (seen != wanted) {
      differences.push_back(std::string(name) + " " + std::to_string(seen) + " expected " +
                            std::to_string(wanted));
    }
  };
  field("tag", received.tag, expected.tag);
  if (expected.bcid_known) field("bcid", received.bcid, expected.bcid);
  field("BUSY", received.busy, expected.busy);
  field("TAG_UNKNOWN (start)", received.tag_unknown, expected.tag_unknown);
  field("MATRIX_RESET (start)", received.matrix_reset_start, expected.matrix_reset_start);
  field("TOT_PRESENT", received.tot_present, expected.tot_present);
  field("TOA_PRESENT", received.toa_present, expected.toa_present);
  field("STREAM", received.stream, expected.stream);
  field("frame length code", received.frame_code, expected.frame_code);
  field("CLUSTERED", received.clustered, expected.clustered);
  field("TRUNCATED", received.truncated, expected.truncated);
  field("MATRIX_RESET (end)", received.matrix_reset_end, expected.matrix_reset_end);
  field("TAG_UNKNOWN (end)", received.tag_unknown_end, expected.tag_unknown_end);
  field("hit count", received.hit_count, expected.hit_count);
  field("data blocks", received.data_blocks, expected.data_blocks);
  field("last valid bits", received.last_valid_bits, expected.last_valid_bits);

  // Hits in stream order
  size_t common = std::min(received.hits.size(), expected.hits.size());
  for (size_t i = 0; i < common; i++) {
    const auto& seen = received.hits[i];
    const auto& wanted = expected.hits[i];
    if (seen.col != wanted.col || seen.row != wanted.row || seen.tot != wanted.tot || seen.offset != wanted.offset ||
        seen.toa != wanted.toa) {
      std::ostringstream text;
      text << "hit " << i << " (" << seen.col << "," << seen.row << ") ToT " << seen.tot << " ToA " << seen.toa
           << " offset " << seen.offset << " expected (" << wanted.col << "," << wanted.row << ") ToT " << wanted.tot
           << " ToA " << wanted.toa << " offset " << wanted.offset;
      differences.push_back(text.str());
      break;
    }
  }
  if (received.hits.size() != expected.hits.size()) {
    differences.push_back(std::to_string(received.hits.size()) + " hits expected " +
                          std::to_string(expected.hits.size()));
  }
  hits_compared_ += static_cast<int64_t>(common);

  // A frame starts at a BCID that is a multiple of its length
  if (received.stream && expected.bcid_known && received.bcid % frame_length(received.frame_code) != 0) {
    differences.push_back("frame of length " + std::to_string(frame_length(received.frame_code)) +
                          " starts at BCID " + std::to_string(received.bcid));
  }
  if (differences.empty()) return;

  // Report
  std::ostringstream text;
  text << "event " << events_compared_ << " differs at edge " << received.end_edge << ":";
  for (const auto& difference : differences) text << " [" << difference << "]";
  error(text.str());
  if (detailed_mismatches_++ < kDetailedMismatchesMax) {
    std::printf("  seen     %s\n  expected %s\n", describe(received).c_str(),
                describe(expected).c_str());
    std::string seen_hits;
    std::string expected_hits;
    for (size_t i = 0; i < received.hits.size() && i < kHitsShownMax; i++) {
      const auto& hit = received.hits[i];
      seen_hits += " (" + std::to_string(hit.col) + "," + std::to_string(hit.row) + ")" + std::to_string(hit.tot);
      if (received.toa_present) seen_hits += "/" + std::to_string(hit.toa);
      if (received.stream) seen_hits += "@" + std::to_string(hit.offset);
    }
    for (size_t i = 0; i < expected.hits.size() && i < kHitsShownMax; i++) {
      const auto& hit = expected.hits[i];
      expected_hits += " (" + std::to_string(hit.col) + "," + std::to_string(hit.row) + ")" + std::to_string(hit.tot);
      if (expected.toa_present) expected_hits += "/" + std::to_string(hit.toa);
      if (expected.stream) expected_hits += "@" + std::to_string(hit.offset);
    }
    std::printf("  seen hits    %s\n  expected hits%s\n", seen_hits.c_str(), expected_hits.c_str());
    std::printf("  model: read released at edge %lld, to the columns in BC %lld, event start at edge %lld, end at edge %lld\n",
                static_cast<long long>(expected.read_edge), static_cast<long long>(expected.dispatch_bc),
                static_cast<long long>(expected.start_edge), static_cast<long long>(expected.end_edge));

    // Name the trigger of the tag, the latest one the host sent
    const auto& triggers = commands_.trigger_log();
    for (auto trigger = triggers.rbegin(); trigger != triggers.rend() && !expected.stream; ++trigger) {
      if (trigger->tag != expected.tag) continue;
      std::printf("  trigger at command BC %lld for window %lld, read released at edge %lld\n",
                  static_cast<long long>(trigger->command_bc), static_cast<long long>(trigger->window),
                  static_cast<long long>(expected.read_edge));
      break;
    }
  }
}

void Scoreboard::check_read_order(const ReceivedEvent& received) {
  auto& reads = commands_.reads();

  // Events answer the host reads in the order they were sent; a read whose
  // event was lost is reported and skipped
  size_t match = 0;
  while (match < reads.size() && match < kResyncWindow && reads[match].tag != received.tag) match++;
  if (match > 0 && match < reads.size() && match < kResyncWindow) {
    for (size_t i = 0; i < match; i++) {
      if (!allow_dropped_reads_) {
        error("read of tag " + std::to_string(reads.front().tag) + " was not answered in order");
      }
      if (reads.front().after_trigger) commands_.tags().answered(reads.front().tag);
      reads.pop_front();
    }
  }
  if (reads.empty() || reads.front().tag != received.tag) {
    error("event of tag " + std::to_string(received.tag) + " answers no host read in order" +
          (reads.empty() ? std::string(" (no read outstanding)")
                         : " (next read is tag " + std::to_string(reads.front().tag) + ")"));
    return;
  }
  ReadRecord read = reads.front();
  reads.pop_front();
  read_latencies_.push_back(received.end_edge - read.sent_edge);

  // Owner events free the host tag and carry the BCID of their window
  bool owner_read = read.after_trigger;
  if (owner_read) {
    if (received.tag_unknown) {
      unknown_answers_++;
    } else {
      owner_hits_delivered_ += static_cast<int64_t>(received.hits.size());
      if (bcid_of_window_) {
        int expected = bcid_of_window_(commands_.tags().trigger(read.tag).window);
        if (expected >= 0 && expected != received.bcid) {
          error("event of tag " + std::to_string(received.tag) + " has BCID " +
                std::to_string(received.bcid) + ", the host expects " + std::to_string(expected));
        }
      }
    }
    commands_.tags().answered(read.tag);
  }
}

void Scoreboard::update(BlockStream& stream, int64_t edge) {
  // Take the events that arrived; the host checks run as each meets its prediction
  auto& events = stream.events();
  while (!events.empty()) {
    ReceivedEvent received = events.front();
    events.pop_front();
    received_.push_back(received);
    pending_events_.push_back(received);
  }
  while (!pending_events_.empty() && !model_.events().empty()) {
    compare_event(pending_events_.front());
    pending_events_.pop_front();
  }

  // Service words: register reads in command order, then against the model
  auto& words = stream.service_words();
  while (!words.empty()) {
    ServiceWord word = words.front();
    words.pop_front();
    if (word.kind != kServiceRegisterRead) {
      if (compare_monitor_words_) pending_monitor_words_.push_back(word);
      continue;
    }
    if (register_reads_.empty() || register_reads_.front() != word.index) {
      char text[96];
      std::snprintf(text, sizeof(text), "register read service word for 0x%02x answers no read in order",
                    word.index);
      error(text);
    } else {
      register_reads_.pop_front();
    }
    register_values_.emplace_back(word.index, word.value);
    pending_register_words_.push_back(word);
  }
  while (!pending_register_words_.empty() && !model_.register_reads().empty()) {
    const ServiceWord& word = pending_register_words_.front();
    jr::ServiceWord expected = model_.register_reads().front();
    model_.register_reads().pop_front();
    service_compared_++;
    if (word.index != expected.index || word.value != expected.value) {
      char text[160];
      std::snprintf(text, sizeof(text), "register read of 0x%02x returned 0x%04x, expected 0x%02x = 0x%04x",
                    word.index, word.value, expected.index, expected.value);
      error(text);
    }
    pending_register_words_.pop_front();
  }
  while (!pending_monitor_words_.empty() && !model_.monitor_words().empty()) {
    const ServiceWord& word = pending_monitor_words_.front();
    jr::ServiceWord expected = model_.monitor_words().front();
    model_.monitor_words().pop_front();
    monitor_compared_++;
    if (word.index != expected.index || word.value != expected.value) {
      char text[240];
      std::snprintf(text, sizeof(text),
                    "monitor word 0x%04x = 0x%08x, expected 0x%04x = 0x%08x (slot %lld, on its lane at edge %lld, "
                    "model slot decided at edge %lld)",
                    word.index, word.value, expected.index, expected.value, static_cast<long long>(word.slot),
                    static_cast<long long>(word.edge), static_cast<long long>(expected.slot_edge));
      error(text);
    }
    pending_monitor_words_.pop_front();
  }

  // Something arrived that the model does not predict
  bool unmatched = !pending_events_.empty() || !pending_register_words_.empty() || !pending_monitor_words_.empty();
  if (!unmatched) {
    unmatched_since_ = -1;
  } else if (unmatched_since_ < 0) {
    unmatched_since_ = edge;
  } else if (edge - unmatched_since_ > watchdog_edges_) {
    if (!pending_events_.empty()) {
      error("unexpected event: " + describe(pending_events_.front()));
      if (!pending_events_.front().stream) check_read_order(pending_events_.front());
      pending_events_.pop_front();
    } else if (!pending_register_words_.empty()) {
      char text[96];
      std::snprintf(text, sizeof(text), "unexpected register read word of 0x%02x", pending_register_words_.front().index);
      error(text);
      pending_register_words_.pop_front();
    } else {
      char text[96];
      std::snprintf(text, sizeof(text), "unexpected monitor word 0x%04x", pending_monitor_words_.front().index);
      error(text);
      pending_monitor_words_.pop_front();
    }
    unmatched_since_ = -1;
  }

  // Watchdog on predicted output that does not arrive. Monitor words keep
  // arriving while an event hangs, so they count as progress only when nothing
  // else is outstanding.
  bool data_waiting = !model_.events().empty() || !model_.register_reads().empty();
  bool monitor_waiting = compare_monitor_words_ && !model_.monitor_words().empty();
  int64_t arrived = data_waiting ? events_compared_ + service_compared_ : monitor_compared_;
  if (!data_waiting && !monitor_waiting) {
    waiting_since_ = -1;
  } else if (waiting_since_ < 0) {
    waiting_since_ = edge;
  } else if (!hung_ && edge - waiting_since_ > watchdog_edges_) {
    hung_ = true;
    error("watchdog: predicted output not received for " + std::to_string(watchdog_edges_) + " edges (" +
          std::to_string(model_.events().size()) + " events, " + std::to_string(model_.register_reads().size()) +
          " register reads, " + std::to_string(model_.monitor_words().size()) + " monitor words waiting)");
  }
  if (waiting_since_ >= 0 && arrived != arrived_before_) waiting_since_ = edge;
  arrived_before_ = arrived;
}

bool Scoreboard::settled(BlockStream& stream) const {
  return model_.events().empty() && model_.register_reads().empty() && stream.events().empty() &&
         pending_events_.empty() && pending_register_words_.empty() && register_reads_.empty() &&
         !stream.in_event();
}

void Scoreboard::final_check(BlockStream& stream) {
  if (!model_.events().empty()) {
    error(std::to_string(model_.events().size()) + " predicted events never arrived, first: " +
          describe(model_.events().front()));
  }
  if (!pending_events_.empty()) {
    error(std::to_string(pending_events_.size()) + " events arrived that the model does not predict");
  }
  if (!pending_register_words_.empty() || !pending_monitor_words_.empty()) {
    error(std::to_string(pending_register_words_.size() + pending_monitor_words_.size()) +
          " service words arrived that the model does not predict");
  }
  if (!model_.register_reads().empty()) {
    error(std::to_string(model_.register_reads().size()) + " predicted register reads never arrived");
  }
  if (compare_monitor_words_ && !model_.monitor_words().empty()) {
    const jr::ServiceWord& first = model_.monitor_words().front();
    char text[160];
    std::snprintf(text, sizeof(text),
                  "%zu predicted monitor words never arrived, first 0x%04x = 0x%08x (model slot decided at edge %lld)",
                  model_.monitor_words().size(), first.index, first.value, static_cast<long long>(first.slot_edge));
    error(text);
  }
  if (!register_reads_.empty()) {
    error(std::to_string(register_reads_.size()) + " register reads never answered");
  }
  if (stream.in_event()) error("the output stopped inside an event");
}

}  // namespace harness
