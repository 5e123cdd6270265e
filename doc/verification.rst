Haslemere-FPS verification
==========================

The block is verified at its ports. The top-level testbench ``tb_top`` plays the host, the memory and the Q-Channel controller around ``hfps_top`` and compares every output with a brute-force C reference model called over DPI. The model and the testbench were written from the Haslemere-FPS interface specification and the requirements, without reading the RTL, and share no code with it. Where the specification and the design disagree, the specification decides.

Reference model
---------------

``dv/model/hfps_ref.c`` holds the model. It quantizes the input records exactly as the specification states (``nearbyint(ldexp(v, s)) - o`` for fp32, ``v - o`` for int16, NaN and infinity drops counted apart from crop drops), keeps every squared distance as a 64-bit integer and computes:

.. list-table::
   :header-rows: 1

   * - function
     - result
   * - ``ref_fps``
     - sample list, each sample the admitted, unsampled point with the largest distance to the samples so far, ties to the lowest index
   * - ``ref_ball``
     - for each sample the K smallest indices within squared distance r², ascending, padded with the first
   * - ``ref_knn``
     - for each sample the K nearest points by distance and then index, padded with the first
   * - ``ref_biased_prepare``
     - biased distance D of every point after a given number of centers (0 for a used center, ``d + 1`` otherwise)
   * - ``ref_layout``
     - non-empty cubes and pages of a split, counted in arrival order as the build allocates them, and which overflow is reached first
   * - ``ref_expected_status``
     - the completion status of a descriptor: descriptor error, cube or page overflow, not enough points, completed with drops or completed
   * - ``ref_knn_median_dist2``
     - the median over the rows of the last kNN table of the squared distance from the sample to its K-th neighbor (the upper median for even M)
   * - ``ref_ball_count_stats``
     - the median number of admitted points within r² of a sample, uncapped, and the number of samples with fewer than K

The sampling loop keeps one running minimum per live point and compares keys ``{distance, ~index}``, so it is exact and fast enough for the 120,000-point target run (about ten seconds for 30,000 samples).

``dv/model/test_ckdtree.py`` checks the model against independent implementations on seven scenes. Quantization is redone in NumPy, squared distances are compared with SciPy's ``cKDTree`` neighbors and with NumPy, the sample list with a naive NumPy FPS, ball membership with ``query_ball_point`` and kNN distances with ``query``. It prints one PASS or FAIL line per check and exits non-zero on any failure. It needs NumPy and SciPy from PyPI.

.. code-block:: sh

   python3 dv/model/test_ckdtree.py --build build/model

Scene generator
---------------

``dv/model/scene.c`` makes fixed-seed scenes. It is linked into the testbench and, with ``-DSCENE_MAIN``, builds a small command-line program that writes the records of one scene to a file. A street scene is seen by a sensor of 64 rings from +2 to -24.9 degrees at 1.8 m height, which spins column by column. Each ray is cast against the ground, building facades on both sides of the street with gaps for side streets, poles and parked and moving cars, with 1.5 cm of range noise and a 60 m range limit. Density therefore falls with range as on a real sensor. One return in a hundred is duplicated, and the records are in scan order. The scale exponent is 8 (1/256 m) and the origin is (-16384, -16384, -512), so the scene fits the quantized box without drops.

.. list-table::
   :header-rows: 1

   * - kind
     - content
   * - ``street``
     - the street scene, 1,000 to 131,072 points
   * - ``one_cube``
     - every point in one 128 x 128 x 64 box that is a single cube at every split from 6/6/5 to 8/8/1, a fifth of them repeated
   * - ``duplicates``
     - N/16 distinct points, each repeated about 16 times in shuffled order, for M greater than the distinct count
   * - ``limits``
     - the box corners first, then points on the faces and edges of the box, where squared distances approach 2,151,542,787. In fp32 it adds rounding ties on both sides of every box limit (for example 32767.5 rounds to 32768 and is cropped)
   * - ``radius_edge``
     - a start point 300 units below the cube boundary x = 10240, and points at squared distance exactly 90,000 (on the boundary face, diagonally and along every axis) and at 90,001, with r² = 90,000 as the suggested radius
   * - ``uniform``
     - uniform points over the whole box, which overflow the cube table beyond about 8,500 points at 7/7/3
   * - ``drops``
     - a street scene with one record in forty spoiled by a NaN, an infinity or an out-of-range coordinate

The 120,000-point street scene of seed 1 has 2,176 non-empty cubes and 8,692 pages at 7/7/3, 4,182 cubes and 9,774 pages at 8/8/1, and 1,935 cubes and 8,649 pages at 6/6/5.

Testbench
---------

``tb_top`` instantiates ``hfps_top`` by its ports and the following components. Every test has a cycle watchdog (``+timeout``, 3,000,000 cycles by default) that fails it on a hang, and ends with ``TEST PASSED`` or ``TEST FAILED``.

.. list-table::
   :header-rows: 1

   * - component
     - behavior
   * - ``axi_dram``
     - AXI4 memory slave backed by a sparse store in C. The first read beat comes 100 cycles after the address handshake and at most one 32-byte beat moves per cycle across reads and writes. Up to two address ranges, each given by a base, a size and a number of cycles, add those cycles to the latency of every read burst that starts inside them, so that one job's page regions can be served slower than another's. Ready and valid of every channel can be throttled by a percentage, read data of different IDs reordered and interleaved beat by beat, and write responses reordered across IDs. SLVERR or DECERR is injected by address range, by client, from a given cycle and for a given count, or on the first read beat or write response of a job client handed out from a given cycle. It counts beats and bursts per client, strobed bytes written and bytes read from probe ranges, and records the first error response it returns Each channel can also be stalled for long random stretches, independently of the others: the ready of AR, AW or W is held low, or no R beat or B response is presented. The write response of one address can be held until the test releases it
   * - ``axil_host``
     - AXI4-Lite master with random delays between address, data and response, checking every response is OKAY and every read is free of unknown bits
   * - ``qchan_ctrl``
     - Q-Channel controller that requests, withdraws after a deny, stops the block's clock in the stopped state and restarts it and leaves when ``QACTIVE`` rises
   * - host tasks in ``tb_top``
     - program the rings, write descriptors and the doorbell, wait for the interrupt, read completion records, advance the consumer index and read the debug window

These checks run in every test:

- no AXI4-Lite ready is high while the reset is low (from its second clock edge) or at the first three rising edges after it, and no memory valid, ``rready`` or ``bready`` while it is low or at the first two,
- every memory burst is INCR, 32-byte, at most 16 beats, ``cache`` 0011 and ``prot`` 000, does not cross 4 KiB, has as many data beats as its length, and keeps valid and payload until ready,
- at most 32 read and 64 write bursts are outstanding,
- the completion record is written only when no other write of the block awaits its response,
- no memory request starts while the Q-Channel is stopped, and a quiescence request is accepted only with no transfer outstanding and every job that has been doorbelled completed,
- the Q-Channel handshake order, and no unknown value on a control output after reset,
- the rules of two jobs in flight that the port monitor checks (section Two jobs in flight),
- the rules of the memory master that the memory port monitor checks (below).

The memory port monitor of ``tb_mport_monitor.svh`` watches the AXI master's ports in every test of ``tb_top``, apart from the memory model's own checks, and fails the test on a broken rule. It reports the first four and counts the rest. It follows every burst from its address handshake to its last read beat or its write response, and takes the jobs in flight from the port monitor of section Two jobs in flight.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - payload held
     - AR and AW keep valid and every payload field (ID, address, length, size, burst, cache and prot) until ready, and W keeps valid, data, strobes and ``wlast``. R and B of the memory model are checked the same way, so that a change of the model cannot hide a fault
   * - write beats
     - ``wlast`` comes on exactly beat AWLEN + 1 of each burst, also when the data comes before the address
   * - 4 KiB
     - no burst crosses a 4 KiB boundary
   * - outstanding
     - at most 32 read bursts, each open from its address handshake to its last beat, and 64 write bursts, each open from its address handshake to its response
   * - client codes
     - reads carry client 0, 1, 3 or 6 and writes client 2, 4 or 5 in ID bits 7:5 (interface specification, table Client codes). The specification gives no rule for the lower five bits, so they are not checked
   * - responses
     - every read beat and write response has an open burst of its ID and answers the oldest one, ``rlast`` comes on exactly the last beat, and a write response comes only after the burst's last data beat
   * - completion record
     - when a record's address is presented, no fill or readback and no write-back or output write is open, and no input read or build write either unless a later job has been fetched. From the record's address to its response no fill, readback or write-back starts. The output writes of that window are checked by the port monitor of two jobs in flight
   * - no job in flight
     - no fill, readback, write-back or output write starts while no job is in flight
   * - responses taken
     - no read beat or write response waits more than 20,000 cycles for its ready while the clock runs. The specification gives no bound, so this one is the testbench's

At the end of a test the monitor prints the number of write bursts and records, the most reads and writes that were open at once, and the longest wait of a read beat and of a write response.

Faults planted in a copy of the testbench, one per run of a short FPS job under 60 % traffic, were caught by these checks: a prot change while AR waited, an AW withdrawn while waiting, a write on client 3, a read moved to cross 4 KiB, ``wlast`` on the first beat of a two-beat burst, a read beat with a wrong ID, ``rready`` held low for 25,000 cycles, a fill read before the first job and, with the limits of the copy changed, a read limit of 8 and write-backs that are never counted as answered (record check). The check of the window between a record's address and its response was not seen to fire, because the copy found no read request in any such window of ``mport_stream_random``.

Input and output arrays start at a random multiple of 256 bytes within their region, so the block must split bursts at 4 KiB boundaries. For a completed job the sample list, the sample coordinates and, in the grouping modes, the group table are compared word by word with the model, together with the record's tag, status, counts and sample count. The output arrays are filled with 0xDEADBEEF before the job, and the word after each array must keep it. The record's cycle count must lie within the cycles the testbench saw.

Checkpoint invariants
---------------------

With ``+checkpoints=c1,c2,...`` the job pauses after each named iteration, and ``tb_top`` checks the three invariants of the requirements through the debug window and the paused page regions before it resumes the job:

1. The occupancy bitmap equals the model's set of cubes. Each cube's page-table entry leads through the next-page table from the head to the tail page, and the slots of these pages hold exactly the cube's admitted points, each once, with the model's coordinates. No page belongs to two chains, and the tail box in the page table equals the tail page's box.
2. Each page's box equals the box of its points, the level-0 key of each page equals the largest ``{D, ~index}`` of its slots, and each entry of levels 1 to 3 and the top equals the maximum of its 16 children. Unused pages have key zero. The top key equals the key of the model's next sample, and the leaf point table gives that point's coordinates.
3. Every cached D equals the model's biased distance for the samples used as centers so far. D is read from the page distance region, and 64 random slots are read again through the debug window's memory path.

Fatal drain
-----------

