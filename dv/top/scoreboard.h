// Scoreboard against the reference model

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "command_source.h"
#include "lane_receiver.h"

namespace jr {
class Model;
}

namespace harness {

class Scoreboard {
 public:
  using BcidOfWindow = std::function<int(int64_t window)>;  // -1 when unknown

  Scoreboard(jr::Model& model, CommandSource& commands, ErrorReport report);

  void set_watchdog_edges(int64_t edges) { watchdog_edges_ = edges; }
  void set_allow_dropped_reads(bool allow) { allow_dropped_reads_ = allow; }
  void set_bcid_source(BcidOfWindow source) { bcid_of_window_ = std::move(source); }
  void set_compare_monitor_words(bool compare) { compare_monitor_words_ = compare; }

  // Compare whatever both sides have; call once per BC
  void update(BlockStream& stream, int64_t edge);

  // Everything predicted has arrived and nothing else did
  bool settled(BlockStream& stream) const;
  void final_check(BlockStream& stream);
  bool hung() const { return hung_; }

  // Register reads in flight, filled in as their service words arrive
  void expect_register_read(int address) { register_reads_.push_back(address); }
  void reset_register_reads() {
    register_reads_.clear();
    pending_register_words_.clear();
  }
  size_t register_reads_outstanding() const { return register_reads_.size(); }
  bool register_value(int address, uint32_t& value) const;
  const std::vector<std::pair<int, uint32_t>>& register_values() const { return register_values_; }

  // Results
  const std::vector<ReceivedEvent>& received() const { return received_; }
  const std::vector<int64_t>& read_latencies() const { return read_latencies_; }
  int64_t events_compared() const { return events_compared_; }
  int64_t hits_compared() const { return hits_compared_; }
  int64_t service_compared() const { return service_compared_; }
  int64_t monitor_compared() const { return monitor_compared_; }
  int64_t owner_hits_delivered() const { return owner_hits_delivered_; }
  int64_t unknown_answers_to_triggered_reads() const { return unknown_answers_; }

 private:
  void compare_event(const ReceivedEvent& received);
  void check_read_order(const ReceivedEvent& received);
  void error(const std::string& message);

  jr::Model& model_;
  CommandSource& commands_;
  ErrorReport report_;
  BcidOfWindow bcid_of_window_;
  int64_t watchdog_edges_ = 50000;
  bool allow_dropped_reads_ = false;
  bool compare_monitor_words_ = true;
  bool hung_ = false;
  int64_t waiting_since_ = -1;
  int64_t unmatched_since_ = -1;
  int64_t arrived_before_ = 0;
  int detailed_mismatches_ = 0;

  std::deque<int> register_reads_;
  std::deque<ReceivedEvent> pending_events_;
  std::deque<ServiceWord> pending_register_words_;
  std::deque<ServiceWord> pending_monitor_words_;
  std::vector<std::pair<int, uint32_t>> register_values_;
  std::vector<ReceivedEvent> received_;
  std::vector<int64_t> read_latencies_;
  int64_t events_compared_ = 0;
  int64_t hits_compared_ = 0;
  int64_t service_compared_ = 0;
  int64_t monitor_compared_ = 0;
  int64_t owner_hits_delivered_ = 0;
  int64_t unknown_answers_ = 0;
};

}  // namespace harness
