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
     - ``jr_top`` at any size. Periphery pins and ``pix_disc_i`` are timed against clk_480 with 600 ps maximum and 100 ps minimum delay outside the chip, ``pix_trim_o`` and ``pix_inj_en_o`` against clk_bx with 5,000 ps.
   * - ``jr_periph.sdc``
     - Each periphery unit alone. Every unit port gets the chip pin budget on clk_480 (600 ps and 100 ps).
   * - ``jr_matrix.sdc``
     - ``jr_pix_region`` and ``jr_core_col``. Ports that the periphery drives or samples on clk_480 get 600 ps, ports that stay inside a column get 10,000 ps on clk_bx, and ``rst_bx_ni`` gets 600 ps on clk_bx because it also clears the clk_480 samplers.

Setup uncertainty is 50 ps and hold uncertainty 20 ps on both clocks, and nets are limited to a fan-out of 16.
The timing exceptions are multicycle paths, each with its reason in the SDC:

* 12 clk_480 cycles for setup (11 for hold) from the matrix configuration copy of ``jr_cfg`` (``u_matrix``) and from the pixel configuration drive registers of ``jr_cfg_pixcfg`` (``pixcfg_col_shift_q``, ``pixcfg_col_data_q``, ``pixcfg_col_recirculate_q``) to clk_bx. These registers load only in the last clk_480 cycle of a BC, so they change with a clk_bx edge and hold for the whole BC in which the matrix uses them. The bound checker of ``jr_cfg`` asserts that load phase.
* 11 clk_480 cycles for setup (10 for hold) from clk_bx to the chain readback register ``read_data_q`` of ``jr_cfg_pixcfg``, which captures the chain tails at the end of phase 10, and the same budget on the tail ports of the matrix and periphery constraints.

If that RTL changes, the exceptions must be removed or their reasons checked again.

Synthesis
---------

``make synth`` synthesizes every periphery unit at full-chip size (50 core columns), the matrix blocks, the 2 x 8 layout slice as a whole, and the full chip from abstracts.
It uses the RVT cells of the slow corner (SS, 0.63 V, 100 C).
The slack columns give the worst setup slack to registers of each capturing clock, with ideal clocks and wires estimated by fan-out, before any layout repair.
In the column and chip runs the input pins of the region and column abstracts are counted under both clocks, so both columns show the same path.

=============== ================= ===================== ======= ========= ========== ======= ====== ===== ====== ========
run             module            size                  cells   registers area       clk_480 clk_bx ports copies time (s)
=============== ================= ===================== ======= ========= ========== ======= ====== ===== ====== ========
``jr_bx_timer`` ``jr_bx_timer``   unit                  74      22        12         1335    24817  1264  none   0
``jr_cmd``      ``jr_cmd``        unit                  1,274   234       179        874     -      1089  pass   1
``jr_trig``     ``jr_trig``       unit                  25,894  6,260     3,909      -90     -      -90   pass   13
``jr_cfg``      ``jr_cfg``        50 columns            3,635   813       552        670     -      670   pass   3
``jr_cal``      ``jr_cal``        unit                  444     85        68         720     -      720   none   1
``jr_evb``      ``jr_evb``        50 columns            107,450 27,220    15,512     155     -      513   none   48
``jr_enc``      ``jr_enc``        unit                  7,630   1,648     1,074      103     -      614   none   3
``jr_out``      ``jr_out``        unit                  7,491   1,906     1,436      103     -      103   none   4
``jr_mon``      ``jr_mon``        50 columns            70,188  18,113    10,346     -56     -      -56   none   20
``region``      ``jr_pix_region`` block                 18,970  3,259     2,679      1397    -346   -346  none   17
``col8``        ``jr_core_col``   8 region rows         3,373   944       43,421     -290    -290   -290  none   4
``col16``       ``jr_core_col``   16 region rows        4,553   977       86,454     -190    -190   -190  none   4
``col96``       ``jr_core_col``   96 region rows        22,306  3,698     517,844    -243    -243   -243  none   25
``slice``       ``jr_top``        2 x 8, flat           676,515 120,464   96,318     16      -549   1273  pass   1413
``chip``        ``jr_top``        50 x 96, on abstracts 215,751 54,510    25,923,850 -1264   142    1266  pass   3123
=============== ================= ===================== ======= ========= ========== ======= ====== ===== ====== ========

Area counts the cells of the run, and in the column and chip runs also the area of the abstracts that they hold.
The copies column gives the result of the triplication check, or ``none`` where the run holds no triplicated register.
Every row comes from one ``make synth`` with three runs at a time and two threads each, except ``jr_mon`` and ``chip``, which were run again with ``make synth-jr_mon synth-chip`` after the monitor read slots were decoded a cycle ahead.

