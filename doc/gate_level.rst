Gate-level tests
================

The gate-level tests run the synthesized netlist of Jigsaw-ROC in the simulator with the ASAP7 cell models, so that they see what synthesis made of the RTL.
They answer two questions that RTL simulation cannot.
First, the chip must leave reset with every output known when the simulation starts from X, because gate-level X propagation is the closest model of power-up.
Second, the triplicated registers must still correct an upset after synthesis, which can merge or rebuild the three copies and their voters.

Every test uses the 2 x 8 slice (``NUM_CORE_COLS=2``, ``NUM_REGION_ROWS=8``).
The cell models are the RVT models and ``empty.v`` of the ASAP7 platform in ``$FLOW_HOME/platforms/asap7/verilog/stdcell``, read where they lie, with specify blocks and timing checks off.
The tests are therefore functional and take no delays into account.

Running the tests
-----------------

``make netlist-test`` runs every test below and prints a table of the steps with their results and times.
It fails if any test fails or does not run.
Results, logs and netlists go to ``build/netlist/``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - what it runs
   * - ``netlist-test``
     - every test, then the table (``netlist-table`` prints it again)
   * - ``netlist-reset``
     - the reset test on the slice netlist
   * - ``netlist-flow``
     - one triggered, one time-of-arrival, two streaming and two cluster compression top-level scenarios with the periphery netlists
   * - ``netlist-upset``
     - the forced upsets with the periphery netlists, one copy of every site in triggered and in streaming mode, and the eight negative controls
   * - ``netlist-upset-rtl``
     - the one-copy upsets of the default sites (triggered mode) on the RTL
   * - ``netlist-synth``
     - synthesis of ``jr_bx_timer``, ``jr_cmd``, ``jr_trig``, ``jr_cfg`` and ``jr_cal`` at the slice size
   * - ``netlist-synth-slice``
     - synthesis of the whole slice into ``build/netlist/synth/slice/``

You can set these variables on the command line.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - variable
     - default
     - meaning
   * - ``SLICE_NETLIST``
     - that of ``netlist-synth-slice``, else ``build/synth/slice/net.v``
     - Slice netlist of the reset test. When neither exists, ``make synth-slice`` writes the second.
   * - ``NETLIST_STAGE``
     - ``synth``
     - ``synth`` synthesizes the periphery units again from the current RTL. ``routed`` takes ``6_final.v`` of ``make pnr``.
   * - ``NETLIST_UNITS``
     - ``jr_bx_timer jr_cmd jr_trig jr_cfg jr_cal``
     - Periphery units whose netlists replace their RTL in ``netlist-flow``. Add ``jr_enc`` to run the encoder, with its cluster stage, as a netlist too. Its bound checkers then leave the file list.
   * - ``NETLIST_SCENARIO``
     - ``e2e_low_rate_4_lanes``
     - Triggered scenario of the top-level harness for ``netlist-flow``.
   * - ``NETLIST_TOA_SCENARIOS``
     - ``toa_layout_writes_1_lane``
     - Time-of-arrival scenarios for ``netlist-flow``, each a step of its own.
   * - ``NETLIST_STREAM_SCENARIOS``
     - ``stream_frame16_4_lanes stream_last_window_frame16``
     - Streaming scenarios for ``netlist-flow``, each a step of its own.
   * - ``NETLIST_CLUSTER_SCENARIOS``
     - ``cluster_design_point_4_lanes cluster_writes_during_traffic_1_lane``
     - Cluster compression scenarios for ``netlist-flow``, each a step of its own.
   * - ``UPSET_BUILD_GB``
     - 14
     - Memory in GB that must be available before the upset build starts.
   * - ``UPSET_MEMORY_WAIT``
     - 3600
     - Seconds that the upset build waits for that memory before it fails.
   * - ``NETLIST_SEED``
     - 1
     - Seed of every run.

