rtl/pkg/jr_pkg.sv
rtl/matrix/jr_pix_region_pkg.sv
rtl/matrix/jr_region_staging.sv
rtl/matrix/jr_region_compress.sv
rtl/matrix/jr_region_lbuf.sv
dv/formal/pix_region/tb_pix_region_formal.sv
dv/formal/pix_region/tb_pix_region_formal_sim.sv
