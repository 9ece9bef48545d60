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
The only timing exception is a multicycle path of 12 clk_480 cycles (hold 11) from the pixel configuration step registers of ``jr_cfg_pixcfg`` (``shift_q``, ``data_q``, ``recirculate_q``) to clk_bx.
These registers load only in the last clk_480 cycle of a BC, so their value changes with a clk_bx edge and holds for the whole BC in which the chains shift.
If that RTL changes, the exception must be removed or its reason checked again.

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
``jr_trig``     ``jr_trig``       unit                  25,853  6,243     3,902      -47     -      -47   pass   16
``jr_cfg``      ``jr_cfg``        50 columns            3,635   813       552        670     -      670   pass   3
``jr_cal``      ``jr_cal``        unit                  444     85        68         720     -      720   none   1
``jr_evb``      ``jr_evb``        50 columns            107,450 27,220    15,512     155     -      513   none   48
``jr_enc``      ``jr_enc``        unit                  7,630   1,648     1,074      103     -      614   none   3
``jr_out``      ``jr_out``        unit                  6,898   1,777     1,076      162     -      128   none   3
``jr_mon``      ``jr_mon``        50 columns            70,188  18,113    10,346     -56     -      -56   none   34
``region``      ``jr_pix_region`` block                 18,970  3,259     2,679      1397    -346   -346  none   17
``col8``        ``jr_core_col``   8 region rows         3,373   944       43,421     -290    -290   -290  none   4
``col16``       ``jr_core_col``   16 region rows        4,553   977       86,454     -190    -190   -190  none   4
``col96``       ``jr_core_col``   96 region rows        22,306  3,698     517,844    -243    -243   -243  none   25
``slice``       ``jr_top``        2 x 8, flat           676,515 120,464   96,318     16      -549   1273  pass   1413
``chip``        ``jr_top``        50 x 96, on abstracts 215,751 54,510    25,923,850 -1264   142    1266  pass   3123
=============== ================= ===================== ======= ========= ========== ======= ====== ===== ====== ========

Area counts the cells of the run, and in the column and chip runs also the area of the abstracts that they hold.
The copies column gives the result of the triplication check, or ``none`` where the run holds no triplicated register.
The slice and the chip ran with one and two threads on a heavily loaded machine, so their times are long.

The full chip cannot be synthesized flat in 24 GiB, so it is built in three levels.
``jr_pix_region`` is synthesized alone, and its timing abstract (a Liberty model written by the layout tool) stands for each region in ``jr_core_col`` at 96 region rows.
The abstract of that column then stands for each of the 50 columns in ``jr_top`` at 50 x 96, with the whole periphery synthesized in place.
The cell and register counts of the full chip are those of the chip top plus 50 times those of the column, each column counted with 192 times those of the region.

============================= ========= =========== ==============
level                         instances cells each  registers each
============================= ========= =========== ==============
``jr_top`` with the periphery 1         215,701     54,510
``jr_core_col`` logic         50        22,114      3,698
``jr_pix_region``             9,600     18,970      3,259
full chip                     1         183,433,401 31,525,810
============================= ========= =========== ==============

Failing paths
~~~~~~~~~~~~~

These are the worst paths of the runs that miss setup, so ``make synth`` fails.
They are to be fixed in the RTL, and the clock is not relaxed.

=========== ======================================== ========================================================================= ================= =====
run         start                                    end                                                                       clocks            slack
=========== ======================================== ========================================================================= ================= =====
``jr_trig`` ``bx_phase_i[2]``                        ``u_bcast.bc_count_q[15]``                                                clk_480           -47
``jr_mon``  ``bx_phase_i[0]``                        ``u_words.value_q[23]``                                                   clk_480           -56
``region``  ``cfg_i[10]``                            ``region_col_occupancy_o[3]`` register                                    clk_480 to clk_bx -346
``col8``    ``cfg_i[10]``                            ``g_row[0].g_col[0].u_region/cfg_i[10]``                                  clk_480 to clk_bx -290
``col16``   ``cfg_i[10]``                            ``g_row[0].g_col[0].u_region/cfg_i[10]``                                  clk_480 to clk_bx -190
``col96``   ``cfg_i[11]``                            ``g_row[95].g_col[1].u_region/cfg_i[11]``                                 clk_480 to clk_bx -243
``slice``   ``u_cfg.u_global.u_copy_b/value_q[117]`` ``gen_col[1].u_core_col.g_row[2].g_col[0].u_region.u_staging.row_q[126]`` clk_480 to clk_bx -549
``chip``    ``u_cfg.u_pixcfg.shift_q[48]``           ``u_cfg.u_pixcfg.shift_q[48]``                                            clk_480           -1264
=========== ======================================== ========================================================================= ================= =====

The paths of ``jr_trig`` and ``jr_mon`` start at ``bx_phase_i``, which the unit constraints give the pin budget of 600 ps.
On the chip it comes straight from a register of ``jr_bx_timer``, and in the slice these paths meet.
``jr_trig`` laid out alone also meets setup (see the layout table).

Every matrix run fails on the same kind of path.
The matrix configuration (``cfg_i``, from the voted global registers of ``jr_cfg``) reaches the clk_bx logic of every region, which leaves it one clk_480 period across the crossing.
The slowest bits are those of LATENCY, which feed the expiry compare of the latency buffer.
Because a register write can land in any clk_480 cycle, no multicycle exception is valid here.
To fix it, ``jr_cfg`` can load a copy of the matrix configuration only in the last clk_480 cycle of a BC, as ``jr_cfg_pixcfg`` does for its step registers, and the constraints can then give the copy 12 cycles with that reason.
In the full chip the same crossing also has to span a core column of 19.2 mm.