Note that the slice netlists and the routed netlists of ``make pnr`` are not made again when the RTL changes.
Run ``make netlist-synth-slice`` again (about 15 to 25 minutes on two threads) before you trust the reset test on changed RTL.

Simulators
----------

Two simulators share these tests.
The simulator of ``make test`` runs every test it can, and Verilator 5.052 runs the forced upsets, where that simulator crashes.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - test
     - simulator
     - reason
   * - reset from X
     - the simulator, four states
     - The test must start from X, which a two-state simulator cannot do.
   * - top-level scenarios
     - the simulator, C++ harness
     - It is the simulator of ``make test``, and it builds the harness in under a minute.
   * - forced upsets
     - Verilator, C++ harness with VPI
     - Since each register copy has a voter of its own, the simulator stopped with a segmentation fault (exit code 139) at the first force, in every earlier upset run on the synthesized netlists.

Both build the same harness from the same file lists, so you can compare their logs line by line.
The Verilator build differs in its flip-flop models, which are described under `Forced upsets`_.
A crash, in either simulator, ends the run with a non-zero exit code, and the table reports that step as failed.

Reset from X
------------

``dv/netlist/tb_jr_top_reset.sv`` drives the slice netlist in four states.
Both resets and every flip-flop start at X, the clocks run from time 0, ``cmd_i`` and the pixel inputs are held low, and both resets are asserted after two BCs.
The testbench checks the following in order.

#. Before the resets, ``lane_data_o`` is unknown. This shows that the run really started from X.
#. For two BCs at the end of an eight-BC reset, every lane sends zeros and ``busy_o`` is low.
#. The resets are released together, and after 24 BCs for the reset synchronizers and the BC phase search, every output port holds no X or Z bit in any clk_480 cycle of the next 64 BCs, and ``busy_o`` stays low.

A watchdog stops the run after 400 BCs.
Synthesis leaves the block queue RAM of ``jr_out`` as a black box when it has no macro mapping, so ``dv/netlist/box_models.py`` writes a model of each black box around ``jr_ram_1r1w_sync``, sized from the connections in the netlist.
A netlist that instantiates ``fakeregfile_128x64`` takes the model in ``dv/netlist/fakeregfile_128x64.sv``, because the platform model of that macro has a single port.

Top-level scenarios
-------------------

The full slice netlist runs in the four-state simulator, but an earlier build of it for the C++ harness (then about 670,000 cells) took over 7 GB within two minutes and was stopped.
The harness tests therefore replace only the five periphery units that hold triplicated registers, ``jr_bx_timer``, ``jr_cmd``, ``jr_trig``, ``jr_cfg`` and ``jr_cal``, by their netlists, in an otherwise RTL top.
The bound checkers of those units are left out, as their signals no longer exist.

``tools/netlist.mk`` synthesizes the five units at the slice size with the script of ``make synth``, which also checks that every copy bit is a flip-flop of its own.
``dv/netlist/prepare_netlist.py`` renames the modules of each netlist apart.
The RTL of the five units leaves the file list, but their packages (``jr_trig_pkg``) stay, because ``jr_top`` and the shell below use their types.
The ``jr_cfg`` netlist sits inside ``dv/netlist/jr_cfg_shell.sv``, because its column ports are unpacked arrays in the RTL and flat vectors in the netlist.
Synthesis places element 0 of such an array in the most significant bits, as a bit-stream cast does.

