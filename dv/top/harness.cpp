// Top-level harness of jr_top

#include "harness.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "../model/jr_model.h"
#include "Vjr_top.h"
#include "region_check.h"
#include "spec_constants.h"
#include "verilated.h"

namespace harness {

namespace {

// Stimulus reaches the model and the pins this many edges ahead of time
constexpr int64_t kReleaseLead = 36;
constexpr int64_t kCommandLead = 4 * kReleaseLead;
constexpr int kGenerationLeadBcs = 6;
constexpr int kBeamArrivalEdge = 1;
constexpr int kErrorMessagesMax = 60;
constexpr int kErrorsPerKindPrinted = 3;
constexpr size_t kErrorKindChars = 24;
constexpr int kLaneZeroSettleEdges = 4;
constexpr int64_t kReceiverDrainEdges = 3 * kEdgesPerBc;
constexpr int kResetBcs = 24;
constexpr int64_t kPicosecondsPerEdge = 2083;

// Rising edge k of clk_480 comes one period after time 0, at which both resets are asserted
uint64_t edge_time(int64_t edge) { return static_cast<uint64_t>((edge + 1) * kPicosecondsPerEdge); }
constexpr int kSimulatorErrorLimit = 1000000;
constexpr uint64_t kSimulatorErrorsShown = 200;

// Command-line arguments kept for every context
int saved_argc = 0;
char** saved_argv = nullptr;

template <typename Wide>
bool wide_bit(const Wide& wide, size_t index) {
  return (wide[index >> 5] >> (index & 31)) & 1;
}

template <typename Wide>
void set_wide_bit(Wide& wide, size_t index, bool value) {
  uint32_t mask = 1u << (index & 31);
  if (value) wide[index >> 5] |= mask;
  else wide[index >> 5] &= ~mask;
}

double percentile(std::vector<int64_t> samples, double fraction) {
  if (samples.empty()) return 0.0;
  std::sort(samples.begin(), samples.end());
  size_t index = static_cast<size_t>(fraction * static_cast<double>(samples.size() - 1) + 0.5);
  return static_cast<double>(samples[index]);
}

}  // namespace

void save_command_line(int argc, char** argv) {
  saved_argc = argc;
  saved_argv = argv;
}

Harness::Harness(const HarnessOptions& options) : options_(options) {
  // Simulator with a random initial state from this test's seed
  context_ = std::make_unique<VerilatedContext>();
  if (saved_argv) context_->commandArgs(saved_argc, saved_argv);
  context_->randReset(2);
  context_->randSeed(static_cast<int>(options_.seed));

  // A failed assertion fails the test through the error count, and the run goes on
  // so that later failures are seen too
  context_->errorLimit(kSimulatorErrorLimit);
  for (int i = 1; i < saved_argc; i++) {
    // Debugging aids only; every registered test runs with assertions on
    std::string argument = saved_argv[i];
    if (argument == "+assertions_off") context_->assertOn(false);
    if (argument.rfind("+reset_release_phase=", 0) == 0) {
      reset_release_phase_ = std::stoi(argument.substr(std::string("+reset_release_phase=").size())) % kEdgesPerBc;
    }
    if (argument == "+assertions_after_reset") {
      context_->assertOn(false);
      assertions_after_reset_ = true;
    }
  }
  dut_ = std::make_unique<Vjr_top>(context_.get());

  // Model and harness parts
  jr::ModelConfig model_config{options_.core_cols, options_.region_rows, options_.num_entries,
                               options_.num_slot_rows};
  model_ = std::make_unique<jr::Model>(model_config);
  registers_ = std::make_unique<RegisterMap>(default_register_table());
  commands_ = std::make_unique<CommandSource>(*this, options_.seed * 7919u + 1u);
  FrontEndConfig front_end_config;
  front_end_ = std::make_unique<FrontEnd>(pixel_cols(), pixel_rows(), front_end_config,
                                          options_.seed * 104729u + 3u);
  front_end_->set_trim_source([this](int col, int row) { return pixel_trim(col, row); });
  stream_ = std::make_unique<BlockStream>(options_.core_cols, options_.region_rows,
                                          [this](const std::string& text) { error(text); });
  scoreboard_ = std::make_unique<Scoreboard>(*model_, *commands_,
                                             [this](const std::string& text) { error(text); });
  scoreboard_->set_watchdog_edges(options_.watchdog_edges);
  scoreboard_->set_bcid_source([this](int64_t window) { return bcid_of_window(window); });
  if (options_.check_slot_rows) slot_rows_ = std::make_unique<SlotRowWatch>(*this);

  // Write the slot traces of chip and model side by side for debugging (+slot_trace=PREFIX)
  for (int i = 1; i < saved_argc; i++) {
    std::string argument = saved_argv[i];
    const std::string option = "+slot_trace=";
    if (argument.rfind(option, 0) != 0) continue;
    std::string prefix = argument.substr(option.size()) + "-" + options_.name;
    chip_trace_ = std::fopen((prefix + ".chip").c_str(), "w");
    model_trace_ = std::fopen((prefix + ".model").c_str(), "w");
    if (chip_trace_) {
      stream_->set_block_trace([this](int64_t edge, int64_t slot, char kind) {
        std::fprintf(chip_trace_, "%" PRId64 " %" PRId64 " %c\n", slot, edge, kind);
      });
    }
    if (model_trace_) {
      auto slot = std::make_shared<int64_t>(0);
      model_->set_slot_trace([this, slot](int64_t edge, char kind, int level, int64_t queued_edge) {
        std::fprintf(model_trace_, "%" PRId64 " %" PRId64 " %c %d %" PRId64 "\n", (*slot)++, edge, kind, level,
                     queued_edge);
      });
    }
  }

  // Trace every cycle (+trace), or the cycles FROM to TO (+trace=FROM:TO)
  for (int i = 1; i < saved_argc; i++) {
    std::string argument = saved_argv[i];
    if (argument != "+trace" && argument.rfind("+trace=", 0) != 0) continue;
    trace_ = true;
    size_t colon = argument.find(':');
    if (argument.size() > 7 && colon != std::string::npos) {
      trace_from_ = std::stoll(argument.substr(7, colon - 7));
      trace_to_ = std::stoll(argument.substr(colon + 1));
    }
    model_->set_cycle_trace([this](int64_t edge, int level, bool busy, char stage) {
      if (edge >= trace_from_ && edge <= trace_to_) model_cycles_[edge] = {level, busy, stage};
    });
  }

  size_t pixels = static_cast<size_t>(pixel_cols() * pixel_rows());
  pixel_measure_end_.assign(pixels, INT64_MIN / 2);
  pixel_end_sample_.assign(pixels, INT64_MIN / 2);

  // Inputs before the first edge: clocks low, then both resets asserted with a
  // falling edge, so that asynchronous resets act before the first clock edge.
  // Assertions are held off for these two evaluations only, as a four-state
  // simulator would see the resets go from X to 0 here.
  bool assertions = context_->assertOn();
  context_->assertOn(false);
  dut_->clk_480_i = 0;
  dut_->clk_bx_i = 0;
  dut_->rst_bx_ni = 1;
  dut_->rst_480_ni = 1;
  dut_->cmd_i = 0;
  dut_->eval();
  dut_->rst_bx_ni = 0;
  dut_->rst_480_ni = 0;
  for (size_t word = 0; word < sizeof(dut_->pix_disc_i) / sizeof(dut_->pix_disc_i[0]); word++) {
    dut_->pix_disc_i[word] = 0;
  }
  periphery_reset_active_ = true;
  matrix_reset_active_ = true;
  dut_->eval();

  // Keep assertions off through the first clock edge too. A two-state simulator
  // sees no falling edge on an internal reset whose synchronizer flop started at
  // 0, so the flops behind it take their reset values only at that edge.
  assertions_from_second_edge_ = assertions;
}

Harness::~Harness() {
  dut_->final();
  if (chip_trace_) std::fclose(chip_trace_);
  if (model_trace_) std::fclose(model_trace_);
}

SlotRowWatch& Harness::slot_rows() {
  if (!slot_rows_) {
    error("the slot-row fill is asked for in a run that does not watch it");
    slot_rows_ = std::make_unique<SlotRowWatch>(*this);
  }
  return *slot_rows_;
}

void Harness::progress(const std::string& message) const {
  std::printf("[%s BC %" PRId64 "] %s\n", options_.name.c_str(), edge_ / kEdgesPerBc, message.c_str());
  std::fflush(stdout);
}

void Harness::error(const std::string& message) {
  // Print the first few errors of each kind, and count the rest
  errors_++;
  std::string kind = message.substr(0, std::min<size_t>(message.size(), kErrorKindChars));
  int& count = error_kinds_[kind];
  count++;
  if (count <= kErrorsPerKindPrinted && messages_ < kErrorMessagesMax) {
    messages_++;
    std::printf("ERROR [%s BC %" PRId64 " edge %" PRId64 "] %s\n", options_.name.c_str(),
                edge_ / kEdgesPerBc, edge_, message.c_str());
    std::fflush(stdout);
  }
}

bool Harness::check(bool condition, const std::string& message) {
  checks_++;
  if (!condition) error(message);
  return condition;
}

int Harness::window_phase() const {
  return static_cast<int>(model_->reg_value(registers_->address("WINDOW_PHASE")));
}

// ---------------------------------------------------------------------------
// Stimulus

void Harness::use_clusters(const ClusterConfig& config) {
  clusters_ = std::make_unique<ClusterGenerator>(pixel_cols(), pixel_rows(), config,
                                                 options_.seed * 15485863u + 5u);
  char text[160];
  std::snprintf(text, sizeof(text),
                "clusters: %.0f kHz per pixel, %.3f tracks per BC, %.2f pixels per track, eta %.2f to %.2f",
                config.pixel_rate_hz * 1e-3, clusters_->tracks_per_bc(),
                clusters_->mean_pixels_per_track(), clusters_->pseudorapidity(0.0),
                clusters_->pseudorapidity(pixel_rows() * config.pitch_um));
  progress(text);
}

bool Harness::pulse(int col, int row, int64_t rise, int64_t fall) {
  if (rise <= edge_ + kReleaseLead) {
    error("pulse placed too late at edge " + std::to_string(rise));
    return false;
  }
  Pulse pulse{col, row, rise, fall};
  if (!front_end_->add_pulse(pulse)) {
    error("pulse on pixel (" + std::to_string(col) + "," + std::to_string(row) +
          ") overlaps the pulse before it");
    return false;
  }
  return true;
}

bool Harness::hit(int col, int row, int64_t window, int tot_bcs, int phase_in_window) {
  int64_t rise = kEdgesPerBc * window + window_phase() + phase_in_window;
  int64_t length = tot_bcs > 0 ? int64_t{kEdgesPerBc} * tot_bcs : 2;
  return pulse(col, row, rise, rise + length);
}

void Harness::matrix_reset(int64_t from_edge, int64_t to_edge) {
  Stimulus item{Stimulus::Kind::kMatrixReset, from_edge, to_edge};
  stimulus_.emplace(from_edge, item);
}

void Harness::periphery_reset(int64_t from_edge, int64_t to_edge) {
  Stimulus item{Stimulus::Kind::kPeripheryReset, from_edge, to_edge};
  stimulus_.emplace(from_edge, item);
}

void Harness::command_frame(int64_t first_bit_edge, uint16_t frame) {
  Stimulus item{Stimulus::Kind::kFrame, first_bit_edge};
  item.frame = frame;
  stimulus_.emplace(first_bit_edge, item);
}

void Harness::command_bit(int64_t start_edge, int bit, int length_edges) {
  Stimulus item{Stimulus::Kind::kBit, start_edge};
  item.bit = bit;
  item.length = length_edges;
  stimulus_.emplace(start_edge, item);
}

void Harness::note_leading_edge(const Pulse& pulse) {
  // Leading-edge count per window, for the efficiency figure only
  size_t pixel = static_cast<size_t>(pulse.col * pixel_rows() + pulse.row);
  int phase = window_phase();
  auto window_of = [phase](int64_t sample) {
    int64_t shifted = sample - phase;
    return shifted >= 0 ? shifted / kEdgesPerBc : -((-shifted + kEdgesPerBc - 1) / kEdgesPerBc);
  };
  auto first_low_window = [&](int64_t from_window, int64_t fall) {
    return std::max(from_window, window_of(fall));
  };
  int64_t window = window_of(pulse.rise);
  int64_t& end = pixel_measure_end_[pixel];
  int64_t& end_sample = pixel_end_sample_[pixel];
  if (window > end) {
    leading_edges_by_window_[window]++;
    end = first_low_window(window, pulse.fall);
  } else if (pulse.rise <= end_sample && end_sample < pulse.fall) {
    end = first_low_window(end, pulse.fall);
  } else {
    return;
  }
  end_sample = kEdgesPerBc * end + phase + kEdgesPerBc - 1;
}

void Harness::release_stimulus(int64_t horizon) {
  released_.clear();
  front_end_->release_until(horizon, released_);

  // Hand pulses and line items to the model in time order
  size_t next_pulse = 0;
  while (true) {
    bool have_item = !stimulus_.empty() && stimulus_.begin()->first <= horizon;
    bool have_pulse = next_pulse < released_.size();
    if (!have_item && !have_pulse) break;
    if (have_pulse && (!have_item || released_[next_pulse].rise <= stimulus_.begin()->first)) {
      const Pulse& pulse = released_[next_pulse++];
      model_->pixel_pulse(pulse.col, pulse.row, pulse.rise, pulse.fall);
      int index = pulse.col * pixel_rows() + pulse.row;
      pixel_changes_.emplace(pulse.rise, std::make_pair(index, true));
      pixel_changes_.emplace(pulse.fall, std::make_pair(index, false));
      note_leading_edge(pulse);
      continue;
    }
    Stimulus item = stimulus_.begin()->second;
    stimulus_.erase(stimulus_.begin());
    if (item.edge < edge_) error("stimulus placed in the past at edge " + std::to_string(item.edge));
    switch (item.kind) {
      case Stimulus::Kind::kFrame: {
        model_->cmd_frame(item.edge, item.frame);
        for (int bit = 0; bit < kBitsPerFrame; bit++) {
          Stimulus segment{Stimulus::Kind::kBit, item.edge + bit * kEdgesPerCmdBit};
          segment.bit = (item.frame >> (kBitsPerFrame - 1 - bit)) & 1;
          segment.length = kEdgesPerCmdBit;
          line_.push_back(segment);
        }
        // Count a frame that starts after the in-phase edges from the next BC
        bool in_phase = item.edge % kEdgesPerBc <= kInPhaseLatestEdge;
        int64_t frame_bc = item.edge / kEdgesPerBc + (in_phase ? 0 : 1);
        if (item.frame == kFrameBcr) bcr_bcs_.push_back(frame_bc);
        if ((item.frame >> 8) == kSymbolCal) {
          CalWindow window;
          window.frame_bc = item.edge / kEdgesPerBc;
          window.frame_end = kEdgesPerBc * (window.frame_bc + kBcsPerFrame) + kCommandReleasePhase;
          window.mode = symbol_data_value(static_cast<uint8_t>(item.frame & 0xFF));
          cal_windows_.push_back(window);
        }
        break;
      }
      case Stimulus::Kind::kBit:
        for (int offset = 0; offset + kEdgesPerCmdBit <= item.length; offset += kEdgesPerCmdBit) {
          model_->cmd_bit(item.edge + offset, item.bit);
        }
        line_.push_back(item);
        break;
      case Stimulus::Kind::kMatrixReset:
        model_->matrix_reset(item.edge, item.to_edge);
        reset_changes_.emplace(item.edge, std::make_pair(0, false));
        reset_changes_.emplace(item.to_edge, std::make_pair(0, true));
        break;
      case Stimulus::Kind::kPeripheryReset:
        model_->periph_reset(item.edge, item.to_edge);
        reset_changes_.emplace(item.edge, std::make_pair(1, false));
        reset_changes_.emplace(item.to_edge, std::make_pair(1, true));
        break;
    }
  }
}

// Resets change a quarter clk_480 period before the rising edge that first samples them, in an
// evaluation of their own, so that no reset edge coincides with an edge of either clock
bool Harness::drive_resets(int64_t edge) {
  if (reset_changes_.empty() || reset_changes_.begin()->first > edge) return false;
  context_->time(edge_time(edge) - kPicosecondsPerEdge / 4);
  while (!reset_changes_.empty() && reset_changes_.begin()->first <= edge) {
    auto change = reset_changes_.begin()->second;
    reset_changes_.erase(reset_changes_.begin());
    if (change.first == 0) {
      dut_->rst_bx_ni = change.second;
      matrix_reset_active_ = !change.second;
      continue;
    }
    dut_->rst_480_ni = change.second;
    if (change.second && assertions_after_reset_) context_->assertOn(true);
    if (!change.second && !periphery_reset_active_) {
      // Nothing in flight comes out after a periphery reset
      periphery_reset_since_ = edge;
      stream_->expect_restart();
      // Reads whose events left the lanes before the reset are still in the
      // receiver, so they are forgotten only once it has decoded them
      std::deque<ReadRecord> answered_soon = commands_->reads();
      for (auto& read : answered_soon) read.before_periphery_reset = true;
      commands_->reset_host();
      commands_->reads() = answered_soon;
      forget_reads_before_ = edge;
      commands_->set_latency(registers_->by_name("LATENCY").reset_value());
      scoreboard_->reset_register_reads();
      bcr_bcs_.clear();
      cal_windows_.clear();
      cal_active_ = CalWindow();
    }
    periphery_reset_active_ = !change.second;
  }
  return true;
}

void Harness::drive_inputs(int64_t edge) {
  // Discriminators
  while (!pixel_changes_.empty() && pixel_changes_.begin()->first <= edge) {
    auto change = pixel_changes_.begin()->second;
    pixel_changes_.erase(pixel_changes_.begin());
    set_wide_bit(dut_->pix_disc_i, static_cast<size_t>(change.first), change.second);
  }

  // Command line, whose change at a bit boundary can reach the first sample one edge late
  while (!line_.empty() && line_.front().edge + line_.front().length <= edge) line_.pop_front();
  if (!line_.empty() && line_.front().edge <= edge) {
    const Stimulus& segment = line_.front();
    bool late = segment.bit != line_value_ && segment.edge == edge && commands_->first_sample_late(edge);
    if (!late) line_value_ = segment.bit;
  }
  dut_->cmd_i = static_cast<uint8_t>(line_value_);
}

int Harness::pixel_trim(int col, int row) const {
  size_t base = static_cast<size_t>(col * pixel_rows() + row) * 5;
  int trim = 0;
  for (int bit = 0; bit < 5; bit++) trim |= wide_bit(dut_->pix_trim_o, base + bit) << bit;
  return trim;
}

bool Harness::pixel_injection_enabled(int col, int row) const {
  return wide_bit(dut_->pix_inj_en_o, static_cast<size_t>(col * pixel_rows() + row));
}

// ---------------------------------------------------------------------------
// Monitors

void Harness::check_cal_strobe(int64_t edge, bool strobe) {
  // Open the next injection once its command has taken effect
  while (!cal_windows_.empty() && cal_windows_.front().frame_end <= edge) {
    CalWindow window = cal_windows_.front();
    cal_windows_.pop_front();
    if (window.mode <= 0 || edge <= cal_active_.end) continue;
    int delay = static_cast<int>(model_->reg_value(registers_->address("CAL_DELAY")));
    int phase = static_cast<int>(model_->reg_value(registers_->address("CAL_PHASE")));
    int width = static_cast<int>(model_->reg_value(registers_->address("CAL_WIDTH")));
    window.start = kEdgesPerBc * (window.frame_bc + kCalBcOffset + delay) + std::min(phase, 11);
    window.end = window.start + int64_t{kEdgesPerBc} * std::max(width, 1);
    cal_active_ = window;
  }
  bool analog = cal_active_.mode > 0 && (cal_active_.mode & 2);
  bool expected = analog && edge >= cal_active_.start && edge < cal_active_.end;
  if (strobe != expected) {
    error(std::string("cal_strobe_o is ") + (strobe ? "high" : "low") + " at edge " +
          std::to_string(edge) + ", expected " + (expected ? "high" : "low"));
  }
}

void Harness::monitor_outputs(int64_t edge) {
  // Lanes
  uint32_t lanes = dut_->lane_data_o;
  if (trace_ && edge >= trace_from_ && edge <= trace_to_) {
    chip_cycles_.push_back({edge, static_cast<bool>(dut_->busy_o), static_cast<int>(dut_->hit_or_o), lanes});
  }
  for (int lane = 0; lane < kNumLanes; lane++) {
    stream_->lane(lane).push_byte(static_cast<uint8_t>(lanes >> (8 * lane)), edge);
  }
  stream_->process();
  if (periphery_reset_active_ && edge - periphery_reset_since_ > kLaneZeroSettleEdges && lanes != 0) {
    error("lanes send data while the periphery is in reset");
  }

  // Busy, compared on every cycle once the model has run past it, in resets too
  if (options_.check_busy) busy_seen_.push_back({edge, static_cast<bool>(dut_->busy_o)});

  // Hit-OR lines, also while the periphery is in reset
  if (options_.check_hit_or && !(matrix_reset_active_ && !periphery_reset_active_)) {
    int expected = model_->hit_or_at(edge);
    if (dut_->hit_or_o != expected) {
      char text[96];
      std::snprintf(text, sizeof(text), "hit_or_o is 0x%x, expected 0x%x", dut_->hit_or_o, expected);
      error(text);
    }
  }
  if (periphery_reset_active_ || matrix_reset_active_) return;

  // Calibration strobe, and analog injection into the front ends
  bool strobe = dut_->cal_strobe_o;
  check_cal_strobe(edge, strobe);
  if (strobe && !cal_strobe_previous_) {
    int amplitude = dut_->cal_amp_o;
    for (int col = 0; col < pixel_cols(); col++) {
      for (int row = 0; row < pixel_rows(); row++) {
        if (pixel_injection_enabled(col, row)) front_end_->inject(col, row, amplitude, edge);
      }
    }
  }
  cal_strobe_previous_ = strobe;
}

// Report the first cycle of every run of cycles in which busy_o differs from the model
void Harness::check_busy_exactly() {
  while (!busy_seen_.empty() && busy_seen_.front().first <= model_->now()) {
    int64_t edge = busy_seen_.front().first;
    bool busy = busy_seen_.front().second;
    busy_seen_.pop_front();
    bool expected = model_->busy_at(edge);
    checks_++;
    if (busy != expected && busy_mismatch_since_ < 0) {
      busy_mismatch_since_ = edge;
      error(std::string("busy_o is ") + (busy ? "high" : "low") + " at edge " + std::to_string(edge) +
            " and the model says " + (expected ? "high" : "low"));
    } else if (busy == expected && busy_mismatch_since_ >= 0) {
      progress("busy_o agrees with the model again at edge " + std::to_string(edge) + ", after " +
               std::to_string(edge - busy_mismatch_since_) + " cycles");
      busy_mismatch_since_ = -1;
    }
  }
}

// Print the ports of every traced cycle beside the model's queue level, busy and event builder stage,
// marking the cycles in which busy_o differs
void Harness::print_trace() {
  while (!chip_cycles_.empty() && chip_cycles_.front().edge <= model_->now()) {
    const ChipCycle& chip = chip_cycles_.front();
    auto found = model_cycles_.find(chip.edge);
    if (found == model_cycles_.end()) {
      std::printf("trace %" PRId64 " bc %" PRId64 ".%02d busy_o %d hit_or %x lanes %08x | model in reset\n", chip.edge,
                  chip.edge / kEdgesPerBc, static_cast<int>(chip.edge % kEdgesPerBc), chip.busy, chip.hit_or,
                  chip.lanes);
    } else {
      const ModelCycle& model = found->second;
      std::printf("trace %" PRId64 " bc %" PRId64 ".%02d busy_o %d hit_or %x lanes %08x | model busy %d level %d evb %c%s\n",
                  chip.edge, chip.edge / kEdgesPerBc, static_cast<int>(chip.edge % kEdgesPerBc), chip.busy,
                  chip.hit_or, chip.lanes, model.busy, model.level, model.stage,
                  chip.busy != model.busy ? " *" : "");
    }
    model_cycles_.erase(model_cycles_.begin(), model_cycles_.upper_bound(chip.edge));
    chip_cycles_.pop_front();
  }
}

// ---------------------------------------------------------------------------
// Time

void Harness::per_bc(int64_t bc) {
  if (slot_rows_) slot_rows_->sample();
  if (bc_hook_) bc_hook_(bc);
  commands_->fill_until(edge_ + kCommandLead);

  // Tracks of a crossing a few BCs ahead
  if (clusters_) {
    deposits_.clear();
    clusters_->crossing(deposits_);
    int64_t arrival = kEdgesPerBc * (bc + kGenerationLeadBcs) + kBeamArrivalEdge;
    for (const auto& deposit : deposits_) front_end_->charge(deposit.col, deposit.row, deposit.electrons, arrival);
  }
}

void Harness::tick() {
  // Rising edge
  context_->time(edge_time(edge_));
  dut_->clk_480_i = 1;
  if (edge_ % kEdgesPerBc == 0) dut_->clk_bx_i = 1;
  dut_->eval();
  if (edge_ == 0) context_->assertOn(assertions_from_second_edge_);
  monitor_outputs(edge_);
  uint64_t simulator_errors = static_cast<uint64_t>(context_->errorCount());
  if (simulator_errors != simulator_errors_) {
    error("assertion failed in the design (" + std::to_string(simulator_errors - simulator_errors_) +
          " simulator errors, message above)");
    simulator_errors_ = simulator_errors;

    // Keep the log readable once the design has failed often enough
    if (simulator_errors_ >= kSimulatorErrorsShown) {
      context_->assertOn(false);
      error("assertions turned off after " + std::to_string(simulator_errors_) + " failures");
    }
  }

  // Falling edge, then the inputs of the next edge
  dut_->clk_480_i = 0;
  if (edge_ % kEdgesPerBc == kEdgesPerBc / 2) dut_->clk_bx_i = 0;
  context_->time(edge_time(edge_) + kPicosecondsPerEdge / 2);
  edge_++;
  bool bc_start = edge_ % kEdgesPerBc == 0;
  if (bc_start) per_bc(edge_ / kEdgesPerBc);
  if (bc_start) release_stimulus(edge_ + kReleaseLead);
  if (bc_start) {
    model_->advance_to(edge_);
    check_busy_exactly();
    if (trace_) print_trace();
    scoreboard_->update(*stream_, edge_);
    if (forget_reads_before_ >= 0 && edge_ >= forget_reads_before_ + kReceiverDrainEdges) {
      auto& reads = commands_->reads();
      while (!reads.empty() && reads.front().before_periphery_reset) reads.pop_front();
      forget_reads_before_ = -1;
    }
    stream_->set_align_period(static_cast<int>(model_->reg_value(registers_->address("ALIGN_PERIOD"))), edge_);
    stream_->set_service_ratio(static_cast<int>(model_->reg_value(registers_->address("SERVICE_RATIO"))));

    // Leading edges of every triggered window
    const auto& triggers = commands_->trigger_log();
    for (; triggers_seen_ < triggers.size(); triggers_seen_++) {
      auto found = leading_edges_by_window_.find(triggers[triggers_seen_].window);
      if (found != leading_edges_by_window_.end()) triggered_edges_ += found->second;
    }
    int64_t keep_from = edge_ / kEdgesPerBc - kLatencyMax - 4 * kTriggerDelayK;
    leading_edges_by_window_.erase(leading_edges_by_window_.begin(),
                                   leading_edges_by_window_.lower_bound(keep_from));
  }
  drive_inputs(edge_);
  dut_->eval();
  if (drive_resets(edge_)) dut_->eval();
}

void Harness::run_edges(int64_t edges) {
  if (edge_ == 0) {
    per_bc(0);
    release_stimulus(kReleaseLead);
    drive_inputs(0);
    dut_->eval();
    if (drive_resets(0)) dut_->eval();
  }
  for (int64_t i = 0; i < edges; i++) tick();
}

bool Harness::run_until(const std::function<bool()>& done, int64_t max_bcs, const std::string& what) {
  int64_t limit = edge_ + max_bcs * kEdgesPerBc;
  while (!done()) {
    if (edge_ >= limit) {
      error("timeout after " + std::to_string(max_bcs) + " BCs waiting for " + what);
      return false;
    }
    if (scoreboard_->hung()) return false;
    run_edges(kEdgesPerBc);
  }
  return true;
}

// ---------------------------------------------------------------------------
// Command sequences

void Harness::lock() {
  commands_->send_sync_frames(kSyncFramesAfterReset + 2);
}

void Harness::start(int lanes_code) {
  // Start the command stream at a frame grid and bit phase of the seed's choosing
  commands_->stretch_line(static_cast<int>(options_.seed % 4) * kEdgesPerBc + static_cast<int>(options_.seed / 4 % 3));

  // Hold both resets, then release them together, in mid-BC unless told otherwise
  int64_t release = int64_t{kEdgesPerBc} * kResetBcs + reset_release_phase_;
  periphery_reset(0, release);
  matrix_reset(0, release);
  commands_->send_sync_frames(static_cast<int>(release / kEdgesPerFrame) + kSyncFramesAfterReset + 2);
  progress("reset, then lock the command decoder");
  run_edges(release + kEdgesPerBc);

  // Zero the BCID, then set the lanes
  commands_->queue({{kFrameBcr}, "bcr"});
  if (lanes_code >= 0) write("LANES", static_cast<uint16_t>(lanes_code));
  wait_commands();
}

void Harness::write_address(int address, uint16_t value) {
  commands_->write_register(address, value);
  if (address == registers_->address("LATENCY")) {
    commands_->set_latency(std::max<int>(kLatencyMin, value & 0x3FF));
  }
}

void Harness::write(const std::string& name, uint16_t value) {
  write_address(registers_->address(name), value);
}

void Harness::read_async(int address) {
  commands_->read_register(address);
  scoreboard_->expect_register_read(address);
}

int64_t Harness::read_address(int address) {
  read_async(address);
  if (!run_until([this] { return scoreboard_->register_reads_outstanding() == 0; }, 4000,
                 "register read")) {
    return -1;
  }
  uint32_t value = 0;
  return scoreboard_->register_value(address, value) ? value : -1;
}

int64_t Harness::read(const std::string& name) { return read_address(registers_->address(name)); }

bool Harness::wait_commands(int64_t max_bcs) {
  if (!run_until([this] { return commands_->idle(); }, max_bcs, "the command queue")) return false;
  int64_t done = commands_->cursor_edge() + kEdgesPerFrame;
  return run_until([this, done] { return edge_ >= done; }, max_bcs, "the last command");
}

bool Harness::drain(int64_t max_bcs) {
  progress("drain: stop triggers and clusters, wait for every read");
  commands_->set_trigger_rate(0.0);
  stop_clusters();
  bool answered = run_until(
      [this] {
        return commands_->idle() && commands_->reads().empty() && scoreboard_->settled(*stream_);
      },
      max_bcs, "every host read to be answered");

  // Let untriggered hits expire so that the counters stand still
  int latency = static_cast<int>(model_->reg_value(registers_->address("LATENCY")));
  run_bcs(latency + kTriggerDelayK + 32);
  return answered;
}

void Harness::check_counters() {
  progress("read status and per-column counters");
  for (const char* name : {"STATUS", "CMD_BAD_FRAMES", "CMD_LOCK_LOSS", "TRIG_ACCEPTED",
                           "TRIG_REFUSED", "TAG_TIMEOUTS", "READ_UNKNOWN", "READ_DROPPED",
                           "EVENTS_SENT", "TAGS_PENDING", "RDREG_DROPPED"}) {
    read_async(registers_->address(name));
  }
  int select = registers_->address("MON_SEL");
  int low = registers_->address("MON_DATA_LO");
  int high = registers_->address("MON_DATA_HI");
  std::vector<std::pair<int, int>> order;
  for (int col = 0; col < core_cols(); col++) {
    for (int counter = 0; counter < kCountersPerColumn; counter++) {
      write_address(select, static_cast<uint16_t>(col | (counter << 8)));
      read_async(low);
      read_async(high);
      order.emplace_back(col, counter);
    }
  }
  if (!run_until([this] { return scoreboard_->register_reads_outstanding() == 0; },
                 int64_t{200} * static_cast<int64_t>(order.size()) + 4000, "counter reads")) {
    return;
  }

  // Compare the counters as read with the model's own counters
  const auto& values = scoreboard_->register_values();
  if (!check(values.size() >= 2 * order.size(), "counter reads went missing")) return;
  size_t first = values.size() - 2 * order.size();
  for (size_t i = 0; i < order.size(); i++) {
    uint32_t value = values[first + 2 * i].second | (values[first + 2 * i + 1].second << 16);
    uint32_t expected = static_cast<uint32_t>(model_->column_counter(order[i].first, order[i].second));
    char text[128];
    std::snprintf(text, sizeof(text), "column %d counter %d reads %u, the model holds %u",
                  order[i].first, order[i].second, value, expected);
    check(value == expected, text);
  }
}

void Harness::check_pixel_config() {
  int wrong = 0;
  for (int col = 0; col < pixel_cols(); col++) {
    for (int row = 0; row < pixel_rows(); row++) {
      uint8_t config = model_->pixel_config(col, row);
      bool match = pixel_trim(col, row) == (config >> 3) &&
                   pixel_injection_enabled(col, row) == ((config >> 1) & 1);
      checks_++;
      if (!match && wrong++ < 5) {
        char text[128];
        std::snprintf(text, sizeof(text),
                      "pixel (%d,%d) drives trim %d injection %d, its configuration is 0x%02x", col,
                      row, pixel_trim(col, row), pixel_injection_enabled(col, row), config);
        error(text);
      }
    }
  }
  if (wrong > 5) error(std::to_string(wrong) + " pixels drive a wrong configuration");
}

int Harness::bcid_of_window(int64_t window) const {
  for (auto it = bcr_bcs_.rbegin(); it != bcr_bcs_.rend(); ++it) {
    int64_t zero = *it + kBcsPerFrame;
    if (zero <= window) return static_cast<int>((window - zero) % kBcidModulo);
  }
  return -1;
}

// ---------------------------------------------------------------------------
// Results

Metrics Harness::metrics() const {
  Metrics result;
  result.triggered_edges = triggered_edges_;
  result.delivered_hits = scoreboard_->owner_hits_delivered();
  result.efficiency = triggered_edges_ > 0
                          ? static_cast<double>(result.delivered_hits) / static_cast<double>(triggered_edges_)
                          : 0.0;
  constexpr double kNsPerEdge = 1000.0 / 480.0;
  const auto& latencies = scoreboard_->read_latencies();
  result.latency_p50_ns = percentile(latencies, 0.50) * kNsPerEdge;
  result.latency_p90_ns = percentile(latencies, 0.90) * kNsPerEdge;
  result.latency_p99_ns = percentile(latencies, 0.99) * kNsPerEdge;
  result.host_tag_overflows = commands_->host_tag_overflows();
  result.triggers = static_cast<int64_t>(commands_->trigger_log().size());
  result.events = scoreboard_->events_compared();
  return result;
}

void Harness::print_metrics(const Metrics& metrics) const {
  std::printf("[%s] metrics: efficiency %.4f (%" PRId64 " of %" PRId64
              " leading edges on triggered BCs), triggers %" PRId64 ", events %" PRId64
              ", host tag overflows %" PRId64 "\n",
              options_.name.c_str(), metrics.efficiency, metrics.delivered_hits,
              metrics.triggered_edges, metrics.triggers, metrics.events, metrics.host_tag_overflows);
  std::printf("[%s] metrics: read to last block p50 %.0f ns, p90 %.0f ns, p99 %.0f ns\n",
              options_.name.c_str(), metrics.latency_p50_ns, metrics.latency_p90_ns,
              metrics.latency_p99_ns);
}

int Harness::finish() {
  scoreboard_->final_check(*stream_);
  if (slot_rows_) slot_rows_->report();
  std::printf("[%s] %" PRId64 " events, %" PRId64 " hits, %" PRId64 " register reads, %" PRId64
              " monitor words compared; %" PRId64 " further checks\n",
              options_.name.c_str(), scoreboard_->events_compared(), scoreboard_->hits_compared(),
              scoreboard_->service_compared(), scoreboard_->monitor_compared(), checks_);
  for (const auto& kind : error_kinds_) {
    if (kind.second > kErrorsPerKindPrinted) {
      std::printf("[%s] %d errors in all of the kind \"%s...\"\n", options_.name.c_str(), kind.second,
                  kind.first.c_str());
    }
  }
  std::printf("[%s] %s with %d errors at BC %" PRId64 "\n", options_.name.c_str(),
              errors_ == 0 ? "PASS" : "FAIL", errors_, edge_ / kEdgesPerBc);
  std::fflush(stdout);
  return errors_;
}

}  // namespace harness
