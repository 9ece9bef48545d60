Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who had only the requirements and the plan.
They worked concrete cases through it and reported faults they could show.
The table keeps each fault, its severity, the fix taken into the design, and the test or run that covers it.
A second review of the plan added DR-13 to DR-16, and DR-17 was found by the gate-level upset test.
The review of triggerless streaming mode, by a reviewer who had no part in it, added DR-18 to DR-22.
The review of time of arrival, by a reviewer who had no part in it, added DR-23 to DR-26.
The review of cluster compression, by a reviewer who had no part in it, added DR-C1 to DR-C5.
A review of the laid-out design added DR-27 to DR-30.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-1
     - One lane saturated and reads at 1 MHz. Columns stall on full FIFOs, read tags keep arriving with no handshake, a segment tag queue overflows and the event builder waits forever.
     - critical
     - Read tags are issued to the columns under credits, never more than the segment queue depth outstanding per column.
     - Top scenarios ``reads_into_saturated_lane``, ``single_lane_saturation`` and the whole-matrix scenarios on one lane, each equal to the model on every event, counter and cycle of ``busy_o``; core column units ``credits`` and ``slow_credits``; queue-overflow SVA in the segment checker; formal job ``core_col``.
   * - DR-2
     - L + K equal to the staging time in dual-slope mode. The trigger arrives in the BC in which the row moves to the buffer and matches neither, so triggered hits expire uncounted.
     - critical
     - A leaving row stays valid and compared until its entry is written, and the match of that BC is merged into the write.
     - Region unit ``test_staging_match`` (L + K = S - 1, S, S + 1 in each mode); formal job ``pix_region``.
   * - DR-3
     - Trigger at frame position 3 and the read in the next frame. The read reaches the regions first and the column ends the tag empty.
     - critical
     - A read is held until two BCs after its trigger reached the matrix, and the match is evaluated before the pending line.
     - Trigger unit ``test_read_after_trigger``; top scenario ``read_after_trigger``.
   * - DR-4
     - Staging rows held for a fixed time lose 0.2% to 0.4% in linear mode and several percent in dual-slope mode.
     - major
     - A row leaves staging as soon as all its pixels have fallen or saturated, oldest first, one per BC.
     - Region unit ``test_tot_modes``; ``make -f dv/top/top.mk top-efficiency`` (linear mode only so far).
   * - DR-5
     - An idle region gates the state it needs at wake-up, so the first hit after idle is lost or mislabelled.
     - major
     - Broadcast registers, previous sample, busy flags and the configuration chain stay on the ungated clock, and the gate stays open while a chain shifts.
     - Region unit ``test_idle_phases`` and ``test_config_chain``; top scenario ``idle_matrix_wake``.
   * - DR-6
     - A read of an unknown tag, queued behind a backlog, meets a reuse of that tag and drains or frees it.
     - critical
     - Read-queue entries carry an owner bit; only the owner read drains the columns and frees the tag.
     - Trigger unit ``test_unknown_and_duplicate`` and ``test_timeout``; top scenario ``non_owner_reads``.
   * - DR-7
     - Periphery reset with full FIFOs and queued tags leaves credits at zero or stale beats in the FIFOs.
     - critical
     - While the matrix sees the periphery in reset it clears queues, repeaters, skid buffers and flow control; credits restart at the FIFO depth.
     - Core column units ``periph_reset`` and ``periph_reset_read``; top scenario ``periphery_reset_under_backpressure`` and its sweep of reset starts over 13 BC offsets at two clk_480 phases; periphery resets at random times in the random stress scenarios.
   * - DR-8
     - Matrix reset while tags are in flight leaves the event builder waiting for a tag that will never end.
     - critical
     - Every tag issued to the columns is closed with the matrix-reset flag after a FIFO flush, and pending tags are flagged.
     - Event builder unit, matrix reset with reads in flight; trigger unit ``test_matrix_reset``; top scenarios ``matrix_reset_in_flight``, ``matrix_reset_stages`` and its sweep of reset starts over 13 BC offsets at two clk_480 phases; matrix resets at random times in the random stress scenarios.
   * - DR-9
     - A ToT-mode write with rows in staging makes them retire at once or never.
     - major
     - The mode is latched per row, and each slot pointer has its own valid bit.
     - Region unit ``test_mode_writes``.
   * - DR-10
     - Loss counters depend on grant and free timing that the plan left open, so no model can match them.
     - critical
     - The specification fixes every such rule, and the model times each decision to the cycle.
     - Every top-level scenario compares every event, counter, register read and monitor word with the model, and ``busy_o`` in every clk_480 cycle. The rules for the column flow control, the encoder pipeline and the fill histogram samples were stated where the specification had been silent.
   * - DR-11
     - A separate end marker per column and several bubbles per column switch load the event builder to 65% to 85%.
     - major
     - Last-beat flag, empty columns skipped at no cost, at most one lost cycle per column with hits.
     - Event builder unit, cycle cost per column switch; read-to-last-block percentile on the full matrix over 456 events (``top-full-latency``, README).
   * - DR-12
     - The full chip does not fit a flat timing run in 24 GiB.
     - major
     - Hierarchical synthesis and timing; the layout slice is the reduced size.
     - ``make synth``, ``make pnr`` (``doc/implementation.rst``).
   * - DR-13
     - Striped lanes carry nothing that marks a common position, so a receiver cannot remove lane skew and events decode as wrong hits.
     - major
     - Alignment stripes with a sequence number at lane start and every ALIGN_PERIOD stripes.
     - Output unit, lane skew of 1 to ALIGN_PERIOD / 2 - 1 blocks recovered by a receiver that uses the alignment blocks.
   * - DR-14
     - Repeated or unknown reads fill the read queue, the owner write of a pending tag is lost and the tag is stranded.
     - critical
     - 64 places are reserved for owner reads and 16 for other reads; further non-owner reads are dropped and counted.
     - Trigger unit ``test_saturation`` (non-owner reads fill their places, then an owner read and a timeout still own their tags).
   * - DR-15
     - A region whose tagged row is still in staging is overtaken by a higher region, which breaks the row-delta code.
     - critical
     - The segment serves the lowest pending region, including one still in staging, and waits for it.
     - Core column unit ``staging_overtake``.
   * - DR-16
     - Synthesis merges the three copies of a triplicated register, and every planned check still passes.
     - major
     - Each copy is a kept instance of its own; the netlist is checked for three copies, and the upset test runs on it.
     - Register unit ``test_upset``; copy count after synthesis in ``make synth`` and after layout in ``make pnr``, for every register listed in ``syn/tmr_required.txt`` (the global registers and the command and trigger state); one-copy upsets of every triplicated register and two-copy upsets of six of them on the synthesized periphery netlists in ``make netlist-test``; ``top/jr_top_upset`` on the RTL.
   * - DR-17
     - The three copies of a triplicated register load from one voter and load multiplexer. A transient on that shared net at a clock edge writes the same wrong value into all three copies, and the vote cannot repair it.
     - major
     - Each copy votes with the other two and chooses its own next value inside its kept wrapper, so a transient in one voter reaches one copy only. The load enable and data of a write remain shared.
     - Register unit tests with forced upsets; ``make netlist-test`` forces the D input of one copy; the copy-count check of ``make synth``.
   * - DR-18
     - 16-BC frame at L = 16. The frame's read is queued when its last window is named but held only against the first window's trigger time, so it reaches the regions before the triggers of the last four windows. Up to a quarter of the frame's hits stay triggered, are never counted, and come out in a later event of the same tag with offsets that look valid.
     - critical
     - Every window of a frame refreshes its tag's trigger time, so the read is held against the last window. The frame's first BCID and timestamp are kept in fields of their own.
     - Top scenarios ``stream_last_window_frame8``, ``_frame16``, ``_frame32`` and ``_frame64`` (hits in the last four windows of a frame at L = 16, a full region in the last window, the regions checked empty of triggered entries after every frame while the stream goes on). Every streaming scenario checks every region at its end.
   * - DR-19
     - 64-BC frame with TAG_TIMEOUT = 32. The timeout fires in the middle of the frame, the discard read drains the tag, later windows still trigger with it and their entries leak, and the frame's own read gives a TAG_UNKNOWN event.
     - critical
     - TAG_TIMEOUT counts from the trigger time of the last window, so it cannot act while the frame is open.
     - Top scenarios ``stream_tag_timeout_1``, ``_2`` and ``_32``, each with hits in every window and every frame length, TAG_TIMEOUTS read as 0 and every TAG_TIMEOUT counter equal to the model.
   * - DR-20
     - A tag pending from a trigger command when streaming begins, and its read command ignored. The tag hangs until its timeout, or forever with TAG_TIMEOUT = 0, and every 64th frame is refused.
     - critical
     - Read commands are still taken in streaming mode but never own a frame's tag. The frame rotation takes the next free tag and refuses a frame only when no tag is free.
     - Top scenario ``stream_entry_with_pending_tags`` (eight command-triggered tags pending at entry with TAG_TIMEOUT = 0, four read before the entry and four during the stream, each giving one owner event with its hit); ``stream_commands`` (reads of the tags that open frames hold give TAG_UNKNOWN events).
   * - DR-21
     - LATENCY written from 20 to 16 while streaming leaves four windows unnamed, so the frame's read is never queued and its tag and entries hang. A write from 16 to 20 names windows twice and refuses the next frame.
     - critical
     - LATENCY and the frame length are latched at mode entry, and a write of either while streaming is held until the next entry.
     - Top scenarios ``stream_latency_write_20_to_16`` and ``stream_latency_write_16_to_20`` (register reads return the held value, an exit and an entry write within one frame keep the stream running, then an exit and an entry latch the new value); ``stream_random_seed1``, ``_seed2`` and ``_seed3``.
   * - DR-22
     - Frame length written from 64 to 8. The last 64-BC frame is built with the 3-bit offsets of the new length, so a hit in window 42 is sent as offset 2, and frames start off the new length's grid.
     - critical
     - Each frame's length, first BCID and first timestamp travel with its tag and its read, and the event builder uses those, never the registers. The length is latched at mode entry as in DR-21.
     - Top scenarios ``stream_frame_write_64_to_8`` and ``stream_frame_write_8_to_64`` on one lane, with frames still queued at the new entry; ``stream_exit_entry_backpressure``. The scoreboard compares the frame length code and every hit's window offset with the model, and checks that every frame starts at a BCID that is a multiple of its length.
   * - DR-23
     - ToA enabled during traffic. An older 16-hit linear row stored without ToA (two beats) lands in an event with TOA_PRESENT, so its record needs 64 bits of code 15 that no beat brings, and a 16-hit binary row needs 64 bits of ToT zeros. The packer either widens, which lengthens its 480 MHz path, or stalls in a way that the plan leaves open, so two correct designs differ at ``busy_o``.
     - major
     - Slots are stored in output order, all ToT fields and then all ToA fields. The packer keeps its width, and a record of more than 118 coded bits takes a second packer step. The specification states the step count as a rule of the record's hits and the event's flags, so the model times ``busy_o`` to the cycle.
     - Top scenario ``toa_layout_writes_1_lane`` (TOT_CTRL.toa, the ToT mode and ENC_CTRL.tot_suppress written during traffic through all twelve combinations and back, regions of 1 to 16 hits on one lane, every event and cycle of ``busy_o`` equal to the model); ``toa_random_7``, ``_19`` and ``_31``.
   * - DR-24
     - Single-lane saturation with ToA, and the size cap falls after beat 2 of a four-beat record. Cutting or counting per beat sends the hitmap and ToT without the ToA that the event start promises, and counts the same hits as delivered and as TRUNCATED.
     - critical
     - A record stays whole. Its first beat gives its coded size, the cap keeps or drops whole records, the delivered, TRUNCATED and TAG_TIMEOUT counts take a record's hits once, and a record cut by a matrix reset is dropped whole.
     - Top scenario ``toa_saturation_caps_1_lane`` (16-hit regions on one lane with SIZE_CAP 0 to 8, so that the cap falls in the header and in each of the four beats of a record, and every BUSY event must keep exactly the records that end within the cap); ``toa_tag_timeout_records`` (four-beat records drained by discard reads); ``toa_matrix_reset_mid_record`` (36 matrix resets stepped across the drain of four-beat records, every region of an event whole).
   * - DR-25
     - ToA on in linear mode, a 3-hit row stores ToT and ToA in one slot row. After a write of binary mode, a 3-hit row stores ToA only, also in one slot row. The two beats look alike, so one record is sent with its ToA as ToT.
     - critical
     - Each entry keeps its stored layout (ToT stored, ToA stored), and every beat carries it with its beat index.
     - Top scenario ``toa_layout_writes_1_lane``, where the hits of windows away from the writes are also checked against their placed phases, with code 15 for rows stored without ToA; ``toa_every_pixel_one_bc`` (linear, binary and dual-slope with ToA, with and without ToT suppression).
   * - DR-26
     - With ToA the slot pool, not the entry count, becomes the limit (about 0.30% of hit BCs against 0.16% for entries at the design point), and the loss falls on the largest entries. The fill histogram counts entries only, so nothing checks the sizing of the pool. The compound-Poisson computation gives 3.6e-5 of the hits lost with 24 slot rows (2.3e-6 for the 24 entries alone), and the model alone counted 2.3e-5 of its hits as BUFFER_FULL (README, Slot pool sizing with ToA). The estimate's 0.16% is the Erlang loss of 24 entries at a mean occupancy of about 12.8 entries, where the cluster generator of the testbench gives 7.64 at the design point, and the loss falls steeply with the occupancy (1.2e-6 of hit BCs at 7.64). The estimate also counts hit BCs, while the computation and the model weight each lost entry by its hits.
     - minor
     - The pool is sized with a hit-weighted compound-Poisson computation, and the testbench reads the slot-row fill of every region from a checker signal and compares it.
     - Top scenario ``toa_slot_pool_full`` (four-row and two-row entries fill the pool of 24 rows, BUFFER_FULL counts); the slot rows in use of every region are compared with the model in every BC of every top-level scenario. ``top-efficiency TOA=1`` compares the slot-row fill of the design point on the 2 x 96 slice with the computation and with the model, and ``slot-pool-table`` gives the computed loss (README, measured results).
   * - DR-C1
     - A run was placed relative to the record that ended it, but a clustered event sends no region records. Single hits at rows 5 and 21 of one pixel column lie at the same place in their regions and would give two identical run records, and a run ended at the end of its core column has no ending record at all, so the receiver could not place either.
     - critical
     - Every run record carries its pixel column and its first row as a step from the reference row of its pixel column, which is 0 at the column's first run in the core column and then the row above the previous run sent. Runs of a pixel column are sent in ascending row, so every step is at least 0 and a receiver places every run from the stream alone.
     - Top scenario ``cluster_run_placements`` (runs at the first and last rows, far apart and one pixel apart in one pixel column, runs of 16 and 17 pixels aligned to regions and not, a whole pixel column, and runs in every pixel column of both core columns, each with ToT, with ToT and ToA, and with ToA alone). Each event must hold exactly the placed pixels in the order of their runs and items and take the bits of their run records, both worked out from the specification by the harness. The lane receiver decodes every run from the stream alone, and the scoreboard compares it with the model.
   * - DR-C2
     - In a BUSY clustered event the first-beat rule counted every hit of a record as delivered, while the packer dropped a later run that held one of those hits as TRUNCATED, so the hit was counted twice. A cap in region-record bits could also cut records that the cap on runs would keep.
     - critical
     - In a clustered event the event builder passes every record to the encoder. The packer alone applies the cap, to whole items, and counts the hits of dropped items TRUNCATED in their core column. The first-beat rule holds for unclustered events only.
     - Top scenario ``cluster_saturation_caps_1_lane`` (pairs of events on one lane, the second of each pair BUSY, SIZE_CAP swept from 0 to past the whole event, so that the cap falls in the first item, inside items of two and three packer steps, and in the last item of each core column). Every BUSY event must keep exactly the items that end within the cap, in their bits, with TRUNCATED as the plan gives. ``cluster_saturation_matrix_resets_1_lane`` cuts BUSY events with a matrix reset under caps of 0, 1, 3 and 256 blocks, so that the cap meets the item of the event end. Every counter and the hit count of every event are compared with the model.
   * - DR-C3
     - Records of regions 2, 7 and 8 of one core column in consecutive cycles. Record 7, of the other region column, ended a run of region column 0 that waited over region 4, and record 8 could read that run before its update was written and send rows 6 and 7 a second time.
     - critical
     - A record touches only the runs of its own region column. A run that waits over a region without hits is ended by the next record of its region column, or by the last record of the core column. The update of one record is complete before the next record's, so records in consecutive cycles need no hold and the stage adds no cycle.
     - Top scenario ``cluster_region_column_orders`` (regions 2, 7 and 8, alternating region columns that continue their runs, waiting runs in both region columns, runs of 16 passed between eight records, and every region of a core column, each once with core column 0 full so that core column 1 sends its one-beat records in consecutive cycles, and once alone so that they come a BC apart). The unit testbench ``unit/enc/tb_enc_cluster`` drives every interleaving of records of both region columns over three region rows, back to back and with gaps.
   * - DR-C4
     - Every even pixel row injected. Each record ends eight runs of one pixel, and a stage that took one run per cycle would need eight cycles per record, slower than the lanes, so busy would never rise while reads, buffers and tags backed up. Run records of such horizontal patterns are also longer than region records.
     - major
     - The runs that one record ends form one item, and the packer takes an item of *b* bits in max(1, ceil(*b* / 118)) steps, so the stage falls behind only when records come faster than one per cycle, as in the region format. The specification states that some patterns code longer with clustering.
     - Top scenarios ``cluster_even_rows_1_lane`` and ``cluster_even_rows_4_lanes`` (digital injection into every even pixel row every 16 BCs, first without and then with clustering, every event equal to the plan of its runs, ``busy_o`` raised by the clustered events and equal to the model in every cycle, and BUSY events on one lane). The run reports the bits of hit data per hit with and without clustering.
   * - DR-C5
     - The cycle budget of the design point counted records only. It left out holds between records of one region column, extra packer steps for long items and a flush of open runs at each column end, about 260 cycles against the event builder's 220, which put the 10 us target at risk.
     - major
     - The last record of a core column ends its open runs in its own item, so no flush cycle is needed. Records of one region column need no hold, long items cost their packer steps, and the stage runs beside the event builder.
     - Top scenarios ``cluster_design_point_1_lane``, ``_4_lanes``, ``_toa_1_lane`` and ``_toa_4_lanes`` (the design point on the 2 x 8 slice with clustering, every event, counter and cycle of ``busy_o`` equal to the cycle-timed model, and the read-to-last-block latency printed). With clustering the design-point efficiency on the 2 x 96 slice is 100% over 15,886 hits (``top-efficiency CLUSTER=1``), and the 99th percentile on the full matrix is 1,690 ns over 156 events (``top-full-latency CLUSTER=1``), both in the README under Measured results.
   * - DR-27
     - Command frames at a fixed phase at which the bit boundaries meet clk_480 edges, so that the first sample of a changed bit can read the old value. The first sample of one change in each of syncs 0 to 3 is late, and the pick moves from the second to the third sample and back. At the move back no sample of the bit in progress was strobed, so the framer lost a bit in syncs 2 and 4, the decoder did not lock within the eight sync frames, and the BCR, the LATENCY write and both reads after them were lost.
     - critical
     - A move of the pick to the next later sample skips one strobe only when it wraps from the last position to the first, and a move to the next earlier sample that wraps from the first position to the last strobes in the window-end cycle itself, so every move neither drops nor repeats a bit (Phase pick and lock).
     - Top scenarios ``cmd_late_first_sample_locks`` (the case above) and ``cmd_late_first_sample_random`` (a power-up and 16 periphery resets, the first sample of every change late at random, each followed by eight sync frames and the commands, then traffic against the model). Unit testbench ``tb_jr_cmd`` (every move of the pick at each boundary position, and 96 random runs of phase and lateness with every strobe traced to its bit) and ``tb_jr_cmd_phase`` (all twelve boundary positions, written from the specification alone). Checker assertions ``bit_gap_a`` and ``bit_period_a`` of ``jr_cmd_chk``.
   * - DR-28
     - A PIXCFG_DATA step running in BC *n*, and ``rst_480_ni`` falling late in phase 11 of BC *n*. The step drivers and the matrix copy of LATENCY, TOT_CTRL and WINDOW_PHASE were cleared as the reset fell, between clk_bx edges, while they drive clk_bx flops that this reset does not clear and that are timed only by multicycle paths from phase 11. Some chain flops of a column could shift and their neighbours hold, so the pixel configuration that a periphery reset must keep came out scrambled.
     - critical
     - The copy, the step drivers and their hold copies are cleared only from a clk_bx flop of the top that shows the matrix the periphery in reset (from BC *f* + 1), so they change only with a clk_bx edge, and the clear is timed as data. A phase count of the drive ends the shift enable of the running step with its own BC, so the step completes once (Resets, Pixel configuration).
     - Top scenario ``periphery_reset_during_pixcfg_step`` (the reset falling in each of the twelve phases of the BC of the first and of the second step, every chain bit read back and compared with the model). Unit testbench ``tb_jr_cfg`` (the same 24 falls). Checker assertions ``facing_bx_edge_a`` and ``facing_steady_a`` of ``jr_top_chk``, which fire on the old RTL in every periphery reset scenario that holds a non-reset copy. The clear path timed at both corners as a named group of the assembled slice timing (``make pnr``, ``doc/implementation.rst``).
   * - DR-29
     - Two periphery units joined through logic on both sides, such as the service handshake from the service FIFO of ``jr_cfg`` through ``jr_out`` and back. Each unit port had a 600 ps maximum and a 100 ps minimum budget, so each side could use about 1,433 ps of the 2,083 ps cycle, and a sender could change its output 100 ps before the edge where the receiver assumed 100 ps after it. The blocks were laid out and timed alone, each with its own clock tree, so no run timed a path across a unit boundary or the skew between blocks.
     - major
     - ``make pnr`` also times the assembled slice from the routed blocks, with each block's extracted parasitics and clock tree, at both corners, and fails on a negative or missing figure.
     - The slice rows of the layout table (``make pnr``, ``doc/implementation.rst``).
   * - DR-30
     - A corner's hold report, or a whole corner, that gave no recognized line. The synthesis and layout tables failed a run only on a value that began with a minus sign, so a missing figure printed as ``-`` and passed.
     - major
     - The corner report step stops on a report that yields no slack or a line it cannot read, and both tables fail on every missing figure of an explicit list of corners and checks.
     - Each failure mode shown once on a scratch copy of a result file (``doc/implementation.rst``).
