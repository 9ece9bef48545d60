rtl/pkg/jr_pkg.sv
rtl/lib/jr_ram_1r1w.sv
rtl/lib/jr_ram_1r1w_sync.sv
rtl/lib/jr_fifo.sv
rtl/periph/jr_out_queue.sv
rtl/periph/jr_out_sched.sv
rtl/periph/jr_out_scrambler.sv
rtl/periph/jr_out_gearbox.sv
rtl/periph/jr_out.sv
rtl/sva/jr_fifo_chk.sv
rtl/sva/jr_ram_1r1w_chk.sv
rtl/sva/jr_ram_1r1w_sync_chk.sv
rtl/sva/jr_out_chk.sv
dv/unit/out/tb_jr_out.sv
