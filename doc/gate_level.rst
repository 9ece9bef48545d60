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
     - one top-level scenario with the periphery netlists
   * - ``netlist-upset``
     - the forced upsets with the periphery netlists, one copy of every site and the six negative controls
   * - ``netlist-upset-rtl``
     - the same forced upsets on the RTL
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
   * - ``NETLIST_SCENARIO``
     - ``e2e_low_rate_4_lanes``
     - Scenario of the top-level harness for ``netlist-flow``.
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
   * - top-level scenario
     - the simulator, C++ harness
     - It is the simulator of ``make test``, and it builds the harness in about 30 s.
   * - forced upsets
     - Verilator, C++ harness with VPI
     - Since each register copy has a voter of its own, the simulator stops with a segmentation fault (exit code 139) at the first force, in every upset run on the synthesized netlists.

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

A top-level scenario
--------------------

The full slice netlist (about 670,000 cells) runs in the four-state simulator, but its build for the C++ harness took over 7 GB within two minutes and was stopped.
The harness tests therefore replace only the five periphery units that hold triplicated registers, ``jr_bx_timer``, ``jr_cmd``, ``jr_trig``, ``jr_cfg`` and ``jr_cal``, by their netlists, in an otherwise RTL top.
The bound checkers of those units are left out, as their signals no longer exist.

``tools/netlist.mk`` synthesizes the five units at the slice size with the script of ``make synth``, which also checks that every copy bit is a flip-flop of its own.
``dv/netlist/prepare_netlist.py`` renames the modules of each netlist apart.
The ``jr_cfg`` netlist sits inside ``dv/netlist/jr_cfg_shell.sv``, because its column ports are unpacked arrays in the RTL and flat vectors in the netlist.
Synthesis places element 0 of such an array in the most significant bits, as a bit-stream cast does.

``netlist-flow`` runs one scenario of ``dv/top/main.cpp`` (``+test=NAME``) on this top.
The scenario checks every event, hit and counter against the reference model, as it does on the RTL.
Like the RTL runs of the harness, it starts from a random two-state value in every flip-flop rather than from X.

The upset test reaches the copies through VPI, and with VPI the simulator builds a slower program.
The same scenario then takes about 30 times as long on the periphery netlists, about 150 s of processor time instead of 5 s.

Forced upsets
-------------

``dv/top/upset_test.cpp`` runs on the RTL (``dv/top/jr_top_upset.f``) and on the periphery netlists (``dv/netlist/jr_top_periph_upset.f``).
It finds every copy of a triplicated register through VPI, either the ``value_q`` register of a ``jr_tmr_copy`` or the flip-flop cell named ``value_q[bit]`` (``value_q`` alone in a copy of one bit) below a ``u_copy_a``, ``u_copy_b`` or ``u_copy_c`` scope.
It writes LATENCY = 200, runs triggers at one per 40 BCs with clusters at 50 kHz per pixel, and upsets the sites below in turn while the traffic runs, with 600 BCs of traffic after each.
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
     - One random bit of each of the 18 triplicated registers and arrays of ``jr_trig``, 40 BCs apart, in one copy only.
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
* The model is compiled at ``-O0``, which kept the build of about 280 MB of generated C++ near 8 minutes on two threads before the trigger state was triplicated, and near 20 minutes since.

An error before the first upset fails the run, whatever the test reports, because a negative control would otherwise pass on that error.

Each site is upset in the following two ways.

* One copy (``+upset_copies=1``): the copy must be repaired at the next edge, LATENCY must still read 200, and every event, hit and counter must match the model. The test passes with no error.
* Two copies (``+upset_copies=2``, with ``+upset_site=`` ``latency``, ``tag_state``, ``bcid``, ``queue_entry``, ``tag_start`` or ``timestamp``): the vote takes the flipped value into all three copies at the next edge. This is the negative control, which shows that the test can see a change. It passes only if the harness reports errors.

``+upset_site=all``, the default, takes every site, ``+upset_site=both`` only the first two, and ``+upset_site=command`` only the command, timer and calibration registers.
In the RTL runs the bound checker of ``jr_trig`` can also fail after a double upset (a read of a tag not in reading, for example), and such an assertion counts among the errors.
The runs on the periphery netlists have no checker in these units, so their errors come from the events and counters alone.

Results
-------

The runs below used seed 1 on a machine shared with other jobs, so the times are only a guide.
With the trigger state triplicated, the Verilator build of the upset test takes 18 to 20 minutes, the run of one copy of every site 20 to 27 minutes, and each negative control 6 to 11 minutes, two runs at a time.
The reset and scenario runs take under a minute together.

