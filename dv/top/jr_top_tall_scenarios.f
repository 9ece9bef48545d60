-GNUM_CORE_COLS=2
-GNUM_REGION_ROWS=96
-CFLAGS -DJR_CORE_COLS=2
-CFLAGS -DJR_REGION_ROWS=96
-f dv/top/jr_top_scenario_common.f
