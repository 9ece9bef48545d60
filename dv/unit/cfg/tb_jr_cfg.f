+incdir+dv/unit/cmd
rtl/pkg/jr_pkg.sv
rtl/pkg/jr_regs_pkg.sv
rtl/periph/jr_trig_pkg.sv
rtl/lib/jr_reset_sync.sv
rtl/lib/jr_sync.sv
rtl/lib/jr_ram_1r1w.sv
rtl/lib/jr_fifo.sv
rtl/lib/jr_tmr_copy.sv
rtl/lib/jr_tmr_reg.sv
rtl/periph/jr_bx_timer.sv
rtl/periph/jr_cfg_counter.sv
rtl/periph/jr_cfg_pixcfg.sv
rtl/periph/jr_cfg.sv
rtl/sva/jr_ram_1r1w_chk.sv
rtl/sva/jr_fifo_chk.sv
rtl/sva/jr_cfg_chk.sv
rtl/sva/jr_tmr_reg_chk.sv
dv/unit/cfg/tb_jr_cfg.sv
