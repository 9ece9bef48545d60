Formal proofs
=============

Five parts of the readout are proved at small sizes with SymbiYosys and the ``read_slang`` front end of Yosys: the trigger matching and slot-row ownership of the region buffers, the read drain of a core column, the ownership of tags in the trigger unit, the emptiness of the regions once their column has ended the read of a tag, and the runs of the cluster stage of the encoder.
Each job drives the RTL from a harness in ``dv/formal/<job>/`` whose inputs are free except for the assumptions listed below, so the solver tries every stimulus that the environment allows.
A harness also keeps a shadow of what the ports have done (tags issued, reads handed over, beats sent), and the properties compare the design with that shadow.
Every property is a clocked assertion of one expression, which is the only form the front end takes, and each is also run as a concurrent assertion in simulation (`Assertions in simulation`_).

Running the proofs
------------------

``make formal`` runs every job, and ``make -f dv/formal/formal.mk formal`` runs them without the rest of the flow.
Work folders and logs go to ``$(BUILD_DIR)/formal/``, one line per job reports its result and time as it ends, and the last line gives the counts of passed and failed jobs.
A job passes only when its proof completes.
A counterexample, an induction that does not close, or a run past ``FORMAL_TIMEOUT`` seconds (600 by default) fails the job.
``FORMAL_PARALLEL`` sets how many jobs run at once (2 by default).
Under ``make ci`` the jobs instead take their turns in the job slots that ``make ci`` shares among its steps.

To rerun one job by hand, start SymbiYosys from the job folder, because the paths of its files section are relative to it:

.. code-block:: text

   cd dv/formal/core_col
   sby -f -d ../../../build/formal/core_col_core_col_safety core_col.sby safety

The counterexample of a failed job is in ``engine_0/trace.vcd`` (``trace_induct.vcd`` for an induction step) of its work folder.

Results
-------

A full proof holds for every reachable state.
A bounded proof holds for every trace of the stated length from reset.
An induction depth of *k* means that the assertions of *k* steps in a row imply those of the next.
Each clocked assertion is sampled one cycle late, so no induction closes at a depth below 2.