=============== ================= ===================== ======= ========= ========== ======= ====== ===== ====== ========
run             module            size                  cells   registers area       clk_480 clk_bx ports copies time (s)
=============== ================= ===================== ======= ========= ========== ======= ====== ===== ====== ========
``jr_bx_timer`` ``jr_bx_timer``   unit                  74      22        12         1335    24817  1264  none   1
``jr_cmd``      ``jr_cmd``        unit                  1,316   234       186        803     -      1061  pass   1
``jr_trig``     ``jr_trig``       unit                  26,631  6,264     4,014      -41     -      -41   pass   7
``jr_cfg``      ``jr_cfg``        50 columns            4,912   932       725        635     -      635   pass   1
``jr_cal``      ``jr_cal``        unit                  444     85        68         720     -      720   none   0
``jr_evb``      ``jr_evb``        50 columns            108,017 27,171    15,528     8       -      8     none   23
``jr_enc``      ``jr_enc``        unit                  7,630   1,648     1,074      103     -      614   none   2
``jr_out``      ``jr_out``        unit                  7,491   1,906     1,436      103     -      103   none   2
``jr_mon``      ``jr_mon``        50 columns            69,679  18,119    10,344     97      -      97    none   11
``region``      ``jr_pix_region`` block                 18,947  3,259     2,694      1397    1887   1397  none   11
``col8``        ``jr_core_col``   8 region rows         3,455   944       43,658     1396    1015   1015  none   2
``col16``       ``jr_core_col``   16 region rows        4,552   977       86,919     1396    1004   1004  none   4
``col96``       ``jr_core_col``   96 region rows        22,263  3,698     520,637    1396    1007   1007  none   20
``slice``       ``jr_top``        2 x 8, flat           675,820 120,690   96,240     33      1496   1257  pass   367
``chip``        ``jr_top``        50 x 96, on abstracts 227,886 54,740    26,065,230 88      1396   1256  pass   468
=============== ================= ===================== ======= ========= ========== ======= ====== ===== ====== ========

The full chip cannot be synthesized flat in 24 GiB, so it is built in three levels.
``jr_pix_region`` is synthesized alone, and its timing abstract (a Liberty model written by the layout tool) stands for each region in ``jr_core_col`` at 96 region rows.
The abstract of that column then stands for each of the 50 columns in ``jr_top`` at 50 x 96, with the whole periphery synthesized in place.
The cell and register counts of the full chip are those of the chip top plus 50 times those of the column, each column counted with 192 times those of the region.

============================= ========= =========== ==============
level                         instances cells each  registers each
============================= ========= =========== ==============
``jr_top`` with the periphery 1         227,836     54,740
``jr_core_col`` logic         50        22,071      3,698
``jr_pix_region``             9,600     18,947      3,259
full chip                     1         183,222,586 31,526,040
============================= ========= =========== ==============

Failing paths
~~~~~~~~~~~~~

One run misses setup, so ``make synth`` fails.

=========== ================= ============================ ======= =====
run         start             end                          clocks  slack
=========== ================= ============================ ======= =====
``jr_trig`` ``bx_phase_i[0]`` ``u_table.age_q[118]``       clk_480 -41
=========== ================= ============================ ======= =====

The path starts at ``bx_phase_i``, which the unit constraints give the pin budget of 600 ps.
In ``jr_trig_table`` the phase selects the group of eight start times that the age subtraction reads.
On the chip the phase comes straight from a register of ``jr_bx_timer``, and the slice and chip runs, which contain this path, meet setup.
It is the second attempt at this unit: the first took the same kind of path out of the BC counter of ``jr_trig_bcast``, which now keeps its next count in a register of its own (it missed by 47 ps).
The unit still misses at its own pin budget, and the fix is to decode the scan group a cycle ahead, as ``jr_mon`` now does.

The earlier misses are closed:

* The matrix configuration crossed from clk_480 to clk_bx in one clk_480 period (region -346 ps, slice -549 ps). ``jr_cfg`` now drives the matrix from a triplicated copy that loads only in the last clk_480 cycle of a BC, under the multicycle exception above.
* The pixel configuration step register of each column drove the clock-gate enables of its 192 regions and its own enable loop (-1,264 ps on the chip). Hold registers now keep the loop, and drive registers, reloaded every cycle from the hold value, drive the columns.
* ``jr_mon`` missed by 56 ps from the phase decode to the shared counter read port. The register slot, the word slot and the pass cycles are now decoded a cycle ahead into registers, and a bound assertion checks them against the phase. A first attempt, which chose the word sequencer's read position from the ready input of the output unit, met at the unit but missed by 317 ps on the chip and was withdrawn.

Triplicated registers
---------------------

