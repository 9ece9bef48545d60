Implementation on ASAP7
=======================

Jigsaw-ROC is synthesized and laid out on ASAP7 with two clocks, ``clk_480_i`` at 2,083.333 ps and ``clk_bx_i`` at 25,000 ps, phase aligned.
Crossings between them are timed as synchronous paths, so a path launched on clk_480 and captured on clk_bx has one clk_480 period unless the constraints state a reason for more.
Times below are in picoseconds and areas in square micrometres.
The tools and their settings are described in ``tools/README.rst``, and every figure on this page comes from the make target named with its table.

Constraints
-----------

Three SDC files in ``syn/`` hold the constraints, and layout reads the same file as synthesis.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - file
     - used for
   * - ``jr_top.sdc``
     - ``jr_top`` at any size. Periphery pins and ``pix_disc_i`` are timed against clk_480 with 600 ps maximum and 100 ps minimum delay outside the chip, ``pix_trim_o`` and ``pix_inj_en_o`` against clk_bx with 5,000 ps. The reset pins are asynchronous (below).
   * - ``jr_periph.sdc``
     - Each periphery unit alone. Every unit port gets the chip pin budget on clk_480 (600 ps and 100 ps).
   * - ``jr_matrix.sdc``
     - ``jr_pix_region`` and ``jr_core_col``. Ports that the periphery drives or samples on clk_480 get 600 ps, ports that stay inside a column get 10,000 ps on clk_bx, and ``rst_bx_ni`` gets 600 ps on clk_bx because it also clears the clk_480 samplers.

Setup uncertainty is 50 ps and hold uncertainty 20 ps on both clocks, and nets are limited to a fan-out of 16.
The timing exceptions are multicycle paths and one false path, each with its reason in the SDC:

* 12 clk_480 cycles for setup (11 for hold) from the matrix configuration copy of ``jr_cfg`` (``u_matrix``) and from the pixel configuration drive registers of ``jr_cfg_pixcfg`` (``pixcfg_col_shift_q``, ``pixcfg_col_data_q``, ``pixcfg_col_recirculate_q``) to clk_bx. These registers load only in the last clk_480 cycle of a BC, so they change with a clk_bx edge and hold for the whole BC in which the matrix uses them. The bound checker of ``jr_cfg`` asserts that load phase. They are cleared by the clk_bx flop ``rst_cfg_bx_n`` of ``jr_top`` rather than by ``rst_480_ni``, so a periphery reset also changes them with a clk_bx edge, and the top-level checker asserts that they change at no other time outside a matrix reset.
* 11 clk_480 cycles for setup (10 for hold) from clk_bx to the chain readback register ``read_data_q`` of ``jr_cfg_pixcfg``, which captures the chain tails at the end of phase 10, and the same budget on the tail ports of the matrix and periphery constraints.

The false path covers the reset pins.
``rst_bx_ni`` and ``rst_480_ni`` may change in any clk_480 cycle of a BC (interface specification, section Clocks and resets), so no delay window against either clock covers them.
Each reaches only the clear pins of the reset synchronizers of ``jr_top`` (``u_rst_bx_sync``, ``u_rst_480_sync``, ``u_rst_480_timer_sync`` and, through the joint reset, ``u_rst_joint_sync``), which release the reset on their own clock, so the paths from the two pins to those registers are false.
The synchronizer outputs are timed as data wherever they arrive: each unit and matrix block takes its reset port as a synchronized input, on clk_480 for the periphery units and on clk_bx with 600 ps for the matrix blocks.
Synthesis still takes every asynchronous clear pin as a false path and the reset nets as ideal (``tools/README.rst``), so reset timing is checked in layout only.
Before this, the constraints took ``rst_bx_ni`` as changing 100 to 5,000 ps after a clk_bx edge and ``rst_480_ni`` 100 to 600 ps after a clk_480 edge, which covered neither a change later in a BC nor, for the joint reset, a change of one pin timed against the other clock.

Streaming mode made the matrix copy take its latency from ``jr_trig``, which latches it at mode entry, but the copy still loads only in the last clk_480 cycle of a BC, so the reason holds.
Time of arrival added the ToA enable bit of TOT_CTRL to the matrix copy, where it loads with the other fields under the same enable, so the reason holds for it as well.
If that RTL changes again, the exceptions must be removed or their reasons checked again.

Synthesis
---------

``make synth`` synthesizes every periphery unit at full-chip size (50 core columns), the matrix blocks, the 2 x 8 layout slice as a whole, and the full chip from abstracts.
It uses the RVT cells of the slow corner (SS, 0.63 V, 100 C).
The slack columns give the worst setup slack to registers of each capturing clock, with ideal clocks and wires estimated by fan-out, before any layout repair.
In the column and chip runs the input pins of the region and column abstracts are counted under both clocks, so both columns show the same path.

