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
Synthesis still takes every asynchronous clear pin as a false path and the reset nets as ideal (``tools/README.rst``), so its own report gives no reset timing, which layout checks, and the recovery of the clear of ``jr_cfg`` on the synthesized slice is reported by the script of ``tools/README.rst`` (`Synthesis`_).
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

The table comes from one ``make synth SYNTH_JOBS=2 SYNTH_THREADS=2`` on commit c3bccc7, which holds the final encoder RTL with cluster compression, the moves of the command sample pick and the periphery reset of the matrix-facing registers of ``jr_cfg``.
It ran two runs at a time with two threads each, on a machine shared with other builds, and each time is that of the synthesis step alone.
That call kept the timing abstracts of the region and the 96-row column, because their netlists were unchanged.
They had been written in an empty build folder on commit 4938fe7, whose matrix RTL is the same, by ``make -k -j 2 SYNTH_JOBS=2 SYNTH_THREADS=2 abstract-col96``, called together with the other unit and column runs, which wrote the region abstract in 37 s and the column abstract in 497 s.

=============== ================= ===================== ========= ========= ========== ======= ====== ===== ====== ========
run             module            size                  cells     registers area       clk_480 clk_bx ports copies time (s)
=============== ================= ===================== ========= ========= ========== ======= ====== ===== ====== ========
``jr_bx_timer`` ``jr_bx_timer``   unit                  277       55        41         1395    24816  1236  pass   1
``jr_cmd``      ``jr_cmd``        unit                  2,600     454       373        697     -      1076  pass   1
``jr_trig``     ``jr_trig``       unit                  105,731   19,233    16,003     94      -      228   pass   24
``jr_cfg``      ``jr_cfg``        50 columns            5,050     970       752        543     -      459   pass   1
``jr_cal``      ``jr_cal``        unit                  1,207     211       177        623     -      623   pass   1
``jr_evb``      ``jr_evb``        50 columns            214,728   40,880    29,051     70      -      280   none   57
``jr_enc``      ``jr_enc``        unit                  96,820    11,621    12,288     77      -      375   none   63
``jr_out``      ``jr_out``        unit                  7,492     1,906     1,436      62      -      62    none   2
``jr_mon``      ``jr_mon``        50 columns            72,643    18,520    10,749     185     -      272   none   16
``region``      ``jr_pix_region`` block                 27,059    3,878     3,736      1397    1886   61    none   25
``col8``        ``jr_core_col``   8 region rows         3,544     976       60,357     1396    1013   1013  none   2
``col16``       ``jr_core_col``   16 region rows        4,796     1,009     120,308    1396    1007   1007  none   5
``col96``       ``jr_core_col``   96 region rows        23,701    3,850     720,956    1396    1007   1007  none   23
``slice``       ``jr_top``        2 x 8, flat           1,181,204 164,501   158,618    88      1519   1229  pass   758
``chip``        ``jr_top``        50 x 96, on abstracts 412,722   82,238    36,106,601 -174    1396   1229  pass   499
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
``jr_top`` with the periphery 1         412,672     82,238
``jr_core_col`` logic         50        23,509      3,850
``jr_pix_region``             9,600     27,059      3,878
full chip                     1         261,354,522 37,503,538
============================= ========= =========== ==============

Worst paths
~~~~~~~~~~~

The chip misses setup on clk_480 by 174 ps, so ``make synth`` fails, and the clock stays at 2,083 ps.
Its worst path runs from the read pointer of the beat FIFO of column 0 through the FIFO states of the 50 columns to the state of the drain of ``jr_evb`` (``u_evb.g_column[0].u_col_fifo.read_pointer_q[0]`` to ``u_evb.u_drain.state_q[1]``), through 33 cells with fan-outs of up to 15.
The next, at -151 ps, runs from the read pointer of the input FIFO of the encoder to the run update of its cluster stage (``u_evb.u_enc.u_in_fifo.read_pointer_q`` to ``u_evb.u_enc.u_cluster.u_runs.update_q[1371]``).
All 20 worst clk_480 endpoints that ``make synth-chip`` reports are negative, the 20th with -25 ps, and they lie in the drain state, the FIFO count of column 23, and the run update and run data of the cluster stage.
The estimate of the layout that synthesis prints for the chip gives 141 ps to spare and names the same drain path, so only the timing of the written netlist shows the miss.

The RTL of ``jr_evb`` and ``jr_enc`` is the same as on commit 4938fe7, where ``make -k -j 2 SYNTH_THREADS=2 synth-slice synth-chip`` gave the chip -86 ps on the same drain path (from column 6) with three endpoints negative, the third (-8 ps) in the item length sum of the cluster stage.
Between the two commits only ``jr_top``, ``jr_cfg`` and ``jr_cmd`` changed, so the margin of these paths depends on how synthesis structures the whole chip.
Alone, ``jr_evb`` at 50 columns meets with 70 ps and ``jr_enc`` with 77 ps, each worst in the item length sum of the cluster stage (``u_cluster.u_item.*_column_length_s3`` to ``total_s4[9]``).
The slice meets with 88 ps on that same sum, where it had 197 ps on commit 4938fe7 (run update of the cluster stage, 1,178,441 cells).
Both chip paths lie in the RTL of the event builder and the encoder, and no constraint was changed for them.