``netlist-flow`` runs scenarios of ``dv/top/main.cpp`` (``+test=NAME``) on this top, each as a step of its own.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - scenario
     - stimulus
   * - ``e2e_low_rate_4_lanes``
     - Triggered mode on four lanes with clusters at 10 kHz per pixel and random triggers at 1 MHz (LATENCY 100, reads 40 BCs after their triggers), for 1,500 BCs.
   * - ``toa_layout_writes_1_lane``
     - Triggered mode on one lane at LATENCY 32 with the monitor on. TOT_CTRL and ENC_CTRL are written during traffic through every combination of ToT mode, ToA enable and ToT suppression, one setting changing at a time and then in reverse order (24 settings, 90 BCs of traffic after each). Each hit's ToA away from the writes is checked against the setting its row took, and the slot rows in use of every region against the model.
   * - ``stream_frame16_4_lanes``
     - Streaming mode with 16-BC frames at LATENCY 36 on four lanes, clusters at 60 kHz per pixel and the monitor on, for 1,200 BCs. The stream is then left and read out, and every region must be empty at the end.
   * - ``stream_last_window_frame16``
     - Streaming mode with 16-BC frames at LATENCY 16. In four frames, hits are placed in the last four windows, in every pixel of one region in the last window, and in the first window. The regions must hold exactly those six triggered entries before the frame's read and none after it, and the frame event must carry every hit of the last window.
   * - ``cluster_design_point_4_lanes``
     - ENC_CTRL.cluster set, linear ToT without ToA, LATENCY 500, four lanes, clusters at 95 kHz per pixel and random triggers at 1 MHz with reads 40 BCs after them, for 1,500 BCs. Every event must carry the CLUSTERED flag.
   * - ``cluster_writes_during_traffic_1_lane``
     - Triggered mode on one lane at LATENCY 100 with ToA and the monitor on, clusters at 60 kHz per pixel and triggers at 2 MHz. ENC_CTRL.cluster is written 16 times during traffic, alternately set and cleared, with ToT suppression in every fourth write. Each event away from the writes must carry the CLUSTERED flag of the last write before its trigger, and both settings must give events.

Each scenario checks every event, hit and counter against the reference model, as it does on the RTL.
Note that the encoder is not among the netlists by default, so the cluster compression scenarios then run its cluster stage as RTL. They check the cluster bit of ENC_CTRL through the ``jr_cfg`` netlist, and the command and trigger netlists under clustered traffic. With ``jr_enc`` added to ``NETLIST_UNITS``, the cluster stage runs as gates as well.
Like the RTL runs of the harness, it starts from a random two-state value in every flip-flop rather than from X.
The region check reads the checker of every region through VPI, so the harness is built with VPI, and the simulator then builds a slower program, about 30 times slower on the periphery netlists than without VPI.

Forced upsets
-------------

