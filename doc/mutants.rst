Mutation testing
================

Thirty-four one-line faults of the RTL are kept in ``dv/mutants/mutants.tsv``, one row each with the file, line, old text, new text and the test that must catch it. ``dv/mutants/mutate.py draw`` drew the first thirty lines once with ``shuf`` across the units, half of them in control logic (lines that name a state, a valid, ready, busy, done, pending, count or pointer, or a condition) and half in data paths, and took each line's fault from a fixed list of operators, the first that applies: ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``<`` to ``<=``, ``>`` to ``>=``, ``+`` and ``-`` swapped, ``1'b1`` and ``1'b0`` swapped, a ``!`` or ``~`` removed, ``&`` and ``|`` swapped. The table was committed before any run. The draw names the first test of the unit's list. Rows 7 and 14 were later given another test of their unit that catches them (``out_discard_heavy`` and ``pcache_random_s7``, below), and row 33 was added with ``regs_controls``. Row 26 names the ingest unit's build-context discard, ``bld_discard_i``, since the unit's discard input was split per read context. The statement and its operator are unchanged. Rows 34 to 39 were drawn later on the lines of two jobs in flight (section Rows of two jobs in flight). Two rows left the table in release 1.1.1 because their lines are gone: row 21, whose compare of the cube unit's queue count became a credit register loaded from prepared compares, and row 39, whose count of the output unit's burst queue became a register chosen from prepared compares of the push and the pop. Row 22 now names ``remaining_q``, since the serializer of the distance lanes keeps its remaining lanes in a register. The statement and its operator are unchanged.

``make mutants`` applies each row to a copy of ``rtl/`` and runs the row's test there. A row is found by its old text at the recorded line or the nearest line that holds it. A mutant is killed when the test fails: the testbench reports a failure or its cycle watchdog, or an assertion fails, which makes the simulator exit with an error even after ``TEST PASSED``. A build error is not a kill. The simulation has no wall-clock limit, so only the testbench's watchdog ends a hang.

Every row and its result in the run of ``make mutants`` on the release 1.1.1 RTL (below) are listed here. A row whose test is none is proved equivalent or waived, as described further down.

.. list-table:: Rows of ``dv/mutants/mutants.tsv`` and their result in ``make mutants``
   :header-rows: 1

   * - row
     - unit
     - file
     - kind
     - test
     - result
   * - 1
     - topk
     - ``hfps_topk_chain.sv``
     - control
     - ``topk_random``
     - killed
   * - 2
     - build
     - ``hfps_build_write.sv``
     - control
     - none
     - waived
   * - 3
     - build
     - ``hfps_build_tables.sv``
     - control
     - ``build_mixed_s1``
     - killed
   * - 4
     - mport
     - ``hfps_mport.sv``
     - control
     - ``mport_basic``
     - killed
   * - 5
     - cube
     - ``hfps_cube_walk.sv``
     - control
     - ``cube_773``
     - killed
   * - 6
     - cube
     - ``hfps_cube_walk.sv``
     - control
     - ``cube_773``
     - killed
   * - 7
     - out
     - ``hfps_out.sv``
     - control
     - ``out_discard_heavy``
     - killed
   * - 8
     - out
     - ``hfps_out.sv``
     - control
     - ``out_basic``
     - killed
   * - 9
     - pcache
     - ``hfps_pcache_wb.sv``
     - control
     - ``pcache_random``
     - killed
   * - 10
     - seq
     - ``hfps_seq_tags.sv``
     - control
     - ``seq_fps``
     - killed
   * - 11
     - pcache
     - ``hfps_pcache_mshr.sv``
     - control
     - ``pcache_random``
     - killed
   * - 13
     - dist
     - ``hfps_dist_out.sv``
     - control
     - ``dist_seed1``
     - killed
   * - 14
     - pcache
     - ``hfps_pcache_mshr.sv``
     - control
     - ``pcache_random_s7``
     - killed
   * - 15
     - dist
     - ``hfps_dist_out.sv``
     - control
     - ``dist_seed1``
     - killed
   * - 17
     - mport
     - ``hfps_mport.sv``
     - data
     - none, proved
     - equivalent
   * - 18
     - cube
     - ``hfps_cube_reach.sv``
     - data
     - none, proved
     - equivalent
   * - 19
     - out
     - ``hfps_out.sv``
     - data
     - ``out_basic``
     - killed
   * - 20
     - out
     - ``hfps_out.sv``
     - data
     - ``out_basic``
     - killed
   * - 22
     - dist
     - ``hfps_dist_out.sv``
     - data
     - ``dist_seed1``
     - killed
   * - 23
     - cube
     - ``hfps_cube_walk.sv``
     - data
     - ``cube_773``
     - killed
   * - 24
     - mport
     - ``hfps_mport_arb.sv``
     - data
     - ``mport_basic``
     - killed
   * - 25
     - pcache
     - ``hfps_pcache.sv``
     - data
     - ``pcache_random``
     - killed
   * - 26
     - ingest
     - ``hfps_ingest.sv``
     - data
     - ``ingest_mix_s1``
     - killed
   * - 27
     - ingest
     - ``hfps_ingest.sv``
     - data
     - ``ingest_mix_s1``
     - killed
   * - 28
     - mport
     - ``hfps_mport_track.sv``
     - data
     - ``mport_basic``
     - killed
   * - 29
     - cube
     - ``hfps_cube.sv``
     - data
     - none
     - waived
   * - 31
     - out
     - ``hfps_out.sv``
     - data
     - ``out_basic``
     - killed
   * - 32
     - cube
     - ``hfps_cube_ring.sv``
     - data
     - none, proved
     - equivalent
   * - 33
     - regs
     - ``hfps_regs.sv``
     - control
     - ``regs_controls``
     - killed
   * - 34
     - seq
     - ``hfps_seq_bslot.sv``
     - control
     - ``seq_fatal``
     - killed
   * - 35
     - seq
     - ``hfps_seq_fatal.sv``
     - control
     - ``seq_fps``
     - killed
   * - 36
     - seq
     - ``hfps_seq.sv``
     - control
     - ``seq_fps``
     - killed
   * - 37
     - mport
     - ``hfps_mport_error.sv``
     - data
     - ``mport_basic``
     - killed
   * - 38
     - mport
     - ``hfps_mport.sv``
     - data
     - ``mport_basic``
     - killed

