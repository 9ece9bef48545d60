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
     - the forced upsets with the periphery netlists, one copy and the two negative controls
   * - ``netlist-upset-rtl``
     - the same forced upsets on the RTL
   * - ``netlist-synth``
     - synthesis of ``jr_cmd``, ``jr_trig`` and ``jr_cfg`` at the slice size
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
The harness tests therefore replace only the three periphery units that hold triplicated registers, ``jr_cmd``, ``jr_trig`` and ``jr_cfg``, by their netlists, in an otherwise RTL top.
The bound checkers of those three units are left out, as their signals no longer exist.

``tools/netlist.mk`` synthesizes the three units at the slice size with the script of ``make synth``, which also checks that every copy bit is a flip-flop of its own.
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
It finds every copy of a triplicated register through VPI, either the ``value_q`` register of a ``jr_tmr_copy`` or the flip-flop cell named ``value_q[bit]`` below a ``u_copy_a``, ``u_copy_b`` or ``u_copy_c`` scope.
It writes LATENCY = 200, runs triggers at one per 40 BCs with clusters at 50 kHz per pixel, and upsets two bits while the traffic runs.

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

An RTL copy takes the flipped value as a deposit.
A netlist flip-flop holds its state in a primitive that takes no deposit, so the test forces the data pin of that one cell to the inverse of its value over one clk_480 edge and releases it.
``dv/netlist/cells.vlt`` makes that pin forceable.
In the synthesized netlist each copy is a module of its own, and its input port keeps the force inside the copy.
After each upset the test checks that the flipped copies differ from the copy that was left alone, and one edge later that all three copies agree again.

These checks also guard the injection itself.
The routed netlist is flat, and there the data pins of the three copies of a bit share one net, which is the output of the shared voter and load multiplexer of ``jr_tmr_reg``.
In one build with ``NETLIST_STAGE=routed`` a force on that net flipped all three copies, and the test reported that the upset did not take.
Note that the shared net is also a real weakness: a transient on it at a clock edge corrupts every copy at once, and the vote cannot repair it.
A force on the inverted data net inside the cell (``int_fwire_d`` of the ASAP7 model) stays in that cell, and in one build it gave a clean upset of one copy and the test passed.
In three other builds on the routed netlist, and in one on the synthesized netlist, the simulator crashed at the first force, whether it acted on the data pin or on ``int_fwire_d``.
``netlist-test`` therefore runs the upsets on the synthesized netlist only, where the force on the data pin has never failed.

Each site is upset in the following two ways.

* One copy (``+upset_copies=1``): the copy must be repaired at the next edge, LATENCY must still read 200, and every event, hit and counter must match the model. The test passes with no error.
* Two copies (``+upset_copies=2``, with ``+upset_site=latency`` or ``+upset_site=tag_state``): the vote takes the flipped value into all three copies at the next edge. This is the negative control, which shows that the test can see a change. It passes only if the harness reports errors.

Results
-------

The runs below used seed 1 on a machine shared with other jobs, so the times are only a guide.
The last ``make netlist-test`` took 5 minutes, of which the three upset runs took most, two of them at a time.

.. list-table::
   :header-rows: 1
   :widths: 36 30 16 18

   * - run
     - netlist
     - result
     - time (s)
   * - reset from X
     - slice, 669,114 cells, queue RAM as macro
     - pass
     - 30
   * - reset from X
     - slice of ``make synth``, 676,515 cells, queue RAM as black box
     - pass
     - 24
   * - reset from X, one scrambler flip-flop without its set
     - slice of ``make synth``, one pin tied off
     - fail, as it must
     - 23
   * - ``e2e_low_rate_4_lanes``
     - periphery, synthesized
     - pass
     - 36 build, 6 run
   * - upset, one copy of each site
     - periphery, synthesized
     - pass
     - 29 build, 143 run
   * - upset, two copies of LATENCY
     - periphery, synthesized
     - change seen (24 errors)
     - 102
   * - upset, two copies of a tag state
     - periphery, synthesized
     - change seen (2 errors)
     - 65
   * - ``e2e_low_rate_4_lanes``
     - periphery, routed
     - pass
     - 32 build, 5 run
   * - upset, one copy of each site
     - periphery, routed
     - simulator crash
     - 29 build
   * - upset, one copy and both negative controls
     - RTL
     - pass, change seen
     - 7 each

The mutated netlist of the third row reported unknown bits on lane 0 in every cycle after reset, while the lanes still sent zeros in reset.
The routed netlists of ``make pnr`` predate the current ``jr_cfg``, so the test found five triplicated registers in them instead of six.
