Formal proofs
=============

Three parts of the readout are proved at small sizes with SymbiYosys and the ``read_slang`` front end of Yosys: the trigger matching of the region buffers, the read drain of a core column, and the ownership of tags in the trigger unit.
Each job drives the RTL from a harness in ``dv/formal/<job>/`` whose inputs are free except for the assumptions listed below, so the solver tries every stimulus that the environment allows.
A harness also keeps a shadow of what the ports have done (tags issued, reads handed over, beats sent), and the properties compare the design with that shadow.
Every property is a clocked assertion of one expression, which is the only form the front end takes, and each has a concurrent copy for simulation (`Assertions in simulation`_).

Running the proofs
------------------

``make formal`` runs every job, and ``make -f dv/formal/formal.mk formal`` runs them without the rest of the flow.
Work folders and logs go to ``build/formal/``, one line per job reports its result and time as it ends, and the last line gives the counts of passed and failed jobs.
A job passes only when its proof completes.
A counterexample, an induction that does not close, or a run past ``FORMAL_TIMEOUT`` seconds (1800 by default) fails the job.
``FORMAL_PARALLEL`` sets how many jobs run at once (2 by default).

To rerun one job by hand, start SymbiYosys from the job folder, because the paths of its files section are relative to it:

.. code-block:: text

   cd dv/formal/core_col
   sby -f -d ../../../build/formal/core_col_core_col_safety core_col.sby safety

The counterexample of a failed job is in ``engine_0/trace.vcd`` (``trace_induct.vcd`` for an induction step) of its work folder.

Results
-------

A full proof holds for every reachable state.
A bounded proof holds for every trace of the stated length from reset.
The times were taken with two jobs at a time on a shared eight-core machine.
They grow severalfold when the machine is loaded: with a load average of 20 and swapping, the bounds and bmc jobs ran past the 30-minute limit.

.. list-table::
   :header-rows: 1
   :widths: 15 18 19 12 14 10 12

   * - job
     - unit
     - size
     - engine
     - depth
     - result
     - time
   * - core_col safety
     - ``jr_col_segment``, ``jr_col_output``
     - 2 segments, 2 + 1 regions, 4 tags
     - smtbmc yices
     - full (4-induction)
     - pass
     - 11 s
   * - core_col bounds
     - ``jr_col_segment``, ``jr_col_output``
     - as above
     - smtbmc yices
     - full (26-induction)
     - pass
     - 6 min
   * - core_col cover
     - ``jr_col_segment``, ``jr_col_output``
     - as above
     - smtbmc yices
     - 24 BCs
     - pass
     - 18 s
   * - trig table
     - ``jr_trig_table``
     - 64 tags
     - smtbmc yices
     - full (3-induction)
     - pass
     - 7 s
   * - trig queue
     - ``jr_trig_queue``
     - 80 places
     - smtbmc yices
     - 3-induction
     - undecided
     - 15 min (limit)
   * - trig bmc
     - ``jr_trig``
     - 64 tags, 80 queue places
     - abc bmc3
     - 16 clk_480 cycles
     - pass
     - 3.5 min
   * - pix_region prove
     - ``jr_region_staging``, ``jr_region_lbuf``
     - 4 entries, 2 slot rows
     - smtbmc bitwuzla
     - 14 BCs
     - pass
     - 6 min

Column drain
------------

The harness ``tb_core_col_formal`` builds a column of two segments wired as in ``jr_core_col``: a lower segment with two regions and an upper segment with one, each with its tag queue and repeater, and the column output with its credits.
The regions are formal stand-ins (``jr_region_standin``).
When a read tag enters the column, each stand-in takes a free choice of zero, one or two beats for it and of a staging wait of up to two BCs.
It pends while it holds beats for its segment's head tag, is ready once the staging wait has run out, and may drop the tag while still in staging, as a row that finds the buffer full does.
The periphery FIFO of eight beats is a counter, popped by any number of beats per BC, and the pops of one BC come back as credits in the next.
Tags are limited to four values, which is enough because at most four are outstanding and each is distinct.

The environment obeys these rules:

* a read tag enters the column only while fewer than four are outstanding (sent and not yet closed by a last beat or empty marker at the column output), and never while it is itself outstanding;
* in the bounds task, the FIFO is popped at least once in every two BCs in which it holds a beat (safety holds for any pops);
* a staging wait counts down only while its tag is at the head of the segment, and lasts at most two BCs.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``low_queue_room_f``, ``high_queue_room_f``
     - A segment tag queue has room for every read tag sent under the credit rule.
   * - ``credit_sum_f``
     - Credits, the beat in the output register, beats in the FIFO and credits on their way back add up to eight.
   * - ``beat_order_f``
     - Every beat leaves for the oldest outstanding tag.
   * - ``closed_drained_f``
     - A tag is closed only after every region has sent all its beats for it.
   * - ``grant_ready_f``
     - Only a ready region is granted.
   * - ``drain_bound_f``
     - A pending region is granted within 16 BCs.
   * - ``close_bound_f``
     - The oldest outstanding tag is closed within 22 BCs of becoming the oldest.