A row leaves the table only when it does not build or its line is gone, and each replacement is drawn the same way and added with a new number:

.. list-table::
   :header-rows: 1

   * - row
     - reason it left
     - replacement
   * - 30
     - the synthesis front end refuses the generate loop bound past the last selector, so the row does not build
     - 31
   * - 16
     - the line was rewritten when the unit clocks were made to run during reset
     - 32
   * - 12
     - the line was rewritten when the sequencer's cycle count moved to registered flags
     - 33

Two survivors are waived, with their reasons in the table (rows 2 and 29): each changes a value that no output can observe. At most two rows may be waived, and a waived row gives its reason after ``waived:`` in the test column. ``mutate.py run`` checks both over the whole table and stops before the first mutant when either fails. Rows 17, 18 and 32 survive every test of their unit and are proved equivalent. Each moves a loop bound one step past the end of a vector, so the extra iteration sets a bit that does not exist (17), resets the state of a tag that does not exist (32) or tests a bit that does not exist, which is false in a condition (18).

Row 10 moved with its line when the sequencer was split into submodules. Its text occurs once in ``rtl/hfps_seq_tags.sv``, so the row still names the tag release it was drawn on. Rows 5, 7, 14 and 32 name a text that occurs several times in their file, and edits above the drawn lines had moved them further than another occurrence, so the nearest-line rule had come to mutate that other occurrence. Every row's line number was then set again to its drawn line, followed through the edits of its file since the row was last written by a line-by-line comparison of the two versions, and every row found its line in an unchanged stretch of the file. A run of ``mutate.py run``, the command behind ``make mutants``, on the corrected table killed 25 rows, proved 3 equivalent and left the 2 waived rows, with rows 5, 7 and 14 killed by their tests and row 32 proved equivalent on their drawn lines. Row 14 still names ``pcache_random_s7``, which kills it.

The timing work that followed release 1.1.1 moved the lines of 24 rows, and each row followed its line with the same fault: rows 4, 17 and 38 in ``rtl/hfps_mport.sv``, rows 5, 6 and 23 in ``rtl/hfps_cube_walk.sv``, row 29 in ``rtl/hfps_cube.sv``, row 32 in ``rtl/hfps_cube_ring.sv``, rows 7, 8, 19, 20 and 31 in ``rtl/hfps_out.sv``, rows 9, 11, 14 and 25 in the page cache, rows 13, 15 and 22 in ``rtl/hfps_dist_out.sv``, and rows 10 and 36 in the sequencer. Rows 26 and 27 had stood one and three lines above their text in ``rtl/hfps_ingest.sv`` and were set to it. Two rows name new text on the line that now does their job. Row 6 names ``read_busy_q``, the register copy of the walk's read valid that now drives ``busy_o``, in the same statement with the same swapped compare. Row 11 names ``rsp_mshr``, the entry of the fill beat now looked up as the beat arrives, in the same count of distance beats with the same changed add. No row was drawn again.

Rows of two jobs in flight
--------------------------

