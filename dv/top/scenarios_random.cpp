// Random stress on fixed seeds

#include <random>
#include <string>

#include "scenario_helpers.h"
#include "scenarios.h"

namespace harness {

namespace {

using namespace helpers;

constexpr int kSteps = 14;
constexpr uint64_t kStressSeeds[] = {11, 23, 37, 41, 59};

// Cluster pulses can stay high for tens of BCs, and a directed pulse must not
// meet one that has already reached the pins
constexpr int kClusterSettleBcs = 64;

enum class Action {
  kClusters,
  kBurst,
  kTriggerRun,
  kOddReads,
  kBcr,
  kLanes,
  kService,
  kSizeCap,
  kMatrixReset,
  kPeripheryReset,
};
constexpr int kRandomActions = 8;  // every action before kMatrixReset

class Stress {
 public:
  Stress(Harness& h, uint64_t seed) : h_(h), random_(seed) {}

  void run() {
    latency_ = pick(32, 120);
    setup(h_, latency_, pick(0, 3));
    h_.progress("latency " + std::to_string(latency_));

    // Each reset alone, once, at a random step
    int matrix_step = pick(2, kSteps - 2);
    int periphery_step = pick(2, kSteps - 2);
    while (periphery_step == matrix_step) periphery_step = pick(2, kSteps - 2);
    for (int step = 0; step < kSteps && !h_.scoreboard().hung(); step++) {
      Action action = static_cast<Action>(pick(0, kRandomActions - 1));
      if (step == 0) action = Action::kClusters;
      if (step == matrix_step) action = Action::kMatrixReset;
      if (step == periphery_step) action = Action::kPeripheryReset;
      act(action);
    }
    // Stop triggers first, as their reads keep the command queue busy
    h_.set_bc_hook(nullptr);
    h_.commands().set_trigger_rate(0.0);
    h_.write("MON_CTRL", 0);
    h_.wait_commands();
    conclude(h_);
  }

 private:
  int pick(int low, int high) { return std::uniform_int_distribution<int>(low, high)(random_); }
  double pick_real(double low, double high) { return std::uniform_real_distribution<double>(low, high)(random_); }

  void say(const std::string& text) { h_.progress("step: " + text); }

  void start_clusters(double rate_khz) {
    ClusterConfig clusters;
    clusters.pixel_rate_hz = rate_khz * 1e3;
    clusters.threshold_electrons = h_.front_end().config().threshold_electrons;
    h_.use_clusters(clusters);
    clusters_on_ = true;
  }

  void stop_clusters() {
    if (!clusters_on_) return;
    h_.stop_clusters();
    clusters_on_ = false;
    h_.run_bcs(kClusterSettleBcs);
  }