Earlier misses were closed in the RTL:

* The matrix configuration crossed from clk_480 to clk_bx in one clk_480 period (region -346 ps, slice -549 ps). ``jr_cfg`` now drives the matrix from a triplicated copy that loads only in the last clk_480 cycle of a BC, under the multicycle exception above.
* The pixel configuration step register of each column drove the clock-gate enables of its 192 regions and its own enable loop (-1,264 ps on the chip). Hold registers now keep the loop, and drive registers, reloaded every cycle from the hold value, drive the columns.
* ``jr_mon`` missed by 56 ps from the phase decode to the shared counter read port. The register slot, the word slot and the pass cycles are now decoded a cycle ahead into registers.
* ``jr_trig`` missed by 41 ps from ``bx_phase_i`` to the tag age subtraction, and the slice by 11 ps from the scan group register to the same subtraction. The scan group is now decoded a cycle ahead and held one-hot.
* ``jr_trig`` missed by 148 ps from ``bx_phase_i`` through the frame decision of its stream to the 64 tag start times. The stream now decodes its decision and tag phases a cycle ahead into a triplicated register.
* The chip missed by 74 ps from the fill count of the payload packer of ``jr_enc`` into its accumulator. The packer now holds the word offset of its fill one-hot, with one-hot selects for a two-step record shift.
* The slice missed by 5 ps from the word-completion flags of the payload packer of ``jr_enc`` to its accumulator. The packer now registers its word-completion flag, decoded a cycle ahead from the fill and the record that it will hold next, so the flag reaches the accumulator from a flip-flop.
* The chip missed by 171 ps from the lane cursor of the output scheduler of ``jr_out`` through the ready of the monitor word to the counter read of the monitor word sequencer of ``jr_mon``. The sequencer now reads the next word in every read slot and settles a load in the cycle after its slot, so the ready reaches only two flip-flops.
* With cluster compression, ``jr_evb`` missed by 38 ps and the slice by 22 ps from the run update of the cluster stage to the code of its third own run (``u_enc.u_cluster.u_runs.update_q`` to ``u_enc.u_cluster.u_slots.high_q``). The runs that a record ends are now found in the cycle of the run update, so the second code stage only codes them.
* With cluster compression, the chip missed by 292 ps from the valid flag of the payload packer to its item register (``u_evb.u_enc.u_pack.pack_valid_q`` to ``pack_item_q``). The packer now decides the move of the code stages a cycle ahead into two registers, so the enable of the item register and of every code stage starts at a flop, and the lengths of items and pixel-column pairs are summed in their own adder trees in the fourth code stage.

Reset of the matrix-facing registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The matrix copy of ``jr_cfg`` (``u_matrix``, which holds LATENCY, TOT_CTRL and WINDOW_PHASE for the matrix) and the pixel configuration step registers of ``jr_cfg_pixcfg`` (``pixcfg_col_shift_q``, ``pixcfg_col_data_q`` and ``pixcfg_col_recirculate_q``, their hold registers and the drive phase count ``drive_phase_q``) are cleared by ``rst_cfg_bx_n``, a flop of ``jr_top`` on clk_bx, rather than by ``rst_480_ni``.
Synthesis takes every clear pin as a false path (`Constraints`_), so its own reports hold no such path.
The recovery report of ``tools/README.rst`` times the clear pins of these 89 registers on the slice netlist of the table above, with ``jr_top.sdc`` alone and the two synchronizer outputs ideal, as synthesis takes them.
Every one of the 89 clears starts at the clk_bx flop ``rst_cfg_bx_n`` and is timed for recovery against clk_480, so none lies under the false path of the reset pins, which ends at the reset synchronizers.

================================= =====================================================================
figure                            value
================================= =====================================================================
registers, clear pins timed       89 of 89, every one from ``rst_cfg_bx_n$_DFF_PN0_`` (clk_bx)
worst endpoint                    ``u_cfg.u_matrix.u_copy_a.value_q[8]$_DFF_PN1_/SETN`` (clk_480)
path                              flop clock to output 82 ps, then one ``INVx1`` on the net ``rst_cfg_bx_n`` (fan-out 89) 712 ps
arrival, required, slack          795 ps, 1,796 ps, 1,001 ps
worst clear of the other copies   1,197 ps (``RESETN`` pins, smaller recovery time)
================================= =====================================================================