The times below are wall-clock times of one ``make -f dv/formal/formal.mk formal FORMAL_PARALLEL=2`` run of all 13 jobs on the shared eight-core machine, after the read-emptiness properties and the frame timeout task were added, while other work kept its load average between 18 and 23.
Every job passed.
The whole run took 11 minutes 53 seconds, and the longest job took 4.3 minutes of its 10-minute limit.
An earlier run of the twelve jobs before these additions, four at a time, took 5 minutes 19 seconds.
After the read properties were added to the queue harness, the six trig jobs were run again by one ``make -f dv/formal/formal.mk formal FORMAL_PARALLEL=2`` with ``FORMAL_JOBS`` set to them.
All passed, in 106 s (queue), 84 s (owner), 16 s (table), 42 s (frame), 42 s (frame_timeout) and 171 s (bmc).
The three jobs that read ``jr_trig_stream`` (frame, frame_timeout and bmc) passed again, one at a time, after its phase decode changed.
When the region took time of arrival, its harness grew from two to four slot rows and from nine to 13 pixels, and its two jobs were run again by one such command with ``FORMAL_JOBS`` set to them.
Both passed, in 38 s (prove) and 83 s (cover).
The slot-row properties were then added and the harness grew to six slot rows, and the prove job passed in 61 s, beside a cover run, and the cover job in 81 s alone.
The table keeps the times of the full run.
The stand-in regions of the column proof were then given beat indices and entries of up to four beats, and the tasks ``toa_safety`` and ``toa_bounds`` were added.
The seven core_col jobs were run again by one ``make -f dv/formal/formal.mk formal FORMAL_PARALLEL=2`` with ``FORMAL_JOBS`` set to them, at a load average near 18.
All passed, in 5 minutes 33 seconds: 23 s (safety), 100 s (bounds), 33 s (stream_safety), 242 s (stream_bounds), 16 s (cover), 22 s (toa_safety) and 231 s (toa_bounds).
The rows of the two ToA jobs give the times of that run.
The three enc_cluster jobs came with cluster compression and were run by one ``make -f dv/formal/formal.mk formal FORMAL_PARALLEL=2`` with ``FORMAL_JOBS`` set to them, at a load average near 18.
All passed, in 28 seconds, and their rows give the times of that run.
The task ``order`` of the region job was added after the release and passed alone in one ``make -f dv/formal/formal.mk formal`` with ``FORMAL_JOBS`` set to it, at a load average near 25, and its row gives that time.
In a run of the three region tasks side by side just before, on the harness with the new task, ``prove`` and ``cover`` passed in 249 s and 469 s, and ``order``, then at the size of ``prove``, ran past the 600 s limit and failed.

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
     - 29 s
   * - core_col bounds
     - ``jr_col_segment``, ``jr_col_output``
     - as above
     - smtbmc bitwuzla
     - full (26-induction)
     - pass
     - 106 s
   * - core_col stream_safety
     - ``jr_col_segment``, ``jr_col_output``
     - as above, up to 3 beats per region and tag
     - smtbmc yices
     - full (4-induction)
     - pass
     - 18 s
   * - core_col stream_bounds
     - ``jr_col_segment``, ``jr_col_output``
     - as above
     - smtbmc bitwuzla
     - full (k-induction, depth 40)
     - pass
     - 4.3 min
   * - core_col toa_safety
     - ``jr_col_segment``, ``jr_col_output``
     - as above, up to 4 beats per region and tag
     - smtbmc yices
     - full (4-induction)
     - pass
     - 22 s
   * - core_col toa_bounds
     - ``jr_col_segment``, ``jr_col_output``
     - as above
     - smtbmc bitwuzla
     - full (k-induction, depth 40)
     - pass
     - 3.9 min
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
     - 22 s
   * - trig queue
     - ``jr_trig_queue``
     - 80 places
     - smtbmc bitwuzla
     - full (2-induction)
     - pass
     - 190 s
   * - trig owner
     - ``jr_trig_queue``
     - 80 places
     - smtbmc bitwuzla
     - full (2-induction)
     - pass
     - 85 s
   * - trig frame
     - ``jr_trig_stream``, ``jr_trig_table``
     - 64 tags, every frame length
     - smtbmc yices
     - full (3-induction)
     - pass
     - 48 s
   * - trig frame_timeout
     - ``jr_trig_stream``, ``jr_trig_table``
     - as above, BCs counted, any tag timeout
     - smtbmc bitwuzla
     - full (3-induction)
     - pass
     - 54 s
   * - trig bmc
     - ``jr_trig``
     - 64 tags, 80 queue places
     - abc bmc3
     - 12 clk_480 cycles
     - pass
     - 229 s
   * - pix_region prove
     - ``jr_region_staging``, ``jr_region_compress``, ``jr_region_lbuf``
     - 4 entries, 6 slot rows, latency 0 to 1,023
     - smtbmc bitwuzla
     - full (2-induction)
     - pass
     - 113 s
   * - pix_region order
     - ``jr_region_staging``, ``jr_region_compress``, ``jr_region_lbuf``
     - 3 entries, 4 slot rows, with the rules of triggers and reads of `Read order of a started entry`_
     - smtbmc bitwuzla
     - full (2-induction)
     - pass
     - 109 s
   * - pix_region cover
     - ``jr_region_staging``, ``jr_region_compress``, ``jr_region_lbuf``
     - as above
     - smtbmc bitwuzla
     - 16 BCs
     - pass
     - 4.2 min
   * - enc_cluster runs
     - ``jr_enc_cluster_runs``, ``jr_enc_cluster_slots``
     - 2 core columns of 6 region rows
     - abc pdr
     - full (PDR)
     - pass
     - 25 s
   * - enc_cluster hits
     - ``jr_enc_cluster_runs``, ``jr_enc_cluster_slots``
     - as above, one watched pixel in each pixel column
     - smtbmc bitwuzla
     - full (3-induction)
     - pass
     - 20 s
   * - enc_cluster cover
     - ``jr_enc_cluster_runs``, ``jr_enc_cluster_slots``
     - as above
     - smtbmc yices
     - 14 clk_480 cycles
     - pass
     - 8 s