A fatal cause must not leave a request of the failed job behind. The drain tests aim each cause at the cycle in which a request of one memory client sits in the memory port's input stage, which cannot be seen at the ports, so they find it by sweeping. A run of the aimed job without a cause gives the cycles, counted from the doorbell, at which the client's requests appear on the bus (``arvalid`` or ``awvalid`` with the client's ID). For the chosen request k, the cause cycle is then bisected between a cycle that suppresses request k and one that lets it out, and every cycle from four before to three after the first one that lets it out is run as well. Across that window the cause meets the request in the client, in the port's input stage and on the bus. Each run uses the same job at the same addresses, and the memory model starts each run with the same read and write turn, so the traffic before the cause repeats the run without one cycle for cycle, which every run checks.

.. list-table:: Causes and the clients they reach
   :header-rows: 1

   * - cause
     - how it is raised
     - clients
   * - abort
     - ``ABORT`` written from the chosen cycle
     - every client, because the write can come in any phase
   * - bus error
     - SLVERR or DECERR on the first read beat or write response of a job client handed out from the chosen cycle
     - every client, but only where job traffic is answered around the request. Before the first input read nothing of the job is outstanding (the descriptor fetch is not a job client), so the ingest case aims at a later read
   * - cube overflow
     - 8,192 cubes at 7/7/3, then a chosen number of points in the first cube, then a new cube on every record (int16)
     - input reads and build writes only, because the builder raises it while it takes points, and the cache fills, write-backs and output writes start after the build fence

Every run checks the completion status (aborted, bus error with the client of the failing response and ``BUSERR_INFO`` and ``BUSERR_ADDR`` against it, or cube overflow, which the model must also predict), that no read burst is open and no write unanswered when the record's address is presented, that no request of a job client follows the record before the next descriptor fetch, and that no write reaches the failed job's page regions or output arrays while the next job runs. The next job (300 street points, a random split, format and start, and 12 to 20 samples) must match the model exactly. An abort aimed at the last output write may land after the commit, and a bus error aimed there may find no response left to fail, so those runs accept a completed job that matches the model instead.

Two jobs in flight
------------------

From release 1.1 the next job's build runs while the job before it samples and groups (interface specification, section Two jobs in flight). The port monitor of ``tb_overlap_monitor.svh`` checks that section passively in every test of ``tb_top``, and a broken rule fails the test. It follows the ring registers on the register slave, decodes each descriptor from its fetch and works out the region rule from the fifteen region pairs itself, without reading ``STATUS``. It requires that:

- descriptors are fetched from consecutive ring slots, each as one read burst of two beats, and no fetch starts while two jobs are in flight,
- record tags follow the fetch order, with tag zero for a failed fetch,
- a job that the region rule holds issues no input read or build write (clients 1 and 2) before the earlier job's record has its write response,
- a job that fails its fetch or its descriptor check makes no memory access, and a fetched job gets the descriptor error status exactly when a field is out of range or a region passes 2^40,
- a completion record is presented only once every output write has its response, and no output write follows it before the record's own response.

The slot tests (``slot_*``) keep a ledger of every job in ``tb_slots_ledger.svh``. Each burst is given to a job by its client and address region, and the ledger keeps each job's traffic, its first error response and its record. ``BUSERR_*`` and the performance counters are read after each record and checked against that job alone. ``BUSERR_*`` must hold the job's first error response or zero, and keep their value after a job that failed its fetch or its descriptor check. The job cycles must equal the sum of the phase cycles and fit between the fetch and the record, the written byte counters must equal the strobed bytes of the job's writes, and the read byte counters must not exceed its read beats and must equal them for a completed job. To give these reads time, every write response is held back by 3,000 cycles after each record. Every record is checked for its status, client and word 7, and every completed job against the C model. The exact pair of jobs that follows each round of the abort and reset tests, and the last case of the record error test, is a kNN job of 400 points and 8 samples (K = 4) followed by an FPS job of 300 points and 6 samples.

.. list-table:: Tests of two jobs in flight
   :header-rows: 1

   * - test
     - checks
   * - ``overlap_stream``
     - three FPS jobs and then six jobs of all three modes, each of 300 to 500 street points and 40 to 80 samples (K of 4 to 16), with disjoint regions, behind one doorbell. Each job's input reads must start before the previous record is presented, and each record must follow the previous one within counters 1, 2 and 3 of its own job (read right after the record) plus 4,096 cycles
   * - ``region_rule_input``, ``region_rule_page_coord``, ``region_rule_page_dist``
     - the five pairs of the new job's input array, page coordinate region and page distance region against the earlier job's regions, each in four placements: the smallest overlap at either end that the alignment allows (4, 8, 16, 256 or 4,096 bytes), and the two regions meeting at either end. Where the regions overlap, the new job must make no request before the earlier record's write response and ``STATUS`` bit 11 must be seen. Where they meet, the new job's input reads must start before the earlier record is presented and bit 11 must never be seen. The earlier job has 300 street points and 16 samples (K = 8 in the grouping modes). Where its sample list or sample coordinates are the region under test, it has 65 or 33 samples for an overlap and 64 or 32 where the regions meet. Where its group table is, it has 13 samples with K = 5 for an overlap and 16 with K = 4 where they meet. The region then ends 4 or 8 bytes past a 256-byte boundary or on one. The new job has 96 points (97 for an input array that overlaps) and 8 samples. ``region_rule_page_coord`` runs with every memory channel at 70 % and reordering
   * - ``region_top``
     - each of the six regions passing 2^40 by the least amount the sizes and alignment allow (descriptor error status and no memory access) and ending exactly at 2^40 (exact), each behind an exact kNN job. The kNN jobs have K = 4, 250 points and 16 samples ahead of the failing job and 256 points after it, with 64, 32 or 16 samples so that a sample list, sample coordinates or group table that ends at 2^40 fills whole 256-byte lines
   * - ``cover_region_pairs``
     - one held job for each of the new job's input array, page coordinate region and page distance region, placed so that it overlaps all five regions of the earlier job at once, which the testbench checks before the doorbell. The earlier job (1,500 street points and 40 samples, kNN or ball query with K = 16) has its outputs and then its page distance region placed after its page coordinate region, with a spare page before the page distances. The new region starts in the last 4 KiB of the earlier page coordinate region. An input array starts in its last 256 bytes instead and holds as many fp32 records as reach 1 KiB into the earlier page distances, and the start point is taken from the records between the earlier group table and page distances. The new job has 30 samples (and 300 points unless its input array is the region). It must be held with exactly those five pairs and make no request before the earlier record's write response, ``STATUS`` bit 11 must be seen, and both jobs must be exact
   * - ``chain_scratch1``, ``chain_scratch2``
     - the chain of 2,048 points to 512, 128 and 32 samples, with one scratch area for the page regions of all three jobs and with two. Each job must be held by the one before with exactly the pairs the rule gives, and every job must be exact
   * - ``readback_under_build_ball``, ``readback_under_build_knn``
     - a ball or kNN job of 600 points and 8 samples followed by a job of 10,000 points and 16 samples: the readback of the first (client 6) and the input reads of the second must be open in the same cycle, the second job must overlap the first, and both must be exact
   * - ``mix40_overlap``
     - 40 random jobs of all modes (150 to 300 points, M up to 16 and K up to 32) through a ring of 8 slots with batched doorbells, each job from the third on sharing at random with the jobs before it, or not at all: the same input array, the page regions of the job two back, one or both page regions of the previous job or both crossed, the previous sample coordinates as input, or page regions over the previous sample list or group table. Records in ring order, every output exact, and at least 10 jobs held and 10 overlapped. Then 2,000 idle cycles with no value change outside the register block and the Q-Channel logic and every SRAM enable low, as in ``idle_toggle``, and an exact job
   * - ``slot_build_faults_early``
     - the job in the build slot fails while the earlier job samples, with a kNN job after it: a descriptor error, a page coordinate region past 2^40, a fetch error, fewer admitted points than M and a dropped start point. The failed job must be seen waiting in the build slot (phase 7, bit 11 clear) with ``JOB_TAG`` and ``BUILD_TAG`` as specified, make no memory request after a failed fetch or check, and have its record after the earlier job's. The earlier job has 800 points and 24 samples, the failing job 600 points and the kNN job 300 points and 8 samples
   * - ``slot_build_faults_bus``
     - the same with SLVERR and DECERR on an input read and on a build write, and a cube overflow, each error response arriving before the earlier job's record. The cube overflow comes after about 8,500 points, so the earlier job has 2,000 points and 50 samples in that case
   * - ``slot_sample_faults_cache``, ``slot_sample_faults_out``
     - SLVERR and DECERR on a cache fill and a write-back, and on an output write and a readback, of the sample slot's job while a job of 16,000 points and one sample builds. The first error must be the failing client's, and the build must go on across it
   * - ``slot_both_faults``
     - error responses in both slots within 1,000 cycles of each other, in three rounds (a fill with an input read, a fill with a build write, a readback with an input read), each job with its own status and client, then an exact job. The build-slot job has 16,000 int16 points, and when the two error rules are armed it must have started its input reads and not yet requested the last beat of its input, or the test fails. In the readback round the sample-slot job is a ball query of 1,000 points and two samples (K = 8) that pauses at a checkpoint after iteration 1 and is resumed once the build job has issued its first input read. Its 16,000 records take at least 16,000 cycles at one record per cycle, while the resumed job only ends its sampling before the readback
   * - ``slot_abort_pairs_early``, ``slot_abort_pairs_late``
     - ``ABORT`` written with the build slot clearing, building or waiting and the sample slot clearing, sampling, grouping or in its finish phase, each pair found by polling ``STATUS``. The sample slot's job is a ball query of 1,000 points and 40 samples (K = 16). Both jobs must be aborted (a job in its finish phase may complete instead), no further record may follow within 1,000 cycles, and an exact pair of jobs follows. The build slot cannot build or wait while the sample slot clears, because a job enters the build slot only after the handoff that starts that clear and its own bitmap clear outlasts it, so those two pairs are not run
   * - ``slot_abort_held``
     - ``ABORT`` with the next job held by the region rule, which must not be aborted and must read no input before the earlier record, and with the next job already failed on an input read, which keeps its bus error status
   * - ``slot_reset_overlap``
     - reset at six points of an overlap (sampling and building, sampling with the next job waiting, grouping and building, paused and building, sampling with a region wait, and a record whose write response is held back), then a write or a read presented one, two or three edges after the release and taken at the fourth, every register at its reset value, the interrupt low, the Q-Channel in run, no memory request in 500 cycles, and an exact pair of jobs
   * - ``slot_qchan``
     - quiescence requests at random points of three rounds of three jobs, one round with a job held by the region rule: every request made while jobs are in flight denied, every job exact, and a request accepted with both slots empty
   * - ``slot_checkpoint``
     - a pause of the sample slot's job (500 points and 12 samples) at iteration 3 while a job of 16,000 points and one sample builds: ``STATUS``, ``JOB_TAG`` and ``BUILD_TAG`` at the pause, the three invariants through the debug window from the sample bank before and after the build ends, and a page distance read with an error response (``DBG_STATUS`` bit 3, no job ended, ``CRING_PROD`` unchanged). Then two jobs pause in turn with a third building, and every job is exact
   * - ``slot_cpl_error``
     - a failed record write while the next job builds, waits after its build, is held by the region rule or has failed on an input read. While the queue is halted every burst is answered and neither that job nor the fetch makes a request, with ``STATUS`` and ``BUILD_TAG`` as specified. Once ``IRQ_STATUS`` bit 1 is cleared a building job starts again from its first input read, the others go on without reading or building again (a held job reads its input only after the resume), and the next record takes the failed record's slot

The points below are cover properties of the monitor and the ledger. The simulator does not count cover hits. Every point but ``cp_region_past_top`` and ``cp_failed_job_holds_nothing`` is also in the table of section Cover points, where ``make coverage`` counts it against the coverage list, and those two are counted only among the points outside that table.

.. list-table::
   :header-rows: 1

   * - point
     - hit when
   * - ``cp_overlap_taken``
     - an input read starts while an earlier job is still in flight
   * - ``cp_hold_<new region>_<earlier region>`` (15 points)
     - a job held under the region rule, with that pair among its overlapping pairs, is released by the earlier record's write response
   * - ``cp_readback_with_build``
     - a readback of the sample slot's job and an input read of the build slot's job are open in the same cycle
   * - ``cp_region_past_top``
     - a job with a region past 2^40 gets the descriptor error status
   * - ``cp_failed_job_holds_nothing``
     - the record of a job that failed its descriptor check is written while the next job's regions overlap its own, so that the next job was not held
   * - ``cp_slot_build_fault``
     - a job in the build slot gets an error response while an earlier job is in flight
   * - ``cp_slot_sample_fault``
     - a job in the sample slot gets an error response while a later job is in flight
   * - ``cp_slot_both_faults``
     - both jobs in flight have had an error response
   * - ``cp_slot_abort_pair``
     - ``ABORT`` is written with two jobs in flight
   * - ``cp_slot_debug_error``
     - the host reads ``DBG_STATUS`` with bit 3 set after a ``STATUS`` read showed the pause and before ``RESUME`` or ``ABORT``, with two jobs in flight

In the runs of the listed seeds, ``overlap_stream`` took 212,821 cycles and each chain test about 240,000. Every held case of the region-rule tests showed ``STATUS`` bit 11, and where the regions met, the new job's input reads began at least 4,100 cycles before the earlier record was presented. The readback and the next job's input reads were open together for 132 cycles in ``readback_under_build_ball`` and 130 in ``readback_under_build_knn``. ``mix40_overlap`` held 27 jobs and overlapped 12, and then showed no value change while idle, with all 1,112 SRAM enables low. ``slot_qchan`` made 238 quiescence requests during overlaps, and every one was denied.

The top-level tests of release 1.0 were brought to the release 1.1 interface with the changes below, and the named section of the interface specification decides each one. Every other check of these tests is unchanged.

.. list-table::
   :header-rows: 1

   * - test
     - release 1.0 expectation
     - release 1.1 expectation
     - section
   * - every test that reads ``VERSION``
     - 0x00010000
     - 0x00010100
     - Registers
   * - ``check_job`` (every test)
     - record word 7 is zero
     - for the bus error status of clients 1 to 6, bits 31:0 of the failing burst's start address from the memory model, otherwise zero
     - Completion ring
   * - ``regs``, ``reset_points``, ``job_reg_writes``, ``iface_regs``
     - offset 0x098 unlisted
     - ``BUILD_TAG`` reads zero after reset, ignores writes and names the job
     - Registers
   * - ``expect_settled`` (many tests)
     - ``STATUS`` bits 0 to 8 idle
     - also bits 9 to 14 zero when idle
     - Registers
   * - ``cpl_error``
     - ``DRING_CONS`` reads 1 while the queue is halted
     - reads 2, the next job having been fetched into the build slot, which ``BUILD_TAG`` and ``STATUS`` bits 9 and 10 show
     - Descriptor ring, Two jobs in flight
   * - ``desc_errors``
     - 15 field cases
     - also two regions past the top of the address space, and a kNN job whose group table ends exactly there runs
     - Descriptor ring, Two jobs in flight
   * - ``doorbell_abort``
     - the next job completes after an abort of the running one
     - the same, or, when the next job had started before the abort and written no sample, it ends aborted
     - Abort, checkpoints and debug reads
   * - ``iface_abort_timing``
     - an abort more than 4 cycles after the fetch aborts the job
     - an abort aborts the job when ``STATUS`` bit 0, read just before it, showed the job running
     - Descriptor ring
   * - ``iface_debug_races``
     - no fetch while the request is held, with one job pending
     - a third job is rung while the request is held, and the debug read runs while a job builds
     - Abort, checkpoints and debug reads, Quiescence and power
   * - ``iface_input_release``
     - FPS jobs, release once the phase is 3 or more
     - every mode, release also needs ``JOB_TAG`` to name the job
     - Input records and quantization
   * - ``iface_client_map``
     - readback on client 1
     - client 1 reads only the input array, client 3 only the page regions, client 6 only the sample coordinates
     - Memory master
   * - memory model check at a record
     - no write of the job unanswered
     - the same, leaving out the next job's build writes (client 2)
     - Two jobs in flight, Completion ring

Tests
-----

Tests are selected by ``+test=NAME`` and listed one to a line in ``dv/tb/tests.list`` (continuous integration), ``dv/tb/long.list`` and ``dv/tb/perf.list`` as ``NAME TOP FILELIST SEED [+plusargs]``. The random stream is fixed by the seed of the line.

.. code-block:: sh

   SIM_SCRIPT=tools/sim.sh BUILD_DIR=build/verif dv/run_tests.sh dv/tb/tests.list

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``dram_selftest``
     - the memory model alone: data through reads and writes with strobes, the 100-cycle latency, ID order, reordering and interleaving under backpressure, error injection by range and by time, backdoor access and the byte counters. Two ranges of extra read latency (300 and 57 cycles) are then set, and a single read at a time, at full speed, must get its first beat exactly 100 cycles after its address, or 100 plus the range's extra cycles when the burst starts inside a range: just below, at and just above each end of each range, and in the middle. A slow read followed at once by a plain one of another ID must leave the plain one at 100 cycles, and after the ranges are cleared a read at the start of a range must take 100 again
   * - ``regs``
     - reset value of every register, read and write masks, byte strobes, read-only, write-only and unlisted offsets, reset of the register state, and after four resets a read or a write presented one, two or three edges after the release, each taken at the fourth edge
   * - ``fps_smoke``, ``fps_street_773_fp32``, ``fps_street_881_int16``, ``fps_street_665_fp32``, ``fps_m_equals_n``, ``fps_m1``, ``fps_one_cube``, ``fps_duplicates``, ``fps_limits_fp32``, ``fps_limits_int16``, ``fps_radius_edge``
     - FPS on street scenes at 7/7/3, 8/8/1 and 6/6/5 in both formats, a random admitted start, M from 1 to N (two jobs of M = 1 in ``fps_m1``), and the corner scenes (one cube, duplicates with M above the distinct count, quantization limits, radius equality), with a debug read refused while the job runs and ``JOB_TAG``, ``ITERATION`` and the iteration counter after the job
   * - ``fps_street_backpressure``
     - FPS with every memory channel throttled to 60 %, reordered and interleaved, and random host delays
   * - ``drops_fp32``, ``drops_int16``
     - crop and NaN drops in both formats: status completed with drops, exact counts and exact output over the admitted points
   * - ``checkpoint_773``, ``checkpoint_665_int16``
     - pauses at iterations 1, 37 and the last (and 5 and the last under backpressure) with the three invariants
   * - ``bus_error_desc``, ``bus_error_ingest``, ``bus_error_build``, ``bus_error_fill_thrash``, ``bus_error_writeback``, ``bus_error_output``, ``bus_error_desc_decerr``, ``bus_error_ingest_slverr``, ``bus_error_build_decerr``, ``bus_error_fill_decerr``, ``bus_error_writeback_slverr``
     - SLVERR and DECERR on each client but the output (SLVERR only, DECERR on an output write is in ``grouping_faults``), one response per test: descriptor fetch (record with tag zero, ``IRQ_STATUS`` bit 3, consumer index advanced), input read, build write, page fill in mid-iteration with the cache thrashed under backpressure, write-back and output write. The record's status and client, ``BUSERR_INFO`` and ``BUSERR_ADDR`` against the failing burst, then an exact job and ``BUSERR_INFO`` cleared. The input case injects two errors and expects the first captured, and the descriptor case also fails a debug read (``DBG_STATUS`` bit 3, data registers unchanged)
   * - ``cpl_error``
     - a failed completion-record write: producer index held, ``CPL_ERR_*``, ``IRQ_STATUS`` bit 1, interrupt and halted queue, no fetch while halted, the next job's record in the same slot after the flag is cleared
   * - ``desc_errors``
     - fifteen descriptors with one field out of range each: descriptor status, and exactly the two fetch beats read and the one record beat written
   * - ``faults``
     - cube overflow, a dropped start point, M above the admitted count, each followed by an exact job
   * - ``abort``
     - abort during the build, during sampling, while paused at a checkpoint, at a random point and right after the doorbell: one record with aborted status (or, late, the normal one), no second record, abort while idle without effect, then an exact job
   * - ``mix40``
     - 40 random FPS jobs (both formats, three splits, drop scenes, M from 1 to 24) through rings of 8 slots with batched doorbells, records in ring order and every output exact
   * - ``cring_full``
     - a completion ring of two slots: no descriptor fetch until the host frees the slot, then the remaining jobs, and the interrupt low once every record is read
   * - ``qchan``
     - accept when idle, deny at random points of a job, accept after it, clock stopped, a doorbell raising ``QACTIVE`` while the clock is stopped and waking the block, and doorbells at six offsets around a request
   * - ``idle_toggle``
     - a value-change dump of the whole block over 2,000 idle cycles: no change outside the register block and the Q-Channel logic (instances whose names contain ``u_regs`` or ``u_pwr``), and every SRAM macro enable low
   * - ``reset_mid``
     - reset of the block and the memory at random points of a job, while paused at a checkpoint and during a debug read through the memory master, each followed by a read presented one, two or three edges after the release and taken at the fourth, register state after reset and an exact job
   * - ``random_init``
     - the smoke job from a random initial state of the block
   * - ``chain``
     - three jobs doorbelled together, the second and third reading the previous job's sample coordinates as int16 input
   * - ``ball_smoke``, ``ball_radius_edge``, ``ball_all``, ``ball_zero``, ``ball_k1``, ``ball_backpressure``, ``knn_smoke``, ``knn_backpressure``, ``mix40_grouping``
     - group tables of ball query (including the radius-equality scene, r² of 0xFFFFFFFF, r² of zero on duplicates and K = 1) and kNN, with and without backpressure, and the random mix with grouping jobs
   * - ``fps_heavy_backpressure``
     - every memory channel at 20 %, reordered and interleaved, host delays, checkpoints at the first and last iteration
   * - ``addr_carry``
     - input, page regions, output arrays and both rings straddling 4 GiB boundaries, with ball and kNN jobs
   * - ``mix_corners``
     - random splits (each axis 1 to 8), fp32 scales 6 to 8 with the origin scaled to match, origins shifted to crop part of the scene, and rings of two slots
   * - ``tiny_jobs``
     - jobs of 1 to 40 points with FPS and ball query, corner splits, scales and origins (kNN with K above the point count runs in the long list)
   * - ``grouping_faults``
     - abort during grouping, SLVERR on a grouping fill, DECERR on a group table write, and a grouping job paused twice with a denied quiescence request and the invariants checked while paused
   * - ``irq``
     - the interrupt with every enable low, the record and paused enables alone, and checkpoints beyond the last iteration or in a job without iterations, which never pause
   * - ``drain_ingest``
     - abort at the first and at a later input read, a bus error at the later read, and cube overflow at the first read that the shortest gap stops
   * - ``drain_build``
     - abort at the first and at the last build write, a bus error at the middle one, and cube overflow at the twelfth build write after those that the shortest gap lets out, since one point adds several writes
   * - ``drain_fill``
     - abort at the first cache fill of the sampling loop and at the 201st, and a bus error at the 201st
   * - ``drain_writeback``
     - abort at the first write-back and at the 101st, and a bus error at the first
   * - ``drain_output``
     - abort at the first output write (the first coordinate burst, 32 samples from a 512-byte boundary) and at the last one before the record, and a bus error at the last one
   * - ``group_one_cube``
     - ball query and kNN at K = 32 with every point in one cube (6/6/5 and 8/8/1), 120 samples, memory at 50 % with reordering
   * - ``group_sparse_knn``
     - kNN at K = 32 and 64 on 600 and 1,200 uniform points, so that each query walks many rings, memory at 50 % with reordering
   * - ``group_dup_k_above``
     - duplicates with K and M above the distinct count (kNN and ball at K = 64), and a ball of r² 0xFFFFFFFF at K = 63, memory at 40 % with host delays
   * - ``group_abort``
     - abort while STATUS shows the grouping phase, in ball and kNN jobs: aborted status, no second record, then an exact grouping job in the other mode
   * - ``group_fill_error``
     - SLVERR and then DECERR on the first cache fill after STATUS shows the grouping phase: bus error status with client 3, ``BUSERR_INFO`` and ``BUSERR_ADDR`` against the failing burst, then an exact grouping job and ``BUSERR_INFO`` cleared
   * - ``limits_ball``
     - ball queries at the limits of r² on a scene of 41 records whose admitted points include the ends of three diagonals of the coordinate range, among them (0, 0, 0) and (32767, 32767, 2047), each pair at the largest squared distance of 2,151,542,787. From the corner (0, 0, 0) there are points at squared distances 0, 1 and 2, and at one below, at and one above 11,184,810 and 2,147,483,659, and the three near ones are repeated from the opposite corner. The records include crop drops (x of 32,768, y of -1 and z of 2,048, the last two reached by rounding a tie in fp32), a NaN and an infinity in fp32, and a NaN intensity, which must be ignored. Twelve jobs in each format share one doorbell, with the start point at a corner and r² of 0, 1, each of the six chosen distances, 2,151,542,786, 2,151,542,787, 2,151,542,788 and 0xFFFFFFFF. Jobs with r² of 0 or 1 sample every admitted point, and the others sample four points, among them both corners. K is 64, or 26 to 28 above the largest distance, where every admitted point is in range and each row must be the first K admitted indices. The testbench quantizes every record itself in integer arithmetic, requires the drawn coordinates, drops and distances, and requires the model to agree. It then builds each row from the model's sample by the interface rule (the smallest K indices within r², in ascending order, padded with the first), and every group word must equal both that row and the model's. The record's status and counts must match the testbench's own quantization, and some sample must have a point at exactly r² or one above it unless r² is at or above the largest distance
   * - ``limits_knn``
     - kNN jobs on the same scene whose radius field holds 0, 1, 2,151,542,786, 2,151,542,787, 2,151,542,788 and 0xFFFFFFFF, in alternate formats, which must not change any row. At K = 64 the corner (0, 0, 0) is the only sample, and its row holds every admitted point by distance and index, padded with the first, so the two points at the opposite corner come last. Two more jobs with K of 5 and 7 and r² of 0 and 1 sample four points. Rows, status and counts are checked as in ``limits_ball``
   * - ``qpress_knn``, ``qpress_knn_throttled``
     - kNN under query pressure in the dense scene of ``one_cube`` at 5/4/8, whose cubes are 8 units high, so that a query walks several rings of the grid and queries are accepted while earlier ones search on. A job at high K (64 with 72 samples, and 48 with 64) on 1,200 points is followed by one at low K (4 with 96 samples, and 8 with 64) on 800 points. The second line throttles every channel to 40 % with reordering and stalls R for up to 400 cycles at a time. Before each job the test computes from the model, for every sample, the rings around its cube that must be visited before no point outside them can be nearer than the K-th neighbor, and it fails unless at least half of the queries of the high-K job, and a quarter of those of the low-K job, need two rings or more. Every group table is compared word by word with the model, and the record's cycles per query are printed
   * - ``qpress_ball``
     - ball query on 1,200 points of ``one_cube`` with 80 samples, at K = 64 (5/4/8) and K = 16 (7/2/8), with r² four times the median squared distance to the K-th neighbor, so that a ball holds several times K points and at least half of the balls must reach two rings or more. The first job runs at full speed and the second with every channel at 50 % and reordering. Group tables are compared with the model and the cycles per query printed
   * - ``qpress_edges``
     - M = 1 and M = N on small scenes behind memory at 60 % with reordering: kNN with M = 1 (40 street points, K = 16) and M = N (32 points of ``one_cube``, K = 32), and ball query with M = 1 (24 points, r² four times the median) and M = N (40 street points, K = 8, so that about half of the rows are padded). Every output is compared with the model
   * - ``abort_points``
     - abort at the descriptor fetch, the first input read, the first build write, in sampling, in grouping, at the first output write, after the completion record's address, in the drain after an SLVERR on an input read, while paused, and twice in sampling. Aborted status where the specification fixes it, the committed status after the record's address, either status with exact outputs at the fetch, the output writes and in the drain (where ``BUSERR_INFO`` must still hold the first error). Then no second record, no memory request, ``STATUS`` idle, ``IRQ_STATUS`` bit 2 clear, and an exact job of a random mode
   * - ``reset_points``
     - reset at each of those points but the second abort, then a write (even points) or a read (odd points) presented one, two or three edges after the release and taken at the fourth, every register at its reset value, the interrupt low, the Q-Channel in run, no memory request in 500 cycles, and an exact job
   * - ``reset_release``
     - 72 releases of the reset after one to three edges in reset, placed 4 and 1 time units before a rising edge of the 10-unit clock, at the edge and 1 unit after it. A release at the edge is written with a nonblocking assignment, so the block and the testbench both take the next edge as edge 1. The testbench drives the register slave itself and presents a write of ``DRING_BASE_LO`` and a read of ``CRING_BASE_LO`` from the release, one cycle before the first open cycle or in it, followed at once by two more writes and reads. No AXI4-Lite ready may be high at the first three edges and no master valid, ``rready`` or ``bready`` at the first two. The first write and read must be taken at edge 4, where the interface specification (section Reset) accepts an access presented before it. Every write taken must get an OKAY response and every read taken its data within 64 cycles, no response may come without an access taken, and a read must return the reset value or, for ``DRING_BASE_LO``, the last answered write or a write still open. ``DRING_BASE_LO`` must then read the last value written. In rounds chosen at random a write and a read are taken with their responses held back when the reset falls, and they must never be answered
   * - ``qchan_points``
     - a quiescence request at each of those points, denied, and accepted once the job has ended. Then a request with a descriptor held back by a full completion ring, with a page distance read open and with the queue halted and a descriptor pending (each denied), with the queue halted and none pending (accepted), a request kept low after its deny while the job finishes (no fetch until it rises), a doorbell written in the stopped state with the clock running (ready low and ``QACTIVE`` high for 400 cycles, then taken), and a write response and read data that the host has not taken (each denied)
   * - ``doorbell_abort``
     - doorbell and abort back to back in both orders while a job samples (the running job aborted, the next exact), abort 0 to 240 cycles after the doorbell of an idle block (not aborted if answered before the fetch), and abort swept in steps of 10 cycles over the end of a job with the next one queued (no abort after the record's address, none of the next job before its fetch, records in ring order)
   * - ``job_reg_writes``
     - writes of all ones to every read-only register and counter, ``ABORT`` with bit 0 clear and with its byte unstrobed, ``RESUME`` before the checkpoint and the RO bits of ``IRQ_STATUS`` during a job, which must leave it unchanged, and the fetched descriptor's slot overwritten. The job must pause at the checkpoint with ``ITERATION`` equal to it, and again at the next iteration after ``CHECKPOINT`` is moved while paused. Then the descriptor ring is moved and grown during a job with nothing pending, and the next descriptor must be read from the new ring
   * - ``cring_wrap``
     - six jobs of all three modes through a completion ring of four slots: three records and no further fetch, ``QACTIVE`` and the interrupt high, a quiescence request denied, an abort with no job running ignored, one freed slot running exactly one job whose record wraps the producer index, then the rest
   * - ``debug_window``
     - a page distance read of the last job's region against memory, a ``DBG_CTRL`` write while that read is busy (select updated, one bus read, the first read's data, ``STATUS`` bit 8), a descriptor fetch error (record, ``IRQ_STATUS`` bit 3, no halt, ``BUSERR_INFO`` clear, page distance reads from address zero), a failed debug read not captured in ``BUSERR_INFO``, and an exact job with the fetch error bit still set
   * - ``cpl_error_fields``
     - a completion record whose write gets DECERR, once after an SLVERR on an input read and once after a descriptor fetch error: ``CPL_ERR_TAG`` and ``CPL_ERR_STATUS`` with the record's tag, status and client, the producer index held, the halted queue, and the next job's record in the same slot after the flag is cleared
   * - ``cpl_error_take``
     - an SLVERR on the record write of an FPS job of 40 points and 3 samples, with a job of 60 points and 4 samples and disjoint regions behind the same doorbell. Reads take 20 cycles and write responses 10. A first run leaves both at their natural spacing, in which the second job is taken long before the failing response. In every later run the second job's descriptor fetch is slowed until its data return 200 cycles after the first job's record address, and the memory model holds the record's response until a chosen cycle, so that the response is taken a chosen number of cycles after the fetch's last beat or, in one run, 7 or more cycles before it. A run whose response is not taken exactly there fails. The host makes no register access from the doorbell until the response and the fetch have passed. It then writes ``ABORT`` as soon as ``STATUS`` shows the halt, reads the registers of the failed record and clears ``IRQ_STATUS`` bit 1. The take of the second job is not seen at the ports. It comes at least two cycles after ``DRING_CONS`` advances, so a response before the last beat or one cycle after it must find the job outside the build slot. The take is then found by doubling from 32 cycles and halving, and every cycle within 4 of it is run once. The take is the first placed position whose job was in the build slot at the halt, and the outcome must change exactly once across those nine positions. At each position the failed record on the bus, ``CPL_ERR_*``, ``BUSERR_*`` and ``CRING_PROD`` must name the first job and its slot, its outputs must match the model, and the second job's record must take that slot. A job taken by the cycle of the response must be aborted, having shown phase 6 in ``STATUS`` bits 14:12 at the abort and at the resume when the response came 1 to 4 cycles after the take, and having read no input when it came in the take's cycle. A job taken after it must match the model. Word 6 of the second record must not exceed the cycles from the take, or from the resume's write response for a job taken after it, to the record's address, nor fall more than 10 cycles below them. A third job must then match the model. A copy of the RTL with the build slot of commit 9066381 failed it at the position one cycle after the take, with word 6 reading 2, and passed every other position
   * - ``iface_regs``
     - every unlisted offset of the 4 KiB window written with ones and read as zero with the registers unchanged, address bits 1:0 ignored, a write with no strobe, bits 31:16 of the two host indices, a read and a write presented in one cycle (old or new value, both OKAY), a second write and a second read held off until the first response is taken, the interrupt in the cycle after an ``IRQ_ENABLE`` write's response, and debug reads started by ``DBG_CTRL`` writes with no strobe and with byte 0 unstrobed (one bus read each, select kept)
   * - ``iface_job_regs``
     - the counters of an FPS job read at the interrupt and 500 cycles later (equal), job cycles equal to the sum of the phase cycles, written bytes equal to the strobed bytes at the port, read bytes within the port's job reads, a 20,000-cycle pause counted in the record, ``CHECKPOINT`` applied to the next job, ``JOB_TAG``, ``ITERATION``, counters and zero record counts after a descriptor error and a fetch error, ``BUSERR_*`` kept through both and through a failed debug read, the interrupt low in the cycle after the fetch error flag is cleared, a failed record write captured in ``BUSERR_*`` and not retried while the queue is halted, and ``BUSERR_*`` kept when the record write of a descriptor error fails
   * - ``iface_desc_fields``
     - FPS, ball and kNN jobs with every ignored descriptor bit set, K of 0 and 127 in FPS, a misaligned page coordinate region, aborts every 8 cycles from 0 to 200 after the doorbell of a descriptor error and of a fetch error (status kept, one record, zero counts), and an enabled checkpoint at iteration zero
   * - ``iface_abort_timing``
     - abort every 6 cycles from 0 to 150 after the doorbell (no effect if answered before the fetch's last beat, aborted if written after the job started), abort every 2 cycles over the end of a job (aborted if answered before the last output write's response, not aborted if written after the record's address), and a bus error that arrives in the drain after an abort during the input reads (aborted status, zero counts, ``BUSERR_*`` captured). After every abort that took effect no job request may be presented from 16 cycles after the abort's response to the record
   * - ``iface_debug_races``
     - a doorbell while a page distance read is busy (read served, fetch after it), a read during a fetch (refused at once, no bus read, data kept), ``DBG_ADDR`` rewritten while busy, ``RESUME`` and ``ABORT`` while a read is busy in a pause, a read served while a quiescence request is held after its deny (no fetch until it rises), and a page distance read from the region of a job that failed its descriptor check
   * - ``iface_checkpoint_live``
     - ``CHECKPOINT`` written ahead of a running job (pause there), rewritten at the pause with the current iteration (no second pause), and written behind a running job (no pause)
   * - ``iface_input_release``
     - FPS, ball and kNN jobs whose input array is overwritten as soon as ``STATUS`` shows phase 3, with exact outputs, no input read after that in FPS, and the phases seen in increasing order without drain
   * - ``iface_client_map``
     - FPS, ball and kNN jobs with a pause and debug reads, every burst of each client inside the areas of its job: client 0 in the descriptor ring or the page distance region, reads of client 1 in the input array, of client 3 in the page regions and of clients 5 and 6 in the sample coordinates, writes of clients 2 and 4 in the page regions, writes of client 5 in the output arrays or its completion slot
   * - ``iface_beat_errors``
     - an error on one beat of a burst: the second and the first beat of a descriptor fetch (bus error record with client 0 and tag zero, ``IRQ_STATUS`` bit 3, consumer index advanced, ``BUSERR_*`` and ``JOB_TAG`` as specified), the fourth beat of an input read and the second beat of a cache fill (``BUSERR_ADDR`` holding the start of the burst)
   * - ``mport_stream_random``, ``mport_stream_aw_stall``, ``mport_stream_ar_stall``, ``mport_stream_rwb_stall``
     - six jobs behind one doorbell, in which small grouping jobs (600 points and 8 samples) and larger ones (1,500 and 2,500 points) alternate with FPS builds of 5,000 and 6,000 points, so that readbacks, fills, write-backs and output writes of one job meet the input reads and build writes of the next. Records in descriptor order and every output exact, at least three of the five later builds under the previous job, a readback open together with an input read, and a request of every client 0 to 6. The memory channels differ per line: each throttled on its own (AR 70 %, AW 50 %, W 60 %, R 60 %, B 40 % with responses delayed by up to 24 cycles), AW stalled for 200 to 3,000 cycles at a time with AR always ready, AR stalled for 200 to 2,000 cycles with AW always ready, and stalls of R, W and B with AR and AW at 80 %. Every line reorders and interleaves read data across IDs
   * - ``mport_checkpoint_debug``
     - a kNN job of 1,500 points paused at a random iteration from 3 to 8 while an FPS job of 10,000 points builds, with W and B stalled and the other channels throttled. The three invariants are checked in the pause with 200 page distance records read through the debug window, and the next job must make requests meanwhile. Both jobs and a ball query job after them must be exact
   * - ``mport_bus_error_ingest``, ``mport_bus_error_build``, ``mport_bus_error_fill``, ``mport_bus_error_writeback``, ``mport_bus_error_output``, ``mport_bus_error_readback``
     - one SLVERR or DECERR on the named client, armed once the later job has begun its input reads (and up to 1,500 cycles after, for clients 1 to 4), with one channel stalled and others throttled. An input read or build write fails the later job of 10,000 points, and the others fail the earlier job (a ball query of 2,000 points, of 600 points for the readback, or an FPS job of 4,000 points for the write-back). The failing job must have the bus error status, client and word 7 of its first failing burst, the other job must be exact, no further record may follow, and an exact job runs after
   * - ``mport_abort``
     - three rounds of ``ABORT`` written up to 3,000 cycles after the later job's first input read (in the second round once ``ITERATION`` reads 3 or more), with a grouping job sampling and an FPS job of 8,000 points building, AW and R stalled and AR, W and B throttled. The later job must be aborted and the earlier one aborted or exact, no further record may follow, and an exact job runs after each round
   * - ``overlap_stream``, ``region_rule_input``, ``region_rule_page_coord``, ``region_rule_page_dist``, ``region_top``, ``chain_scratch1``, ``chain_scratch2``, ``readback_under_build_ball``, ``readback_under_build_knn``, ``mix40_overlap``, ``slot_build_faults_early``, ``slot_build_faults_bus``, ``slot_sample_faults_cache``, ``slot_sample_faults_out``, ``slot_both_faults``, ``slot_abort_pairs_early``, ``slot_abort_pairs_late``, ``slot_abort_held``, ``slot_reset_overlap``, ``slot_qchan``, ``slot_checkpoint``, ``slot_cpl_error``, ``cover_region_pairs``
     - two jobs in flight, described in section Two jobs in flight
   * - ``stream_modes``
     - six jobs with disjoint regions behind one doorbell: FPS, ball query and kNN in fp32 and then the same three modes in int16, each of 500 to 1,500 street points and 40 to 120 samples (K of 4 to 16) at all three splits. The records must come in ring order, every job must match the model, and counter 14 must equal the sum of counters 0 to 3. From the second job on, the counters are read right after each record, and the record's write response must come after the previous record's by at most the job's own counters 1, 2 and 3 plus 4,096 cycles. It must also come no earlier than those counters less 16 cycles, because a job enters the sample slot only after the previous record's write response
   * - ``stream_short_between``
     - a short job between two long ones, all with disjoint regions behind one doorbell: FPS on 3,000 fp32 points to 300 samples (A), ball query on 1,000 int16 points to 250 samples with K = 8 (B), and FPS on 3,000 fp32 points to 300 samples (C), with the checks of ``stream_modes``. The bound on C's record after B's requires C's build to be hidden under B's sampling and grouping. The test prints the cycle of C's first input read and the cycle at which A's record is presented, but does not require the first to come before the second. The block takes C into the build slot only when B enters the sample slot, which follows A's record, so the check cannot hold on this design
   * - ``slow_pages``
     - an FPS job of 1,500 fp32 points to 150 samples and a kNN job of 1,500 int16 points to 150 samples (K = 16), each run twice at the same addresses: first at the plain latency and then with both page regions served 300 cycles slower. Both runs must match the model, and every page-region read burst that the port shows in the second run must be one that the memory model slowed. A page-region read issued while no other is open starts a round trip that the next result waits on. The record's cycle count must therefore grow by at least 150 cycles for each such read of the first run, which is half of the 300 cycles that each adds
   * - ``cachestress_fps``, ``cachestress_group``
     - two jobs whose pages outnumber the 64 cache lines three to eight times (street scenes at 8/8/1 and 7/7/3), each paused by a checkpoint at its last iteration, so that the cache writes its dirty lines back before the pause. Read data are reordered and interleaved, page distance reads of the first job (and in ``cachestress_fps`` of the second) take 150 or 100 cycles more than other reads, and B (in ``cachestress_fps`` also R) is stalled at random for 100 to 600 or 800 cycles at a time. From two iterations before the end of each job, every write-back starts a stall of R and of B where none is running, of 200 to 1,500 cycles for R and 300 to 2,500 for B. At each pause no write-back may be unanswered, and every distance record in the page distance region must equal the model's biased distance after M - 1 centers. Write-backs must follow the last iteration with some of them under a B stall, write-backs must be issued while fills are open and fill beats taken while write-backs are open, every write-back must lie in a page distance region of the two jobs, and both records and every output must match the model. In ``cachestress_fps`` an FPS job of 1,200 points to 70 samples is followed by an FPS job of 900 points to 40 samples, whose doorbell is rung 8 iterations before the end of the first and which must read input before the first record. In ``cachestress_group`` a ball query of 1,200 points to 60 samples (K = 16) is followed by a kNN job of 700 points to 24 samples (K = 8) on the same page regions, which the region rule must hold until the first record's write response. The memory model's protocol checks must be on, and both port monitors must have seen both records
   * - ``cachestress_reset``
     - reset of the block and the memory while write-backs wait for their responses, in two rounds of an FPS job of 800 points to 30 samples at 8/8/1: early in sampling with B held and fills open, and in the flush of a checkpoint at the last iteration with a kNN job in the build slot. Then an access presented one to three edges after the release and taken at the fourth, every register at its reset value, the interrupt low, the Q-Channel in run, ``QACTIVE`` low and no memory request in 500 cycles, and the same job again on the same page regions, which must match the model
   * - ``perf_16k``, ``perf_street_120k``, ``perf_group_ball_120k``, ``perf_group_knn_120k``, ``perf_group_ball_16k``, ``perf_group_knn_16k``, ``perf_two_frames``
     - the performance targets below

The long list runs outside continuous integration under ``make long``:

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``long_fps_16k_773``, ``long_fps_16k_881``, ``long_fps_16k_665``
     - FPS of 16,384 street points to 4,096 samples at the three splits (fp32, int16 and fp32)
   * - ``long_fps_131k``, ``long_fps_131k_881``, ``long_fps_131k_665``
     - FPS of 131,072 street points to 2,000 samples at 7/7/3 (fp32), 8/8/1 (int16) and 6/6/5 (fp32)
   * - ``long_fps_m_equals_n``
     - M = N on 4,000 street points at 6/6/5 in int16
   * - ``long_checkpoint_16k``
     - pauses at iterations 1, 500 and the last of 1,024 samples on 16,384 points, with the three invariants
   * - ``long_duplicates``
     - 8,000 duplicate points with M above the distinct count at 8/8/1
   * - ``long_mix40``
     - 40 random jobs through rings of 4 slots, every memory channel at 70 % with reordering
   * - ``long_ball_16k``, ``long_knn_16k``
     - ball query (K = 64, r² = 250,000) and kNN (K = 32) of 16,384 points to 4,096 samples
   * - ``long_chain_16k``
     - the chain of 16,384 to 4,096 to 1,024 to 256 samples
   * - ``long_tiny_jobs_knn``
     - the jobs of ``tiny_jobs`` with kNN included, so K is often above the point count
   * - ``long_stream_modes``
     - ``stream_modes`` with nine jobs of 2,000 to 4,000 points and 200 to 500 samples (K of 4 to 32)
   * - ``long_stream_short_between``
     - ``stream_short_between`` with A of 16,384 points to 4,096 samples, B of 1,000 points to 250 and C of 16,384 points to 1,024
   * - ``long_overlap_stream``
     - ``overlap_stream`` with jobs of 2,000 to 3,000 points and 150 to 300 samples (K of 4 to 32)
   * - ``long_chain_scratch1_16k``, ``long_chain_scratch2_16k``
     - ``chain_scratch1`` and ``chain_scratch2`` on the chain of 16,384 points to 4,096, 1,024 and 256 samples
   * - ``long_readback_under_build_ball``
     - ``readback_under_build_ball`` with a later job of 16,384 points and 256 samples
   * - ``long_mix40_overlap``
     - ``mix40_overlap`` with jobs of 1,000 to 1,500 points, M up to 40 and K up to 64

The last five lines run tests of two jobs in flight with the job sizes that the continuous-integration lines of the same seeds had before their jobs were shortened.

The tests of ``dv/formal_sim/tests.list`` (``formal_sim_fifo``, ``formal_sim_max``, ``formal_sim_max_b``, ``formal_sim_topk``, ``formal_sim_pwr``, ``formal_sim_regs``, ``formal_sim_regs_b``, ``formal_sim_mport``, ``formal_sim_mport_b``, ``formal_sim_mport_c``, ``formal_sim_seq`` and ``formal_sim_seq_b``) are described in ``formal.rst`` (sections Simulation counterpart and Sequencer) and those of ``dv/gate/tests.list`` in the section Gate-level simulation below. ``formal_sim_seq`` and ``formal_sim_seq_b`` check the four two-slot properties of the sequencer proofs under random traffic with the sequencer's own assertions switched off, so those assertions run only in the unit tests of ``dv/unit/seq``.

Unit tests
----------

Each unit has its own testbench in ``dv/unit``, which drives the unit's ports and checks them against a reference model inside the testbench (in C for the input unit). The lists ``dv/unit/*/tests.list`` have the same format as the top-level list, and ``make test`` runs them with it. A test whose name ends in ``_random_state`` starts the unit from a random two-state initial state, and one ending in ``_gated`` runs the unit on a clock gated as in the block.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``build_mixed_s1``, ``build_mixed_s2``
     - builds of no points, random walks, recently seen cubes, one cube, whole 64-cube blocks shuffled and back to back, a new cube every cycle and a slow memory, and a discard and a reset in mid-build each followed by an exact build. Every table is compared with the model after each build
   * - ``build_splits``
     - random walks, recent cubes and whole blocks at two other splits
   * - ``build_spacing``, ``build_spacing_16k``
     - a cube seen again after 1 to 6 other points, as an old cube, as a new cube and as a new neighbor in the same block, at full rate and with a busy memory (the second with the 16K-point tables)
   * - ``build_cube_limit``, ``build_page_limit``
     - the cube table and the page table filled exactly, then one entry past each (and three cubes past with two points each): overflow status
   * - ``build_rate``
     - 120,000 points at full rate in at most 300,000 cycles
   * - ``build_banks``, ``build_banks_16k``
     - the two table banks, at random rates, at full rate and with a slow memory (the second with the 16K-point tables). Job A builds into one bank, then job B into the other while the cube ports and the debug window read A's bank, every read checked against A's model. Both banks are then read back in full, and job C clears and rebuilds A's bank while B's bank is read. The test fails unless each reader reads the sample bank during the clears and the cube ports read it at least 200 times and the debug window 20 times during the builds. Copies of the RTL with the reads pointed at the build bank or with a clear that wipes both banks, and a copy of the testbench that builds into the sample bank, each failed it
   * - ``cube_773``, ``cube_881``, ``cube_665``, ``cube_773_seed4``
     - 60 random ball, kNN and FPS queries on clusters, a dense cube in scan order, uniform points, duplicates and the coordinate limits, with backpressure. The pages requested and their masks are compared with a brute-force page list. Directed queries cover the whole frame, radius zero, a cube at exactly r², kNN with the center on a cube face, and a discard in mid-query followed by a clear
   * - ``cube_one_cube_773``, ``cube_one_cube_881``
     - the random queries on 300 points in one cube, in scan order
   * - ``cube_sparse_773``, ``cube_sparse_278``
     - 12 queries on 16 points with K at or above the point count, so kNN walks rings over the whole grid
   * - ``cube_chain_773``, ``cube_chain_665``
     - one cube of 76 pages (1,216 points at 7/7/3) and one of 128 pages (2,048 points at 6/6/5): four FPS and ball queries with an all-ones bound, each alone with ready held high, must request every page on consecutive cycles. The random queries follow on the same cube
   * - ``cube_crowd_773``
     - the unit built with a job queue of two entries (``CUBE_JOB_DEPTH``), because at its depth of eight the four tags never fill it. 300 queries, nine in ten of them kNN, go to whichever tag is free with ready at 30 %, so that accepts meet the ring pushes of the other tags. The test fails unless at least one accept coincides with a ring push that leaves the queue full. A copy whose query room counts the accept and the ring push of one cycle as a single entry failed it on the query room assertion
   * - ``dist_seed1``, ``dist_seed2``, ``dist_seed3``
     - every update, candidate and retire of the lanes against the model: directed FPS pages (only the center changing, every slot already sampled, the farthest corner, equal distances), FPS over each coordinate style with backpressure, ball and kNN with fixed thresholds and with thresholds falling while pages flow, modes mixed across tags, thresholds equal to candidate keys, and a discard, a clear and a reset in mid-traffic (800 pages in seed 3, 400 otherwise)
   * - ``dist_random_state``, ``dist_gated``
     - the same sequence with other seeds, from a random state and on a gated clock
   * - ``ingest_mix_s1``, ``ingest_mix_s2``, ``ingest_mix_s3``
     - directed record counts, scales from -128 to 127 and origins at the limits in both formats, a slow sink with bursty memory, a discard in mid-stream, error responses, a reset under traffic and six random commands, every output point and count against the C model. Readback commands (int16 at scale 0) go to the readback context, with its own command, read and output ports, and keep no counts. Two more discards, one on each context, are raised in the cycle in which a burst request is loaded. After every discard the context must offer no point and start no request, get back every beat it requested before its busy output falls, and stay idle
   * - ``ingest_rate``
     - 8,192 fp32 and 8,192 int16 records, each within 8,492 cycles with a 100-cycle memory
   * - ``ingest_dual_s1``, ``ingest_dual_s2``
     - the build and readback contexts at once: eight random pairs of commands with independent random ready on ``pt`` and ``ctr`` and random memory rates, both streams against the C model, and one context discarded after 50 points while the other completes, each way round. Then 8,192 fp32 records on the build context with a 100-cycle memory while the readback consumer holds ``ctr`` low, which must take at most 8,492 cycles with ``ctr`` stalled in all but 10 of them
   * - ``max_fifo_seed1``, ``max_fifo_seed2``
     - the change queue in flops and in macros against a model, through phases of filling, draining and streaming, with the empty flag and the head latency checked
   * - ``max_seed1``, ``max_seed2``, ``max_16k_seed3``
     - every page written, then bursts of updates and walks against the reference argmax (20 rounds in seed 2, 16K-point tables in seed 3), an update taken in the walk's cycle, a single live key, a small job after a large one across a clear, debug reads, a discard and a reset during updates
   * - ``max_random_state``, ``max_gated``
     - the same sequence with other seeds, from a random state and on a gated clock
   * - ``max_refresh_budget``, ``max_refresh_budget_16k``
     - the refresh and walk budget of the max hierarchy, with every page written and sample ready high: 8 walks with nothing to refresh, 40 single updates (a new top key, a lowered top, a change below the top, an update in the walk's cycle) each followed at once by a walk and then by a walk alone, and 10 trains of 3 to 41 updates on consecutive pages, one every 7 cycles. Every sample is compared with the reference argmax, and a walk alone over 12 cycles or a refresh over 30 fails the test (16K-point tables in the second)
   * - ``mport_basic``
     - one burst per port (four read ports with the readback), the last beats of a page, several local IDs under backpressure, 32 reads and 64 writes outstanding, all three write ports with reads alongside, and write data long after its address
   * - ``mport_random_s1``, ``mport_random_s2``, ``mport_random_s3``
     - random traffic with responses held until the limits, with the sample slot's priority switched on and off within a phase: every beat routed to its port in order, write order, the pending and idle flags
   * - ``mport_errors``
     - an error in mid-burst, a second error that leaves the first captured, a clear and the next error, a failing burst among several of one ID, every client code, and clears of either slot while errors arrive. Each error is expected in the capture of its client's slot
   * - ``mport_priority``
     - with ``smp_active_i`` high, the ingest port stops at its cap of 4 bursts while the other read ports still reach the limit of 32, and takes no new burst while it is over the cap after the sample slot starts. Without the sample slot it reaches 10. Every port then requests on a slow bus, and the priority is switched on and off under random traffic. The test fails unless both the priority and the cap were met
   * - ``mport_slots``
     - an error of each slot in its own capture, the clear of one slot leaving the other's, errors of both slots in flight together, a descriptor error in neither, the idle output of each slot with reads and writes of either slot and a descriptor read outstanding, and random traffic with errors and clears of either slot
   * - ``mport_slices``
     - a stream of 24 requests on every port taken one per cycle, every slice full with its ready low under a stalled bus, requests held in the ingest slice behind the cap across the build slot's discard and clear, and random traffic in three phases
   * - ``mport_wake``
     - one request on every port and two data beats on every write port, each round started with the unit's clock stopped. The cycles of every client handshake and of the first AR and AW handshakes in the first round after reset must equal those of three later rounds
   * - ``out_basic``
     - 30 jobs of sample, coordinate and group streams and their completion records, every byte in memory against the expected bytes, and one ``cpl_done`` per job
   * - ``out_discard_cplerr``, ``out_discard_heavy``
     - discards at random points of 40 % and 50 % of the jobs, and failed record writes in 30 % (first test)
   * - ``out_backpressure``
     - write ready at 25 %, responses delayed up to 80 cycles and error responses on 10 % of data writes
   * - ``out_long_streams``
     - 8 jobs of up to 600 samples
   * - ``pcache_random``, ``pcache_random_s7``
     - random request streams over 100 (seed 7, 60) pages with writes through ``ret``, every delivery and the memory after a flush against the versions the testbench recorded
   * - ``pcache_thrash``, ``pcache_error_fill``
     - 400 pages with 5 % error responses under heavy backpressure, and 30 % error responses
   * - ``pcache_refill_wb``, ``pcache_two_wb``, ``pcache_copy_race``
     - a dirty page requested again while its slow write-back is open, a page written back twice with the later write answered first, and write-back copies racing the refills of their lines
   * - ``pcache_ret_hazard``, ``pcache_secondary``
     - one page delivered again and again while its rets land, and joins on fills with a long read latency
   * - ``pcache_all_pinned``
     - the lanes keep every delivery, so 64 pages are delivered and later requests stall until the lines are returned
   * - ``pcache_flush_drop``, ``pcache_discard``, ``pcache_reset``
     - cached pages stay clean hits after a flush and miss after a drop, a discard in a random stream, and a reset in mid-traffic with a request taken within 3 cycles after it
   * - ``pcache_grouping``
     - 2,000 ball-query requests over 100 pages with no distance record read or written
   * - ``pcache_timing``
     - the latency budget: 4 cycles from a miss to its read address, 10 from the first beat to the lanes, eight misses within 4 + 7 × 7 cycles, 2 more per dirty victim, and 16 write-back beats within 18 cycles
   * - ``pcache_back_to_back``
     - a page requested twice back to back is filled once, a page requested right behind the miss that evicts it misses, and a full round of new pages replaces every line
   * - ``pcache_hazard_back_to_back``, ``pcache_hazard_join_fill``, ``pcache_hazard_victim``, ``pcache_hazard_ret_same_cycle``, ``pcache_hazard_flush``, ``pcache_hazard_drop``, ``pcache_hazard_discard``, ``pcache_hazard_discard_stalled``, ``pcache_hazard_error_fill``, ``pcache_hazard_pin_count``, ``pcache_hazard_random``, ``pcache_hazard_random_wide``, ``pcache_hazard_phases``
     - the cases of the page cache pipeline review (``design_review.rst``), one to a test, against the testbench's own model of the cache on a gated clock: back-to-back pages, joins around the last fill beat, the only victim, a ret in the action cycle of a hit, flushes, drops and discards at every offset, a discard while a miss is stalled, an error on a fill with joins waiting, one page pinned by many requests, random streams over 80 and 130 pages and jobs of all phases
   * - ``pcache_hazard_pin_full``
     - one page requested 71 times with its rets held back by 300 cycles. The lanes must hold exactly 63 deliveries of it at once, the most one line can pin, so the 64th waits for a ret. The memory after a flush is compared with the model
   * - ``pcache_discard_wresp``
     - the drain rule of ``busy_o`` with write responses owed, on the testbench of the ``pcache_hazard_*`` tests: a flush's write-backs are answered 200 cycles after their last data beat, and discard rises once one to four of them are fully written. In every cycle of the drain ``busy_o`` must be high while a request is presented or a read beat, data beat or write response is owed, and low from the fourth cycle after the last of these, and a presented address is never withdrawn. Each drain ends with one clear, and a job of 24 pages follows (first pass all misses, second all hits, records as memory holds them, then a flush)
   * - ``pcache_discard_unissued``
     - a flush followed by discard 0 to 11 cycles later, and four rounds with the write address channel held, so that one address waits presented with later records behind it until 20 cycles into the drain. The drain must end within 400 cycles, ``busy_o`` must follow the rule above except for owed write responses, and the same job of 24 pages follows the clear
   * - ``pwr_qchannel``, ``pwr_qchannel_b``
     - the Q-Channel handshake against a reference: every busy term alone, requests at random points, a job that is denied, a reset while stopped, no fetch from the cycle the synchronized request is low, and a register access while stopped raising ``QACTIVE``
   * - ``pwr_qactive``, ``pwr_units``
     - ``QACTIVE`` follows every activity term without a clock edge, and each unit enable is its busy or wake input, high in reset
   * - ``pwr_counters``, ``pwr_counters_b``
     - every performance counter against a reference of the three counter sets, over at least 30 jobs and 30 records through both slots with two jobs held together in at least 1,000 cycles, and zero after reset
   * - ``pwr_handoff``
     - 300 rounds of handoffs and records at their closest: a handoff one to three cycles after a record, a job started in the cycle after a handoff, and a record two cycles after a handoff. The test fails with fewer than 250 records or fewer than 30 of them two cycles after a handoff
   * - ``pwr_slots``
     - 200 quiescence requests while jobs move through the slots: denied while either slot holds a job, accepted only with both empty, and at least 20 denies with one slot busy and 10 accepts
   * - ``pwr_regs_doorbell``, ``pwr_regs_doorbell_b``
     - the power unit with the register block and a two-slot sequencer: doorbells at any time, bursts of them meeting quiescence requests, no fetch from the cycle the synchronized request is low, and every posted descriptor consumed
   * - ``regs_header``
     - the register offsets, constants, ``STATUS`` fields, descriptor and completion record against the C header ``sw/hfps_regs.h``
   * - ``regs_reset``
     - a write and a read presented during reset, and a reset with an address taken and its data missing, with a read response waiting, with a descriptor fetch in flight and with a job and a debug read open, each followed by normal accesses
   * - ``regs_rst_sync``
     - the reset synchronizer driving the register block as in ``hfps_top``, with a write and a read presented in every cycle from the release of ``rst_ni``. The release comes between two edges, and one time unit before an edge with the first stage settled high and low at that edge, which shows the registers that sample the first stage. Each of those is then given a value of its own just after the next edge, in every combination. No ready may be high while the register block is in reset, every access taken must be answered within 10 cycles, and ``DBG_ADDR`` must read the last value written. With edges counted as in ``interface.rst``, section Reset, the block's reset must be released at edge 2 and the readies must rise after edge 3, or at edge 2 or 3 and after edge 3 or 4 when the release meets an edge, and the first write and read must be taken at the next edge. In test mode ``rst_no`` and ``live_o`` must follow ``rst_ni``
   * - ``regs_access``
     - random strobes on the writable registers, the registers that show the sequencer and the counters, from a random status record, and an access held while the block is stopped
   * - ``regs_ring``, ``regs_ring_b``, ``regs_ring_full``
     - 40 jobs through rings of random sizes, and a full completion ring that stops the fetch until the host frees a slot
   * - ``regs_ring_carry``
     - three rounds of 16 jobs through a descriptor ring and a completion ring of six slots each, placed 1 to 4 slots below a 4 MiB and a 2 MiB boundary, where the slot offset carries into the upper base bits. Every fetch and record address is checked against the ring base and index, and every register is read back after each round
   * - ``regs_desc_checks``
     - every checked descriptor field at and past its limits, with reserved bits ignored
   * - ``regs_fetch_error``, ``regs_cpl_error``
     - SLVERR and DECERR on either beat of a descriptor fetch (bus error status, tag zero, interrupt, then a good job), and a failed record write that halts the queue until the flag is cleared, the next record taking the same slot
   * - ``regs_irq``, ``regs_controls``
     - the interrupt line for every status and enable, and the abort and resume pulses and the checkpoint level
   * - ``regs_debug``
     - the debug window with no job, with a late answer, for a missing table, refused while a job runs, served while paused (page distance records through the memory master) and after the job
   * - ``regs_debug_fetch``
     - debug reads refused while a descriptor fetch waits for its data, while the fetched job waits for the sequencer and between the handshake and a late ``job_active``, then a read one cycle after a fetch starts (refused) and in the cycle a fetch would start (served, the fetch after it), for a unit table and a page distance record. A monitor fails any served read that overlaps a fetch or an unpaused job
   * - ``regs_random``, ``regs_random_b``
     - random descriptors, fetch and record errors and blocked fetches
   * - ``regs_region``
     - each of the fifteen region pairs at both ends of the earlier job's region, overlapping by the smallest step the alignment allows and meeting or just missing, with region sizes a multiple of 256 and 4 bytes past one: exactly the 60 overlapping cases serial. Then the same pair after the earlier job's record (not serial), behind an FPS job with an empty group table (not serial) and behind a group table (serial), each of the six regions ending exactly at 2^40 (accepted) and passing it by one alignment step (descriptor error), and jobs behind a failed descriptor and failing their own check, neither serial. The smallest overlap is 4 bytes only for the input array against the sample list and the group table, because the alignment of the other regions makes it 8 to 260 bytes
   * - ``regs_fetch_slots``
     - no fetch while two unread records in a ring of four leave a completion slot for one job only and another job samples, and a fetch once the host frees a slot. No fetch while the build slot is busy, ``STATUS`` bits 9 and 10, ``JOB_TAG`` and ``BUILD_TAG`` with both slots held, debug reads served while the sample slot's job is paused and another builds and refused once it resumes, and the third job fetched while the second samples
   * - ``regs_bus_error``
     - ``BUSERR_*`` after each of 40 records: the first error of a checked job, zero for a job without one, the failed record write (client 5 and the record's address) when the job had no earlier error, and the registers unchanged after a fetch error or a descriptor error, also when their record write fails
   * - ``regs_two_jobs``, ``regs_two_jobs_b``
     - 50 random jobs through rings of 3 to 7 and 3 to 6 slots with both sequencer slots in use, a first bus error in 30 % of the checked records and failed record writes in 8 %, and ``STATUS``, ``JOB_TAG``, ``BUILD_TAG`` and ``BUSERR_*`` read while the slots hold still
   * - ``seq_fps``, ``seq_group``, ``seq_long``, ``seq_large``
     - FPS and grouping jobs against a model of the sequencer's environment: phase order, commands, query centers and bounds, samples, rows and the completion record, with checkpoints (up to 3,000 samples in ``seq_large``). One job in five draws r² from 0, the largest squared distance, one above it and 0xFFFFFFFF
   * - ``seq_fatal``, ``seq_drain``
     - bus errors, build faults, aborts and descriptor errors in every phase: one record with the right status and client after the drain (and clients that issue one more request in their last busy cycle in ``seq_drain``)
   * - ``seq_drain_rebusy``
     - a client whose ``busy_o`` rises again under discard after the drain has ended, with no memory traffic, in at least five drains: the drain still ends once and the memory port stays idle up to the record's commit
   * - ``seq_commit_abort``
     - an abort 0 to 5 cycles after the last write response of the finish phase, so that it lands on either side of the commit, and the record that each side must give
   * - ``seq_checkpoint``
     - pauses with a flush before the drop, an abort or bus error while paused, and resumes
   * - ``seq_mix``
     - all of these mixed over 150 jobs, with more jobs of too few points and of failed descriptors
   * - ``seq_overlap``
     - builds beside a sampling job, with gaps of up to 10 cycles between descriptors, input reads of up to 400 cycles, pauses of up to 300 cycles and grouping jobs: the bank of each slot, handoffs only of a finished build into an empty sample slot, at least 5 builds waiting for the sample slot, and build progress while the other job is paused
   * - ``seq_region_wait``
     - 200 jobs, 70 % of those offered while the sample slot is busy marked serial, with faults in 60 % of the jobs: no clear, start or command of a held job before the earlier record's response, the region wait in the status, at least 5 held jobs and at least 3 aborts while a job is held
   * - ``seq_slot_faults``, ``seq_slot_faults_few``
     - bus errors, build faults and aborts in one slot while the other runs, in 150 jobs with a second cause in half of the faulted ones (and 40 % of jobs with too few points in the second test): each fault drains and ends its own slot's job only, at least 5 faults of each slot while the other runs, 5 second causes and 3 aborts of two running jobs
   * - ``seq_halt_restart``
     - failed record writes in 30 % of the records, with input reads of up to 600 cycles: a building job is drained and starts its build again after the resume, a job that has built, failed or waits keeps its place, no start and no handoff while halted, at least 3 restarts and 2 jobs kept over a halt
   * - ``seq_halt_abort``, ``seq_held_abort``
     - 300 jobs (1,000 in ``seq_held_abort``) with input reads of up to 400 cycles and gaps of up to 800 cycles between descriptors, failed record writes in half of the records, a bus error, build fault or abort in a fifth of the jobs, and an abort around the commit in a fifth of the others. At six in ten failed record writes, a job is taken in the cycle of the failing response if the build slot is empty, and otherwise the building job is aborted in turn in that cycle, 0 to 8 cycles into its halt drain, 1 to 3 cycles after the drain's first quiet cycle (around its clear), or 5 to 80 cycles into the wait for the restart. A job taken with the failing response must start, be held while the queue is halted and start its build again after the resume, and no other build may start while halted. Every record must carry the status that the job's causes give, and its cycle count must lie within 4 cycles of the time from the job's take, or from its restart, to the record. At least 3 jobs taken with the failing response, one of them restarted, and at least 3 aborts of each kind (in the response cycle, in the drain, in the wait) are required. In ``seq_held_abort`` every job taken with the failing response is also aborted 0 to 30 cycles into its hold
   * - ``seq_halt_take_near``
     - 3,000 jobs as in ``seq_halt_abort``, with aborts at eight in ten failed record writes. At eight in ten failed record writes that find the build slot empty, the next job is offered in turn in each cycle from 6 cycles before the failing response to 2 cycles after it. The response then falls in the cycle of the job's take, in its entry clear or later in its clear or build, or, when the job is offered after it, the job waits at the port through the halt. The job is aborted during the halt, 0 to 3 cycles into its drain when it was taken before the response, 0 to 30 cycles into its hold when taken with it, and 2 to 40 cycles after the response when it has not been taken, which must have no effect on it. Half of the jobs whose build command was taken before the response get a build bus error in the response cycle, which the record must carry. The cycle count of each such job's record must lie within 4 cycles of the time from its take to the record, an aborted job must have the aborted status, and at least 5 jobs at each of the nine offsets and 3 bus errors with the response are required
   * - ``topk_random``, ``topk_random_s2``
     - directed rows (K of 1 and 64, short rows, more candidates than 64 entries, duplicates), 40 random rounds over several selectors with interleaved tags, a clear in mid-stream and a discard in mid-row. Every row is compared with a sorted model, and each published K-th key is checked to be no lower than the true one and exact once the chain has settled

``tb_seq`` drives the two-slot ports of the sequencer with behavioural models of the other units. The ten tests of release 1.0 keep their names and checks with jobs overlapping, and every test must see a build beside a sampling job in at least a tenth of its jobs. The builder's testbench selects the build bank with each clear, as the bank after the sample bank. ``build_mixed_s2``, ``build_cube_limit``, ``build_rate`` and ``build_spacing_16k`` start in the second bank (``+first_bank=1``), so the cases of release 1.0 run in both banks. Every memory port test checks the read beat pulses and written bytes of each slot against the beats and strobed bytes of that slot's clients, and the idle output of each slot, in every cycle. The monitor of ``tb_hfps_regs`` checks the serial bit of every job handed to the sequencer against its own comparison of the fifteen region pairs with the job before it. It accepts either value only for an overlapping job whose sample slot emptied during its descriptor fetch.

Release 1.1 changed the expected values of the unit tests below. The named section of the interface specification decides each of them.

.. list-table:: Expectations changed in release 1.1
   :header-rows: 1

   * - tests
     - expectation
     - interface section
   * - every test of ``tb_hfps_regs``, ``regs_header``
     - ``VERSION`` reads 0x00010100. The header adds ``BUILD_TAG`` at 0x098, ``STATUS`` bits 9 to 14, phase 7, client 6 and record word 7
     - Registers, Completion ring
   * - ``regs_desc_checks``
     - case 37 places the page distance region so that it ends exactly at 2^40, and the job is accepted. The release 1.0 form of the case, whose region passes 2^40, is kept as case 44 and expects the descriptor error status
     - Descriptor ring, Two jobs in flight
   * - every test of ``tb_hfps_regs``
     - ``BUSERR_*`` are loaded at each record's write response, with the job's first error, the failed record write or zero, and are left unchanged by a job that fails its fetch or its descriptor check. They no longer follow the memory port's capture
     - Memory master
   * - ``regs_ring``, ``regs_ring_b``, ``regs_ring_full``, ``regs_random``, ``regs_random_b``
     - a fetch starts once the build slot is empty and the completion ring has a slot for the new job and for the job in the sample slot, no longer only while no job runs
     - Descriptor ring
   * - ``regs_debug``, ``regs_debug_fetch``
     - a debug read is served while both slots are empty or the sample slot's job is paused, also while another job builds, and a page distance read uses the region of the sample slot's job
     - Abort, checkpoints and debug reads
   * - ``pwr_regs_doorbell``, ``pwr_regs_doorbell_b``
     - ``desc_pending_o`` of the register block no longer includes a running job. A job in either slot reaches ``QACTIVE`` and the deny through ``jobs_held_i`` of the power manager
     - Quiescence and power
   * - ``pwr_counters``, ``pwr_counters_b``
     - the counters show the counts of the job whose record was written last, taken at the edge of that record and held until the next. In release 1.0 they restarted at each job's start and counted while it ran
     - Performance counters
   * - ``mport_errors``, ``mport_random_s1``, ``mport_random_s2``, ``mport_random_s3``
     - an error response is captured in the register of its client's slot and cleared by that slot's clear. Errors of descriptor fetches and debug reads are captured in neither
     - Memory master
   * - ``out_basic``, ``out_discard_cplerr``, ``out_discard_heavy``, ``out_backpressure``, ``out_long_streams``
     - ``cpl_resp_o`` must carry the response to the completion record's write, which the register block keeps in ``BUSERR_*`` when that write fails
     - Memory master
   * - every test of ``tb_build``
     - the cube ports and the debug reads see the sample bank, and a clear clears the bitmap of the build bank only
     - Abort, checkpoints and debug reads, Two jobs in flight
   * - ``ingest_mix_s1``, ``ingest_mix_s2``, ``ingest_mix_s3``
     - a readback command runs on the readback context under client 6, ends when that context's busy output falls and reports no counts
     - Memory master

Every line of every list of ``make test`` passed on commit 36ccd72 in the continuous-integration run of section Continuous integration time, the four lines added since release 1.1.1 among them (``cpl_error_take`` and ``reset_release`` at the top level, ``regs_rst_sync`` and ``seq_halt_take_near`` in the unit lists). In the release 1.1.1 run, ``formal_sim_max`` and ``formal_sim_max_b`` had failed on an assertion of the max levels' quarter stage that compared unknown keys, which commit 07b5c3d corrected. In the runs made with the changes of the builder's banks, the 8,192 records of the dual tests beside the stalled readback took 8,313 cycles, against the limit of 8,492.

.. list-table:: Test lists of ``make test``, commit 36ccd72
   :header-rows: 1

   * - list
     - passed
   * - ``dv/tb/tests.list``
     - 123 of 123
   * - ``dv/formal_sim/tests.list``
     - 12 of 12
   * - ``dv/unit/build/tests.list``
     - 10 of 10
   * - ``dv/unit/cube/tests.list``
     - 10 of 10
   * - ``dv/unit/dist/tests.list``
     - 5 of 5
   * - ``dv/unit/ingest/tests.list``
     - 7 of 7
   * - ``dv/unit/max/tests.list``
     - 9 of 9
   * - ``dv/unit/mport/tests.list``
     - 9 of 9
   * - ``dv/unit/out/tests.list``
     - 5 of 5
   * - ``dv/unit/pcache/tests.list``
     - 32 of 32
   * - ``dv/unit/pwr/tests.list``
     - 10 of 10
   * - ``dv/unit/regs/tests.list``
     - 22 of 22
   * - ``dv/unit/seq/tests.list``
     - 18 of 18
   * - ``dv/unit/topk/tests.list``
     - 2 of 2

Cover points
------------

Every run of ``make coverage`` reports each point below as hit or missed, with its count. The testbench's own points are in ``dv/tb/tb_cover.svh``, ``tb_overlap_monitor.svh`` and ``tb_slots_ledger.svh``, and are taken from the ports and from memory alone. The testbench follows the register writes and reads on the register slave to know both rings, keeps a copy of each descriptor when the memory port fetches it, and samples ``cg_record`` when the write of a completion record is answered OKAY. Records are paired with descriptors in fetch order, because every fetch ends in exactly one record. The job fields are sampled only for a completed job (status 0 or 1) whose record tag matches its descriptor. M above the distinct count is seen as a repeated record in the sample coordinates, since FPS takes every distinct point before it repeats one.

The units' points are cover properties inside the RTL under the labels given. A covergroup row stands for every bin of its coverpoint or cross.

.. list-table::
   :header-rows: 1

   * - point
     - hit when
     - sampled in
     - expected from
   * - ``cg_record.status``
     - a completion record with each status code (bins ``completed``, ``completed_drops``, ``desc_error``, ``bus_error``, ``cube_overflow``, ``page_overflow``, ``not_enough``, ``aborted``)
     - ``tb_cover.svh``, completion record answered OKAY
     - ``fps_smoke``, ``drops_fp32``, ``desc_errors``, ``bus_error_*``, ``faults``, ``abort``
   * - ``cg_record.mode``
     - a completed job in each mode (``fps``, ``ball``, ``knn``)
     - ``tb_cover.svh``, completion record
     - ``fps_smoke``, ``ball_smoke``, ``knn_smoke``
   * - ``cg_record.split``
     - a completed job at each split (``split_773``, ``split_881``, ``split_665``)
     - ``tb_cover.svh``, completion record
     - ``fps_street_773_fp32``, ``fps_street_881_int16``, ``fps_street_665_fp32``
   * - ``cg_record.group_size``
     - a completed ball or kNN job with K = 1 (``k1``) and with K = 64 (``k64``)
     - ``tb_cover.svh``, completion record
     - ``ball_k1``, ``ball_all``
   * - ``cg_record.m_equals_n``
     - a completed job with M = N
     - ``tb_cover.svh``, completion record
     - ``fps_m_equals_n``
   * - ``cg_record.m_above_distinct``
     - a completed job with M above the number of distinct admitted points
     - ``tb_cover.svh``, completion record
     - ``ball_zero``
   * - ``cg_bus_error.client``, ``cg_bus_error.resp``, ``cg_bus_error.client_resp``
     - a SLVERR or DECERR read beat or write response for each client (``desc``, ``ingest``, ``build``, ``fill``, ``writeback``, ``out``), each response, and every pair of the two
     - ``tb_cover.svh``, R and B handshakes
     - ``bus_error_*``, ``grouping_faults``
   * - ``cp_dring_full``
     - a ``DRING_PROD`` write leaves ``DRING_SIZE`` - 1 descriptors unfetched
     - ``tb_cover.svh``, register writes and descriptor fetches
     - ``mix_corners``, ``tiny_jobs``
   * - ``cp_cring_full``
     - a record answered OKAY leaves ``CRING_SIZE`` - 1 records unread by the host
     - ``tb_cover.svh``, record writes and ``CRING_CONS`` writes
     - ``cring_full``, ``mix_corners``
   * - ``cp_host_paused``
     - the host reads ``STATUS`` bit 1 or ``IRQ_STATUS`` bit 2 set
     - ``tb_cover.svh``, register reads
     - ``checkpoint_773``
   * - ``cp_host_resumed``
     - the host writes ``RESUME`` after it has seen the pause
     - ``tb_cover.svh``, register writes
     - ``checkpoint_773``
   * - ``cp_overlap_taken``
     - the job in the build slot issues an input read while an earlier job is still in flight
     - ``tb_overlap_monitor.svh``, descriptor fetches, read requests and record responses
     - ``slot_sample_faults_out``, ``slot_both_faults``
   * - ``cp_hold_input_page_coord``, ``cp_hold_input_page_dist``, ``cp_hold_input_sample``, ``cp_hold_input_coord``, ``cp_hold_input_group``
     - a job held by the region rule is released by the earlier record's write response, and its input array overlaps the earlier job's page coordinates, page distances, sample list, sample coordinates or group table (one label each, in that order), alone or with other pairs
     - ``tb_overlap_monitor.svh``, descriptors as fetched and record responses
     - ``cover_region_pairs``, ``region_rule_input``
   * - ``cp_hold_page_coord_page_coord``, ``cp_hold_page_coord_page_dist``, ``cp_hold_page_coord_sample``, ``cp_hold_page_coord_coord``, ``cp_hold_page_coord_group``
     - the same with the held job's page coordinate region
     - ``tb_overlap_monitor.svh``, descriptors as fetched and record responses
     - ``cover_region_pairs``, ``region_rule_page_coord``
   * - ``cp_hold_page_dist_page_coord``, ``cp_hold_page_dist_page_dist``, ``cp_hold_page_dist_sample``, ``cp_hold_page_dist_coord``, ``cp_hold_page_dist_group``
     - the same with the held job's page distance region
     - ``tb_overlap_monitor.svh``, descriptors as fetched and record responses
     - ``cover_region_pairs``, ``region_rule_page_dist``
   * - ``cp_slot_build_fault``
     - the job in the build slot gets an error response on an input read or a build write while an earlier job is in flight
     - ``tb_slots_ledger.svh``, R and B handshakes of the slot tests
     - ``slot_both_faults``, ``slot_build_faults_bus``
   * - ``cp_slot_sample_fault``
     - the job in the sample slot gets an error response on a fill, a write-back, an output write or a readback while a later job is in flight
     - ``tb_slots_ledger.svh``, R and B handshakes of the slot tests
     - ``slot_both_faults``, ``slot_sample_faults_out``
   * - ``cp_slot_both_faults``
     - a job gets its first error response while the other job in flight has already had one
     - ``tb_slots_ledger.svh``, R and B handshakes of the slot tests
     - ``slot_both_faults``
   * - ``cp_slot_abort_pair``
     - ``ABORT`` is written with two jobs in flight
     - ``tb_slots_ledger.svh``, register writes and descriptor fetches of the slot tests
     - ``slot_abort_held``, ``slot_abort_pairs_*``
   * - ``cp_readback_with_build``
     - a readback of the sample slot's job and an input read of the build slot's job are open in the same cycle
     - ``tb_overlap_monitor.svh``, read requests and last read beats
     - ``slot_sample_faults_out``, ``readback_under_build_*``
   * - ``cp_slot_debug_error``
     - the host reads ``DBG_STATUS`` with bit 3 set, with two jobs in flight, after a ``STATUS`` read showed the pause and before ``RESUME`` or ``ABORT`` is written
     - ``tb_slots_ledger.svh``, register reads and writes of the slot tests
     - ``slot_checkpoint``
   * - ``cp_cache_hit``
     - a page request hits a valid line
     - ``hfps_pcache``
     - ``pcache_random``, ``fps_smoke``
   * - ``cp_cache_miss``
     - a page request misses and starts a fill
     - ``hfps_pcache``
     - ``pcache_random``, ``fps_smoke``
   * - ``cp_cache_join``
     - a request joins a fill already pending for its page
     - ``hfps_pcache``
     - ``pcache_secondary``
   * - ``cp_cache_dirty_victim``
     - the chosen victim is dirty and is written back before its refill
     - ``hfps_pcache``
     - ``pcache_thrash``, ``bus_error_fill_thrash``
   * - ``cp_cache_refill_waits_wb``
     - a miss waits for the write-back of its own page to be answered
     - ``hfps_pcache``
     - ``pcache_refill_wb``
   * - ``cp_cache_all_pinned``
     - a miss finds every line pinned and waits for a ``ret``
     - ``hfps_pcache``
     - ``pcache_all_pinned``
   * - ``cp_cache_hit_under_miss``
     - a page request hits and is delivered while a miss is outstanding
     - ``hfps_pcache``
     - ``pcache_random``, ``pcache_hazard_random``
   * - ``cp_cache_all_mshr_busy``
     - all 16 miss registers are busy at once
     - ``hfps_pcache``
     - ``pcache_back_to_back``, ``pcache_thrash``
   * - ``cp_knn_stop_threshold``
     - a kNN query stops because the K-th distance is below the bound of the unvisited rings
     - ``hfps_cube_ring``
     - ``knn_smoke``
   * - ``cp_knn_stop_grid``
     - a kNN query stops because its rings cover the grid
     - ``hfps_cube_ring``
     - ``cube_sparse_278``, ``mix40_grouping``
   * - ``cp_queries_in_flight_4``
     - four queries are in flight in the cube unit at once
     - ``hfps_cube``
     - ``cube_773``, ``ball_smoke``
   * - ``cp_cube_at_bound``
     - a cube whose minimum squared distance equals the query bound
     - ``hfps_cube_bits``
     - ``fps_radius_edge``, ``ball_radius_edge``
   * - ``cp_topk_k1``
     - a selector runs a row of K = 1
     - ``hfps_topk``
     - ``topk_random``, ``ball_k1``
   * - ``cp_topk_k64``
     - a selector runs a row of K = 64
     - ``hfps_topk``
     - ``topk_random``, ``ball_all``
   * - ``cp_qch_deny_job``
     - a quiescence request is denied while a job runs
     - ``hfps_pwr``
     - ``qchan``, ``pwr_qchannel``
   * - ``cp_qch_deny_desc``
     - a quiescence request is denied while a descriptor is pending or being fetched
     - ``hfps_pwr``
     - ``qchan``
   * - ``cp_qch_deny_write``
     - a quiescence request is denied while a memory write awaits its response
     - ``hfps_pwr``
     - ``qchan``, ``pwr_qchannel``
   * - ``cp_qch_accept``
     - a quiescence request is accepted
     - ``hfps_pwr``
     - ``qchan``, ``pwr_qchannel``
   * - ``cp_abort_clear``
     - an abort arrives in the clear phase
     - ``hfps_seq``
     - ``seq_mix``, ``abort``
   * - ``cp_abort_build``
     - an abort arrives in the build phase
     - ``hfps_seq``
     - ``abort``
   * - ``cp_abort_sample``
     - an abort arrives in the sampling phase
     - ``hfps_seq``
     - ``abort``
   * - ``cp_abort_group``
     - an abort arrives in the grouping phase
     - ``hfps_seq``
     - ``grouping_faults``, ``seq_halt_abort``
   * - ``cp_abort_finish``
     - an abort arrives in the finish phase, before the record is committed
     - ``hfps_seq``
     - ``seq_commit_abort``
   * - ``cp_checkpoint_pause``
     - the job pauses at a checkpoint
     - ``hfps_seq_state``
     - ``seq_checkpoint``, ``checkpoint_773``
   * - ``cp_checkpoint_resume``
     - a paused job resumes
     - ``hfps_seq_state``
     - ``seq_checkpoint``, ``checkpoint_773``
   * - ``cp_drain_exact``
     - a drain reaches its clear after a fatal cause that found a read or write address in the memory port's request stage
     - ``hfps_top``
     - ``bus_error_*``, ``drain_*``

A point whose label is missing from the build is reported as missed with the reason "not in the RTL" for a unit and fails the run for the testbench. Every other missed point needs its reason in the coverage document (``coverage.rst``, section Missed cover points), or the run fails.

Performance targets
-------------------

``perf_16k`` runs in the continuous-integration list and ``perf_street_120k`` in ``dv/tb/perf.list``, both with the memory at full speed. ``perf_16k`` takes about 1.1 million cycles, as long as the longest tests already in that list, and ran in 161 seconds on a loaded machine. The 120,000-point run takes about 8.0 million cycles, so it stays outside. The testbench measures cycles from the doorbell to the completion record's response and bytes read from the two page regions at the memory port, and compares them with the block's counters.

.. list-table::
   :header-rows: 1

   * - run
     - figure
     - limit
   * - 120,000 points to 30,000 samples, street scene of seed 1
     - cycles including the build
     - 9,000,000
   * - 16,384 points to 4,096 samples
     - bytes read in the sampling loop
     - 3 % of 12NM, 24,159,191
   * - same run
     - distance evaluations (``PERF[10]``)
     - 4 % of NM, 2,684,354

The grouping runs take the same scene and start at K = 32 in ball-query and kNN modes. The ball radius is the median over the samples of the model's squared distance to the 32nd nearest point, so that about half of the balls hold at least 32 points. The grouping figure is the record's cycle count less counters 0 and 1, that is from the end of the sampling phase to the completion record.

.. list-table::
   :header-rows: 1

   * - run
     - figure
     - limit
   * - 120,000 points to 30,000 samples, K = 32, ball query and kNN (``perf_group_ball_120k``, ``perf_group_knn_120k``)
     - grouping cycles
     - 9,000,000
   * - 16,384 points to 4,096 samples, K = 32, both modes (``perf_group_ball_16k``, ``perf_group_knn_16k``)
     - grouping cycles
     -

While a grouping run is in progress the testbench reads ``STATUS`` every 32 cycles and notes the cycle and the read beats seen at the port before and after each read. The reads just inside and just outside a phase bound its length and its read beats, and counters 1, 2, 5 and 6 must lie within these bounds. The grouping figure must not exceed the cycles from the last read that showed the sampling phase to the record's write response. With ``+stop_at_limit=1`` a run ends, failed, once ``STATUS`` has shown the grouping phase for longer than the limit. Such a run proves the miss but checks no table.

Distance evaluations cannot be seen at the ports, so that figure is the block's own counter. The testbench checks that the sampling-phase read counter equals the bytes read from the page regions at the port, that the cycle counters do not exceed the cycles seen at the port, and that the iteration counter is M - 1.

``perf_two_frames`` runs two street frames of 120,000 points (scene seeds 1 and 2) to 30,000 FPS samples each, with disjoint regions behind one doorbell and the memory at full speed, so that the second frame builds while the first samples. Both frames must match the model, and the second frame's input reads must start before the first record is presented. Counters 1, 2 and 3 are read right after the second record.

.. list-table::
   :header-rows: 1

   * - run
     - figure
     - limit
   * - two frames of 120,000 points to 30,000 samples (``perf_two_frames``)
     - cycles from the doorbell to the first record's write response
     - 9,000,000
   * - same run
     - cycles from the first record's write response to the second's
     - the second frame's counters 1, 2 and 3 plus 4,096

Results
-------

The release runs below were made on the RTL of commit f487e98. Its memory port takes the requests of every client into a request slice, so every memory request reaches the bus one cycle later than in release 1.1. ``make perf`` ran the six tests of ``dv/tb/perf.list`` with three jobs side by side (``JOBS=3``), and ``perf_16k`` was run alone from its line of ``dv/tb/tests.list`` by ``dv/run_tests.sh``. ``make long`` ran beside them with three jobs, on a machine shared with synthesis and other simulations. Every run matched the model, and every limit was met. The column release 1.1 gives the figure of the same run on the release 1.1 RTL, taken from the tables further below.

.. list-table:: Performance targets, commit f487e98
   :header-rows: 1

   * - run
     - figure
     - measured
     - release 1.1
     - change
     - limit
   * - ``perf_street_120k`` (``make perf``)
     - cycles, doorbell to completion record
     - 8,005,113
     - 7,956,599
     - +48,514 (+0.61 %)
     - 9,000,000
   * - same run
     - build and sampling phases (counters 0 and 1)
     - 149,120 and 7,855,827
     - 149,313 and 7,807,124
     - -193 and +48,703
     -
   * - same run
     - bytes read in the sampling loop (port and counter agree)
     - 78,646,464
     - 78,638,592
     - +7,872
     - 1,296,000,000
   * - same run
     - distance evaluations
     - 6,170,023
     - 6,170,023
     - 0
     - 144,000,000
   * - ``perf_16k`` (``dv/run_tests.sh``, the line of ``make test``)
     - cycles, doorbell to completion record
     - 1,116,650
     - 1,110,443
     - +6,207 (+0.56 %)
     -
   * - same run
     - bytes read in the sampling loop (port and counter agree)
     - 10,525,632
     - 10,525,824
     - -192
     - 24,159,191
   * - same run
     - distance evaluations
     - 496,035
     - 496,035
     - 0
     - 2,684,354
   * - ``perf_two_frames`` (``make perf``)
     - cycles, doorbell to the first record
     - 8,125,835
     - 8,076,361
     - +49,474 (+0.61 %)
     - 9,000,000
   * - same run
     - cycles from the first record to the second, beyond the second frame's own sampling, grouping and finish
     - 1,029 (7,981,119 cycles, of which the second frame's counters 1, 2 and 3 held 7,980,090)
     - 1,029
     - 0
     - 4,096
   * - ``perf_group_ball_120k`` (``make perf``)
     - grouping cycles
     - 3,444,328
     - 3,405,896
     - +38,432 (+1.13 %)
     - 9,000,000
   * - ``perf_group_knn_120k`` (``make perf``)
     - grouping cycles
     - 8,802,006
     - 8,784,122
     - +17,884 (+0.20 %)
     - 9,000,000
   * - ``perf_group_ball_16k`` (``make perf``)
     - grouping cycles
     - 411,139
     - 407,840
     - +3,299 (+0.81 %)
     -
   * - ``perf_group_knn_16k`` (``make perf``)
     - grouping cycles
     - 1,170,330
     - 1,162,725
     - +7,605 (+0.65 %)
     -

The request slices cost the 120,000-point run 48,703 sampling cycles over its 29,999 iterations, about 1.6 cycles per iteration, while the build, which streams its requests, took 193 cycles less. Each run read the same bytes to within 0.01 % and made the same distance evaluations. The grouping runs grew by 0.2 to 1.1 %, and the kNN run of 120,000 points stays 197,994 cycles inside its goal. In the grouping runs the phase counters and read counters lay within the bounds that the ``STATUS`` reads gave, and the grouping bytes of counter and port agreed (50,569,472, 60,112,768, 5,201,664 and 8,171,008). ``make perf`` took about 43 minutes on the wall clock and 60.0 minutes of processor time, and ``perf_16k`` took 136 seconds of processor time.

``make long`` passed all 21 tests of ``dv/tb/long.list`` on the same commit, with 48.4 minutes of processor time and about 37 minutes on the wall clock. The seeds that the tests print changed with the port monitors added to the testbench since release 1.1, so the random tests drew other jobs and their cycle counts cannot be compared with those of release 1.1. In the three stream runs (``long_overlap_stream``, ``long_stream_modes`` and ``long_stream_short_between``) every record again came exactly 1,029 cycles beyond its own sampling, grouping and finish after the previous record. ``long_mix40_overlap`` held 21 jobs under the region rule and overlapped 16, and then showed no value change while idle. Its first run in the simulator's batch failed, because the batch puts the value-change dump where the test's own C code cannot read it back, and the simulator script then ran it again on its own, as it does for every run that writes a file, and it passed.

.. list-table:: Long list, commit f487e98 (``make long``)
   :header-rows: 1

   * - test
     - result
     - cycles
   * - ``long_fps_16k_773``
     - passed
     - 1,051,651
   * - ``long_fps_16k_881``
     - passed
     - 1,339,301
   * - ``long_fps_16k_665``
     - passed
     - 1,067,790
   * - ``long_fps_131k``
     - passed
     - 1,881,372
   * - ``long_fps_131k_881``
     - passed
     - 1,866,637
   * - ``long_fps_131k_665``
     - passed
     - 2,057,966
   * - ``long_fps_m_equals_n``
     - passed
     - 774,169
   * - ``long_checkpoint_16k``
     - passed
     - 1,298,221
   * - ``long_duplicates``
     - passed
     - 171,857
   * - ``long_mix40``
     - passed
     - 1,038,214
   * - ``long_ball_16k``
     - passed
     - 1,940,674
   * - ``long_knn_16k``
     - passed
     - 2,168,718
   * - ``long_chain_16k``
     - passed
     - 1,537,192
   * - ``long_tiny_jobs_knn``
     - passed
     - 1,315,496
   * - ``long_overlap_stream``
     - passed
     - 1,257,861
   * - ``long_chain_scratch1_16k``
     - passed
     - 1,538,642
   * - ``long_chain_scratch2_16k``
     - passed
     - 1,541,861
   * - ``long_readback_under_build_ball``
     - passed
     - 260,489
   * - ``long_mix40_overlap``
     - passed
     - 1,636,691
   * - ``long_stream_modes``
     - passed
     - 1,785,377
   * - ``long_stream_short_between``
     - passed
     - 1,641,888

The figures of release 1.1 follow.

The performance targets below were measured by ``make perf`` (``perf_street_120k``) and ``make test`` (``perf_16k``) on the release 1.1 RTL. ``make perf`` ran the six tests of ``dv/tb/perf.list`` with three jobs side by side on a machine shared with other runs, and every test passed. It took 28 minutes on the wall clock and 63 minutes of processor time, with the simulator's build threads not yet limited to one. The ``perf_16k`` figures are from the continuous-integration run.

.. list-table:: Performance targets
   :header-rows: 1

   * - run
     - figure
     - measured
     - limit
   * - 120,000 to 30,000 samples
     - cycles, doorbell to completion record (build 149,313, sampling 7,807,124)
     - 7,956,599
     - 9,000,000
   * - 120,000 to 30,000 samples
     - bytes read in the sampling loop
     - 78,638,592 (0.18 % of 12NM)
     - 1,296,000,000
   * - 120,000 to 30,000 samples
     - distance evaluations
     - 6,170,023 (0.17 % of NM)
     - 144,000,000
   * - 16,384 to 4,096 samples
     - cycles, doorbell to completion record
     - 1,110,443
     -
   * - 16,384 to 4,096 samples
     - bytes read in the sampling loop (port and counter agree)
     - 10,525,824 (1.31 % of 12NM)
     - 24,159,191
   * - 16,384 to 4,096 samples
     - distance evaluations
     - 496,035 (0.74 % of NM)
     - 2,684,354

``perf_two_frames`` was run by ``make perf`` on the release 1.1 RTL. It simulated 16.0 million cycles in 14 minutes of processor time and 11 minutes on the wall clock.

.. list-table:: Two frames, release 1.1 RTL
   :header-rows: 1

   * - figure
     - measured
     - limit
   * - cycles, doorbell to the first record
     - 8,076,361
     - 9,000,000
   * - cycles, first record to the second
     - 7,932,411
     - 7,935,478 (the second frame's sampling, grouping and finish took 7,931,382)

The second record came 1,029 cycles after the second frame's own sampling, grouping and finish, of the 4,096 allowed.

``make long`` was run on the release 1.1 RTL with two jobs side by side (``JOBS=2``). Every test matched the model exactly. The run took 21 minutes on the wall clock and 51 minutes of processor time on a machine shared with other runs, with the simulator's build threads not yet limited to one.

The last five lines run the continuous-integration tests of two jobs in flight with the same seeds, at the sizes those tests had before they were shortened. In ``long_overlap_stream`` every one of the 8 later jobs overlapped the one before, and every record came 1,029 cycles after the previous record plus its own sampling, grouping and finish, as in the shortened test. In both chain lines the second and third jobs were held with exactly the pairs the rule gives. ``long_readback_under_build_ball`` had the readback and the next job's input reads open together for 104 cycles. ``long_mix40_overlap`` held 19 jobs and overlapped 18, and then showed no value change while idle. One of its jobs was posted with M = 0 and ended with the descriptor error status that the model expects, so that job did no work.

.. list-table:: Long list, release 1.1 RTL (``make long``)
   :header-rows: 1

   * - test
     - result
     - cycles
   * - ``long_fps_16k_773``
     - passed
     - 1,046,817
   * - ``long_fps_16k_881``
     - passed
     - 1,172,841
   * - ``long_fps_16k_665``
     - passed
     - 1,070,176
   * - ``long_fps_131k``
     - passed
     - 1,835,208
   * - ``long_fps_131k_881``
     - passed
     - 1,986,785
   * - ``long_fps_131k_665``
     - passed
     - 2,028,954
   * - ``long_fps_m_equals_n``
     - passed
     - 765,423
   * - ``long_checkpoint_16k``
     - passed
     - 1,249,009
   * - ``long_duplicates``
     - passed
     - 162,580
   * - ``long_mix40``
     - passed
     - 1,261,520
   * - ``long_ball_16k``
     - passed
     - 2,115,165
   * - ``long_knn_16k``
     - passed
     - 2,147,150
   * - ``long_chain_16k``
     - passed
     - 1,561,489
   * - ``long_tiny_jobs_knn``
     - passed
     - 452,719
   * - ``long_overlap_stream``
     - passed
     - 1,344,019
   * - ``long_chain_scratch1_16k``
     - passed
     - 1,535,001
   * - ``long_chain_scratch2_16k``
     - passed
     - 1,546,873
   * - ``long_readback_under_build_ball``
     - passed
     - 267,486
   * - ``long_mix40_overlap``
     - passed
     - 1,552,750

The cKDTree cross-check (``make test-model``) passed all 35 of its checks.

Before the release, 20 random top-level tests of the continuous-integration list were run with ten new seeds each (seeds 2001 to 2010) and four more with three, on the RTL before the release's comment edits and the cube unit's split, by ``dv/run_tests.sh`` from a list of the new seed lines that is not kept. All 212 runs passed. 23 of these tests were also run once at seed 3001 in the Verilator build of ``dv/coverage/run.py``, and all passed. ``group_abort`` had not finished there when the sweep was stopped.

.. list-table:: Continuous-integration tests
   :header-rows: 1

   * - test
     - result
     - cycles
   * - ``dram_selftest``
     - passed
     - memory model only
   * - ``regs``
     - passed
     - 431
   * - ``fps_smoke``
     - passed
     - 33,334
   * - ``fps_street_773_fp32``
     - passed
     - 125,546
   * - ``fps_street_881_int16``
     - passed
     - 161,991
   * - ``fps_street_665_fp32``
     - passed
     - 91,318
   * - ``fps_street_backpressure``
     - passed
     - 107,520
   * - ``fps_m_equals_n``
     - passed
     - 183,079
   * - ``fps_m1``
     - passed
     - 8,060
   * - ``fps_one_cube``
     - passed
     - 72,050
   * - ``fps_duplicates``
     - passed
     - 27,793
   * - ``fps_limits_fp32``
     - passed
     - 98,289
   * - ``fps_limits_int16``
     - passed
     - 102,136
   * - ``fps_radius_edge``
     - passed
     - 78,743
   * - ``drops_fp32``
     - passed
     - 87,122
   * - ``drops_int16``
     - passed
     - 110,668
   * - ``checkpoint_773``
     - passed
     - 256,903
   * - ``checkpoint_665_int16``
     - passed
     - 193,019
   * - ``bus_error_desc``
     - passed
     - 38,231
   * - ``bus_error_ingest``
     - passed
     - 49,306
   * - ``bus_error_build``
     - passed
     - 44,705
   * - ``bus_error_fill_thrash``
     - passed
     - 118,599
   * - ``bus_error_writeback``
     - passed
     - 61,235
   * - ``bus_error_output``
     - passed
     - 82,992
   * - ``cpl_error``
     - passed
     - 72,242
   * - ``desc_errors``
     - passed
     - 47,657
   * - ``faults``
     - passed
     - 202,146
   * - ``abort``
     - passed
     - 413,865
   * - ``mix40``
     - passed
     - 793,442
   * - ``cring_full``
     - passed
     - 88,504
   * - ``qchan``
     - passed
     - 249,045
   * - ``idle_toggle``
     - passed
     - 69,987
   * - ``reset_mid``
     - passed
     - 351,601
   * - ``random_init``
     - passed
     - 33,858
   * - ``chain``
     - passed
     - 280,281
   * - ``ball_smoke``
     - passed
     - 66,240
   * - ``ball_radius_edge``
     - passed
     - 43,860
   * - ``knn_smoke``
     - passed
     - 347,077
   * - ``mix40_grouping``
     - passed
     - 1,186,611
   * - ``addr_carry``
     - passed
     - 454,659
   * - ``mix_corners``
     - passed
     - 378,776
   * - ``tiny_jobs``
     - passed
     - 134,695
   * - ``ball_all``
     - passed
     - 261,685
   * - ``ball_zero``
     - passed
     - 33,600
   * - ``grouping_faults``
     - passed
     - 1,079,614
   * - ``irq``
     - passed
     - 84,137
   * - ``fps_heavy_backpressure``
     - passed
     - 569,812
   * - ``knn_backpressure``
     - passed
     - 255,296
   * - ``ball_backpressure``
     - passed
     - 111,662
   * - ``bus_error_desc_decerr``
     - passed
     - 48,631
   * - ``bus_error_ingest_slverr``
     - passed
     - 47,859
   * - ``bus_error_build_decerr``
     - passed
     - 43,798
   * - ``bus_error_fill_decerr``
     - passed
     - 76,328
   * - ``bus_error_writeback_slverr``
     - passed
     - 51,423
   * - ``ball_k1``
     - passed
     - 33,321

In the continuous-integration run below the list took 422 seconds on eight cores, most of it in the runs of about a million cycles.

The drain tests run in ``make test`` and passed in the continuous-integration run of the release. Every run of the aimed job ended with the expected status, no request or write of the failed job followed its record, and every following job matched the model.

.. list-table:: Drain tests
   :header-rows: 1

   * - test
     - result
     - runs of the aimed job
     - cycles
   * - ``drain_ingest``
     - passed
     - 48
     - 1,066,293
   * - ``drain_build``
     - passed
     - 47
     - 1,079,742
   * - ``drain_fill``
     - passed
     - 34
     - 698,505
   * - ``drain_writeback``
     - passed
     - 34
     - 686,160
   * - ``drain_output``
     - passed
     - 35
     - 865,384

Driver tests
------------

The driver tests were written from the interface specification alone, with the expected values from the specification and the model. Where the specification leaves an outcome open (an abort during the descriptor fetch, during the output writes or in the drain after a bus error), the test accepts either status but still requires exactly one record, exact outputs for a completed job and an exact next job. They were run on the RTL of the revision that added them, with the seeds of ``dv/tb/tests.list``, by ``SIM_SCRIPT=tools/sim.sh JOBS=2 dv/run_tests.sh`` on a list of these lines.

.. list-table:: Driver tests
   :header-rows: 1

   * - test
     - result
     - cycles
   * - ``abort_points``
     - passed
     - 665,324
   * - ``reset_points``
     - passed
     - 646,392
   * - ``qchan_points``
     - passed
     - 795,433
   * - ``doorbell_abort``
     - passed
     - 1,436,918
   * - ``job_reg_writes``
     - passed
     - 236,996
   * - ``cring_wrap``
     - passed
     - 151,225
   * - ``debug_window``
     - passed
     - 62,346
   * - ``cpl_error_fields``
     - passed
     - 93,397

In its first runs every port-level check of ``doorbell_abort`` passed, but the sequencer's assertion ``a_drain_exact`` fired about 18 cycles after the aborts that arrive 70 and 50 cycles before the running job's completion record would have been presented, in the simulator and under Verilator. The assertion required the four memory clients' ``busy_o`` to stay low for two cycles after the sample that ended the drain, which the specification does not require. The cache's ``busy_o`` rose again in the clear cycle for a page delivery from the lanes, which needs no memory traffic. The assertion now states the rule of the specification, that the memory port stays idle with nothing pending from the end of the drain to the commit of the completion record, and ``seq_drain_rebusy`` covers a client that is busy again under discard. The test then passed with the same cycle count.

The runs showed three outcomes that the specification leaves open. An abort written while the descriptor fetch is in flight has no effect, and the job completes normally. This was seen in ``abort_points`` and for every abort in ``doorbell_abort`` answered within about 100 cycles of the fetch's address, which is the memory model's read latency. An abort in the drain after a bus error leaves the bus error status. An abort at the first output write aborted the job.

Interface tests
---------------

The interface tests (``iface_*``) check the promises of the interface specification that no earlier test reached, with the expected values from the specification and the model. While they run, a watcher requires at every falling clock edge that ``QACTIVE`` is high while a register access is presented or in progress, while a memory transaction is outstanding and while a doorbelled job has no record. The memory model can fail a single beat of the next burst of a client (``add_beat_error``), which ``iface_beat_errors`` uses on the second and the first beat of a descriptor fetch, the fourth beat of an input read and the second beat of a cache fill.

Two checks were added to every test with them: the master's ``rready`` and ``bready`` stay low in reset and in the two cycles after it, and the counts of a failed job's record are either all zero or the model's, and zero after a descriptor error or a fetch error.

They were first run with the seeds of ``dv/tb/tests.list`` by ``SIM_SCRIPT=tools/sim.sh JOBS=2 dv/run_tests.sh`` on a list of these lines and of the 30 earlier lines that the added checks reach most (``regs``, ``reset_mid``, ``reset_points``, ``abort``, ``abort_points``, ``doorbell_abort``, ``qchan_points``, ``faults``, ``desc_errors``, the eleven ``bus_error`` lines, ``cpl_error``, ``cpl_error_fields``, ``debug_window``, ``grouping_faults``, ``group_abort``, ``group_fill_error``, ``drain_ingest``, ``drain_output``, ``fps_smoke`` and ``dram_selftest``). All 39 passed. Every other line of the list then passed with the added checks in the continuous-integration run of the release. The nine interface tests also passed under Verilator, built with the options of ``dv/coverage/run.py``, which include ``--assert``.

.. list-table:: Interface tests
   :header-rows: 1

   * - test
     - result
     - cycles
   * - ``iface_regs``
     - passed
     - 25,197
   * - ``iface_job_regs``
     - passed
     - 254,210
   * - ``iface_desc_fields``
     - passed
     - 233,760
   * - ``iface_abort_timing``
     - passed
     - 1,399,350
   * - ``iface_debug_races``
     - passed
     - 402,415
   * - ``iface_checkpoint_live``
     - passed
     - 206,357
   * - ``iface_input_release``
     - passed
     - 238,621
   * - ``iface_client_map``
     - passed
     - 272,098
   * - ``iface_beat_errors``
     - passed
     - 83,270

In the sweep of ``iface_abort_timing`` over the end of a job, the last abort that took effect was answered one cycle after the last output write's response, and every later one left the job completed, with the record's address 8 cycles after that response. An aborted job's record followed the abort by about 2,060 cycles, with no request of the job in between. No abort answered before the last beat of the descriptor fetch aborted the job.

Grouping tests and runs
-----------------------

The grouping tests below run in ``make test`` and passed in the continuous-integration run of the release. The grouping runs of ``make perf`` were made on the release RTL.

.. list-table:: Grouping tests
   :header-rows: 1

   * - test
     - result
     - cycles
   * - ``group_one_cube``
     - passed
     - 441,733
   * - ``group_sparse_knn``
     - passed
     - 359,558
   * - ``group_dup_k_above``
     - passed
     - 144,603
   * - ``group_abort``
     - passed
     - 582,397
   * - ``group_fill_error``
     - passed
     - 718,011

In every grouping run the sample list and the group table equal the model's. Cycles are counted from the end of the sampling phase to the completion record, and the phase counters and read counters were within the bounds seen at the ports in every run. The table gives the runs of ``make perf`` on the release 1.1 RTL, in which kNN looks no ring ahead and cuts its rings to the box of the K-th distance. The sampling phase took 7,807,124 cycles on 120,000 points and 1,084,873 on 16,384. On the release 1.0 RTL the four runs took 3,404,636, 8,776,518, 407,728 and 1,163,341 grouping cycles, within 0.1 % of the figures below. Before the third and fourth rounds of timing changes of release 1.0 they took 3,400,495, 8,770,791, 406,884 and 1,159,775 cycles.

.. list-table:: Grouping runs, K = 32, 7/7/3, release 1.1 RTL
   :header-rows: 1

   * - run
     - grouping cycles
     - cycles per query
     - bytes read in grouping (counter and port)
     - goal
   * - ``perf_group_ball_120k``, 120,000 to 30,000, ball query (r² = 9,307, median 32 points)
     - 3,405,896
     - 113.5
     - 50,569,088
     - 9,000,000
   * - ``perf_group_knn_120k``, 120,000 to 30,000, kNN
     - 8,784,122
     - 292.8
     - 60,102,784
     - 9,000,000
   * - ``perf_group_ball_16k``, 16,384 to 4,096, ball query (r² = 93,645, median 32 points)
     - 407,840
     - 99.6
     - 5,202,304
     -
   * - ``perf_group_knn_16k``, 16,384 to 4,096, kNN
     - 1,162,725
     - 283.9
     - 8,175,744
     -

Before the grouping changes the same runs took 3,405,967, 8,663,804, 401,864 and 1,115,248 grouping cycles. With one ring of kNN lookahead, which was tried and left off, kNN grouping of the 120,000-point scene took 15,720,441 cycles and read 121,050,240 bytes, over the goal, while the other three runs changed by less than 3 %. The sampling phase is about 120,000 cycles longer than before the timing changes (7,655,576 cycles), because the registered controls add cycles to every iteration.

Stream tests
------------

The stream tests and the slow-page test were run on the RTL of commit b14bdf4 by ``SIM_SCRIPT=tools/sim.sh JOBS=2 dv/run_tests.sh`` on a list of their lines, together with ``dram_selftest``, ``overlap_stream`` and ``chain_scratch1``, which also passed. The long versions were run the same way from a list of their two lines of ``dv/tb/long.list``. Processor time is that of ``dv/run_tests.sh`` on a machine shared with other runs.

.. list-table:: Stream tests on the RTL of commit b14bdf4
   :header-rows: 1

   * - test
     - result
     - cycles
     - processor time
   * - ``dram_selftest``
     - passed
     - memory model only
     - 1 s
   * - ``stream_modes``
     - passed
     - 392,819
     - 69 s
   * - ``stream_short_between``
     - passed
     - 341,445
     - 59 s
   * - ``slow_pages``
     - passed
     - 734,155
     - 104 s
   * - ``long_stream_modes``
     - passed
     - 2,132,771
     - 272 s
   * - ``long_stream_short_between``
     - passed
     - 1,561,249
     - 207 s

In all four stream runs every record came exactly 1,029 cycles beyond its own sampling, grouping and finish after the previous record, as in ``overlap_stream`` and ``perf_two_frames``, which leaves 3,067 of the 4,096 cycles. In ``stream_short_between`` the third job's first input read came 2,190 cycles after the first record was presented, in the short and the long version alike. A copy of the testbench with the 4,096 cycles cut to 1,000 failed ``stream_modes`` on five of its six records.

.. list-table:: ``slow_pages``, page regions slowed by 300 cycles
   :header-rows: 1

   * - job
     - cycles at the plain latency
     - cycles slowed
     - growth
     - page reads issued with none open (plain run)
     - growth required
   * - FPS, 1,500 fp32 points to 150 samples
     - 68,172
     - 173,371
     - 105,199
     - 151
     - 22,650
   * - kNN, 1,500 int16 points to 150 samples, K = 16
     - 148,491
     - 343,302
     - 194,811
     - 408
     - 61,200

Page cache stress tests
-----------------------

The page cache tests were run on the RTL of commit 703bb22 by ``SIM_SCRIPT=tools/sim.sh JOBS=1 dv/run_tests.sh`` on a list of their lines after ``regs``, which carries the build. Processor time is that of ``build/tests/times.txt`` on a machine shared with other runs at a load average of about 32. The three lines took 59 s together, and 55 s in an earlier run at a load average of 20.

.. list-table:: Page cache stress tests on the RTL of commit 703bb22
   :header-rows: 1

   * - test
     - result
     - cycles
     - processor time
     - write-backs after the last iteration of each job (under a B stall)
   * - ``cachestress_fps``
     - passed
     - 170,953
     - 17.8 s
     - 52 and 51 (47 and 44)
   * - ``cachestress_group``
     - passed
     - 169,389
     - 17.2 s
     - 49 and 54 (45 and 49)
   * - ``cachestress_reset``
     - passed
     - 111,611
     - 24.1 s
     - reset with 5 write-backs and 27 fills open, and with 6 write-backs of the flush open

No write-back was open at any pause, and every distance record in memory equaled the model. In ``cachestress_fps`` 2,085 of 2,228 write-backs were issued with a fill open, and in ``cachestress_group`` 1,995 of 2,121.

Each line failed on a fault planted in a copy of the testbench or the model. A memory model that drops the data of one write-back burst in 300 failed ``cachestress_fps`` at the first pause, with 789 of 1,200 distance records off the model and 61 of 70 samples wrong. A model whose biased distance lacks its bias of one failed the same line at the first pause. A memory model that returns the record 64 bytes further on for one fill burst in 500 failed ``cachestress_group`` by an assertion of the design and then the watchdog. A memory model that is reset only at the start of the run failed ``cachestress_reset`` with write responses for no open burst after the first reset.

Gate-level simulation
---------------------

``make gate`` runs the list ``dv/gate/tests.list`` on the full-size netlist that ``make synth`` writes (``build/synth/default/hfps_top/hfps_top.v``), so it must follow ``make synth``, and it recompiles that netlist on every run. It is not part of continuous integration. The netlist is compiled with the RVT standard-cell models of the ASAP7 platform and the macro models in ``dv/macros``, and the package is taken from the source copy that was synthesized. The cell models run without their timing, so the simulation has zero delay, and every flop, latch and macro output starts unknown. ``dv/gate/run.sh`` writes the file list with every testbench of ``dv/gate``, runs each line and writes ``summary.txt`` with the result, cycles and run time of every test. The file list ``dv/gate/rtl.f`` builds the same testbenches on the RTL, so a line such as ``gate_overlap tb_gate_overlap dv/gate/rtl.f 3`` in a list of ``dv/run_tests.sh`` runs the same test on the RTL.

.. list-table::
   :header-rows: 1

   * - test
     - top
     - checks
   * - ``gate_reset``
     - ``tb_gate_reset``
     - reset from unknown state and a register access in the first cycle in which the register ports are open, described below
   * - ``gate_reset_first_cycle``
     - ``tb_gate_reset``
     - the same with ``+first_cycle``: the first access must also be taken and answered in as many cycles as the same access in steady state
   * - ``gate_reset_early``
     - ``tb_gate_reset``
     - the same with ``+early=1``: the first access is presented a cycle before the first open cycle and must be taken and answered exactly one cycle later than in steady state
   * - ``gate_fps``
     - ``tb_top``
     - FPS on a street scene of 300 fp32 records, 24 samples at 7/7/3, sample list, coordinates and record against the model
   * - ``gate_ball``
     - ``tb_top``
     - ball query with K = 16 on a street scene of 300 int16 records, 24 samples at 7/7/3, group table against the model
   * - ``gate_overlap``
     - ``tb_gate_overlap``
     - two jobs in flight, the later job's build during the earlier job's sampling, records and every output word against the model, described below

``tb_gate_reset`` drives the ports directly. The reset input is unknown at power-up and falls before the first clock edge. The test holds ``rst_ni`` low over a single rising edge, the minimum that the interface specification allows. Outputs are sampled just before each rising edge. From the first edge after the release every control output must be known: ``irq_o``, the Q-Channel outputs, the AXI4-Lite readies and response valids, and the master's valids, ``rready`` and ``bready``. At the first three edges after each release every AXI4-Lite ready must be low, and at the first two every master valid, ``rready`` and ``bready`` as well, with ``irq_o`` low and the Q-Channel in its run state. A read of ``ID`` is presented in the cycle after those three (or ``+early`` cycles before it) and must return the identifier, and ``STATUS`` and ``IRQ_STATUS`` must read zero. A second reset of the same length follows from a known state with ``IRQ_ENABLE`` set. A write presented in the first cycle after it must take effect, and ``IRQ_ENABLE`` must read zero. Removing the reset from a copy of the test makes every output unknown and fails it, so the check cannot pass on an unreset netlist.

``tb_gate_overlap`` starts from unknown values like ``tb_gate_reset``, holds the reset for 10 cycles, and posts two jobs behind one doorbell in a descriptor ring and a completion ring of four slots each. Both use street scenes from the top-level testbench's scene generator.

.. list-table::
   :header-rows: 1

   * - job
     - mode
     - input
     - samples
     - split
   * - earlier
     - kNN, K = 8
     - 300 fp32 records
     - 24
     - 7/7/3
   * - later
     - FPS
     - 240 int16 records
     - 20
     - 8/8/1

The later job's regions are placed so that two pairs of the region rule only meet: its input array starts where the earlier group table ends, and its page distance region ends where the earlier page coordinate region starts. The other pairs lie apart. The rule must therefore let the later job build at once, and the testbench checks the placement against the region table of the interface specification before the doorbell. The memory port is monitored at its handshakes, and every burst is assigned to a job and region by its address. A burst fails the test when it starts outside every region that its client may use, or ends past the 32-byte beat that holds the region's end. The test then checks the following.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - order
     - exactly one record write per job, the earlier in completion slot 0 and the later in slot 1, and the later record presented after the earlier record's write response
   * - build slot
     - the later descriptor is read after the earlier job's last build write has its response
   * - overlap
     - the later job's first input read comes before the earlier record is presented, and its last build write has its response before the earlier job's last sample list write
   * - sample slot
     - the later job's first fill, write-back, readback or output write comes after the earlier record's write response
   * - registers while running
     - ``STATUS``, read every 48 cycles, must never show the region wait (bit 11) and must show both slots busy at least once. With both slots busy in two ``STATUS`` reads around them, ``JOB_TAG`` must name the earlier job and ``BUILD_TAG`` the later one
   * - records
     - tag, status, admitted and dropped counts, samples written and word 7 against the C model. The cycle count of word 6 must lie between the span from the job's first input read to its last output write response and the span from its descriptor read to its record's response
   * - outputs
     - every sample index, sample coordinate and group entry against the C model, with the arrays poisoned before the doorbell, and the word after each output array unchanged
   * - registers at the end
     - ``CRING_PROD`` and ``DRING_CONS`` at 2, ``STATUS`` and ``BUSERR_INFO`` zero, ``JOB_TAG`` and ``BUILD_TAG`` naming the later job, ``ITERATION`` at 19, ``IRQ_STATUS`` bit 0 and ``irq_o`` set until ``CRING_CONS`` is written and clear after it
   * - control outputs
     - known from the third edge after the release

Copies of the testbench were run on the RTL to show that these checks can fail. With the later page distance region moved 4 KiB into the earlier page coordinate region, the later job waited under the region rule and the overlap checks failed. With one sample coordinate or one group entry altered before the check, the comparison with the model failed at that word. With the sample coordinate arrays taken as half their size, the bursts past their end and the changed word after them were reported.

The testbenches refer to no signal inside the design, so the gate build needs no define of its own. Two checks of the RTL runs are absent. The concurrent assertions inside the design are not in the netlist, because synthesis drops them. ``idle_toggle`` selects instances by name, so it is not run on the netlist.

.. list-table:: Results of ``make gate`` on the netlist of the release 1.0 RTL
   :header-rows: 1

   * - test
     - result
     - cycles
     - run time
   * - ``gate_reset``
     - passed
     - 63
     - 7 s
   * - ``gate_reset_first_cycle``
     - passed
     - 63
     - 7 s
   * - ``gate_fps``
     - passed
     - 10,283
     - 421 s
   * - ``gate_ball``
     - passed
     - 13,887
     - 257 s

The table gives the run of ``make gate`` on the netlist of ``make synth`` from the release 1.0 RTL, which holds 647,142 cells. The target took 12 minutes on the eight-core machine while other runs shared it. In the first netlist run, before the final RTL, ``gate_reset_first_cycle`` failed, and the RTL did the same. The AXI4-Lite readies stayed low for three edges after ``rst_ni`` rose, one more than the interface specifies. The register slave was then made to open on a copy of the reset synchronizer's release, so that an access presented in the first cycle after the two-cycle window was taken at once. Since commit 0be61f6 that copy comes from the second stage, because two registers that sample the first stage can resolve apart, and the slave opens one cycle later (below).

.. list-table:: Results of the gate list on a netlist of the release 1.1 RTL before its last timing fixes
   :header-rows: 1

   * - test
     - result
     - cycles
     - run time
   * - ``gate_overlap``
     - passed
     - 22,620
     - 105 s
   * - ``gate_reset``
     - passed
     - 63
     - 12 s
   * - ``gate_reset_first_cycle``
     - passed
     - 63
     - 13 s
   * - ``gate_fps``
     - passed
     - 8,961
     - 342 s
   * - ``gate_ball``
     - passed
     - 10,331
     - 334 s

The netlist was synthesized by ``make synth`` from commit 8bcdfa2 and holds 667,083 cells. ``dv/gate/run.sh`` ran the list in 14.5 minutes on the eight-core machine at a load average of about 30, and ``gate_overlap`` was run again alone after its last change, in the 105 s given. The release 1.1 netlist gave the same events, as below. ``gate_overlap`` also passed on the RTL of commits 8bcdfa2 and 1880214 in 22,620 cycles, and every port event that it prints fell in the same cycle as on the netlist.

.. list-table:: Port events of ``gate_overlap``, in cycles from the start of the simulation
   :header-rows: 1

   * - event
     - earlier job
     - later job
   * - descriptor read
     - 41
     - 2,876
   * - input reads
     - 2,222 to 2,396
     - 5,057 to 5,063
   * - last build write response
     - 2,868
     - 5,550
   * - first fill, readback or output write
     - 3,920
     - 15,568
   * - last sample list write
     - 10,592
     - 22,563
   * - record presented
     - 14,515
     - 22,582
   * - record write response
     - 14,517
     - 22,584
   * - cycle count in record word 6
     - 14,346
     - 19,578

The later job's whole build, from its first input read to its last build write response, lies inside the earlier job's sampling, and its input reads began 9,458 cycles before the earlier record.

.. list-table:: ``make gate`` on the netlist of the release 1.1 RTL
   :header-rows: 1

   * - test
     - result
     - cycles
     - run time
   * - ``gate_reset``
     - passed
     - 63
     - 7 s
   * - ``gate_reset_first_cycle``
     - passed
     - 63
     - 8 s
   * - ``gate_fps``
     - passed
     - 8,961
     - 269 s
   * - ``gate_ball``
     - passed
     - 10,331
     - 302 s
   * - ``gate_overlap``
     - passed
     - 22,620
     - 53 s

The table gives the run of ``make gate`` on the netlist that ``make synth`` wrote from the release 1.1 RTL (that of commit a759f5c). The netlist holds 665,893 cells, 652 of them memory macros, and 160,223 registers. The target took 10.7 minutes on the wall clock and 12.8 minutes of processor time on the eight-core machine while other runs shared it. Every test printed the same lines on the netlist as on the RTL built with ``dv/gate/rtl.f``, so the cycle counts, the checks and the port events of ``gate_overlap`` above are those of the RTL as well.

.. list-table:: ``make gate`` on the netlist of commit 0be61f6
   :header-rows: 1

   * - test
     - result
     - cycles
     - run time
   * - ``gate_reset``
     - passed
     - 65
     - 3 s
   * - ``gate_reset_first_cycle``
     - passed
     - 65
     - 2 s
   * - ``gate_reset_early``
     - passed
     - 65
     - 2 s
   * - ``gate_fps``
     - passed
     - 12,550
     - 160 s
   * - ``gate_ball``
     - passed
     - 13,162
     - 174 s
   * - ``gate_overlap``
     - passed
     - 22,737
     - 40 s

The netlist was written by ``make synth`` from the RTL of commit 0be61f6, in which the register ports take their copy of the reset release from the second synchronizer stage (``implementation.rst``, section Synthesis). It holds 686,072 cells and 163,200 registers. ``make gate`` ran the list with the testbenches of commit f845f52, in which the register slave's readies must stay low for three edges after ``rst_ni`` rises, and ``gate_reset_early`` presents the first access after each reset one cycle before the slave opens and requires it to be taken and answered exactly one cycle later than in steady state. The target took 6.4 minutes on the wall clock, while the load average of the eight-core machine rose from about 0.2 to about 9 with other runs. Every check of the six tests passed. The same lines were then run on the RTL of that commit with ``dv/gate/rtl.f``, and every test printed the same lines as on the netlist, the port events of ``gate_overlap`` included.

``gate_overlap`` gave the cycles of the f487e98 netlist, and its two records counted the same 14,395 and 19,681 cycles. The reset tests take 65 cycles against 63, because each of their two resets now waits one edge more before the first access. ``gate_fps`` and ``gate_ball`` ran other jobs than on f487e98 (8,811 and 13,108 cycles), because the top-level testbench of f845f52 draws a different test seed and start point from the same simulator seed. Run with that testbench, the RTL of f487e98 gave both tests the cycles of the table, so the new counts do not come from the RTL. It failed both on the new reset window alone, because its register slave opens at the second edge after the release.

Continuous integration time
---------------------------

Continuous integration runs ``bash .ci/run``, which installs NumPy and SciPy and then runs ``make ci``: lint, the model cross-check, every test list in the simulator, elaboration, the formal proofs, the mutants and coverage. Every step takes its parallelism from ``nproc``. ``make ci`` prints the wall and processor time of each step as it ends, and ``.ci/run`` prints the totals. The run must take at most 30 minutes on eight cores and at most two hours of processor time, so that a two-core machine stays within 120 minutes.

The following keep the processor time down:

- ``dv/run_tests.sh`` hands every line of its lists to the simulator script at once. The simulator builds each testbench once for all lines of the same file list, top and build options and runs every line from that build, with the seed and plusargs of the line chosen at run time. The 122 lines of ``dv/tb/tests.list`` that run ``tb_top`` thus share two builds, one for the four-state lines and one for ``random_init``, whose random start state is a build option, and the 274 lines of ``make test`` needed 31 builds in the run below. A line with ``+define+`` gets a build of its own in the same way. A test passes as before when its run exits with status 0, prints ``TEST PASSED`` and does not print ``TEST FAILED``, and a failed build fails every line that needs it. The limit of ``TEST_TIMEOUT`` (1,800 s by default) applies to each build and to each run.
- Coverage runs only the tests of ``dv/coverage/coverage.list``, chosen from a run of every line so that they reach every line, branch and cover bin that the whole suite reaches (``coverage.rst``, section Test selection). Every test still runs in the simulator.
- The simulator runs each test with one simulation thread and one build thread, because the tests already run side by side. Its extra build threads took 45 to 65 % more processor time in single runs of ``qchan`` and ``region_top`` with and without them.
- Coverage models are built once for each testbench, file list and define set, without waves and with the testbench sources outside the counted code, and later models take the simulator runtime's objects from the first (``coverage.rst``, section Building and running).
- The tests of two jobs in flight run jobs of a few hundred points, which reach the same phases and placements. Their former sizes run in ``make long``.

The following keep the wall time down: the top-level lines start before the short unit tests, the largest generated files of a coverage model compile first, the formal proof files run side by side, and the mutant equivalence proofs start before the mutant tests.

A run in the simulator keeps its file writes apart from the other runs of its build, where the C side of the testbench cannot read them back. ``idle_toggle`` and ``mix40_overlap`` dump waves and count their toggles from the dump, so the simulator script runs a line whose run wrote a file once more on its own, and only that run counts. Both tests therefore run twice in ``make test``. The processor time of each test in ``build/tests/times.txt`` is sampled once a second. The process that holds a build and forks its runs is counted with the first line that needs it, so ``regs`` carries the top-level build and its forks, while the total that ``dv/run_tests.sh`` prints is exact.

The run below was made in a fresh clone of commit 36ccd72, with the mended reset synchronizer and build slot and the tests added with them, and an empty ``HOME`` (``/usr/bin/time -v bash .ci/run``) on the eight-core machine. A netlist simulation of the gate list on the same machine had ended four minutes before the start. Beside the run, only a few short simulations of the gate tests on the RTL ran, all within half a minute of the test step. The load average, sampled every 30 s, stayed between 2.8 and 11.3 from lint to the mutants and between 1.3 and 7.8 during coverage, so the machine was nearly idle apart from the run itself.

.. list-table:: ``bash .ci/run`` on commit 36ccd72
   :header-rows: 1

   * - step
     - wall
     - processor time
     - result
   * - ``make lint``
     - 19 s
     - 19 s
     - passed
   * - ``make test``
     - 336 s
     - 2,423 s
     - 274 passed
   * - ``make elab``
     - 1 s
     - 1 s
     - passed
   * - ``make formal``
     - 90 s
     - 290 s
     - 43 passed
   * - ``make mutants``
     - 78 s
     - 158 s
     - 29 killed, 3 proved equivalent, 2 waived
   * - ``make coverage``
     - 915 s
     - 3,763 s
     - passed, 38 tests, 99.8 % of lines, 99.2 % of branches, 92 of 93 cover points
   * - ``bash .ci/run`` in all
     - 1,443 s (24 minutes 3 seconds)
     - 6,662 s (111 minutes)
     -

The whole run took 24 minutes 3 seconds on eight cores and 111 minutes of processor time, the package install included, and every step passed, so it met both limits. The release 1.1.1 run took 46 minutes and 162 minutes and missed both (``known_issues.txt``, line ci-time), and release 1.1 took 38 minutes and 199 minutes. The RTL and the test lists changed little in between (two RTL files and four new test lines). The test step of the release 1.1.1 run shared the machine with layout and simulation runs at a load average of 20 to 30, but its later steps ran on a nearly idle machine and still took more processor time than here (662 s for the formal proofs and 4,683 s for coverage), so the load does not explain the whole difference, and the rest was not investigated. The limits have thus been met in one run, on a nearly idle machine. The coverage step's model builds took 26.5 minutes of processor time and its tests 36.2 minutes.

The shared builds were measured on six top-level lines (``regs``, ``fps_smoke``, ``bus_error_desc``, ``cpl_error``, ``desc_errors`` and ``qchan``), run by the runner and simulator script of commit b14bdf4 and by those of commit ccaa6de side by side with ``JOBS=2`` each. The machine was shared with other runs at a load average of 58 to 64 on eight cores, so the wall times are not those of a quiet machine. The processor time is the total of each ``dv/run_tests.sh`` run, taken by ``time``.

.. list-table::
   :header-rows: 1

   * - runner
     - wall
     - processor time
     - result
   * - one build for each line (b14bdf4)
     - 1,201 s
     - 227 s
     - 6 passed
   * - one build for the six lines (ccaa6de)
     - 1,015 s
     - 185 s
     - 6 passed

The shared build saves 18 % of the processor time of these lines. Even a list of one line, built and run in this way, costs less than the same line as a single run of the simulator. ``fps_street_773_fp32`` took 41.7 s and 52.5 s of processor time as a single run of the simulator and 25.6 s and 39.3 s as the only line of such a list, measured twice in turn at load averages of 36 to 50, while ``regs`` took 7.7 s in a list of two lines, 5.8 s of it for the build.

The coverage step builds its top-level model once, and that build is the largest single cost of the run. In the run above it took 1,177 s of processor time, of which Verilator took 113 s to write the model (121 s on the wall clock). It wrote 193.5 MB of C++ in 111 files. The largest, of 71 MB, holds one coroutine of 932,915 lines from the initial code of ``dv/tb/tb_top.sv``, into which Verilator inlines the test tasks of the testbench. Verilator cannot keep these tasks apart with ``-fno-inline-funcs``, because they use variables of the testbench module (error IMPURE). That file is compiled without optimization already. A split of the top-level dispatch into one process per test in the Verilator model was written and built in part for release 1.1.1, and was left out because no test had run on it.

Known issues and limits
-----------------------

- Page overflow (status 5) cannot be produced at the ports. Every page but a cube's tail is full, so pages never exceed cubes + (N - cubes)/16, which is at most 15,872 with 8,192 cubes and 131,072 points, and cube overflow always comes first. Only the builder's unit test ``build_page_limit``, which feeds more points than a job may hold, produces it.
- A kNN query whose job has fewer admitted points than K walks every ring of the grid, as the stop rule states. A job of 23 points with K = 52 at 8/6/3 took 292,800 cycles.
- The idle toggle check excludes the instances whose names contain ``u_regs`` and ``u_pwr``, the names under which the dump shows the register block and the power manager. A renamed instance changes the check.
- A release of ``rst_ni`` inside the capture window of a clock edge shows in simulation only the outcomes in which the reset is seen high at that edge or at the next, because the simulator has zero delay. A synchronizer stage that resolves late, or two copies of it that resolve apart, are not simulated (``known_issues.txt``, line reset-metastability).
- The first clock edge of every reset is not checked for quiet ports. From a random start state a flop whose reset saw no falling edge keeps its random value until that edge in simulation, although the silicon would be reset by the level.
- An abort in the exact cycle of the completion commit, and a doorbell in the exact cycle in which the synchronized quiescence request falls, cannot be aimed at from the ports. The tests sweep the timing around both and check the documented outcomes (one record, and a fetch only after the request is withdrawn).
- In the checkpoint check, coordinates and D are read from the paused page regions in memory, which the specification allows, and D is read through the debug window for 64 random slots only.
- Distance evaluations are taken from the block's counter, because the ports do not show them.
- The rings a kNN or ball query walks are the test's own count from the model, with the stop rule taken as the K-th distance falling below the distance to the nearest unvisited cube. The ports show neither the rings walked nor whether a query was queued again, so the ``qpress_*`` tests can only make the case likely.
- The ports do not show how many grouping queries are in flight. The grouping tests give each job 32 to 200 samples and throttle the memory, so that several queries can be open, but they cannot show that four were.
- The grouping runs bound each phase by ``STATUS`` reads 32 cycles apart. A cycle counter that is wrong by less than about 40 cycles, or a read counter that puts a beat in the wrong phase when the beat arrives within that window of a phase change, therefore passes.
- The port monitor fails a job that starts when the region rule should hold it, but not a job that waits when it need not. A needless wait is caught only where a test expects the overlap.
- When the earlier record's write response comes between the next descriptor's fetch and the block's region check, the monitor accepts either outcome for the next job.
- The region-rule tests read ``STATUS`` every 8 to 20 cycles, so they would miss a region wait shorter than that.
- A job whose outputs a later job may write over is checked against a copy of them taken at its record's write response, and the order of the records is checked by their tags.
- The tests of two jobs in flight were run only in the default configuration.
- The slot tests hold back write responses after each record (section Two jobs in flight), so their records never follow each other at the natural spacing. The interrupt is masked in these tests, and the counters of a job that restarted after a record write error are only checked to be no more than the port saw.
- Whether a build is still running at a fault or a pause in the slot tests depends on the job sizes they choose.
- The rewritten ``tb_seq`` still kills mutant row 10 only through an assertion inside the sequencer (``mutants.rst``). The limits of the sequencer proofs are given in ``formal.rst``, section What is left out.