The table comes from one ``make synth SYNTH_JOBS=1 SYNTH_THREADS=2`` on commit 9fddf60, the RTL with time of arrival, one run at a time with two threads each, on a loaded machine.
Each time is that of the synthesis step alone.
That call kept the timing abstracts of the region and the 96-row column, because their netlists were unchanged.
They had been written by an earlier ``make synth-chip SYNTH_THREADS=2``, started on commit ddd1e57, whose matrix RTL is the same as that of 9fddf60.
In that call ``make abstract-region`` took 24 s and ``make abstract-col96`` 873 s, and its chip run, which read the RTL of 9fddf60, gave the figures of the table apart from its time.
The synthesized RTL of commit b6ac090 differs from that of 9fddf60 only in the formatting of the encoder sources (whitespace).
``make synth-jr_enc synth-jr_evb`` and ``make synth-slice synth-chip SYNTH_THREADS=2`` on b6ac090 wrote netlists identical to those of the table, with the same figures and copy checks, and so did ``make pnr-synth-jr_enc pnr-synth-jr_evb`` for the netlists that layout starts from, so the figures on this page hold for b6ac090 too.
The synthesized RTL of commit 1905d40 is that of b6ac090.

The reset pins then became a false path up to their synchronizers (commit 4c93f21, `Constraints`_), which changes ``jr_top.sdc`` only.
``make synth-slice synth-chip SYNTH_JOBS=1 SYNTH_THREADS=3`` ran again on that commit, whose synthesized RTL is that of 1905d40, on a machine loaded to an average of about 25, and the slice and chip rows below come from that run.
``make synth-chip`` first synthesized the region and the 96-row column again, which gave their rows unchanged, and wrote both abstracts anew in an empty build folder (44 s and 684 s).
The other runs read ``jr_periph.sdc`` and ``jr_matrix.sdc``, which did not change, so they were not run again, ``jr_evb`` and ``jr_enc`` among them.
The slice and chip netlists differ from those of the earlier run, with the same register counts.
The SDC is the only input that changed besides the thread count, which by the synthesis tool's own account does not change its netlist, and no run with the old SDC at three threads was made to confirm it.
Before the change the slice had 241 ps on clk_480 with 1,097,269 cells, and the chip 82 ps with 324,702 cells.

=============== ================= ===================== ========= ========= ========== ======= ====== ===== ====== ========
run             module            size                  cells     registers area       clk_480 clk_bx ports copies time (s)
=============== ================= ===================== ========= ========= ========== ======= ====== ===== ====== ========
``jr_bx_timer`` ``jr_bx_timer``   unit                  277       55        41         1395    24816  1236  pass   0
``jr_cmd``      ``jr_cmd``        unit                  2,583     454       372        762     -      1076  pass   0
``jr_trig``     ``jr_trig``       unit                  105,731   19,233    16,003     94      -      228   pass   16
``jr_cfg``      ``jr_cfg``        50 columns            5,034     963       748        565     -      454   pass   1
``jr_cal``      ``jr_cal``        unit                  1,207     211       177        623     -      623   pass   1
``jr_evb``      ``jr_evb``        50 columns            130,747   31,668    18,720     41      -      195   none   40
``jr_enc``      ``jr_enc``        unit                  12,031    2,412     1,698      464     -      629   none   5
``jr_out``      ``jr_out``        unit                  7,514     1,906     1,437      186     -      104   none   2
``jr_mon``      ``jr_mon``        50 columns            71,655    18,175    10,527     205     -      297   none   11
``region``      ``jr_pix_region`` block                 27,059    3,878     3,736      1397    1886   61    none   44
``col8``        ``jr_core_col``   8 region rows         3,544     976       60,357     1396    1013   1013  none   2
``col16``       ``jr_core_col``   16 region rows        4,796     1,009     120,308    1396    1007   1007  none   2
``col96``       ``jr_core_col``   96 region rows        23,701    3,850     720,956    1396    1007   1007  none   13
``slice``       ``jr_top``        2 x 8, flat           1,096,648 155,053   148,024    181     1513   1229  pass   1200
``chip``        ``jr_top``        50 x 96, on abstracts 325,683   72,673    36,095,664 88      1396   1229  pass   303
=============== ================= ===================== ========= ========= ========== ======= ====== ===== ====== ========

Area counts the cells of the run, and in the column and chip runs also the area of the abstracts that they hold.
The copies column gives the result of the triplication check, or ``none`` where the run holds no triplicated register.

The full chip cannot be synthesized flat in 24 GiB, so it is built in three levels.
``jr_pix_region`` is synthesized alone, and its timing abstract (a Liberty model written by the layout tool) stands for each region in ``jr_core_col`` at 96 region rows.
The abstract of that column then stands for each of the 50 columns in ``jr_top`` at 50 x 96, with the whole periphery synthesized in place.
The cell and register counts of the full chip are those of the chip top plus 50 times those of the column, each column counted with 192 times those of the region.

============================= ========= =========== ==============
level                         instances cells each  registers each
============================= ========= =========== ==============
``jr_top`` with the periphery 1         324,652     72,673
``jr_core_col`` logic         50        23,509      3,850
``jr_pix_region``             9,600     27,059      3,878
full chip                     1         261,266,502 37,493,973
============================= ========= =========== ==============

Synthesis with cluster compression
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Cluster compression adds the cluster stage of the encoder (``jr_enc_cluster`` and its modules) and changes ``jr_enc``, ``jr_evb``, ``jr_mon``, ``jr_out``, ``jr_top`` and ``jr_cfg``, whose global registers now hold the cluster bit of ENC_CTRL.
The rows below come from commit 48480e5, which holds the shortened code stages of the cluster stage, each from the make target named in its row, with two threads, on a machine shared with other builds and simulations.
``make synth-chip`` synthesized the region and the 96-row column again in an empty build folder, which gave their rows of the table above unchanged, and wrote both abstracts anew (91 s and 622 s).
The RTL of ``jr_bx_timer``, ``jr_cmd``, ``jr_trig``, ``jr_cal`` and the matrix blocks did not change, so their runs were not made again.

