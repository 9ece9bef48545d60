Coverage
========

The line and branch coverage of the RTL, and the hits of the cover properties in the bound checkers, are measured with Verilator over the tests of ``dv/tests.mk``.
Every test is built a second time with ``--coverage-line --coverage-user`` beside its normal build, run on its own default seeds, and the counts of all runs are merged with ``verilator_coverage``.
The figures count the design files of ``rtl/jr_rtl.f`` only, so testbenches, harnesses and the checkers of ``rtl/sva`` add nothing to them.
The goal is 90% of the lines and 90% of the branches of the whole design.

Running
-------

``make coverage`` builds and runs every test, then prints the report.
The build and run of each test report their progress as they go, and the report ends with one line per figure that says MET or MISSED.
Each seed of a test, and each part where a test is split into parts, runs as a job of its own once the test is built.
The two top-level tests are built first, each split into ``JOBS`` compile jobs, as a top-level build followed by its runs takes longest.
The compile jobs of every build take their turns in the job slots of ``make coverage``, or of ``make ci`` under it.
The generated C++ is compiled at ``-O1`` (``COVERAGE_OPT_FAST``) instead of Verilator's ``-Os``, which saves about 40% of the compile time.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - command
     - does
   * - ``make coverage``
     - builds and runs every test with coverage, then reports
   * - ``make coverage-report``
     - reports again from the data of the last run, for instance after a change to the waiver file
   * - ``make coverage COVERAGE_TESTS="unit/lib/tb_jr_lib"``
     - measures the tests named only, which is handy while you close a hole in one unit
   * - ``JOBS=n``, ``BUILD_JOBS=n``
     - builds and runs at a time, and compile jobs per build, as for ``make test``
   * - ``COVERAGE_GOAL=n``
     - the goal in percent (90 by default)

The target fails when the run is incomplete: a build fails, a run crashes or passes its timeout, a run leaves no coverage data, the data cannot be merged, or the waiver file holds a malformed line.
It also fails when a cover property that the waiver file marks as required was never hit.
A figure under the goal alone does not fail the target, and neither does a test that fails its own checks but writes its counts.
Such a test is listed at the end of the report with its failing scenarios, and with a note of whether ``dv/known_issues.txt`` holds the test or each of those scenarios.
``make test`` remains the check that every test passes.

Everything goes to ``build/coverage/``, where you find the files below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - file
     - holds
   * - ``summary.txt``
     - the report as printed
   * - ``holes.txt``
     - every run of uncovered lines, largest first, with the first line of code
   * - ``branches_missed.txt``
     - every branch arm never taken
   * - ``annotated/``
     - each source file with the count of every line, from ``verilator_coverage --annotate``
   * - ``merged.info``
     - the merged counts in lcov format, for ``genhtml`` or an editor
   * - ``<test>/``
     - the build log, the run log of each seed and part, and the data of each run

What is counted
---------------

A line counts when it belongs to a procedural statement, in an ``always`` block or a function.
Continuous assignments and instances carry no count, so a file of instances and assignments alone, such as ``rtl/jr_top.sv``, shows as having no counted code, and an assignment is exercised only as far as the blocks that read it are.
A line is covered when any instance of its module ran it in any test, and a parameterized module counts once over all its parameter sets.

A branch is one arm of an ``if``, ``else if``, ``else``, ``case`` item or ``?:`` operator, and the implicit ``else`` of an ``if`` without one counts as an arm too.
Because Verilator counts the ``case`` items and the ``else if`` arms as lines, the branch figure takes every counted point except plain blocks.

Every test starts from a random state, and combinational blocks run before reset, so an arm inside an ``always_comb`` block can count as taken before any test drives it.
A covered line shows that the code ran, not that a test checked its result.

A cover property is hit when it matched at least once in any run.
The report lists every labelled ``cover property`` of ``rtl/sva``, whether or not a test binds its checker, with one of three states: hit, never hit, or never elaborated.

The cover points of the test plan are directed checks of the top-level scenarios rather than properties.
A scenario fails when its check misses its point, so the report marks a test plan point as confirmed when every scenario named beside it in ``doc/test_plan.rst`` passed in the coverage run.

