// Pixel front-end model

#include "front_end.h"

#include <algorithm>
#include <cmath>

#include "spec_constants.h"

namespace harness {

namespace {

constexpr int kTrimMid = 16;

}  // namespace

FrontEnd::FrontEnd(int cols, int rows, const FrontEndConfig& config, uint32_t seed)
    : rows_(rows),
      config_(config),
      random_(seed),
      offset_(static_cast<size_t>(cols * rows)),
      latest_pending_rise_(static_cast<size_t>(cols * rows), -1),
      latest_fall_(static_cast<size_t>(cols * rows), -1) {
  // Draw the fixed threshold offset of every pixel
  std::normal_distribution<double> dispersion(0.0, config_.threshold_dispersion);
  for (auto& offset : offset_) offset = static_cast<float>(dispersion(random_));
}

double FrontEnd::threshold(int col, int row) const {
  int trim = trim_source_ ? trim_source_(col, row) : kTrimMid;
  return config_.threshold_electrons + config_.trim_step_electrons * (trim - kTrimMid) +
         offset_[static_cast<size_t>(index(col, row))];
}

bool FrontEnd::charge(int col, int row, double electrons, int64_t arrival_edge) {
  std::normal_distribution<double> noise(0.0, config_.noise_electrons);
  double signal = electrons + noise(random_);
  double threshold_here = std::max(100.0, threshold(col, row));
  if (signal <= threshold_here) return false;

  // Small signals cross later; ToT grows with the charge above threshold
  int walk = static_cast<int>(std::lround(config_.timewalk_max_edges * threshold_here / signal));
  walk = std::min(walk, config_.timewalk_max_edges);
  int64_t length = std::lround(kEdgesPerBc * (signal - threshold_here) / config_.electrons_per_bc);
  Pulse pulse;
  pulse.col = col;
  pulse.row = row;
  pulse.rise = arrival_edge + walk;
  pulse.fall = pulse.rise + std::max<int64_t>(1, length);
  return add_pulse(pulse);
}

void FrontEnd::inject(int col, int row, int cal_code, int64_t strobe_edge) {
  charge(col, row, cal_code * config_.electrons_per_cal_code, strobe_edge + kAnalogInjectionDelay);
}

bool FrontEnd::add_pulse(const Pulse& pulse) {
  size_t pixel = static_cast<size_t>(index(pulse.col, pulse.row));
  if (pulse.fall <= pulse.rise) return false;

  // A pulse must start after a low sample behind the latest one
  if (pulse.rise <= latest_fall_[pixel]) {
    piled_up_++;
    int64_t rise = latest_pending_rise_[pixel];
    if (rise < 0 || pulse.rise < rise) return false;

    // Charge arriving while the latest pulse is still high stretches it
    Pulse& open = pending_.at({rise, static_cast<int>(pixel)});
    open.fall = std::max(open.fall, pulse.fall);
    latest_fall_[pixel] = open.fall;
    return true;
  }
  pending_.emplace(std::make_pair(pulse.rise, static_cast<int>(pixel)), pulse);
  latest_pending_rise_[pixel] = pulse.rise;
  latest_fall_[pixel] = pulse.fall;
  pulses_++;
  return true;
}

void FrontEnd::release_until(int64_t edge, std::vector<Pulse>& released) {
  while (!pending_.empty() && pending_.begin()->first.first <= edge) {
    const Pulse& pulse = pending_.begin()->second;
    size_t pixel = static_cast<size_t>(pending_.begin()->first.second);
    released.push_back(pulse);
    if (latest_pending_rise_[pixel] == pulse.rise) latest_pending_rise_[pixel] = -1;
    pending_.erase(pending_.begin());
  }
}

}  // namespace harness