=============== ===================== ========= ========= ========== ======= ====== ===== ====== ========
run             target                cells     registers area       clk_480 clk_bx ports copies time (s)
=============== ===================== ========= ========= ========== ======= ====== ===== ====== ========
``jr_cfg``      ``make synth-jr_cfg`` 5,045     966       750        543     -      459   pass   1
``jr_evb``      ``make synth-jr_evb`` 211,000   40,693    28,637     -38     -      257   none   37
``jr_enc``      ``make synth-jr_enc`` 94,836    11,390    11,996     14      -      384   none   19
``jr_out``      ``make synth-jr_out`` 7,492     1,906     1,436      62      -      62    none   1
``jr_mon``      ``make synth-jr_mon`` 72,643    18,520    10,749     185     -      272   none   7
``slice``       ``make synth-slice``  1,177,615 164,273   158,377    -22     1516   1229  pass   350
``chip``        ``make synth-chip``   411,737   82,002    36,106,330 -292    1396   1229  pass   452
=============== ===================== ========= ========= ========== ======= ====== ===== ====== ========

The cluster stage makes the encoder eight times larger (12,031 cells before it).
Counted as above, the full chip now holds 261,353,537 cells and 37,503,302 registers.

Three runs miss setup on clk_480, all in the encoder, and the clock stays at 2,083 ps.
``jr_evb`` at 50 columns misses by 38 ps, from the run update of the cluster stage to the code of its third own run (``u_enc.u_cluster.u_runs.update_q[1187]`` to ``u_enc.u_cluster.u_slots.high_q[224]``), and four endpoints of that code are negative.
The path fans the run update out through inverters and gates of fan-out 10 to 16, chooses the row reference by the runs sent below, and subtracts it from the start row of the run in a chain of five full adders.
The flat slice misses by 22 ps in the same stage (``update_q[1038]`` to ``high_q[151]``), with three endpoints negative.
``jr_enc`` alone meets on the same kind of path with 14 ps (``update_q[1188]`` to ``high_q[279]``), so the margin of that stage is small wherever it is synthesized.
The chip misses by 292 ps, from the valid flag of the payload packer to its item register (``u_evb.u_enc.u_pack.pack_valid_q`` to ``u_evb.u_enc.u_pack.pack_item_q[886]``), and all 20 worst endpoints lie in that register, the 20th with -270 ps.
The flag reaches the select of every item bit through 25 cells, most of them inverters and gates with a fan-out of 13 to 19.
The estimate of the layout that synthesis gives for the chip (249 ps to spare) names the counter update of ``jr_mon`` and not this path, so only the timing of the written netlist shows the miss.
Both paths lie in the RTL of the encoder, and no constraint was changed for them.

The encoder RTL was then changed for both paths, with no constraint changed: the runs that a record ends are found in the cycle of the run update, so the second code stage only codes them, the packer decides the move of the code stages a cycle ahead into two registers, so the enable of the item register and of every code stage starts at a flop, and the lengths of items and pixel-column pairs are summed in their own adder trees in the fourth code stage.
On that RTL ``make synth-jr_evb`` meets clk_480 with 70 ps, its worst path in the item length sum of the cluster stage, and ``make synth-jr_enc`` with 77 ps.
``make synth-chip`` and ``make synth-slice`` were not run on it, and the layouts and equivalence proofs above are of the RTL before these changes.

Failing paths
~~~~~~~~~~~~~

Every run of the first table, on the RTL before cluster compression, meets setup at the slow corner.
In the slice the worst clk_480 path, at 181 ps, runs from the scan group of the tag timeout of ``jr_trig`` to its tag age subtraction (``u_trig.u_table.scan_select_q[6]`` to ``u_trig.u_table.age_q[135]``), and the next, at 213 ps, from the lane cursor of the output scheduler of ``jr_out`` to the count of the service FIFO of ``jr_cfg`` (``u_out.u_sched.cursor_q[0]`` to ``u_cfg.u_svc_fifo.count_q[1]``).
In the chip the worst, at 88 ps, runs inside the counter update of ``jr_mon`` (``u_mon.u_counters.g_bank[1].update_old_s1_q[96]`` to ``update_word_s2_q[127]``), and all 20 worst clk_480 endpoints that ``make synth-chip`` reports lie in that update, the 20th with 148 ps.
Before the reset pins became a false path, the slice had its worst path, at 241 ps, in the same counter update, with the tag age subtraction of ``jr_trig`` next at 245 ps, and the chip its worst, at 82 ps, from the record kind of the payload packer of ``jr_enc`` into its accumulator (``u_evb.u_enc.u_pack.pack_kind_q[1]`` to ``u_evb.u_enc.u_pack.acc_q[100]``), with all 20 worst endpoints in that accumulator.
In ``jr_enc`` alone the worst path, at 464 ps, runs from the read pointer of the input FIFO to the region code of the first coding stage (``u_in_fifo.read_pointer_q`` to ``u_code.region_code_s1[14]``), and no path into the accumulator is among the 20 worst endpoints, the 20th of which has 547 ps.
The margin of the packer therefore depends on how synthesis structures the whole chip.
In ``jr_evb`` alone, at 50 columns, the worst path, at 41 ps, runs from the read pointer of the beat FIFO of column 0 to the count of the beat FIFO of column 22 (``g_column[0].u_col_fifo.read_pointer_q[2]`` to ``g_column[22].u_col_fifo.count_q[3]``).
None of the 20 worst clk_480 endpoints of the chip lies in that FIFO count.
The region meets its port path from the read tag through the choice of its oldest entry to the beat with 61 ps in synthesis, and the worst setup path of its layout ends at the same beat outputs, with 446 ps at WC.

