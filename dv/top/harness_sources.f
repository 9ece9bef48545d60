dv/top/main.cpp
dv/top/scenarios.cpp
dv/top/scenarios_resets.cpp
dv/top/scenarios_matrix.cpp
dv/top/scenarios_random.cpp
dv/top/harness.cpp
dv/top/scoreboard.cpp
dv/top/lane_receiver.cpp
dv/top/command_source.cpp
dv/top/front_end.cpp
dv/top/cluster_generator.cpp
dv/top/register_map.cpp
dv/top/receiver_selftest.cpp
-f dv/top/model_sources.f
