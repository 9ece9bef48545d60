// Pixel front-end model

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <vector>

namespace harness {

struct Pulse {
  int col = 0;
  int row = 0;
  int64_t rise = 0;  // first high sample
  int64_t fall = 0;  // first low sample after the pulse
};

struct FrontEndConfig {
  double threshold_electrons = 1000.0;
  double trim_step_electrons = 30.0;
  double threshold_dispersion = 80.0;
  double noise_electrons = 60.0;
  double electrons_per_bc = 1500.0;   // ToT slope above threshold
  int timewalk_max_edges = 4;
  double electrons_per_cal_code = 20.0;
};

class FrontEnd {
 public:
  using TrimSource = std::function<int(int col, int row)>;

  FrontEnd(int cols, int rows, const FrontEndConfig& config, uint32_t seed);

  void set_trim_source(TrimSource source) { trim_source_ = std::move(source); }
  double threshold(int col, int row) const;
  const FrontEndConfig& config() const { return config_; }

  // Charge arriving at an edge; returns false below threshold
  bool charge(int col, int row, double electrons, int64_t arrival_edge);
  void inject(int col, int row, int cal_code, int64_t strobe_edge);

  // Directed pulse; false when it starts before a pulse already driven ends
  bool add_pulse(const Pulse& pulse);

  // Pulses rising at or before an edge, in rise order
  void release_until(int64_t edge, std::vector<Pulse>& released);
  bool pending() const { return !pending_.empty(); }

  int64_t pulses() const { return pulses_; }
  int64_t piled_up() const { return piled_up_; }

 private:
  int index(int col, int row) const { return col * rows_ + row; }

  int rows_;
  FrontEndConfig config_;
  std::mt19937_64 random_;
  std::vector<float> offset_;
  TrimSource trim_source_;

  std::map<std::pair<int64_t, int>, Pulse> pending_;  // by rise, pixel
  std::vector<int64_t> latest_pending_rise_;          // per pixel, -1 when driven
  std::vector<int64_t> latest_fall_;                  // per pixel
  int64_t pulses_ = 0;
  int64_t piled_up_ = 0;
};

}  // namespace harness
