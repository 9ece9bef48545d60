rtl/sva/jr_cal_chk.sv
rtl/sva/jr_cfg_chk.sv
rtl/sva/jr_cmd_chk.sv
rtl/sva/jr_col_output_chk.sv
rtl/sva/jr_col_repeater_chk.sv
rtl/sva/jr_col_segment_chk.sv
rtl/sva/jr_enc_chk.sv
rtl/sva/jr_enc_pack_chk.sv
rtl/sva/jr_enc_cluster_chk.sv
rtl/sva/jr_evb_chk.sv
rtl/sva/jr_fifo_chk.sv
rtl/sva/jr_mon_chk.sv
rtl/sva/jr_out_chk.sv
rtl/sva/jr_pix_region_chk.sv
rtl/sva/jr_ram_1r1w_chk.sv
rtl/sva/jr_ram_1r1w_sync_chk.sv
rtl/sva/jr_tmr_reg_chk.sv
rtl/sva/jr_trig_chk.sv
rtl/sva/jr_core_col_chk.sv
rtl/sva/jr_top_chk.sv
