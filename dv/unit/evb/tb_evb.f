rtl/pkg/jr_pkg.sv
rtl/lib/jr_ram_1r1w.sv
rtl/lib/jr_fifo.sv
rtl/periph/jr_evb_pkg.sv
rtl/periph/jr_enc_cluster_pkg.sv
rtl/periph/jr_enc_cluster_rank.sv
rtl/periph/jr_enc_cluster_runs.sv
rtl/periph/jr_enc_cluster_slots.sv
rtl/periph/jr_enc_cluster_item.sv
rtl/periph/jr_enc_cluster.sv
rtl/periph/jr_enc_code.sv
rtl/periph/jr_enc_pack.sv
rtl/periph/jr_enc.sv
rtl/periph/jr_evb_drain.sv
rtl/periph/jr_evb.sv
rtl/sva/jr_fifo_chk.sv
rtl/sva/jr_ram_1r1w_chk.sv
rtl/sva/jr_enc_chk.sv
rtl/sva/jr_enc_pack_chk.sv
rtl/sva/jr_enc_cluster_chk.sv
rtl/sva/jr_evb_chk.sv
dv/unit/evb/tb_evb.sv
