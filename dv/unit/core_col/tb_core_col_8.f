-f dv/unit/core_col/core_col_rtl.f
-f dv/unit/core_col/region_rtl.f
dv/unit/core_col/tb_core_col.sv
dv/unit/core_col/tb_core_col_8.sv