The path of the chip run is the enable loop of the step register ``shift_q`` of one column.
Its output drives the clock gate enables of the 192 regions of that column, and synthesis leaves nets before clock gates unbuffered for layout, so the loop sees a load of 379 fF.
Layout buffers that net.
If the loop still misses there, ``jr_cfg_pixcfg`` should drive the columns from a register that does not feed its own enable.

Triplicated registers
---------------------

``make synth`` checks that every bit of the three copies of each ``jr_tmr_reg`` remains a flip-flop of its own, first in the register record of synthesis and then by name in the written netlist.
``make pnr`` repeats the netlist check on the routed netlist of each block that holds copies.

================== ============== ========= ========= ================ ======
run                target         instances copy bits flip-flops found result
================== ============== ========= ========= ================ ======
``jr_cmd``         ``make synth`` 2         33        33               pass
``jr_trig``        ``make synth`` 2         489       489              pass
``jr_cfg``         ``make synth`` 1         411       411              pass
``slice``          ``make synth`` 5         933       933              pass
``chip``           ``make synth`` 5         933       933              pass
``jr_cmd`` routed  ``make pnr``   2         33        33               pass
``jr_trig`` routed ``make pnr``   2         489       489              pass
``jr_cfg`` routed  ``make pnr``   1         411       411              pass
================== ============== ========= ========= ================ ======

Copy bits count each bit once in each of its three copies.
The check fails when a copy flip-flop is missing.
A ``jr_cmd`` netlist from which the flip-flop of ``u_framer.u_lock_state.u_copy_c`` bit 2 had been deleted failed it with that bit named.

Layout
------

``make pnr`` lays out the 2 x 8 slice unit by unit, from netlists synthesized at the size each unit has in the slice, with the stock OpenROAD-flow-scripts, ``syn/config.mk`` and the SDC files above.
The slice as a whole holds 676,515 cells, far beyond the 40,000 cells up to which a block is laid out whole, and its block queue RAM cannot be placed yet (see below).
Each block goes to ``finish``: routed, filled and merged to GDS.
The routed netlist is then checked for its triplicated registers and proved equal to the RTL of the block at the same size.
Setup (``max``) and hold (``min``) slack are the worst over all path groups, recovery and removal included, after extraction, at the WC corner (SS, 0.63 V, 100 C) and the BC corner (FF, 0.77 V, 25 C).

================= ====== ===== ===== ======== ======= ======== ======= ====== ====== =========== ========
block             cells  flops area  WC setup WC hold BC setup BC hold faults copies equivalence time (s)
================= ====== ===== ===== ======== ======= ======== ======= ====== ====== =========== ========
``jr_pix_region`` 21,153 3,259 2,862 75       44      787      10      0      -      proved      254
``jr_bx_timer``   102    22    15    1213     48      1331     10      0      -      proved      86
``jr_cmd``        1,403  234   193   1076     45      1285     12      0      pass   proved      92
``jr_trig``       28,613 6,243 4,124 262      44      869      10      0      pass   no answer   247
``jr_cfg``        3,642  765   518   847      30      1157     16      0      pass   proved      95
``jr_cal``        539    85    77    783      43      1125     18      0      -      proved      69
``jr_evb``        13,604 2,983 1,906 601      26      720      10      0      -      proved      3290
``jr_out``        -      -     -     -        -       -        -       -      -      -           9
``jr_mon``        9,931  2,442 1,438 446      47      1019     11      0      -      no answer   145
================= ====== ===== ===== ======== ======= ======== ======= ====== ====== =========== ========

Every block that reached ``finish`` routed with no faults and met setup and hold at both corners.
The routed ``jr_trig`` and ``jr_mon`` were not proved equal within the budget of 1,800 s, which counts as a failure, so ``make pnr`` fails.
``jr_evb`` took 3,290 s on the loaded machine, where an earlier run of the same block took 93 s.

Equivalence
-----------

``make equiv`` proves the synthesized netlists of ``jr_cmd`` and ``jr_out`` equal to their RTL.
The black boxes of ``jr_out`` (the block queue RAM) are compared at their pins.

==================================== ============== =================================== ========
netlist                              target         result                              time (s)
==================================== ============== =================================== ========
``jr_cmd``, synthesized at full size ``make equiv`` proved equal                        2
``jr_out``, synthesized at full size ``make equiv`` proved equal, 2 boxes at their pins 3
routed blocks of the slice           ``make pnr``   see the layout table
==================================== ============== =================================== ========

What was not run
----------------

==================================================== ==================================================================================================================
item                                                 reason
==================================================== ==================================================================================================================
Layout of the whole slice                            It holds 676,515 cells, and its block queue RAM is a black box without a layout view, so the floorplan refuses it.
Layout of ``jr_out``                                 The same black box stops the flow at its first layout step (no LEF master for the RAM).
Layout of ``jr_enc`` alone                           It is laid out inside ``jr_evb``.
Flat synthesis of the full chip                      Some 180 million cells do not fit in 24 GiB, so the chip is built on abstracts.
Equivalence of the routed ``jr_trig`` and ``jr_mon`` No answer within the budget of 1,800 s, which counts as a failure.
Hold in synthesis                                    Synthesis times setup only. Hold is taken from layout.
DRC of the merged GDS                                The platform has no sign-off deck beyond the router, whose fault count is given.
Simulation of the synthesized netlist                Not part of this flow yet.
==================================================== ==================================================================================================================