Synthesis leaves the net unbuffered, because layout buffers the reset nets, so the 712 ps of the inverter is an estimate of an unbuffered net of 89 pins.
Synthesis times no removal, and removal is timed in layout.
The same report with ``from=u_rst_480_sync*`` fails on this netlist, because all 63 clears of the matrix copy start elsewhere.
On the slice netlist of commit 4938fe7, before the change, the clears of the matrix copy and of the step drivers (74 registers then) all started at ``u_rst_480_sync.stage_q[1]``, on clk_480.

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
``jr_cfg``             ``make synth``       2         2        489       489              pass
``jr_cal``             ``make synth``       4         4        189       189              pass
``slice``              ``make synth``       42        42       19,722    19,722           pass
``chip``               ``make synth``       42        42       19,722    19,722           pass
``jr_bx_timer`` routed ``make pnr``         2         2        48        48               pass
``jr_cmd`` routed      ``make pnr``         8         8        363       363              pass
``jr_trig`` routed     ``make pnr``         26        26       18,633    18,633           pass
``jr_cfg`` routed      ``make pnr``         2         2        489       489              pass
``jr_cal`` routed      ``make pnr``         4         4        189       189              pass
====================== ==================== ========= ======== ========= ================ ======

The check fails when a copy flip-flop is missing.
On the RTL with time of arrival, the routed ``jr_cfg`` netlist with the flip-flop of ``u_global.u_copy_c`` bit 5 deleted failed it with that bit named (485 of 486 copy bits found), and the synthesized ``jr_cfg`` netlist checked against a record of the source without ``u_matrix`` failed the required list with that register named.
A copy of a one-bit register has a flip-flop named ``value_q`` with no index, which the check takes as bit 0.
On earlier RTL a ``jr_cal`` netlist without the flip-flop of its one-bit copies failed it with the six copies of ``u_busy`` and ``u_strobe`` named, and on the slice netlist a copy of the list in which ``u_cmd.u_decode.u_hold_valid`` was misspelt failed it with the misspelt name.

Layout
------

``make pnr`` lays out the 2 x 8 slice unit by unit, from netlists synthesized at the size each unit has in the slice, with the stock OpenROAD-flow-scripts, ``syn/config.mk`` and the SDC files above.
The slice as a whole holds 1,181,204 cells (``make synth-slice``), far beyond the 40,000 cells up to which a block is laid out whole.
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

=========== ======= ============== ================================= ========
unit        cells   target         result                            time (s)
=========== ======= ============== ================================= ========
``jr_cmd``  2,600   ``make equiv`` proved equal                      2
``jr_trig`` 105,731 ``make equiv`` proved equal                      59
``jr_evb``  214,728 ``make equiv`` proved equal                      84
``jr_enc``  96,820  ``make equiv`` proved equal                      36
``jr_out``  7,492   ``make equiv`` proved equal, 1 macro at its pins 2
``jr_mon``  72,643  ``make equiv`` proved equal                      26
=========== ======= ============== ================================= ========

The table comes from one ``make equiv SYNTH_THREADS=2`` on commit c3bccc7, the RTL of the synthesis table, which synthesized each unit again at full size with its stages and then ran the proof, one unit at a time.
Each time is that of the proof alone, on a machine shared with other builds.
The routed netlists of the slice are proved by ``make pnr`` (`Layout`_).

Only exit code 0 counts as proved, because a wrong netlist can end as no answer rather than as a difference.
A copy of the ``jr_cmd`` netlist of this table with the ``AND4x1`` cell that drives the skip flag of the command sampler (``u_sampler.skip_q``) changed to ``OR4x1`` ended with exit 2 after 424 s of a 600 s budget, with ``u_sampler.bit_valid_q`` named as differing in a reachable state and no proof.
On earlier RTL, copies of the routed ``jr_pix_region``, ``jr_core_col``, ``jr_evb``, ``jr_enc`` and ``jr_cfg`` netlists with their first ``AND2x2`` cell changed to ``OR2x2`` each ended with a difference, after 7 s, 4 s, 9 s, 12 s and 3 s, and such copies of the routed ``jr_mon`` and ``jr_trig`` netlists after 9 s and 140 s.

What was not run
----------------

==================================================== ==================================================================================================================
item                                                 reason
==================================================== ==================================================================================================================
Layout of the whole slice                            It holds 1,181,204 cells, far beyond a block laid out whole here. It is timed from the routed blocks instead.
Top wiring and clock tree of the slice               Not laid out. ``make pnr-slice`` takes the top wires and clock nets as ideal (`Assembled slice`_).
Flat synthesis of the full chip                      Some 261 million cells do not fit in 24 GiB, so the chip is built on abstracts.
Hold and removal in synthesis                        Synthesis times setup and, in the recovery report, recovery only. Hold and removal are taken from layout.
DRC of the merged GDS                                The platform has no sign-off deck beyond the router, whose fault count is given.
Upsets on the routed netlists                        The simulator crashed when forcing a routed copy flip-flop; ``make netlist-test`` forces them on the synthesized netlists (``doc/gate_level.rst``).
Faulted netlists of every block                      A changed cell and a deleted copy flip-flop were run on this RTL for the blocks named above only.
Timing closure of the chip                           The chip misses setup by 174 ps in ``jr_evb`` (`Worst paths`_), and the fix belongs to its RTL.
Faulted netlists with cluster compression            No copy of the new encoder, event builder or monitor netlists with a changed cell was run.
==================================================== ==================================================================================================================
