rtl/lib/jr_sync.sv
rtl/lib/jr_reset_sync.sv
rtl/lib/jr_clock_gate.sv
rtl/lib/jr_ram_1r1w.sv
rtl/lib/jr_ram_1r1w_sync.sv
rtl/lib/jr_fifo.sv
rtl/sva/jr_fifo_chk.sv
rtl/sva/jr_ram_1r1w_chk.sv
rtl/sva/jr_ram_1r1w_sync_chk.sv
dv/unit/lib/tb_jr_lib.sv
