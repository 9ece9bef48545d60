# Tag ownership in the trigger unit at full size: 64 tags, 80 read queue places.
# table: full proof by 3-induction of the tag table, with the read queue and the event
#   builder as an environment that may end an owner read at any time after its push.
# queue: 3-induction of the read queue alone, with the table rules as assumptions. It has
#   not closed within its 15-minute limit, so it ends undecided and the job fails.
# bmc: bounded proof of the whole unit over 16 clk_480 cycles from reset, with the
#   broadcast unit cut so that its BC count, BCID and matrix-reset marks are free.

[tasks]
table
queue
bmc

[options]
table: mode prove
table: depth 3
queue: mode prove
queue: depth 3
queue: timeout 900
bmc: mode bmc
bmc: depth 16

[engines]
table: smtbmc yices
queue: smtbmc yices
bmc: abc bmc3

[script]
table: read_slang --top tb_trig_table_formal jr_pkg.sv jr_trig_pkg.sv jr_tmr_copy.sv jr_tmr_reg.sv jr_trig_table.sv tb_trig_table_formal.sv
table: prep -top tb_trig_table_formal
queue: read_slang --no-implicit-memories --top tb_trig_queue_formal jr_pkg.sv jr_trig_pkg.sv jr_tmr_copy.sv jr_tmr_reg.sv jr_ram_1r1w.sv jr_trig_queue.sv tb_trig_queue_formal.sv
queue: prep -top tb_trig_queue_formal
bmc: read_slang --no-implicit-memories --blackboxed-module jr_trig_bcast --top tb_trig_formal jr_pkg.sv jr_trig_pkg.sv jr_tmr_copy.sv jr_tmr_reg.sv jr_ram_1r1w.sv jr_trig_table.sv jr_trig_queue.sv jr_trig_bcast.sv jr_trig.sv tb_trig_formal.sv
bmc: prep -top tb_trig_formal
bmc: cutpoint -blackbox

[files]
../../../rtl/pkg/jr_pkg.sv
../../../rtl/periph/jr_trig_pkg.sv
../../../rtl/lib/jr_tmr_copy.sv
../../../rtl/lib/jr_tmr_reg.sv
../../../rtl/lib/jr_ram_1r1w.sv
../../../rtl/periph/jr_trig_table.sv
../../../rtl/periph/jr_trig_queue.sv
../../../rtl/periph/jr_trig_bcast.sv
../../../rtl/periph/jr_trig.sv
tb_trig_formal.sv
tb_trig_table_formal.sv
tb_trig_queue_formal.sv
