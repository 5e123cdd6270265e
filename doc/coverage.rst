Haslemere-FPS coverage
======================

Line and branch coverage of the RTL is measured with Verilator 5.052, which runs the same testbenches and test lines as the simulator of ``make test``. ``dv/coverage/run.py`` builds one model per testbench, runs the tests named in ``dv/coverage/coverage.list`` in parallel, merges the coverage files of the passing tests with ``verilator_coverage`` and reports every file of ``rtl/hfps.f``, every unit and the total, followed by every cover point of the test plan. ``make coverage`` runs it, and it is the last step of ``make ci``. ``tools/README.rst`` says which tool runs each of the other steps.

The goal is 90 % of the lines and 90 % of the branches of the RTL, taken over the whole suite. The run fails when:

- either total is below 90 %,
- a model does not build, or a test fails that ``doc/known_issues.txt`` does not name,
- a name in ``dv/coverage/coverage.list`` is in no test list or is named twice,
- a file of ``rtl/hfps.f`` is not reached by any passing test,
- a line of a test list cannot be mapped to Verilator,
- an exclusion matches no coverage point, or its text is no longer in the file,
- a cover point of the test plan is missed and has no reason under Missed cover points below,
- a testbench cover point of the test plan is not in the build.

Building and running
--------------------

Every model is built by Verilator with ``--main --exe --timing --assert --coverage-line --coverage-user --x-initial unique`` from the test's own file list, so the C files of the DPI models are compiled with it, and ``run.py`` then runs the makefile that Verilator writes. Lint and style warnings are left to ``make lint``, and other warnings do not stop the build. A model is built once for each testbench, file list and define set, and its tests start as soon as it is built. All top-level tests therefore share one model, and ``random_init`` takes its random start state at run time rather than from a build of its own. Models are built largest first, at least two at once, so that the unit models are built and run while the top-level model compiles.

Every testbench source in ``dv/tb`` and ``dv/unit`` opens with ``/* verilator coverage_off */`` and closes with ``/* verilator coverage_on */``, so Verilator puts no line or branch counter into testbench code. Cover properties and covergroups are still counted inside such a region, and only ``rtl/`` is reported, so the figures are those of a build without the pragmas. A new testbench source needs the same pair. An included file must not hold it, because its ``coverage_on`` would count the rest of the file that includes it.

Models are built without ``--trace``. A test that calls ``$dumpvars`` on such a model prints the notice ``$dumpvar ignored, as Verilated without --trace``, and that run is dropped. The testbench is then built again with ``--trace`` as a model of its own (``NAME-waves``), and the test runs there. No test of the coverage list dumps waves. ``idle_toggle`` and ``mix40_overlap`` do, so ``run.py --all`` builds the top-level model twice.

The C++ files are compiled with Verilator's own flags and with no machine-specific option such as ``-march=native``, so a model can be run on any x86-64 machine. A generated file above 4 MB is compiled like Verilator's slow files, without optimization. In practice these are the top-level test program and the larger unit testbenches, because Verilator inlines every task of a testbench into the initial block that calls it. The top-level program is five coroutines of about 1.6 million lines in all. They only drive the host side of the testbench, and at ``-Os`` they took most of the build. The make of a model starts these large files first, largest first, because the top-level test program is the longest compile of the whole step and would otherwise start behind the RTL files. The objects of the Verilator runtime library (``verilated.o`` and the like) are the same for every model built with the same flags. The first models compile them, and later models copy them from ``obj/runtime``, which every run empties first. The log of a model names the objects that it copied.

The arguments of a test list line are mapped as follows.

.. list-table::
   :header-rows: 1

   * - test list
     - Verilator
   * - seed N
     - ``+verilator+seed+N`` at run time
   * - ``+define+X``
     - ``-DX`` at build time, in a model of its own
   * - ``--two-state=random:N --two-state-module M``
     - ``+verilator+rand+reset+2`` at run time
   * - ``+name=value`` and other plusargs
     - passed unchanged

The random start state covers the whole model rather than module M alone, and it is drawn from the seed of the line. Without it every variable starts at zero. Note that the two simulators draw different random streams from the same seed, so a coverage run exercises other random cases than ``make test``.

A test passes as in ``make test``: exit status 0, ``TEST PASSED`` in its output and no ``TEST FAILED``. Only passing tests are merged. A test is stopped and failed after 20 minutes of processor time (``--timeout``) or six times that on the wall clock. The limit was on the wall clock alone before, which a loaded or two-core machine can reach in a long test that a quiet machine passes. The testbench's own cycle watchdog still fails a hung test.

Test selection
--------------

Coverage runs a chosen part of the suite. ``dv/coverage/coverage.list`` names the tests of ``make coverage``, one a line, in groups under a comment that gives the reason for the group. Each name is looked up in the unit lists and ``dv/tb/tests.list``, so a test runs with the seed and plusargs of its line there. Every test stays in ``make test``, which runs every line of every list in the simulator. ``run.py --all`` runs every line instead, and it keeps the coverage file and the processor time of each test and model (``tests/NAME.dat``, ``times.txt``).