``make synth`` checks that every bit of the three copies of each ``jr_tmr_reg`` remains a flip-flop of its own, first in the register record of synthesis and then by name in the written netlist.
``make pnr`` repeats the netlist check on the routed netlist of each block that holds copies.

================== ============== ========= ========= ================ ======
run                target         instances copy bits flip-flops found result
================== ============== ========= ========= ================ ======
``jr_cmd``         ``make synth`` 2         33        33               pass
``jr_trig``        ``make synth`` 2         489       489              pass
``jr_cfg``         ``make synth`` 2         471       471              pass
``slice``          ``make synth`` 6         993       993              pass
``chip``           ``make synth`` 6         993       993              pass
``jr_cmd`` routed  ``make pnr``   2         33        33               pass
``jr_trig`` routed ``make pnr``   2         489       489              pass
``jr_cfg`` routed  ``make pnr``   2         471       471              pass
================== ============== ========= ========= ================ ======

Copy bits count each bit once in each of its three copies.
The check fails when a copy flip-flop is missing.
A ``jr_cmd`` netlist from which the flip-flop of ``u_framer.u_lock_state.u_copy_c`` bit 2 had been deleted failed it with that bit named.

Layout
------

``make pnr`` lays out the 2 x 8 slice unit by unit, from netlists synthesized at the size each unit has in the slice, with the stock OpenROAD-flow-scripts, ``syn/config.mk`` and the SDC files above.
The slice as a whole holds 676,515 cells, far beyond the 40,000 cells up to which a block is laid out whole.
``jr_core_col`` is laid out at 8 region rows, with its 16 regions as macros taken from the ``jr_pix_region`` layout (see below).
Each block goes to ``finish``: routed, filled and merged to GDS.
The routed netlist is then checked for its triplicated registers and proved equal to the RTL of the block at the same size.
Setup (``max``) and hold (``min``) slack are the worst over all path groups, recovery and removal included, after extraction, at the WC corner (SS, 0.63 V, 100 C) and the BC corner (FF, 0.77 V, 25 C).

================= ====== ===== ====== ======== ======= ======== ======= ====== ====== =========== ========
block             cells  flops area   WC setup WC hold BC setup BC hold faults copies equivalence time (s)
================= ====== ===== ====== ======== ======= ======== ======= ====== ====== =========== ========
``jr_pix_region`` 22,025 3,259 2,957  1070     31      1243     10      0      -      proved      132
``jr_core_col``   26,178 944   98,930 114      42      797      9       0      -      proved      121
``jr_bx_timer``   102    22    15     1213     48      1331     10      0      -      proved      113
``jr_cmd``        1,468  234   200    951      48      1270     11      0      pass   proved      133
``jr_trig``       29,393 6,264 4,234  375      47      926      11      0      pass   proved      300
``jr_cfg``        4,911  836   678    847      46      1155     16      0      pass   proved      148
``jr_cal``        539    85    77     783      43      1125     18      0      -      proved      128
``jr_evb``        13,633 2,982 1,911  577      29      709      10      0      -      proved      209
``jr_out``        8,656  1,906 1,536  138      35      498      14      0      -      proved      139
``jr_mon``        9,886  2,448 1,430  478      40      1050     12      0      -      proved      136
================= ====== ===== ====== ======== ======= ======== ======= ====== ====== =========== ========

Every block routed with no faults, met setup and hold at both corners and was proved equal to its RTL.
The rows of ``jr_cmd``, ``jr_trig``, ``jr_cfg``, ``jr_evb`` and ``jr_mon`` come from ``make pnr PNR_BLOCKS="jr_mon jr_cfg jr_cmd jr_trig jr_evb"`` on the final RTL, and ``jr_bx_timer``, ``jr_cal`` and ``jr_out`` have not changed since their layout.
The rows of ``jr_pix_region`` and ``jr_core_col`` come from ``make pnr PNR_BLOCKS="jr_pix_region jr_core_col"``.
The times are those of the flow alone, with two blocks at a time on a loaded machine, where an earlier run of ``jr_evb`` took 3,290 s.

In ``jr_out`` the block queue is placed as one ``fakeregfile_128x64`` macro of 8.36 x 33.6 um, with a halo of 2 um, in a die of 57.7 x 57.7 um.
Under the synthesis define ``JR_SYNTH_ASAP7`` the register file wrapper ``jr_ram_1r1w_sync`` takes its ASAP7 variant from ``rtl/lib/asap7``, which builds every array of more than 4,096 bits and at most 128 words from such macros, 64 bits wide each, and keeps smaller arrays in flops.
The 1-bit control array beside the payload therefore stays in 128 flops.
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