Before time of arrival, on the RTL with streaming mode, the worst paths had 94 ps in the slice (from the BC counter of ``jr_trig`` to its tag age subtraction), 64 ps in the chip (in the counter update of ``jr_mon``, with 50 ps to 122 ps in three runs whose RTL differed only in ``jr_trig``), 179 ps in ``jr_evb`` and 140 ps in ``jr_enc``.

Earlier misses were closed in the RTL:

* The matrix configuration crossed from clk_480 to clk_bx in one clk_480 period (region -346 ps, slice -549 ps). ``jr_cfg`` now drives the matrix from a triplicated copy that loads only in the last clk_480 cycle of a BC, under the multicycle exception above.
* The pixel configuration step register of each column drove the clock-gate enables of its 192 regions and its own enable loop (-1,264 ps on the chip). Hold registers now keep the loop, and drive registers, reloaded every cycle from the hold value, drive the columns.
* ``jr_mon`` missed by 56 ps from the phase decode to the shared counter read port. The register slot, the word slot and the pass cycles are now decoded a cycle ahead into registers.
* ``jr_trig`` missed by 41 ps from ``bx_phase_i`` to the tag age subtraction, and the slice by 11 ps from the scan group register to the same subtraction. The scan group is now decoded a cycle ahead and held one-hot.
* ``jr_trig`` missed by 148 ps from ``bx_phase_i`` through the frame decision of its stream to the 64 tag start times (``make synth-jr_trig``, after the read queue changes, which touch none of that path; the same path had 178 ps and 26 ps in earlier runs). The stream now decodes its decision and tag phases a cycle ahead into a triplicated register.
* The chip missed by 74 ps from the fill count of the payload packer of ``jr_enc`` into its accumulator. The packer now holds the word offset of its fill one-hot, with one-hot selects for a two-step record shift.
* The slice missed by 5 ps from the word-completion flags of the payload packer of ``jr_enc`` (``u_evb.u_enc.u_pack.pack_completes_q[60]``) through the completion decode and the record shift select to the accumulator (``u_pack.acc_q[87]``), where the chip met with 57 ps and ``jr_enc`` alone with 80 ps. The packer now registers its word-completion flag, decoded a cycle ahead from the fill and the record that it will hold next, so the flag reaches the accumulator from a flip-flop. The encoder keeps its latency and every output cycle.
* The chip missed by 171 ps from the lane cursor of the output scheduler of ``jr_out`` through the ready of the monitor word to the counter read of the monitor word sequencer of ``jr_mon``. The sequencer now reads the next word in every read slot and settles a load in the cycle after its slot, so the ready reaches only two flip-flops.

Triplicated registers
---------------------

``make synth`` checks that every bit of the three copies of each ``jr_tmr_reg`` remains a flip-flop of its own, first in the register record of synthesis and then by name in the written netlist.
``make pnr`` repeats the netlist check on the routed netlist of each block that holds copies.
The check also fails when a register listed for the top in ``syn/tmr_required.txt`` is not a ``jr_tmr_reg`` of the source, so a register that loses its triplication in the RTL is caught as well.
The list holds every triplicated register of the design: the 26 registers and arrays of ``jr_trig`` and the 2, 8, 2 and 4 registers of ``jr_bx_timer``, ``jr_cmd``, ``jr_cfg`` and ``jr_cal``, each for the unit alone and inside ``jr_top``.
So every one of the 42 instances of the slice and the chip is required.

The synthesis rows come from the ``make synth`` of the synthesis table, and the routed rows from the ``make pnr`` calls of the layout table.
The matrix copy and the global registers of ``jr_cfg`` each hold the ToA enable bit of TOT_CTRL, so ``jr_cfg``, the slice and the chip count 6 copy bits more than before time of arrival.
Copy bits count each bit once in each of its three copies.
With cluster compression the global registers of ``jr_cfg`` also hold the cluster bit of ENC_CTRL, so ``make synth-jr_cfg``, ``make synth-slice`` and ``make synth-chip`` on commit 48480e5 found 489, 19,722 and 19,722 copy bits, all of them as flip-flops of their own, with the same 2, 42 and 42 instances required.
The routed ``jr_cfg`` of the same commit (``make pnr``, below) kept all 489.