The list is drawn from such a run by ``dv/coverage/pick.py``. It counts as a point every RTL line or branch point that a test hits and every bin of the plan's cover points, and takes tests one at a time by the points they add per second of processor time. A test of a model not yet taken is charged that model's build as well. Then every taken test whose points the others also reach is dropped. The list holds what is left, which reaches every point that the whole suite reaches, and the tests are ordered longest first within each model, because a model's tests start in list order. To draw the list again after tests or RTL change:

.. code-block:: sh

   python3 dv/coverage/run.py --all --out build/coverage-all
   python3 dv/coverage/pick.py --out build/coverage-all

A test that fails under Verilator leaves no coverage file, so the script cannot weigh it. When the list was drawn, seven tests failed under Verilator, ``mport_errors`` on the memory port's error capture after a clear, which has since been mended, and six on an assertion of the cube unit that has since been stated in sampled values. None of them is in the known issues any longer. For the choice they were run again with ``+verilator+error+limit+10000``, which reports every failed assertion and runs on, and their coverage files were weighed with the rest. Such a file only serves the choice, and ``run.py`` fails and leaves out a failing test. The list was then checked so that its passing tests alone reach every point that a passing test of the suite reaches. Of the seven the list holds ``drain_writeback`` alone, the only test besides ``bus_error_writeback`` that reaches ``cg_bus_error.client_resp.writeback_x_decerr``.

The present list was drawn from a run of every line on the RTL of the revision that committed it, in which 161 of the 169 lines left a coverage file. ``grouping_faults``, ``irq``, ``fps_heavy_backpressure``, ``knn_backpressure``, ``ball_backpressure``, ``perf_16k``, ``drain_ingest`` and ``drain_build`` had not finished under Verilator when the list was drawn, so they were not weighed. The list then held 29 tests, 11 unit tests of nine models and 18 top-level tests. Release 1.1 added nine tests by hand, each with the comment of its group, to reach the cover points of two jobs in flight and of the page cache's miss registers and the arms of the sequencer's halt and abort: ``pcache_random``, ``seq_halt_restart``, ``seq_halt_abort``, ``seq_held_abort``, ``slot_sample_faults_out``, ``slot_checkpoint``, ``cover_region_pairs``, ``slot_abort_held`` and ``slot_both_faults``. The list holds 38 tests, 15 unit tests of nine models and 23 top-level tests. It has not been drawn again by ``pick.py`` since.

Figures
-------

Verilator puts a line point on each block of procedural statements and on each arm of a decision. A source line is counted when a point spans it and covered when one of those points was hit. A continuous assignment has no line point, only the arms of its conditional operators.

A branch is an arm of a decision: both arms of an ``if`` (the implied ``else`` included), every ``else if`` arm, every case item (``default`` included) and both arms of a conditional operator. Verilator 5.052 files case items and the arms of ``if`` chains with ``else if`` as line points, so the script counts arms by the kind of the point rather than by its type. The lcov file written beside the report counts branches differently and is kept only for viewers.

Only files under ``rtl/`` count. Testbenches, the SRAM macro models and the C models are not measured. Points are not kept per instance, so the figures of a module add up over all its instances and testbenches.

.. list-table:: Outputs in ``build/coverage``
   :header-rows: 1

   * - file
     - content
   * - ``report.txt``
     - lines and branches per file, per unit and in total, and the cover points never hit
   * - ``uncovered.txt``
     - every point of the RTL with a count of zero, as file, line, kind and span
   * - ``merged.dat``, ``merged.info``
     - merged coverage data, and the same in lcov form
   * - ``annotate/``
     - sources annotated by ``verilator_coverage``
   * - ``results.txt``, ``tests/``, ``obj/``
     - result, log and coverage file of every test, and the build log of every model
   * - ``times.txt``
     - processor time of every model build and every test, in seconds

Cover points
------------

The cover points are listed in the test plan (``verification.rst``, section Cover points), and the script reads their names from that table. Counts come from the merged coverage file, not from ``get_coverage()``, which returns zero under Verilator 5.052. A cover property is found by its label and counted over every instance and testbench. A covergroup point is found by covergroup, coverpoint and bin (``cg_record.status.aborted``), and a row of the plan that names a coverpoint stands for each of its bins. Points of the merged file that the plan does not name are only counted.

A label of a unit that is not in the build is reported as missed with the reason "not in the RTL", and the run goes on. A testbench point that is not in the build fails the run. A point that was built but never hit needs a reason in the table below, and a listed point that is hit is reported so that its row can be removed.

Missed cover points
-------------------

.. list-table::
   :header-rows: 1

   * - point
     - reason
   * - ``cg_record.status.page_overflow``
     - Page overflow cannot occur at the default configuration, because cube overflow always comes first (``verification.rst``, section Known issues and limits). Only the builder's unit test, which feeds more points than a job may hold, reaches the overflow, and it sees no completion record.

Exclusions
----------

``dv/coverage/exclusions`` lists every point left out, each with its reason. A ``line`` entry names a file and line, optionally a point kind, and a piece of the line's text, which finds the line again after edits above it. A ``region`` entry drops every point from a line with the given text to the ``endif`` that closes it.