``dv/top/upset_test.cpp`` runs on the RTL (``dv/top/jr_top_upset.f``) and on the periphery netlists (``dv/netlist/jr_top_periph_upset.f``).
It finds every copy of a triplicated register through VPI, either the ``value_q`` register of a ``jr_tmr_copy`` or the flip-flop cell named ``value_q[bit]`` (``value_q`` alone in a copy of one bit) below a ``u_copy_a``, ``u_copy_b`` or ``u_copy_c`` scope.
For the triggered-mode sites it writes LATENCY = 200, runs triggers at one per 40 BCs with clusters at 50 kHz per pixel, and upsets the sites below in turn while the traffic runs, with 600 BCs of traffic after each.
When the tag start time is a site, it also writes TAG_TIMEOUT = 300.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - site
     - bit
     - effect of an upset in two copies
   * - LATENCY bit 3
     - ``u_cfg.u_global``, bit 3 of the LATENCY field, the top field of the word. The test first reads the whole field in copy a and checks that it holds 200.
     - LATENCY becomes 192, so triggers select windows eight BCs later than the model expects.
   * - tag state
     - ``u_trig.u_table.u_state``, the low state bit of a tag that is waiting for its read (state 1 in all copies).
     - The tag is freed, so its read finds no tag and the event carries TAG_UNKNOWN.
   * - BCID counter
     - ``u_trig.u_bcast.u_bcid_now``, bit 4.
     - The BCID counter is off by 16 until the next BCR, so every later event header carries a BCID that the model does not expect.
   * - queued read
     - ``u_trig.u_queue.u_entries``, the low tag bit of the read that waits behind the queue head. Triggers run at one per 10 BCs with reads 2 BCs after them until such a read is found, because a read held at the head until its trigger reaches the matrix keeps the next one in the queue.
     - The read is issued with the wrong tag, so the events no longer follow the host reads.
   * - tag start time
     - ``u_trig.u_table.u_start``, the highest set bit from 9 to 15 of the start time of the newest tag that waits for its read, after BC 700.
     - The start time moves 512 BCs or more into the past, so the tag times out before its read arrives, and the event and the TAG_TIMEOUTS counter differ from the model.
   * - every trigger register
     - One random bit of each of the 18 triplicated registers and arrays of ``jr_trig`` that triggered mode uses, and of the phase marks of the stream (``u_trig.u_stream.u_marks``), 40 BCs apart, in one copy only. The eight streaming registers of ``jr_trig`` are upset in a stream (`Streaming sites`_).
     - No negative control, because many of these bits are rewritten before they are read.
   * - timestamp
     - ``u_bx_timer.u_ts``, bit 4.
     - Every later timestamp is 16 BCs off, so triggers select the wrong hits and the events differ from the model.
   * - command, timer and calibration registers
     - Bit 2 of ``u_bx_timer.u_phase``, bit 4 of ``u_bx_timer.u_ts``, the low bit of the sample position in ``u_cmd.u_sampler.u_state``, bit 7 of ``u_cmd.u_framer.u_shift``, bit 3 of ``u_cmd.u_decode.u_address``, bit 9 of ``u_cmd.u_decode.u_data``, bit 0 of ``u_cmd.u_decode.u_hold_valid`` and ``u_cmd.u_decode.u_hold``, and bit 0 of ``u_cal.u_injection``, ``u_cal.u_index``, ``u_cal.u_busy`` and ``u_cal.u_strobe``, 40 BCs apart.
     - Not run, because most of these registers are idle between commands, so a change would not always be seen.

An RTL copy takes the flipped value as a deposit.
A netlist flip-flop holds its state in a primitive that takes no deposit, so the test forces the data pin of that one cell to the inverse of its value over one clk_480 edge and releases it.
``dv/netlist/cells.vlt`` makes that pin forceable.
In the synthesized netlist each copy is a module of its own, and its input port keeps the force inside the copy.
After each upset the test checks that the flipped copies differ from the copy that was left alone, and one edge later that all three copies agree again.
The LATENCY and tag state copies hold their value, so they must also agree on the value that copy c held before the upset.
The timestamp, the BC phase and the command shift and sample registers change at many edges, so for them and the other command, timer and calibration sites the test checks that every bit of the three copies agrees one edge later.

These checks also guard the injection itself.
When the three copies of a bit still shared one voter in ``jr_tmr_reg``, their data pins in the flat routed netlist were one net, and a force on it flipped all three copies.
The test then reported that the upset did not take.
Now each ``jr_tmr_copy`` votes for itself, and the data pin of a copy flip-flop is driven by that copy's voter alone.
``netlist-test`` runs the upsets on the synthesized netlist.

Verilator applies a VPI force only to a signal that is marked forceable, and it keeps the forced value until the release.
The harness, the file lists and ``cells.vlt`` are those of the simulator, with two changes.

* The two flip-flop cells of these netlists (``DFFHQNx1`` and ``DFFASRHQNx1``) take the models of ``dv/netlist/flip_flops.v`` instead of the kit's.
  Verilator runs the kit's table-based models as blocking code at the clock edge, so one flip-flop can take the new value of another.
  With the kit's models, the trigger netlist issued a tag that was still being read (``desc_tag_unique_a`` of ``jr_evb_chk``) about 100 BCs before the first upset.
  A netlist that holds any other sequential cell does not build, which ``netlist-table`` reports.
* The model is compiled at ``-O0``, which kept the build of about 280 MB of generated C++ near 8 minutes on two threads before the trigger state was triplicated, and near 20 minutes since on an idle machine. With streaming mode the build took 28 to 35 minutes on a loaded machine, and Verilator and its two compiler processes held about 11.7 GB together (4.4 GB and 3.7 GB each).

