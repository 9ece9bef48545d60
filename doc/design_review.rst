Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who had only the requirements and the plan.
They worked concrete cases through it and reported faults they could show.
The table keeps each fault, its severity, the fix taken into the design, and the test or run that covers it.
A second review of the plan added DR-13 to DR-16.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-1
     - One lane saturated and reads at 1 MHz. Columns stall on full FIFOs, read tags keep arriving with no handshake, a segment tag queue overflows and the event builder waits forever.
     - critical
     - Read tags are issued to the columns under credits, never more than the segment queue depth outstanding per column.
     - top: ``saturate_1lane``; SVA on the segment queue in the core column checker.
   * - DR-2
     - L + K equal to the staging time in dual-slope mode. The trigger arrives in the BC in which the row moves to the buffer and matches neither, so triggered hits expire uncounted.
     - critical
     - A leaving row stays valid and compared until its entry is written, and the match of that BC is merged into the write.
     - region unit: ``staging_edge`` at L + K = S - 1, S, S + 1 in each mode.
   * - DR-3
     - Trigger at frame position 3 and the read in the next frame. The read reaches the regions first and the column ends the tag empty.
     - critical
     - A read is held until two BCs after its trigger reached the matrix, and the match is evaluated before the pending line.
     - trig unit: ``read_after_trigger``; top: ``read_next_frame``.
   * - DR-4
     - Staging rows held for a fixed time lose 0.2% to 0.4% in linear mode and several percent in dual-slope mode.
     - major
     - A row leaves staging as soon as all its pixels have fallen or saturated, oldest first, one per BC.
     - top: efficiency runs in linear and dual-slope mode.
   * - DR-5
     - An idle region gates the state it needs at wake-up, so the first hit after idle is lost or mislabelled.
     - major
     - Broadcast registers, previous sample, busy flags and the configuration chain stay on the ungated clock, and the gate stays open while a chain shifts.
     - region unit: ``idle_phase``; top: ``matrix_wakeup``.
   * - DR-6
     - A read of an unknown tag, queued behind a backlog, meets a reuse of that tag and drains or frees it.
     - critical
     - Read-queue entries carry an owner bit; only the owner read drains the columns and frees the tag.
     - trig unit: ``unknown_read_reuse``, ``duplicate_read``, ``late_read``.
   * - DR-7
     - Periphery reset with full FIFOs and queued tags leaves credits at zero or stale beats in the FIFOs.
     - critical
     - While the matrix sees the periphery in reset it clears queues, repeaters, skid buffers and flow control; credits restart at the FIFO depth.
     - core column unit: ``periph_reset``; top: ``periph_reset_backpressure``.
   * - DR-8
     - Matrix reset while tags are in flight leaves the event builder waiting for a tag that will never end.
     - critical
     - Every tag issued to the columns is closed with the matrix-reset flag after a FIFO flush, and pending tags are flagged.
     - evb unit: ``matrix_reset``; top: ``matrix_reset_inflight``.
   * - DR-9
     - A ToT-mode write with rows in staging makes them retire at once or never.
     - major
     - The mode is latched per row, and each slot pointer has its own valid bit.
     - region unit: ``mode_change``.
   * - DR-10
     - Loss counters depend on grant and free timing that the plan left open, so no model can match them.
     - critical
     - The specification fixes every such rule, and the model times each decision to the cycle.
     - Exact counter comparison in every top-level test.
   * - DR-11
     - A separate end marker per column and several bubbles per column switch load the event builder to 65% to 85%.
     - major
     - Last-beat flag, empty columns skipped at no cost, at most one lost cycle per column with hits.
     - evb unit: ``switch_cost``; top: latency percentile at the design point.
   * - DR-12
     - The full chip does not fit a flat timing run in 24 GiB.
     - major
     - Hierarchical synthesis and timing; the layout slice is the reduced size.
     - ``make synth``, ``make pnr``.
   * - DR-13
     - Striped lanes carry nothing that marks a common position, so a receiver cannot remove lane skew and events decode as wrong hits.
     - major
     - Alignment stripes with a sequence number at lane start and every ALIGN_PERIOD stripes.
     - out unit: ``lane_skew``.
   * - DR-14
     - Repeated or unknown reads fill the read queue, the owner write of a pending tag is lost and the tag is stranded.
     - critical
     - 64 places are reserved for owner reads and 16 for other reads; further non-owner reads are dropped and counted.
     - trig unit: ``read_queue_flood``.
   * - DR-15
     - A region whose tagged row is still in staging is overtaken by a higher region, which breaks the row-delta code.
     - critical
     - The segment serves the lowest pending region, including one still in staging, and waits for it.
     - core column unit: ``staging_overtake``.
   * - DR-16
     - Synthesis merges the three copies of a triplicated register, and every planned check still passes.
     - major
     - Each copy is a kept instance of its own; the netlist is checked for three copies, and the upset test runs on it.
     - cfg unit: ``upset``; synthesis copy check.
