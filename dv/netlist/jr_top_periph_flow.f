-GNUM_CORE_COLS=2
-GNUM_REGION_ROWS=8
-GNUM_ENTRIES=24
-GNUM_SLOT_ROWS=24
--x-initial unique
--x-assign unique
-CFLAGS -DJR_CORE_COLS=2
-CFLAGS -DJR_REGION_ROWS=8
-CFLAGS -DJR_NUM_ENTRIES=24
-CFLAGS -DJR_NUM_SLOT_ROWS=24
-CFLAGS -DJR_TOP_SUITE=flow
-f dv/top/harness_sources.f
