-GNUM_ENTRIES=24
-GNUM_SLOT_ROWS=24
--x-initial unique
--x-assign unique
-CFLAGS -DJR_NUM_ENTRIES=24
-CFLAGS -DJR_NUM_SLOT_ROWS=24
-CFLAGS -DJR_TOP_SUITE=full
-f rtl/jr_rtl.f
-f rtl/jr_sva.f
-f dv/top/harness_sources.f