Both bounds hold with four tags outstanding, up to six beats per tag, a staging wait on every tag and the output stalled for credit.
With a FIFO popped in every BC and a staging wait of one BC, the drain bound drops to 10 BCs.
The helper properties ``order_ok_f``, ``low_queue_ok_f``, ``high_queue_ok_f``, ``path_ok_f`` and ``region_ok_f`` state the column state against the outstanding tags (queue contents, beats in flight, held beats), and make both inductions close.
The cover task runs with a FIFO popped only once in eight BCs and shows that a full tag queue, a beat forwarded from the upper segment, an empty marker, a second beat, a dropped staging row, a credit stall and a wait of four BCs are all reached.

The proof leaves out the broadcast delay stages, the report adders and the configuration chains of ``jr_core_col``, and columns of more than two segments.
Real regions are replaced by the stand-ins, so the proof relies on a region keeping its pend line up, and its beat count fixed, from the moment the read tag reaches its segment, which the read hold margin provides.

Tag ownership
-------------

The tag table and the read queue have harnesses of their own at full size, and the whole unit is proved over a short bound.
All three count the phases 0 to 11 from an arbitrary start, as the BC timer does, and take triggers and reads only in phase 10, never together and not in reset, as the command decoder releases them.
The event builder ends an owner read only after it was handed over, at any time after that.

The table harness ``tb_trig_table_formal`` drives ``jr_trig_table`` alone, with the BC count, the timeout and the BCID inputs free in every cycle, so every timeout age is covered.
The queue and the event builder are an environment that may end an owner read at any time after its push.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``accept_free_f``
     - A tag is never given to a second trigger while it is pending or reading.
   * - ``held_state_f``
     - A tag is pending or reading exactly from the trigger that took it to the end of its owner read.
   * - ``owner_push_once_f``
     - A tag gets a second owner read only after the first has ended.
   * - ``owner_reading_f``
     - A tag is in reading exactly while its owner read is on its way or at the event builder.

The queue harness ``tb_trig_queue_formal`` drives ``jr_trig_queue`` alone and takes the table rules as assumptions: a non-owner read is pushed only while its 16 places are not all taken, and an owner read only for a tag that has none out, so never more than 64.
It checks that a push never lands on a place in use (``push_room_f``) and that the owner read of a freely chosen tag stays in exactly one of the queue places, the head or the event builder until it ends (``owner_once_f``).
Its induction has not closed within 15 minutes, so the job ends undecided and fails.

The unit harness ``tb_trig_formal`` drives ``jr_trig`` with the broadcast unit replaced by a cut point, so the BC count, the BCID and the matrix-reset marks it returns are free in every cycle.
It checks the table properties end to end, that no tag has two owner reads anywhere between the table and the event builder (``owner_once_f``), that every tag in reading has one (``owner_reading_f``), and that every queued or handed owner read belongs to a tag in reading (``owners_reading_f``).
Its bound of 16 clk_480 cycles covers a trigger and the read of its tag in the next BC, but not the reuse of a tag.
The queue is therefore covered in full only by the simulation copies, which check in every cycle that no tag has two owner reads in the queue and that every tag in reading has one.

Region trigger matching
-----------------------

The job ``pix_region`` drives the staging rows, the compressor and the latency buffer of one region with four entries and two slot rows.
It checks that each trigger matches at most one row or entry, that no untriggered entry is freed before its trigger window has passed, and that every slot row in use belongs to exactly one entry.
It is a bounded proof of 14 BCs from reset, and its job file says why that bound reaches the earliest expiry.
It does not check that a triggered entry keeps its first tag, that no entry is both free and triggered, or that the occupancy stays at or below the entry count.

Assertions in simulation
------------------------

Each formal property has a concurrent copy that the simulator runs.
The copies refer only to the design, so where the harness had a shadow or a stand-in, the copy keeps its own.
The drain bound becomes a bound on the BCs in which a region waits while a lower region is granted, which is two beats per lower region, and the close bound leaves out BCs without credit or with a row in staging, because a simulation has no bound on either.
The event-builder rule that the trigger proofs assume (``free_owner_a``) is checked in simulation against the real event builder.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - file
     - module (bound to)
     - belongs in
   * - ``dv/formal/core_col/jr_col_segment_drain_sva.sv``
     - ``jr_col_segment_drain_sva`` (``jr_col_segment``)
     - ``rtl/sva/jr_col_segment_chk.sv``
   * - ``dv/formal/core_col/jr_core_col_drain_sva.sv``
     - ``jr_core_col_drain_sva`` (``jr_core_col``)
     - ``rtl/sva/jr_core_col_chk.sv``
   * - ``dv/formal/trig/jr_trig_tags_sva.sv``
     - ``jr_trig_tags_sva`` (``jr_trig``)
     - ``rtl/sva/jr_trig_chk.sv``

The copies were run with Verilator in the unit testbenches of the core column (16 region rows, 14 tests) and of the trigger unit (5 tests), each with seeds 1 and 2, and held.