C++ harnesses
-------------

A SystemVerilog testbench writes its counts at ``$finish``, through the ``main`` that Verilator generates.
A C++ harness never writes them, and the top-level harness builds a fresh model for each scenario, so the coverage build binds ``jr_coverage_writer`` into the design top of every C++ test.
Its ``final`` block calls a DPI function that writes the counts of that model to a numbered file before the harness deletes it.
The harness itself is built unchanged.

Note that a SystemVerilog testbench that stops on ``$fatal`` or on a failed assertion leaves no data, and the target then fails for that run.

The top-level test ``top/jr_top_ci`` runs each of its scenarios as a run of its own from one build, as ``make test`` does.
Once the test is built, its harness lists the scenarios of the ``ci`` suite (``+list=1``), and each is then run alone (``+test=NAME``).
A scenario takes its seed from its place in the whole list, so these runs have exactly the scenarios and seeds of one run of the ``ci`` suite, and a suite added to that list is picked up with no change here.

The 16-row core column test ``unit/core_col/tb_core_col`` runs as three parts from one build, its directed cases (``+group=directed``), its configuration chain and hit-OR cases with one read for the flow check (``+group=chains``) and its random case (``+group=random``), because a run of both the directed and the chain cases ran past the 600 s test limit.
Its streaming cases are a test of their own, ``unit/core_col/tb_core_col_stream``.
``make test`` runs each of the two tests whole.

Waivers
-------

``dv/coverage/waivers.txt`` holds every skipped test, excluded file or line range, and cover property setting, one per line with its reason.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - line
     - effect
   * - ``skip TEST REASON``
     - the test is not built for coverage
   * - ``exclude FILE REASON``, ``exclude FILE:LINE REASON``, ``exclude FILE:FIRST-LAST REASON``
     - the lines are not counted
   * - ``cover MODULE.LABEL required REASON``
     - the target fails when the property is never hit
   * - ``cover MODULE.LABEL optional REASON``
     - the property is reported only

An exclusion that names a file outside ``rtl/jr_rtl.f`` fails the target, and a line range that no longer matches any counted line is reported as a warning.
Keep exclusions to code that cannot run in simulation, never to code that the tests have not reached yet.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - waiver
     - reason
   * - skip ``model/test/test_model``, ``model/test/test_model_random``, ``model/test/test_model_toa``,
       ``model/test/test_model_cluster``
     - The reference model self-tests run around an empty top and hold no design code.
   * - skip ``unit/core_col/tb_core_col_96``
     - The full-height column runs the same modules as ``tb_core_col`` and ``tb_core_col_8`` with more segments, and its coverage build passed 3.7 GB of memory within 90 s of conversion.
   * - exclude ``rtl/lib/asap7/jr_clock_gate.sv``, ``rtl/lib/asap7/jr_ram_1r1w_sync.sv``
     - The ASAP7 cell wrappers are compiled for synthesis only (``JR_SYNTH_ASAP7``), and simulation uses the models in ``rtl/lib``.
   * - required: every labelled cover property of ``rtl/sva``
     - Each is hit today and guards a case that a change to the tests could lose.

Results
-------

The figures below come from the coverage step of one ``.ci/run`` (``make ci JOBS=8``) on a clean checkout with an empty home folder, on an 8-core machine that was running other long simulations at the same time (load average 8 to 20).
The checkout held the RTL with time of arrival as released, and the scenarios before the held-pulse matrix reset scenario and the last fix of the size-cap check of ``toa_saturation_caps_1_lane``.
The step took 42 minutes from the first build to the report, 22 of them for the Verilator build of the top-level harness.
The top-level test ran all 167 scenarios of seed 1 in its nine suites, and every test passed, but the report failed because the new model self-test ``test_model_toa`` wrote no coverage data and was not yet skipped; the skip has been added since, and the figures below are those of that report.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - unit
     - lines
     - branches
   * - ``rtl/matrix``
     - 636 of 636 (100%)
     - 218 of 218 (100%)
   * - ``rtl/periph``
     - 2,148 of 2,148 (100%)
     - 915 of 917 (99.7%)
   * - ``rtl/lib``
     - 69 of 69 (100%)
     - 34 of 34 (100%)
   * - ``rtl/jr_top.sv`` and ``rtl/pkg``
     - 8 of 8 (100%)
     - 6 of 6 (100%)
   * - total
     - 2,861 of 2,861 (100%)
     - 1,173 of 1,175 (99.8%)

