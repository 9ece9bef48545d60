rtl/pkg/jr_pkg.sv
rtl/lib/jr_sync.sv
rtl/lib/jr_reset_sync.sv
rtl/lib/jr_tmr_copy.sv
rtl/lib/jr_tmr_reg.sv
rtl/periph/jr_bx_timer.sv
rtl/periph/jr_cmd_sampler.sv
rtl/periph/jr_cmd_framer.sv
rtl/periph/jr_cmd_decode.sv
rtl/periph/jr_cmd.sv
rtl/sva/jr_cmd_chk.sv
rtl/sva/jr_tmr_reg_chk.sv
dv/unit/cmd/tb_jr_cmd_phase.sv
