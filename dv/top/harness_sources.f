dv/top/main.cpp
dv/top/scenarios.cpp
dv/top/scenarios_resets.cpp
dv/top/scenarios_matrix.cpp
dv/top/scenarios_random.cpp
dv/top/scenarios_streaming.cpp
dv/top/scenarios_toa.cpp
dv/top/scenarios_cluster.cpp
dv/top/scenarios_sampler.cpp
dv/top/harness.cpp
dv/top/scoreboard.cpp
dv/top/lane_receiver.cpp
dv/top/command_source.cpp
dv/top/front_end.cpp
dv/top/cluster_generator.cpp
dv/top/register_map.cpp
dv/top/receiver_selftest.cpp
dv/top/region_check.cpp
dv/top/region_check.vlt
--vpi
-f dv/top/model_sources.f
