-f dv/unit/core_col/core_col_rtl.f
-f dv/unit/core_col/region_rtl.f
dv/formal/core_col/jr_col_segment_drain_sva.sv
dv/formal/core_col/jr_core_col_drain_sva.sv
dv/unit/core_col/tb_core_col.sv
dv/unit/core_col/tb_core_col_stream.sv
