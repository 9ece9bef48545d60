-GWidth=16
-GDepth=5
rtl/lib/jr_ram_1r1w.sv
rtl/lib/jr_fifo.sv
rtl/sva/jr_fifo_chk.sv
rtl/sva/jr_ram_1r1w_chk.sv
dv/unit/lib/tb_jr_fifo_cpp.cpp
