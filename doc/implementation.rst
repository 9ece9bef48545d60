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
Every row comes from one ``make synth`` with three runs at a time and two threads each, except ``jr_mon`` and ``chip``, which were run again with ``make synth-jr_mon synth-chip`` after the monitor read slots were decoded a cycle ahead, and ``jr_trig``, ``slice`` and ``chip``, which come from ``make synth-jr_trig``, ``make synth-slice`` and ``make synth-chip`` after the trigger state was triplicated.

=============== ================= ===================== ======= ========= ========== ======= ====== ===== ====== ========
run             module            size                  cells   registers area       clk_480 clk_bx ports copies time (s)
=============== ================= ===================== ======= ========= ========== ======= ====== ===== ====== ========
``jr_bx_timer`` ``jr_bx_timer``   unit                  275     54        41         1395    24816  1236  pass   1
``jr_cmd``      ``jr_cmd``        unit                  2,583   454       372        762     -      1076  pass   1
``jr_trig``     ``jr_trig``       unit                  91,970  16,903    13,850     160     -      160   pass   12
``jr_cfg``      ``jr_cfg``        50 columns            4,912   932       725        635     -      635   pass   1
``jr_cal``      ``jr_cal``        unit                  1,207   211       177        623     -      623   pass   1
``jr_evb``      ``jr_evb``        50 columns            108,017 27,171    15,528     8       -      8     none   23
``jr_enc``      ``jr_enc``        unit                  8,223   1,806     1,219      420     -      620   none   1
``jr_out``      ``jr_out``        unit                  7,472   1,906     1,436      107     -      103   none   1
``jr_mon``      ``jr_mon``        50 columns            71,173  18,175    10,518     149     -      291   none   9
``region``      ``jr_pix_region`` block                 20,070  3,259     2,825      1397    1887   42    none   7
``col8``        ``jr_core_col``   8 region rows         3,455   944       43,658     1396    1015   1015  none   2
``col16``       ``jr_core_col``   16 region rows        4,552   977       86,919     1396    1004   1004  none   4
``col96``       ``jr_core_col``   96 region rows        23,328  3,812     545,928    1396    1007   1007  none   14
``slice``       ``jr_top``        2 x 8, flat           821,672 134,559   114,855    140     1504   1230  pass   264
``chip``        ``jr_top``        50 x 96, on abstracts 315,979 70,855    27,342,866 83      1396   1229  pass   365
=============== ================= ===================== ======= ========= ========== ======= ====== ===== ====== ========

The rows of ``jr_bx_timer``, ``jr_cmd`` and ``jr_cal`` come from ``make synth-jr_bx_timer synth-jr_cmd synth-jr_cal`` after the command, timer and calibration state was triplicated.
The ``jr_enc`` row comes from ``make synth-jr_enc`` with ``SYNTH_THREADS=4`` after the packer of ``jr_enc`` was made to hold its fill decoded.
That RTL holds records of up to 118 bits (the window offset and the longer region code of streaming mode in the shared package), but not yet the streaming changes of the encoder, the event builder and the configuration registers.
On the same RTL before the packer change, ``make synth-jr_enc`` gave 7,511 cells, 1,662 registers, 1,083 um2 and 6 ps on clk_480.

The rows of ``jr_out``, ``jr_mon``, ``region``, ``col96``, ``slice`` and ``chip`` come from ``make synth-jr_out synth-jr_mon``, ``make synth-slice`` and ``make synth-chip`` with ``SYNTH_THREADS=4``, one run at a time (``synth-chip`` synthesizes ``region`` and ``col96`` first).
They were run on the RTL in which the monitor word sequencer settles a load in the cycle after its slot (see `Failing paths`_), merged with the region changes that order the entries and rows of the read tag by their label offset.
Each time is that of the synthesis step alone, and ``make abstract-col96`` took another 288 s inside ``make synth-chip`` to write the column abstract again, because the region netlist had changed.
The other rows were not run again on this RTL.

The full chip cannot be synthesized flat in 24 GiB, so it is built in three levels.
``jr_pix_region`` is synthesized alone, and its timing abstract (a Liberty model written by the layout tool) stands for each region in ``jr_core_col`` at 96 region rows.
The abstract of that column then stands for each of the 50 columns in ``jr_top`` at 50 x 96, with the whole periphery synthesized in place.
The cell and register counts of the full chip are those of the chip top plus 50 times those of the column, each column counted with 192 times those of the region.

============================= ========= =========== ==============
level                         instances cells each  registers each
============================= ========= =========== ==============
``jr_top`` with the periphery 1         315,929     70,855
``jr_core_col`` logic         50        23,136      3,812
``jr_pix_region``             9,600     20,070      3,259
full chip                     1         194,144,729 31,547,855
============================= ========= =========== ==============