Both figures meet the goal of 90%.
The same two branch arms as in release 1.0 are left, both in ``jr_enc_pack.sv``, whose lines moved with time of arrival.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - where
     - what is not reached
   * - ``jr_enc_pack.sv``, hit count
     - The saturation of the 16-bit count of hits sent for the size cap.
   * - ``jr_enc_pack.sv``, block count
     - The saturation of the 16-bit block count of an event.

Both need an event of more than 65,535 hits or blocks, far more than the slices that the tests build can produce, so only a directed test of the encoder alone can reach them.

All eleven cover properties of the checkers are required, and every one was hit.
The streaming properties counted 4,589 further grants of a region for the same read tag (``further_entry_c``) and 163 waits for an older staging row (``older_row_wait_c``).
Every one of the 32 points of the test plan was confirmed, the two reset phase points (a matrix reset first sampled at each clk_480 phase and released at each, and a periphery reset released at each phase with events after it) included.
In an earlier run on a loaded machine the staging-row trigger match (``staging_match_c``) was reached only by the region unit test, and the wait for an older staging row (``older_row_wait_c``) only by the streaming column test and the region unit test, never by the top-level test.

The cluster stage has been measured alone since, on the three tests that reach it, with ``COVERAGE_TESTS="unit/enc/tb_enc unit/enc/tb_enc_cluster unit/evb/tb_evb" make coverage`` and the event builder test built again and reported with ``make coverage-report`` after its file list was fixed.
Every line and branch of ``jr_enc_cluster_runs.sv`` (119 lines, 43 branches), ``jr_enc_cluster_slots.sv`` (288, 64), ``jr_enc_cluster_item.sv`` (76, 18) and ``jr_enc_cluster_rank.sv`` (15 lines) was covered, as was every line of ``jr_enc.sv``, ``jr_enc_pack.sv`` and ``jr_evb_drain.sv``, with only the two saturation arms of the packer missed.
The seven cover properties of cluster compression are required and were all hit: items of one run (37,257) and of 16 runs (135), a run of 16 pixels (12,490), records of one region column in consecutive cycles with runs open (25,356), a cap inside an item longer than one packer part (407), an event end item with hits (774) and a clustered record in the event builder (11,999).
That report fails, as it must, for the required properties of the region and the core column, whose tests it did not run, and the run over every test has not been made with these changes.

Run time
--------

In the release 1.0 run with streaming mode, on a lightly loaded machine, the top-level test took 14 minutes to build and 36 minutes of run time, summed over its eight parts, which run side by side, and the 16-row column test, built in 13 minutes, ran its two seeds in 12 minutes, each as a directed and a random part.
Before its streaming cases became a test of their own, the 16-row column test passed the 600 s limit in ``make ci``, and in a coverage build of that testbench its seed 1 took 421 s of CPU time and 468 s of wall time.
The streaming column test took 13 minutes to build and 3 minutes to run, and every other test less than 15 minutes from build to result.

Every coverage build now compiles its generated C++ at ``-O1`` (``COVERAGE_OPT_FAST``) instead of Verilator's ``-Os``.
Each pair of builds below ran side by side on the shared 8-core machine, so that both saw the same load, and the CPU time is the user and system time that ``/usr/bin/time`` gave for the whole build target, Verilator's conversion included.

.. list-table::
   :header-rows: 1
   :widths: 44 28 28

   * - build
     - ``-Os``
     - ``-O1``
   * - ``top/jr_top_ci``, ``make -j 2 build/coverage/top/jr_top_ci/build.code JOBS=2``, load average about 7
     - 16.1 CPU minutes, 617 s
     - 8.8 CPU minutes, 347 s
   * - ``unit/core_col/tb_core_col`` (321 MB of C++), ``make -j 1 build/coverage/unit/core_col/tb_core_col/build.code``, load average about 20
     - 25.8 CPU minutes, 3,333 s
     - 16.9 CPU minutes, 2,789 s

