dv/top/stats/stats_main.cpp
dv/top/stats/statistics.cpp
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
