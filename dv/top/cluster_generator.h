// Cluster generator for tracks from the interaction point

#pragma once

#include <cstdint>
#include <random>
#include <vector>

namespace harness {

struct Deposit {
  int col = 0;
  int row = 0;
  double electrons = 0.0;
};

struct ClusterConfig {
  double pixel_rate_hz = 95e3;      // mean hit rate per pixel
  double layer_radius_mm = 30.0;
  double module_z_mm = 30.0;        // z of the lower edge of pixel row 0
  double pitch_um = 50.0;
  double thickness_um = 150.0;
  double electrons_per_um = 80.0;   // most probable deposit
  double landau_width = 0.12;
  double sharing_um = 6.0;          // charge sharing band at a column boundary
  double threshold_electrons = 1000.0;
};

class ClusterGenerator {
 public:
  ClusterGenerator(int cols, int rows, const ClusterConfig& config, uint32_t seed);

  // Deposits of one bunch crossing, merged per pixel
  void crossing(std::vector<Deposit>& deposits);

  double tracks_per_bc() const { return tracks_per_bc_; }
  double mean_pixels_per_track() const { return mean_pixels_per_track_; }
  double pseudorapidity(double z_um) const;

 private:
  void track(std::vector<Deposit>& deposits);

  int cols_;
  int rows_;
  ClusterConfig config_;
  std::mt19937_64 random_;
  double tracks_per_bc_ = 0.0;
  double mean_pixels_per_track_ = 1.0;
  std::vector<double> charge_;
  std::vector<int> touched_;
};

}  // namespace harness
