rtl/pkg/jr_pkg.sv
rtl/lib/jr_sync.sv
rtl/lib/jr_reset_sync.sv
rtl/lib/jr_clock_gate.sv
rtl/lib/asap7/jr_clock_gate.sv
rtl/lib/jr_ram_1r1w.sv
rtl/lib/jr_ram_1r1w_sync.sv
rtl/lib/jr_fifo.sv
rtl/jr_top.sv
