rtl/pkg/jr_pkg.sv
-f dv/unit/core_col/region_rtl.f
dv/unit/pix_region/tb_pix_region.sv
