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

Two survivors are waived, with their reasons in the table (rows 2 and 29): each changes a value that no output can observe. Rows 17, 18 and 32 survive every test of their unit. Each only moves a loop bound one step past the end of a vector, so the extra iteration writes or reads a bit that does not exist. Their equivalence proofs with ``mutate.py equiv`` did not finish, so they stand in the known-issues list.
