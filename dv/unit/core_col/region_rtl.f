rtl/lib/jr_sync.sv
rtl/lib/jr_clock_gate.sv
rtl/matrix/jr_pix_region_pkg.sv
rtl/matrix/jr_pix_cfg.sv
rtl/matrix/jr_pix_sampler.sv
rtl/matrix/jr_pix_window.sv
rtl/matrix/jr_pix_tot.sv
rtl/matrix/jr_region_staging.sv
rtl/matrix/jr_region_compress.sv
rtl/matrix/jr_region_lbuf.sv
rtl/matrix/jr_pix_region.sv
rtl/sva/jr_pix_region_chk.sv