Failing paths
~~~~~~~~~~~~~

No run of the second table misses setup.
In the chip run the worst clk_480 path, at 83 ps, runs inside the counter update of ``jr_mon``, from an increment register through the 32-bit add (``u_mon.u_counters.g_bank[5].update_word_s2_q[127]``), and no path from the output scheduler is among the 20 worst, which reach 116 ps.

The earlier misses are closed:

* The ``chip`` run missed by 171 ps from the lane cursor of the output scheduler of ``jr_out`` (``u_out.u_sched.cursor_q[0]``), through the slot choice and the ready of the monitor word, to the counter read of the monitor word sequencer of ``jr_mon`` (``u_mon.u_words.refresh_value_q[23]``), and by 76 ps on the RTL before the packer change. The sequencer took its read position from the load of a word, which depends on that ready, so the ready selected the column of the shared counter read port. It now reads the next word in every read slot, keeps that read in a register of its own, and only records in the slot cycle whether a word was loaded. The load settles in the next cycle (phase 1), in which the word is shown from the slot registers, so the ready reaches only two flip-flops, and a waiting word is refreshed in the commit cycle whether or not it leaves then. A bound assertion checks that a load settles in phase 1. Every monitor word that is offered carries the same index and value in the same cycles as before, and only the value that ``jr_mon`` shows while it offers no word can differ. A first step, which took the read position from the slot alone, gave 19 ps on the chip (``make synth-chip``), with the ready still selecting the value register through its load, and was extended to the change above. On the RTL before the latest region changes the full change gave 25 ps on the chip, with the worst path in the column walk of ``jr_evb`` (``u_evb.u_drain.state_q``), and 111 ps on the slice.
* The ``chip`` run missed by 74 ps from the fill count of the payload packer of ``jr_enc`` through its shift select into the accumulator. Once records grew to 118 bits the unit met with 6 ps only, from the same count through the fill adder, the word compare and the encoder stall into the size cap. The packer now also holds the word offset of its fill one-hot, with one-hot bit and byte selects for a two-step record shift, all loaded with the count, and its input register holds for each word offset whether the record completes the word from there. The unit meets with 420 ps at the cost of 712 cells, 144 registers and 136 um2. A first attempt, which took the size compare a stage earlier, made the unit worse and was not kept.
* ``jr_trig`` missed by 41 ps from ``bx_phase_i`` through the scan-group select to the tag age subtraction of ``jr_trig_table``, with the pin budget of 600 ps on the phase. The group is now decoded a cycle ahead into a register from the phase of the cycle before, and the phase reaches only the one-bit valid flag of the scan. An earlier attempt took the same kind of path out of the BC counter of ``jr_trig_bcast``, which keeps its next count in a register of its own (it missed by 47 ps).
* With the group decoded a cycle ahead but still held as a binary number, the unit met with 195 ps, and the slice missed by 11 ps from that register through the group decoder and the select gates to an age subtraction, which synthesis of the flat slice built as a ripple adder. The group is now also held one-hot, so the select gates take a register output directly.

* The matrix configuration crossed from clk_480 to clk_bx in one clk_480 period (region -346 ps, slice -549 ps). ``jr_cfg`` now drives the matrix from a triplicated copy that loads only in the last clk_480 cycle of a BC, under the multicycle exception above.
* The pixel configuration step register of each column drove the clock-gate enables of its 192 regions and its own enable loop (-1,264 ps on the chip). Hold registers now keep the loop, and drive registers, reloaded every cycle from the hold value, drive the columns.
* ``jr_mon`` missed by 56 ps from the phase decode to the shared counter read port. The register slot, the word slot and the pass cycles are now decoded a cycle ahead into registers, and a bound assertion checks them against the phase. A first attempt, which chose the word sequencer's read position from the ready input of the output unit, met at the unit but missed by 317 ps on the chip and was withdrawn.

Triplicated registers
---------------------

``make synth`` checks that every bit of the three copies of each ``jr_tmr_reg`` remains a flip-flop of its own, first in the register record of synthesis and then by name in the written netlist.
``make pnr`` repeats the netlist check on the routed netlist of each block that holds copies.

====================== ============== ========= ========= ================ ======
run                    target         instances copy bits flip-flops found result
====================== ============== ========= ========= ================ ======
``jr_bx_timer``        ``make synth`` 2         48        48               pass
``jr_cmd``             ``make synth`` 8         363       363              pass
``jr_trig``            ``make synth`` 18        16,431    16,431           pass
``jr_cfg``             ``make synth`` 2         471       471              pass
``jr_cal``             ``make synth`` 4         189       189              pass
``slice``              ``make synth`` 41        19,683    19,683           pass
``chip``               ``make synth`` 41        19,683    19,683           pass
``jr_bx_timer`` routed ``make pnr``   2         48        48               pass
``jr_cmd`` routed      ``make pnr``   8         363       363              pass
``jr_trig`` routed     ``make pnr``   18        16,431    16,431           pass
``jr_cfg`` routed      ``make pnr``   2         471       471              pass
``jr_cal`` routed      ``make pnr``   4         189       189              pass
====================== ============== ========= ========= ================ ======

