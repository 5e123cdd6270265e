Haslemere-FPS formal proofs
===========================

The formal checks prove, at small sizes, the properties that random simulation misses most easily: order kept, nothing lost or duplicated, exclusive use of a port or slot, counters within their limits, and progress within a bound. Each checked unit has a harness in ``formal/`` that instantiates the unit with reduced parameters, leaves its inputs free under the assumptions listed below, keeps small shadow models at the ports and states every property as a clocked assertion of one expression. SymbiYosys runs the harnesses with Yosys and its SystemVerilog front end. The RTL's own concurrent assertions are compiled out of the proofs, because the front end does not take sequences or implications.

``formal/run.sh BUILD_DIR [NAME...]`` runs the default tasks of every ``formal/*.sby`` file, or of the named ones, and prints one line per task and a closing count. A task passes only when SymbiYosys reports PASS, so a failure, an unknown induction result, a tool error or a missing tool all fail the run. A task named in the known-issues list on a line ``formal TASK reason`` is reported as a known failure and does not fail the run. Under ``make formal`` in the continuous-integration run of release 1.0 the whole run took 28 seconds on eight cores and about two and a half minutes of processor time. The register block's file alone now takes about five minutes (section Properties and results). ``formal/split_equiv.sh`` is not run by ``make formal``. It proves two copies of ``rtl/`` equal at the ports of a unit after a split of its files, and the design's implementation manual describes its use (``implementation.rst``, section Equivalence).

Methods
-------

A queue is checked with one tracked entry. A free input (``pick_i``) marks any pushed entry, and the harness counts the entries ahead of it. When that count reaches zero the next pop must return the tracked value. Since the entry is arbitrary, the n-th pop returns the n-th push for every n, which covers order, loss and duplication at once.

Copies of a value are counted with one symbolic value. The harness loads it from a free input while reset is asserted and holds it afterwards, so a proof covers every value. It counts the value's entries and exits at the unit's ports and compares the balance with the copies held inside.

Every harness asserts reset in the first cycle. Later resets are free, except in the register-block harness, which is reset only at the start.

.. list-table:: Engines
   :header-rows: 1

   * - engine
     - result
   * - ``abc pdr``
     - full proof by property-directed reachability
   * - ``smtbmc`` induction
     - full proof by k-induction (base case and induction step at the stated depth)
   * - ``abc bmc3``, ``smtbmc`` bmc
     - bounded proof, no violation in the stated number of cycles from reset
   * - ``smtbmc`` cover
     - every cover statement reached within the stated depth

Reduced sizes
-------------

.. list-table::
   :header-rows: 1

   * - harness
     - unit
     - size
   * - ``hfps_fifo_fv``
     - ``hfps_fifo``
     - depth 3 and depth 4, 3-bit entries, with flush
   * - ``hfps_max_fifo_fv``
     - ``hfps_max_fifo``
     - depth 4, 2-bit entries, RAM part and two-entry head queue
   * - ``hfps_max_level_fv``
     - ``hfps_max_level``
     - 4 words with the design's 16 lanes and 49-bit keys
   * - ``hfps_topk_chain_fv``
     - ``hfps_topk_chain``
     - 4 cells with 3-bit keys and 6 cells with 4-bit keys
   * - ``hfps_pwr_fv``
     - ``hfps_pwr``
     - the design's configuration, performance counter inputs tied to zero
   * - ``hfps_mport_fv``
     - ``hfps_mport`` with its arbiters, skid buffers, trackers, write-order FIFO, slot logic and one error capture per slot
     - 16-bit beats, 12-bit addresses, 4-bit IDs (3 client bits, 1 local bit), 4 reads and 4 writes outstanding, write bursts of 1 to 3 beats (``CFG_MPORT`` in ``hfps_fv_pkg``), an ingest cap of 2 bursts (``INGEST_LIMIT``), and the design's 4 read and 3 write ports
   * - ``hfps_regs_fv``
     - ``hfps_regs`` with ``hfps_pwr``, connected as in ``hfps_top``, and a model of the sequencer's two slots
     - the design's configuration

Assumptions
-----------

.. list-table::
   :header-rows: 1

   * - harness
     - environment
   * - ``hfps_max_fifo_fv``
     - a pop only while the head is valid, and never more than 4 entries held, as the dedup bits of a level guarantee
   * - ``hfps_max_level_fv``
     - each write is announced on ``ahead_word_i`` one cycle ahead, no write in the first cycle after reset or while the level clears, debug reads only while idle
   * - ``hfps_topk_chain_fv``
     - a shift only while no key enters or moves, as ``hfps_topk`` drains the chain before a row is emitted
   * - ``hfps_pwr_fv``
     - the controller lowers ``QREQn`` only after a cycle in the run state (accept high, deny low) and raises it only after a cycle with accept low or deny high
   * - ``hfps_mport_fv``
     - clients and slave hold a request or beat until it is taken, and the slave answers only bursts it has accepted, per ID. ``smp_active_i`` and both error clears (``bld_err_clear_i``, ``smp_err_clear_i``) are free, so a clear can also come while an error response waits in the read skid buffer
   * - ``hfps_regs_fv``
     - the host holds an AXI4-Lite access until it is taken, the read slave serves one burst at a time with its ID, the sequencer takes a job only while its build slot is empty, a completion comes only for a job in the sample slot, and the Q-Channel controller follows the rules above. The slot model moves a job to an empty sample slot on a free ``handoff_i`` while the queue is not halted

The memory port is proved in groups, one task each. The read groups tie the write clients and write responses to zero, the write groups tie off the reads, and the error groups run both directions. A task with one group of properties is several times faster than one task with all of them. The sample slot's priority and the ingest cap take effect one cycle after ``smp_active_i`` rises, so the harness checks them against a registered copy of it. The fairness and progress counters restart whenever that copy is high, and the class fairness counters count only then.

Proof files
-----------

``formal/run.sh`` runs the tasks below, all but ``level_prove``. The depth of a bounded or cover task is in clock cycles from the reset, and each task proves or covers the statements named in its row.

.. list-table::
   :header-rows: 1

   * - file
     - task
     - kind
     - depth
     - statements
   * - ``fifo.sby``
     - ``prove_d3``, ``prove_d4``
     - ``abc pdr``
     - full
     - every assertion of ``hfps_fifo_fv``, at depth 3 and 4
   * - ``fifo.sby``
     - ``cover_d3``, ``cover_d4``
     - ``smtbmc`` cover
     - 16
     - ``c_push_pop``, ``c_full``, ``c_flush_full``, ``c_order``, ``c_out_stable``
   * - ``max.sby``
     - ``fifo_prove``
     - ``abc pdr``
     - full
     - every assertion of ``hfps_max_fifo_fv``
   * - ``max.sby``
     - ``fifo_cover``
     - ``smtbmc`` cover
     - 20
     - ``c_full``, ``c_order``, ``c_bypass``, ``c_wait``, ``c_out_stable``
   * - ``max.sby``
     - ``level_bmc``
     - ``abc bmc3``
     - 15
     - every assertion of ``hfps_max_level_fv``
   * - ``max.sby``
     - ``level_cover``
     - ``smtbmc`` cover
     - 20
     - ``c_repush``, ``c_write_queued``, ``c_stale_popped``, ``c_all_queued``
   * - ``max.sby``
     - ``level_prove``, not a default task
     - ``abc pdr``
     - full
     - every assertion of ``hfps_max_level_fv``
   * - ``mport.sby``
     - ``rd_route``
     - ``abc bmc3``
     - 12
     - ``a_rd_route``, ``a_rd_tracked_inside``, ``a_rd_onehot``
   * - ``mport.sby``
     - ``rd_count``
     - ``abc bmc3``
     - 12
     - ``a_rd_count``, ``a_rd_limit``, ``a_rd_pending``
   * - ``mport.sby``
     - ``rd_underflow``
     - ``abc bmc3``
     - 12
     - ``a_rd_no_underflow``
   * - ``mport.sby``
     - ``rd_tracker``
     - ``abc bmc3``
     - 12
     - ``a_r_tracked``
   * - ``mport.sby``
     - ``rd_fair``
     - ``abc bmc3``
     - 12
     - ``a_rd_fair``, ``a_rd_class_fair``
   * - ``mport.sby``
     - ``rd_progress``
     - ``abc bmc3``
     - 12
     - ``a_rd_progress``
   * - ``mport.sby``
     - ``rd_prio``
     - ``abc bmc3``
     - 12
     - ``a_rd_prio``
   * - ``mport.sby``
     - ``rd_cap``
     - ``abc bmc3``
     - 12
     - ``a_ingest_cap``, ``a_ingest_take``
   * - ``mport.sby``
     - ``wr_route``
     - ``abc bmc3``
     - 12
     - ``a_wr_onehot``, ``a_b_route``, ``a_b_fields``
   * - ``mport.sby``
     - ``wr_count``
     - ``abc bmc3``
     - 12
     - ``a_wr_count``, ``a_wr_limit``, ``a_wr_port_count``, ``a_wr_pending``
   * - ``mport.sby``
     - ``wr_underflow``
     - ``abc bmc3``
     - 12
     - ``a_wr_no_underflow``, ``a_wr_port_no_underflow``
   * - ``mport.sby``
     - ``wr_tracker``
     - ``abc bmc3``
     - 12
     - ``a_b_tracked``
   * - ``mport.sby``
     - ``wr_order``
     - ``abc bmc3``
     - 12
     - ``a_aw_order``, ``a_w_port``, ``a_w_tracked_inside``
   * - ``mport.sby``
     - ``wr_seq``
     - ``abc bmc3``
     - 12
     - ``a_w_seq``
   * - ``mport.sby``
     - ``wr_fair``
     - ``abc bmc3``
     - 12
     - ``a_wr_fair``, ``a_wr_class_fair``
   * - ``mport.sby``
     - ``wr_prio``
     - ``abc bmc3``
     - 12
     - ``a_wr_prio``
   * - ``mport.sby``
     - ``error``
     - ``abc bmc3``
     - 12
     - ``a_err_hold``, ``a_err_retired``, for each slot
   * - ``mport.sby``
     - ``error_bus``
     - ``abc bmc3``
     - 12
     - ``a_err_first``, ``a_err_slot``, for each slot
   * - ``mport.sby``
     - ``read_cover``
     - ``smtbmc`` cover
     - 16
     - ``c_rd_route``, ``c_rd_full``, ``c_r_tracked``, ``c_rd_fair``, ``c_rd_class_fair``, ``c_rd_progress``, ``c_rd_prio``, ``c_ingest_cap``
   * - ``mport.sby``
     - ``write_cover``
     - ``smtbmc`` cover
     - 16
     - ``c_b_route``, ``c_wr_full``, ``c_wr_port_answer``, ``c_b_tracked``, ``c_aw_order``, ``c_w_port``, ``c_w_seq``, ``c_wr_fair``, ``c_wr_class_fair``, ``c_wr_prio``
   * - ``mport.sby``
     - ``error_cover``
     - ``smtbmc`` cover
     - 16
     - ``c_err_first``, ``c_err_write``, ``c_err_clear_held``, ``c_err_retired``, ``c_err_hold``, ``c_err_other_clear``, for each slot
   * - ``mport.sby``
     - ``slice``
     - ``abc bmc3``
     - 12
     - ``a_slice_depth``, ``a_slice_valid``, ``a_slice_order``, ``a_slice_ready``, for each request and data slice, and ``a_idle_readies``
   * - ``mport.sby``
     - ``slice_cover``
     - ``smtbmc`` cover
     - 16
     - ``c_slice_full``, for each request and data slice, ``c_rd_stream`` and ``c_idle``
   * - ``pwr.sby``
     - ``prove``
     - ``abc pdr``
     - full
     - every assertion of ``hfps_pwr_fv``
   * - ``pwr.sby``
     - ``cover``
     - ``smtbmc`` cover
     - 16
     - ``c_accept``, ``c_deny``, ``c_accept_then_busy``, ``c_exit``, ``c_continue``, ``c_answer_wait``, ``c_exit_wait``
   * - ``regs.sby``
     - ``bmc``
     - ``smtbmc`` bmc
     - 40
     - every assertion of ``hfps_regs_fv``
   * - ``regs.sby``
     - ``cover``
     - ``smtbmc`` cover
     - 48
     - ``c_fetch``, ``c_prod_okay``, ``c_prod_error``, ``c_full_waits``, ``c_fetch_start``, ``c_stopped``, ``c_job_doorbell``, ``c_fetch_behind``, ``c_second_slot_waits``, ``c_denied_fetch``
   * - ``topk.sby``
     - ``prove_c4``, ``prove_c6``
     - ``smtbmc`` induction
     - 8
     - every assertion of ``hfps_topk_chain_fv``, with 4 and 6 cells
   * - ``topk.sby``
     - ``cover_c4``
     - ``smtbmc`` cover
     - 16
     - ``c_drop``, ``c_duplicates``, ``c_dropped_full``, ``c_shift``, ``c_falls``

Properties and results
----------------------

The memory port, register block and power manager rows are from one run of ``formal/run.sh``, the script behind ``make formal``, on the release 1.1 RTL of those units, first ``regs.sby`` and ``pwr.sby`` with one job each and then ``mport.sby`` with two. All 25 tasks passed. The other rows are from release 1.0 and were not rerun, because their units and harnesses have not changed.

.. list-table:: Release 1.1 run
   :header-rows: 1

   * - file
     - tasks
     - result
     - wall time
   * - ``mport.sby``
     - 21
     - 21 passed
     - 233 s with two jobs
   * - ``regs.sby``
     - 2
     - 2 passed
     - 321 s, of which the solver took 25 s in ``bmc`` and 286 s in ``cover``
   * - ``pwr.sby``
     - 2
     - 2 passed
     - 6 s

The run of the register block's change itself reported 295 s for ``regs.sby``.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - statement
     - engine
     - depth
     - result
   * - ``a_count``, ``a_count_range``, ``a_ready``, ``a_valid``
     - ``hfps_fifo``
     - ``count_o`` equals pushes minus pops since reset or flush, at most the depth, ready and valid follow it
     - pdr
     - full
     - pass
   * - ``a_order``, ``a_tracked_inside``
     - ``hfps_fifo``
     - the n-th pop returns the n-th push, an entry stays until popped
     - pdr
     - full
     - pass
   * - ``a_out_stable``
     - ``hfps_fifo``
     - the head holds while valid and not taken, unless flushed
     - pdr
     - full
     - pass
   * - ``a_no_overflow``
     - ``hfps_max_fifo``
     - the RAM part is never written when full
     - pdr
     - full
     - pass
   * - ``a_empty``, ``a_valid``, ``a_order``, ``a_tracked_inside``, ``a_out_stable``
     - ``hfps_max_fifo``
     - as for ``hfps_fifo``, across the bypass, the RAM read and the head queue
     - pdr
     - full
     - pass
   * - ``a_head_latency``
     - ``hfps_max_fifo``
     - while entries are held, the head is empty for at most one cycle
     - pdr
     - full
     - pass
   * - ``a_queued_once``
     - ``hfps_max_level``
     - no word is in the change queue twice
     - bmc3
     - 15
     - pass
   * - ``a_dedup_bit``
     - ``hfps_max_level``
     - a word's dedup bit is set while, and only while, the word is queued
     - bmc3
     - 15
     - pass
   * - ``a_stale_queued``
     - ``hfps_max_level``
     - a word written after its last refresh read is queued, including a write in the cycle of that read
     - bmc3
     - 15
     - pass
   * - ``a_pop_queued``
     - ``hfps_max_level``
     - a popped word was queued
     - bmc3
     - 15
     - pass
   * - ``a_conserved``
     - ``hfps_topk_chain``
     - for every key value, the copies held or passing equal those entered minus those dropped at the tail or shifted out
     - induction
     - 8
     - pass
   * - ``a_prefix``, ``a_sorted``, ``a_pass_behind``
     - ``hfps_topk_chain``
     - held cells form a prefix in ascending key order, and a key passing on is not smaller than the key held behind it
     - induction
     - 8
     - pass
   * - ``a_held_falls``, ``a_drop_bound``
     - ``hfps_topk_chain``
     - a held key only falls between flushes and shifts, and a key dropped at the tail is not smaller than any key held afterwards, so the chain keeps the smallest keys
     - induction
     - 8
     - pass
   * - ``a_moving``
     - ``hfps_topk_chain``
     - ``moving_o`` is high while, and only while, a key passes between cells
     - induction
     - 8
     - pass
   * - ``a_accept_idle``
     - ``hfps_pwr``
     - ``QACCEPTn`` falls only after a cycle with every activity input low
     - pdr
     - full
     - pass
   * - ``a_accept_deny``
     - ``hfps_pwr``
     - ``QACCEPTn`` low and ``QDENY`` high never occur together
     - pdr
     - full
     - pass
   * - ``a_accept_fall``, ``a_accept_rise``, ``a_deny_rise``, ``a_deny_fall``
     - ``hfps_pwr``
     - accept falls and deny rises only while ``QREQn`` has been low, accept rises and deny falls only while it has been high
     - pdr
     - full
     - pass
   * - ``a_answer_bound``, ``a_exit_bound``
     - ``hfps_pwr``
     - the block answers a request, and returns to run after the request is withdrawn, within 3 cycles
     - pdr
     - full
     - pass
   * - ``a_stopped_block``, ``a_qactive``, ``a_unit_enable``
     - ``hfps_pwr``
     - no fetch may start while stopped, ``QACTIVE`` is the OR of the activity inputs, a unit enable is its busy OR wake input outside reset
     - pdr
     - full
     - pass
   * - ``a_rd_route``, ``a_rd_tracked_inside``, ``a_rd_onehot``
     - ``hfps_mport``
     - every read beat reaches the port named by its ID's client field, in order, with its data, local ID, response and last flag, and at most one response valid is high
     - bmc3
     - 12
     - pass
   * - ``a_rd_count``, ``a_rd_limit``, ``a_rd_no_underflow``, ``a_rd_pending``
     - ``hfps_mport``
     - the read counter equals accepted requests minus completed bursts, stays within 4, never steps below zero, and the pending flag covers it
     - bmc3
     - 12
     - pass
   * - ``a_r_tracked``, ``a_b_tracked``
     - ``hfps_mport``
     - every retired read beat and write response finds its burst in the tracker
     - bmc3
     - 12
     - pass
   * - ``a_wr_onehot``, ``a_b_route``, ``a_b_fields``
     - ``hfps_mport``
     - each write response reaches exactly the port named by its ID, the cycle after it is taken
     - bmc3
     - 12
     - pass
   * - ``a_wr_count``, ``a_wr_limit``, ``a_wr_no_underflow``, ``a_wr_port_count``, ``a_wr_port_no_underflow``, ``a_wr_pending``
     - ``hfps_mport``
     - the total and per-port write counters equal requests minus responses, stay within 4 and never step below zero
     - bmc3
     - 12
     - pass
   * - ``a_aw_order``, ``a_w_port``, ``a_w_tracked_inside``, ``a_w_seq``
     - ``hfps_mport``
     - the n-th write address on the bus is the n-th one granted, the n-th write burst on the bus carries its length of beats from the port that requested it with the last flag on its last beat, and each port's beats reach the bus in order, none lost or repeated
     - bmc3
     - 12
     - pass
   * - ``a_rd_fair``, ``a_wr_fair``
     - ``hfps_mport``
     - without the sample slot's priority, a request held valid is granted before any other port is granted twice (at most 3 grants to others among the read ports and 2 among the write ports)
     - bmc3
     - 12
     - pass
   * - ``a_rd_class_fair``, ``a_wr_class_fair``
     - ``hfps_mport``
     - under the priority, a sample port's request held valid sees at most one grant to the other sample port
     - bmc3
     - 12
     - pass
   * - ``a_rd_progress``
     - ``hfps_mport``
     - without the priority, a read request held valid is granted by its fourth cycle in which the bus takes addresses and at most 2 reads are outstanding
     - bmc3
     - 12
     - pass
   * - ``a_rd_prio``, ``a_wr_prio``
     - ``hfps_mport``
     - under the priority, no port outside the sample slot is granted while a sample port (cache fill and readback, write-back and output) requests
     - bmc3
     - 12
     - pass
   * - ``a_ingest_cap``, ``a_ingest_take``
     - ``hfps_mport``
     - under the priority, the ingest port is granted only with fewer than 2 of its bursts outstanding, and once its count is at or below 2 it stays there while ``smp_active_i`` stays high
     - bmc3
     - 12
     - pass
   * - ``a_err_hold``
     - ``hfps_mport``
     - each slot's captured error holds until that slot's clear
     - bmc3
     - 12
     - pass
   * - ``a_err_retired``
     - ``hfps_mport``
     - each slot's captured client and response are those of an error response already handed to one of the slot's clients since the slot's clear
     - bmc3
     - 12
     - pass
   * - ``a_err_first``
     - ``hfps_mport``
     - each slot's captured client and response are those of the slot's first error response taken from the bus in or after the cycle of its clear, and never those of one taken before it and still inside the port
     - bmc3
     - 12
     - pass
   * - ``a_err_slot``
     - ``hfps_mport``
     - a slot captures only its own clients (ingest and build in the build slot, cache fill, write-back, output and readback in the sample slot), and neither captures client 0
     - bmc3
     - 12
     - pass
   * - ``a_cons_step``
     - ``hfps_regs``
     - ``DRING_CONS`` advances by one slot, modulo ``DRING_SIZE``, in the cycle after a descriptor fetch completes, and holds in every other cycle
     - bmc
     - 40
     - pass
   * - ``a_prod_okay``
     - ``hfps_regs``
     - ``CRING_PROD`` advances by one slot only after a completion with an OKAY response, and holds otherwise
     - bmc
     - 40
     - pass
   * - ``a_fetch_start``
     - ``hfps_regs``
     - a fetch request starts only if, in the cycle before, the queue was not halted, the completion ring had a free slot for the new job and for a job in the sample slot, no quiescence request was pending and the build slot was empty
     - bmc
     - 40
     - pass
   * - ``a_no_fetch_halted``
     - ``hfps_regs``
     - no fetch request starts in the cycle after the queue was halted. A fetch already under way when a record write fails is completed
     - bmc
     - 40
     - pass
   * - ``a_build_slot_busy``, ``a_halted_out``
     - ``hfps_regs``
     - no fetch request, open fetch or job offer while the build slot holds a job, and ``halted_o`` equals the queue's halted flag
     - bmc
     - 40
     - pass
   * - ``a_stopped_quiet``
     - ``hfps_regs`` with ``hfps_pwr``
     - while accepted (stopped), no read request, no job offer, no descriptor pending and every AXI4-Lite ready low
     - bmc
     - 40
     - pass

Several properties of release 1.0 were changed for release 1.1, each for the reason given:

- ``a_rd_progress`` allows 3 counted cycles of waiting instead of 2. With four read ports in round robin the bound of 2 fails, and a counterexample was found, so the bound follows the port count.
- The counters of ``a_rd_fair`` were widened. With four read ports its 2-bit counter could never exceed the bound, so the property was vacuous.
- The ingest cap is proved with a limit of 2 in the reduced harness, because with 4 reads outstanding there a cap of 4 would be trivially true. The cap of 4 of 32 bursts in the design is checked only by the unit testbench (``mport_priority``).
- ``a_no_fetch_halted`` said that no fetch request is made while the queue is halted. A fetch already under way when a completion write fails is completed, and only new fetch starts are blocked while halted, so the property now checks the start.
- ``a_one_job`` became ``a_build_slot_busy``, because a fetch now waits only for the build slot.
- The cover depth of ``regs.sby`` went from 32 to 48, because the descriptor fetch is now about 17 cycles longer with the region check. In the run above every cover statement of the file was reached by cycle 30.

Every harness also holds cover statements for the triggers of its properties, such as a retired read beat with three reads outstanding, a full queue popped, a tracked entry leaving a full queue, a drop at the chain's tail, a deny while busy, four reads outstanding or an error captured from each direction. All of them are reached. In the release 1.1 run the memory port's were reached within 3 to 9 cycles, the power manager's within 5 to 9, and the register block's within 5 to 30 (a second job fetched behind a sampling job in 30 and a fetch that waits for the second completion slot in 29). In release 1.0 the others were reached within 3 to 11 cycles.

``hfps_max_level`` also has a full proof, task ``level_prove`` of ``formal/max.sby``. It is not a default task because its run time varies widely (1.5 and 10 minutes in two runs). It passed.

Simulation counterpart
----------------------

Each property is written again as a concurrent assertion, with implications, ``$past`` and ``$stable``, in a checker under ``dv/formal_sim/`` that is bound into the same harness. The harness's one-expression assertions and its assumptions run in simulation as well, so an assumption that the testbench breaks is reported. The testbenches drive random traffic that keeps to the assumptions, with phases that fill and drain the queues, and resets in the middle of traffic, except for the register block. At the end each checker prints how often every trigger was seen, and a trigger never seen fails the test. A testbench prints ``TEST PASSED`` only with no failed property and no unseen trigger.

The RTL's own assertions run in these tests as well. ``a_out_stable`` of ``hfps_fifo`` leaves a flush out of its trigger, as the formal property of the same name does, instead of naming ``flush_i`` in ``disable iff``. A disable condition is evaluated with current values, so a flush driven by a flop has already fallen when the attempt that starts in the flush cycle is evaluated, and that attempt would fail on the emptied queue.

The topk testbench also runs the chain at its full size, 64 cells with 49-bit keys, and the max testbench checks the four-word level with the design's key banks.

The memory port's checker also holds the priority, cap and class fairness properties. ``a_err_slot`` of the memory port and ``a_halted_out`` of the register block have no counterpart.

The tests are listed in ``dv/formal_sim/tests.list``, which ``make test`` runs. The results below are those of that list run by ``dv/run_tests.sh`` with two jobs. The memory port, register block and power manager tests passed on the release 1.1 RTL in the runs made with those changes and were not repeated for this document. The others are from release 1.0 and were not rerun.

.. list-table::
   :header-rows: 1

   * - test
     - harnesses
     - result
   * - ``formal_sim_fifo``
     - ``hfps_fifo_fv`` at depths 3 and 4
     - pass
   * - ``formal_sim_max``, ``formal_sim_max_b``
     - ``hfps_max_fifo_fv``, ``hfps_max_level_fv``
     - pass
   * - ``formal_sim_topk``
     - ``hfps_topk_chain_fv`` with 4 and 64 cells
     - pass
   * - ``formal_sim_pwr``
     - ``hfps_pwr_fv``
     - pass
   * - ``formal_sim_regs``, ``formal_sim_regs_b``
     - ``hfps_regs_fv``
     - pass
   * - ``formal_sim_mport``, ``formal_sim_mport_b``, ``formal_sim_mport_c``
     - ``hfps_mport_fv``
     - pass

Sequencer
---------

``hfps_seq_fv`` holds ``hfps_seq`` in the design's configuration and checks the two-slot rules of the sequencer. Jobs are kept short (M of 1 or 2, N up to 3, K up to 2), so a job can reach its completion record within a dozen cycles. The harness is reset only at the start, and every input not named below is free, including every input of the sample slot.

.. list-table:: Environment
   :header-rows: 1

   * - side
     - assumption
   * - register block
     - an offered job is held until it is taken, its tag is its number in descriptor order modulo 16, and only a job without a fetch or descriptor error is marked serial
   * - completion
     - one response per record handed to the output unit, ``cpl_err_i`` only with a response, and ``halted_i`` high in the cycle after an error response and rising at no other time
   * - build slot
     - ``ing_done_i`` only for an input read that has been accepted, ``bld_done_i`` and ``bld_fault_i`` only for an accepted build command, and ``bld_done_i`` only after the end of the input. A clear of the build slot ends both commands

.. list-table:: Properties
   :header-rows: 1

   * - property
     - statement
     - task
     - engine
     - depth
     - result
   * - ``a_two_jobs``
     - jobs taken minus record responses never exceed two
     - ``count``
     - pdr
     - full
     - pass
   * - ``a_bank_apart``
     - while the sample slot holds a job, from the cycle after its handoff to its record's response, the build bank differs from the sample bank from any clear of the build slot until the next handoff
     - ``bank``
     - pdr
     - full
     - pass
   * - ``a_record_order``, ``a_record_once``
     - the n-th record handed to the output unit carries the tag of the n-th job taken, and no record is handed while an earlier one waits for its response
     - ``order``, ``order_prove``
     - bmc3, pdr
     - 25, full
     - pass
   * - ``a_region_quiet``
     - a serial job taken while an earlier record has no response presents no build-slot clear, error clear, start, build command or ingest command up to and including the cycle of that response
     - ``region``
     - pdr
     - full
     - pass

``order_prove`` is not a default task, because it took about seven minutes on the loaded machine where the others took one to two. It passed. The ``cover`` task (``smtbmc``, depth 20) reaches two jobs in flight and a build started beside a sampling job in 6 cycles, a serial job held and then started in 7 and 9, a handoff after a halt in 10, and a second completed record whose build ran beside the first job in 12. Under ``formal/run.sh`` with two jobs the default tasks took two and a half minutes.

``formal_sim_seq`` and ``formal_sim_seq_b`` run the same harness with the properties rewritten as concurrent assertions in ``hfps_seq_sva``. ``tb_seq_sva`` drives 100,000 cycles of free traffic that keeps to the assumptions above, with rates that change every 400 cycles. The sequencer's own assertions are switched off in these two tests, because the free sample-slot traffic breaks their input rules (a sample with no walk request, a ``qdone`` for an idle tag, for example). They run in the unit tests of ``dv/unit/seq``. Both tests passed, with every trigger seen.

What is left out
----------------

- The memory port is proved to depth 12 only. Property-directed reachability did not finish a read group within ten minutes. The captured burst address is not checked, beats with an ID of no client are never sent, and the 4 KiB rule and the AXI burst lengths are left to the simulation assertions.
- The ingest cap is proved at 2 bursts in the reduced harness. The design's cap of 4 is left to the unit test ``mport_priority``, and the per-slot byte counts and idle outputs to the memory port's unit tests.
- Progress of the memory port's writes is proved as a bound on grants to other ports only, not in cycles, because a write grant also waits for the write-order FIFO and so for the clients' data and the bus.
- Only the insertion chain of the top-K selector is proved. The selectors, the published K-th key and the row emission of ``hfps_topk`` are not.
- In ``hfps_max_level`` only the change queue and its dedup bits are proved. The refresh maxima and the argmax walk are left to the unit test of ``hfps_max``. The harness still assumes that no level write comes in the first cycle after reset, although ``ahead_queued_q`` is reset now, and ``level_bmc`` on a copy of the harness without that assumption passed to depth 15 as well.
- The register-block harness leaves out the debug window, the interrupt, descriptor decoding with the region check, the bus error copy at each record and resets after the first. Its sequencer is a model of the two slots.
- The performance counters of ``hfps_pwr`` and the data paths (distance lanes, builder, cube enumeration, page cache) are not proved.
- The sequencer's record order is proved to depth 25 by default, and in full only by ``order_prove``. Its harness has one reset. Completion statuses, the abort and halt rules, checkpoints and the sample slot's protocol are left to the unit tests of ``dv/unit/seq``.