The region cover task reaches a legal expiry at latency 0 in BC 14, which shows that the region assumptions leave expiry reachable, the last beat of an entry of four slot rows in BC 7, and a row dropped for want of slot rows while every slot row is held, with an entry free, in BC 5.
The cluster cover task reaches a run of 16 pixels in cycle 7, and by cycle 5 an open run longer than a region, a run ended in the other region column, an event end that ends runs and a watched pixel in an item that has left the stage.

Column drain
------------

The harness ``tb_core_col_formal`` builds a column of two segments wired as in ``jr_core_col``: a lower segment with two regions and an upper segment with one, each with its tag queue and repeater, and the column output with its credits.
The regions are formal stand-ins (``jr_region_standin``).
When a read tag enters the column, each stand-in takes a free choice of zero, one or two beats for it (up to four in the ToA tasks) and of a staging wait of up to two BCs.
It pends while it holds beats for its segment's head tag, is ready once the staging wait has run out, and may drop the tag while still in staging, as a row that finds the buffer full does.
The periphery FIFO of eight beats is a counter, popped by any number of beats per BC, and the pops of one BC come back as credits in the next.
Tags are limited to four values, which is enough because at most four are outstanding and each is distinct.

The environment obeys these rules:

* a read tag enters the column only while fewer than four are outstanding (sent and not yet closed by a last beat or empty marker at the column output), and never while it is itself outstanding;
* the FIFO is popped at least once in every two BCs in which it holds a beat;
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
   * - ``closed_done_f``
     - A tag is closed only after every region has been done with it (`Regions empty after a read`_).
   * - ``grant_ready_f``
     - Only a ready region is granted.
   * - ``drain_bound_f``
     - A pending region is granted within 16 BCs.
   * - ``close_bound_f``
     - The oldest outstanding tag is closed within 22 BCs of becoming the oldest.

Both bounds hold with four tags outstanding, up to six beats per tag, a staging wait on every tag and the output stalled for credit.
With a FIFO popped in every BC and a staging wait of one BC, the drain bound drops to 10 BCs.
The helper properties ``order_ok_f``, ``low_queue_ok_f``, ``high_queue_ok_f``, ``path_ok_f``, ``region_ok_f`` and ``done_ok_f`` state the column state against the outstanding tags (queue contents, beats in flight, held beats, regions done), and make both inductions close.
The bounds task takes every property of the safety task as an assumption, which is sound because the safety task proves them for the same harness and environment.
It leaves out ``closed_done_f`` and its helper ``done_ok_f``, on which no bound depends, so the region done marks add nothing to its state.
Run side by side at the same load, the streaming bounds task took 311 s with this harness and 308 s with the harness before the done marks were added.
Its base case then takes about a sixth of the time, but the bounds hold only when both tasks pass.
The streaming tasks ``stream_safety`` and ``stream_bounds`` repeat the safety and bounds tasks with stand-ins that take up to three beats per tag and may wait on staging again after any grant, as a region with several entries of one tag does.
In this harness the drain bound becomes 18 BCs and the close bound 25 BCs; a close bound of 24 BCs was left undecided at depth 40.
In general a region then waits for at most two beats for every entry of the tag in each lower region of its segment, plus the pipeline and the longest staging wait of a row that holds the tag.
The ToA tasks ``toa_safety`` and ``toa_bounds`` repeat the safety and bounds tasks in triggered mode with stand-ins that take up to four beats per tag, the beats of one entry of four slot rows, which a region with all 16 pixels hit and ToA stored sends.
Each beat carries its index in the entry.
In this harness the drain bound becomes 17 BCs and the close bound 27 BCs, proved by 40-induction; a close bound of 26 BCs was left undecided at that depth.
So with ToA a region waits for at most four beats for the entry of each lower region of its segment, plus the pipeline and the staging wait.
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
It also checks the way from the event builder to the broadcast word, with the builder free to accept an offered read in any cycle.
An owner read that the builder accepts goes on the word loaded in phase 11 of that BC unless the matrix is seen in reset first, and no other read goes on it (``read_word_f``).
No owner read is accepted or started while another waits for its word (``read_once_f``), and an owner read offered across a cycle with the matrix seen in reset carries the MATRIX_RESET flag (``read_flag_f``).
The helpers ``queue_ok_f``, ``groups_ok_f`` and ``copies_ok_f`` relate the pointers, counts and triplicated copies to the reads in the live places.
``copies_ok_f`` covers every triplicated register of the queue: its state, its 80 places, the settle count, the descriptor offered to the event builder and the read waiting for the broadcast word.
The queue task proves the push check, the three read properties and the helpers.
The owner task proves ``owner_once_f`` with those four as assumptions, which is sound because the queue task proves them for the same harness and environment, so the owner property holds only when both tasks pass.
A queue fault that keeps an owner read at the head after its hand-over shows why: it passes the owner task, whose assumptions it breaks, and fails the queue task.
The harness marks a place as live by comparing it with the read and write pointers.
While it found each place by subtracting the read pointer, the induction did not close in 15 minutes.

