Top-level test plan
===================

The top-level tests drive ``jr_top`` from a C++ harness and compare everything it sends with the transaction-level reference model.
The harness is written from the interface specification and the port list of ``jr_top`` alone.
It builds with Verilator, and the clocks are driven from C++, so no timing support is needed.
Every test starts from a random initial state (``--x-initial unique`` and ``+verilator+rand+reset+2`` with the test's seed), with assertions on.

Harness
-------

The harness holds one chip, one reference model and the parts below.
All stimulus goes to the chip and to the model together, in time order, a few BCs ahead of the chip.
Inputs change between clk_480 edges, so sample *k* of a pixel or of ``cmd_i`` is the value at edge *k* without doubt.
Pixel and command inputs change with the falling edge of ``clk_480_i``, and the two resets a quarter period before the rising edge that first samples them, so that no reset edge meets an edge of either clock.
``clk_bx_i`` rises with every twelfth rising edge of ``clk_480_i``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - part
     - what it does
   * - front end
     - Turns charge into a discriminator pulse on the 480 MHz grid. The threshold follows ``pix_trim_o`` plus a fixed per-pixel offset, small signals rise up to four clk_480 cycles late (timewalk), and the pulse length grows with the charge above threshold. Charge that arrives while a pulse is still high stretches it. When ``cal_strobe_o`` rises, every pixel with ``pix_inj_en_o`` set gets the charge of ``cal_amp_o``.
   * - cluster generator
     - Draws a Poisson number of tracks per BC from the interaction point, so that the mean hit rate per pixel is the one asked for. The cluster length along the column follows the track angle at the module position (longer at larger pseudorapidity), and the charge is shared between rows in proportion to the path length, and between neighbouring columns near their boundary.
   * - command source
     - Sends sync frames at lock and at least every 32 frames, Poisson triggers at a set rate packed into trigger frames with tag allocation, reads after a set delay, register writes and reads, BCR and CAL. Any frame can be placed at any command BC, trigger frames are placed between the frames of multi-frame commands, and the stream can be shifted by bits and clk_480 cycles. The host never reuses a tag before it has received the tag's event, unless a test places the trigger itself.
   * - lane receiver
     - De-gearboxes each lane (bit 0 first), finds block lock from 32 good sync headers, descrambles, aligns the lanes by the alignment sequence number, destripes, and decodes event start, data, event end and service blocks. It decodes the hit data into hits and checks the structure (no data outside an event, block count, valid bits, zero padding, hit count, ascending columns and regions, the shortest region code, tag of the event end). In a frame event (STREAM set) it reads the window offset of every record with log2 of the frame length bits, and the step-0 code of a region repeated for a later window, which must carry a higher offset. In an event with TOA_PRESENT it reads the ToA field after the ToT field of every record and refuses the unused codes 12 to 14.
   * - scoreboard
     - Compares every event (all fields, STREAM, the frame length code and TOA_PRESENT included, and every hit with its ToT, ToA and window offset, in order) with the model, every register read and monitor word with the model, the order of events against the order of host reads, and the BCID against the BCR frames the host sent. Frame events answer no host read, and each must start at a BCID that is a multiple of its frame length. A watchdog fails the test when a predicted event, register read or monitor word has not arrived within a bound, and anything still predicted or unmatched at the end of the test is an error. Monitor words count as progress for the watchdog only while no event or register read is outstanding, so a hung event is not hidden by a running monitor.
   * - region check
     - Reads ``chk_triggered_count`` of the bound checker of every region (the number of its entries and staging rows that hold a trigger tag) through the simulator's public access, made public by ``dv/top/region_check.vlt``. The instances are found by iterating the scopes of the design, and the check fails when any region holds a triggered entry, or when the signal is missing from any of the slice's regions. The harness reads ``chk_slot_rows_used`` (the slot rows in use) the same way at the start of every BC of every scenario, takes each region's core column and *q* from the generate indices of its scope, and compares it with the model's count for the BC before. That count is the one at the start of that BC, or 0 when a matrix reset was first sampled within it, because the reset clears the regions as ``rst_bx_ni`` falls.
   * - pin monitors
     - Compare ``hit_or_o`` with the model at every edge, also while the periphery is in reset but not during a matrix reset alone, ``busy_o`` with the model in every clk_480 cycle (also while either domain is in reset), ``cal_strobe_o`` with the CAL commands sent at every edge, ``pix_trim_o`` and ``pix_inj_en_o`` with the model's pixel configuration, and check that the lanes send zeros while the periphery is in reset.

At the end of a test, triggers and clusters stop, every host read is answered, and the untriggered hits expire.
The test then reads the status registers and every per-column counter through MON_SEL and MON_DATA, and compares each with the model.
It prints the hit efficiency, the read-to-last-block latency percentiles and the tag overflow count, and ends with a PASS or FAIL line and its error count.

Running
-------

The CI scenarios are registered in ``dv/tests.mk`` as one test, ``top/jr_top_ci``, on the 2 x 8 layout slice.
They share one build, because the slice takes several minutes to compile, and each scenario runs on a fresh chip and model.
The run prints a PASS or FAIL line per scenario and ends with the counts of both.
``make test`` reads these lines, so a scenario listed in ``dv/known_issues.txt`` as ``top/jr_top_ci:NAME`` may fail as a known issue, while a failure of any other scenario, or a run that ends before its count line, fails the test.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - command
     - runs
   * - ``make test``
     - ``top/jr_top_ci`` with the other tests
   * - ``make -f dv/top/top.mk top-suite SUITE=flow``
     - one suite (``flow``, ``commands``, ``corners``, ``stress``, ``resets``, ``matrix``, ``random``, ``streaming``, ``toa`` or ``cluster``), outside the test runner
   * - ``make -f dv/top/top.mk top-reset-sweeps``
     - the reset sweeps of suite ``streaming_long`` (`Reset sweeps`_), one process per scenario on the CI build, outside CI
   * - ``make -f dv/top/top.mk top-full-scenario``
     - ``whole_matrix_bc_full_chip``, every pixel of the full 50 x 96 matrix hit in one triggered BC on four lanes, outside CI, without reading the column counters back. By the column readout rules its event drains one beat per BC from each column in column order, which takes about 19,000 BCs, or two to five hours at the full matrix's 1 to 3 BCs per second. ``FULL_SCENARIO=bottom_band_bc_full_chip`` runs the same with only the two lowest region rows hit, eight beats per column, which the column FIFOs hold.
   * - ``make -f dv/top/top.mk top-efficiency``
     - the design point on the 2 x 96 slice
   * - ``make -f dv/top/top.mk top-efficiency-table``
     - the efficiency table on the 2 x 96 slice, over the points of ``dv/top/stats/efficiency_points.csv``
   * - ``make -f dv/top/top.mk top-selftest``
     - the lane receiver against a reference transmitter

The targets of ``dv/top/top.mk`` build with the team simulator unless ``SIM=verilator`` is given, into ``build/top/<simulator>/``.
A single scenario runs with ``+test=NAME`` on the simulation binary of its suite.
A failed assertion in the design fails the scenario and the run goes on, so that later failures are seen as well.
After 200 failed assertions the harness turns assertions off for the rest of the scenario, to keep the log readable.
Before its first scenario, every run checks the harness's command symbol table against the specification and decodes 95 events from a reference transmitter on each of 1, 2 and 4 lanes, so a fault in the receiver is not taken for a fault of the chip.
Of each 95, 34 are frame events, 44 carry ToA, and five have records coded by hand from the hit data table, two of them with ToA.
The decoder must also refuse four malformed frame record streams, two records with unused ToA codes and one cut inside its ToA field.

To find where the output of the chip and the model part, run a scenario with ``+slot_trace=PREFIX``.
The run then writes ``PREFIX-NAME.chip`` and ``PREFIX-NAME.model``, one line per block slot in slot order.
The chip's file gives the slot number, the clk_480 edge at which the block was complete on its lane, and the block kind.
The model's file gives the slot number, the cycle in which the slot was decided, the block kind, the block queue level, and the cycle in which the block at the queue head entered the queue.
The kinds are A (alignment), S (register read), M (monitor word), B (event start or data), E (event end) and I (idle), so the first line at which the two kind columns differ shows the first slot that went another way.

Tests
-----

The design point is 95 kHz per pixel, L = 500 and 1 MHz triggers.
The short latency is 100 BCs, and every scenario checks all counters at its end.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - scenario
     - suite
     - what it covers
   * - ``e2e_low_rate_1_lane``, ``_2_lanes``, ``_4_lanes``
     - flow
     - End to end at 10 kHz per pixel and 1 MHz triggers, L = 100, on each lane count.
   * - ``e2e_design_point_1_lane``, ``_2_lanes``, ``_4_lanes``
     - flow
     - End to end at the design point on each lane count.
   * - ``min_latency_16``
     - flow
     - A write of 5 to LATENCY reads back 16, then traffic at L = 16 with reads 8 BCs after their triggers.
   * - ``bcr_during_traffic``
     - flow
     - BCR frames every few hundred BCs during traffic at 2 MHz triggers, so that resets fall between windows and their triggers. The host checks every BCID.
   * - ``lanes_change``
     - flow
     - LANES written during traffic through 1, 2 and 4 lanes. No block is lost and each lane count starts with an alignment stripe.
   * - ``registers_all``
     - commands
     - Reset value of every register, patterns written and read back in command order (with the stored limits of LATENCY, WINDOW_PHASE and CAL_PHASE), writes to read-only registers, reads of unused addresses, every LANES value, and MON_CLEAR.
   * - ``bad_frames``
     - commands
     - Each kind of bad frame once (invalid symbol, trigger base of 16 or more, continuation without a command, mismatched second symbol, sync symbol in a frame), a write ended by a read (one bad frame, the read is decoded), a register read split by a trigger frame, and four bad frames in a row (lock lost once, later frames not counted).
   * - ``lock_regain``
     - commands
     - Loss of lock and relock at each of the 16 bit offsets of the frame, with the three clk_480 phases of the bit spread over them (24 relocks), each followed by a register read. The lock-loss and bad-frame counters are checked exactly.
   * - ``pixel_config``
     - commands
     - Load of every core column at once and of one column, the pins checked against the harness's own chain image and the model, readback with recirculation (the chain stays unchanged), and masked pixels during data taking.
   * - ``calibration``
     - commands
     - Digital, analog and combined injection with CAL_DELAY, CAL_PHASE, CAL_WIDTH and CAL_AMP set, triggers on the BCs around each injection, and a second CAL while one is pending (ignored).
   * - ``service_ratios``
     - commands
     - Monitor words and register reads at SERVICE_RATIO 2, 5, 16 and 1 (behaves as 2) during traffic.
   * - ``monitor_at_rest``
     - commands
     - Monitor words at SERVICE_RATIO 2, 3 and 16 on one lane without hits, with register reads between them. Only fill histogram bin 0 moves, by one sample per core column and BC, so a word whose slot is decided in another BC than predicted, or that takes its value from another BC, shows in its value.
   * - ``cmd_late_first_sample_locks``
     - commands
     - From power-up, command frames in phase at a phase at which the bit boundaries meet clk_480 edges. A 0101 preamble, eight sync frames whose first samples read the old value at the rising step of syncs 0 and 2 and at the falling step of syncs 1 and 3, then a BCR, a LATENCY write and two register reads. Both reads must be answered with the model's values, the written LATENCY among them, CMD_BAD_FRAMES and CMD_LOCK_LOSS must equal the model, and a hit after the BCR must carry the BCID counted from it.
   * - ``cmd_late_first_sample_random``
     - commands
     - The same start after a power-up and after 16 periphery resets, the first sample of every line change late or not at random, each followed by exactly eight sync frames and the same commands, then 3,000 BCs of traffic. Every read, counter and event must equal the model.
   * - ``hit_or``
     - commands
     - Hit-OR enable on one core column, lone hits on every line under several HITOR_MASK values, then traffic.
   * - ``tag_limit``
     - corners
     - Triggers on 64 consecutive BCs with one hit each (all 64 tags pending, TAGS_PENDING = 64), then one more trigger, which is refused and counted once in TRIG_REFUSED and TAG_REFUSED.
   * - ``latency_edge_at_wrap``
     - corners
     - L = 1023 and hits on every BC across the first timestamp wrap, with triggers on every other BC. Each event holds exactly its own BC's hit.
   * - ``read_after_trigger``
     - corners
     - For each of the four frame positions, a read in the frame right after its trigger. The event holds its hit.
   * - ``non_owner_reads``
     - corners
     - On one lane: an unknown read behind a backlog of eight full-matrix events, then reuse of its tag; a duplicate read; a read after a timeout discard. TAG_TIMEOUTS and READ_UNKNOWN are checked exactly.
   * - ``column_all_pixels``
     - corners
     - Every pixel of one core column hit in one BC.
   * - ``region_long_tot``
     - corners
     - In two regions, pixel 0 saturates while all other 15 pixels are hit, then hit again while pixel 0 is still busy, and pixel 0 makes a new edge after it falls.
   * - ``idle_matrix_wake``
     - corners
     - A hit in every region in the first BC after matrix-wide idle, at several sampling phases, near the first timestamp wrap and in the first BC after a BCR, then a lone hit in an idle region at each of the 12 sampling phases.
   * - ``readout_stuck``
     - corners
     - Two tags per round with the second read 0 to 23 BCs after the first, so that some reads reach the columns as their last regions empty, under a short watchdog.
   * - ``single_lane_saturation``
     - stress
     - Every pixel hit every fourth BC and each of those BCs triggered, on one lane with half its slots reserved for monitor words (a 2-column slice drains at most two beats per BC, which a whole lane carries), SIZE_CAP = 4, BUSY_HIGH = 24 and BUSY_LOW = 8. Busy must rise and events must be truncated, with exact TRUNCATED counts.
   * - ``busy_without_service``
     - stress
     - Every pixel hit every eighth BC and each of those BCs triggered, on one lane with BUSY_HIGH = 3, BUSY_LOW = 1 and SIZE_CAP = 2, and no service word at all. At least one event must carry BUSY and one must be truncated, and both must match the model without the service reservation.
   * - ``reads_into_saturated_lane``
     - stress
     - Every pixel hit every other BC and 1 MHz triggers and reads on one lane with half the slots reserved for monitor words. Nothing may hang.
   * - ``periphery_reset_under_backpressure``
     - stress
     - Periphery reset in mid-traffic with a saturated lane and hits in the first cycles after the reset ends. Exactly eight sync frames start after the reset, and a register read follows in the next frame as the first command.
   * - ``matrix_reset_in_flight``
     - stress
     - Matrix reset during random traffic at 2 MHz triggers, with tags pending and in readout, triggers naming BCs before the end of the reset, and a trigger and read in the first frame after it.
   * - ``matrix_reset_stages``
     - stress
     - Matrix reset with one tag at each stage: draining every pixel through the columns, read but held by the read hold margin, pending and unread, triggered during the reset, and triggered just after it for a BC before its end. A register read takes effect five cycles after the reset ends, and the pending tag is read in the next frame. Each event must carry the MATRIX_RESET flags of the reset rule, and a window after the reset must deliver every hit.
   * - ``matrix_reset_release``, ``periphery_reset_release``
     - stress
     - One short hit on every BC from four BCs before to 31 BCs after the end of a reset of one domain, each BC triggered. Every hit must be delivered or its event must carry MATRIX_RESET, and the scenario prints which windows gave which.
   * - ``matrix_reset_offsetN_phaseP``
     - resets
     - The tags and checks of ``matrix_reset_stages`` with the reset started N = 0 to 12 BCs after the reference start, at clk_480 phase P = 3 and 9, so that the reset meets the drained tag at every beat of its region records and the held read on both sides of its broadcast BC. Everything timed from the reset moves with it.
   * - ``periphery_reset_offsetN_phaseP``
     - resets
     - ``periphery_reset_under_backpressure`` with the reset started N = 0 to 12 BCs after the reference start, at clk_480 phase P = 8 and 2, then 400 BCs of design-point traffic on one lane.
   * - ``matrix_reset_release_phases``
     - resets
     - 24 matrix resets of ten BCs under 30 kHz clusters at L = 16, each first sampled at one of the 12 clk_480 phases and released at the same phase and at the mirrored one (11 minus it), so every release phase comes twice. Around each start, three owner reads are due on the broadcast in phase 10 of the BC before, the BC of and the BC after the start, and five triggers name the windows from *m* - 1 to *m* + 3 around the BC *m* that starts at the clk_bx edge first sampling the release. The event of each of these reads must carry MATRIX_RESET in its end only when the read is issued up to the edge that first samples the fall, counting from the release of its read command, and in its start and end otherwise. Monitor words run throughout and MON_CLEAR follows each reset. Every event, monitor word, counter and cycle of ``busy_o`` must equal the model.
   * - ``matrix_reset_pulse_held_phases``
     - resets
     - Twelve matrix resets of 20 BCs at L = 100, one at each WINDOW_PHASE, with TOT_CTRL.toa set in every second one. Four pixels in four regions of both core columns are held high from two BCs before the reset until BC *m* + 8, where BC *m* starts at the clk_bx edge first sampling the release, and pulse again in window *m* + 20. Windows *m* + 1 to *m* + 3 and *m* + 20 are triggered and read. Every event, counter and cycle of ``busy_o`` must equal the model, and the hits of each window are printed for each phase.
   * - ``periphery_reset_release_phases``
     - resets
     - Twelve periphery resets of 44 clk_480 cycles under 20 kHz clusters, one from each clk_480 phase, so they end in every phase. After each, the host locks again, reads STREAM_CTRL, sets L = 16, sends a BC reset and triggers six BCs five apart, each with a hit, and at least five of their events must reach the host and equal the model.
   * - ``periphery_reset_during_pixcfg_step``
     - resets
     - 24 periphery resets, whose fall lies in each of the twelve phases of the BC in which the first or the second shift step of a PIXCFG_DATA write runs, with TOT_CTRL.toa, WINDOW_PHASE 6 and LATENCY 16 in force and hits in the BCs around the fall. After each reset the host locks again and reads core column 0 back in full, and every chain bit must equal the model and the harness's own chain image, so that the step of the BC of the fall completes and none runs after it. The slot rows of the hits show whether the copy of TOT_CTRL and LATENCY was kept until BC *f* + 1.
   * - ``hit_or_periphery_resets``
     - resets
     - Hit-OR enable in every pixel, and lone hits in every window on the lines of the bits of (*w* mod 15) + 1, each in a 2 x 2 block of its own. 36 periphery resets of 2, 13 and 40 clk_480 cycles, whose fall lies in each phase of a BC, each followed by lock. ``hit_or_o`` must equal the model in every cycle, in the resets too, so the lines must be low from the edge that first samples the fall up to BC *e* + 16 and follow the hits again from then on. Some BC must have lines that the reset holds low, and lines must be driven around the resets.
   * - ``whole_matrix_bc_1_lane``, ``_4_lanes``
     - matrix
     - Every pixel of the slice hit in one triggered BC, then eight lone hits on later triggers while the big event drains. Each trigger gives one owner event, and the whole-matrix event holds every pixel.
   * - ``whole_matrix_train_1_lane``, ``_4_lanes``
     - matrix
     - Every pixel hit in each of 14 consecutive triggered BCs with pulses of two clk_480 cycles, which fills the latency buffer and slot rows of every region at once, so that the last two BCs are lost as BUFFER_FULL, then the eight later triggers.
   * - ``whole_matrix_staggered_1_lane``, ``_4_lanes``
     - matrix
     - Sixteen consecutive triggered BCs, each with every fourth pixel column hit and held high for three BCs, so that every pixel is hit every fourth BC and the rows of four BCs wait in the three staging rows of every region at once. A quarter of the hits (512 of 2,048) are lost, each counted by cause as the model gives it.
   * - ``whole_matrix_bc_*_capped``, ``whole_matrix_train_*_capped``
     - matrix
     - The same with SIZE_CAP = 2, BUSY_HIGH = 1, BUSY_LOW = 0, one slot in two reserved for monitor words, and every pixel hit a frame before the first whole-matrix BC, so that the block queue is not empty when the builder takes it. On one lane at least one event must carry BUSY and one must be truncated.
   * - ``random_stress_11``, ``_23``, ``_37``, ``_41``, ``_59``
     - random
     - Fourteen random steps on a fixed seed each: cluster traffic at 10 to 95 kHz with random trigger rates and read delays, bursts of every pixel every one to four BCs with up to every BC triggered, runs of consecutive triggers (some with a tag base that may be in use), unknown and repeated reads, BCR, LANES, SERVICE_RATIO and MON_CTRL, SIZE_CAP and watermark changes, and one matrix reset and one periphery reset alone at random steps and phases. Every check of the harness stays on.

Streaming mode
~~~~~~~~~~~~~~

The ``streaming`` suite runs on the 2 x 8 slice in the same build.
Every scenario sends a BC reset at least LATENCY + 4 BCs before the write that sets STREAM_CTRL.enable, and ends by clearing it, waiting past the next frame boundary and reading every frame out.
It then checks that no region holds a triggered entry, reads STREAM_CTRL, FRAME_LENGTH, LATENCY, TRIG_IGNORED, TAG_TIMEOUTS and every per-column counter, and compares each with the model.
Every event, register read, monitor word and cycle of ``busy_o`` is compared with the model throughout, as in the other suites.
The checks that the table names (a register value, an event that must hold given hits) are made from the stimulus alone, besides the comparison with the model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - scenario
     - what it covers
   * - ``stream_frameF_1_lane``, ``_2_lanes``, ``_4_lanes``
     - Frame lengths F = 8, 16, 32 and 64 on each lane count, L = 16 + 20 code, 1,200 BCs of clusters at 60 kHz per pixel with monitor words on. Every frame event carries the length code of the stream.
   * - ``stream_last_window_frameF``
     - For each frame length at L = 16, four frames with hits in their last four windows (one region holding all four), all 16 pixels of a region in the last window, and a hit in the first window. Four BCs after the last window's trigger reached the regions, and before the read can reach them, the region checkers must count six triggered entries, four of them in one region. Nothing else is hit, so after each frame is read every region must be empty while the stream goes on, and the frame's event must hold every hit of its last window.
   * - ``stream_tag_timeout_T``
     - TAG_TIMEOUT = 1, 2 and 32, each with every frame length in turn and a hit in every window. TAG_TIMEOUTS must read 0.
   * - ``stream_entry_with_pending_tags``
     - TAG_TIMEOUT = 0 and eight command-triggered tags (0 to 7) pending at the entry, so the frame rotation must pass over them. Four are read before the entry and four during the stream, and each gives one owner event with its hit and no STREAM flag.
   * - ``stream_latency_write_20_to_16``, ``_16_to_20``
     - A LATENCY write while streaming, read back at once, then an exit write released just after a frame boundary and an entry write before the next one (the stream must not end), then an exit and an entry that latches the new value.
   * - ``stream_frame_write_64_to_8``, ``_8_to_64``
     - The same with FRAME_LENGTH on one lane at 80 kHz per pixel, so frames are still queued at the new entry. Frames keep the old length code while the write is held and take the new one after the entry (the exit and entry within one frame is left out for 8-BC frames, which are shorter than two register writes).
   * - ``stream_bcr_in_frame16``, ``stream_bcr_in_frame64``
     - BC resets that start a new frame at offsets 0, 1, 4, 6, 11 and 15 of a 16-BC frame, and 3, 32 and 63 of a 64-BC frame. Offsets that the command frame grid does not reach are reached by losing lock and relocking on a grid shifted by one to three BCs, while the stream goes on.
   * - ``stream_saturation_1_lane``
     - 8-BC frames on one lane with SIZE_CAP = 1, BUSY_HIGH = 32 and BUSY_LOW = 8: half regions of eight hits that load the lane beyond its rate, then every pixel in every other window for 120 BCs, so the columns fall behind and the tag rotation runs dry, then light traffic while the backlog drains. At least one frame event must carry BUSY, one must be truncated, and TRIG_REFUSED must count refused frames.
   * - ``stream_matrix_reset_offsetN``
     - A matrix reset alone in mid-stream, started in the BC that names the window at offset N = 0, 5 and 15 of a 16-BC frame. It ends in the cycle before a register read is released, which a register write follows.
   * - ``stream_periphery_reset_offsetN``
     - A periphery reset alone at the same offsets. Sync frames run up to the end of the reset and eight after it, then a register read is the first command, STREAM_CTRL must read 0 and STATUS.streaming must be clear, and the stream is started again.
   * - ``stream_exit_entry_backpressure``
     - Four exits and entries on one lane while half regions of eight hits keep the lane saturated, two of them with a new frame length in between. The two columns of the slice drain about one beat per BC together, which a whole lane carries, so SERVICE_RATIO = 2 and monitor words take every other slot, and BUSY_HIGH = 32 and BUSY_LOW = 8. At least one frame event must carry BUSY.
   * - ``stream_calibration``
     - Injection enable in every pixel, then digital, analog and combined CAL commands during a 32-BC stream, so every pixel of the slice is injected in one BC.
   * - ``stream_every_pixel_one_bc``
     - Every pixel of the slice hit in the first, the middle and the last window of 8-BC and 64-BC frames. Each such frame event must hold every pixel.
   * - ``stream_timestamp_wrap``
     - Hits in one region in each of the 17 windows around the first wrap of the 11-bit timestamp in a 64-BC stream at L = 1023, then around the second wrap at L = 16, so that one region holds entries of one tag on both sides of a wrap and, at L = 1023, waits about 1,000 BCs for their read. The frame events must hold all 34 hits.
   * - ``stream_commands``
     - Poisson trigger commands with their reads across the entry, the stream and the exit, and read commands of the tags that open frames hold. TRIG_IGNORED must count ignored positions, and at least one read must give a TAG_UNKNOWN event.
   * - ``stream_random_seed1``, ``_seed2``, ``_seed3``
     - 3,000 BCs of random steps on a fixed seed each: cluster rates of 5 to 95 kHz, STREAM_CTRL, FRAME_LENGTH and LATENCY writes, BC resets, read commands of random tags and register reads.
   * - ``stream_events_sent_reads``
     - 8-BC frames on two lanes at 60 kHz per pixel with 200 reads of EVENTS_SENT, 9 to 15 BCs apart, so that many reads are released after the end of a frame event but before its end block enters the block queue. Every read must return the count of the model, which counts an event when its end block enters the queue.
   * - ``stream_periphery_reset_at_last_byte``
     - 16-BC frames on one lane, one frame with hits in both core columns after each periphery reset, and a periphery reset of about three BCs whose start moves one clk_480 edge later from round to round across the last bytes of that frame's event end block. Every command after the sync frames is placed in a fixed slot, so each round is timed from the end of the reset before it. An event whose last byte is not on the lanes before the reset is first sampled must not be predicted, and one whose last byte was sent must arrive.
   * - ``discard_read_timing``
     - Triggered mode on one lane with BUSY_HIGH = 1 and BUSY_LOW = 0, so that ``busy_o`` shows every block entering the queue. Command triggers of tags 0, 28, 32 and 60 are left unread with TAG_TIMEOUT = 1 and 5, and a read command of a free tag is released in the first BC after each timeout. The non-owner event waits for the discard read ahead of it, so the cycles of ``busy_o`` show the BC in which each discard read went to the columns, which must be two BCs after its timeout for a tag of either half of the table.
   * - ``stream_matrix_reset_at_beats``
     - Ten 16-BC frames, each with four hits at offset 6 in core column 0 and two regions of two hits at offset 11 in column 1, and a matrix reset of three BCs whose fall moves one clk_480 edge later from frame to frame. The falls cover the cycles in which the event builder takes the last beat of column 0 and each beat of column 1, so a beat taken in the cycle that starts at the edge that first samples the fall must be delivered, and the periphery must see the reset only from the next cycle.
   * - ``stream_register_reads_beside_monitor_words``
     - 16-BC frames on one lane at 20 kHz per pixel with SERVICE_RATIO = 2 and monitor words on, and 150 reads of TAGS_PENDING released 4 to 6 BCs apart, so that the reply of a read meets the service slots decided in phase 0 and phase 1 of the next BC. The reply may take a slot only from the cycle that the specification gives (`Cycle timing of the periphery`, register read word), and every monitor word must carry the counts of the model.

Time of arrival
~~~~~~~~~~~~~~~

The ``toa`` suite runs on the 2 x 8 slice in the same build, as part of the CI run.
Every scenario sets TOT_CTRL.toa after the reset unless the table says otherwise, and compares every event, with TOA_PRESENT and the ToA of every hit, every register read, monitor word, counter and cycle of ``busy_o`` with the model, as the other suites do.
Like every scenario, they compare the slot rows in use of every region with the model in every BC (region check), and the ToA scenarios also check at the end that no region holds a slot row.
The checks that the table names are made from the stimulus and the specification alone, besides the comparison with the model.
Where a hit is placed by the harness at clk_480 phase *j* of its window, its ToA must be *j*, or 15 when its row was allocated with TOT_CTRL.toa clear and the event carries TOA_PRESENT.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - scenario
     - what it covers
   * - ``toa_digital_phases``
     - Digital injection into six regions of each core column with 1, 3, 5, 9, 12 and 16 hits, at every CAL_PHASE with every WINDOW_PHASE (144 injections 24 BCs apart, L = 32, four lanes), each triggered in the window that holds the injection's first sample, then one injection with ToA off. Each event must hold every injected pixel with ToA (CAL_PHASE - WINDOW_PHASE) mod 12, and the last one no TOA_PRESENT.
   * - ``toa_analog_and_clusters``
     - Analog injection at CAL_AMP 600, 200, 100 and 70, each triggered in the window of its arrival, then 1,500 BCs of clusters at 60 kHz per pixel with WINDOW_PHASE = 3, so that timewalk moves hits across a window boundary. Every ToA must lie between the arrival phase and the front end's largest timewalk after it, the smallest amplitude must arrive later on average than the largest, and the clusters must show at least three ToA values.
   * - ``toa_every_pixel_one_bc``
     - Every pixel of the slice hit in one triggered BC at phases that vary by pixel, in linear and binary mode with ToA, dual-slope and binary with ToA and ToT suppressed, and linear without ToA, so every region sends four beats when ToT and ToA are both stored. Each event must hold every pixel with its phase and the flags written, and the slot-row fill must reach four rows.
   * - ``toa_layout_writes_1_lane``
     - One lane with every other slot reserved for monitor words, BUSY_HIGH = 8 and BUSY_LOW = 2, L = 32, one or two regions of 1 to 16 hits at random phases in every window, and two triggers in one command frame of four, so the other frames carry their reads and the register writes. TOT_CTRL.toa, the ToT mode and ENC_CTRL.tot_suppress are written during the traffic through all twelve combinations, one setting at a time, and back. Events of windows away from the writes must hold only placed pixels with their phases or code 15, every pairing of TOA_PRESENT with rows stored with and without ToA must be seen, and at least one event must carry BUSY (DR-23, DR-25).
   * - ``toa_saturation_caps_1_lane``
     - One lane with every other slot reserved for monitor words, BUSY_HIGH = 16 and BUSY_LOW = 8, all 16 pixels of three regions per core column hit every 16 BCs, each such window triggered, and SIZE_CAP = 0 to 8 for 400 BCs each. From the coded record sizes of the specification, the cap falls in a record's header and hitmap and in each of its four beats. Every BUSY event must keep exactly the records that end within the cap, whole, and each of the five places must be met (DR-24).
   * - ``toa_tag_timeout_records``
     - TAG_TIMEOUT = 40 and eight tags of regions with 16, 5 and 1 hits (four, two and one beats), four of them read and four left to time out. The TAG_TIMEOUT counts must equal the hits placed in the tags left unread, TAG_TIMEOUTS must read 4, and the four read tags must give their events (DR-24).
   * - ``toa_matrix_reset_mid_record``
     - L = 16, all 16 pixels of the four lowest regions of each core column in one window, triggered and read at once, and a matrix reset of four to five BCs that starts 7 clk_480 cycles later in each of 36 rounds, across the drain of the four-beat records. Each reset ends in the cycle in which a register read of STATUS is released, and the read must still show STATUS.matrix_reset, as the periphery sees the matrix in reset up to phase 1 of BC *m* + 1. A trigger that reaches the regions in BC *m* + 1, the first BC in which the matrix runs again, must give an event with MATRIX_RESET in its start and end, as its window lies before the reset. A hit in the first window that the matrix records after each reset, triggered and read, must be delivered with its phase, or with phase 1 when it rises in the window's first sample, which the matrix reads low. Every region of an event must be whole, and some event must lose records to the reset (DR-24).
   * - ``toa_periphery_reset_mid_record``
     - The same traffic with a periphery reset of 20 BCs in six rounds, its start 23 clk_480 cycles later in each. Sync frames run up to the end of the reset and eight after it, and a TOT_CTRL write that sets ToA is the first command. A hit in the first window that the matrix records after the reset, stored with the reset value of TOT_CTRL and triggered at the reset latency, must be delivered with code 15 in an event with TOA_PRESENT.
   * - ``toa_slot_pool_full``
     - L = 100, all 16 pixels of four regions per core column hit every other BC and five pixels of one region hit in every BC, with a tenth of the hit BCs triggered, so four-row and two-row entries fill the pool of 24 slot rows. The fill must reach 24 rows, the pool must be seen full, BUFFER_FULL must count, and every region's fill must equal the model in every BC (DR-26).
   * - ``toa_stream_frame8``, ``_frame16``, ``_frame32``, ``_frame64``
     - Streaming with ToA at each frame length, L = 16 + 8 code: clusters at 20 kHz per pixel with ToA cleared for 150 BCs in the middle, then all 16 pixels of two regions every 24 BCs. Some frame event must carry TOA_PRESENT, some region must hold four slot rows or more, and every placed hit must come once, in the frame event of its window at its window offset, with its phase.
   * - ``toa_random_7``, ``_19``, ``_31``
     - Twelve random steps on a fixed seed each, with ToA on from the start: clusters at 10 to 95 kHz, bursts of full regions every two to six BCs with up to 60% of BCs triggered, TOT_CTRL and ENC_CTRL writes (ToA on in four of five), LANES, SIZE_CAP and watermarks, SERVICE_RATIO with monitor words, and one matrix reset and one periphery reset alone at random steps, after which ToA is written on again.
   * - ``toa_periphery_reset_tot_ctrl``
     - L = 16 and twelve periphery resets of three BCs, whose fall lies in each clk_480 phase of a BC *n* in turn. Five pixels of region 0 are hit in window *n* - 4 and five of region 1 in window *n* - 3, with pulses inside their windows, so their rows are allocated in BCs *n* - 1 and *n*. The first row stores ToA and takes two slot rows. The second takes the reset value of TOT_CTRL from the matrix copy cleared in the BC of the fall, stores no ToA and takes one slot row. The model must hold these counts, and the fill of every region must equal the model in every BC. After each reset the host locks again and writes ToA on and L = 16.

The first 16 scenarios passed with seeds 1 and 2 when the suite was added (``make -f dv/top/top.mk top-suite SUITE=toa SEED=1``, and ``SEED=2``).
All 17 pass with seed 1 since the slot-row fill is compared in every BC, and ``toa_periphery_reset_tot_ctrl`` also with seed 2.
Four of the checks were seen to fail once, each with a wrong expected value planted in a scratch copy of ``dv/top/scenarios_toa.cpp``: the fine phase of the injections, the records that a BUSY event keeps within the cap, the stored layout of the rows in ``toa_layout_writes_1_lane``, and the slot-row fill against the model.

Cluster compression
~~~~~~~~~~~~~~~~~~~

The ``cluster`` suite runs on the 2 x 8 slice in the same build, as part of the CI run.
Every scenario sets ENC_CTRL.cluster after the reset unless the table says otherwise, and compares every event, with CLUSTERED and every hit with its ToT and ToA in stream order, every register read, monitor word, counter and cycle of ``busy_o`` with the model, as the other suites do.
Besides that comparison, the harness works out the runs and items of every directed event from its placed pixels by the rules of the specification (`Cluster compression`, Runs, Run records, Items, Size cap and counting), without the model.
The event must then hold exactly the placed pixels in the order of their runs and items, its bits of hit data (from the event end's block count and valid bits) must equal the bits of their run records, and a BUSY event must keep exactly the items that end within SIZE_CAP x 64 bits, with TRUNCATED set when it drops a non-empty item.
The harness checks its own plan against the run definition (vertical sequences of hit pixels cut every 16 pixels from the bottom) before it uses it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - scenario
     - what it covers
   * - ``cluster_design_point_1_lane``, ``_4_lanes``, ``_toa_1_lane``, ``_toa_4_lanes``
     - The design point (95 kHz per pixel, L = 500, 1 MHz triggers, 1,500 BCs) with clustering, with ToA off and on, on one and four lanes. Every event must carry CLUSTERED, and the run prints the bits of hit data per hit (DR-C5).
   * - ``cluster_run_placements``
     - Five patterns, each one triggered event on four lanes at L = 32, in linear mode without ToA, with ToA, and in binary mode with ToA and ToT suppressed: runs at the first and last rows, runs far apart in one pixel column (rows 5 and 21, at the same place in their regions, and row 31 alone, the longest step), runs one pixel apart across and inside regions and in every other row, runs of 16 and 17 pixels aligned to regions and not with a whole pixel column, and runs of rising and falling length in every pixel column of both core columns (DR-C1).
   * - ``cluster_saturation_caps_1_lane``
     - One lane with every other slot reserved for monitor words, BUSY_HIGH = 1 and BUSY_LOW = 0, ToA on, and a pattern per core column whose six records give an empty item, items of 242 and 144 bits, an empty item, an item of two runs in one pixel column and a last item of 367 bits that ends runs of both region columns. Two pairs of events four BCs apart for every SIZE_CAP from 0 to one block past the whole event, so the second event of a pair is read while the first fills the lane. The cap must be met in the first item, inside an item of more than one packer step, in the last item of each core column and beyond every item (DR-C2).
   * - ``cluster_saturation_matrix_resets_1_lane``
     - The same lane settings, with a filler event and then an event of every pixel of the four lowest regions of each core column, which leaves runs open after every record but the last. A matrix reset of four BCs starts 13 clk_480 cycles later in each of 30 rounds, across the drain of the second event, under caps of 0, 1, 3 and 256 blocks in turn. Some cut BUSY event must be truncated, and some uncut by the cap must send runs that were still open at the reset, in the item of its event end. Such an event must send whole regions in the bits of the runs of the hits it sends (DR-C2).
   * - ``cluster_region_column_orders``
     - Five patterns in core column 1 of records of one beat: regions 2, 7 and 8 (the run of region 2 waits over region 4 and is ended by region 8), alternating region columns continuing their runs, waiting runs in both region columns, runs of 16 passed between eight records, and one pixel column of every region. Each is sent once with every pixel of core column 0 hit, so the records of core column 1 wait in its FIFO and reach the encoder in consecutive cycles, and once alone, a BC apart (DR-C3).
   * - ``cluster_even_rows_1_lane``, ``_4_lanes``
     - Digital injection into every even pixel row of the slice every 16 BCs, 12 injections without clustering and then 12 with it, each triggered in the window of its first sample, at L = 32 (BUSY_HIGH = 4 and BUSY_LOW = 1 on four lanes). Each record ends eight runs of one pixel in an item of two packer steps. Every clustered event must equal the plan, ``busy_o`` must rise during the clustered injections (it is compared with the model in every cycle), and on one lane some clustered event must carry BUSY. On four lanes the lanes drain each event before the next read, so no event start can carry BUSY there. The run prints the bits of hit data per hit with and without clustering (DR-C4).
   * - ``cluster_every_pixel_one_bc``
     - Every pixel of the slice in one triggered BC, two runs of 16 in every pixel column, in linear mode with and without ToA, dual-slope with ToA and ToT suppressed, and binary with ToT suppressed and no ToA (no fields at all).
   * - ``cluster_writes_during_traffic_1_lane``, ``_4_lanes``
     - Clusters at 60 kHz per pixel with 2 MHz triggers and ToA on, and 16 writes of ENC_CTRL that toggle ENC_CTRL.cluster, with ToT suppressed in every fourth. An event whose trigger was sent after a write was released must carry the flag written, an event whose start arrived before a write must carry the flag before it, and events of both kinds must be seen.
   * - ``cluster_streaming``
     - Triggered traffic with ENC_CTRL.cluster set, then a stream of 16-BC frames at the design rate with the register set, cleared and set again, then triggered traffic again. No frame event may carry CLUSTERED, and every triggered event must.
   * - ``cluster_tag_timeout``
     - TAG_TIMEOUT = 40 and eight tags with runs that cross regions, four read and four left to time out. The TAG_TIMEOUT counts must equal the hits placed in the tags left unread, TAG_TIMEOUTS must read 4, and every read tag must give its planned event.
   * - ``cluster_non_owner_reads``
     - ``non_owner_reads`` with clustering on one lane: an unknown read behind a backlog of eight events of every pixel, the reuse of its tag, a duplicate read with ENC_CTRL.cluster cleared before it, and a read after a timeout discard. Non-owner events carry CLUSTERED as sampled, and READ_UNKNOWN must read 3.
   * - ``cluster_matrix_reset_mid_event``
     - ``toa_matrix_reset_mid_record`` with clustering: 36 matrix resets stepped across the drain of the four lowest regions of each core column, each ending as a register read of STATUS is released. The read must show STATUS.matrix_reset, a cut event must send whole regions in the bits of their runs, some event must be cut with runs open, and a vertical pair in the first window recorded after each reset must come as planned.
   * - ``cluster_periphery_reset_mid_event``
     - Six periphery resets of 20 BCs across the same drain, with ENC_CTRL.cluster written as the first command after lock, as the reset clears it. A vertical pair in the first window recorded after the reset, stored with the reset value of TOT_CTRL, must come as planned in a clustered event.
   * - ``cluster_random_5``, ``_13``, ``_29``
     - Twelve random steps on a fixed seed each: clusters at 10 to 95 kHz, vertical bars of 1 to 20 pixels every two to six BCs with up to 60% of BCs triggered, TOT_CTRL and ENC_CTRL writes with random ToT mode, ToA and ToT suppression (clustering on in four of five), LANES, SIZE_CAP and watermarks, SERVICE_RATIO with monitor words, and one matrix reset and one periphery reset alone at random steps, after which the layout is written again with clustering on.

Interface rules
~~~~~~~~~~~~~~~

These scenarios of ``dv/top/scenarios_spec.cpp`` reach four rules of the specification at the cycle where a wrong reading would show: the tag timeout per group of eight (`Tags`), the frame phase (`Trigger command`), the cycle in which STATUS is sampled (`Registers`) and the placement of alignment stripes (`Output lanes`).
Besides the comparison with the model, each checks its own expected values, derived from the rule alone.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - scenario
     - suite
     - what it covers
   * - ``timeout_one_per_group``
     - corners
     - Twelve tags 24 to 35 triggered in consecutive BCs over one hit each, then TAG_TIMEOUT lowered to 20 in BC *b*, when all twelve are due. A read of tag 31 released in BC *b* + 4 must find it pending and give its hit, and TAG_TIMEOUTS must read 11. A second round reads tags 35 and 31 in BCs *b* + 4 and *b* + 8, the BCs of their timeouts, and both events must carry TAG_UNKNOWN.
   * - ``frame_phase_4_and_5``
     - commands
     - The command stream is moved, through a loss of lock, so that every first bit changes in phase 4 and then in phase 5. Each case sends a BC reset, a trigger of one position over a hit in each of the two windows it could name, and a read of its tag. The event must hold the hit of command BC *f* in phase 4 and of *f* + 1 in phase 5, with the BCID counted from the BC reset read the same way. In phase 4 a host trigger also checks the BCID that the harness derives.
   * - ``status_busy_after_release``
     - commands
     - 176 rounds of 16 to 24 BCs on four lanes with BUSY_HIGH = 1 and BUSY_LOW = 0, each with a trigger over one to eight regions, its read and a STATUS read. Every read must return ``busy_o`` of the cycle after its release, and at least one must be released in the cycle before ``busy_o`` changes.
   * - ``status_matrix_reset_at_release``
     - commands
     - STATUS reads released in the cycle before, in and after the first cycle in which the periphery sees a matrix reset. STATUS.matrix_reset is sampled in the cycle after the release, so the reads released in that first cycle and in the cycle before it must return matrix_reset 1, and the read released two cycles before it 0.
   * - ``align_period_writes_mid_stream``
     - flow
     - ALIGN_PERIOD written during traffic on four lanes, each write placed soon after an alignment stripe: 64 to 8, 32, 1 (acting as 2), 64 and 5. Every lowering write must come later than its new period after the last alignment stripe, and every alignment stripe on the lanes, paired with the model's by stripe count, must lie where the model places it.

Reset sweeps
~~~~~~~~~~~~

The reset sweeps belong to suite ``streaming_long`` and run outside CI, by name or with ``top-reset-sweeps``.
Each reset is placed at a clk_480 phase as the specification counts it, from the edge that first samples the change.
Every event, register read, monitor word, counter and cycle of ``busy_o`` is compared with the model, as in the other suites.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - scenario
     - what it covers
   * - ``stream_matrix_reset_phases``
     - 144 matrix resets of ten BCs in a stream of 16-BC frames under 30 kHz clusters, every start phase with every release phase. Each reset starts one BC later in a frame than the one before, so the starts meet the frame reads at every BC of a frame. Monitor words run throughout and MON_CLEAR follows each reset, so a disagreement in the fill histogram stays with its reset.
   * - ``matrix_reset_phases_triggered``
     - The same 144 resets in triggered mode, with the reads and triggers of ``matrix_reset_release_phases`` around every reset.
   * - ``stream_matrix_reset_cyclesN``
     - Eight matrix resets of N = 4, 8, 12 and 24 clk_480 cycles from phase 5 in a stream under 60 kHz clusters.
   * - ``stream_periphery_reset_cyclesN``, ``stream_periphery_reset_cyclesN_phaseP``
     - Periphery resets of N = 2, 12, 30, 36, 44, 48, 52, 60, 72, 96, 120, 180, 240 and 360 clk_480 cycles in a stream, started at phases 0, 4 and 8, and at each phase P = 0 to 11 alone, so the release meets every phase of a BC for every length. Each is followed by lock, a register read of STREAM_CTRL and a new stream.
   * - ``periphery_reset_cyclesN_triggered_phaseP``, ``periphery_reset_cycles2_triggered``
     - The same lengths and phases in triggered mode, and a 2-cycle reset from phase 0. Six triggers five BCs apart, each naming a window with a hit of its own, follow each reset, and at least five of their events must reach the host and equal the model.

The forced upset of one register copy is a separate test (``top/jr_top_upset``, ``dv/top/upset_test.cpp``), because it reaches the copy flip-flops through the simulator's access interface. It flips one copy of a LATENCY bit, of a pending tag's state bit, of a BCID counter bit, of the tag of a queued read, of a pending tag's start time, of a random bit of every triplicated register and array of the trigger unit, and of one bit of every triplicated register of the command decoder, the BC timer and the calibration unit. It checks that each copy is repaired at the next edge and that every event and counter still matches the model, and with two copies of one of the first five bits or of a timestamp bit it checks that the change is seen. ``make netlist-test`` runs the same test on the synthesized periphery netlists (``doc/gate_level.rst``).

Cover points
------------

Each cover point is reached by the scenarios named beside it, and the scenario fails when its directed check does not see it.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - cover point
     - scenarios
   * - events on 1, 2 and 4 lanes, and a change of lane count
     - ``e2e_*``, ``lanes_change``
   * - BUSY set in an event start, and TRUNCATED in an event end
     - ``single_lane_saturation``, ``busy_without_service``
   * - TAG_UNKNOWN event for an unknown, a duplicate and a late read
     - ``non_owner_reads``, ``bad_frames``
   * - MATRIX_RESET in an event start and end, and in an event end only
     - ``matrix_reset_in_flight``, ``matrix_reset_stages``
   * - 64 tags pending, and a refused trigger
     - ``tag_limit``
   * - tag timeout discard
     - ``non_owner_reads``
   * - every bad-frame kind, and loss of lock
     - ``bad_frames``, ``lock_regain``
   * - relock at each of 16 bit offsets and each of 3 sampling phases
     - ``lock_regain``
   * - read in the frame after its trigger, at each position
     - ``read_after_trigger``
   * - region step codes of 1, 2 to 9 and absolute, and a full region
     - ``column_all_pixels``, ``region_long_tot``, ``idle_matrix_wake``
   * - saturated ToT and a busy pixel
     - ``region_long_tot``
   * - hit in the first BC after idle at each sampling phase
     - ``idle_matrix_wake``
   * - BCR between a window and its trigger
     - ``bcr_during_traffic``
   * - ToA at every fine phase and every WINDOW_PHASE
     - ``toa_digital_phases``
   * - four-beat entry, and a region's slot pool full
     - ``toa_every_pixel_one_bc``, ``toa_slot_pool_full``
   * - TOA_PRESENT with a row stored without ToA (code 15), and without TOA_PRESENT with a row stored with it
     - ``toa_layout_writes_1_lane``, ``toa_periphery_reset_mid_record``
   * - size cap in the header and in each beat of a four-beat record
     - ``toa_saturation_caps_1_lane``
   * - size cap in the first item, inside an item of several packer steps, in the last item of each core column and beyond every item
     - ``cluster_saturation_caps_1_lane``
   * - item of an event end with runs open at a matrix reset, and a cut BUSY event truncated
     - ``cluster_saturation_matrix_resets_1_lane``, ``cluster_matrix_reset_mid_event``
   * - records of both region columns in consecutive cycles, and a run waiting over a region without hits
     - ``cluster_region_column_orders``
   * - ENC_CTRL.cluster written during traffic, and a frame event with the register set
     - ``cluster_writes_during_traffic_*``, ``cluster_streaming``
   * - digital and analog injection, and an ignored CAL
     - ``calibration``
   * - service blocks at ratios 2, 5 and 16
     - ``service_ratios``
   * - each reset alone in mid-traffic, and an access right after it
     - ``periphery_reset_under_backpressure``, ``matrix_reset_in_flight``, ``matrix_reset_stages``
   * - a hit in each BC around the end of each reset
     - ``matrix_reset_release``, ``periphery_reset_release``
   * - a matrix reset first sampled at each clk_480 phase and released at each, with a read issued at the edge that first samples it
     - ``matrix_reset_release_phases``
   * - a pixel held high through the release of a matrix reset, at each WINDOW_PHASE
     - ``matrix_reset_pulse_held_phases``
   * - a periphery reset released at each clk_480 phase, and events after it
     - ``periphery_reset_release_phases``
   * - hit-OR lines held low by a periphery reset that falls in each clk_480 phase, and driven again after it
     - ``hit_or_periphery_resets``
   * - a staging row allocated in the BC in which ``rst_480_ni`` falls, with the reset value of TOT_CTRL
     - ``toa_periphery_reset_tot_ctrl``
   * - frame events of 8, 16, 32 and 64 BCs on 1, 2 and 4 lanes
     - ``stream_frame*_*lane*``
   * - hits in the last window of a frame at L = 16, and regions empty after every frame
     - ``stream_last_window_frame*``
   * - step-0 region code, and a region with two beats in a frame event
     - ``stream_last_window_frame*``, ``stream_every_pixel_one_bc``
   * - command-triggered tag pending at the entry, read before and after it
     - ``stream_entry_with_pending_tags``
   * - ignored trigger position, and a TAG_UNKNOWN read of a frame's tag
     - ``stream_commands``
   * - held LATENCY and FRAME_LENGTH writes, and exit and entry within one frame
     - ``stream_latency_write_*``, ``stream_frame_write_*``
   * - BCR at several offsets of a frame
     - ``stream_bcr_in_frame16``, ``stream_bcr_in_frame64``
   * - entries of one tag on both sides of a timestamp wrap
     - ``stream_timestamp_wrap``
   * - BUSY and TRUNCATED frame events, and a refused frame
     - ``stream_saturation_1_lane``
   * - no frame tag timed out at TAG_TIMEOUT 1, 2 and 32 with every frame length
     - ``stream_tag_timeout_*``
   * - each reset alone in mid-stream, and an access right after it
     - ``stream_matrix_reset_offset*``, ``stream_periphery_reset_offset*``
   * - exit and entry while the lane is saturated, and BUSY in a frame event
     - ``stream_exit_entry_backpressure``
   * - digital and analog injection of every pixel during a stream
     - ``stream_calibration``

Formal properties
-----------------

Three rules of streaming mode are proved at small sizes (Formal proofs, sections Tag ownership and Regions empty after a read), and a fourth, which joins the last two, is checked in simulation only.
Their concurrent copies in the bound checkers of ``rtl/sva`` run in every scenario and every BC, and the region check at the end of each streaming scenario confirms on the whole slice that no region holds a triggered entry.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - rule
     - proof (job)
     - copy in simulation
     - scenarios that reach it
   * - A tag is not given to a new frame until the read of its previous frame has ended, and only the frame's own read owns its tag.
     - trig frame, trig frame_timeout
     - ``frame_read_owner_a`` (``frame_unique_a`` in the trigger unit test)
     - every ``stream_*`` scenario, ``stream_commands``, ``stream_entry_with_pending_tags``
   * - A region done with the read of a tag holds no triggered row or entry of it until the tag is triggered again.
     - pix_region prove
     - ``done_empty_a``
     - every scenario, ``stream_last_window_frame*`` with four entries of one tag in a region
   * - A column ends a tag only after every region has been done with it.
     - core_col safety, core_col stream_safety
     - ``closed_done_a``
     - every scenario with a read
   * - No trigger of a tag reaches the regions while a column reads the tag.
     - none (read hold and tag ownership)
     - ``no_trigger_in_read_a``
     - every scenario with a read

With these copies bound, ``top/jr_top_ci`` passed all 141 scenarios with seed 1 (the 100 CI scenarios and the 41 of ``streaming``), and ``top-suite SUITE=streaming`` passed its 41 with the region and column copies bound.
Cluster stage unit test
-----------------------

``unit/enc/tb_enc_cluster`` drives ``jr_enc`` alone with the items of the event builder (event start, region records, event end) and checks everything the encoder gives against a reference model of the cluster stage held in the testbench.
The model is written from the specification (`Cluster compression`, `Event blocks`, `Hit data` and the rows encoder, cluster stage, encoder stalls, packer and counters of `Cycle timing of the periphery`) and from the port list of ``jr_enc``.
It finds the runs of every record, forms the record's item, codes the run records, applies the size cap per item and counts the TRUNCATED hits of every dropped item.
So it predicts every data bit of every event, the event end's hit count, valid bits, block count and TRUNCATED flag, and every loss report with its column, cause and count.
A cycle model of the input buffer, the four code stages, the packer input register, the packer and its output buffer checks the input ready, the block valid, the tag free, the event count and the loss report in every cycle, so the cycle in which each block leaves is checked wherever the specification fixes it.
Unclustered triggered and frame events are coded by the testbench's own region record coder, so the bench also shows that their path is unchanged.
The checkers of the encoder, the packer and the cluster stage are bound as in ``tb_enc``, so their assertions and cover properties run beside the model.
Before the first scenario drives the encoder, the model must reproduce two events whose run records were coded by hand.

Each scenario prints a PASS or FAIL line, and the run ends with the line ``tb_enc_cluster: N passed, N failed``.
The last scenario fails when a cover point of the list below was never reached.
``make test TESTS=unit/enc/tb_enc_cluster`` runs seeds 1, 2 and 3.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - scenario
     - what it covers
   * - ``model_hand_cases``
     - The records q = 2, 7 and 8 with ToT, and runs of 17 and 5 pixels with a long row step and no fields, each compared bit by bit with a stream coded by hand, then sent.
   * - ``review_q2_q7_q8``
     - Records q = 2, 7 and 8 of one core column on consecutive cycles, where record 7 must leave the run of rows 6 and 7 alone and record 8 must end it once (DR-C3), and the neighbours q = 2, 3, 4 (the run continues) and q = 2, 5, 6 (it ends), with ToT and ToA on and off.
   * - ``interleave_back_to_back``, ``interleave_with_gaps``
     - Every pattern of records over three region rows of both region columns (63 patterns), with runs that continue between regions, records on consecutive cycles, then with gaps of one to three cycles before every record.
   * - ``run_lengths``
     - Runs of 1 to 17, 20, 31, 32, 33 and 48 pixels starting at each of the four rows of a region, and runs at the first and last row of a core column, under all four settings of TOT_PRESENT and TOA_PRESENT.
   * - ``runs_per_pixel_column``
     - Many runs in one pixel column, one pixel apart, in lengths of 16 and 32, and with gaps that give every row step code.
   * - ``item_run_counts``
     - Items of 1 to 16 runs, three of each, made by the last record of a core column, which ends a run that waited for a region without hits, two runs of its own per pixel column and the open runs of the other region column.
   * - ``last_record_both_region_columns``
     - The last record of a core column in either region column, with runs of both region columns still open.
   * - ``fields``
     - ToT and ToA each on and off, with rows stored in every layout, so that code 0 and code 15 are sent for fields a row did not store.
   * - ``size_cap``
     - BUSY events with every SIZE_CAP from 0 to one word past the event's data, so that every item, the last item of a core column and the event end's item are each the first one dropped, and caps that end exactly at an item and one bit before its end.
   * - ``matrix_reset_ends``
     - Events whose records stop after each record in turn, with MATRIX_RESET in the end, whose item carries the runs still open, some of them BUSY with a random cap.
   * - ``output_backpressure``
     - Random clustered events with ``out_enc_ready_i`` low for stretches of up to 80 cycles.
   * - ``reset_in_clustered_event``
     - ``rst_ni`` asserted for one to four cycles while runs are open, at 16 points of an event, then an event in the first cycle after the reset whose records would continue those runs.
   * - ``unclustered_between_clustered``
     - Unclustered triggered and frame events on the same records between clustered events, at random input and output rates.
   * - ``discard_and_unknown_clustered``
     - Discard reads and unknown tags with CLUSTERED set, between clustered events.
   * - ``random_mix``
     - 1,200 events of every kind at random rates, with output stretches, random gaps, BUSY caps and matrix reset ends.
   * - ``cover_points``
     - Every run length from 1 to 16 sent, every row step code, a run right after a run of 16, items of 1 to 16 runs, items of one, two and more packer parts, every cap place above, records of one and of both region columns entering the code stages on consecutive cycles, and q = 2, 7, 8 among them.

The results below were measured on the encoder with the cluster stage, each seed driving 1,880 to 2,010 events and 24,000 to 27,000 blocks.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - run
     - result
   * - ``make test TESTS=unit/enc/tb_enc_cluster``, seeds 1, 2 and 3, team simulator
     - 17 of 17 scenarios pass on every seed, 5 to 80 s a seed depending on the load of the machine
   * - the same with ``SIM=verilator``, seed 1
     - 17 of 17 pass (build about 5 minutes, run 2 s)
   * - seeds 4 to 9, team simulator, run by hand outside ``make test``
     - 17 of 17 pass on every seed
   * - the encoder before the cluster stage, seed 1
     - 16 of 17 fail (only ``cover_points`` passes), so the checks do see a missing stage
   * - six one-line faults (``==`` to ``!=``, ``+`` to ``-``, ``<`` to ``<=``) on lines drawn at random in scratch copies of ``jr_enc_cluster_runs``, ``jr_enc_cluster_item`` and ``jr_enc_cluster_slots``, seed 1
     - every fault caught, each failing 14 to 16 of the 17 scenarios

Assumptions
-----------

The harness keeps each choice that the specification leaves open in ``dv/top/spec_constants.h``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - question
     - assumption
   * - Which tail bit PIXCFG_RDATA holds for a step
     - The bit that leaves the chain tail in that step.
   * - BCID zero of a BCR frame whose first bit changes in phase 5 to 11
     - Four BCs after the next BC, as for the triggers of such a frame.

The reference model keeps its own choices, where the specification gives no cycle, as named constants in ``dv/model/jr_model_timing.h``.

Status
------

The 100 CI scenarios of seven suites run on the 2 x 8 slice in ``make test`` with seed 1, and were also run with seeds 2 and 3.
Every scenario agrees with the model on every event, register read, monitor word and counter, and on ``busy_o`` in every cycle, except those listed per scenario in ``dv/known_issues.txt``.
The four saturation scenarios that disagreed before were traced to their first differing cycle.
One was a fault of the chip (a monitor word whose slot fell in phase 0 carried the counts of two BCs before), and the others were points that the specification had left open and the model had chosen otherwise: the cycle at which the encoder puts a record's block into the block queue, when a size-cap loss is reported, and when a segment grants while its column is out of credits.
These rules are now stated in the specification (`Cycle timing of the periphery`, `Column flow control`), and the model follows them.

The 49 scenarios of the ``streaming`` suite run in the same build and add about 112,000 BCs, about five minutes with the team simulator.
With seeds 1, 2 and 3 the first 44 agree with the model.
The five added last (``stream_events_sent_reads``, ``stream_matrix_reset_at_beats``, ``discard_read_timing``, ``stream_periphery_reset_at_last_byte`` and ``stream_register_reads_beside_monitor_words``) were run with seed 1, where all 151 scenarios of ``top/jr_top_ci`` agree with the model on the final tree.
Each of the four failed before its fix: the first on the model that counted EVENTS_SENT at the end of the event builder, the second on the model that saw a matrix reset in the cycle of the edge that first samples it, the third on the chip that sent the timeout reads of tags 0 to 31 one BC early, and the last on the model that counted an event as sent one cycle before its last byte was on ``lane_data_o``.
In ``stream_matrix_reset_offset15`` the end of one frame event is due in the cycle in which ``rst_bx_ni`` falls, before the edge that first samples the fall, and the specification states that such an end is not flagged MATRIX_RESET, as the chip does.
The region check found all 32 region checkers of the slice in every streaming scenario, and no region held a triggered entry at the end of any of them.

The suite ``streaming_long`` runs outside CI, by name, with ``top-stream-random`` (the long mix on ``RANDOM_SEEDS``, seeds 1 to 100 by default) and with ``top-stream-sweeps`` (every other scenario of the suite): a long random mix of streaming and triggered traffic, register writes, monitor words, matrix and periphery resets (a share of them a few clk_480 cycles long and ending in any phase), calibration and reads (``stream_random_long_seedN``), sweeps of periphery resets of 2 to 360 clk_480 cycles ending in every phase, matrix resets of 4 to 24 cycles, and monitor words beside non-owner reads on one, two and four lanes.
It found two faults of the chip, fixed since (a periphery reset shorter than about four BCs reached the matrix as two short pulses, and column reports of hits written before it were still counted; the timeout reads of tags 0 to 31 went to the columns one BC early), and eight faults of the model, also fixed: the windows masked by a configuration shift, the room of the event builder for non-owner reads, the cycles at which reads leave the read queue, the windows cleared by a matrix reset, EVENTS_SENT counted at the end of the event builder instead of when the event end block enters the block queue, the cycle from which the periphery sees a matrix reset, the last byte of an event at a periphery reset, and the cycle from which a register read's reply can take a service slot.
On the final tree (seed 1 of the binary) all 395 other scenarios of the suite agree with the model (``top-stream-sweeps``), and so do all 100 seeds of the mix (``top-stream-random``).
Before the last model change, seeds 76, 83 and 100 of the mix failed: a register read's reply took a service slot decided in phase 0 of the BC after the read in the model, one cycle before the chip's reply reaches the output unit, so the chip ran one slot behind from then on and a later monitor word carried the counts of the next BC.
The specification now gives the cycle of the reply (`Cycle timing of the periphery`, register read word), the model follows it, and ``stream_register_reads_beside_monitor_words`` in the ``streaming`` suite fails on the old model and passes on the new one.

The reset sweeps of ``streaming_long`` (`Reset sweeps`_, 357 scenarios, ``top-reset-sweeps``) place every reset from the edges that first sample it, as the specification states the reset rules.
On main with the restated rules (seed 1) all 357 agree with the model on every event, register read, monitor word, counter and cycle of ``busy_o``, and so do ``matrix_reset_release_phases`` and ``periphery_reset_release_phases`` of the ``resets`` suite.
The first run of the matrix sweep found one point that the specification had left open, the clk_480 edge at which a column beat is written into its FIFO: a beat sent in the BC before a matrix reset is first sampled at that edge is lost, which the chip does and the specification now states, and the model follows it.

The 21 scenarios of the ``cluster`` suite run in the same build and add about 80,000 BCs, about two and a half minutes with the team simulator.
With the cluster stage of the encoder, the event builder that samples ENC_CTRL.cluster and the clustering model merged, all 189 scenarios of ``top/jr_top_ci`` pass with seed 1 (``make test TESTS=top/jr_top_ci``), and all 21 of the suite pass with seed 2 (``+suite=cluster +seed=2`` on the same binary).
Before the design clustered, every scenario of the suite failed on its own checks (a missing CLUSTERED flag, hits out of run order, and bits of hit data that differ from the run records), so each of these checks was seen to fail.
The harness's run plan was also compared with the model alone on the 13 directed patterns of the suite, each with ToT, with ToT and ToA, and with ToA alone, and the two agreed on every hit order and bit count.
With clustering, every even pixel row takes 15.9 bits of hit data per hit against 6.3 as region records, the design point on the 2 x 8 slice about 9.3 bits per hit without ToA and 13.4 with it, and a whole slice in one BC 4.7 bits per hit with ToT.

The five scenarios of `Interface rules`_ were added with the model changes for these rules.
At first ``status_matrix_reset_at_release`` failed, because the model took STATUS.matrix_reset in the release cycle while the chip samples it in the cycle after, and the specification, which had given that cycle for STATUS.busy alone, now gives it for STATUS.locked and STATUS.matrix_reset too, and the model and the scenario follow it.
The three scenarios of the sampler pick and of periphery resets in a configuration step (``cmd_late_first_sample_locks``, ``cmd_late_first_sample_random`` and ``periphery_reset_during_pixcfg_step``) fail on the RTL before the sampler and periphery reset changes and pass on it: before them the decoder did not lock after the eight sync frames, and the step of the BC of the fall was lost in every phase.
With all of these, all 199 scenarios of ``top/jr_top_ci`` pass with seed 1 (``make test TESTS=top/jr_top_ci``).
With the model as it was before these changes, all five fail on the same chip, and the model self-tests for the four rules fail on the old model and pass on the new one.

To find the first cycle at which chip and model part, run a scenario with ``+trace=FROM:TO`` (clk_480 edges).
The run then prints, for every cycle in that range, ``busy_o``, ``hit_or_o`` and the lane bytes beside the model's block queue level, busy and event builder step.

Verilator runs out of memory on the 24 GiB machine when it builds the 2 x 96 slice, so the efficiency runs use the team simulator.
At the design point on the 2 x 96 slice (21,000 BCs, seed 1) all 548 events and every counter matched the model, the hit efficiency was 100.0% (8,289 of 8,289 leading edges on triggered BCs), the host never ran out of tags, and the read-to-last-block time was 598 ns at the median and 858 ns at the 99th percentile.
That latency covers two core columns only, so the 10 us target is measured on the full matrix (``top-full-latency``, README).
The efficiency table runs every point until it has passed 1,000 leading edges on triggered BCs, and prints the one-sided 95% lower bound of each efficiency (``top-efficiency-table``, README).
The forced-upset test runs on the integrated design in ``make test`` and on the synthesized periphery netlists in ``make netlist-test``; the routed netlists are not forced, because the simulator crashed there.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - build
     - measured
   * - 2 x 8 slice, Verilator build
     - 9.5 to 23 minutes on 2 jobs, depending on the load of the machine
   * - 2 x 8 slice, Verilator simulation
     - 100 to 320 BCs per second; the 100 CI scenarios hold about 230,000 BCs, and coverage runs their seven suites side by side
   * - 2 x 8 slice, team simulator
     - build in about 2 minutes, all 100 CI scenarios in about 5 minutes on a shared machine (about 800 BCs per second)
   * - 2 x 96 slice, Verilator build
     - stopped by the operating system after 10 to 13 minutes for lack of memory
   * - 2 x 96 slice, team simulator
     - build in 1.5 minutes, 43 BCs per second