At ``-O1`` the top-level scenarios run about a quarter slower: six of them took 305 s of CPU time in all against 245 s at ``-Os`` (``pixel_config``, ``readout_stuck``, ``idle_matrix_wake``, ``calibration``, ``toa_random_7`` and ``e2e_design_point_4_lanes``, each from both builds side by side).
The 168 scenarios took 3,499 s at ``-O1`` in the 2-core CI run, so they lose about 11 CPU minutes where the top-level build saves 7, but the build comes first on the longest chain of the run, which counts more when there are cores to spare.
In the unit tests the build time dominates, so ``-O1`` saves time there on any number of cores.

Mutants
-------

A mutant is a one-line fault planted in a copy of the RTL.
``dv/mutants/mutants.csv`` keeps each row as its file, line, old text, new text and killing test, and ``make mutants`` applies every row to its own copy of the tree under ``build/mutants/`` and runs the killing test there.
A row is killed when that test fails, its cycle watchdog included.
A build error, or a run past four times the time of the unchanged test (at least 60 s), is not a kill.
A surviving row passes only with a note that starts with ``equivalent:`` or ``waived:``, and ``make mutants-equiv`` runs the miter proof of every equivalent row from ``dv/mutants/equiv/``.
A miter can be limited to the states that the rest of the chip lets its module reach, and the row's note then gives that limit and its reason.

``dv/mutants/draw.py`` draws the rows, and the table is committed before any of them is run.
The first draw took 30 rows by the unit shares of ``dv/mutants/units.txt``.
A later draw can be limited to the lines that commits after a revision added or changed, as ``git blame`` of HEAD names them, with the lines last changed by excluded commits left out.
Its rows are split over the units in proportion to their candidate lines, and half of them are control lines.
The draw over streaming mode was made with this command:

.. code-block:: sh

   python3 dv/mutants/draw.py --units dv/mutants/units.txt --table dv/mutants/mutants.csv \
     --since 46ac1da --exclude 45ba604 --exclude 3de93ce --rows 6 --seed streaming-1.1

It takes the lines changed after the release 1.0 record and leaves out the two timing changes of that period, the packer fill decode and the monitor word sequencer.
That gives 212 candidate lines: 140 in the trigger unit, 33 in the pixel region, 25 in the encoder, 9 in the register unit and 5 in the event builder.
The first draw had 30 rows for 1,407 candidate lines, counted on the RTL at each unit's draw, so the same proportion would give this one four or five rows, and it was given six.
Each such draw is recorded with its seed in ``dv/mutants/draws.txt``, and the same range and seed cannot be drawn twice.

The draw over time of arrival was made with this command:

.. code-block:: sh

   python3 dv/mutants/draw.py --units dv/mutants/units.txt --table dv/mutants/mutants.csv \
     --since 50296e5 --exclude 1fc54c1 --rows 8 --seed time-of-arrival

It takes the lines that the commits after the ToA specification commit added or changed, and leaves out the encoder commit that only reformatted the packer and the coder (no candidate line depends on that exclusion, as the pool is the same without it).
The register unit's ToA lines came with the specification commit itself, so they fall outside the range.
That gives 119 candidate lines: 65 in the pixel region, 29 in the encoder and 25 in the event builder.
The proportion of the first draw would give this pool two or three rows, and it was given eight, four of them control lines.

The draw over cluster compression was made with this command:

.. code-block:: sh

   python3 dv/mutants/draw.py --units dv/mutants/units.txt --table dv/mutants/mutants.csv \
     --since aa51f55 --rows 8 --seed cluster-compression