The regions are placed by ``syn/place_regions.tcl`` in two columns of eight, region row 0 at the bottom, spread evenly over the core.
With a core utilization of 63 % and an aspect ratio of 3.5, the die is 217.1 x 739.8 um, and the channels are 18.1 um wide beside the regions and 12.5 um high between them.
Rows narrower than about 14 um beside a macro get no tap cells, so you should keep the side channels wider than that if you change the utilization.
The column logic and its buffers stand in the channels.
In the layout table the cells and area of ``jr_core_col`` include its 16 region macros, and its time excludes the region layout and the 55 s taken by its views.

===================================== ====================================
figure                                value
===================================== ====================================
region macros                         16 of 77.4 x 77.4 um, 95,847 um2
standard cells, without fill and taps 26,162 cells, 3,083 um2
repair buffers among them             22,586
flip-flops                            944
clock tree sinks of clk_bx            960 (944 flip-flops and 16 regions)
clock tree sinks of clk_480           16 (the regions)
===================================== ====================================

Most of the cells are buffers that the repair steps insert, 8,849 of them for hold.
The Liberty view of a region carries its own clock tree delay in the hold time of each input, while a column port has a minimum delay of only 100 ps, so 6,327 hold buffers sit on the 256 pixel inputs and 308 on the configuration inputs of the regions.
Another 2,061 sit in front of column registers, most of them on the broadcast input.
Port buffers and the long wires from the die edge to the regions take most of the others.

The worst setup path of clk_480 ends at ``rst_bx_ni`` of the top regions (114 ps at WC), because the matrix reset has the 600 ps budget of the periphery inputs and also clears the region samplers.
The worst setup path of clk_bx ends at the credit counter of ``jr_col_output``, which takes ``evb_col_credit_i`` from clk_480 (649 ps at WC).
The worst hold paths end at the broadcast delay registers (42 ps at WC, 9 ps at BC).
The column holds no triplicated register, so it has no copy check.
Its only timing exceptions are the multicycle paths of ``jr_matrix.sdc`` on ``cfg_i``, ``cfg_col_pixcfg_i`` and ``col_cfg_tail_o``, with the reasons given above.
The routed netlist is proved equal to the column RTL at 8 region rows, with the 16 regions compared at their pins.
A copy of the routed netlist with one ``AND2x2`` cell changed to ``OR2x2`` failed that check.

Equivalence
-----------

``make equiv`` proves the synthesized netlists of ``jr_cmd``, ``jr_trig``, ``jr_out`` and ``jr_mon`` at full size equal to their RTL, and ``make pnr`` proves the routed netlist of each block.
The register file macro of ``jr_out`` is compared at its pins.

The checks of ``jr_trig`` and ``jr_mon`` take an x of the RTL as a value that synthesis may choose.
Both units index arrays whose depth is not a power of two, such as the 80 places of the trigger read queue, and the RTL reads x past their end.
If the netlist has to match every value of that x, the check must first show that the pointers never leave the array, and it found no proof within its budget.
The routed ``jr_trig`` ended without an answer after 300 s and the routed ``jr_mon`` ran out of its 1,800 s.
With the reset named, and also with the stages of synthesis as hints, the check of ``jr_trig`` was still searching after 540 s and 600 s.
Of its three parts synthesized alone, the broadcast unit and the tag table were proved in 14 s and 19 s, and only the read queue kept searching.
With x taken as a free choice, both routed netlists were proved in 20 s and 6 s.
To show that this setting still finds faults, one AND2 cell of each routed netlist was changed to OR2, and both checks then ended with a difference (after 109 s and 55 s).
Because the other units were proved without that freedom, they keep the stricter setting.

===================================== ============== ================================= ========
netlist                               target         result                            time (s)
===================================== ============== ================================= ========
``jr_cmd``, synthesized at full size  ``make equiv`` proved equal                      5
``jr_trig``, synthesized at full size ``make equiv`` proved equal                      23
``jr_out``, synthesized at full size  ``make equiv`` proved equal, 1 macro at its pins 14
``jr_mon``, synthesized at full size  ``make equiv`` proved equal                      50
routed blocks of the slice            ``make pnr``   see the layout table
===================================== ============== ================================= ========

What was not run
----------------

==================================================== ==================================================================================================================
item                                                 reason
==================================================== ==================================================================================================================
Layout of the whole slice                            It holds 676,515 cells, far beyond what a block laid out whole can hold here.
Layout of ``jr_enc`` alone                           It is laid out inside ``jr_evb``.
Flat synthesis of the full chip                      Some 180 million cells do not fit in 24 GiB, so the chip is built on abstracts.
Hold in synthesis                                    Synthesis times setup only. Hold is taken from layout.
DRC of the merged GDS                                The platform has no sign-off deck beyond the router, whose fault count is given.
Upsets on the routed netlists                        The simulator crashed when forcing a routed copy flip-flop; ``make netlist-test`` forces them on the synthesized netlists (``doc/gate_level.rst``).
==================================================== ==================================================================================================================
