Haslemere-FPS design
====================

Haslemere-FPS is built from twelve units that pass records to each other as valid and ready streams, with one memory port for all traffic. What is visible at the block's ports and registers is specified in the interface specification (``doc/interface.rst``). The algorithm follows "NS-FPS: Accelerating Farthest Point Sampling via Neighbor Search in Large-Scale Point Clouds" (sections IV and V), carried out in exact integer arithmetic.

Every size is derived from the configuration struct ``cfg_t`` in ``hfps_pkg``. The package selects ``CFG_DEFAULT`` (131,072 points) unless ``HFPS_CFG_16K`` is defined, in which case the tables are sized for 16,384 points. Records that cross a unit boundary are packed structs of the package, and each unit takes them as type parameters.

Conventions
-----------

All units run on one clock. Each unit other than ``hfps_regs`` and ``hfps_pwr`` runs on its own gated copy, enabled by ``hfps_pwr`` while the unit's ``busy_o`` is high or a valid, clear or discard signal is present at its inputs. A unit must therefore keep ``busy_o`` high whenever it holds work in flight, including data waiting at an output whose ready is low.

Streams use valid and ready. A producer holds its payload stable while valid is high and ready is low, and never withdraws valid before the handshake. Pulses (``done``, ``retire``, ``qdone`` and the like) are single-cycle and carry no ready, so their consumer must take them in any cycle.

``clear_i`` is a one-cycle pulse from ``hfps_seq``, from the build slot's controller for ``hfps_build`` and from the sample slot's for the sampling units, when a job enters the slot and at the end of the slot's drain. It empties every queue, selector and change FIFO and returns the unit to idle. A unit whose clear takes more than one cycle (occupancy bitmap, hierarchy, cache tags, selectors) raises ``clear_busy_o`` in the cycle after the pulse and holds it until the clear is complete.

``discard_i`` is a level, raised by ``hfps_seq`` when a fatal cause of the unit's slot is seen and held until that slot's drain has finished. While it is high a unit starts no new memory request, query or page request, keeps every input ready and drops what arrives. A request already presented to the memory port stays until it is taken, and a write burst whose address the port has accepted is completed with all its data beats. A unit may take ``discard_i`` into a register first, as long as it obeys it from the second cycle on. Under discard the ``busy_o`` of every memory client (``hfps_ingest``, ``hfps_build``, ``hfps_pcache``, ``hfps_out``) is high while the client presents a request, owes a data beat or waits for a read beat or write response, and falls once none of these is left. Work that would need a new request (a write-back whose address was never presented, for example) does not hold it high, because the clear removes that work.

