-GNUM_CORE_COLS=50
-GNUM_REGION_ROWS=8
-CFLAGS -DJR_CORE_COLS=50
-CFLAGS -DJR_REGION_ROWS=8
-f dv/top/jr_top_scenario_common.f