The frame harness ``tb_trig_frame_formal`` joins the streaming mode control ``jr_trig_stream`` to the tag table, with the BCID and the trigger and read commands free.
It proves the statement of tag uniqueness for frames as it stands: a tag is not given to a new frame until the read of its previous frame has ended (``frame_unique_f``).
A read has ended when the event builder frees its tag, which the specification places in the cycle in which the event end of the owner event enters the block queue of the output unit (interface specification, section Tags).
The harness takes the free as an input that the event builder may give only for a tag whose owner read the table has pushed, the rule that ``free_owner_a`` checks in simulation.
``frame_read_owner_f`` adds that every owner read of a frame's tag is the read that the frame queued as it ended, never a read command or a tag timeout, so the read whose end frees the tag is the frame's own.
The table properties above are restated over frames and command triggers together.

The task ``frame`` takes the BC count free in every cycle and the tag timeout off.
The task ``frame_timeout`` counts BCs from a free start, once per BC as the BC timer does, and takes the tag timeout free in every cycle, so its proof also shows that a frame's tag is never timed out while its frame is open, at any timeout.
The helpers ``scan_ok_f``, ``search_ok_f``, ``frame_ok_f`` and ``copies_ok_f`` relate the timeout scan, the pipelined tag search, the running frame and the triplicated copies to the tag states, and make the induction close.
In ``frame_timeout`` the helper ``frame_time_ok_f`` adds that every pending tag with the stream mark is the open frame's, and that the trigger time of that tag, and of every tag that the search of a new frame can take, is 13 BCs ahead of the BC count, so the timeout scan finds a negative age for each of them.
With the sign test removed from the timeout scan of a copy of ``jr_trig_table`` (a negative age taken as expired), ``frame_timeout`` fails and ``frame`` still passes.
That failure is in the induction step and gives no trace from reset, because the shortest such trace is about 40 clk_480 cycles long, and bounded runs toward that length (smtbmc with bitwuzla, and abc bmc3) reached fewer than ten cycles in a few minutes and were stopped.

The unit harness ``tb_trig_formal`` drives ``jr_trig`` with the broadcast unit replaced by a cut point, so the BC count, the BCID and the matrix-reset marks it returns are free in every cycle.
It checks the table properties end to end, that no tag has two owner reads anywhere between the table and the event builder (``owner_once_f``), that every tag in reading has one (``owner_reading_f``), and that every queued or handed owner read belongs to a tag in reading (``owners_reading_f``).
Its bound of 12 clk_480 cycles is one BC from reset, which holds a trigger from any starting phase and its table entry but not the read of its tag.
The read, the hand-over and the reuse of a tag are covered by the table, queue and owner proofs, and end to end only by the simulation copies.
A bound of 16 cycles took more than four times as long.

Region trigger matching
-----------------------

The job ``pix_region`` drives the staging rows, the compressor and the latency buffer of one region with four entries and six slot rows.
The trigger latency is chosen freely in reset and then held, so the proof covers every latency from 0 to 1,023.
Edges arrive on 13 pixels, which with ToA still fill four slot rows, so an entry of four rows and one of two can fill the pool.
Trigger and read tags take two values, and ToT and ToA values are zero because no property depends on them.
The segment grants only a ready region, and every other input is free in every BC, including the ToT mode, the ToA enable and the periphery reset.