It takes the lines that the commits after the coverage figures of time of arrival added or changed, and every one of those commits belongs to cluster compression, so none is left out.
The files of the cluster stage form the unit ``enc_cluster`` in ``dv/mutants/units.txt``, whose killing test is ``tb_enc_cluster``, because the runner takes one test per unit.
That gives 306 candidate lines: 251 in the cluster stage, 50 in the encoder (mostly the packer), 4 in the event builder and 1 in the monitor.
The proportion of the first draw would give this pool six or seven rows, and it was given eight.
The draw cannot aim at the rules of the cluster stage, so it takes control lines by its own rule, and four of the eight are control lines by that rule.
Three of them hold the rules of the specification: the end of the last packer part of an item (row 45), the end of a fresh run inside its record (row 47) and the run update at a record or an event end (row 51).
The fourth (row 49) is the choice between the short and the long row step code.
No row fell on the cap per item or on the count of TRUNCATED hits.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 16 12

   * - draw
     - rows
     - killed
     - equivalent
     - waived
   * - first draw, every unit
     - 30
     - 25
     - 4
     - 1
   * - streaming lines
     - 6
     - 6
     - 0
     - 0
   * - time-of-arrival lines
     - 8
     - 6
     - 2
     - 0
   * - cluster compression lines
     - 8
     - 8
     - 0
     - 0
   * - total
     - 52
     - 45
     - 6
     - 1

The streaming rows and what caught each are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 18 42

   * - row
     - fault
     - test
     - first failure
   * - 31
     - ``jr_enc_code.sv``, the long region codes of frame events and triggered events swapped
     - ``tb_enc``
     - encoder checker and block comparison, every seed
   * - 32
     - ``jr_trig_table.sv``, read queue push needs a frame read and another read at once
     - ``tb_jr_trig``
     - owner read descriptors in triggered mode, and the owner proof's assertion
   * - 33
     - ``jr_trig_table.sv``, accepted tags ANDed with the frame's tag instead of ORed
     - ``tb_jr_trig``
     - held trigger assertion, and refused command triggers
   * - 34
     - ``jr_trig_stream.sv``, tag search register loaded only when decide and apply meet
     - ``tb_jr_trig``
     - frames broadcast with the discard flag while tags are free
   * - 35
     - ``jr_trig_bcast.sv``, streamed window placed latency after the current BC, not before
     - ``tb_jr_trig``
     - streaming status and frame timing against the model
   * - 36
     - ``jr_region_lbuf.sv``, slot data array one row short
     - ``tb_pix_region``
     - unknown ToT of two-beat entries in a streaming frame

The rows drawn over the time-of-arrival lines are listed below.
Rows 42 and 44 survive their test and are equivalent, each shown by a miter proof of its module in ``dv/mutants/equiv/``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 18 42

   * - row
     - fault
     - test
     - first failure or proof
   * - 37
     - ``jr_evb_drain.sv``, held beat flag loaded when the stage does not move
     - ``tb_evb``
     - held beats offered to the encoder (``record_held_quiet_a``), both seeds
   * - 38
     - ``jr_evb.sv``, field count of a column beat reads one pixel past the hitmap
     - ``tb_evb``
     - entry-last mark of a column beat (``col_entry_last_mark_a``), both seeds
   * - 39
     - ``jr_enc_pack.sv``, rest of a record reloaded when the input register holds the last part, not the first
     - ``tb_enc``
     - completion marks of the held part (``completes_decode_a``), every seed
   * - 40
     - ``jr_enc_code.sv``, record length with the field length subtracted
     - ``tb_enc``
     - coded record longer than its length (``record_length_a``), every seed
   * - 41
     - ``jr_region_lbuf.sv``, an entry freed at a beat with more to follow, and kept at its last
     - ``tb_pix_region``
     - occupancy and slot rows in use one above the model in the ToT test, every seed
   * - 42
     - ``jr_pix_window.sv``, late-part ToA of a window without a late rising step set to all ones
     - none
     - equivalent, because the value is chosen only when the window rises in its late part, where the search overwrites it; the miter compares the ToA wherever the window rises (``row42.sh``), and the same miter fails when the ToA is compared in every window
   * - 43
     - ``jr_region_lbuf.sv``, slot rows released for every entry slot except those of freed entries
     - ``tb_pix_region``
     - slot row released while unused (``slot_release_used_a``), every seed
   * - 44
     - ``jr_region_lbuf.sv``, read rank of an entry at exactly half the label range from the reference taken as early
     - none
     - equivalent in every state the chip can reach (``row44.sh``), see below

