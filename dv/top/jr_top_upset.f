-GNUM_CORE_COLS=2
-GNUM_REGION_ROWS=8
-GNUM_ENTRIES=24
-GNUM_SLOT_ROWS=24
--x-initial unique
--x-assign unique
--vpi
--public-flat-rw
-CFLAGS -DJR_CORE_COLS=2
-CFLAGS -DJR_REGION_ROWS=8
-CFLAGS -DJR_NUM_ENTRIES=24
-CFLAGS -DJR_NUM_SLOT_ROWS=24
-f rtl/jr_rtl.f
-f rtl/jr_sva.f
dv/top/upset_test.cpp
dv/top/harness.cpp
dv/top/region_check.cpp
dv/top/scoreboard.cpp
dv/top/lane_receiver.cpp
dv/top/command_source.cpp
dv/top/front_end.cpp
dv/top/cluster_generator.cpp
dv/top/register_map.cpp
-f dv/top/model_sources.f