The harness keeps a shadow of each staging row (held, and the tag of the first trigger that named it) and of each entry (held, triggered, label and first tag), built from the allocate, leave, match and free events.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``matched_once_f``
     - A trigger names at most one staging row or entry.
   * - ``expiry_in_time_f``
     - No untriggered entry is freed before its trigger window has passed.
   * - ``expiry_bound_f``
     - No open row or waiting entry is kept beyond the BC after its window ends.
   * - ``slots_owned_f``
     - Every slot row in use belongs to exactly one entry, and no free slot row belongs to any.
   * - ``slot_single_owner_f``
     - No slot row is held by two entries, or twice by one.
   * - ``slot_used_union_f``
     - The slot rows marked in use are exactly the rows of the held entries.
   * - ``slot_release_once_f``
     - In a BC in which entries are freed, each slot row of a freed entry is released once, and no other row is released.
   * - ``first_tag_kept_f``
     - A triggered row or entry keeps the tag of its first trigger, also when the row moves into the buffer, and a beat carries the read tag.
   * - ``state_known_f``
     - An entry is free, waiting or triggered exactly as the shadow has it, so it is never free and triggered at once and never takes the unused state code.
   * - ``occupancy_known_f``
     - The occupancy output counts the entries held after this BC and never exceeds the entry count.
   * - ``oldest_served_f``
     - A beat comes from the earliest entry of the read tag, never before an earlier staging row of the tag, and every later beat of an entry comes before any other entry.
   * - ``done_empty_f``
     - A region done with the read of a tag holds no triggered row or entry of the tag until a trigger of the tag reaches it again (`Regions empty after a read`_).

The helpers ``labels_distinct_f`` (open rows and waiting entries have distinct labels), ``rows_known_f`` (each row agrees with its shadow, free rows are clear and the row order is strict), ``entries_known_f`` (each held entry has its shadow label and free entries are clear) and ``started_known_f`` (an entry with beats sent is triggered, holds the slot row of its next beat and is the only such entry of its tag, and the slot rows of every entry are valid from the first) make the induction close.

The proof leaves out the pixel front end, the clock gate, the hit and loss counts of the report, and the packing of ToT and ToA values into slots.
A buffer of 24 entries and 24 slot rows repeats the same logic per entry, but it is proved only at the small size.

Read order of a started entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The latency buffer ranks a started entry, one whose first beats have left, ahead of every other row and entry of the read tag, so that its remaining beats follow before any other entry (``oldest_served_f``).
The task ``order`` of the same job proves that this priority never decides in the system: a started entry already lies before every other triggered row and entry of its tag, within half the timestamp span, and no other row or entry of the tag shares its window (``started_earliest_f``).
The priority stays in the RTL.

The property holds only under three rules of the system, which this task adds to the environment of ``prove``:

* a non-discard trigger of a tag reaches the region only outside the BCs in which its segment reads the tag (step 3 of `Regions empty after a read`_, ``no_trigger_in_read_a`` in simulation);
* the triggers of a tag, from its first until the region is done with its read or the periphery is reset, name windows in ascending order, all within half the timestamp span (1,024 BCs) of the first, because a tag names one window in triggered mode and the windows of one frame in streaming mode, and is not given to a new trigger or frame before the read of the last has ended (`Tag ownership`_);
* the segment keeps its read tag in the BC after one in which the region pends, as its tag queue pops only once no region pends.

The second rule follows from the tag proofs, and the third from ``jr_col_segment``, whose tag queue pops only after a BC in which none of its regions pends, while a region done with a tag cannot pend for it again under the first rule (``done_empty_f``).
Neither of the two is checked in simulation.
Because the task only adds assumptions, every property of ``prove`` holds in it too, so the task takes them as assumptions and proves the three new ones.
The task runs on a region of three entries and four slot rows, where one entry of four slot rows still fills the pool.
At the size of ``prove`` (four entries, six slot rows) the same proof passed when SymbiYosys was run on it directly, in 575 s on the loaded machine (134 s of processor time), too close to the 600 s limit of ``make formal``.
The helpers ``tag_span_known_f`` (every triggered row and entry of a tag lies between the first and the last trigger of the tag, and no two share a window) and ``started_read_f`` (a started entry is always of the tag that the segment reads) make the induction close.

