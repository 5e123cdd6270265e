Mutation testing
================

Thirty one-line faults of the RTL are kept in ``dv/mutants/mutants.tsv``, one row each with the file, line, old text, new text and the test that must catch it. ``dv/mutants/mutate.py draw`` drew the lines once with ``shuf`` across the units, half of them in control logic (lines that name a state, a valid, ready, busy, done, pending, count or pointer, or a condition) and half in data paths, and took each line's fault from a fixed list of operators, the first that applies: ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``<`` to ``<=``, ``>`` to ``>=``, ``+`` and ``-`` swapped, ``1'b1`` and ``1'b0`` swapped, a ``!`` or ``~`` removed, ``&`` and ``|`` swapped. The table was committed before any run.

``make mutants`` applies each row to a copy of ``rtl/`` and runs the row's test there. A row is found by its old text at the recorded line or the nearest line that holds it. A mutant is killed when the test fails, which includes the testbench's cycle watchdog. A build error or a wall-clock time-out is not a kill.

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

Two survivors are waived, with their reasons in the table (rows 2 and 29): each changes a value that no output can observe. Rows 17, 18 and 32 survive every test of their unit and are proved equivalent. Each moves a loop bound one step past the end of a vector, so the extra iteration sets a bit that does not exist (17), reads or writes the flags of a tag that does not exist (32) or tests a bit that does not exist, which is false in a condition (18). Row 14 names ``pcache_random_s7``, because ``pcache_random`` no longer catches it once the cache lookup was split in two stages.

Equivalence proofs
------------------

A row whose test column begins with ``equivalent`` is proved again in every ``make mutants`` run, on the RTL as it stands, so an edit of the line or its unit cannot leave a stale result behind. ``mutate.py`` copies ``rtl/`` twice, applies the row to one copy and elaborates the unit from both with Yosys (``read_slang`` with ``SYNTHESIS`` defined and empty modules as black boxes, flattened, memories mapped to flops, asynchronous resets made synchronous). The two copies are joined as follows:

- a flop is cut, where Yosys can, into its present state, an input shared by both copies through its name, and its next state, which is compared like an output, so the proof stays mostly combinational,
- the SRAM macros and the clock-gate cell are cut at their pins, so their inputs are compared and their outputs are shared inputs,
- constant X bits are set to zero in both copies, which is how the simulator resolves an out-of-range read in a condition.

A flop or pin found in one copy only makes the miter fail to build. The miter is written as AIGER, and ABC's ``dprove`` must report it equivalent, its output zero for every input sequence from the all-zero state. Any other answer, a build error or a run over 30 minutes fails the row. ``mutate.py equiv --ids ID...`` runs the same proof alone.

The proofs run at the default configuration on the whole unit. Row 17 (memory port) and rows 18 and 32 (cube enumeration) each take a few minutes, most of it in Yosys. As a check of the flow, the killed rows 3 (build, with its SRAM macros cut) and 4 (memory port) are reported not equivalent. The last ``make mutants`` run with two jobs killed 25 rows, proved the three equivalent and took ten minutes, the proofs included.