Rows 34 to 39 were drawn on the lines that release 1.1 added or changed for two jobs in flight, three in control logic and three in data paths, by the same script with the same operators and control pattern as the first thirty. The pool holds every line that ``mutate.py draw`` accepts in the files of the build, ingest, memory port, register, sequencer, output and power units and that ``git diff -U0`` shows as added or changed since 89e838c, the last commit of release 1.0. ``hfps_top.sv`` holds no unit of the script and is not in the pool. The pool came to 406 lines, 281 of them control and 125 data. The script's pattern decides the kind, so row 37, a line of the memory port's error capture, counts as data. The script draws from every line of ``rtl/``, so it was run in a copy of the repository whose ``rtl/`` keeps the changed lines and every preprocessor line in place and leaves the other lines empty. The line numbers are therefore those of ``rtl/``, and the assertion blocks are still skipped. The seed file is the first 65,536 bytes of SHAKE-256 of the text ``haslemere-fps mutants 34-39``:

.. code-block:: sh

   python3 -c "import hashlib; open('seed.bin', 'wb').write(hashlib.shake_256(b'haslemere-fps mutants 34-39').digest(65536))"
   python3 dv/mutants/mutate.py draw --count 6 --seed-file seed.bin --table drawn.tsv

The draw numbers its rows from 1, and they were appended as rows 34 to 39 in the order drawn. The lines of ``hfps_regs*`` and ``hfps_ingest*`` were left in the pool, although their late paths were still being reworked, and a row drawn on them would have been drawn again from a pool without those files. No such line was drawn, so the first draw stands.

``mutate.py find`` then ran every test of each row's unit on the row. Rows 35 to 38 are killed by the first test of their unit, which the draw named. Rows 34 and 39 name the first test of their list that kills them.

.. list-table:: How rows 34 to 39 are killed
   :header-rows: 1

   * - row
     - fault
     - first failure in its test
   * - 34
     - a drained build slot with no abort in that cycle restarts its build as after a record write error
     - testbench check, the build started again without a halt. ``seq_fps``, ``seq_group``, ``seq_checkpoint``, ``seq_long``, ``seq_large``, ``seq_overlap`` and ``seq_halt_restart`` pass
   * - 35
     - every running job registers a fatal cause in its first cycle
     - testbench check, a build-slot discard without a build-slot cause
   * - 36
     - the build slot sees the sample slot empty only while it is busy, so no job is handed over
     - watchdog at cycle 200,001 with no record, in every sequencer test
   * - 37
     - every write response of the bus counts as an error of the slot's capture
     - testbench check, a read pending flag and a slot idle flag wrong at cycle 49
   * - 38
     - the port of the read output is marked done in every cycle, and every port at the last beat of any burst
     - an assertion of ``hfps_mport_slot`` and the testbench's check that a slot is not idle with bursts outstanding
   * - 39
     - a burst leaving the address queue is added to the queue's next count instead of subtracted
     - assertion ``a_burst_room_early`` in ``hfps_out``, in one cycle of the test, after ``TEST PASSED``

Row 39 was killed in this way in release 1.1, in one cycle of ``out_backpressure``. It left the table in release 1.1.1 with its line.

Equivalence proofs
------------------

