Mutation testing
================

Thirty one-line faults of the RTL are kept in ``dv/mutants/mutants.tsv``, one row each with the file, line, old text, new text and the test that must catch it. ``dv/mutants/mutate.py draw`` drew the lines once with ``shuf`` across the units, half of them in control logic (lines that name a state, a valid, ready, busy, done, pending, count or pointer, or a condition) and half in data paths, and took each line's fault from a fixed list of operators, the first that applies: ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``<`` to ``<=``, ``>`` to ``>=``, ``+`` and ``-`` swapped, ``1'b1`` and ``1'b0`` swapped, a ``!`` or ``~`` removed, ``&`` and ``|`` swapped. The table was committed before any run. The draw names the first test of the unit's list. Rows 7 and 14 were later given another test of their unit that catches them (``out_discard_heavy`` and ``pcache_random_s7``, below), and row 33 was added with ``regs_controls``.

``make mutants`` applies each row to a copy of ``rtl/`` and runs the row's test there. A row is found by its old text at the recorded line or the nearest line that holds it. A mutant is killed when the test fails: the testbench reports a failure or its cycle watchdog, or an assertion fails, which makes the simulator exit with an error even after ``TEST PASSED``. A build error is not a kill. The simulation has no wall-clock limit, so only the testbench's watchdog ends a hang.

Every row and its result in a run of ``make mutants JOBS=2`` on the RTL of this revision are listed below. A row whose test is none is proved equivalent or waived, as described further down.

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
     - ``hfps_cube.sv``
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
   * - 21
     - cube
     - ``hfps_cube_bits.sv``
     - data
     - ``cube_773``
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

Equivalence proofs
------------------

A row whose test column begins with ``equivalent`` is proved again in every ``make mutants`` run, on the RTL as it stands, so an edit of the line or its unit cannot leave a stale result behind. ``mutate.py`` copies ``rtl/`` twice, applies the row to one copy and elaborates the unit from both with Yosys (``read_slang`` with ``SYNTHESIS`` defined, empty modules as black boxes and the unroll limit raised to 100,000 for the build unit's code decoder, flattened, memories mapped to flops, asynchronous resets made synchronous). The two copies are joined as follows:

- a flop is cut, where Yosys can, into its present state, an input shared by both copies through its name, and its next state, which is compared like an output, so the proof stays mostly combinational,
- the SRAM macros and the clock-gate cell are cut at their pins, so their inputs are compared and their outputs are shared inputs,
- constant X bits are set to zero in both copies, which is how the simulator resolves an out-of-range read in a condition.

A flop or pin found in one copy only makes the miter fail to build. The miter is written as AIGER, and ABC's ``dprove`` must report it equivalent, its output zero for every input sequence from the all-zero state. Any other answer, a build error or a run over 30 minutes fails the row, as ``NOT-EQUIVALENT`` when ABC reports the networks different and as ``NOT-PROVED`` otherwise. ``mutate.py equiv --ids ID...`` runs the same proof alone.

The proofs run at the default configuration on the whole unit. Row 17 (memory port) and rows 18 and 32 (cube enumeration) each take about two minutes, most of it in Yosys, with ABC's part about a second. As a check of the flow, the killed rows 3 (build, with its SRAM macros cut) and 4 (memory port) are reported ``NOT-EQUIVALENT`` by ``mutate.py equiv --ids 3 4``, in 73 s and 60 s. The last full run, ``make mutants JOBS=2`` on the current RTL while other jobs loaded the eight-core machine, killed 25 rows, proved the three equivalent, left the 2 waived rows and took 4 minutes 29 seconds on the wall clock, the proofs included. Rows 10 (``seq_fps``) and 28 (``mport_basic``) are killed only by an assertion inside the RTL (``a_fps_one_query`` in ``hfps_seq_tags`` and ``a_r_tracked`` in ``hfps_mport``), while their testbenches print ``TEST PASSED``, so a run without the design's assertions, such as the netlist simulation, would not catch them.

Proofs with eqy
---------------

The proofs do not run in eqy, although eqy is installed, because no eqy set-up was found that is both sound and fast enough for CI. eqy cuts both copies at the nets of the same name into partitions and proves each with a strategy. The following was tried on rows 3, 4, 17 and 18:

- One partition a bit gave 5,431 partitions for the memory port, each a separate solver run, and about 500 of them ran a minute with two jobs on the loaded machine.
- With all bits of a net in one partition (``join *``) the memory port had 617 partitions, the build unit 2,472 and the cube 839. eqy's ``sat`` strategy reported rows 17 and 18 equivalent in 5 and 6 minutes, and found row 4 different in the partition of ``rd_room``, its mutated line. It also passed the killed row 3, whose reset value of ``dbg_rsp_valid_q`` differs whenever ``rst_ni`` is low. Yosys's ``sat`` finds that counterexample with ``-set-init-undef`` or with ``-set-def-formal``, and misses it with both, which is how the strategy runs it. That strategy is therefore not used.
- SymbiYosys with ABC's ``pdr`` as the only strategy found row 4 and the partition of row 3 different. It took about 4 s on the wall clock for a small partition on the loaded machine, which would come to about 40 minutes a row at 617 partitions and one job. With the partitions of each submodule instance merged, the memory port had 99 partitions, but ``pdr`` had not proved the read tracker's partition after more than two minutes.
- The memory port as one partition was not finished by ``sat`` in 20 minutes or by ``pdr`` in 9.

The proofs are therefore made by neither eqy nor mcy, but by the Yosys miter and ABC described above.