====================== ==================== ========= ======== ========= ================ ======
run                    target               instances required copy bits flip-flops found result
====================== ==================== ========= ======== ========= ================ ======
``jr_bx_timer``        ``make synth``       2         2        48        48               pass
``jr_cmd``             ``make synth``       8         8        363       363              pass
``jr_trig``            ``make synth``       26        26       18,633    18,633           pass
``jr_cfg``             ``make synth``       2         2        486       486              pass
``jr_cal``             ``make synth``       4         4        189       189              pass
``slice``              ``make synth``       42        42       19,719    19,719           pass
``chip``               ``make synth``       42        42       19,719    19,719           pass
``jr_bx_timer`` routed ``make pnr``         2         2        48        48               pass
``jr_cmd`` routed      ``make pnr``         8         8        363       363              pass
``jr_trig`` routed     ``make pnr``         26        26       18,633    18,633           pass
``jr_cfg`` routed      ``make pnr``         2         2        486       486              pass
``jr_cal`` routed      ``make pnr``         4         4        189       189              pass
====================== ==================== ========= ======== ========= ================ ======

The check fails when a copy flip-flop is missing.
On the RTL with time of arrival, the routed ``jr_cfg`` netlist with the flip-flop of ``u_global.u_copy_c`` bit 5 deleted failed it with that bit named (485 of 486 copy bits found), and the synthesized ``jr_cfg`` netlist checked against a record of the source without ``u_matrix`` failed the required list with that register named.
A copy of a one-bit register has a flip-flop named ``value_q`` with no index, which the check takes as bit 0.
On earlier RTL a ``jr_cal`` netlist without the flip-flop of its one-bit copies failed it with the six copies of ``u_busy`` and ``u_strobe`` named, and on the slice netlist a copy of the list in which ``u_cmd.u_decode.u_hold_valid`` was misspelt failed it with the misspelt name.

Layout
------

``make pnr`` lays out the 2 x 8 slice unit by unit, from netlists synthesized at the size each unit has in the slice, with the stock OpenROAD-flow-scripts, ``syn/config.mk`` and the SDC files above.
The slice as a whole holds 1,177,615 cells with cluster compression (``make synth-slice``), far beyond the 40,000 cells up to which a block is laid out whole.
``jr_core_col`` is laid out at 8 region rows, with its 16 regions as macros taken from the ``jr_pix_region`` layout (`Core column`_).
``jr_enc`` is laid out alone and also as part of ``jr_evb``, which holds it.
Each block goes to ``finish``: routed, filled and merged to GDS.
The routed netlist is then checked for its triplicated registers and proved equal to the RTL of the block at the same size.
Setup (``max``) and hold (``min``) slack are the worst over all path groups, recovery and removal included, after extraction, at the WC corner (SS, 0.63 V, 100 C) and the BC corner (FF, 0.77 V, 25 C).
The report step of the flow stops with an error where a report of a corner and check has no path group, a line that it cannot read, or other path groups than the same check at the other corner, and ``make pnr`` fails a block that lacks any figure of the table.
After the blocks, ``make pnr`` times the assembled slice from the routed blocks (`Assembled slice`_), and its two rows close the table.

The block rows come from ``make pnr PNR_JOBS=2 SYNTH_THREADS=2 PNR_BLOCKS="jr_pix_region jr_core_col jr_bx_timer jr_trig jr_cal jr_evb jr_enc jr_out jr_mon"`` on commit 4938fe7, ``make pnr-jr_cmd SYNTH_THREADS=2`` on commit 11af379, which adds the change of the command sampler pick, and ``make pnr-jr_cfg SYNTH_THREADS=2`` on commit d021fd0, which adds the clk_bx clear of the matrix-facing registers of ``jr_cfg``.
The RTL of the other blocks is the same in all three commits.
``make pnr PNR_BLOCKS=jr_bx_timer SYNTH_THREADS=2`` on commit 0149af8 laid out ``jr_bx_timer`` again with the same figures, the slice rows come from ``make pnr-slice SYNTH_THREADS=2`` on commit 19ee1e2, whose RTL is that of d021fd0, on the layouts in place, and ``make pnr-table`` printed the table from the results in place.
Each time is that of the flow alone, or of the slice timing, on a machine shared with other builds and simulations.
Against the earlier layouts, ``jr_evb`` and ``jr_enc`` now hold the encoder timing changes made after cluster compression, ``jr_cmd`` the sampler change and ``jr_cfg`` the clear.

================= ======= ====== ======= ======== ======= ======== ======= ====== ====== =========== ========
block             cells   flops  area    WC setup WC hold BC setup BC hold faults copies equivalence time (s)
================= ======= ====== ======= ======== ======= ======== ======= ====== ====== =========== ========
``jr_pix_region`` 31,111  3,878  4,074   446      27      1144     11      0      -      proved      174
``jr_core_col``   29,762  976    134,376 338      39      921      9       0      -      proved      277
``jr_bx_timer``   379     55     49      1160     49      1303     11      0      pass   proved      53
``jr_cmd``        3,190   454    411     873      45      1271     10      0      pass   proved      57
``jr_trig``       129,969 19,233 17,422  558      47      1025     12      0      pass   proved      400
``jr_cfg``        5,129   874    710     496      36      667      16      0      pass   proved      72
``jr_cal``        1,479   211    197     751      44      1111     19      0      pass   proved      56
``jr_evb``        109,450 13,185 13,612  411      43      669      9       0      -      proved      474
``jr_enc``        103,305 11,621 12,673  552      54      700      13      0      -      proved      455
``jr_out``        8,575   1,906  1,537   85       31      474      14      0      -      proved      92
``jr_mon``        10,939  2,525  1,535   470      24      1050     10      0      -      proved      108
``slice``         328,783 -      -       203      39      1055     2       -      -      -           54
``slice_cross``   328,783 -      -       203      44      1055     2       -      -      -           54
================= ======= ====== ======= ======== ======= ======== ======= ====== ====== =========== ========

