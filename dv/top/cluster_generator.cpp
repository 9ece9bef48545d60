// Cluster generator for tracks from the interaction point

#include "cluster_generator.h"

#include <algorithm>
#include <cmath>

namespace harness {

namespace {

constexpr double kBunchCrossingHz = 40e6;
constexpr int kCalibrationTracks = 4000;

}  // namespace

ClusterGenerator::ClusterGenerator(int cols, int rows, const ClusterConfig& config, uint32_t seed)
    : cols_(cols),
      rows_(rows),
      config_(config),
      random_(seed),
      charge_(static_cast<size_t>(cols * rows), 0.0) {
  // Measure the mean cluster size above threshold, then set the track rate
  std::vector<Deposit> deposits;
  int64_t pixels = 0;
  for (int i = 0; i < kCalibrationTracks; i++) {
    deposits.clear();
    track(deposits);
    for (const auto& deposit : deposits) {
      pixels += deposit.electrons > config_.threshold_electrons;
    }
  }
  mean_pixels_per_track_ = std::max(1.0, static_cast<double>(pixels) / kCalibrationTracks);
  tracks_per_bc_ =
      config_.pixel_rate_hz * cols_ * rows_ / (kBunchCrossingHz * mean_pixels_per_track_);
}

double ClusterGenerator::pseudorapidity(double z_um) const {
  double z_mm = config_.module_z_mm + z_um * 1e-3;
  double theta = std::atan2(config_.layer_radius_mm, z_mm);
  return -std::log(std::tan(theta / 2.0));
}

void ClusterGenerator::track(std::vector<Deposit>& deposits) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::normal_distribution<double> normal(0.0, 1.0);
  double width_um = cols_ * config_.pitch_um;
  double height_um = rows_ * config_.pitch_um;
  double x_um = uniform(random_) * width_um;
  double z_um = uniform(random_) * height_um;

  // Track angle from the interaction point sets the length along z
  double z_mm = config_.module_z_mm + z_um * 1e-3;
  double cot_theta = z_mm / config_.layer_radius_mm;
  double span_um = config_.thickness_um * cot_theta;
  double path_um = config_.thickness_um * std::sqrt(1.0 + cot_theta * cot_theta);

  // Landau-like total charge
  double gauss = normal(random_);
  double spread = -std::log(std::max(1e-6, gauss * gauss));
  double factor = std::clamp(1.0 + config_.landau_width * spread, 0.6, 4.0);
  double total = config_.electrons_per_um * path_um * factor;

  // Share along z in proportion to path length per row
  double z_low = std::clamp(z_um - span_um / 2.0, 0.0, height_um - 1e-6);
  double z_high = std::clamp(z_um + span_um / 2.0, 0.0, height_um - 1e-6);
  int row_low = static_cast<int>(z_low / config_.pitch_um);
  int row_high = static_cast<int>(z_high / config_.pitch_um);

  // Share across a column boundary near the track
  int col = std::min(cols_ - 1, static_cast<int>(x_um / config_.pitch_um));
  double x_in = x_um - col * config_.pitch_um;
  int neighbor = -1;
  double neighbor_share = 0.0;
  if (x_in < config_.sharing_um && col > 0) {
    neighbor = col - 1;
    neighbor_share = 0.5 * (1.0 - x_in / config_.sharing_um);
  } else if (config_.pitch_um - x_in < config_.sharing_um && col + 1 < cols_) {
    neighbor = col + 1;
    neighbor_share = 0.5 * (1.0 - (config_.pitch_um - x_in) / config_.sharing_um);
  }

  for (int row = row_low; row <= row_high; row++) {
    double fraction = 1.0;
    if (row_high > row_low) {
      double low = std::max(z_low, row * config_.pitch_um);
      double high = std::min(z_high, (row + 1) * config_.pitch_um);
      fraction = std::max(0.0, high - low) / (z_high - z_low);
    }
    double row_charge = total * fraction;
    double own = row_charge * (1.0 - neighbor_share);
    size_t pixel = static_cast<size_t>(col * rows_ + row);
    if (charge_[pixel] == 0.0) touched_.push_back(static_cast<int>(pixel));
    charge_[pixel] += own;
    if (neighbor >= 0) {
      size_t other = static_cast<size_t>(neighbor * rows_ + row);
      if (charge_[other] == 0.0) touched_.push_back(static_cast<int>(other));
      charge_[other] += row_charge - own;
    }
  }
  for (int pixel : touched_) {
    deposits.push_back({pixel / rows_, pixel % rows_, charge_[static_cast<size_t>(pixel)]});
    charge_[static_cast<size_t>(pixel)] = 0.0;
  }
  touched_.clear();
}

void ClusterGenerator::crossing(std::vector<Deposit>& deposits) {
  // Poisson number of tracks, charge summed per pixel
  std::poisson_distribution<int> tracks(tracks_per_bc_);
  int count = tracks_per_bc_ > 0.0 ? tracks(random_) : 0;
  std::vector<Deposit> single;
  for (int i = 0; i < count; i++) {
    single.clear();
    track(single);
    for (const auto& deposit : single) {
      bool merged = false;
      for (auto& existing : deposits) {
        if (existing.col == deposit.col && existing.row == deposit.row) {
          existing.electrons += deposit.electrons;
          merged = true;
          break;
        }
      }
      if (!merged) deposits.push_back(deposit);
    }
  }
}

}  // namespace harness