Two faults were planted in scratch copies of ``jr_region_lbuf``, and ``make test`` ran ``tb_pix_region``, ``tb_core_col`` and ``tb_core_col_stream`` in each copy with their usual seeds.
With the priority of a started entry removed from the read order, all three pass, with no assertion failing, as the proof predicts.
With the entries of the read tag ranked latest first, ``started_earliest_a`` fails on every seed of ``tb_pix_region`` (137, 114 and 116 times) and ``tb_core_col_stream`` (556 and 679 times), beside ``select_oldest_a`` and ``ascending_beats_a``, while ``tb_core_col``, whose regions hold one entry per tag, passes.

Regions empty after a read
--------------------------

Once a core column has ended the read of a tag, no region of the column holds a triggered staging row or latency buffer entry of that tag.
This matters most in streaming mode, where a region holds up to one entry per window of a frame and none of them expires.
The proof is split at the ports between a region and its segment, where both see the read valid, the read tag and the region's pend line.
A region is *done* with a tag in a BC in which its segment reads the tag, the periphery is not in reset, and the region does not pend.

1. The region proof (``done_empty_f`` in the job pix_region prove) shows that from that BC on, the region holds no triggered row or entry of the tag until a trigger of the tag without the discard flag reaches it.
   It runs on the real staging rows, compressor and latency buffer at the size of `Region trigger matching`_: three staging rows, four entries, six slot rows, 13 pixels and two tags.
   Triggers of either tag arrive in any BC, so a region holds several entries of one tag, as in streaming mode.
   The harness forms the pend line from the staging rows and the latency buffer as ``jr_pix_region`` does.
2. The column proof (``closed_done_f`` in the jobs core_col safety and stream_safety) shows that the column output closes a tag, with its last beat or empty marker, only after every region of the column has been done with the tag since the tag was sent to the column.
   It runs on the harness of `Column drain`_ (two segments, 2 + 1 stand-in regions, four tags) in triggered and in streaming mode.
3. Between the BC in which a read tag reaches the segments and the BC in which the column closes it, no trigger of that tag without the discard flag reaches the regions.
   The read hold margin keeps a read at least ten BCs behind the last trigger of its tag, and a tag is not given to a new trigger or frame until the event of its read has ended (`Tag ownership`_), which is after every column has closed it.
   This step is not proved here.
   ``no_trigger_in_read_a`` checks it in simulation at every column, and ``read_hold_a`` checks the margin.

At the BC in which the column closes a tag, every region has therefore been done with the tag and has seen no trigger of it since, so none holds a triggered row or entry of it.
Both proofs are full proofs by induction (2-induction for the region, 4-induction for the column), so no depth has to be argued.

Each was checked against a planted fault in a copy of the RTL.
With the staging rows left out of the pend line (``jr_region_staging``), ``done_empty_f`` fails from reset in BC 4.
With a segment that ends its own regions while the lowest pending one still waits on staging (``jr_col_segment``), ``done_ok_f`` fails from reset in BC 5, and with the helpers removed ``closed_done_f`` fails in BC 8.

Cluster stage
-------------

The harness ``tb_enc_cluster_formal`` drives the open runs and run update of ``jr_enc_cluster_runs`` and the ended runs of ``jr_enc_cluster_slots``, which together make the item of each record of a clustered event (interface specification, sections Runs and Items).
The stage takes an item in every cycle in which it advances, and the advance is free, so the stage may hold for any number of cycles.
The flags of each event start are free, so events with and without CLUSTERED and discard reads follow each other.
Two core columns of six region rows hold runs of 16 pixels and a run that climbs through every region row.
The records carry no slot rows, because no property depends on the ToT and ToA fields.

The environment obeys these rules, which the event builder keeps and ``jr_evb_chk`` checks in simulation:

* items come as an event start, records and an event end, and records only inside an event;
* every record has at least one hit, and the records of an event ascend by core column and, within a column, by region;
* the last record of a core column's part carries ``column_last``, and the next record, if any, belongs to a later core column.