  void act(Action action) {
    switch (action) {
      case Action::kClusters: {
        double rate = pick_real(10.0, 95.0);
        double triggers = pick_real(0.01, 0.3);
        int delay = pick(0, 60);
        say("clusters at " + std::to_string(static_cast<int>(rate)) + " kHz, " +
            std::to_string(static_cast<int>(triggers * 1000)) + " triggers per 1000 BCs, reads after " +
            std::to_string(delay) + " BCs");
        stop_clusters();
        start_clusters(rate);
        h_.commands().set_trigger_rate(triggers);
        h_.commands().set_read_delay(delay);
        run_traffic(h_, pick(150, 300));
        return;
      }
      case Action::kBurst: {
        // Every pixel every period BCs, with triggers on random BCs down to consecutive ones
        stop_clusters();
        int period = pick(1, 4);
        int tot = period == 1 ? 0 : pick(0, period - 1);
        double triggers = pick_real(0.1, 1.0);
        int bcs = pick(40, 120);
        say("burst of every pixel every " + std::to_string(period) + " BCs, ToT " + std::to_string(tot) + ", " +
            std::to_string(static_cast<int>(triggers * 100)) + "% of BCs triggered, for " + std::to_string(bcs) +
            " BCs");
        Harness& h = h_;
        int64_t last_window = h.bc() + bcs;
        h.set_bc_hook([&h, period, tot, last_window](int64_t bc) {
          int64_t window = bc + 6;
          if (window % period == 0 && window < last_window) hit_every_pixel(h, window, tot);
        });
        h.commands().set_trigger_rate(triggers);
        h.commands().set_read_delay(pick(0, 40));
        run_traffic(h, bcs + 6);
        h.set_bc_hook(nullptr);
        h.commands().set_trigger_rate(0.02);
        run_traffic(h, 40);
        return;
      }
      case Action::kTriggerRun: {
        // Consecutive triggered BCs. The source picks free tag bases, because a
        // tag that the host still reads may already be free in the chip, and a
        // trigger of it would then be accepted without the host knowing.
        int count = pick(2, 16);
        int64_t first = h_.commands().frame_start_bc_at_or_after(h_.bc() + 16);
        say(std::to_string(count) + " consecutive triggers");
        for (int i = 0; i < count; i++) h_.commands().trigger_at(first + i, -1);
        h_.commands().set_read_delay(pick(0, 60));
        run_traffic(h_, pick(100, 200));
        return;
      }
      case Action::kOddReads: {
        // Reads of tags the host has not triggered, and a repeated read of a recent trigger
        int unknown = pick(1, 3);
        for (int i = 0; i < unknown; i++) {
          int tag = pick(0, kNumTags - 1);
          if (h_.commands().tags().state(tag) == HostTags::State::kFree) h_.commands().read_tag(tag);
        }
        const auto& triggers = h_.commands().trigger_log();
        std::string repeated = "none";
        if (!triggers.empty()) {
          int tag = triggers.back().tag;
          h_.commands().read_tag(tag);
          h_.commands().read_tag(tag);
          repeated = std::to_string(tag);
        }
        say("unknown reads and a repeated read of tag " + repeated);
        run_traffic(h_, pick(100, 200));
        return;
      }
      case Action::kBcr:
        say("BC reset");
        h_.commands().queue({{kFrameBcr}, "bcr"});
        run_traffic(h_, pick(100, 200));
        return;
      case Action::kLanes: {
        int code = pick(0, 3);
        say("LANES " + std::to_string(code));
        h_.write("LANES", static_cast<uint16_t>(code));
        run_traffic(h_, pick(100, 200));
        return;
      }
      case Action::kService: {
        int ratio = pick(1, 16);
        int monitor = pick(0, 1);
        say("SERVICE_RATIO " + std::to_string(ratio) + ", MON_CTRL " + std::to_string(monitor));
        h_.write("SERVICE_RATIO", static_cast<uint16_t>(ratio));
        h_.write("MON_CTRL", static_cast<uint16_t>(monitor));
        for (const char* name : {"TRIG_ACCEPTED", "EVENTS_SENT", "READ_UNKNOWN"}) {
          h_.read_async(h_.registers().address(name));
        }
        run_traffic(h_, pick(100, 200));
        return;
      }
      case Action::kSizeCap: {
        int cap = pick(0, 8);
        int high = pick(2, 64);
        int low = pick(0, high - 1);
        say("SIZE_CAP " + std::to_string(cap) + ", BUSY_HIGH " + std::to_string(high) + ", BUSY_LOW " +
            std::to_string(low));
        h_.write("SIZE_CAP", static_cast<uint16_t>(cap));
        h_.write("BUSY_HIGH", static_cast<uint16_t>(high));
        h_.write("BUSY_LOW", static_cast<uint16_t>(low));
        run_traffic(h_, pick(100, 200));
        return;
      }
      case Action::kMatrixReset: {
        int64_t from = h_.edge() + kEdgesPerBc * pick(10, 60) + pick(0, kEdgesPerBc - 1);
        int64_t to = from + kEdgesPerBc * pick(3, 40) + pick(0, kEdgesPerBc - 1);
        say("matrix reset from edge " + std::to_string(from) + " to " + std::to_string(to));
        h_.matrix_reset(from, to);
        run_traffic(h_, pick(150, 300));
        return;
      }
      case Action::kPeripheryReset: {
        // Triggers stop well ahead, as the host forgets its tags at the reset
        h_.commands().set_trigger_rate(0.0);
        int64_t from = h_.edge() + kEdgesPerBc * pick(20, 60) + pick(0, kEdgesPerBc - 1);
        int64_t to = from + kEdgesPerBc * pick(3, 40) + pick(0, kEdgesPerBc - 1);
        say("periphery reset from edge " + std::to_string(from) + " to " + std::to_string(to));
        h_.periphery_reset(from, to);
        h_.run_edges(from + 1 - h_.edge());

        // Lock again, and restore the latency of the run
        relock_after_reset(h_, to);
        h_.commands().queue({{kFrameBcr}, "bcr"});
        h_.write("LATENCY", static_cast<uint16_t>(latency_));
        h_.wait_commands();
        h_.commands().set_trigger_rate(pick_real(0.01, 0.1));
        run_traffic(h_, pick(150, 300));
        return;
      }
    }
  }

  Harness& h_;
  std::mt19937_64 random_;
  int latency_ = 100;
  bool clusters_on_ = false;
};

}  // namespace

std::vector<Scenario> random_stress_scenarios() {
  std::vector<Scenario> list;
  for (uint64_t seed : kStressSeeds) {
    list.push_back({"random_stress_" + std::to_string(seed), "random",
                    [seed](Harness& h) { Stress(h, seed).run(); }, 200000});
  }
  return list;
}

}  // namespace harness