A row whose test column begins with ``equivalent`` is proved again in every ``make mutants`` run, on the RTL as it stands, so an edit of the line or its unit cannot leave a stale result behind. The proof is made in eqy on the module that holds the mutated line, not on the whole unit. ``mutate.py`` copies ``rtl/`` twice, applies the row to one copy and elaborates the unit from each copy with Yosys (``read_slang`` with ``SYNTHESIS`` defined, the hierarchy kept, empty modules as black boxes and the unroll limit raised to 100,000 for the build unit's code decoder). Every instance of the mutated module is then taken out of the unit with its own parameters, and both copies of it are prepared as follows:

- every submodule instance is removed and its pins become ports of the module, its inputs outputs and its outputs inputs, so the submodules, which are the same in both copies, are compared at their pins as black boxes,
- processes are converted and memories mapped to flops,
- constant X bits are set to zero, which is how the simulator resolves an out-of-range read in a condition, and every flop starts at zero,
- only ports and flop outputs keep their names.

eqy matches the two copies by name, so its partitions are cut at the flop outputs, about one for each register and output port. Each partition is proved with SymbiYosys and ABC's ``pdr``, an unbounded engine, and the module is equivalent when every partition is proved. The module's inputs and the submodules' outputs are free in the proof, so a module equal at its ports and at the pins of its submodules is equal inside any unit that instantiates it. A partition found different reports the row ``NOT-EQUIVALENT``. Any other outcome, such as an elaboration error, an undecided partition or a run over 30 minutes for the row, fails it as ``NOT-PROVED``. ``mutate.py equiv --ids ID... --jobs N`` runs the same proof alone with N eqy jobs.

The killed rows 3 and 4 are the check that the flow can fail. Each is reported ``NOT-EQUIVALENT`` in the partition of the register or port that its line drives. Two faults planted in a copy of the table, with the loop of row 32 starting at tag 1 and the loop of row 18 at bit 1, were also reported ``NOT-EQUIVALENT`` by ``mutate.py equiv --table COPY``, in 28 s (partition ``knn_state_q``) and 13 s (``q1_length_q`` and ``test_length_q``), so the proofs of those two modules can fail as well. The times below were measured by ``mutate.py equiv --ids 3 4 --jobs 1`` and ``mutate.py equiv --ids 17 18 32 --jobs 1``, run side by side at the default configuration while other jobs loaded the eight-core machine.

.. list-table:: Scoped proofs in eqy
   :header-rows: 1

   * - row
     - module
     - partitions
     - result
     - time
   * - 17
     - ``hfps_mport``
     - 151
     - equivalent
     - 138 s
   * - 18
     - ``hfps_cube_reach``
     - 22
     - equivalent
     - 31 s
   * - 32
     - ``hfps_cube_ring``
     - 57
     - equivalent
     - 88 s
   * - 3
     - ``hfps_build_tables``
     - 47
     - not equivalent in ``dbg_rsp_valid_q``
     - 36 s
   * - 4
     - ``hfps_mport``
     - 113
     - not equivalent in ``rd_req_ready_o``
     - 59 s

The last full run of the 34 rows was the ``make mutants`` step of ``make ci`` in a fresh clone of commit 36ccd72, with the mended reset synchronizer and build slot, and eight jobs on the eight-core machine, which was nearly idle apart from the run. It killed 29 rows, proved the three equivalent, left the 2 waived rows and took 78 s on the wall clock and 158 s of processor time (123 s user, 35 s system), the proofs included. Every row gave the result of the table, which is that of the release 1.1.1 run. Row 34 still found its line at line 219 of ``hfps_seq_bslot.sv``, above the changed entry clear. The release 1.1.1 run (commit 07b5c3d) took 125 s and 252 s on a machine loaded by layout and simulation runs. The run of release 1.1 (36 rows, ``make mutants JOBS=2`` in an export of revision a8068a0) killed 31 rows and took 3 minutes 41 seconds and 294 s. The memory port of row 17 has 151 partitions since its error capture was split per slot. The proofs start first and take most of the wall time. Each ``make ci`` runs the whole table again.

Rows 10 (``seq_fps``) and 28 (``mport_basic``) were killed in release 1.1 only by an assertion inside the RTL (``a_fps_one_query`` in ``hfps_seq_tags`` and ``a_r_tracked`` in ``hfps_mport``), while their testbenches print ``TEST PASSED``, so a run without the design's assertions, such as the netlist simulation, would not catch them.

Proofs with eqy
---------------

eqy cuts both copies at the nets of the same name into partitions and proves each with a strategy. The scoped flow above is its second use here. The first took the whole unit, flattened, and was not adopted for the following reasons:

- One partition a bit gave 5,431 partitions for the memory port, each a separate solver run, and about 500 of them ran a minute with two jobs on the loaded machine.
- With all bits of a net in one partition (``join *``) the memory port had 617 partitions, the build unit 2,472 and the cube 839. eqy's ``sat`` strategy reported rows 17 and 18 equivalent in 5 and 6 minutes, and found row 4 different in the partition of ``rd_room``, its mutated line. It also passed the killed row 3, whose reset value of ``dbg_rsp_valid_q`` differs whenever ``rst_ni`` is low. Yosys's ``sat`` finds that counterexample with ``-set-init-undef`` or with ``-set-def-formal``, and misses it with both, which is how the strategy runs it. That strategy is therefore not used.
- SymbiYosys with ABC's ``pdr`` found row 4 and the partition of row 3 different, but took about 4 s on the wall clock for a small partition on the loaded machine, which would come to about 40 minutes a row at 617 partitions and one job. With the partitions of each submodule instance merged, the memory port had 99 partitions, but ``pdr`` had not proved the read tracker's partition after more than two minutes.
- The memory port as one partition was not finished by ``sat`` in 20 minutes or by ``pdr`` in 9.

The proofs were then made with a Yosys miter of the whole unit and ABC's ``dprove``, about two minutes a row, until the scoped flow replaced them. Two steps of the scoped flow were needed to make it fast. With the whole module as one partition (``merge *``), ``pdr`` found rows 3 and 4 different in 48 s and 63 s and proved rows 17 and 18 in 28 s and 46 s, but had not proved the cube ring of row 32 after more than three minutes, with or without eqy's X propagation, although both copies of that module elaborate to the same netlist. With every named net kept, the cube ring had 280 partitions at 3 to 4 s each. Keeping names on ports and flop outputs only brought it to 57 partitions, which two eqy jobs proved in 52 s.