Copy bits count each bit once in each of its three copies.
The ``jr_trig`` rows come from ``make synth-jr_trig`` and ``make pnr-jr_trig`` after its counters, BCR history, per-tag trigger data and read queue were triplicated.
The ``jr_bx_timer``, ``jr_cmd`` and ``jr_cal`` rows come from ``make synth-jr_bx_timer synth-jr_cmd synth-jr_cal`` and ``make pnr`` after the command, timer and calibration state was triplicated.
The ``slice`` and ``chip`` rows come from ``make synth-slice`` and ``make synth-chip`` on the RTL of the last rows of the synthesis table.
Their 41 instances are those of the five units above.
The trigger unit holds 25 of them with 18,603 copy bits, against 18 and 16,431 in the ``jr_trig`` row, which was not run again since its streaming state and the frame fields of its reads were triplicated, and ``jr_cfg`` holds 480 copy bits against 471.
The check fails when a copy flip-flop is missing.
A ``jr_cmd`` netlist from which the flip-flop of ``u_framer.u_lock_state.u_copy_c`` bit 2 had been deleted failed it with that bit named.
A copy of a one-bit register has a flip-flop named ``value_q`` with no index, which the check takes as bit 0.
A ``jr_cal`` netlist without the flip-flop of its one-bit copies failed it with the six copies of ``u_busy`` and ``u_strobe`` named.
The check also fails when a register listed for the top in ``syn/tmr_required.txt`` is not a ``jr_tmr_reg`` of the source, so a register that loses its triplication in the RTL is caught as well.
It lists the 25 registers and arrays of ``jr_trig`` and the 2, 8 and 4 registers of ``jr_bx_timer``, ``jr_cmd`` and ``jr_cal``, each for the unit alone and inside ``jr_top``, so 39 of the 41 instances of the slice and the chip are required.
The two of ``jr_cfg`` are not listed, for the unit or the top.
A record of the ``jr_trig`` source without ``u_bcast.u_bcid_now`` failed it with that register named, and on the slice netlist a copy of the list in which ``u_cmd.u_decode.u_hold_valid`` was misspelt failed it with the misspelt name.

Layout
------

``make pnr`` lays out the 2 x 8 slice unit by unit, from netlists synthesized at the size each unit has in the slice, with the stock OpenROAD-flow-scripts, ``syn/config.mk`` and the SDC files above.
The slice as a whole holds 676,515 cells, far beyond the 40,000 cells up to which a block is laid out whole.
``jr_core_col`` is laid out at 8 region rows, with its 16 regions as macros taken from the ``jr_pix_region`` layout (see below).
Each block goes to ``finish``: routed, filled and merged to GDS.
The routed netlist is then checked for its triplicated registers and proved equal to the RTL of the block at the same size.
Setup (``max``) and hold (``min``) slack are the worst over all path groups, recovery and removal included, after extraction, at the WC corner (SS, 0.63 V, 100 C) and the BC corner (FF, 0.77 V, 25 C).

================= ======= ====== ====== ======== ======= ======== ======= ====== ====== =========== ========
block             cells   flops  area   WC setup WC hold BC setup BC hold faults copies equivalence time (s)
================= ======= ====== ====== ======== ======= ======== ======= ====== ====== =========== ========
``jr_pix_region`` 22,025  3,259  2,957  1070     31      1243     10      0      -      proved      132
``jr_core_col``   26,178  944    98,930 114      42      797      9       0      -      proved      121
``jr_bx_timer``   374     54     48     1162     49      1305     10      0      pass   proved      69
``jr_cmd``        3,192   454    411    915      47      1272     11      0      pass   proved      71
``jr_trig``       112,567 16,903 15,089 551      24      1032     10      0      pass   proved      432
``jr_cfg``        4,911   836    678    847      46      1155     16      0      pass   proved      148
``jr_cal``        1,479   211    197    751      44      1111     19      0      pass   proved      69
``jr_evb``        13,633  2,982  1,911  577      29      709      10      0      -      proved      209
``jr_enc``        9,045   1,806  1,280  608      25      724      10      0      -      proved      62
``jr_out``        8,656   1,906  1,536  138      35      498      14      0      -      proved      139
``jr_mon``        10,775  2,504  1,525  444      44      1100     11      0      -      proved      56
================= ======= ====== ====== ======== ======= ======== ======= ====== ====== =========== ========