An error before the first upset fails the run, whatever the test reports, because a negative control would otherwise pass on that error.

Each site is upset in the following two ways.

* One copy (``+upset_copies=1``): the copy must be repaired at the next edge, LATENCY must still read 200, and every event, hit and counter must match the model. The test passes with no error.
* Two copies (``+upset_copies=2``, with ``+upset_site=`` ``latency``, ``tag_state``, ``bcid``, ``queue_entry``, ``tag_start``, ``timestamp``, ``stream_latency`` or ``stream_frame_info``): the vote takes the flipped value into all three copies at the next edge. This is the negative control, which shows that the test can see a change. It passes only if the harness reports errors.

``+upset_site=all``, the default, takes every site, ``+upset_site=both`` only the first two, and ``+upset_site=command`` only the command, timer and calibration registers.
In the RTL runs the bound checker of ``jr_trig`` can also fail after a double upset (a read of a tag not in reading, for example), and such an assertion counts among the errors.
The runs on the periphery netlists have no checker in these units, so their errors come from the events and counters alone.

Streaming sites
~~~~~~~~~~~~~~~

``+upset_site=stream``, ``stream_latency`` and ``stream_frame_info`` run a stream instead of triggers.
The test writes LATENCY = 32 and FRAME_LENGTH.code = 2 (32-BC frames) on four lanes, sends a BC reset, starts clusters at 50 kHz per pixel and sets STREAM_CTRL.enable.
100 BCs later STATUS.streaming must be set, and the STREAM_CTRL.enable and FRAME_LENGTH.code fields of every copy of ``u_cfg.u_global`` must read 1 and 2, which also checks the field positions that the test relies on.
The upsets follow, 40 BCs apart, and then 600 BCs of traffic.
The test then clears STREAM_CTRL.enable, reads every frame out, and checks that LATENCY, FRAME_LENGTH and STREAM_CTRL read 32, 2 and 0, that at least one frame event arrived, and that every event, hit and counter equals the model.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - site
     - bit
     - effect of an upset in two copies
   * - latency in force
     - ``u_trig.u_stream.u_force``, bit 3 of the latency that the entry latched. The test first checks that the field reads 32 in all copies.
     - The latency in force becomes 40, so the stream names windows eight BCs earlier than the model, and the frames hold other hits.
   * - frame length in force
     - ``u_trig.u_stream.u_force``, bit 1 of the latched frame length code.
     - Not run.
   * - STREAM_CTRL and FRAME_LENGTH
     - ``u_cfg.u_global``, the enable bit and bit 1 of the frame length code.
     - Not run.
   * - mode latch
     - ``u_trig.u_stream.u_mode``, the streaming bit and the enable-seen bit.
     - Not run.
   * - tag search and choice
     - ``u_trig.u_stream.u_search``, one bit drawn from the seed, and the found bit and tag bit 0 of ``u_trig.u_stream.u_choice``.
     - Not run.
   * - tag rotation
     - ``u_trig.u_stream.u_frame``, the accepted bit, bit 0 of the running frame's tag and bit 0 of the last accepted tag.
     - Not run.
   * - phase marks
     - ``u_trig.u_stream.u_marks``, one bit drawn from the seed.
     - Not run.
   * - tag table fields of a running frame
     - For the tag of a frame that took it two BCs before, one frame each: bit 2 of the trigger time (``u_trig.u_table.u_start``), bit 4 of the first BCID (``u_table.u_bcid``), bit 1 of the first timestamp (``u_table.u_first_ts``), the stream mark and bit 1 of the frame length code (``u_table.u_frame_info``).
     - Two copies of bit 0 of the frame length code (``stream_frame_info``) make it 3, so the frame event carries the length code of 64-BC frames.

The latency and frame length in force and the ``u_cfg.u_global`` fields hold their value while streaming, so they must be repaired to the value that copy c held.
The other streaming registers change at frame boundaries, and for them the flipped copy must stand alone after the flip and agree with the others one edge later.