Every block routed with no faults, met setup and hold at both corners and was proved equal to its RTL, and every block that holds copies kept them.
The assembled slice meets setup and hold at both corners, with the top wiring taken as ideal (`Assembled slice`_).
``jr_trig``, ``jr_enc`` and ``jr_evb``, which holds the encoder, are laid out whole although they are past 40,000 cells, because they have no smaller size and the flow finishes each in under eight minutes.
The routed encoder meets setup at WC with 552 ps and the event builder with 411 ps, where their synthesis in the same calls gave 77 ps and 35 ps, because layout sizes and buffers the wide fan-outs of the cluster stage that synthesis leaves to estimates, so layout alone does not show the misses of the synthesis runs above.

The block queue of ``jr_out`` is one ``fakeregfile_128x64`` macro of 8.36 x 33.6 um with a halo of 2 um, whose 210 signal pins lie on M4 along one edge.
The output block is laid out at 35 % core utilization, in a die of 68.2 x 68.2 um, while the other periphery blocks take 50 %.
At 50 % the router left 333 faults on M4, M5 and V5 along the pin edge of the macro, and at 40 % six on M4 at its pins, where signal wires came too close to its ground pins, once cluster compression had changed the netlist.
Under the synthesis define ``JR_SYNTH_ASAP7`` the register file wrapper ``jr_ram_1r1w_sync`` takes its ASAP7 variant from ``rtl/lib/asap7``, which builds every array of more than 4,096 bits and at most 128 words from such macros, 64 bits wide each, and keeps smaller arrays in flops, so the 1-bit control array beside the payload stays in 128 flops.
Simulation keeps the flop model of the wrapper.
The macro is not characterized for a read of the word that is written in the same cycle, which the flop model returns as the old word, so you must not rely on that case in a unit that uses it.
The queue of ``jr_out`` never reads the place that it writes, because it pushes only when not full and pops only when not empty.
The macro has no GDS of its own in the platform, so the merged GDS leaves its area empty.

Core column
~~~~~~~~~~~

``jr_core_col`` is laid out with ``NUM_REGION_ROWS`` at 8, as in the slice, from ``syn/jr_matrix.sdc``.
Each of its 16 regions is a macro made from the routed ``jr_pix_region`` of the same ``make pnr``.
After that layout, the flow's abstract step writes a LEF view and one Liberty view for each corner from the routed region with its extracted parasitics, and the column is synthesized on the WC view and timed on both.
The region GDS is merged into the column GDS.
``make pnr-jr_core_col`` alone reuses a finished region layout in place, and writes the views again only when that layout is newer than them.

The region is routed on M2 to M5 only, with its power grid on M5 and a ring on M4 and M5, so that the column can route signals and run its M6 power straps over the regions.
Its M6 straps connect to the region M5 straps.
The region pins lie on M4 and M5 at its edges, where ``place_pins`` put them in the region layout.
Ten bits of the region beat are constant in the region netlist (tie cells), so its views give them no timing arc, and the layout tool warns of them (STA-9716).

The regions are placed by ``syn/place_regions.tcl`` in two columns of eight, region row 0 at the bottom, spread evenly over the core.
With a core utilization of 63 % and an aspect ratio of 3.5, the die is 252.2 x 862.6 um, and the channels are 21.1 um wide beside the regions and 14.5 um high between them.
Rows narrower than about 14 um beside a macro get no tap cells, so you should keep the side channels wider than that if you change the utilization.
The column logic and its buffers stand in the channels.
In the layout table the cells and area of ``jr_core_col`` include its 16 region macros, and its time excludes the region layout and the 89 s taken by its views.

===================================== ====================================
figure                                value
===================================== ====================================
region macros                         16 of 90.44 x 90.44 um, 130,867 um2
standard cells, without fill and taps 29,746 cells, 2,948 um2
repair buffers among them             26,058
flip-flops                            976
clock tree sinks of clk_bx            992 (976 flip-flops and 16 regions)
clock tree sinks of clk_480           16 (the regions)
===================================== ====================================

Most of the cells are buffers that the repair steps insert, 10,256 of them for hold (6,110 after clock tree synthesis and 4,146 after global routing).
The Liberty view of a region carries its own clock tree delay in the hold time of each input, while a column port has a minimum delay of only 100 ps, so most hold buffers sit on the region inputs.
Counted by the first load past the hold and repair buffers, 5,839 hold buffers sit on the pixel inputs of the regions, 566 on their configuration inputs and 44 on their reset inputs, 2,325 in front of column flip-flops and 1,482 in front of other column logic.