An event may end before the last record of a column, as one cut by a matrix reset does.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``watch_once_f``
     - Every hit of a record taken in a clustered event is in exactly one place: the open run of its pixel column, a run ended by the record in the update register, or a run of an item that has left the stage. A pixel without a hit is in no run.
   * - ``item_hits_f``
     - The hit count of an item, which a TRUNCATED report and the event end count, is the number of pixels of its runs.
   * - ``ended_length_f``
     - Every run ended holds 1 to 16 pixels.
   * - ``open_runs_f``
     - An open run holds at least one pixel, lies in the core column of the last record, and ends at the top row of the last record of its region column. No run is open outside a clustered event or after the last record of its column's part.
   * - ``last_record_closes_f``
     - No run is open after the update of the last record of a core column's part or of the event end.
   * - ``start_closed_f``
     - No run is open when an event starts.

An open run holds at most 15 pixels, the most its length field takes.
The harness watches one pixel in each pixel column, at a core column and a pixel row that the solver picks freely and then keeps, so ``watch_once_f`` holds for every pixel.
Summed over all pixels it gives the count: the hits taken equal the pixels of the items that have left, of the update register and of the open runs.
A direct proof of that sum with per-column counters was tried and did not close, by 3-induction or PDR, within several minutes, so the job proves the statement per pixel.
The helpers ``watch_taken_place_f`` (a watched pixel taken lies in a region the event has passed), ``clustered_f`` (the stage holds the event's CLUSTERED flag as the harness does) and ``last_rows_f`` (the last region row of each region column lies below the last region) make the induction close.
The task hits takes every property of the task runs as an assumption, which is sound because runs proves them for the same harness and environment, so the properties hold only when both tasks pass.

Each of these faults, planted in a copy of the RTL, failed the job: the other region column left open at the last record (runs, ``last_record_closes_f`` and ``open_runs_f``), a run that grows to 17 pixels (runs, ``ended_length_f``), the runs of the other region column left out of the item's hit count (hits, ``item_hits_f``), and a run that reaches 16 pixels and is not sent (hits, ``watch_once_f``).
The two hits faults fail in the induction step at depth 3 without a trace from reset, which the job counts as a failure.

The proof stops at the item.
The packer keeps or drops each item whole under the size cap, and that decision, the TRUNCATED report of a dropped item, the run record codes with their row steps and the join of run records into the item's bits (``jr_enc_cluster_item``) are checked only in simulation.

Assertions in simulation
------------------------

Each formal property also runs in the simulator, either in a copy bound to the design or in the harness itself.
The copies refer only to the design, so where the harness had a shadow or a stand-in, the copy keeps its own.
The drain bound becomes a bound on the BCs in which a region waits while a lower region is granted, which is two beats per lower region plus the beats beyond two of a lower region that sends more (an entry with ToA, or several entries in streaming mode), and the close bound leaves out BCs without credit or with a row in staging, because a simulation has no bound on either.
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

The queue property ``push_room_f`` is checked by ``queue_not_full_a`` of ``rtl/sva/jr_trig_chk.sv``, and the region properties ``matched_once_f``, ``expiry_in_time_f`` and the occupancy range by ``jr_pix_region_chk``.
The properties of reads and frames have their copies in the bound checkers of ``rtl/sva``, so they run in every unit and top-level test that binds the checkers:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - property
     - copy
     - checker
   * - ``done_empty_f``
     - ``done_empty_a``
     - ``jr_pix_region_chk``
   * - ``slots_owned_f``
     - ``slot_single_owner_a``, ``slot_used_union_a``
     - ``jr_pix_region_chk``
   * - ``slot_single_owner_f``
     - ``slot_single_owner_a``
     - ``jr_pix_region_chk``
   * - ``slot_used_union_f``
     - ``slot_used_union_a``
     - ``jr_pix_region_chk``
   * - ``slot_release_once_f``
     - ``slot_release_once_a``
     - ``jr_pix_region_chk``
   * - ``started_earliest_f``
     - ``started_earliest_a``
     - ``jr_pix_region_chk``
   * - ``closed_done_f``
     - ``closed_done_a``
     - ``jr_core_col_chk``
   * - step 3 of `Regions empty after a read`_
     - ``no_trigger_in_read_a``
     - ``jr_core_col_chk``
   * - ``frame_read_owner_f``
     - ``frame_read_owner_a``
     - ``jr_trig_chk``
   * - ``read_word_f``
     - ``read_kept_a``, ``read_only_a``
     - ``jr_trig_chk``
   * - ``read_once_f``
     - ``read_single_a``, ``owner_after_read_a``
     - ``jr_trig_chk``
   * - ``read_flag_f``
     - ``read_flag_a``
     - ``jr_trig_chk``

``frame_unique_f`` itself is checked by ``frame_unique_a`` of ``jr_trig_tags_sva``, which only the trigger unit test binds.
A region copy keeps a done mark for each of the 64 tags, and the column copy one for each region and tag.
Each copy failed the unit test of its unit on the planted fault of its proof (``tb_pix_region``, ``tb_core_col_8``), and ``frame_read_owner_a`` failed ``tb_jr_trig`` on a copy of ``jr_trig_table`` in which a read command can own a frame's tag.
The helper properties of the harnesses compare the design with harness shadows only, and run in simulation only in the region and cluster stage harnesses.

The read descriptor hand-over is checked from both sides.
``desc_stable_a`` and ``desc_flag_a`` of ``jr_trig_chk`` and ``desc_hold_a`` of ``jr_evb_chk`` state the same rule: while the event builder has not accepted an offered read, every field stays as it is except MATRIX_RESET, which can only rise (interface specification, section Tags).
The event builder of the chip accepts every owner read in the cycle in which it is offered, so in the top-level tests only non-owner reads wait.
Owner reads wait in the trigger unit test, whose stand-in builder delays them, but ``jr_evb_chk`` is bound to ``jr_evb`` and that test has none.
``jr_evb_chk`` was therefore instantiated on the descriptor port of ``tb_jr_trig`` in scratch copies of the tree, with its bind removed and the ports that the rule does not read tied off, and ``make test TESTS=unit/trig/tb_jr_trig`` was run in each copy with seeds 1 and 2:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - copy
     - result
   * - ``desc_hold_a`` as it stood in release 1.2 (the whole descriptor stable), RTL unchanged
     - fails, 14 times on each seed, on owner reads that take MATRIX_RESET while they wait
   * - ``desc_hold_a`` restated, RTL unchanged
     - passes on both seeds
   * - restated, and a waiting owner read in ``jr_trig_queue`` toggles its flag in every cycle with the matrix seen in reset
     - fails on both seeds (107 and 99 times), beside ``desc_flag_a`` and ``read_flag_a``
   * - restated, and a waiting owner read in ``jr_trig_queue`` steps its tag in every such cycle
     - fails on both seeds (212 and 235 times), beside ``desc_stable_a``

Four tests run the copies of ``dv/formal`` and the helpers of the region and cluster stage harnesses:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - test
     - what it runs
   * - ``unit/core_col/tb_core_col``
     - The core column unit testbench (16 region rows, 14 tests) with both drain copies bound.
   * - ``unit/trig/tb_jr_trig``
     - The trigger unit testbench (5 tests) with the tag copy bound.
   * - ``formal/pix_region/tb_pix_region_formal_sim``
     - The region harness ``tb_pix_region_formal`` with every property and helper, driven for 40,000 BCs by a random environment that grants only a ready region.
   * - ``formal/enc_cluster/tb_enc_cluster_formal_sim``
     - The cluster stage harness ``tb_enc_cluster_formal`` with every property, helper and assumption, driven for 200,000 cycles by random events in the event builder's order.

The region run takes a latency from 0 to 24 or from 16 to 1,023 by seed and aims triggers at waiting rows and entries, fewer at long latency so that some still expire.
It fails if it reaches no row match, entry match, expiry or drain.
Each of these faults planted in the latency buffer failed the run on every seed tried: a triggered entry that takes a second tag, an expiry one BC early or one BC late, an occupancy that counts the entries before this BC's steps, and a slot row kept after its entry expires.
A staging row that takes a second trigger failed only one seed in three, because at long latency a trigger rarely meets a row still in staging, but the proof catches it.

The cluster stage run fails if it reaches no run of 16 pixels, no run ended in the other region column or no event with the watched pixel sent.
The faults of the other region column left open and of a run of 16 pixels not sent each failed it on seed 1.
