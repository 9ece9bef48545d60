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
