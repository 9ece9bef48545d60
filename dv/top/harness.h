// Top-level harness of jr_top

#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "cluster_generator.h"
#include "command_source.h"
#include "front_end.h"
#include "lane_receiver.h"
#include "register_map.h"
#include "scoreboard.h"

class Vjr_top;
class VerilatedContext;

namespace jr {
class Model;
}

namespace harness {

struct HarnessOptions {
  std::string name;
  uint32_t seed = 1;
  int core_cols = 2;
  int region_rows = 8;
  int num_entries = 24;
  int num_slot_rows = 24;
  int64_t watchdog_edges = 50000;
  bool check_hit_or = true;
  bool check_busy = true;
  bool check_slot_rows = false;
};

struct Metrics {
  double efficiency = 0.0;
  int64_t triggered_edges = 0;
  int64_t delivered_hits = 0;
  double latency_p50_ns = 0.0;
  double latency_p90_ns = 0.0;
  double latency_p99_ns = 0.0;
  int64_t host_tag_overflows = 0;
  int64_t triggers = 0;
  int64_t events = 0;
};

// Simulator arguments (+verilator+...) for every harness of the run
void save_command_line(int argc, char** argv);

class SlotRowWatch;

class Harness : public CommandSink {
 public:
  explicit Harness(const HarnessOptions& options);
  ~Harness() override;

  // Parts
  CommandSource& commands() { return *commands_; }
  FrontEnd& front_end() { return *front_end_; }
  BlockStream& stream() { return *stream_; }
  jr::Model& model() { return *model_; }
  Scoreboard& scoreboard() { return *scoreboard_; }
  SlotRowWatch& slot_rows();
  const RegisterMap& registers() const { return *registers_; }
  int core_cols() const { return options_.core_cols; }
  int region_rows() const { return options_.region_rows; }
  int num_entries() const { return options_.num_entries; }
  int num_slot_rows() const { return options_.num_slot_rows; }
  int pixel_cols() const { return options_.core_cols * 8; }
  int pixel_rows() const { return options_.region_rows * 4; }
  uint32_t seed() const { return options_.seed; }
  int64_t edge() const { return edge_; }
  int64_t bc() const { return edge_ / 12; }

  // Pixel stimulus
  void use_clusters(const ClusterConfig& config);
  void stop_clusters() { clusters_.reset(); }
  bool pulse(int col, int row, int64_t rise, int64_t fall);
  bool hit(int col, int row, int64_t window, int tot_bcs, int phase_in_window = 3);
  int window_phase() const;

  // Called at the start of every BC, for stimulus placed a few BCs ahead
  void set_bc_hook(std::function<void(int64_t bc)> hook) { bc_hook_ = std::move(hook); }

  // Resets, placed ahead of time
  void matrix_reset(int64_t from_edge, int64_t to_edge);
  void periphery_reset(int64_t from_edge, int64_t to_edge);
  bool periphery_in_reset() const { return periphery_reset_active_; }
  bool matrix_in_reset() const { return matrix_reset_active_; }

  // Time
  void run_edges(int64_t edges);
  void run_bcs(int64_t bcs) { run_edges(bcs * 12); }
  bool run_until(const std::function<bool()>& done, int64_t max_bcs, const std::string& what);

  // Command sequences
  void start(int lanes_code = -1);
  void lock();
  void write(const std::string& name, uint16_t value);
  void write_address(int address, uint16_t value);
  int64_t read(const std::string& name);
  int64_t read_address(int address);
  void read_async(int address);
  bool wait_commands(int64_t max_bcs = 20000);

  // End of a test
  bool drain(int64_t max_bcs = 8000);
  void check_counters();
  void check_pixel_config();
  Metrics metrics() const;
  void print_metrics(const Metrics& metrics) const;
  int finish();

  // Checks
  void error(const std::string& message);
  bool check(bool condition, const std::string& message);
  int errors() const { return errors_; }
  int64_t checks() const { return checks_; }
  void progress(const std::string& message) const;

