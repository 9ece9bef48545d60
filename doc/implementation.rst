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

SYNTHESIS_TABLE

The full chip cannot be synthesized flat in 24 GiB, so it is built in three levels.
``jr_pix_region`` is synthesized alone, and its timing abstract (a Liberty model written by the layout tool) stands for each region in ``jr_core_col`` at 96 region rows.
The abstract of that column then stands for each of the 50 columns in ``jr_top`` at 50 x 96, with the whole periphery synthesized in place.
The cell and register counts of the full chip are those of the chip top plus 50 times those of the column, each column counted with 192 times those of the region.

FULL_CHIP_TABLE

Failing paths
~~~~~~~~~~~~~

These paths miss setup in synthesis.
They are to be fixed in the RTL, and the clock is not relaxed.

FAILING_TABLE

Every matrix run fails on the same kind of path.
The matrix configuration (``cfg_i``, from the voted global registers of ``jr_cfg``) reaches the clk_bx logic of every region, which leaves it one clk_480 period across the crossing.
The slowest bits are those of LATENCY, which feed the expiry compare of the latency buffer.
Because a register write can land in any clk_480 cycle, no multicycle exception is valid here.
To fix it, ``jr_cfg`` can load a copy of the matrix configuration only in the last clk_480 cycle of a BC, as ``jr_cfg_pixcfg`` does for its step registers, and the constraints can then give the copy 12 cycles with that reason.
In the full chip the same crossing also has to span a core column of 19.2 mm.

Triplicated registers
---------------------

``make synth`` checks that every bit of the three copies of each ``jr_tmr_reg`` remains a flip-flop of its own, first in the register record of synthesis and then by name in the written netlist.
``make pnr`` repeats the netlist check on the routed netlist of each block that holds copies.

TMR_TABLE

The check fails when a copy flip-flop is missing.
A ``jr_cmd`` netlist from which the flip-flop of ``u_framer.u_lock_state.u_copy_c`` bit 2 had been deleted failed it with that bit named.

Layout
------

``make pnr`` lays out the 2 x 8 slice unit by unit, from netlists synthesized at the size each unit has in the slice, with the stock OpenROAD-flow-scripts, ``syn/config.mk`` and the SDC files above.
The slice as a whole holds about 670,000 cells, far beyond the 40,000 cells up to which a block is laid out whole, and its block queue RAM cannot be placed yet (see below).
Each block goes to ``finish``: routed, filled and merged to GDS.
Setup (``max``) and hold (``min``) slack are the worst over all path groups, recovery and removal included, after extraction, at the WC corner (SS, 0.63 V, 100 C) and the BC corner (FF, 0.77 V, 25 C).

PNR_TABLE

Equivalence
-----------

The equivalence target of ``tools/synth.mk`` proves the synthesized netlist of ``jr_cmd`` and of ``jr_out`` equal to their RTL.
The black box of ``jr_out`` (the block queue RAM) is compared at its pins.

EQ_TABLE

What was not run
----------------

NOT_RUN_TABLE
