rtl/pkg/jr_pkg.sv
rtl/pkg/jr_regs_pkg.sv
rtl/matrix/jr_pix_region_pkg.sv
rtl/periph/jr_evb_pkg.sv
rtl/periph/jr_trig_pkg.sv
rtl/periph/jr_enc_cluster_pkg.sv
rtl/lib/jr_sync.sv
rtl/lib/jr_reset_sync.sv
rtl/lib/jr_clock_gate.sv
rtl/lib/asap7/jr_clock_gate.sv
rtl/lib/jr_ram_1r1w.sv
rtl/lib/jr_ram_1r1w_sync.sv
rtl/lib/asap7/jr_ram_1r1w_sync.sv
rtl/lib/jr_fifo.sv
rtl/lib/jr_tmr_copy.sv
rtl/lib/jr_tmr_reg.sv
rtl/matrix/jr_col_bcast_delay.sv
rtl/matrix/jr_col_output.sv
rtl/matrix/jr_col_repeater.sv
rtl/matrix/jr_col_report_adder.sv
rtl/matrix/jr_col_segment.sv
rtl/matrix/jr_core_col.sv
rtl/matrix/jr_pix_cfg.sv
rtl/matrix/jr_pix_region.sv
rtl/matrix/jr_pix_sampler.sv
rtl/matrix/jr_pix_tot.sv
rtl/matrix/jr_pix_window.sv
rtl/matrix/jr_region_compress.sv
rtl/matrix/jr_region_lbuf.sv
rtl/matrix/jr_region_staging.sv
rtl/periph/jr_bx_timer.sv
rtl/periph/jr_cal.sv
rtl/periph/jr_cfg.sv
rtl/periph/jr_cfg_counter.sv
rtl/periph/jr_cfg_pixcfg.sv
rtl/periph/jr_cmd.sv
rtl/periph/jr_cmd_decode.sv
rtl/periph/jr_cmd_framer.sv
rtl/periph/jr_cmd_sampler.sv
rtl/periph/jr_enc_cluster_rank.sv
rtl/periph/jr_enc_cluster_runs.sv
rtl/periph/jr_enc_cluster_slots.sv
rtl/periph/jr_enc_cluster_item.sv
rtl/periph/jr_enc_cluster.sv
rtl/periph/jr_enc.sv
rtl/periph/jr_enc_code.sv
rtl/periph/jr_enc_pack.sv
rtl/periph/jr_evb.sv
rtl/periph/jr_evb_drain.sv
rtl/periph/jr_mon.sv
rtl/periph/jr_mon_counters.sv
rtl/periph/jr_mon_hist.sv
rtl/periph/jr_mon_words.sv
rtl/periph/jr_out.sv
rtl/periph/jr_out_gearbox.sv
rtl/periph/jr_out_queue.sv
rtl/periph/jr_out_sched.sv
rtl/periph/jr_out_scrambler.sv
rtl/periph/jr_trig.sv
rtl/periph/jr_trig_lookup.sv
rtl/periph/jr_trig_stream.sv
rtl/periph/jr_trig_bcast.sv
rtl/periph/jr_trig_queue.sv
rtl/periph/jr_trig_table.sv
rtl/jr_top.sv
