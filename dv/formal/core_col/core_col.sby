# Column drain: two segments (two regions below, one above) and the column output, with
# stand-in regions, at most four read tags outstanding and a FIFO of eight beats.
# safety: full proof by 4-induction, including that the column ends a tag only after every
#   region has been done with it.
# bounds: full proof by 26-induction of the drain bound (16 BCs) and the close bound
#   (22 BCs), with the FIFO popped at least once in two BCs and rows that leave staging
#   within two BCs of reaching the head. It assumes the properties that safety proves
#   under the same environment, so both tasks must pass for the bounds to hold, except the
#   region done marks, on which no bound depends.
# cover: reachability within 24 BCs, with the FIFO popped at least once in eight BCs.
# stream_safety, stream_bounds: the same in streaming mode, where a region holds up to three
#   beats of a tag and can wait on a row in staging again, for up to two BCs, after any of
#   its grants. The drain bound becomes 18 BCs and the close bound 25 BCs, by 40-induction;
#   a close bound of 24 BCs was not decided at that depth.
# toa_safety, toa_bounds: the same in triggered mode with one entry of up to four beats per
#   region and tag, as a region with all 16 pixels hit and ToA stored sends. The drain bound
#   becomes 17 BCs and the close bound 27 BCs, by 40-induction; a close bound of 26 BCs was
#   not decided at that depth.

[tasks]
safety
bounds
cover
stream_safety
stream_bounds
toa_safety
toa_bounds

[options]
safety: mode prove
safety: depth 4
bounds: mode prove
bounds: depth 26
cover: mode cover
cover: depth 24
stream_safety: mode prove
stream_safety: depth 4
stream_bounds: mode prove
stream_bounds: depth 40
toa_safety: mode prove
toa_safety: depth 4
toa_bounds: mode prove
toa_bounds: depth 40

[engines]
safety: smtbmc yices
bounds: smtbmc bitwuzla
cover: smtbmc yices
stream_safety: smtbmc yices
stream_bounds: smtbmc bitwuzla
toa_safety: smtbmc yices
toa_bounds: smtbmc bitwuzla

[script]
safety: read_slang --no-implicit-memories --top tb_core_col_formal jr_pkg.sv jr_ram_1r1w.sv jr_fifo.sv jr_col_repeater.sv jr_col_segment.sv jr_col_output.sv jr_region_standin.sv tb_core_col_formal.sv
bounds: read_slang --no-implicit-memories --top tb_core_col_formal jr_pkg.sv jr_ram_1r1w.sv jr_fifo.sv jr_col_repeater.sv jr_col_segment.sv jr_col_output.sv jr_region_standin.sv tb_core_col_formal.sv
cover: read_slang --no-implicit-memories --top tb_core_col_formal -G POP_GAP=8 -G LONG_WAIT=4 jr_pkg.sv jr_ram_1r1w.sv jr_fifo.sv jr_col_repeater.sv jr_col_segment.sv jr_col_output.sv jr_region_standin.sv tb_core_col_formal.sv
stream_safety: read_slang --no-implicit-memories --top tb_core_col_formal -G STREAM=1 jr_pkg.sv jr_ram_1r1w.sv jr_fifo.sv jr_col_repeater.sv jr_col_segment.sv jr_col_output.sv jr_region_standin.sv tb_core_col_formal.sv
stream_bounds: read_slang --no-implicit-memories --top tb_core_col_formal -G STREAM=1 -G DRAIN_BOUND=18 -G CLOSE_BOUND=25 jr_pkg.sv jr_ram_1r1w.sv jr_fifo.sv jr_col_repeater.sv jr_col_segment.sv jr_col_output.sv jr_region_standin.sv tb_core_col_formal.sv
toa_safety: read_slang --no-implicit-memories --top tb_core_col_formal -G MAX_BEATS=4 jr_pkg.sv jr_ram_1r1w.sv jr_fifo.sv jr_col_repeater.sv jr_col_segment.sv jr_col_output.sv jr_region_standin.sv tb_core_col_formal.sv
toa_bounds: read_slang --no-implicit-memories --top tb_core_col_formal -G MAX_BEATS=4 -G DRAIN_BOUND=17 -G CLOSE_BOUND=27 jr_pkg.sv jr_ram_1r1w.sv jr_fifo.sv jr_col_repeater.sv jr_col_segment.sv jr_col_output.sv jr_region_standin.sv tb_core_col_formal.sv
prep -top tb_core_col_formal
bounds: chformal -assert -assert2assume tb_core_col_formal/low_queue_room_f tb_core_col_formal/high_queue_room_f tb_core_col_formal/credit_sum_f tb_core_col_formal/beat_order_f tb_core_col_formal/closed_drained_f tb_core_col_formal/grant_ready_f tb_core_col_formal/order_ok_f tb_core_col_formal/low_queue_ok_f tb_core_col_formal/high_queue_ok_f tb_core_col_formal/path_ok_f tb_core_col_formal/region_ok_f
stream_bounds: chformal -assert -assert2assume tb_core_col_formal/low_queue_room_f tb_core_col_formal/high_queue_room_f tb_core_col_formal/credit_sum_f tb_core_col_formal/beat_order_f tb_core_col_formal/closed_drained_f tb_core_col_formal/grant_ready_f tb_core_col_formal/order_ok_f tb_core_col_formal/low_queue_ok_f tb_core_col_formal/high_queue_ok_f tb_core_col_formal/path_ok_f tb_core_col_formal/region_ok_f
toa_bounds: chformal -assert -assert2assume tb_core_col_formal/low_queue_room_f tb_core_col_formal/high_queue_room_f tb_core_col_formal/credit_sum_f tb_core_col_formal/beat_order_f tb_core_col_formal/closed_drained_f tb_core_col_formal/grant_ready_f tb_core_col_formal/order_ok_f tb_core_col_formal/low_queue_ok_f tb_core_col_formal/high_queue_ok_f tb_core_col_formal/path_ok_f tb_core_col_formal/region_ok_f
safety: chformal -remove tb_core_col_formal/*drain_bound_f tb_core_col_formal/close_bound_f
stream_safety: chformal -remove tb_core_col_formal/*drain_bound_f tb_core_col_formal/close_bound_f
toa_safety: chformal -remove tb_core_col_formal/*drain_bound_f tb_core_col_formal/close_bound_f
cover: chformal -remove tb_core_col_formal/*drain_bound_f tb_core_col_formal/close_bound_f
bounds: chformal -remove tb_core_col_formal/closed_done_f tb_core_col_formal/done_ok_f
stream_bounds: chformal -remove tb_core_col_formal/closed_done_f tb_core_col_formal/done_ok_f
toa_bounds: chformal -remove tb_core_col_formal/closed_done_f tb_core_col_formal/done_ok_f

[files]
../../../rtl/pkg/jr_pkg.sv
../../../rtl/lib/jr_ram_1r1w.sv
../../../rtl/lib/jr_fifo.sv
../../../rtl/matrix/jr_col_repeater.sv
../../../rtl/matrix/jr_col_segment.sv
../../../rtl/matrix/jr_col_output.sv
jr_region_standin.sv
tb_core_col_formal.sv