The worst setup path of clk_480 ends at ``rst_bx_ni`` of the regions (338 ps at WC), because the matrix reset has the 600 ps budget of the periphery inputs and also clears the region samplers.
The worst setup path of clk_bx ends at the first broadcast stage at the foot of the column (``u_bcast_foot.data_q``), which takes ``bcast_i`` from clk_480 (487 ps at WC).
The worst hold paths end at the broadcast pad registers of the first segment, with 39 ps at WC and 9 ps at BC.
The hold repair after clock tree synthesis stopped at its buffer limit with hold paths still open (RSZ-0508), and the repair after global routing inserted the rest.
The routed column meets hold at both corners.
The column holds no triplicated register, so it has no copy check.
Its only timing exceptions are the multicycle paths of ``jr_matrix.sdc`` on ``cfg_i``, ``cfg_col_pixcfg_i`` and ``col_cfg_tail_o``, with the reasons given above.
The routed netlist is proved equal to the column RTL at 8 region rows, with the 16 regions compared at their pins.

Assembled slice
~~~~~~~~~~~~~~~

``make pnr-slice`` times the 2 x 8 slice as it is assembled from the routed blocks, and ``make pnr`` runs it after the blocks.
A netlist of the logic of ``jr_top`` alone (the reset synchronizers, the release chain, the clear of ``jr_cfg`` and the report gate, 159 cells with 22 flip-flops) is synthesized at the slice size with every unit and both columns as black boxes.
The routed netlist of every block is linked under it: ``jr_core_col`` twice, with its regions from the Liberty views of each corner, ``jr_bx_timer``, ``jr_cmd``, ``jr_trig``, ``jr_cfg``, ``jr_cal``, ``jr_evb`` with the encoder, ``jr_out`` with its register file macro, and ``jr_mon``.
Each block reads its own extracted parasitics, and ``syn/jr_top.sdc`` is applied with propagated clocks, so the clock tree latency of every block counts.
``syn/time_slice.tcl`` then reports setup and hold at WC and BC over every path, over the paths that pass a block pin, and over three named groups of paths between blocks:

* the service handshake, whose ready ``out_cfg_svc_ready_o`` runs through ``jr_out`` from the service FIFO of ``jr_cfg`` and pops it,
* the matrix reset tree from its synchronizer in ``jr_top`` (``u_rst_bx_sync``) through ``rst_bx_ni`` of each column to the regions and column registers,
* the clear of the matrix-facing registers of ``jr_cfg`` from the clk_bx flop ``rst_cfg_bx_n`` of ``jr_top`` through ``rst_periph_bx_ni``, with its recovery and removal checks against clk_480.

Its reports go to ``build/synth/pnr/slice/reports``, with the ten worst paths of each group through a block pin in full in ``cross/``.
The step fails when a block has no finished layout, when the top does not link with the blocks, when a named path is not found, when a report cannot be read, and when a driver inside a block has loads in the same block but no parasitics.
On scratch copies, the parasitics of ``jr_out`` read for ``jr_mon`` stopped it at the first net of a ``jr_mon`` port, and those of ``jr_mon`` with 217 of its 11,291 internal nets removed stopped it with the first such driver named.

The wiring of the top is not laid out, and you should read the figures with that in mind:

* The wires between blocks and the top-level clock nets are taken as ideal. The clocks reach the clock pin of every block at the same time, so the skew between blocks is that of their own trees (clk_480 from 0 to 225 ps and clk_bx from 0 to 616 ps at WC), and the 22 flip-flops of the top have no clock tree.
* The net at a block pin keeps the wire capacitance of the driving block, without its resistance, and the wire inside the receiving block is not counted. In the routed blocks of the table that wire, from an input pin to its first cell, holds 0.34 fF at the median and at most 9.4 fF (``cmd_trig_bcr_i`` of ``jr_trig``).

================================================== ======== ======= ======== =======
paths                                              WC setup WC hold BC setup BC hold
================================================== ======== ======= ======== =======
every path                                         203      39      1055     2
paths through a block pin                          203      44      1055     2
service handshake, through ``out_cfg_svc_ready_o`` 713      296     1398     128
matrix reset, through ``rst_bx_ni`` of a column    803      370     1490     124
clear of ``jr_cfg``, through ``rst_periph_bx_ni``  1754     50      1911     2
================================================== ======== ======= ======== =======

The table comes from the slice timing of the layout table, which took 54 s.
``jr_top.sdc`` names each multicycle register of ``jr_cfg`` both as in the flat slice netlist (``u_cfg.u_matrix.u_copy_*/value_q*``) and through the block instance of the assembled slice (``u_cfg/u_matrix.u_copy_*/value_q*``), and the slice timing stops when neither form matches, because a lost exception would time the matrix copy to the regions in one clk_480 period.
In this run they selected 138 copy and step registers and 18 tail capture registers.
Before the second form was added, the path from the copy to ``cfg_i`` of the regions missed setup by 2,321 ps at WC and 24 ps at BC.

The worst setup path between blocks runs from the beat register of a column (``u_output.beat_q[34]``, launched on clk_bx through the 609 ps of the column clock tree) through the column FIFO write of ``jr_evb`` (``g_column[0].u_col_fifo.u_ram.memory_q[3][66]``), 203 ps at WC.
The worst hold, 2 ps at BC, is the removal check of the pixel configuration drive phase of ``jr_cfg`` (``u_pixcfg.drive_phase_q[1]``) against the clear from ``rst_cfg_bx_n``, and the next, 3 ps, that of the clk_bx reset synchronizer of ``jr_bx_timer`` against the reset from ``u_rst_480_timer_sync``.
Both start at a flip-flop of the top, which has no clock tree, and end in a block whose clock tree adds 12 to 45 ps, so a top clock tree will change them.
The service handshake meets with 713 ps at WC, its worst path running from a global register of ``jr_cfg`` through the ready of ``jr_out`` to the FIFO count, and the matrix reset reaches the regions with 803 ps at WC.