.. list-table::
   :header-rows: 1
   :widths: 30 22 14 18 16

   * - run
     - netlist
     - simulator
     - result
     - time (s)
   * - reset from X
     - slice, 669,114 cells, queue RAM as macro
     - the simulator
     - pass
     - 30
   * - reset from X
     - slice of ``make synth``, 676,515 cells, queue RAM as black box
     - the simulator
     - pass
     - 24
   * - reset from X, one scrambler flip-flop without its set
     - slice of ``make synth``, one pin tied off
     - the simulator
     - fail, as it must
     - 23
   * - ``e2e_low_rate_4_lanes``
     - periphery, synthesized
     - the simulator
     - pass
     - 21 build, 4 run
   * - upset, one copy and both negative controls
     - periphery, synthesized
     - the simulator
     - crash at the first force (exit code 139)
     - 28 build, 16 to 21 each
   * - upset, one copy of each site
     - periphery, synthesized
     - Verilator, kit flip-flops
     - fail, ``desc_tag_unique_a`` at BC 235, before the upset
     - about 800 build
   * - upset, one copy of each site
     - periphery, synthesized
     - Verilator
     - pass, both copies repaired at the next edge
     - 466 build, 237 run
   * - upset, two copies of LATENCY
     - periphery, synthesized
     - Verilator
     - change seen (24 errors)
     - 193
   * - upset, two copies of a tag state
     - periphery, synthesized
     - Verilator
     - change seen (2 errors)
     - 158
   * - upset, one copy of each site and of every trigger register (23 upsets)
     - periphery, synthesized, trigger state triplicated
     - Verilator
     - pass, every copy repaired at the next edge
     - 1069 build, 1213 run
   * - upset, two copies of LATENCY
     - periphery, synthesized, trigger state triplicated
     - Verilator
     - change seen (24 errors)
     - 496
   * - upset, two copies of a tag state
     - periphery, synthesized, trigger state triplicated
     - Verilator
     - change seen (2 errors)
     - 535
   * - upset, two copies of a BCID counter bit
     - periphery, synthesized, trigger state triplicated
     - Verilator
     - change seen (16 errors)
     - 455
   * - upset, two copies of the tag of a queued read
     - periphery, synthesized, trigger state triplicated
     - Verilator
     - change seen (4 errors)
     - 352
   * - upset, two copies of a tag start time bit
     - periphery, synthesized, trigger state triplicated
     - Verilator
     - change seen (3 errors)
     - 452
   * - ``e2e_low_rate_4_lanes``
     - periphery, routed
     - the simulator
     - pass
     - 32 build, 5 run
   * - upset, one copy of each site
     - periphery, routed
     - the simulator
     - crash
     - 29 build
   * - upset, one copy and both negative controls
     - RTL
     - the simulator
     - pass, change seen
     - 7 each
   * - upset, one copy of 14 registers
     - RTL
     - the simulator
     - pass on seeds 1 and 2, every copy repaired at the next edge
     - 46 build
   * - upset, two copies of a timestamp bit
     - RTL
     - the simulator
     - change seen (2 errors)
     - under 10
   * - ``e2e_low_rate_4_lanes``
     - periphery with ``jr_bx_timer`` and ``jr_cal``, synthesized
     - the simulator
     - pass
     - 20 build, 3 run
   * - upset, one copy of 14 registers
     - periphery with ``jr_bx_timer`` and ``jr_cal``, synthesized
     - Verilator
     - pass, every copy repaired at the next edge
     - 460 build, 570 run
   * - upset, two copies of LATENCY
     - periphery with ``jr_bx_timer`` and ``jr_cal``, synthesized
     - Verilator
     - change seen (24 errors)
     - 268
   * - upset, two copies of a tag state
     - periphery with ``jr_bx_timer`` and ``jr_cal``, synthesized
     - Verilator
     - change seen (2 errors)
     - 298
   * - upset, two copies of a timestamp bit
     - periphery with ``jr_bx_timer`` and ``jr_cal``, synthesized
     - Verilator
     - change seen (2 errors)
     - 184

The mutated netlist of the third row reported unknown bits on lane 0 in every cycle after reset, while the lanes still sent zeros in reset.
The runs with the trigger state triplicated found 22 triplicated registers in the three netlists, 18 of them in ``jr_trig``.
The one-copy run and the three trigger negative controls come from ``make netlist-upset-build`` and then ``make netlist-upset-single netlist-upset-double-bcid netlist-upset-double-queue netlist-upset-double-start`` on the final RTL.
The two older negative controls (LATENCY and tag state) come from ``make netlist-upset`` on the RTL just before the scan group of the tag timeout was held one-hot, a change that leaves every triplicated register as it was, and that run also passed the other four rows (1,605 s for one copy of every site, 533 s, 582 s and 676 s for the trigger controls, with the same error counts).
The last seven rows come from ``make test TESTS=top/jr_top_upset``, the test program of that build run by hand with ``+upset_copies=2 +upset_site=timestamp`` and with ``+seed=2``, ``make netlist-flow`` and ``make netlist-upset`` after the command, timer and calibration state was triplicated, before the trigger sites joined the test, so their single-copy runs upset 14 registers: LATENCY, a tag state and the 12 command, timer and calibration sites.
In both timestamp controls the timestamp checker of every region fails at the next BC, because the broadcast timestamp jumps by 16, and the next event arrives without its four hits.
After the trigger sites joined the test, ``make netlist-upset`` on the synthesized periphery netlists built in 1,111 s, and the single-copy run of every site (35 registers and arrays repaired at the next edge, with every event and counter equal to the model) passed in 1,467 s.
The negative controls of LATENCY, a tag state, the BCID counter and a queued read saw the change (377 s, 410 s, 425 s and 441 s), and the tag start time and timestamp controls had not finished when these results were taken.
The routed netlists of ``make pnr`` predate the current ``jr_cfg`` and the voter in each copy, so the test found five triplicated registers in them instead of six.