Run lengths
~~~~~~~~~~~

Each upset run has a fixed stimulus, so it ends at the same BC on the RTL and on the netlists.
The lengths below are those of the netlist runs with seed 1 (`Upsets on the netlists`_).
On the periphery netlists the runs manage about 3 BCs per second, against several hundred on the RTL.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - run
     - options
     - ends at BC
   * - ``upset-single``
     - ``1``, ``all``
     - 6,209
   * - ``upset-double-stream-latency``
     - ``2``, ``stream_latency``
     - 5,788
   * - ``upset-stream``
     - ``1``, ``stream``
     - 2,309
   * - ``upset-double-start``
     - ``2``, ``tag_start``
     - 2,029
   * - ``upset-double-queue``
     - ``2``, ``queue_entry``
     - 1,709
   * - ``upset-double-timestamp``, ``-bcid``, ``-tag``, ``-latency``
     - ``2``, ``timestamp``, ``bcid``, ``tag_state``, ``latency``
     - 1,681
   * - ``upset-double-frame-info``
     - ``2``, ``stream_frame_info``
     - 1,669

The control of the latency in force is long because the chip makes one frame more than the model after the upset.
The drain at the end of the stream waits for that event until the scoreboard watchdog (50,000 clk_480 edges, about 4,170 BCs) reports it as unexpected, which takes BC 1,033 to BC 5,187 of the run.
``netlist-upset`` therefore starts the runs two at a time, longest first, so that no long run is left to the end.

Results
-------

With the sampler and periphery reset changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On commit c3bccc7, which holds the moves of the command sample pick and the periphery reset of the matrix-facing registers of ``jr_cfg``, the reset test and all six scenarios of ``netlist-flow`` ran with seed 1 on a machine shared with other builds.
``make netlist-reset`` took the slice netlist of ``make synth`` (``build/synth/slice/net.v``, 1,181,204 cells, 164,501 of them registers), the netlist of the synthesis table of ``doc/implementation.rst``.
The scenarios ran as two calls side by side, each of which synthesized the five periphery netlists in its own build folder:

* ``make netlist-flow BUILD_DIR=build/nl_a SYNTH_THREADS=2 NETLIST_STREAM_SCENARIOS= NETLIST_CLUSTER_SCENARIOS=cluster_writes_during_traffic_1_lane``
* ``make netlist-flow BUILD_DIR=build/nl_b SYNTH_THREADS=2 NETLIST_SCENARIO=stream_frame16_4_lanes NETLIST_TOA_SCENARIOS= NETLIST_STREAM_SCENARIOS=stream_last_window_frame16 NETLIST_CLUSTER_SCENARIOS=cluster_design_point_4_lanes``

Every copy check passed in both calls, with the same netlists: ``jr_bx_timer`` 277 cells (55 registers), ``jr_cmd`` 2,600 (454) with 363 copy bits, ``jr_trig`` 105,731 (19,233) with 18,633 copy bits in 26 registers, ``jr_cfg`` at two core columns 4,112 (874) with 489 copy bits, and ``jr_cal`` 1,207 (211).
Each scenario ran at about 4 BCs per second.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - step
     - result
     - time (s)
   * - reset from X, slice netlist (``make netlist-reset``)
     - pass, every output known for 64 BCs after reset
     - 9
   * - harness build with the periphery netlists
     - pass
     - 47 and 40
   * - ``e2e_low_rate_4_lanes``
     - pass, 45 events with 4 hits and 35 register reads equal to the model over 2,290 BCs
     - 602
   * - ``toa_layout_writes_1_lane``
     - pass, 384 events with 4,358 hits and 2,659 monitor words equal to the model over 3,991 BCs, and the slot rows in use of every region equal to the model in all 127,680 samples
     - 1,036
   * - ``stream_frame16_4_lanes``
     - pass, 77 frame events with 1,120 hits and 1,234 monitor words equal to the model, every region empty at the end
     - 594
   * - ``stream_last_window_frame16``
     - pass, 52 frame events with 84 hits equal to the model, and no region holding a triggered entry after any of the four frame reads or at the end
     - 457
   * - ``cluster_design_point_4_lanes``
     - pass, 30 events, all clustered, with 34 hits at 9.24 bits of hit data per hit, equal to the model over 2,658 BCs
     - 751
   * - ``cluster_writes_during_traffic_1_lane``
     - pass, 142 events with 103 hits and 2,342 monitor words equal to the model over 3,260 BCs, and of the 92 events away from the writes, 37 clustered and 55 not, each as the last write before its trigger
     - 873

