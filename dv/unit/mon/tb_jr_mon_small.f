rtl/pkg/jr_pkg.sv
rtl/periph/jr_evb_pkg.sv
rtl/lib/jr_ram_1r1w.sv
rtl/periph/jr_mon_counters.sv
rtl/periph/jr_mon_hist.sv
rtl/periph/jr_mon_words.sv
rtl/periph/jr_mon.sv
rtl/sva/jr_ram_1r1w_chk.sv
rtl/sva/jr_mon_chk.sv
dv/unit/mon/tb_jr_mon.sv
dv/unit/mon/tb_jr_mon_small.sv