Every block routed with no faults, met setup and hold at both corners and was proved equal to its RTL.
The rows of ``jr_bx_timer``, ``jr_cmd`` and ``jr_cal`` come from ``make pnr PNR_BLOCKS="jr_bx_timer jr_cmd jr_cal jr_mon"`` after the command, timer and calibration state was triplicated.
The ``jr_mon`` row comes from ``make pnr PNR_BLOCKS=jr_mon SYNTH_THREADS=4`` after its word sequencer was changed to settle a load in the cycle after its slot, on one block alone.
No other block was laid out again on that RTL, and the region RTL has changed since the ``jr_pix_region`` and ``jr_core_col`` rows.
The rows of ``jr_cfg`` and ``jr_evb`` come from ``make pnr PNR_BLOCKS="jr_mon jr_cfg jr_cmd jr_trig jr_evb"``, and ``jr_out`` has not changed since its layout.
The rows of ``jr_pix_region`` and ``jr_core_col`` come from ``make pnr PNR_BLOCKS="jr_pix_region jr_core_col"``.
The ``jr_enc`` row comes from ``make pnr PNR_BLOCKS=jr_enc SYNTH_THREADS=4`` on the RTL of the synthesis table, in 66 s in all.
The encoder is also part of the ``jr_evb`` layout, whose row predates the packer change and the wider records and was not run again.
Its routed netlist was proved equal to its RTL in about 3 s, and a copy with one ``AND2x2`` cell changed to ``OR2x2`` ended with a difference after 4 s.
The ``jr_trig`` row comes from ``make pnr-jr_trig`` after its state was triplicated, which took the block from 29,393 to 112,567 cells and from 4,234 to 15,089 um2.
It is laid out whole, although it is past 40,000 cells, because it has no smaller size and the flow finished it in about seven minutes.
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

Every unit is proved with the strict setting, in which the netlist must match every value of an x of the RTL.
``jr_mon`` and ``jr_trig`` index arrays whose depth is not a power of two, and their RTL once read x past the end (the 7-word banks of the fill histogram at any bin up to 31, and the 80 places of the trigger read queue).
The check then had to show that the pointers never leave the arrays, and it found no proof within its budget: the routed ``jr_mon`` ran out of its 1,800 s and the routed ``jr_trig`` gave no answer after 300 s.
With x taken as a free choice, they were proved in 6 s and 20 s, and with one AND2 cell changed to OR2 both checks ended with a difference (after 55 s and 109 s).

Both now keep every read in range by construction.
The register read of the histogram takes word 0 for a bin past the last word of a bank, and the read queue reads and writes its places through a comparison with each place number, so an address past the last place reads 0.
Under the strict setting, the synthesized ``jr_mon`` at 50 columns was proved in 34 s and its routed netlist at 2 columns in 3 s, and ``make equiv-jr_trig`` proved the synthesized trigger unit in 84 s and ``make pnr-jr_trig`` the routed one in 37 s.
Copies of the two routed netlists with one AND2 cell changed to OR2 ended with a difference after 4 s and 30 s.
After the change of its word sequencer, ``make equiv-jr_mon`` proved the synthesized ``jr_mon`` in 19 s, and ``make pnr PNR_BLOCKS=jr_mon`` proved the routed one.
The other rows of the table were not run again.

===================================== ============== ================================= ========
netlist                               target         result                            time (s)
===================================== ============== ================================= ========
``jr_cmd``, synthesized at full size  ``make equiv`` proved equal                      4
``jr_trig``, synthesized at full size ``make equiv`` proved equal                      84
``jr_out``, synthesized at full size  ``make equiv`` proved equal, 1 macro at its pins 14
``jr_mon``, synthesized at full size  ``make equiv`` proved equal                      19
routed blocks of the slice            ``make pnr``   see the layout table
===================================== ============== ================================= ========

What was not run
----------------

==================================================== ==================================================================================================================
item                                                 reason
==================================================== ==================================================================================================================
Layout of the whole slice                            It holds 676,515 cells, far beyond what a block laid out whole can hold here.
Flat synthesis of the full chip                      Some 180 million cells do not fit in 24 GiB, so the chip is built on abstracts.
Hold in synthesis                                    Synthesis times setup only. Hold is taken from layout.
DRC of the merged GDS                                The platform has no sign-off deck beyond the router, whose fault count is given.
Upsets on the routed netlists                        The simulator crashed when forcing a routed copy flip-flop; ``make netlist-test`` forces them on the synthesized netlists (``doc/gate_level.rst``).
==================================================== ==================================================================================================================