The control outputs of ``hfps_seq`` (the clears, discards and error clears of both slots, the bank selects, the phases, ``status``, ``job_ready``, the cache's ``flush`` and ``drop``) and its commands come from registers. A receiving unit that decodes one of them further should register the result before it reaches wide logic.

Memory read data are 32-byte beats. Byte ``b`` of a beat is bits ``8b+7:8b``, and a beat at address ``A`` holds the bytes ``A`` to ``A+31``.

Two jobs in flight
------------------

From release 1.1 a job passes through two slots. The build slot holds it from the cycle ``hfps_seq`` takes its descriptor until it enters the sample slot, and the sample slot from then until its completion record's write response. The build slot clears the occupancy bitmap of its bank, runs the build and waits for every build write's response. A job enters the sample slot once its build fence is met, the sample slot is empty and the queue is not halted. The sample slot clears the sampling state (hierarchy, change FIFOs, cache tags, selectors, cube and lane queues) and then samples, groups and finishes as in release 1.0. At most two jobs are in flight, and records stay in descriptor order because jobs enter the sample slot in that order.

The five build tables have two banks. A job builds into the bank that the other job in flight does not hold, which is the bank after the one the previous job took, and holds it until its record's response. The builder reads and writes the build bank (``bld_bank``). ``hfps_cube`` and the debug window read the sample bank (``smp_bank``), the bank of the job in the sample slot or of the last job that was there. Both selects are registers of ``hfps_seq`` that change only while the unit that reads through them is idle.

Each slot has its own clear, discard, error clear and drain. A fault ends only the job of its slot, and the units that serve a slot see only that slot's controls.

.. list-table:: Slot controls
   :header-rows: 1

   * - signal
     - slot
     - units
   * - ``bld_clear``
     - build
     - ``hfps_build`` (bitmap clear of the build bank and builder reset), at a job's start and after a build-slot drain
   * - ``bld_discard``
     - build
     - ``hfps_build``, the build context of ``hfps_ingest``
   * - ``bld_err_clear``
     - build
     - ``hfps_mport`` build-slot error capture, at a job's start
   * - ``smp_clear``
     - sample
     - ``hfps_cube``, ``hfps_pcache``, ``hfps_dist``, ``hfps_max``, ``hfps_topk``, at a job's entry to the sample slot and after a sample-slot drain
   * - ``smp_discard``
     - sample
     - ``hfps_cube``, ``hfps_pcache``, ``hfps_dist``, ``hfps_max``, ``hfps_topk``, ``hfps_out``, the readback context of ``hfps_ingest``
   * - ``smp_err_clear``
     - sample
     - ``hfps_mport`` sample-slot error capture, at a job's entry to the sample slot

The memory clients belong to a slot by port. The build slot owns the input read of ``hfps_ingest`` (client 1) and the build writes (client 2). The sample slot owns the readback of ``hfps_ingest`` (client 6), the cache fills and write-backs (clients 3 and 4) and the output writes (client 5). Descriptor fetches and debug reads (client 0) belong to neither, and their errors reach only ``hfps_regs``.

.. list-table:: Memory port per slot
   :header-rows: 1

   * - signal
     - rule
   * - ``bld_bus_err_o``, ``smp_bus_err_o``
     - the first SLVERR or DECERR of the slot's clients since the slot's error clear, with client, response and burst address, timed as ``bus_err_o`` of release 1.0
   * - ``bld_idle_o``, ``smp_idle_o``
     - no request of the slot's clients in a request slice or outstanding, and no error of the slot on its way to capture
   * - ``rd_beat_bld_o``, ``rd_beat_smp_o``, ``wr_bytes_bld_o``, ``wr_bytes_smp_o``
     - the counting outputs of release 1.0 split by slot. Client 0 counts in neither
   * - ``smp_active_i``
     - high while the sample slot holds a job. From the next cycle on, the sample slot's ports win every read and write arbitration over the build slot's ports and the descriptor port, and the input read of ``hfps_ingest`` holds at most 4 read bursts outstanding. The cycle of delay costs nothing, because the sample slot opens with its clear and requests nothing in that cycle

``hfps_ingest`` has two contexts, build (``cmd``, ``rd_req``, ``pt``) and readback (``rbk_cmd``, ``rbk_rd_req``, ``ctr``), each with its own request generator, record decoder and output buffer. A context requests a burst only when its buffer has room for every record of the burst, so a stalled consumer never holds read data on the bus and neither context stalls the other. ``done_o`` and the three counts belong to the build context. ``bld_busy_o`` and ``rbk_busy_o`` follow the rule of ``busy_o`` in release 1.0 for their own context, and ``busy_o`` is their OR.

``hfps_seq`` keeps a build-slot controller (``hfps_seq_bslot``) and a sample-slot controller (the state machine of release 1.0 without the build states). The job context (``job_ctx_t``: the decoded job, bank, fault status, admitted and drop counts, start point, and the build slot's first bus error) moves from one to the other in the handoff cycle. A job whose descriptor failed, or that failed in the build slot, enters the sample slot with its status and goes straight to its record. A job held by the region rule (``serial`` set in ``job_t``) waits in the build slot, with no request issued, until the sample slot is empty, which is when the earlier job's record has its response. It starts then.

.. list-table:: Sequencer outputs for the other units
   :header-rows: 1

   * - signal
     - meaning
   * - ``status_o``
     - ``seq_status_t`` for ``hfps_regs``: a started job in flight, paused, phase of the oldest started job, build slot busy, region wait, build slot phase, sample slot busy, ``JOB_TAG``, ``BUILD_TAG``, and the page distance region of the sample slot's job for the debug window
   * - ``bld_start_o``
     - one-cycle pulse when a job starts in the build slot, also when it starts again after a halt
   * - ``handoff_o``
     - one-cycle pulse when a job enters the sample slot
   * - ``bld_phase_o``, ``smp_phase_o``
     - phase of each slot (``phase_e``). The build slot reports idle, clear, build, wait and drain; the sample slot idle, build (its clear), sample, group, finish and drain
   * - ``cpl_buserr_o``
     - the job's first bus error before its record (the build slot's capture, otherwise the sample slot's), valid with ``cpl_valid_o`` and held until ``cpl_done_i``. Its address bits 31:0 are also word 7 of the record for the bus error status

``hfps_pwr`` keeps three sets of the 16 counters. The build set is cleared by ``bld_start`` and counts the build slot's events by ``bld_phase``. ``handoff`` copies it into the sample set, which then counts the sample slot's events by ``smp_phase``. ``cpl_done`` copies the sample set, including the step in flight, into the visible set that ``hfps_regs`` reads. The Q-Channel denies and ``QACTIVE`` stays high while either slot holds a job.

``hfps_regs`` fetches a descriptor only while the build slot is empty and the completion ring has a free slot for the new job and for the job in the sample slot. The descriptor check then compares the new job's input array and page regions with the page regions and output arrays of the job in the sample slot, one of the fifteen pairs per cycle, and sets ``serial`` on any overlap. It also gives the descriptor error status to a descriptor any of whose six regions passes the top of the 40-bit address space. ``halted`` goes to ``hfps_seq``. On ``cpl_done`` the bus error registers take ``cpl_buserr`` (or the record's own write error, from ``cpl_resp``, when no error came before) unless the job failed its fetch or its check.

On a completion record write error ``hfps_seq`` discards and drains a job that is building in the build slot and starts it again from its descriptor when the queue resumes. A job held by the region rule, or one that has finished its build or failed, waits. No job enters the sample slot while the queue is halted.

Memory port (hfps_mport)
------------------------

The memory port serves four read ports (descriptor fetch and debug, ingest, cache fill, readback) and three write ports (build, cache write-back, output). The AXI ID of a burst is the port's client code (``client_e``) in the upper bits and the port's local ID in the lower ``lid_bits``.

.. list-table::
   :header-rows: 1

   * - signal
     - rule
   * - ``rd_req``
     - byte address (32-byte aligned), ``len`` is beats minus one (at most 15), local ID. A request never crosses a 4 KiB boundary.
   * - ``rd_rsp``
     - one payload shared by every port, ``rd_rsp_valid`` is one-hot. Beats of one port and local ID arrive in request order. Beats of different local IDs may interleave. Every beat carries its response code, including beats after an error.
   * - ``wr_req``, ``wr_dat``
     - a port presents the burst address and then exactly ``len + 1`` data beats, ``last`` on the final one. The port's data slice can take up to two beats ahead of their address, and they wait there until the write data order reaches their burst.
   * - ``wr_rsp``
     - one payload shared by every port, ``wr_rsp_valid`` is one-hot, always taken.
   * - ``wr_pending_o``
     - per port, high while a request of the port waits in its slice or a burst of the port has no write response.
   * - ``rd_pending_o``
     - high while a read request waits in a slice or any read burst has not returned its last beat.
   * - ``idle_o``
     - high when no request waits in a request slice, no read or write burst is outstanding and no error response is on its way to capture.
   * - ``bld_bus_err_o``, ``smp_bus_err_o``
     - the first SLVERR or DECERR of the slot's clients since the slot's error clear (``bld_err_clear_i``, ``smp_err_clear_i``), with client code, response and burst address.

The slot of each port, the per-slot idle and counting outputs and the effect of ``smp_active_i`` are listed under "Two jobs in flight".

Every client port takes its requests into a request slice of its own, a two-entry skid buffer whose ready is a register. ``rd_req_ready_o`` and ``wr_req_ready_o`` are therefore high exactly while the port's slice holds fewer than two requests, and they never depend on another port or on the bus in the same cycle. The write data of each port pass through a data slice of the same kind, which drives ``wr_dat_ready_o``. A request reaches the arbiter from the slice in the cycle after its client's handshake, so every request gains one cycle on its way to the bus. A port that presents a request in every cycle still has one taken in every cycle while the bus keeps up. The slices, and the R channel's skid buffer that drives ``m_rready_o``, hold their ready low in the first cycle after reset. ``busy_o`` is high in that cycle, so the unit's clock runs for one edge after reset and every ready is high before the clock first stops. The latency of a request through the port therefore does not depend on earlier traffic or on whether the unit's clock was stopped, and a request presented to an idle port is taken at the first edge. The idle and pending outputs are decoded from registers alone, because each slot's flag for an error on its way to capture is loaded a cycle ahead, from the beat leaving the R skid buffer and the response taken from the bus.

At most 32 read bursts and 64 write bursts are outstanding. Write data follow the order of the write addresses across all ports, as AXI4 requires, so a port whose data arrive slowly holds up the others' data, and at most 8 accepted bursts may wait for their data before new write addresses stall. A burst's data may reach the bus before its address. The port generates ``WLAST`` from the burst length and asserts that the client's ``last`` agrees.

Each direction has one round-robin pointer, which moves past every granted port. The arbiters decide from the slice outputs, so a port requests while its slice holds a request. While ``smp_active_i`` is low every requesting port takes part. While it is high and a sample-slot port requests, only the sample-slot ports take part, so the round robin holds within the sample slot's ports and the other ports wait until none of them requests. The ingest port's read bursts are counted from the cycle the arbiter takes them from the slice to the delivery of the last beat. While ``smp_active_i`` is high the port is left out of the read arbitration whenever it already has 4 bursts outstanding. Both rules act on registers loaded from ``smp_active_i`` and from the count, so they take effect one cycle after ``smp_active_i`` rises and the arbiters see only one AND and one select more than in release 1.0. A port that holds more than 4 bursts when ``smp_active_i`` rises keeps them, and it gets no new one until it is below 4. ``busy_o`` is high while ``smp_active_i`` differs from its register, because the gated clock must load a change even when no port requests.

The counting outputs (``rd_beat_bld_o``, ``rd_beat_smp_o``, ``wr_bytes_bld_o``, ``wr_bytes_smp_o``) follow the handshake they count by one cycle. A read beat is counted by the client code of its ID and a write beat by the port that the write data order names. ``rd_pending_o`` falls in the cycle after the last beat is delivered and ``wr_pending_o`` in the cycle after the write response.

Each slot has its own error capture, which takes only its slot's client codes. The first error is chosen in the cycle its response is taken from the bus, because a read beat may wait in the skid buffer while its client holds ready low, and a later write response can reach its client first. Its burst address is looked up when it retires, and the slot's error output becomes valid two to three cycles after the failing response reaches the client. An error taken from the bus in the cycle of the slot's clear is kept as the new first error, and of a read and a write error of one slot taken in the same cycle the read is kept. A beat or response belongs to one slot, so it carries a single first-error flag for both captures.

A request counts for ``idle_o``, ``bld_idle_o``, ``smp_idle_o``, ``rd_pending_o`` and ``wr_pending_o`` from the cycle after its client's handshake, while it waits in its slice, until its last read beat is delivered or its write response is passed on. The client's own ``busy_o`` covers the handshake cycle, in which the client still presents the request. A slot's clear or discard never removes a request from a slice, so the slot's drain waits until the arbiter has taken it and its burst has completed. A response whose ID names no client is dropped so that the bus keeps moving, and an assertion reports it.

``hfps_mport`` holds the slices, the request stages, the outstanding counts and the response routing of both directions, and connects these modules:

.. list-table:: Memory port modules
   :header-rows: 1

   * - module
     - contents
   * - ``hfps_mport_arb``
     - round-robin choice among the ports of one direction
   * - ``hfps_mport_skid``
     - two-entry skid buffer with a registered ready, used as the request and data slice of every client port and on the AR, AW, W and R channels
   * - ``hfps_mport_track``
     - outstanding bursts with their IDs and addresses, chained per ID, which give the address of an error
   * - ``hfps_mport_data``
     - write data order, selection of the client's beats, ``WLAST`` and the byte count of each port
   * - ``hfps_mport_error``
     - choice of the first error among the clients of one slot, stale flags after a clear and the slot's error output
   * - ``hfps_mport_slot``
     - sample-slot priority, the ingest cap, read bursts per port, per-slot idle and counting outputs

A write response is taken from the bus into two sets of registers. One feeds the write tracker and the error captures, and the other, decoded by port as it is taken, drives ``wr_rsp_valid_o`` and ``wr_rsp_o``, so the clients' response matches do not share the load of the tracker's compares. The head of the write data order is a register beside its queue, with its port decoded, and a burst whose address finds the order empty goes straight into it. The order holds eight bursts as before. Each skid buffer writes its spare in every cycle that the spare is empty, from a copy of its ready register.

Ingest (hfps_ingest)
--------------------

The unit has two contexts that share only the read data payload ``rd_rsp_i``. The build context takes ``cmd`` and reads the input array on its own port (``rd_req``, client 1) for ``pt``. The readback context takes ``rbk_cmd`` and reads the sample coordinates back for grouping on the readback port (``rbk_rd_req``, client 6) for ``ctr``. Each context has its own request generator and beat buffer (``hfps_ingest_fetch``), record decoder and output queue of 8 points. ``done_o`` and the three counts belong to the build context, and the ``readback`` bit of the command is not used.

A command names the input array, the record count N, the format, the scale exponent s and the origin. Records are read in bursts of up to 16 beats, with enough outstanding bursts to keep one beat per cycle. A context requests a burst only when its beat buffer has room for every beat of it (128 beats in the build context, 64 in the readback context), so read data never wait on the bus for a consumer and a stalled ``ctr`` cannot slow ``pt``.

The room is kept as a beat credit, which a burst takes when its request loads and a beat read from the buffer returns in the following cycle, from the registered read. A sized burst therefore waits at most one cycle after the buffer has room for all of its beats. The buffer count takes each read a cycle late in the same way. A record is issued only while the conversion pipeline and the output queue together hold fewer than 8 records, and this room is a register loaded with the next cycle's count. These registers keep the output queue and the record issue off the credit, the count and the buffer read.

An fp32 coordinate v becomes ``q = round(v * 2^s) - o``, rounded to the nearest integer with ties to even, computed exactly. An int16 coordinate becomes ``q = v - o``. The intensity field is ignored. A record with a NaN or infinite coordinate is a NaN drop. Any other record with x or y outside ``[0, 2^15)`` or z outside ``[0, 2^11)`` is a crop drop. A record's index is its position in the array, dropped records included.

The readback context decodes int16 records at scale 0 only, in two stages, and an assertion checks the format and scale of its command. It drops a record outside the coordinate range without counting it. It has no ``done``, because ``hfps_seq`` counts the points it takes from ``ctr``.

Admitted points leave on ``pt`` at up to one per cycle. ``done_o`` pulses once the last point of the build command has been taken downstream, and the three counts are valid from then until the next command.

``cmd_ready_o`` and ``rbk_cmd_ready_o`` are registers. Each rises in the cycle after its context has fallen idle (no command running, no request or beat owed and, for the build context, no ``done`` pending) and falls with the command that it takes. When the unit's clock has stopped, the command's valid wakes it and the ready follows one cycle later. Under discard each is high from the second cycle on.

Each context obeys its own discard (``bld_discard_i``, ``rbk_discard_i``). Under discard no new burst is sized or requested, and a request already presented is held until the memory port takes it. ``bld_busy_o`` and ``rbk_busy_o`` are high while their context runs, while it presents a request, while a requested beat has yet to arrive and while a point waits at its output, and ``busy_o`` is their OR. Once a context's busy is low under its discard, no read of it is presented or owed, and an assertion checks that none follows in the next cycle.

The discard returns a context's state register to idle at its first edge, and the request generator and record decoder of the context take their running condition from that register alone, which keeps the discard off the beat credit. In the first cycle of a discard they may still read the beat buffer and issue a record, and the discard clears both at the same edge. The request register does not load in that cycle, so the ports behave as if the discard were obeyed at once. The index of the command's last record is registered with the command.

Build (hfps_build)
------------------

The builder takes a command (split, start index, the two page regions) and then the admitted points, one per cycle, until ``in_done_i``. Its pipeline has the four stages of the architecture (Morton code, occupancy read, page-table read, allocation and write) in six clock stages, because each SRAM output is registered before it addresses another SRAM: the occupancy read is followed by a stage that registers the bitmap word and pointer, and the page-table read by a stage that registers the entry. Every later stage forwards what a younger point could read stale (bitmap word, cube existence, page-table index, page-table entry with its running box), and the forwarding compares are made one cycle early so that a stage only selects a registered result. A new cube costs one input bubble, which frees the occupancy pointer table's single port. The split is decoded into the Morton selects in the two cycles after the command is accepted, so the first point is taken no earlier than the second cycle after the command.

The cube coordinate of an axis is the coordinate shifted right by the axis width minus its split (``cx = x >> (15 - sx)``, ``cz = z >> (11 - sz)``). The Morton code takes bits from rounds 0 to 7 in turn; within a round it takes bit ``i`` of cx, then of cy, then of cz, each only while ``i`` is below that axis's split. Bit ``c`` of the code is occupancy bitmap word ``c >> 6``, bit ``c & 63``.

The page table entry holds the head page, the tail page, the tail fill (1 to 16) and the box of the tail page. The box of a page holds, per axis, the smallest and largest in-cube offset of its points, each shifted right by ``max(0, w - s - 8)`` where ``w`` is the axis width and ``s`` its split. A box entry ``(lo, hi)`` with shift ``h`` covers offsets ``lo << h`` to ``((hi + 1) << h) - 1``.

Each point is written to its slot of the page coordinate record, and each new page's distance record is written with all ones. ``done_o`` pulses when every point has been processed and every write has been issued. ``fault_o`` rises as soon as the 8,193rd cube or the 16,385th page is seen, with ``status_o`` naming which. ``start_found_o`` and ``start_o`` give the start point of the current command once ``done_o`` has pulsed. Both are reset when a command is accepted, and ``start_o`` stays zero for a job whose start point never arrives.

Under discard no new write address is issued and beats whose address has not gone out are dropped. An address already presented is held until the memory port takes it, and every data beat of a burst whose address was taken is still sent. ``busy_o`` is high while a job runs, while an address or a data beat is pending, while a write response is owed, and while the tables are being cleared or serve a debug read. Once it is low under discard, no write address or data beat is pending, and an assertion checks that none follows in the next cycle.

The five tables are read by ``hfps_cube`` through ports with one cycle of latency: data appear in the cycle after the read enable and are valid for that cycle only. Debug reads are served one response per request, and a cube port read of the same table in the same cycle goes first.

Each table has one set of RAM instances per bank. The pipeline and the bitmap clear use the bank named by ``bld_bank_i``, and the cube ports and debug reads use the bank named by ``smp_bank_i``, so the cube ports can read one job's tables while the next job clears and builds the other bank. ``clear_i`` clears the bitmap of the build bank only (2,048 cycles, 256 in the 16K configuration). Both selects are registered on entry and the read data of each side are chosen by the registered select. A select must therefore be stable from the cycle before the reads or the clear that use it, and ``bld_bank_i`` from the clear pulse until ``done_o``. Assertions check that no cube port or debug read names the build bank while a build or clear runs. When both selects name one bank, a debug read waits until the build and the clear are over, and the cube ports must stay idle, as in release 1.0.

Cube enumeration (hfps_cube)
----------------------------

A query carries the tag, mode, center point, bound D and K. In FPS and ball mode every occupied cube whose minimum squared distance ``m`` to the center satisfies ``m < D`` is visited, and within it every page whose box gives ``m < D``. The minimum squared distance to a box is the sum over the axes of the squared gap between the center coordinate and the box's coordinate range, zero where the center lies within it.

Each visited page is requested once with its filled-slot mask (all sixteen for a page that is not the tail of its cube, the low ``fill`` slots for the tail). After the last request of a query has been taken, ``qdone`` pulses with the tag and the number of requests. The next query may be accepted while earlier queries' pages are still in flight.

Tags in flight are distinct, and a tag is used again only after its ``qdone`` and, in grouping, after its row has left the selector. The split input stays stable for the whole job. The unit decodes it in every cycle in which its clock runs, and an assertion checks that it does not change while a query is in flight. Clear and discard reach the unit's queues one cycle after they arrive, and in that cycle the unit accepts no query and issues no page request or ``qdone``, so it looks cleared from outside while ``busy_o`` stays high for the extra cycle. The first page request of a query follows the query handshake by about 14 cycles, and pages of a neighbouring cube by about 30.

``qry_ready_o`` is a register, loaded with the room of the job and center queues in the next cycle. It is low in the cycle after ``clear_i`` and high from the second cycle of a discard. A query must not be offered in the cycle of ``clear_i`` outside a discard, because the register cannot see the clear in its own cycle, and an assertion checks this. The request and retire counts of a tag are cleared from the query stage, one cycle after the accept. The bit scan's credit for the cube queue is a register as well, so the queue counts reach neither the scanner's ready nor the block queue. The scan also registers with each word whether it holds a single bit, so its ready to the block queue comes from registers.

Most paths to the table and cache ports start at registers that carry little other load. The block stepper registers with each block number whether each axis lies inside the previous rings, so ``occ_re_o`` selects among prepared flags, and the block test hands its valid out in three copies (stepper, item register, table port). The walk registers its lookup credit from the next count of cubes in flight, and it keeps a copy of its read valid for ``busy_o`` and two copies of the page queue's non-empty flag, one for the page mux and one for the valid, tag and marker. The center cube's valid toward the lookup is also a register of its own. A Morton code is an AND-OR of the cube bits with one-hot positions, and only the code bits that an axis bit can reach are formed. These copies carry the keep attribute, because synthesis would otherwise merge them with the registers they copy.

The job queue (``JOB_DEPTH``, eight entries) holds the first job of each query and the ring jobs of kNN queries. A query's job enters it from the query stage, a cycle after the accept, and a ring job is pushed only in a cycle without a job from the query stage. The ring push decides from registers alone, so the query input never reaches the queue. While ``qry_ready_o`` is high the push needs room for two jobs, because a query taken in the same cycle adds its own job a cycle later. The room count behind ``qry_ready_o`` therefore steps by the accept and the ring push separately. An accept and a ring push in the same cycle put the ring job in the queue ahead of the new query's job.

The next-page table addresses its own next read, so the chain walk takes one hop per cycle. When every page of a cube passes the box test and ``req_ready`` stays high, the pages of the cube are requested on consecutive cycles, and a cube of 76 pages takes 76 cycles from its first request to its last.

A page request is held with its contents until the cache takes it, with two exceptions. No request is presented while ``discard_i`` is high, so a held request is withdrawn in the cycle in which discard arrives. The cache is ready in that cycle and drops what arrives, so the request counts as taken and leaves the walk. A clear withdraws a held request in the cycle after ``clear_i``. The cache takes no request in that cycle, and it drops a request taken in the cycle of ``clear_i`` when its own clear lands at the end of the next cycle.

In kNN mode the cubes are visited in rings of growing Chebyshev distance around the center cube. After a ring's pages have retired, enumeration stops when the selector of the tag holds K entries and its K-th distance is strictly below the smallest squared distance from the center to any cube outside the visited rings, or when the rings cover the grid. The test of ring r is made once the tag has counted as many retires as it had page requests when the marker of ring r left the walk, then K + 5 cycles later so that the selector has settled, or at once if the ring requested no page. The end count of the ring under test and the number of marked rings not yet tested are registers, loaded in the cycle before they are needed, so the retire test reads neither the ring slots nor the ring counters. Pages retire out of order, so a counted retire may belong to the next ring. This only changes which K entries the selector holds at the test, and the K-th distance of any K candidates is no smaller than the final one, so a stop never drops a neighbor.

Grouping rate
~~~~~~~~~~~~~

Grouping keeps four queries in flight, one per tag (``Queries``). Every stage of the unit carries the tag, so while one query waits for its ring to retire, the jobs of the other three pass through the block stepper, the bit scan, the walk, the cache and the lanes. Two measures keep a kNN query from holding the walk behind its own ring latency:

- A tag may enumerate rings ahead of its stop test (``RingLookahead``, 0 in the shipped design). With a lookahead of one, ring r + 1 is queued as soon as ring r has been queued, and ring r + 2 only after the test of ring r has failed. When the test of ring r stops the query, ring r + 1 has already been requested and its candidates enter the selector, which cannot change the row because all of them lie beyond the K-th distance.
- Once the tag has a published K-th distance d, a ring's box is cut to the box of a ball of bound d + 1, whose half-width is computed like a ball query's. Every cube cut away fails the cube test anyway, so the pages requested are the same, but the stepper no longer walks the blocks of a ring that lie far outside the neighbors. This matters most on flat cubes (the 6/6/5 split has cubes of 512 by 512 by 64), where the ring that settles the z distance spans tens of metres in x and y. The half-width follows the threshold two cycles late, which only widens the box, and a new query's rings are not cut during the first four cycles after its accept, so that no box is taken from the previous query of the tag.

The table gives the grouping cycles per query (``PERF[2]`` over M) from the top-level testbench, with the DRAM model at 100 cycles of read latency and full speed, the street scene with scene seed 1 and K = 32. The misses are those of the whole job, sampling included. The rows with the ring cut were taken on builds that lacked some of the final timing registers, and rows marked with an asterisk on an earlier one still. The extra registers change little: the 4,096-point kNN run with one ring of lookahead gives 469 cycles per query and 47,309 misses on the final build, and the asterisked builds differed from the later ones by less than 2 % at that size.

.. csv-table:: Grouping cycles per query
   :header-rows: 1

   ring cut, lookahead, points, samples, split, mode, cycles per query, cache misses
   no, 0, "4,096", "1,024", 6/6/5, kNN, "1,739", "39,500"
   no, 1, "4,096", "1,024", 6/6/5, kNN, "1,827 *", "46,332"
   no, 2, "4,096", "1,024", 6/6/5, kNN, "2,038 *", "54,387"
   yes, 0, "4,096", "1,024", 6/6/5, kNN, 602, "39,309"
   yes, 1, "4,096", "1,024", 6/6/5, kNN, 467, "47,268"
   yes, 2, "4,096", "1,024", 6/6/5, kNN, 507 *, "58,085"
   no, 0, "16,384", "4,096", 6/6/5, kNN, 904, "134,070"
   yes, 0, "16,384", "4,096", 6/6/5, kNN, 435 *, "134,152"
   yes, 1, "16,384", "4,096", 6/6/5, kNN, 463 *, "186,434"
   no, 0, "16,384", "4,096", 7/7/3, kNN, 273, "117,435"
   yes, 0, "16,384", "4,096", 7/7/3, kNN, 282, "117,473"
   yes, 1, "16,384", "4,096", 7/7/3, kNN, 268, "145,171"
   no, 0, "16,384", "4,096", 6/6/5, ball (r = 256), 94, "96,253"
   yes, 1, "16,384", "4,096", 6/6/5, ball (r = 256), 86, "93,234"

The first row is the unit as it was before both measures. Without the ring cut, lookahead makes grouping slower, which points at the stepper's walk over the blocks of wide rings, not at the ring latency, as the limit. With the cut, one ring of lookahead gains 22 % on the sparse frame and 5 % at 16,384 points on the 7/7/3 split, while it loses 6 % on the flat 6/6/5 cubes at 16,384 points, and a second ring costs more misses than it saves. On the 7/7/3 split the unit was already near this rate before (273 cycles), because its cubes are cubic and few rings are needed, and the deeper pipeline alone makes a ring round trip a few cycles longer, which is why the cut without lookahead is slower there at 16,384 points.

The 120,000-point street scene decided the setting. With one ring of lookahead, kNN grouping of its 30,000 samples at K = 32 took 15,720,441 cycles and 1,364,324 cache misses, because the extra ring of every query on that dense scene fetches pages that hold no neighbor, against 8,663,804 cycles for the unit before both measures. Without lookahead and with the ring cut it takes 8,776,518 cycles (``perf_group_knn_120k`` in ``make perf``), so the lookahead is set to 0. The shipped design therefore gains the cut's factor of three on the flat 6/6/5 cubes and keeps the rate of the street scene.

The lanes' serializer takes one candidate slot a cycle, including slots that the threshold then drops. With one ring of lookahead at 16,384 points on the 6/6/5 split, 136,016 pages were requested in 1,894,392 grouping cycles, about 14 cycles a page, which suggests that the lanes rather than the ring latency set the pace there, and that the extra pages of the lookahead ring cost time even when they hold no neighbor.

Page cache (hfps_pcache)
------------------------

The cache holds 64 pages, fully associative by page number, with 16 miss status holding registers. A command at the start of each phase gives the mode and the two page regions. In FPS a miss reads the coordinate record (4 beats) and the distance record (2 beats); in grouping only the coordinate record.

Every request is delivered exactly once on ``dlv``. Hits are delivered in arrival order while misses wait, so the delivery order differs from the request order. A delivered line stays pinned until its ``ret`` arrives. A line holds at most 63 pins, and a hit or join to a line with 63 pins waits in the action stage until a ``ret`` of that line arrives. ``ret`` comes back for every delivered page, in delivery order, with ``write`` set when the distance record has changed, in which case the line becomes dirty. Requests that wait for a fill are kept in a table of 32 slots, and the ready slot with the lowest number is delivered first. Whether a slot may be delivered is registered a cycle ahead for every slot.

A dirty victim is written back before its line is refilled, and a miss to a page whose write-back has no response yet waits for it. ``flush_i`` writes back every dirty line and keeps the lines valid and clean. ``drop_i`` invalidates every line and discards dirty records. ``idle_o`` is high when no request, fill, write-back or flush is in progress and no line is pinned.

The lookup takes two stages. The match stage compares the page at the head of the request FIFO with all 64 tags and registers the result with the request. The action stage then hits, joins a pending fill or allocates on that registered result, and it is the only stage that changes the line table, so a request waiting there keeps a valid match. A request matched in the cycle in which the action stage allocates is corrected as it is registered: if it asks for the page being allocated it joins that fill, and if it matched the victim's line it becomes a miss. A request that joins a pending fill counts as a miss. ``hit_o`` and ``miss_o`` are registered and pulse one cycle after the action. Whether an MSHR, a waiter slot and a write-back entry are free is registered a cycle ahead, from the number of free entries, so the action stage sees no table's valid bits.

The victim is chosen a cycle ahead from the registered line state (``hfps_pcache_victim``) among lines that are not filling, pinned or copying. The victim is kept until a miss takes it or a hit, join or flush claims its line. The next one is searched meanwhile among the other lines, leaving out the line of a hit or join in the action stage and every line that a running flush may write back, so a victim is never taken twice. While a flush runs, a miss takes no dirty victim. The flush line is also chosen a cycle ahead and checked again when it is used. Invalid lines are taken first, then clean lines, then dirty lines, and within that order the choice goes round from the line after the last one allocated. A miss whose victim is clean and whose page has no write-back in flight is sent straight to the read issue stage when no older MSHR is waiting to issue, so a miss reaches the memory port four cycles after the request is accepted. A fill beat is written in the cycle after it arrives, and the fill is marked done one cycle after its last beat is written, so the requests that wait for it can be chosen for delivery from the third cycle after that beat arrives. The line and the beat number of a fill beat are looked up as the beat arrives and registered with its data, so the bank write address and enables come from registers. The beat counters of an MSHR therefore count the beats that have arrived.

A dirty victim's record is copied to the write-back buffer before its line is refilled, a line with a copy pending is neither chosen as a victim nor flushed again, and two write-backs of one page are never on the bus together. The copy queue takes a write-back from registers in the cycle after its allocation, so a record is copied no earlier than the second cycle after the allocation, and the refill of a dirty victim's line waits for that copy. A delivery waits for an accepted ``ret`` of its line to be written. ``drop_i`` is legal only when no request, pin or miss is outstanding, which an assertion checks. Lines filled in a grouping phase hold no distance record, so the cache is dropped before any later FPS use. ``busy_o`` does not cover pinned lines, because every ``ret`` wakes the unit's clock. The protocol rules above were found by the Murphi models described in ``protocol_models.rst``.

Several selects are taken off the action stage and the read choice by registers or by writes that need no enable. The first free MSHR, write-back entry and waiter slot take the fields of a possible allocation in every cycle, and an allocation only sets the entry's valid bit. The victim's dirty bit and a nonzero pin count of every line are registered, and the victim search takes the round-robin mask that follows a taken victim from a register in the cycle after the take. An MSHR taken into the read issue stage clears its need bit a cycle later and is left out of the issue choice meanwhile. The read and write-back addresses add the page to the region base only below bit ``HighShift`` (21 at the default configuration, 18 at 16K points), and a carry out of that sum selects the base's upper bits plus one, which the command registers hold. The read request stage forms the addresses of both records side by side from the page of the issue stage, so the region bases must not change while that stage holds an entry, which an assertion checks. The line banks are read whenever a hit or a ready waiter is queued and no copy reads the distance banks, whether or not the delivery takes it, and only the read of a delivery is used.

``clear_i`` and ``discard_i`` are registered on entry. The clear therefore empties the cache at the end of the cycle after the pulse, one cycle later than a clear taken directly, and ``clear_busy_o`` is high for that cycle. In it the cache takes no request or ``ret``, presents no delivery, read or write-back, and ``idle_o`` is low. The discard is obeyed from its second cycle. Only ``req_ready_o`` and the loads of the read request and write-back address registers see ``discard_i`` itself, so the cache is ready from the first cycle of a discard and starts no burst from the second.

``hfps_pcache`` keeps the command registers, the ret stage, the allocation of a line to a miss, the lines offered to the victim search and the choice of the write-back source, and connects these modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``hfps_pcache_lookup``
     - request FIFO, tag match and action stage
   * - ``hfps_pcache_lines``
     - line table (valid, filling, dirty and copying bits, pin counts and pages)
   * - ``hfps_pcache_victim``
     - victim search
   * - ``hfps_pcache_flush``
     - flush state and flush line search
   * - ``hfps_pcache_mshr``
     - MSHRs, read issue and fill beats
   * - ``hfps_pcache_wb``
     - write-back buffer, record copies and write bursts
   * - ``hfps_pcache_deliver``
     - hit FIFO, delivery choice and delivery FIFO, with the waiter table (``hfps_pcache_waiters``) of requests that wait for a fill
   * - ``hfps_pcache_banks``
     - coordinate and distance banks

``hfps_pcache_first`` finds the lowest set bit for the victim and flush searches, and ``hfps_pcache_add`` is the address adder of the fill and write-back bursts.

Distance lanes (hfps_dist)
--------------------------

The lanes keep the query of each tag as it is accepted by ``hfps_cube``. For each delivered page and each filled slot, the squared distance ``d`` to the center is computed exactly.

In FPS the new value of a slot's D is ``d + 1`` where ``d + 1 < D``, zero where the slot's index equals the center's index, and D otherwise. The write mask marks the slots whose value changed. The block maximum is the largest key ``{D, ~index}`` over the filled slots (empty slots count as key zero), with the coordinates of its point. It is found by a tree of four stages (16 to 8, 4, 2 and 1). Besides its own select, each stage compares the keys of the four pairs of its input nodes that can meet in the next stage, and the next stage takes its select from those registered results and the registered winner bits. The pairs of the first stage are compared in the stage that applies the update rule, the D parts there and the index parts a stage earlier, so no stage holds a key compare in front of a select. The update rule itself takes ``d + 1 < D`` from the sum stage, where it is formed from the carry-save rows of the squares, and the center match a stage later, so it only selects. Ties go to the lower lane at every stage. A page with a non-zero write mask sends its block maximum on ``upd`` and returns its line with ``write`` set. Every page then pulses ``retire`` with its tag, after its ``upd`` (if any) and its ``ret`` have both been taken.

In grouping each filled slot becomes a candidate. In ball mode a slot is a candidate when ``d < D`` and its key is ``{0, index}``. In kNN mode every filled slot is a candidate with key ``{d, index}``. Note that in ``cand_t`` the index field holds the index itself, not its complement. A candidate is dropped when the threshold of its tag is valid and the candidate's key is not below it. ``evals_o`` counts the filled slots of each page processed in FPS.

The candidates of a page leave the serializer one a cycle, lowest lane first. A grouping page with no candidate sends one empty item, which only carries its retire. The last item of a page waits for the page's ``ret`` so that ``retire`` follows both, and an FPS page waits until the serializer is empty so that pages retire in order. The page records wait in a two-entry queue that shifts towards its head, so ``ret``, ``upd`` and the lane search read the head's registers. The lanes still to be sent from the head page and a flag that the next pick is its last are registers. They are loaded when a page becomes the head, from a flag set as the page is queued when it has at most one candidate, and updated at every pick. The pop of a page and the shift of the head queue therefore never wait for the lane search, and the serializer adds no cycle.

Under discard every delivered page still returns its line (``write`` clear) and pulses ``retire``, so the cache unpins it, but no new ``upd`` or candidate leaves. An update already queued before discard rose is sent and dropped by ``hfps_max``. A page is never delivered in the cycle its query is accepted, and a tag's query is not replaced while pages of that tag are in flight.

Max hierarchy (hfps_max)
------------------------

Level 0 holds the block maximum key of every page, 16 keys to a word. Each higher level holds the maxima of the words below it (1,024, 64, 4 and 1 words of 16 keys for the default configuration), and the top key is the maximum of the last word. An update writes the level-0 key and the leaf point table entry of its page and queues the word for refresh.

A key is ``{D, ~index}``, 49 bits. There is no separate sampled flag, because a sampled point has D = 0 and an empty slot has key zero, so neither can beat a live point.

Level-0 words are refreshed into level 1 while updates still arrive, and a word written again after its refresh has read it is queued again. A higher level refreshes only once every level below it has drained, so a continuous stream of level-0 updates delays the upper levels until a gap. Each level's idle output is a register loaded with the level's idle state of the next cycle, which is exact because a busy level can be idle in the next cycle only when its change FIFO is empty and takes no push. The refresh enable of the levels above, and with it their pop and bank read address, therefore comes from registers, and the refresh takes no extra cycle. Under discard updates and walks are accepted and dropped, and a sample already presented is held until it is taken.

A refresh reads the 16 keys of a word and reduces them to one in four register stages. The pairs of the first stage are compared as the banks are read, and each later stage compares every key that can win a node of the next stage with every key that can win its neighbour, so every stage after the read, and the key sent to the level above, only selects from registered compares.

``walk`` is requested once every update of an iteration has been taken. The unit then finishes the refresh of every level, walks from the top down to the page whose key equals the top key and answers on ``sample`` with the key, the coordinates from the leaf point table and the page. The lane whose key matches is encoded as a level is read, so the read address of the next level comes from registers.

The refresh and the walk have a budget of their own in every iteration. The refresh must leave the new top key within 30 cycles of the handshake of the last update, and the walk must present the sample within 12 cycles of a final top key. With ``walk`` requested no later than the cycle after the last update and ``sample_ready`` high, ``sample_valid`` therefore rises at most 42 cycles after that handshake. The refresh cannot be seen at the ports, so the unit test takes the time of a walk with nothing left to refresh as the walk's share and the rest as the refresh. In ``max_refresh_budget`` (``make test``) the walk takes 11 cycles and the refresh up to 25, 36 cycles in all.

Selectors (hfps_topk)
---------------------

Each tag has a selector of up to 64 entries, allocated when a query of that tag is accepted, which keeps the K smallest candidate keys. The allocation reaches the chain one cycle after the query handshake, and a clear one cycle after its pulse, with ``clear_busy_o`` high in that cycle, because both come from the sequencer's state decode and fan out to every cell. Once it holds K entries it publishes its K-th key on ``thresh_o``, and it withdraws that key from the cycle after a new query of its tag is accepted, so the kNN pruning in ``hfps_cube`` never uses a stale key. A row with no candidates at all is K copies of index 0. ``fin`` names a tag whose pages have all retired. The selector then drains and sends K ``row`` entries in ascending key order, padding a short row with its first entry, with ``last`` on the final one. The row output holds up to two entries, so the output unit's ready reaches only the output registers and never the chain.

Sequencer (hfps_seq)
--------------------

The sequencer runs two controllers, one per slot. The build-slot controller (``hfps_seq_bslot``) takes a job, waits under the region rule when ``serial`` is set, clears the bitmap of its bank, sends the build command and then the ingest command, waits for both to finish and for every build write's response, decides too few points at that fence, and hands the job context over once the sample slot is empty and the queue is not halted. The sample-slot controller is the state machine of release 1.0 without its build states: the clear of the sampling state, iterations, grouping in ball and kNN modes, fences on the output writes, and completion. The build command is accepted before the ingest command is sent, so the builder never misses the end of an input that admits nothing. An FPS iteration sends a query with the newest sample as center and its D as bound, waits for ``qdone`` and for as many ``retire`` pulses of the tag as pages were requested, requests the walk and takes the new sample. It adds two cycles between the last retire and the walk request, because the retire is registered at the port before it is counted, and one between the sample and the next query. The completion record is committed two cycles after the output writes and the output unit are first seen finished, because the commit reads only registered flags.

The handoff is decided a cycle ahead, so ``handoff_o`` is a register and falls in the last cycle of the old phases. ``smp_bank_o`` changes in the handoff cycle, and the context, the split for ``hfps_cube`` (``smp_split_o``) and the page distance region of the debug window a cycle later. The top level wakes the builder's clock on the handoff, because the builder registers ``smp_bank_i`` before the first cube read. ``bld_start_o`` also pulses for a job that failed its fetch or its descriptor check, so its counters start from zero.

``job_ready_o`` is a register. It falls in the cycle after a failing record response together with ``halted_i``, and it rises one cycle after ``halted_i`` falls. ``sample_ready_o`` is registered from the sample slot's next state. ``ctr_ready_o`` is a register too. It is high in the group state while the query register is empty, the next tag is free and fewer than M centers have been taken, and under discard. It is loaded with that value for the next cycle, so a center is taken in the same cycle as if the ready were decoded, and grouping loses no cycle. The job and the ingest command of the build slot are loaded from registers and the state alone, so a record response or a bus error in the same cycle does not reach their enables. The updates of the entry clear (the started flag, the input counts and the done flags) are enabled by the registered clear decode alone, so they also take effect when a failing record response falls in the clear cycle. The build slot's cycle count adds one to its low eight bits, and their carry selects a registered increment of the upper bits.

The build command (split in particular) stays stable for a build, and the cube unit takes the split of the sample slot's job from ``smp_split_o``. The cache command is sent at the start of sampling in FPS mode and again at the start of grouping with the job's mode. The output command is also sent per phase: the FPS command after the sampling state is clear opens the sample list and coordinates, and the grouping command opens the group table. The grouping command's handshake is the fence before the sample coordinates are read back through the readback context, because ``hfps_out`` accepts it only when the sample streams are complete and answered.

A checkpoint flushes the cache and waits for ``idle_o`` and the cache's write port to drain before it reports the pause. It pauses only the sample slot. After the last iteration the cache's dirty records are dropped, again after any flush.

Each slot has its own fatal causes, registered by its own copy of ``hfps_seq_fatal``. The build slot's are its bus errors, build faults and the abort, the sample slot's its bus errors and the abort, so one abort reaches every running job. A fatal cause raises the slot's discard. From the second cycle of the drain the controller samples the slot's memory clients' ``busy_o`` and the slot's idle output of ``hfps_mport``. The drain ends in the first sample in which every client of the slot is empty and its idle output is high. The controller then pulses the slot's clear, lowers its discard, and the sample slot hands the completion record to ``hfps_out``, while the build slot marks its job failed and waits for the sample slot. The slot's memory traffic must stay idle from the end of its drain until the record is committed, and an assertion checks this. A fatal cause is registered before it acts, so a discard rises two cycles after the cause reaches the sequencer, and a cause that arrives in the cycle before the commit of the completion record or later has no effect. Bus errors and build faults are ignored only in the cycle of the slot's clear pulse, by which time the capture and the builder's fault flag are clean. A job that failed its fetch or its descriptor check waits in the build slot with its status and goes straight to its record in the sample slot, with no clear and no other memory access.

A completion record write error stops a job that is building: the build slot discards and drains it and starts it again from its descriptor, with the same bank and a new ``bld_start_o``, once ``halted_i`` falls. The record's cycle count starts again with it. A bus error during that drain is not kept, because the restart clears the capture, and an abort that reaches the job while it drains or waits for the restart ends it as aborted. This holds also for a job whose failing response falls in its entry clear, the cycle after its take. Its clear completes and it drains, and an abort during the halt ends it with the cycles counted since the take. A job taken in the cycle of the failing response has started but has issued nothing. It is held, without a drain, and counts its cycles from the take. When the queue resumes it builds with a new ``bld_start_o`` and its count starts again, as for a restart, and an abort while it is held ends it as aborted with the cycles counted since the take.

``hfps_seq`` holds the sample slot's job registers, commands, query register and sample stream, and places the rest of the sequencer in the modules below. The state types and the phase decode are shared through ``hfps_seq_pkg``, which must be read before the sequencer's modules.

.. list-table:: Sequencer modules
   :header-rows: 1

   * - module
     - contents
   * - ``hfps_seq_bslot``
     - build-slot controller: region wait, start, clear, commands, build fence, too few points, drain, restart after a halt and the job context
   * - ``hfps_seq_state``
     - sample-slot state register, next state, and the control outputs and phase registered from the next state
   * - ``hfps_seq_fatal``
     - fatal causes of one slot, the cause kept for the completion record, and the end of the slot's drain
   * - ``hfps_seq_record``
     - completion status, commit, cycle count, word 7 and completion record
   * - ``hfps_seq_status``
     - ``status_o`` for the register block, ``JOB_TAG`` and ``BUILD_TAG``, and the reset of the iteration count when ``JOB_TAG`` moves to a new job
   * - ``hfps_seq_tags``
     - query tags with their page and retire counts, and the tag of the next row to finish
   * - ``hfps_seq_rows``
     - counts of the grouping queries issued and the rows finished
   * - ``hfps_seq_bound``
     - ball bound, min(r^2, largest distance) + 1, or all ones in kNN mode

Output (hfps_out)
-----------------

The output unit writes the sample list (32-bit indices), the sample coordinates (int16 records ``{x + ox, y + oy, z + oz, 0}``) and the group table (K 32-bit indices per row), each coalesced into full beats and bursts. Bursts end at a 512-byte boundary or at the end of a stream. The completion record goes to the slot address given by ``hfps_regs`` once every earlier write of the unit has its response, and ``cpl_ready_o`` is high only in that state (every opened stream complete and answered). The record is written as ``hfps_seq`` gives it, word 7 included. ``cpl_done_o`` pulses on the record's write response, with ``cpl_err_o`` set if the response was an error and ``cpl_resp_o`` carrying the response code. ``discard_i`` is the sample slot's discard.

The four readies are registers loaded with the next cycle's state. ``cmd_ready_o`` and ``cpl_ready_o`` rise in the cycle after the unit has fallen idle with no stream open. ``smp_ready_o`` and ``row_ready_o`` are high while their streams are open and their beat registers can take an element. A beat register takes no element in the cycle in which its full beat is granted, so a stream that arrives at one element per cycle loses one cycle per beat. Under discard ``cmd_ready_o``, ``smp_ready_o`` and ``row_ready_o`` are high and ``cpl_ready_o`` is low from the second cycle on. In the first cycle of a discard ``cpl_ready_o`` may still be high, and a record must not be offered then, which an assertion checks. Outside a discard ``busy_o`` stays high until every ready has reached the value that the unit's state gives it, which is one cycle after the unit falls idle. Without this the clock gate could stop the unit with ``cpl_ready_o`` still low, and ``hfps_seq`` offers the record only after it has seen that ready high.

Whether the burst queue has room for the burst that a beat closes is kept in a register. Its next value is one of three compares of the count held in the staging register and the queue, selected by the push and the pop of that cycle. The grant and the burst address therefore do not depend on the count in the same cycle, and the completion state, which gates the pop through the address stage, reaches the register through one select.

Whether a stream's ring has a free slot is also kept in a register, loaded with the compare of the next count. A granted beat is written to the ring in the cycle after its grant, from the beat register, which takes no new element before the end of that cycle. The staging register holds only the stream, length and last flag of a closed burst. Its start address is read from the stream's burst address register in the next cycle, which follows the beat address while no burst is open. The grant therefore drives only the stream's own state and a few bits of the staging register.

The coordinate offset is added with a carry select on the upper byte, and the upper byte of each offset is also kept plus one, because the sample arrives late in the cycle. The job registers and the beat addresses load on any command offered while ``cmd_ready_o`` is high, also under discard, since a stream opens only with a taken command. The ring fill counts are cleared one cycle after the command is taken.

The head of the write data skid is a register of its own, and the completion record and its address are loaded in every cycle in which ``cpl_ready_o`` is high, when the skid is empty, so the last load is the record taken. ``wr_dat_o`` is therefore driven by one register in every state, and with ``wr_dat_valid_o`` low it may show the record input or an earlier beat. The address register of the write port loads whenever a queued burst can move up, also under discard, so ``wr_req_o`` with ``wr_req_valid_o`` low may show a dropped burst.

Register block (hfps_regs)
--------------------------

The register block holds the registers of ``interface.rst``, fetches descriptors, keeps the pointers of both rings and drives the interrupt. ``hfps_regs_axil`` takes one write and one read at a time. A write is performed once both its address and its data have been taken, and each response is registered. The readies stay low until ``live_o`` of the reset synchronizer rises, one cycle after the block's reset is released, and while the Q-Channel is stopped, so an access waits instead of being lost.

A descriptor fetch starts when the descriptor ring is not empty, the build slot is empty (``status_i.bld_busy`` low, no fetched job waiting for ``job_ready_i`` and none taken in the cycle before), the queue is not halted, no debug read is busy or starting and ``hfps_pwr`` does not block fetches. The completion ring must also have a free slot for the new job and, while ``status_i.smp_busy`` is high, one more for the job in the sample slot. Both next producer indices are registered, so no fetch starts in the cycle after the producer index or the ring size changes. The sequencer must show a taken job in ``status_i.bld_busy`` from the cycle after the take, and must move a job from the build slot to the sample slot in one cycle, with ``bld_busy`` falling and ``smp_busy`` rising at the same edge.

``hfps_regs_fetch`` reads the descriptor in one two-beat burst, checks every field and then runs the region check of ``hfps_regs_region`` before it offers the decoded job to the sequencer. The fetch address and the two descriptor beats are taken in every cycle of their state, so the last value taken is the one used, and neither the start nor the response valid drives their enables. A fetch error or a descriptor error ends the job at once with its status. The consumer index advances when the fetch completes, whatever its outcome. The completion ring's producer index advances on a record's OKAY response. An error response leaves it in place and halts the queue (``halted_o``) until the host clears the flag.

The descriptor and record addresses add the ring index to the base bits beside it (bits 21:6 and 20:5), and the carry selects the upper base bits or their increment. The increment is registered, so it follows a write of the ring base one cycle late. No fetch can start in that cycle, because the doorbell is a write of its own, and no record is written then, because the completion ring base may be rewritten only while no job runs. The record address also registers its low sum before the select, so it follows the producer index two cycles late. The sequencer offers the next record at least four cycles after the response that advances the index, and an assertion in ``hfps_seq`` checks this.

``hfps_regs_region`` takes 19 cycles. The ends of the two page regions add a constant to the start. The end of a region whose size depends on the job (input, samples, coordinates and group table) is added in two steps, first the bits of the size with their carry and then the start's upper bits with that carry, so that no step holds an add wider than the 27 bits of the group table size. The group table size 4 M K is built by shift and add over seven cycles, one multiplier bit per cycle. Each partial product is registered before it is added, and the two halves of the product are added apart, with the carry out of the lower half added into the upper half a cycle later. The step decodes are registered from the next step count, and the load step is kept in one register for each group of registers it loads, so no decode of the count and no wide fanout lies ahead of an add. The fifteen pairs are compared one per cycle, the new job's page coordinate, page distance and input regions in turn against the page and output regions of the last job handed, each pair taken into a register before its two compares. The input region is paired last because its size is registered before its end is added. A region of a job with a descriptor or fetch error is not kept, and an FPS job's group table is empty. At the end of the check a region whose end passes 2^40 changes the status to the descriptor error, and otherwise ``serial`` is set when a pair overlapped and ``status_i.smp_busy`` is high. The last job handed is the only one the new job can meet, because the build slot is empty when the fetch starts.

.. list-table:: Region check schedule
   :header-rows: 1

   * - cycle
     - work
   * - 1
     - page region ends, lower bits of the sample and coordinate ends, input size
   * - 2
     - upper bits of the sample and coordinate ends, lower bits of the input end
   * - 2 to 8
     - partial products of the group table size, one multiplier bit per cycle
   * - 3
     - upper bits of the input end
   * - 3 to 9
     - partial products added
   * - 3 to 17
     - pair select, new region and last job's region
   * - 4 to 18
     - overlap compare of the selected pair
   * - 10
     - last carry into the upper half of the group table size
   * - 11 and 12
     - group table end, lower and upper bits
   * - 19
     - address range result and ``serial``

``STATUS`` takes bits 0, 1, 6:4 and 9 to 14 from ``status_i``, and ``JOB_TAG``, ``BUILD_TAG`` and the page distance base of the debug window come from ``status_i`` as well. The bus error registers are loaded on ``cpl_done_i``. They take ``cpl_buserr_i`` when it is valid, otherwise the record's own write error (client 5, ``cpl_resp_i`` and the record address) when ``cpl_err_i`` is set, and otherwise zero. A record of a job that failed its fetch (bus error status with client 0) or its descriptor check leaves them unchanged.

``hfps_regs_dbg`` serves the debug window one read at a time. Table reads go to ``hfps_build`` or ``hfps_max`` on ``dbg_req``, and page distance reads use the descriptor read port with a local ID of their own, one beat from the page distance region of ``status_i.dbg_dist_addr``. A debug read is served while no fetch is busy or handing its job over and either both slots are empty or ``status_i.paused`` is set. It is refused otherwise. The page distance base is registered from ``status_i`` together with its upper bits (39:22) plus one, and the carry of the offset selects between them, so the read address is formed from registers only. The sequencer changes the base only at a handoff, when ``status_i.smp_busy`` rises at the same edge, so a read that is served sees the same base as ``status_i`` in the cycle it starts, and an assertion checks this. The interrupt is registered from the four status bits (completion pending, completion error, paused and fetch error) and their enables.

Power manager (hfps_pwr)
------------------------

``QREQn`` is synchronized by two flops, and the Q-Channel answers from the synchronized value with three states (run, stopped, denied). The request is accepted when neither slot holds a job (``jobs_held_i``), no descriptor is pending, no memory read or write is pending and no register access or debug read is open, and it is denied otherwise. ``QACTIVE`` is the OR of the same terms, with the AXI4-Lite valids among them, so it rises without a clock edge. ``fetch_block_o`` is high from the cycle the synchronized request is low until the channel is back in run.

The enable of each unit's clock gate is the unit's ``busy_o``, its wake term from ``hfps_top`` (a valid, clear or discard at its inputs) or the reset. Every unit clock therefore runs during reset, so that a flop whose asynchronous reset saw no edge at power-up still takes its reset value at a clock edge.

The performance counters are kept in three sets of 16. The build set counts the build slot's events by ``bld_phase_i`` and the build slot's byte counts, and ``bld_start_i`` loads it with its first step. The sample set counts the sample slot's events by ``smp_phase_i``, the sample slot's byte counts and the lane, cache and iteration events. ``handoff_i`` loads it with the build set, the build set's step in flight included. ``cpl_done_i`` loads the visible set (``perf_o``) with the sample set, its step in flight included, so the values are final at the edge that advances ``CRING_PROD``. Clear, build and wait count as build, and finish and drain as finish, in either slot. A counter counts while its slot's phase is not idle.

.. list-table:: Counter sources
   :header-rows: 1

   * - counters
     - slot
   * - 0, 3, 4, 7, 14, 15
     - build set by ``bld_phase_i``, then sample set by ``smp_phase_i``
   * - 1, 2, 5, 6, 8, 9
     - sample set by ``smp_phase_i``
   * - 10 to 13
     - sample set, while ``smp_phase_i`` is not idle

Each counter's step is registered first, so the counters run one cycle behind their events. The single events of the completion cycle itself (the cycle counts, cache hits and misses and iterations) enter the visible set as the carry of its load. Byte counts and distance evaluations must be zero in that cycle, as they are for a record that is the job's last write. The sample slot's phase must be idle in the handoff cycle and its record must come two cycles after the handoff at the earliest, and ``bld_start_i`` never meets ``handoff_i``. Assertions check these rules. The upper 24 bits of a counter are incremented apart from the 8-bit step add, whose carry only selects between the two results.

Clocks and reset (hfps_clocks)
------------------------------

``hfps_clocks`` holds the reset synchronizer (``u_rst_sync``) and the clock gates of the ten gated units (``g_gate[u].u_gate``) and nothing else. It is instantiated in ``hfps_top`` as ``u_clocks``, so that these cells lie in a layout of their own like the units. Bit ``u`` of the enable and clock vectors belongs to the unit whose index in ``hfps_pkg`` is ``u`` (``UnitMport`` to ``UnitOut``).

.. list-table::
   :header-rows: 1

   * - port
     - use
   * - ``clk_i``, ``rst_ni``, ``test_en_i``
     - the top's clock, raw reset and test enable
   * - ``unit_en_i``
     - enable of each unit's clock gate, from ``hfps_pwr``
   * - ``rst_no``
     - synchronized reset of every unit
   * - ``live_o``
     - reset release for the register ports, one edge after ``rst_no``
   * - ``unit_clk_o``
     - gated clock of each unit

The gated clocks leave the block through ports that carry the port budget like every other output, and the timer checks the clock edge at those ports against it. In the layout a chain of buffers after each gate makes the gated clock reach its port late enough for the minimum output delay (``doc/implementation.rst``, Layout).

Shared modules
--------------

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``hfps_ram_sp``
     - single-port RAM. An array of at most 4,096 bits is built from flops, and a larger one is tiled onto ``fakeram7`` macros chosen by its shape (2048x39, 256x32, 128x64, 64x256 or 256x256). Read data appear in the cycle after the enable, and the tile select is registered with the address.
   * - ``hfps_ram_1r1w``
     - RAM with one read and one write port, from flops up to 4,096 bits and from ``fakeregfile`` macros of 64 or 128 words by 64 bits above that
   * - ``hfps_clkgate``
     - clock gate, the ASAP7 integrated clock-gate cell in synthesis and a latch and an AND gate in simulation, forced open by ``test_en_i``
   * - ``hfps_rst_sync``
     - reset synchronizer, asserted at once and released after two clock edges. ``live_o``, which the register ports use as data, comes from a third register loaded from the second, so it rises one edge after the release. The first register, which can go metastable, feeds only the second
   * - ``hfps_sync``
     - two-flop synchronizer with a chosen reset value
   * - ``hfps_fifo``
     - valid and ready FIFO
