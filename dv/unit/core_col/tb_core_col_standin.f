-f dv/unit/core_col/core_col_rtl.f
dv/unit/core_col/jr_pix_region_standin.sv
dv/unit/core_col/tb_core_col.sv