In the second call the streaming scenario ``stream_frame16_4_lanes`` took the place of the triggered scenario, so its step is named ``flow`` in the results of ``build/nl_b``.
The slice holds 32 regions, so the design point gives few hits per event, and the cluster scenarios show that clustered events pass through the netlists rather than measuring compression.

Encoder as a netlist
~~~~~~~~~~~~~~~~~~~~

The encoder netlist joined the five on the same commit, as ``make netlist-flow BUILD_DIR=build/nl_enc SYNTH_THREADS=2 NETLIST_UNITS="jr_bx_timer jr_cmd jr_trig jr_cfg jr_cal jr_enc" NETLIST_SCENARIO=cluster_design_point_4_lanes NETLIST_TOA_SCENARIOS= NETLIST_STREAM_SCENARIOS= NETLIST_CLUSTER_SCENARIOS=cluster_writes_during_traffic_1_lane``.
The ``jr_enc`` netlist has 96,820 cells (11,621 registers), the netlist of ``make synth-jr_enc``, and the bound checkers of the encoder, its packer and its cluster stage leave the file list with it.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - step, with the encoder netlist
     - result
     - time (s)
   * - harness build with six periphery netlists
     - pass
     - 38
   * - ``cluster_design_point_4_lanes``
     - pass, the same 30 events and 34 hits as with the encoder as RTL, equal to the model over 2,658 BCs
     - 740
   * - ``cluster_writes_during_traffic_1_lane``
     - pass, the same 142 events, 103 hits and 2,342 monitor words as with the encoder as RTL, equal to the model over 3,260 BCs
     - 1,056

Upsets on the netlists
~~~~~~~~~~~~~~~~~~~~~~

