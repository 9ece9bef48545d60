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
     - De-gearboxes each lane (bit 0 first), finds block lock from 32 good sync headers, descrambles, aligns the lanes by the alignment sequence number, destripes, and decodes event start, data, event end and service blocks. It decodes the hit data into hits and checks the structure (no data outside an event, block count, valid bits, zero padding, hit count, ascending columns and regions, tag of the event end).
   * - scoreboard
     - Compares every event (all fields and every hit in order) with the model, every register read and monitor word with the model, the order of events against the order of host reads, and the BCID against the BCR frames the host sent. A watchdog fails the test when a predicted event, register read or monitor word has not arrived within a bound, and anything still predicted or unmatched at the end of the test is an error. Monitor words count as progress for the watchdog only while no event or register read is outstanding, so a hung event is not hidden by a running monitor.
   * - pin monitors
     - Compare ``hit_or_o`` with the model at every edge, ``busy_o`` with the model at every BC within 16 clk_480 cycles of a change (or in every cycle, when that tolerance is set to 0), ``cal_strobe_o`` with the CAL commands sent at every edge, ``pix_trim_o`` and ``pix_inj_en_o`` with the model's pixel configuration, and check that the lanes send zeros while the periphery is in reset.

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
     - one suite (``flow``, ``commands``, ``corners``, ``stress``, ``resets``, ``matrix`` or ``random``), outside the test runner
   * - ``make -f dv/top/top.mk top-full-scenario``
     - ``whole_matrix_bc_full_chip``, every pixel of the full 50 x 96 matrix hit in one triggered BC on four lanes, outside CI; it does not read the column counters back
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
Before its first scenario, every run checks the harness's command symbol table against the specification and decodes 180 events from a reference transmitter on 1, 2 and 4 lanes, so a fault in the receiver is not taken for a fault of the chip.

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

The forced upset of one register copy is a separate test (``top/jr_top_upset``, ``dv/top/upset_test.cpp``), because it reaches the copy flip-flops through the simulator's access interface. It flips one copy of a LATENCY bit and of a pending tag's state bit, checks that the copy is repaired at the next edge and that every event and counter still matches the model, and then flips two copies of one bit and checks that the change is seen. ``make netlist-test`` runs the same test on the synthesized periphery netlists (``doc/gate_level.rst``).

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
   * - digital and analog injection, and an ignored CAL
     - ``calibration``
   * - service blocks at ratios 2, 5 and 16
     - ``service_ratios``
   * - each reset alone in mid-traffic, and an access right after it
     - ``periphery_reset_under_backpressure``, ``matrix_reset_in_flight``, ``matrix_reset_stages``
   * - a hit in each BC around the end of each reset
     - ``matrix_reset_release``, ``periphery_reset_release``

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
   * - Tolerance of ``busy_o`` against the model
     - 16 clk_480 cycles around a change on either side.
   * - BCID zero of a BCR frame that starts in phase 5 to 11
     - Four BCs after the next BC, as for the triggers of such a frame.

The reference model keeps its own choices, where the specification gives no cycle, as named constants in ``dv/model/jr_model_timing.h``.

Status
------

The 33 CI scenarios have been run on the 2 x 8 slice with seeds 1, 2 and 3.
29 pass on every seed, and the four saturation scenarios fail on every seed (``busy_without_service``, ``single_lane_saturation``, ``reads_into_saturated_lane`` and ``service_ratios``).

* In ``busy_without_service`` every event matches the model up to BC 950. Event 15, the first whose start samples BUSY, carries BUSY and TRUNCATED in the model and neither flag in the chip, ``busy_o`` is high for longer than 16 cycles while the model says low (BC 952), and the TRUNCATED counters end 48 and 32 hits apart.
* In ``single_lane_saturation`` ``busy_o`` rises before the model predicts it (BC 764), and the BUSY and TRUNCATED flags of the events that follow differ.
* In ``reads_into_saturated_lane`` the BUFFER_FULL count of column 1 runs ahead in the model by whole regions from BC 293 on, and from event 16 the events carry fewer hits in the model than in the chip.
* In ``service_ratios`` the end block of an event that waits for the empty markers of its columns reaches the block queue later in the chip than the model predicts (by one or two cycles as far as the slots show, for example in slot 1041 instead of slot 1040 on seed 1). The late blocks then take slots in which the model sends a monitor word, so the chip sends one monitor word fewer each time (six in all on seed 1), and the later words carry newer values. The reserved slots themselves agree with the model at all four ratios.

Where the specification gives no cycle, the model makes a choice of its own, kept as a named constant in ``dv/model/jr_model_timing.h``.
A segment grants a beat only while fewer than three beats are held in its repeater or still on their way to it, an empty marker leaves the column two BCs after it is made, and the columns sample the occupancy from BC *e* + 2 after a periphery reset in BC *e*, although the matrix records again only from window *e* + 10.
``busy_o`` is still compared with a tolerance of 16 cycles, because the saturation scenarios do not yet agree with the model.

Verilator runs out of memory on the 24 GiB machine when it builds the 2 x 96 slice, so the efficiency runs use the team simulator.
At the design point on the 2 x 96 slice (21,000 BCs, seed 1) all 548 events and every counter matched the model, the hit efficiency was 100.0% (8,289 of 8,289 leading edges on triggered BCs), the host never ran out of tags, and the read-to-last-block time was 598 ns at the median and 858 ns at the 99th percentile.
That latency covers two core columns only. The 10 us target needs the full matrix, which has not been run.
A first efficiency table with 3,000 BCs per point gave 100.0% at 15 of its 16 points (latencies 160 to 1,023, rates 10 to 95 kHz), on 70 to 1,190 leading edges per point, so it resolves about 0.1% at the highest rates only.
The point at L = 1,023 and 95 kHz did not finish in the time the machine allowed.
The forced-upset test runs on the integrated design in ``make test`` and on the synthesized periphery netlists in ``make netlist-test``; the routed netlists are not forced, because the simulator crashed there.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - build
     - measured
   * - 2 x 8 slice, Verilator build
     - 9.5 to 23 minutes on 2 jobs, depending on the load of the machine
   * - 2 x 8 slice, Verilator simulation
     - 100 to 320 BCs per second, so the 33 CI scenarios (about 100,000 BCs) take 6 to 12 minutes
   * - 2 x 8 slice, team simulator
     - build in about 2 minutes, all 33 CI scenarios in 6 minutes on a shared machine (150 to 700 BCs per second)
   * - 2 x 96 slice, Verilator build
     - stopped by the operating system after 10 to 13 minutes for lack of memory
   * - 2 x 96 slice, team simulator
     - build in 1.5 minutes, 43 BCs per second
