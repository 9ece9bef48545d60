rtl/sva/jr_fifo_chk.sv
rtl/sva/jr_ram_1r1w_chk.sv
rtl/sva/jr_ram_1r1w_sync_chk.sv