On the same commit, ``make netlist-upset-build BUILD_DIR=build/nl_u SYNTH_THREADS=2`` built the upset test with the five periphery netlists, after it had waited for its 14 GB of memory.
``make -k -j 2 -o netlist-upset-build BUILD_DIR=build/nl_u`` then ran the ten upset runs of ``netlist-upset``, two at a time, in this order: ``netlist-upset-single``, ``-double-latency``, ``-double-tag``, ``-double-timestamp``, ``-double-bcid``, ``-double-frame-info``, ``-double-queue``, ``-double-start``, ``-stream`` and ``-double-stream-latency``.
The upset test found all 42 triplicated registers of the five netlists, three copies each, and the runs managed about 3 BCs per second.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - upset run on the periphery netlists
     - result
     - time (s)
   * - upset test build
     - pass
     - 2,027
   * - one copy of every triggered-mode site (``upset-single``)
     - pass, 36 upsets, each copy repaired at the next edge, among them the sample state of the command sampler, and 133 events with every counter equal to the model over 6,209 BCs
     - 1,766
   * - two copies of LATENCY bit 3 (``upset-double-latency``)
     - change seen (2 errors): LATENCY reads 192, both in the compared register read and in the final check
     - 510
   * - two copies of a tag state bit (``upset-double-tag``)
     - change seen (2 errors): the event of the freed tag carries TAG_UNKNOWN, and READ_UNKNOWN reads 1
     - 481
   * - two copies of timestamp bit 4 (``upset-double-timestamp``)
     - change seen (2 errors): the timestamp checker of the regions fires at BC 347 and the next event arrives without its 4 hits
     - 447
   * - two copies of BCID counter bit 4 (``upset-double-bcid``)
     - change seen (16 errors): later event headers carry a BCID 16 above the model's
     - 488
   * - two copies of a running frame's length code (``upset-double-frame-info``)
     - change seen (1 error): the frame event carries length code 3 where the model expects 2
     - 493
   * - two copies of the tag of a queued read (``upset-double-queue``)
     - change seen (4 errors): the read is issued as tag 7 instead of 6, so the events no longer follow the host reads, and TAGS_PENDING reads 1 at the end
     - 482
   * - two copies of a tag start time bit (``upset-double-start``)
     - change seen (3 errors): the tag times out before its read, so the read finds no tag (TAG_UNKNOWN), and TAG_TIMEOUTS and READ_UNKNOWN read 1
     - 543
   * - one copy of every streaming register (``upset-stream``)
     - pass, 18 upsets, the phase marks among them, each copy repaired at the next edge, 44 frame events with 900 hits and every counter equal to the model over 2,309 BCs
     - 691
   * - two copies of the latency in force (``upset-double-stream-latency``)
     - change seen (23 errors), run to its end at BC 5,788: from the first frame event after the upset on, 20 frame events differ from the model in BCID and hits, the chip's extra frame event is reported as unexpected at BC 5,187, and TRIG_ACCEPTED and EVENTS_SENT read 24 where the model gives 23
     - 2,282

Every one-copy run passed and every two-copy control ran to its end and saw its change.
The steps of the whole test lie in four build folders (the default one for the reset test, ``build/nl_a``, ``build/nl_b`` and ``build/nl_u``), each with its own ``results.txt``, so no single ``make netlist-table`` covers them.

RTL reference runs
~~~~~~~~~~~~~~~~~~

On the RTL with streaming mode, before the phase marks were added to the test, the RTL reference of the upset runs was run by hand on the build of ``netlist-upset-rtl``, one run for each set of options, because ``netlist-upset-rtl`` runs the default sites only.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - RTL run
     - result
   * - one copy of every site, triggered mode (the default)
     - pass, 132 events with every counter equal to the model over 6,145 BCs
   * - one copy of every streaming register
     - pass, 43 frame events with 900 hits equal to the model over 2,281 BCs
   * - two copies of the tag of a queued read
     - change seen (6 errors): the checker of ``jr_trig`` fires twice (``read_owner_a``, then ``free_reading_a``), the read is issued as tag 7 instead of 6, so the events no longer follow the host reads, and TAGS_PENDING reads 1 at the end
   * - two copies of timestamp bit 4
     - change seen (2 errors): the timestamp checker of the regions fires at BC 347 and the next event arrives without its 4 hits
   * - two copies of the latency in force
     - change seen (25 errors): the checker of ``jr_trig`` fires at the upset (``stream_latency_a`` and ``stream_window_step_a``), one more frame is made, so every later frame event carries the BCID and hits of the frame before the one that the model expects, and TRIG_ACCEPTED and EVENTS_SENT read one more than the model
   * - two copies of a running frame's length code
     - change seen (1 error): the frame event carries length code 3 where the model expects 2

With the phase marks, on the RTL and seed 1, the default sites pass with 133 events equal to the model, ending at BC 6,209, and the streaming sites with 44 frame events and 900 hits, ending at BC 2,309.

Earlier runs
~~~~~~~~~~~~

Runs on netlists of earlier RTL are not repeated here, and neither are runs on the routed netlists of ``make pnr`` (``NETLIST_STAGE=routed``).
They found the simulator crash and the flip-flop race described under `Simulators`_ and `Forced upsets`_.
One of them also ran the reset test on a slice netlist in which the set pin of one scrambler flip-flop was tied off, and that test failed as it must, with unknown bits on lane 0 in every cycle after reset.