Equivalence
-----------

``make equiv`` proves the synthesized netlists of ``jr_cmd``, ``jr_trig``, ``jr_evb``, ``jr_enc``, ``jr_out`` and ``jr_mon`` at full size equal to their RTL, and ``make pnr`` proves the routed netlist of each block at its slice size.
The register file macro of ``jr_out`` is compared at its pins.

Every unit is proved with the strict setting, in which the netlist must match every value of an x of the RTL.
``jr_mon`` and ``jr_trig`` index arrays whose depth is not a power of two (the 7-word banks of the fill histogram and the 80 places of the trigger read queue), and an earlier RTL read x past their end, which the strict setting could not prove within its budget.
Both now keep every read in range by construction: the register read of the histogram takes word 0 for a bin past the last word of a bank, and the read queue reads and writes its places through a comparison with each place number.

===================================== ============== ================================= ========
netlist                               target         result                            time (s)
===================================== ============== ================================= ========
``jr_cmd``, synthesized at full size  ``make equiv`` proved equal                      3
``jr_trig``, synthesized at full size ``make equiv`` proved equal                      66
``jr_evb``, synthesized at full size  ``make equiv`` proved equal                      59
``jr_enc``, synthesized at full size  ``make equiv`` proved equal                      7
``jr_out``, synthesized at full size  ``make equiv`` proved equal, 1 macro at its pins 4
``jr_mon``, synthesized at full size  ``make equiv`` proved equal                      43
routed blocks of the slice            ``make pnr``   see the layout table
===================================== ============== ================================= ========

The table comes from one ``make equiv SYNTH_THREADS=2`` on commit 2771ee8, whose RTL is that of 9fddf60, which synthesized each unit again with its stages and then ran the proof, one unit at a time.
Each time is that of the proof alone, on a machine shared with other builds.
``jr_evb``, which holds the encoder, and ``jr_enc`` joined the list of ``make equiv`` with time of arrival, and an earlier ``make equiv EQ_UNITS="jr_enc jr_evb"`` on the same RTL proved them in 9 s and 96 s.
Copies of the routed ``jr_pix_region``, ``jr_core_col``, ``jr_evb``, ``jr_enc`` and ``jr_cfg`` netlists of the layout table with their first ``AND2x2`` cell changed to ``OR2x2`` each ended with a difference, after 7 s, 4 s, 9 s, 12 s and 3 s.
On the RTL with streaming mode, such copies of the routed ``jr_mon`` and ``jr_trig`` netlists did so after 9 s and 140 s.

With cluster compression, ``make equiv EQ_UNITS="jr_enc jr_evb jr_mon" SYNTH_THREADS=2`` on commit 48480e5 synthesized the three units again at full size with their stages and proved each equal to its RTL: ``jr_enc`` (94,836 cells) in 52 s, ``jr_evb`` (211,000 cells) in 122 s and ``jr_mon`` in 35 s, each time that of the proof alone.
The routed netlists of the layout table were proved by ``make pnr``, ``jr_enc`` in about 110 s, ``jr_evb`` in about 40 s and ``jr_mon``, ``jr_cfg`` and ``jr_out`` in seconds.
No faulted copy of these netlists was run.

What was not run
----------------

==================================================== ==================================================================================================================
item                                                 reason
==================================================== ==================================================================================================================
Layout of the whole slice                            It holds 1,177,615 cells, far beyond a block laid out whole here. It is timed from the routed blocks instead.
Top wiring and clock tree of the slice               Not laid out. ``make pnr-slice`` takes the top wires and clock nets as ideal (`Assembled slice`_).
Flat synthesis of the full chip                      Some 261 million cells do not fit in 24 GiB, so the chip is built on abstracts.
Hold in synthesis                                    Synthesis times setup only. Hold is taken from layout.
DRC of the merged GDS                                The platform has no sign-off deck beyond the router, whose fault count is given.
Upsets on the routed netlists                        The simulator crashed when forcing a routed copy flip-flop; ``make netlist-test`` forces them on the synthesized netlists (``doc/gate_level.rst``).
Faulted netlists of every block                      A changed cell and a deleted copy flip-flop were run on this RTL for the blocks named above only.
Upset tests on the RTL with time of arrival          The upset build of ``make netlist-test`` was left out for lack of memory on a machine shared with other builds, so ``doc/gate_level.rst`` gives its results on the RTL with streaming mode.
Timing closure with cluster compression              ``jr_evb``, the slice and the chip miss setup in the encoder, and the fix belongs to its RTL.
A whole ``make synth`` with cluster compression      Only the runs of the units whose RTL changed, the slice and the chip were made, each by its own target.
Faulted netlists with cluster compression            No copy of the new encoder, event builder or monitor netlists with a changed cell was run.
==================================================== ==================================================================================================================
