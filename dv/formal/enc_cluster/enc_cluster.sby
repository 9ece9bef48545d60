# Cluster stage: the open runs and run update of jr_enc_cluster_runs and the runs that
# jr_enc_cluster_slots ends into each item, at two core columns of six region rows, with one
# watched pixel per pixel column at a free core column and row. Records come in the event
# builder's order, each with hits, and a column's last record is marked.
# runs: full proof by PDR that ended runs hold 1 to 16 pixels, open runs reach the top row of
#   the last record of their region column, and no run is open after the last record of its
#   column's part or at an event start.
# hits: full proof by 3-induction that every hit taken is in exactly one ended run or still
#   open, and that an item counts the pixels of its runs. It assumes the properties that runs
#   proves, so both tasks must pass.
# cover: reachability within 14 cycles of a run of 16 pixels, a run ended in the other region
#   column, an open run longer than a region, an event end that ends runs, and a watched pixel
#   sent.

[tasks]
runs
hits
cover

[options]
runs: mode prove
hits: mode prove
hits: depth 3
cover: mode cover
cover: depth 14

[engines]
runs: abc pdr
hits: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-implicit-memories --top tb_enc_cluster_formal jr_pkg.sv jr_evb_pkg.sv jr_enc_cluster_pkg.sv jr_enc_cluster_rank.sv jr_enc_cluster_runs.sv jr_enc_cluster_slots.sv tb_enc_cluster_formal.sv
prep -top tb_enc_cluster_formal
flatten
opt -full
opt_clean -purge
runs: chformal -remove tb_enc_cluster_formal/watch_once_f tb_enc_cluster_formal/item_hits_f
hits: chformal -assert -assert2assume tb_enc_cluster_formal/ended_length_f tb_enc_cluster_formal/open_runs_f tb_enc_cluster_formal/last_record_closes_f tb_enc_cluster_formal/start_closed_f tb_enc_cluster_formal/watch_taken_place_f tb_enc_cluster_formal/clustered_f tb_enc_cluster_formal/last_rows_f

[files]
../../../rtl/pkg/jr_pkg.sv
../../../rtl/periph/jr_evb_pkg.sv
../../../rtl/periph/jr_enc_cluster_pkg.sv
../../../rtl/periph/jr_enc_cluster_rank.sv
../../../rtl/periph/jr_enc_cluster_runs.sv
../../../rtl/periph/jr_enc_cluster_slots.sv
tb_enc_cluster_formal.sv
