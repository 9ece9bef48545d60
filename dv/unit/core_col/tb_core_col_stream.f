rtl/pkg/jr_pkg.sv
rtl/lib/jr_ram_1r1w.sv
rtl/lib/jr_fifo.sv
rtl/matrix/jr_col_bcast_delay.sv
rtl/matrix/jr_col_repeater.sv
rtl/matrix/jr_col_output.sv
rtl/matrix/jr_col_report_adder.sv
rtl/matrix/jr_col_segment.sv
rtl/matrix/jr_core_col.sv
rtl/sva/jr_ram_1r1w_chk.sv
rtl/sva/jr_fifo_chk.sv
rtl/sva/jr_col_repeater_chk.sv
rtl/sva/jr_col_output_chk.sv
rtl/sva/jr_col_segment_chk.sv
rtl/sva/jr_core_col_chk.sv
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
dv/formal/core_col/jr_col_segment_drain_sva.sv
dv/formal/core_col/jr_core_col_drain_sva.sv
dv/unit/core_col/tb_core_col.sv
dv/unit/core_col/tb_core_col_stream.sv
