Haslemere-FPS coverage
======================

Line and branch coverage of the RTL is measured with Verilator 5.052, which runs the same testbenches and test lists as the simulator of ``make test``. ``dv/coverage/run.py`` builds one model per testbench, runs every test of ``dv/unit/*/tests.list`` and ``dv/tb/tests.list`` in parallel, merges the coverage files of the passing tests with ``verilator_coverage`` and reports every file of ``rtl/hfps.f``, every unit and the total, followed by every cover point of the test plan. ``make coverage`` runs it, and it is the last step of ``make ci``. ``tools/README.rst`` says which tool runs each of the other steps.

The goal is 90 % of the lines and 90 % of the branches of the RTL, taken over the whole suite. The run fails when:

- either total is below 90 %,
- a model does not build, or a test fails that ``doc/known_issues.txt`` does not name,
- a file of ``rtl/hfps.f`` is not reached by any passing test,
- a line of a test list cannot be mapped to Verilator,
- an exclusion matches no coverage point, or its text is no longer in the file,
- a cover point of the test plan is missed and has no reason under Missed cover points below,
- a testbench cover point of the test plan is not in the build.

Building and running
--------------------

Every model is built with ``--binary --timing --assert --coverage-line --coverage-user --x-initial unique`` from the test's own file list, so the C files of the DPI models are compiled with it. A testbench that calls ``$dumpvars`` is also built with ``--trace``. Lint and style warnings are left to ``make lint``, and other warnings do not stop the build. A model is built once for each testbench, file list and define set, and its tests start as soon as it is built. All top-level tests therefore share one model, and ``random_init`` takes its random start state at run time rather than from a build of its own. At least two models build at once, so that the unit models are built and run while the top-level model compiles. The C++ files are compiled with Verilator's own flags and with no machine-specific option such as ``-march=native``, so a model can be run on any x86-64 machine. A generated file above 4 MB is compiled like Verilator's slow files, without optimization. In practice this is the top-level test program, which Verilator turns into a single coroutine of about 200,000 lines. It took most of the former 15-minute build at ``-Os`` and compiles in under a minute of processor time at ``-O0``, and it only drives the host side of the testbench. The arguments of a test list line are mapped as follows.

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

The last full run covered 143 tests: all 88 lines of the twelve unit test lists and the 55 lines of the top-level list, and every one passed under Verilator. ``idle_toggle`` passes now that its toggle count takes only the signals below ``tb_top.u_dut``. It counted no change in the 2,000 idle cycles and 7,429 in 500 cycles of a running job. The run from scratch took 77 minutes with ``JOBS=3`` while other jobs held the eight-core machine at a load average of 45 to 60, and the top-level model took 45 minutes of that to build. Six of the smaller unit models were built by a second process beside the run. A second run rebuilds only the models whose sources changed.

.. list-table:: Coverage by unit, excluded points left out
   :header-rows: 1

   * - unit
     - lines
     - %
     - branches
     - %
   * - build
     - 442 / 442
     - 100.0
     - 182 / 182
     - 100.0
   * - common
     - 53 / 53
     - 100.0
     - 27 / 28
     - 96.4
   * - cube
     - 636 / 636
     - 100.0
     - 242 / 242
     - 100.0
   * - dist
     - 280 / 280
     - 100.0
     - 104 / 104
     - 100.0
   * - ingest
     - 238 / 238
     - 100.0
     - 88 / 88
     - 100.0
   * - max
     - 214 / 218
     - 98.2
     - 104 / 109
     - 95.4
   * - mport
     - 284 / 284
     - 100.0
     - 106 / 106
     - 100.0
   * - out
     - 188 / 188
     - 100.0
     - 81 / 81
     - 100.0
   * - pcache
     - 404 / 404
     - 100.0
     - 174 / 174
     - 100.0
   * - pwr
     - 49 / 49
     - 100.0
     - 33 / 33
     - 100.0
   * - regs
     - 379 / 379
     - 100.0
     - 189 / 189
     - 100.0
   * - seq
     - 354 / 354
     - 100.0
     - 154 / 155
     - 99.4
   * - topk
     - 138 / 138
     - 100.0
     - 59 / 59
     - 100.0
   * - total
     - 3,659 / 3,663
     - 99.9
     - 1,543 / 1,550
     - 99.5

``hfps_pkg`` and ``hfps_top`` hold no procedural code and no conditional operator, so they have no points. The goal is met.

Of the 42 testbench cover points, 41 were hit and ``cg_record.status.page_overflow`` was missed for the reason given above. None of the 24 unit labels is in the RTL yet, so each is reported as missed with the reason "not in the RTL".

The points that no test reaches are listed below with the stimulus that would reach them.

.. list-table::
   :header-rows: 1

   * - file
     - arms
     - missing stimulus
   * - ``hfps_max``
     - discard in ``WalkWait``, ``WalkCapture``, ``WalkPick`` and ``WalkLeaf``
     - ``discard_i`` raised while an argmax walk is in flight, which needs a fatal cause or an abort timed to the walk
   * - ``hfps_max``
     - debug request held in ``DbgPending``
     - a debug read of the hierarchy issued while a refresh or walk is running
   * - ``hfps_seq``
     - completion record not taken in ``StCpl``
     - ``cpl_ready_i`` held low when the completion record is offered
   * - ``hfps_rst_sync``
     - reset bypass when ``test_en_i`` is high
     - no test raises the scan enable