Row 44 changes the read order only when two triggered entries of the read tag hold labels exactly 1,024 BCs apart.
The matrix timestamp is free running, a tag names the windows of one frame of at most 64 BCs (one window in triggered mode), the trigger unit does not issue a tag again before its read, and a region holds no entry of a tag once the read of that tag is done, so the labels of one tag lie within 64 BCs.
The miter of ``jr_region_lbuf`` assumes that state and proves both copies equal from one reset, at four entries and six slot rows, the size of the region proof, in about 10 s.
It was also run once at the chip's 24 entries and 24 slot rows (``ENTRIES=24 SLOT_ROWS=24 bash dv/mutants/equiv/row44.sh``), which passed in about 7 minutes and is left out of ``make mutants-equiv`` for its time.
With the half range in that assumption replaced by 512 BCs, the induction fails, so the proof rests on that condition alone.

The rows drawn over the cluster compression lines are listed below.
Every one is killed by the reference model of its testbench, and all but row 45 also by an assertion of ``jr_enc_cluster_chk``, which both encoder testbenches bind.

.. list-table::
   :header-rows: 1
   :widths: 6 34 18 42

   * - row
     - fault
     - test
     - first failure
   * - 45
     - ``jr_enc_pack.sv``, end of the last part of an item taken whenever the packer takes a part
     - ``tb_enc``
     - block 53 and the event sent flag differ from the model at cycle 228, then the testbench reports a hang, every seed
   * - 46
     - ``jr_enc_cluster_slots.sv``, register of the fresh run codes one pixel column short
     - ``tb_enc_cluster``
     - ``interleave_back_to_back`` and six more scenarios, and run records of an item (``item_records_a``), every seed
   * - 47
     - ``jr_enc_cluster_slots.sv``, fresh run found ending inside its record by its start minus its length
     - ``tb_enc_cluster``
     - ``model_hand_cases`` and 15 more scenarios, and item hit count (``item_hits_a``), every seed
   * - 48
     - ``jr_enc_cluster_slots.sv``, length code behind a long row step placed too low
     - ``tb_enc_cluster``
     - ``model_hand_cases`` and 14 more scenarios, every seed
   * - 49
     - ``jr_enc_cluster_slots.sv``, short and long row step codes swapped
     - ``tb_enc_cluster``
     - ``model_hand_cases`` and 15 more scenarios, every seed
   * - 50
     - ``jr_enc_cluster_slots.sv``, class bit of the short row step code cleared
     - ``tb_enc_cluster``
     - ``model_hand_cases`` and 14 more scenarios, every seed
   * - 51
     - ``jr_enc_cluster_runs.sv``, run update only at an item that is both a record and an event end, so never
     - ``tb_enc_cluster``
     - ``model_hand_cases`` and 15 more scenarios, and item hit count (``item_hits_a``), every seed
   * - 52
     - ``jr_enc_cluster_slots.sv``, short row step coded as the step plus one instead of minus one
     - ``tb_enc_cluster``
     - ``model_hand_cases`` and 14 more scenarios, every seed

With ``JOBS=2`` on a shared machine, ``make mutants`` took about 3 minutes for the first 44 rows and passed (37 killed, 6 equivalent and 1 waived), and ``make mutants-equiv`` proved all six equivalent rows in 75 s.
The eight cluster compression rows were then run alone, from a copy of the table in the build folder that holds only them:

.. code-block:: sh

   (grep '^#' dv/mutants/mutants.csv; grep -E '^(id|4[5-9]|5[0-2]),' dv/mutants/mutants.csv) \
     > build/mutants-cluster.csv
   make mutants MUTANT_TABLE=build/mutants-cluster.csv JOBS=1

Both baselines passed and all eight rows were killed, in 2 minutes 50 s.

The later timing changes of the cluster stage rewrote the line of row 47, so row 47 left the table, as a row whose line is gone does, and the draw now holds seven rows, three of them control lines by the draw's rule (45, 49 and 51).
The line of row 46 kept its statement and changed only its spacing, and the lines of rows 1 and 15 moved down by 12 and 4 lines without change, where their old text is not unique in the file, so these three rows now give the new line numbers and spacing and keep their faults.
``python3 dv/mutants/run.py ... --ids 1 15 46`` then killed rows 1 and 46, and row 15 survived as the equivalent row it is.