.. list-table::
   :header-rows: 1

   * - exclusion
     - points
     - reason
   * - ``ifndef SYNTHESIS`` regions of every RTL file
     - assertion tracking state and the shadow model of ``hfps_max``
     - not built into the chip, so verification code like the testbenches
   * - arms that end in ``return`` inside a function (``next_ptr`` of both FIFOs, ``axis_of`` of three cube modules)
     - 11
     - Verilator 5.052 never counts such an arm, although the unit tests take it
   * - split guards of ``hfps_build_morton`` and the K = 0 arm of ``hfps_topk``
     - 5
     - the register block completes a descriptor with a split outside 1 to 8, a split that does not sum to 17 or a grouping K outside 1 to 64 with the descriptor error status
   * - ``default`` items of state machines
     - 11
     - every state of the enumeration has its own item and the register is reset, so the default is never reached

Results
-------

The figures below are those of ``make coverage`` in the continuous-integration run of commit 36ccd72 (``verification.rst``, section Continuous integration time), with the 38 listed tests, all of which passed under Verilator. Only the sequencer's figures differ from the release 1.1.1 run. The rewritten entry clear of the build slot adds a branch, and the listed tests reach it.

.. list-table:: Coverage by unit of the listed tests, excluded points left out
   :header-rows: 1

   * - unit
     - lines
     - %
     - branches
     - %
   * - build
     - 514 / 514
     - 100.0
     - 205 / 205
     - 100.0
   * - common
     - 62 / 62
     - 100.0
     - 35 / 38
     - 92.1
   * - cube
     - 1,019 / 1,021
     - 99.8
     - 364 / 367
     - 99.2
   * - dist
     - 382 / 382
     - 100.0
     - 121 / 121
     - 100.0
   * - ingest
     - 367 / 368
     - 99.7
     - 148 / 149
     - 99.3
   * - max
     - 257 / 259
     - 99.2
     - 114 / 119
     - 95.8
   * - mport
     - 347 / 348
     - 99.7
     - 136 / 137
     - 99.3
   * - out
     - 241 / 242
     - 99.6
     - 100 / 101
     - 99.0
   * - pcache
     - 615 / 615
     - 100.0
     - 252 / 252
     - 100.0
   * - pwr
     - 91 / 91
     - 100.0
     - 40 / 40
     - 100.0
   * - regs
     - 538 / 541
     - 99.4
     - 243 / 245
     - 99.2
   * - seq
     - 679 / 681
     - 99.7
     - 352 / 354
     - 99.4
   * - topk
     - 196 / 196
     - 100.0
     - 76 / 76
     - 100.0
   * - total
     - 5,308 / 5,320
     - 99.8
     - 2,186 / 2,204
     - 99.2

``hfps_pkg`` and ``hfps_top`` hold no procedural code and no conditional operator, so they have no points. The goal is met.

Of the 93 cover points and bins of the plan, 92 were hit. ``cg_record.status.page_overflow`` was missed for the reason given above.

The run leaves 12 lines and 18 branches of the counted code unreached, 18 points in ``uncovered.txt``. The list below and its causes were traced on the release 1.1 RTL. The 18 points of this run were only matched to its rows by file and by the code of each line, and 16 of them fall in those rows. The other two are not in the list: the ``else`` arm of the kNN stop state in ``hfps_cube_ring``, a line older than release 1.1 in a unit that release 1.1.1 changed, and the ``default`` item of the room compare in ``hfps_ingest_rbk``, which release 1.1.1 added. Their causes were not traced. The points that no listed test reached in release 1.1 are these:

.. list-table::
   :header-rows: 1

   * - file
     - points
     - cause
   * - ``hfps_max``
     - discard in the walk states and the debug request held while a refresh or walk runs
     - ``discard_i`` raised while an argmax walk is in flight, and a debug read of the hierarchy issued while a refresh or walk is running
   * - ``hfps_cube_reach``, ``hfps_regs``
     - the two early ``return`` arms of ``bit_length_next`` and of the register block's ``ring_after``
     - arms that end in ``return`` inside a function, which Verilator 5.052 never counts (see Exclusions), and no exclusion names them yet
   * - ``hfps_mport_error``
     - the count-down of stale error flags after a clear
     - a flagged read beat still inside the port when a clear arrives, which no listed test produces
   * - ``hfps_out``
     - the full strobe of the unused stream code
     - the guard of a stream code that the unit never issues (``implementation.rst``, section Elaboration check)
   * - ``hfps_seq_state``
     - completion record not taken in ``StCpl``
     - ``cpl_ready_i`` held low when the completion record is offered
   * - ``hfps_seq_bslot``
     - the default arm of the build slot's state case
     - a state encoding outside the six states, which the state register never holds
   * - ``hfps_rst_sync``, ``hfps_ram_1r1w``, ``hfps_max_level``
     - reset bypass when ``test_en_i`` is high, and the guards of reads past the end
     - no test raises the scan enable, and the guarded indices stay in range
