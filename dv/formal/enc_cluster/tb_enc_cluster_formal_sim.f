rtl/pkg/jr_pkg.sv
rtl/periph/jr_evb_pkg.sv
rtl/periph/jr_enc_cluster_pkg.sv
rtl/periph/jr_enc_cluster_rank.sv
rtl/periph/jr_enc_cluster_runs.sv
rtl/periph/jr_enc_cluster_slots.sv
dv/formal/enc_cluster/tb_enc_cluster_formal.sv
dv/formal/enc_cluster/tb_enc_cluster_formal_sim.sv
