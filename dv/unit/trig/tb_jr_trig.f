+incdir+dv/unit/cmd
rtl/pkg/jr_pkg.sv
rtl/pkg/jr_regs_pkg.sv
rtl/periph/jr_trig_pkg.sv
rtl/lib/jr_sync.sv
rtl/lib/jr_reset_sync.sv
rtl/lib/jr_ram_1r1w.sv
rtl/lib/jr_tmr_copy.sv
rtl/lib/jr_tmr_reg.sv
rtl/periph/jr_bx_timer.sv
rtl/periph/jr_cmd_sampler.sv
rtl/periph/jr_cmd_framer.sv
rtl/periph/jr_cmd_decode.sv
rtl/periph/jr_cmd.sv
rtl/periph/jr_cal.sv
rtl/periph/jr_trig_lookup.sv
rtl/periph/jr_trig_stream.sv
rtl/periph/jr_trig_table.sv
rtl/periph/jr_trig_queue.sv
rtl/periph/jr_trig_bcast.sv
rtl/periph/jr_trig.sv
rtl/sva/jr_ram_1r1w_chk.sv
rtl/sva/jr_cmd_chk.sv
rtl/sva/jr_cal_chk.sv
rtl/sva/jr_trig_chk.sv
rtl/sva/jr_tmr_reg_chk.sv
dv/formal/trig/jr_trig_tag_flags.sv
dv/formal/trig/jr_trig_tag_states.sv
dv/formal/trig/jr_trig_tags_sva.sv
dv/unit/trig/tb_jr_trig.sv