  // BCID the host expects for a window, -1 when unknown
  int bcid_of_window(int64_t window) const;

  // CommandSink
  void command_frame(int64_t first_bit_edge, uint16_t frame) override;
  void command_bit(int64_t start_edge, int bit, int length_edges) override;

 private:
  struct Stimulus {
    enum class Kind { kFrame, kBit, kMatrixReset, kPeripheryReset } kind;
    int64_t edge = 0;
    int64_t to_edge = 0;
    uint16_t frame = 0;
    int bit = 0;
    int length = 0;
  };
  struct CalWindow {
    int64_t frame_end = 0;
    int64_t frame_bc = 0;
    int mode = -1;
    int64_t start = -1;
    int64_t end = -1;
  };

  void tick();
  void release_stimulus(int64_t horizon);
  bool drive_resets(int64_t edge);
  void drive_inputs(int64_t edge);
  void monitor_outputs(int64_t edge);
  void per_bc(int64_t bc);
  void check_busy_exactly();
  void print_trace();
  void note_leading_edge(const Pulse& pulse);
  void check_cal_strobe(int64_t edge, bool strobe);
  int pixel_trim(int col, int row) const;
  bool pixel_injection_enabled(int col, int row) const;

  HarnessOptions options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vjr_top> dut_;
  std::unique_ptr<jr::Model> model_;
  std::unique_ptr<RegisterMap> registers_;
  std::unique_ptr<CommandSource> commands_;
  std::unique_ptr<FrontEnd> front_end_;
  std::unique_ptr<ClusterGenerator> clusters_;
  std::unique_ptr<BlockStream> stream_;
  std::unique_ptr<Scoreboard> scoreboard_;
  std::unique_ptr<SlotRowWatch> slot_rows_;

  int64_t edge_ = 0;
  int errors_ = 0;
  int64_t checks_ = 0;
  int messages_ = 0;
  std::map<std::string, int> error_kinds_;

  std::multimap<int64_t, Stimulus> stimulus_;
  std::multimap<int64_t, std::pair<int, bool>> pixel_changes_;
  std::deque<Stimulus> line_;
  int line_value_ = 0;
  std::multimap<int64_t, std::pair<int, bool>> reset_changes_;  // 0 matrix, 1 periphery
  bool periphery_reset_active_ = false;
  bool matrix_reset_active_ = false;
  bool assertions_after_reset_ = false;
  bool assertions_from_second_edge_ = true;
  int reset_release_phase_ = 5;
  uint64_t simulator_errors_ = 0;
  int64_t periphery_reset_since_ = 0;
  int64_t forget_reads_before_ = -1;

  std::vector<int64_t> bcr_bcs_;
  std::deque<CalWindow> cal_windows_;
  CalWindow cal_active_;
  bool cal_strobe_previous_ = false;
  int64_t busy_mismatch_since_ = -1;
  std::deque<std::pair<int64_t, bool>> busy_seen_;

  std::vector<int64_t> pixel_measure_end_;
  std::vector<int64_t> pixel_end_sample_;
  std::map<int64_t, int64_t> leading_edges_by_window_;
  size_t triggers_seen_ = 0;
  int64_t triggered_edges_ = 0;

  std::function<void(int64_t)> bc_hook_;
  std::vector<Deposit> deposits_;
  std::vector<Pulse> released_;

  // Slot traces of the chip and the model, when asked for
  std::FILE* chip_trace_ = nullptr;
  std::FILE* model_trace_ = nullptr;

  // Cycle trace of the ports beside the model's queue level and busy (+trace)
  struct ChipCycle {
    int64_t edge;
    bool busy;
    int hit_or;
    uint32_t lanes;
  };
  struct ModelCycle {
    int level;
    bool busy;
    char stage;
  };
  bool trace_ = false;
  int64_t trace_from_ = 0;
  int64_t trace_to_ = INT64_MAX;
  std::deque<ChipCycle> chip_cycles_;
  std::map<int64_t, ModelCycle> model_cycles_;
};

}  // namespace harness
