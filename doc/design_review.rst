Design review
=============

The architecture was reviewed before design work from the requirements and the plan alone, and a second set of cases was raised later against the same plan. Each row gives the failing case, its severity, the fix that the design carries, and the test or run that covers it. Test names refer to the unit lists in ``dv/unit/*/tests.list``, the top-level list ``dv/tb/tests.list``, the performance list ``dv/tb/perf.list`` and the list ``dv/formal_sim/tests.list`` of the formal properties in simulation. A run named by its make target is one of the implementation or model steps.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Consecutive points of a new cube read the occupancy bitmap before the first one has written it, so the cube is allocated several times, pages become unreachable and a scene of 3,000 cubes reports overflow. A bitmap word rewritten whole also loses a second new cube of the same 64-cube block.
     - critical
     - The build pipeline forwards cube existence, page-table index, bitmap word and page-table entry from every later stage. A new cube sets one bit of the forwarded word. An assertion refuses a cube allocated twice.
     - ``build_mixed_s1``, ``build_mixed_s2`` (new cube every cycle, whole blocks back to back), ``build_spacing``, ``build_spacing_16k`` (a cube seen again after 1 to 6 points, as an old cube, a new cube and a new neighbor in the same block), ``build_splits`` (the same tables at two other splits), ``checkpoint_773`` (every admitted point in one slot)
   * - 2
     - Job B with 90 pages after job A with 9,000 refreshes words whose keys still hold A's values, and the walk returns A's index. The same after reset or after an abort that left a dedup bit set.
     - critical
     - Every job starts by clearing the bitmap, every hierarchy level, the change FIFOs and dedup bits, the cache tags and the selectors.
     - ``max_seed1`` (small job after a large one across a clear), ``fps_m1`` (two jobs), ``mix40``, ``faults``, ``abort``, ``reset_mid`` (an exact job after a reset in mid-job)
   * - 3
     - A bus error on a build write with input beats in flight stalls the pipeline, so ingest stops taking read data and the bursts never finish. An abort one cycle after the completion record's address handshake writes a second record.
     - critical
     - A fatal cause puts every unit into a discard state in which it issues nothing and keeps consuming. The queues are cleared once the memory port is idle, and only then is the record written. An abort after the record is committed has no effect.
     - ``seq_fatal``, ``seq_commit_abort``, ``seq_drain``, ``drain_ingest``, ``drain_build`` (abort, bus error and cube overflow aimed at input reads and build writes), ``bus_error_ingest``, ``bus_error_build``, ``bus_error_fill_thrash``, ``bus_error_writeback``, ``bus_error_output``, ``abort``
   * - 4
     - A quiescence request and a doorbell come in the same cycle. The request is accepted and a descriptor read is issued while the clock may stop, and nothing wakes the controller.
     - major
     - No descriptor fetch starts once the synchronized request is low. ``QACTIVE`` is high while a descriptor is pending, a job runs or a transaction is outstanding.
     - ``pwr_qchannel``, ``pwr_regs_doorbell``, ``qchan``
   * - 5
     - A ball query with r² = 0xFFFFFFFF computes the bound r² + 1 = 0 and visits only the center cube.
     - major
     - The bound is min(r², 2,151,542,787) + 1.
     - ``seq_group`` (bound sent to the cube unit, r² of all ones in about one job in five), ``ball_all`` (r² of all ones), ``group_dup_k_above`` (r² of all ones at K = 63), ``ball_radius_edge``
   * - 6
     - A ball query over 100 one-point cubes pins all 64 lines, because grouping writes no distance record and the pin was released only by the write-back, and lookup 65 hangs.
     - critical
     - A line is unpinned when the lanes return it, after the write-back data in FPS and after the match stage in grouping.
     - ``pcache_grouping`` (2,000 ball-query requests over 100 pages, more than the 64 lines, with no distance record read or written), ``pcache_all_pinned``, ``ball_all`` (every query visits all pages of a 1,200-point scene, more than 64), ``group_sparse_knn``, ``ball_smoke``, ``knn_smoke``
   * - 7
     - Late iterations on a 120,000-point street scene touch one or two dense cubes but fetch about 22 pages each, and the loop takes about 10.4 million cycles.
     - critical
     - Each page has a bounding box, tested before the page is requested. Scenes are generated in scan order.
     - ``cube_773``, ``cube_881``, ``cube_665`` (page box test against a brute-force page list), ``perf_street_120k`` in ``make perf`` (7,956,599 cycles on the release 1.1 RTL)
   * - 8
     - The budget ignored the limit of 16 pages per round trip, the write-back beats of dirty victims, a two-cycle chain hop and the refresh time.
     - major
     - The budget counts 7 cycles per further missed page, 2 per dirty victim and 30 for refresh. The chain walk takes one hop per cycle with the next-page table addressing its own next read.
     - ``perf_street_120k`` in ``make perf`` and ``perf_16k`` in ``make test`` (cycle, byte and evaluation targets), ``pcache_timing`` (7 cycles per further miss, 2 per dirty victim), ``max_refresh_budget``, ``max_refresh_budget_16k`` (refresh within 30 cycles of the last update, walk within 12), ``cube_chain_773``, ``cube_chain_665`` (one cube of 76 and of 128 pages requested on consecutive cycles)
   * - 9
     - A top-k insertion of one candidate per cycle into 64 entries needs a broadcast, a 49-bit compare and a 3:1 merge in one cycle, 1.6 to 1.7 ns.
     - major
     - A systolic chain of 64 cells, each with one compare and one swap per cycle. The stop test and row write wait until the chain has drained.
     - ``topk_random``, ``topk_random_s2``, ``formal_sim_topk`` (function of the chain), ``make synth`` and ``make pnr`` (``hfps_topk`` meets the clock)
   * - 10
     - A selector reused for query 2 while the lanes still hold query 0's K-th key drops valid candidates, and overlapping queries filter each other's pages.
     - major
     - The threshold is published per selector with its query tag, used only on pages of that tag, and withdrawn on reallocation.
     - ``topk_random`` (reallocation), ``dist_seed1`` to ``dist_seed3`` (thresholds per tag)
   * - 11
     - A checkpoint at the last iteration after dirty records are dropped leaves all-ones distances in memory, and the requirements ask for a debug read port rather than a backdoor.
     - minor
     - The flush precedes any drop. The debug window reads a page's distance record through the memory master.
     - ``seq_checkpoint``, ``regs_debug``, ``checkpoint_773``, ``checkpoint_665_int16``
   * - 12
     - The plan ended FPS after the sampling phase, so no completion record was written.
     - minor
     - FPS skips only the grouping phase.
     - ``fps_smoke`` and every FPS test
   * - 13
     - A DECERR on a descriptor fetch had two possible statuses and no tag.
     - minor
     - Bus error status, client 0, tag zero, and the consumer index advances.
     - ``regs_fetch_error`` (SLVERR and DECERR on either beat), ``bus_error_desc_decerr``, ``bus_error_desc`` (SLVERR)
   * - 14
     - A doorbell written while the clock is stopped cannot wake the block, because ``QACTIVE`` needs a clock edge to see it. Open register accesses and debug reads did not block the accept.
     - major
     - ``QACTIVE`` also follows the AXI4-Lite valid inputs combinationally, the AXI4-Lite readies stay low while stopped, and quiescence is denied while any register access, valid or debug read is open.
     - ``pwr_qactive``, ``regs_access`` (held read while stopped), ``qchan`` (doorbell while the clock is stopped), ``qchan_points`` (requests denied with a debug read open and with a register response not taken)
   * - 15
     - An abort while the completion record's write address waits for ``AWREADY`` produces a second record or a changed one.
     - major
     - The cut-off is the cycle in which the sequencer commits the status and hands the record to the output unit, before any valid of the record.
     - ``seq_commit_abort``, ``abort``, ``abort_points`` (abort after the record's address), ``doorbell_abort`` (abort swept over the end of a job)
   * - 16
     - ``QREQn`` is asynchronous, and two units sampling it directly can disagree, so the block accepts with a descriptor read outstanding.
     - major
     - ``QREQn`` is synchronized once in the power unit, and that single value blocks fetches and decides accept or deny.
     - ``pwr_qchannel``, ``pwr_regs_doorbell``
   * - 17
     - A completion record write error halts the queue with no defined restart, and the producer index would advance over an unwritten slot.
     - major
     - The producer index holds, the failed record's tag and status are readable, and clearing the error flag resumes the queue, whose next record takes the same slot.
     - ``regs_cpl_error``, ``cpl_error``, ``cpl_error_fields``
   * - 18
     - With the lookup in two stages, a second request for an uncached page is matched in the cycle in which the first allocates it, misses and allocates the page into a second line.
     - critical
     - A request registered in the cycle of an allocation for the same page is registered as found in the victim line and joins its fill. The action stage asserts that its registered match still names the line holding the page.
     - ``pcache_back_to_back``, ``pcache_hazard_back_to_back``, ``pcache_hazard_join_fill``, ``pcache_pipe`` in ``make model``
   * - 19
     - A request for a cached page is matched in the cycle in which the miss ahead of it evicts that page, then hits the victim line and is delivered the new page's records.
     - critical
     - A request that matched the victim line in the cycle of the allocation is registered as a miss and refills the page after its write-back.
     - ``pcache_back_to_back``, ``pcache_hazard_victim``, ``pcache_pipe`` in ``make model``
   * - 20
     - The victim chosen a cycle ahead is the line that the current cycle allocates, pins or flushes, so two misses in a row refill one line, or a pinned or copying line is overwritten.
     - critical
     - The choice leaves out the line allocated, pinned or flushed in the cycle it is made, and an assertion refuses a registered victim that is filling, pinned or copying.
     - ``pcache_back_to_back``, ``pcache_random``, ``pcache_pipe`` in ``make model``
   * - 21
     - The lowest-numbered unpinned victim leaves the high-numbered lines holding pages that are never used again, so the cache works with a fraction of its lines.
     - major
     - The victim goes round from the line after the last one allocated, within the order invalid, clean, dirty.
     - ``pcache_back_to_back`` (a full round of new pages replaces every line)
   * - 22
     - A cyclic scan of one page more than the unpinned lines misses on every page with the round robin, where the lowest-numbered order kept all but one of them cached.
     - minor
     - None in the cache. This is the cost of a replacement order that goes round the lines (row 21), and it is bounded by the sampling-loop byte target.
     - ``pcache_hazard_victim`` (cyclic re-scan), ``perf_16k``

Page cache pipeline
-------------------

The split of the cache lookup into a registered tag match and an action stage, with the victim chosen a cycle ahead and replaced round robin, was reviewed later from its pipeline model, its notes and the cache sections of the design manual alone. Each case was worked cycle by cycle and then run as a directed test of ``tb_pcache_hazard``, whose reference model of the cache's visible behaviour is its own. The unit runs there on a clock gated as in the block, enabled by ``busy_o`` or by a valid, clear, discard, flush or drop at its inputs. The cases were:

- the same page two and three times in a row, cold and cached,
- a join looked up from two cycles before to three cycles after the last beat of its fill,
- a hit on the only victim, followed at once by a miss,
- a miss that evicts the page requested next, with and without its write response held back,
- a ret taken in the action cycle of a hit on its line,
- a flush at each of 24 offsets in a stream of hits, misses and rets,
- a drop with write-backs in flight, followed by the evicted pages,
- a discard at each of 24 offsets, and while a miss waits for a victim or for a write response,
- an error response on each beat of a fill that has joins waiting, followed by the discard,
- one line pinned by 40 requests while 72 other pages pass,
- random streams, and jobs of sampling, grouping and drop phases with discards.

No case broke the split design or the single-stage lookup before it. The one finding is below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - Round-robin replacement misses every page of a cyclic re-scan one page larger than the free lines. When the lines hold pages filled in one order and, after one new page, the same pages are requested again in that order, each miss evicts the page requested next. All 63 pages are read again, where the lowest-numbered order reads one of them again.
     - minor
     - None, because the targets hold. In ``perf_16k`` (``make test``), run on the revision that split the lookup, the split design reads 10,514,496 bytes in the sampling loop in 1,077,016 cycles with 1,004 cache hits, against 10,558,080 bytes, 1,079,051 cycles and 777 hits with the single-stage lookup.
     - ``pcache_hazard_victim`` (its log gives the pages read again), ``perf_16k``

Two jobs in flight
------------------

The plan for release 1.1, in which the build tables have two banks and the next job builds while the current one samples and groups, was reviewed in the same way from the requirements and the plan with its new section. Each case below was fixed in the plan before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 14
     - FPS jobs 1, 2 and 3 with disjoint regions. Job 2 meets its build fence and waits for the sample slot, the build slot counts as free, job 3 is fetched and builds into the bank that job 2 holds, so job 2 samples job 3's tables. A job 3 that reads job 1's output would also be compared only with job 2.
     - critical
     - A job holds the build slot until it enters the sample slot, and the next descriptor is fetched only while the build slot is empty. A job builds into the bank that no other job in flight holds and keeps it until its record's response.
     - ``seq_overlap`` (jobs handed while the sample slot runs, bank alternation, the build slot waiting for the sample slot), the proofs ``count`` and ``bank`` of ``formal/seq.sby`` and ``formal_sim_seq`` (at most two jobs in flight, never one bank for both slots), ``regs_fetch_slots`` (no fetch while the build slot is busy), ``overlap_stream`` and ``mix40_overlap`` (streams of jobs, each exact), ``build_banks``, ``build_banks_16k``
   * - 15
     - Job 1 is paused at a checkpoint while job 2 builds. A debug read of a page distance record gets SLVERR on the descriptor-fetch client, which belongs to the build slot, so job 2 ends with a bus error it never had.
     - critical
     - Debug reads use a local ID of their own and belong to neither slot. Their errors reach only ``DBG_STATUS``.
     - ``slot_checkpoint`` (a debug read error in a pause while the other job builds, both jobs exact), ``mport_slots`` (client 0 captured in neither slot), ``regs_fetch_slots`` (debug reads while one job is paused and another builds)
   * - 16
     - Job 1 ends on a fill DECERR while job 2 has already failed in the build slot. Job 2's record lands about 150 cycles after job 1's interrupt, and the handler reads job 2's error address and counters.
     - major
     - The record carries the client and bits 31:0 of the failing burst's start address in word 7. The bus error registers and the performance counters are loaded when each record is written.
     - ``slot_build_faults_bus``, ``slot_sample_faults_cache``, ``slot_sample_faults_out``, ``slot_both_faults`` (status, client and word 7 of every record, and the registers read after each record against that job's own traffic), ``regs_bus_error``, ``pwr_handoff``
   * - 17
     - Frame 2's build, about 60,000 read and 48,000 write beats, lands on frame 1's early iterations, which are bound by bandwidth, and costs about 108,000 cycles, while priority of the fills at the read address protects only the late iterations.
     - major
     - The sample slot's requests win every read and write arbitration, and the build slot holds at most 4 read bursts while a job samples, so it uses the beats that sampling leaves idle.
     - ``mport_priority``, the tasks ``rd_prio``, ``rd_cap`` and ``wr_prio`` of ``formal/mport.sby``, ``perf_two_frames`` (``make perf``: the first frame's record within 9,000,000 cycles of the doorbell while the second frame builds)
   * - 18
     - A page region starting 1 MiB below the top of the address space wraps, so its late pages land on the previous job's sample list, and a single range compare flags nothing.
     - minor
     - The descriptor check gives the descriptor error status to a descriptor any of whose regions passes the top of the address space.
     - ``regs_region`` (each of the six regions ending exactly at 2^40 and past it), ``region_top`` and ``slot_build_faults_early`` (a region past 2^40 gives the descriptor error and no memory access), ``regs_desc_checks``
