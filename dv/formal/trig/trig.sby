# Tag ownership in the trigger unit at full size: 64 tags, 80 read queue places.
# table: full proof by 3-induction of the tag table, with the read queue and the event
#   builder as an environment that may end an owner read at any time after its push.
# queue: full proof by 2-induction of the read queue alone, with the table rules as
#   assumptions: room for every push, and the pointers, counts and copies against the
#   reads in the live places.
# owner: full proof by 2-induction that an owner read stays in one place until its end,
#   assuming what queue proves under the same environment, so both tasks must pass.
# frame: full proof by 3-induction of frame tag uniqueness, with the streaming unit and the tag
#   table together: a tag is given to a new frame only after the owner read of its last frame
#   or trigger has ended. The broadcast unit's BCIDs and ignore marks and the register writes
#   are free, the BC count is free in every cycle, and the tag timeout is off.
# frame_timeout: the frame task with BCs counted from a free start and the tag timeout free
#   in every cycle, by 3-induction, so a frame's tag is never timed out while its frame is open.
# bmc: bounded proof of the whole unit over 12 clk_480 cycles (one BC) from reset, with
#   the broadcast unit cut so that its BC count, BCID and matrix-reset marks are free, and
#   the streaming enable and register writes free.

[tasks]
table
frame
frame_timeout
queue
owner
bmc

[options]
table: mode prove
table: depth 3
frame: mode prove
frame: depth 3
frame_timeout: mode prove
frame_timeout: depth 3
queue: mode prove
queue: depth 2
owner: mode prove
owner: depth 2
bmc: mode bmc
bmc: depth 12

[engines]
table: smtbmc yices
frame: smtbmc yices
frame_timeout: smtbmc bitwuzla
queue: smtbmc bitwuzla
owner: smtbmc bitwuzla
bmc: abc bmc3

[script]
table: read_slang --top tb_trig_table_formal jr_pkg.sv jr_trig_pkg.sv jr_tmr_copy.sv jr_tmr_reg.sv jr_trig_table.sv jr_trig_formal_clock.sv jr_trig_tag_flags.sv jr_trig_tag_states.sv jr_trig_table_shadow.sv tb_trig_table_formal.sv
table: prep -top tb_trig_table_formal
frame: read_slang --top tb_trig_frame_formal jr_pkg.sv jr_regs_pkg.sv jr_trig_pkg.sv jr_tmr_copy.sv jr_tmr_reg.sv jr_trig_table.sv jr_trig_stream.sv jr_trig_formal_clock.sv jr_trig_tag_flags.sv jr_trig_tag_states.sv jr_trig_table_shadow.sv tb_trig_frame_formal.sv
frame: prep -top tb_trig_frame_formal
frame_timeout: read_slang --top tb_trig_frame_formal -G TIMEOUT=1 jr_pkg.sv jr_regs_pkg.sv jr_trig_pkg.sv jr_tmr_copy.sv jr_tmr_reg.sv jr_trig_table.sv jr_trig_stream.sv jr_trig_formal_clock.sv jr_trig_tag_flags.sv jr_trig_tag_states.sv jr_trig_table_shadow.sv tb_trig_frame_formal.sv
frame_timeout: prep -top tb_trig_frame_formal
queue: read_slang --no-implicit-memories --top tb_trig_queue_formal jr_pkg.sv jr_trig_pkg.sv jr_tmr_copy.sv jr_tmr_reg.sv jr_ram_1r1w.sv jr_trig_queue.sv jr_trig_formal_clock.sv jr_trig_tag_flags.sv tb_trig_queue_formal.sv
queue: prep -top tb_trig_queue_formal
queue: chformal -remove tb_trig_queue_formal/owner_once_f
owner: read_slang --no-implicit-memories --top tb_trig_queue_formal jr_pkg.sv jr_trig_pkg.sv jr_tmr_copy.sv jr_tmr_reg.sv jr_ram_1r1w.sv jr_trig_queue.sv jr_trig_formal_clock.sv jr_trig_tag_flags.sv tb_trig_queue_formal.sv
owner: prep -top tb_trig_queue_formal
owner: chformal -assert -assert2assume tb_trig_queue_formal/push_room_f tb_trig_queue_formal/queue_ok_f tb_trig_queue_formal/groups_ok_f tb_trig_queue_formal/copies_ok_f
bmc: read_slang --no-implicit-memories --blackboxed-module jr_trig_bcast --top tb_trig_formal jr_pkg.sv jr_regs_pkg.sv jr_trig_pkg.sv jr_tmr_copy.sv jr_tmr_reg.sv jr_ram_1r1w.sv jr_trig_table.sv jr_trig_queue.sv jr_trig_lookup.sv jr_trig_bcast.sv jr_trig_stream.sv jr_trig.sv jr_trig_formal_clock.sv jr_trig_tag_flags.sv jr_trig_tag_states.sv tb_trig_formal.sv
bmc: prep -top tb_trig_formal
bmc: cutpoint -blackbox

[files]
../../../rtl/pkg/jr_pkg.sv
../../../rtl/pkg/jr_regs_pkg.sv
../../../rtl/periph/jr_trig_pkg.sv
../../../rtl/lib/jr_tmr_copy.sv
../../../rtl/lib/jr_tmr_reg.sv
../../../rtl/lib/jr_ram_1r1w.sv
../../../rtl/periph/jr_trig_table.sv
../../../rtl/periph/jr_trig_queue.sv
../../../rtl/periph/jr_trig_lookup.sv
../../../rtl/periph/jr_trig_bcast.sv
../../../rtl/periph/jr_trig_stream.sv
../../../rtl/periph/jr_trig.sv
jr_trig_formal_clock.sv
jr_trig_tag_flags.sv
jr_trig_tag_states.sv
jr_trig_table_shadow.sv
tb_trig_formal.sv
tb_trig_table_formal.sv
tb_trig_frame_formal.sv
tb_trig_queue_formal.sv
