Haslemere-FPS interface specification
=====================================

Haslemere-FPS is an exact farthest-point-sampling (FPS) and neighbor-grouping engine for LiDAR point clouds. It takes jobs from a descriptor ring in memory, reads a point cloud of up to 131,072 records, samples M points by exact FPS and, in the grouping modes, writes a table of K neighbors per sample by ball query or by k nearest neighbors. This document specifies everything that can be observed at the block's ports, in its registers and in memory, which is enough to build a reference model and a testbench. The internal organization is described in ``design.rst``. Every size and limit given here is that of the default configuration. A build with tables for 16,384 points (``HFPS_CFG_16K``) behaves the same within smaller limits: N up to 16,384, a Morton split whose three fields sum to 14, at most 1,024 non-empty cubes and 2,048 pages (the cube and page overflow statuses above them), and page coordinate and page distance regions of 256 KiB and 128 KiB in the region rule and in the check against the top of the address space. Its debug tables and fields are sized to match, with 10-bit page-table indices and 11-bit page numbers, so a page-table entry holds the tail page in bits 63:53 and the head page in bits 74:64.

Ports
-----

The block has one clock and one active-low reset. All inputs are sampled on the rising edge of ``clk_i``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``clk_i``
     - in
     - clock, 600 MHz nominal
   * - ``rst_ni``
     - in
     - asynchronous active-low reset, released synchronously inside the block
   * - ``test_en_i``
     - in
     - test mode, forces every clock gate open and bypasses the reset synchronizer, tied low in functional use
   * - ``s_axil_*``
     - slave
     - AXI4-Lite register slave, 12-bit address, 32-bit data. ``awprot`` and ``arprot`` are ignored
   * - ``m_axi_*``
     - master
     - AXI4 memory master, 40-bit address, 256-bit data, 8-bit ID. It has no lock, QoS, region or user signals, so an interconnect that has them ties them to zero
   * - ``irq_o``
     - out
     - level interrupt, active high
   * - ``qreqn_i``
     - in
     - Q-Channel quiescence request, active low, may be asynchronous to ``clk_i``
   * - ``qacceptn_o``, ``qdeny_o``, ``qactive_o``
     - out
     - Q-Channel accept (active low), deny and activity

Reset
-----

``rst_ni`` must stay low over at least one rising edge of ``clk_i``, because the unit clocks are gated and a register whose asynchronous reset saw no falling edge at power-up takes its reset value at that edge. Edge 1 below is the first rising edge of ``clk_i`` at which ``rst_ni`` is sampled high. If ``rst_ni`` rises within the setup and hold window of an edge, either that edge or the next one can be edge 1. Every control register is in its reset state while ``rst_ni`` is low and at edges 1 and 2, and the master's valid outputs and its ``rready`` and ``bready`` are low over the same time. The AXI4-Lite ready outputs (``awready``, ``wready``, ``arready``) are low while ``rst_ni`` is low and at edges 1, 2 and 3, and rise in the cycle after edge 3. A register access presented before edge 4 is therefore accepted at edge 4, and no port accepts or starts a transfer while the logic behind it is in reset. A reset in the middle of a job abandons the job without a completion record. The memory slave and any interconnect must be reset together with the block, as AXI requires, because the master forgets its outstanding transactions. The same holds for the register master, because a register access in progress when the reset falls is lost. Register state after reset is given in the register table. The page regions and output arrays in memory are not touched by reset.

Memory master
-------------

The master issues INCR bursts of 32-byte beats (``arsize`` = ``awsize`` = 5) of at most 16 beats, with ``arcache`` = ``awcache`` = 0011 and ``prot`` = 000. No burst crosses a 4 KiB boundary. Reads are whole beats, so the input read and the readback of the sample coordinates read up to the next 32-byte boundary past the end of their array and ignore those bytes. At most 32 read bursts and 64 write bursts are outstanding. The upper three bits of an AXI ID name the client, and the slave may return read data of different IDs in any order and interleaved beat by beat, and write responses of different IDs in any order. Within one ID the AXI ordering rules apply. Every address in a descriptor is given in units of 256 bytes, so the byte address is the field value shifted left by 8.

.. list-table:: Client codes
   :header-rows: 1

   * - code
     - client
     - regions addressed
   * - 0
     - descriptor fetch and debug reads
     - descriptor ring, page distances
   * - 1
     - input read (ingest)
     - input array
   * - 2
     - page build writes
     - page coordinates, page distances
   * - 3
     - page cache fills
     - page coordinates, page distances
   * - 4
     - page cache write-backs
     - page distances
   * - 5
     - output writes and completion records
     - sample list, sample coordinates, group table, completion ring
   * - 6
     - readback of the sample coordinates for grouping (ingest)
     - sample coordinates

A response of SLVERR or DECERR to any read or write of a job ends that job with the bus error status. The first such response of a job is kept with its client and the start address of its burst, also when it comes during the drain after an abort or another fault, or on the job's completion record write. The bus error registers show the job whose completion record was written last. They are loaded when the record's write response arrives, with the job's first error response, or with zero when the job had none. A job that fails its fetch or its descriptor check makes no other memory access and leaves them unchanged, also when its own completion record write fails, which is reported in ``CPL_ERR_TAG`` and ``CPL_ERR_STATUS``. Responses to descriptor fetches and debug reads (client 0) are not job faults and are never kept, because they are reported in the completion record and in ``DBG_STATUS``. With two jobs in flight, a response belongs to the job of the client's slot (section Two jobs in flight), so a fault of one job never ends the other. The block keeps accepting every read beat and write response, so an error never stalls the bus.

Registers
---------

Every register is 32 bits wide at a 4-byte aligned offset. A write with ``wstrb`` other than ``1111`` updates only the strobed bytes, so the command bits of ``ABORT`` and ``RESUME`` and the W1C bits of ``IRQ_STATUS`` act only when the byte that holds them is strobed. ``DBG_CTRL`` is the exception, described with the debug window. Bits 1:0 of an address are ignored, so an unaligned access acts on the register that holds the address, with the strobes applied as given. A read of an unlisted offset returns zero, and a write to it is ignored. Bits not listed read as zero and ignore writes. Fields marked RO ignore writes, W1C fields clear the bits written as one, and WO fields read as zero. Every response is OKAY.

The slave holds one write and one read at a time. The address and data of a write can arrive in either order, and once it has taken both, the slave takes no further write until the response has been taken. Reads are handled the same way. A write has taken effect by the cycle in which its response is presented, so a read issued after the response returns the new value, and a command written to ``ABORT`` or ``RESUME`` has then reached the sequencer. A read outstanding together with a write may return the value from before or after the write.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x000
     - ``ID``
     - RO
     - 0x48465053
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010101
     - interface version
   * - 0x010
     - ``DRING_BASE_LO``
     - RW
     - 0
     - descriptor ring byte address bits 31:0, bits 5:0 read as zero (64-byte aligned)
   * - 0x014
     - ``DRING_BASE_HI``
     - RW
     - 0
     - descriptor ring address bits 39:32 in bits 7:0
   * - 0x018
     - ``DRING_SIZE``
     - RW
     - 0
     - number of descriptor slots, 2 to 65,536 in bits 16:0
   * - 0x01C
     - ``DRING_PROD``
     - RW
     - 0
     - producer index written by the host (bits 15:0)
   * - 0x020
     - ``DRING_CONS``
     - RO
     - 0
     - consumer index, the next slot the block will fetch (bits 15:0)
   * - 0x030
     - ``CRING_BASE_LO``
     - RW
     - 0
     - completion ring byte address bits 31:0, bits 4:0 read as zero (32-byte aligned)
   * - 0x034
     - ``CRING_BASE_HI``
     - RW
     - 0
     - completion ring address bits 39:32 in bits 7:0
   * - 0x038
     - ``CRING_SIZE``
     - RW
     - 0
     - number of completion slots, 2 to 65,536 in bits 16:0
   * - 0x03C
     - ``CRING_PROD``
     - RO
     - 0
     - producer index, the next slot the block will write (bits 15:0)
   * - 0x040
     - ``CRING_CONS``
     - RW
     - 0
     - consumer index written by the host (bits 15:0)
   * - 0x050
     - ``IRQ_STATUS``
     - see below
     - 0
     - bit 0 RO: completion records unread (``CRING_PROD`` differs from ``CRING_CONS``). Bit 1 W1C: completion write error. Bit 2 RO: paused at a checkpoint. Bit 3 W1C: descriptor fetch error
   * - 0x054
     - ``IRQ_ENABLE``
     - RW
     - 0
     - enables, one per bit of ``IRQ_STATUS`` (bits 3:0)
   * - 0x058
     - ``STATUS``
     - RO
     - 0
     - bit 0 a job runs, bit 1 paused, bit 2 queue halted by a completion write error, bits 6:4 job phase (see below), bit 8 debug read busy, bit 9 build slot holds a job, bit 10 sample slot holds a job, bit 11 the build slot's job waits under the region rule, bits 14:12 phase of the build slot
   * - 0x060
     - ``ABORT``
     - WO
     - 0
     - writing 1 to bit 0 aborts every running job
   * - 0x064
     - ``CHECKPOINT``
     - RW
     - 0
     - bits 17:0 iteration number, bit 31 enable. The job pauses after the named iteration
   * - 0x068
     - ``RESUME``
     - WO
     - 0
     - writing 1 to bit 0 resumes a paused job
   * - 0x070
     - ``CPL_ERR_TAG``
     - RO
     - 0
     - job tag of the last completion record whose write failed
   * - 0x074
     - ``CPL_ERR_STATUS``
     - RO
     - 0
     - bits 7:0 status of that record, bits 10:8 its client field (word 1 bits 10:8)
   * - 0x080
     - ``BUSERR_INFO``
     - RO
     - 0
     - bit 0 valid, bits 3:1 client code, bits 5:4 response (2 SLVERR, 3 DECERR)
   * - 0x084
     - ``BUSERR_ADDR_LO``
     - RO
     - 0
     - burst start address bits 31:0
   * - 0x088
     - ``BUSERR_ADDR_HI``
     - RO
     - 0
     - burst start address bits 39:32 in bits 7:0
   * - 0x090
     - ``JOB_TAG``
     - RO
     - 0
     - tag of the oldest running job, otherwise of the last job that ran
   * - 0x094
     - ``ITERATION``
     - RO
     - 0
     - FPS iterations completed in the job that ``JOB_TAG`` names
   * - 0x098
     - ``BUILD_TAG``
     - RO
     - 0
     - tag of the job in the build slot, otherwise of the last job that was there
   * - 0x0A0
     - ``DBG_CTRL``
     - RW
     - 0
     - bits 3:0 table select. Writing any value starts a debug read of the table at ``DBG_ADDR``
   * - 0x0A4
     - ``DBG_ADDR``
     - RW
     - 0
     - bits 19:0 entry address
   * - 0x0A8
     - ``DBG_STATUS``
     - RO
     - 0
     - bit 0 busy, bit 1 done (data valid), bit 2 refused (descriptor being fetched, or job running and not paused), bit 3 bus error
   * - 0x0B0
     - ``DBG_DATA0``
     - RO
     - 0
     - debug data bits 31:0
   * - 0x0B4
     - ``DBG_DATA1``
     - RO
     - 0
     - debug data bits 63:32
   * - 0x0B8
     - ``DBG_DATA2``
     - RO
     - 0
     - debug data bits 95:64
   * - 0x100 to 0x13C
     - ``PERF[0..15]``
     - RO
     - 0
     - performance counters of the job whose completion record was written last

The interrupt ``irq_o`` is high when any bit of ``IRQ_STATUS`` is set together with its enable in ``IRQ_ENABLE``. It is registered, so it follows a change of either register one cycle later. It is therefore still high in the cycle in which the response of a write that removes its last cause is presented, and a handler must tolerate an interrupt with nothing pending.

``STATUS`` bits 6:4 give the phase of the job in the sample slot if there is one and otherwise that of the job in the build slot, which is the oldest running job once it has started. A job that has entered the sample slot shows 2 in bits 6:4 until its first sampling iteration. A paused job is still running, so ``STATUS`` bits 0 and 1 are then both set and bits 6:4 read 3, and every rule below that applies while a job runs applies while it is paused. Bits 14:12 give the phase of the build slot with the same codes: 0 while it is empty, 1 and 2 while its job clears and builds, 6 while it drains after a fault or a halt, and 7 while its job waits, for the sample slot, for the queue to resume or under the region rule (bit 11). A job waiting in the build slot while the sample slot is empty shows phase 2 in bits 6:4. That includes a job held under the region rule, which has not started, so bit 0 is then clear.

.. list-table:: Job phases
   :header-rows: 1

   * - code
     - phase
   * - 0
     - idle
   * - 1
     - clear
   * - 2
     - build
   * - 3
     - sampling
   * - 4
     - grouping
   * - 5
     - finish
   * - 6
     - drain
   * - 7
     - waiting in the build slot (bits 14:12 only)

Descriptor ring
---------------

The host writes descriptors into ring slots (slot i at ``DRING_BASE + 64 i``) and then writes ``DRING_PROD``. A descriptor and its input array must be visible to the block's memory reads before the ``DRING_PROD`` write that posts them is issued. Indices count modulo ``DRING_SIZE``. The block fetches the descriptor at ``DRING_CONS`` whenever ``DRING_PROD`` differs from ``DRING_CONS``, the build slot is empty, the queue is not halted, no quiescence request is pending, no debug read is busy and the completion ring has a free slot for this job and for the job in the sample slot, if any (with one job in flight, ``(CRING_PROD + 2) mod CRING_SIZE`` and ``(CRING_PROD + 1) mod CRING_SIZE`` both differ from ``CRING_CONS``, and with none the second alone). With a completion ring of two slots, two jobs are therefore never in flight. A descriptor is fetched with one two-beat read, and ``DRING_CONS`` advances when the fetch completes, whatever its outcome. Descriptors therefore enter the build slot one at a time and in ring order, and at most two jobs are in flight. Equal indices mean an empty ring, so at most ``DRING_SIZE`` - 1 descriptors can be pending. The block reads a slot only in its fetch, so the host may rewrite a slot as soon as ``DRING_CONS`` has passed it, even while its job runs. Rewriting ``DRING_BASE_*`` or ``DRING_SIZE`` while descriptors are pending has an undefined outcome. With none pending they may be rewritten, also while a job runs, and the next fetch reads slot ``DRING_CONS`` of the new ring.

Both ring sizes must be set to 2 to 65,536 before the first doorbell, and a ring can later be resized only to a size above both of its indices, because the block's own index (``DRING_CONS``, ``CRING_PROD``) returns to zero only at reset. The host moves its index only forward and keeps it below the size, ``DRING_PROD`` over slots that hold descriptors and ``CRING_CONS`` over records that have been read, so never past ``CRING_PROD``. Any other size or index, including the reset size of zero, has an undefined outcome.

.. list-table:: Descriptor, 16 little-endian words of 32 bits, word 0 at the lowest address
   :header-rows: 1

   * - word
     - bits
     - field
     - valid range
   * - 0
     - 1:0
     - mode: 0 FPS, 1 ball query, 2 kNN
     - 0 to 2
   * - 0
     - 2
     - input format: 0 fp32 records of 16 bytes, 1 int16 records of 8 bytes
     - 
   * - 0
     - 11:8, 15:12, 19:16
     - Morton split sx, sy, sz (cube bits per axis)
     - each 1 to 8, sum 17
   * - 0
     - 31:24
     - scale exponent s, signed
     - any
   * - 1
     - 17:0
     - N, input records
     - 1 to 131,072
   * - 2
     - 17:0
     - M, samples
     - 1 to N
   * - 3
     - 16:0
     - start index
     - below N
   * - 4
     - 6:0
     - K, group size
     - 1 to 64 in ball and kNN modes, ignored in FPS
   * - 5
     - 31:0
     - ball query squared radius r², in quantized units
     - any, ignored in FPS and kNN modes
   * - 6
     - 15:0, 31:16
     - origin ox, oy, signed
     - -32,768 to 0
   * - 7
     - 15:0
     - origin oz, signed
     - -32,768 to 30,720
   * - 8
     - 31:0
     - job tag, returned in the completion record
     - any
   * - 9
     - 31:0
     - input array address
     - 
   * - 10
     - 31:0
     - page coordinate region address
     - 4 KiB aligned (bits 3:0 zero)
   * - 11
     - 31:0
     - page distance region address
     - 4 KiB aligned (bits 3:0 zero)
   * - 12
     - 31:0
     - sample list address
     - 
   * - 13
     - 31:0
     - sample coordinate address
     - 
   * - 14
     - 31:0
     - group table address
     - 
   * - 15
     - 31:0
     - reserved
     - ignored

Bits not listed are ignored. A descriptor with a field out of its valid range, or any of whose six regions passes the top of the 40-bit address space (section Two jobs in flight), is completed with the descriptor error status and causes no other memory access. A descriptor whose fetch returns SLVERR or DECERR on either beat is completed with the bus error status, client 0 and tag zero, and the consumer index still advances. Bit 3 of ``IRQ_STATUS`` is set when the fetch completes, together with the advance of ``DRING_CONS``, so with two jobs in flight it can rise long before the record, which follows the earlier job's.

A job enters the build slot when the sequencer takes its fetched descriptor, at least two cycles after ``DRING_CONS`` advances, which ends the fetch. It starts in that cycle, or, when the region rule holds it back, in the cycle after the earlier job's completion record has an OKAY write response. When that response is an error, the held job keeps ``STATUS`` bit 11 set during the halt and starts in the first cycle in which the queue is no longer halted. ``STATUS`` bit 0 is high while any job has started and not ended. A job ends when the write response of its completion record arrives, in the cycle in which ``CRING_PROD`` advances or the queue halts. An abort that reaches the sequencer before a job's start has no effect on that job. From the start, the cycle count of the record begins, and this holds also for a job that fails its fetch or its descriptor check. ``JOB_TAG`` names the oldest running job and ``ITERATION`` counts its iterations. Both move to a job, with ``ITERATION`` at zero, when it becomes the oldest running job, and for a job that started while an earlier one ran that is when the earlier one ends. When no job runs they keep the values of the last job that ran, so ``ITERATION`` then reads M - 1 for a completed job and zero for one that ended before sampling. A driver therefore takes the result of a job from its record, not from ``ITERATION``.

Completion ring
---------------

Each job produces exactly one 32-byte completion record, written as one beat to ``CRING_BASE + 32 CRING_PROD``. ``CRING_PROD`` advances by one, modulo ``CRING_SIZE``, when the record's write response is OKAY. Every output write of the job has its response before the record is written, so the host sees the outputs when it sees the record. A descriptor is fetched only while the completion ring has a free slot, so at most ``CRING_SIZE`` - 1 records are unread, and the host frees slots by advancing ``CRING_CONS``. ``CRING_BASE_*`` and ``CRING_SIZE`` may be rewritten only once every posted descriptor has its completion record, counting one whose write failed, and every record has been read (``CRING_CONS`` equals ``CRING_PROD``). The next record then goes to slot ``CRING_PROD`` of the new ring. A driver cannot use ``STATUS`` and ``DRING_CONS`` alone for this, because a fetched descriptor is in no slot from the advance of ``DRING_CONS`` until the sequencer takes it. A rewrite at any other time has an undefined outcome.

.. list-table:: Completion record, 8 little-endian words of 32 bits, word 0 at the lowest address
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 31:0
     - job tag (zero for a descriptor fetch error)
   * - 1
     - 7:0
     - status
   * - 1
     - 10:8
     - client code for the bus error status, otherwise zero
   * - 2
     - 31:0
     - admitted points
   * - 3
     - 31:0
     - crop drops
   * - 4
     - 31:0
     - NaN drops
   * - 5
     - 31:0
     - samples written (M for a completed job, zero otherwise)
   * - 6
     - 31:0
     - clock cycles from the job's start to the commit of its status, modulo 2^32
   * - 7
     - 31:0
     - bus error status: bits 31:0 of the start address of the failing burst (client 1 to 6), otherwise zero

Bits not listed are zero. Words 2 to 4 are filled when the whole input has been read, so they sum to N. A job that ends before that, such as one with a fetch or descriptor error, reports zero in all three. The cycle count of word 6 includes the cycles spent paused and the drain after a fault or an abort. For a job that fails its fetch or its descriptor check it covers only the finish phase and can be zero. For any status other than 0 and 1 the output arrays are undefined.

.. list-table:: Status codes
   :header-rows: 1

   * - code
     - status
     - cause
   * - 0
     - completed
     - no drops and no fault
   * - 1
     - completed with drops
     - crop or NaN drops and no other fault, output exact over the admitted points
   * - 2
     - descriptor error
     - a descriptor field out of range
   * - 3
     - bus error
     - SLVERR or DECERR on a read or write of the job
   * - 4
     - cube overflow
     - more than 8,192 non-empty cubes
   * - 5
     - page overflow
     - more than 16,384 pages
   * - 6
     - not enough points
     - the start record was dropped, or fewer admitted points than M
   * - 7
     - aborted
     - abort register written while the job ran

When a completion record's write gets SLVERR or DECERR, ``CRING_PROD`` does not advance, ``CPL_ERR_TAG`` and ``CPL_ERR_STATUS`` capture the record's tag and status, bit 1 of ``IRQ_STATUS`` is set and the queue halts (``STATUS`` bit 2). No descriptor is fetched while the queue is halted. Clearing bit 1 of ``IRQ_STATUS`` resumes the queue. The next record, of the job in the build slot (section Two jobs in flight) or else of the next descriptor, goes into the same completion slot. The failed record is not retried.

Records are written in descriptor order and none is written while the queue is halted, so the failed record belongs to the oldest posted descriptor that has neither a record in the ring nor an earlier failed record. A driver that matches records to descriptors in posting order skips that descriptor, also when ``CPL_ERR_TAG`` reads zero for a descriptor fetch error. ``CPL_ERR_STATUS`` holds word 1 of the failed record, so bits 10:8 name the client of the job's own bus error, not that of the failed write. Words 2 to 7 are lost. The job's outputs were written before its record, as for any job, so its output arrays are valid when the status is 0 or 1. The performance counters, and unless the job failed its fetch or its descriptor check the bus error registers, show that job until the next record's write response, which comes after bit 1 is cleared.

When the completion ring itself answers with an error, every later record fails in the same slot, and bit 1 must be cleared once for each posted descriptor. The bus error registers then name client 5 and the record's own address, unless the job had an earlier error response or failed its fetch or its descriptor check. The ring may still be moved only once every posted descriptor is accounted for, and a driver can shorten the remaining jobs by writing ``ABORT`` as section Abort, checkpoints and debug reads describes.

Abort, checkpoints and debug reads
----------------------------------

Writing 1 to ``ABORT`` ends every running job with the aborted status, each with its own record and in descriptor order. A job that waits in the build slot under the region rule has not started and is not aborted. A job that has already failed in the build slot keeps its status. A job fails for too few points only at its build fence, once every build write has its response, so an abort that reaches the sequencer before then ends it as aborted. The block stops issuing requests for the aborted jobs, lets every outstanding burst finish, and then writes the completion records. The cut-off is one cycle before the block commits a job's status and hands its completion record to the output stage. That is after every output write of the job has its response and before the record's write address is presented, so the output arrays of an aborted job can be complete. An abort that reaches the sequencer at or after the cut-off, or while no job runs, has no effect, so a job never produces two records. A job that fails its fetch or its descriptor check keeps its status. An abort is not held for a later job, even when a descriptor is pending or being fetched. Only bit 0 of ``ABORT`` acts, and writing it as zero does nothing. A posted descriptor cannot be withdrawn. A driver ends all posted work early by writing ``ABORT`` whenever it reads ``STATUS`` bit 0 set, until every posted descriptor has its record.

When an abort and a fault (bus error, cube or page overflow) meet in one job, the record carries the status of the one that reached the sequencer first, and the later one is ignored. A bus error reaches the sequencer some cycles after its response appears on the bus, so the order of an abort and a bus error that come close together is free. Because a bus error in the drain is still captured, ``BUSERR_INFO`` shows whether an aborted job also saw one.

When ``CHECKPOINT`` is enabled with iteration number c, the job pauses after its c-th FPS iteration (the iteration that selects sample c, 1 to M - 1). Before it reports the pause, every modified distance record held on chip is written back to the page distance region. While paused, ``STATUS`` bit 1 and ``IRQ_STATUS`` bit 2 are set and the debug window may be used. ``ITERATION`` then reads c. At the pause, samples 0 to c - 1 have been used as centers, and sample c, already selected, keeps its live D. Writing ``RESUME`` continues the job. Both bits stay set until a ``RESUME`` or ``ABORT`` write ends the pause, and a read issued after that write's response has been taken finds them clear. A handler that leaves the job paused therefore clears bit 2 of ``IRQ_ENABLE``, because ``irq_o`` otherwise stays high for the whole pause. ``CHECKPOINT`` is not changed by a job, so it applies to every following job until it is rewritten, and a value of c outside 1 to M - 1 never pauses a job. A checkpoint at the last iteration pauses before the job's distance records are discarded, so it shows the final state. Written while a job runs and is not paused, a value c pauses the job after iteration c if ``ITERATION`` was below c - 1 when the write took effect, and does not if it was c or more. With iteration c in progress (``ITERATION`` at c - 1) the outcome is undefined. A driver that reads ``ITERATION`` after the write's response and finds it below c - 1 can rely on the pause. These rules concern the job in the sample slot. A job that has not entered the sample slot when the write takes effect pauses after iteration c whenever c lies in 1 to M - 1.

A debug read is started by any write to ``DBG_CTRL`` (whatever its strobes), after setting ``DBG_ADDR``. The select takes the strobed bytes of the write as in any register, and the read uses the select as updated, so a write with no strobed byte repeats the last select. It is served while no descriptor is being fetched and either both slots are empty or the job in the sample slot is paused, also while another job builds in the build slot. Otherwise it completes at once with the refused bit set. A descriptor is being fetched from the start of its read until the sequencer takes it into the build slot. The tables read are those of the sample slot's bank, which belongs to the job in the sample slot or to the last job that was there. A read that starts in the cycle in which a fetch would start is served, and the fetch waits until the read completes. Starting a read clears the done, refused and bus error bits of ``DBG_STATUS``, and at most one of bits 0 to 3 is set at a time. A write to ``DBG_CTRL`` while a read is busy updates the select but starts nothing. A write to ``DBG_ADDR`` while a read is busy does not change the busy read, which returns the data of the address it started with, and the new address is used by the next read. Selects 12 to 15 complete at once with the done bit set and zero data. A bus error on a page distance read sets only bit 3 of ``DBG_STATUS`` and ends no job. The data registers keep their values until a read completes with the done bit, and data are right-aligned in ``DBG_DATA0`` to ``DBG_DATA2``. The page distance read uses the page distance region of the job in the sample slot or of the last job that was there, and no region (address zero) when that job had a descriptor fetch error. For a job that failed its descriptor check it is the page distance address of the rejected descriptor, which may give the bus error bit.

``DBG_ADDR`` must be below the number of entries of the selected table. Beyond it the data are undefined, and a page distance read goes to memory past the page distance region. ``RESUME`` and ``ABORT`` act at once also while a read is busy, and the read then completes with undefined data. A driver therefore starts a debug read only while the job is paused or once every descriptor it has posted has its completion record, and waits for ``DBG_STATUS`` bit 0 to clear before it writes ``RESUME`` or ``ABORT``. While a job is paused with the build slot empty, the next descriptor can be fetched, and a read refused then is served when started again once ``STATUS`` bit 9 is set.

.. list-table:: Debug tables
   :header-rows: 1

   * - select
     - table
     - address
     - entries
     - data
   * - 0
     - occupancy bitmap
     - word (cube code >> 6)
     - 2,048
     - 64 bits, bit ``c & 63`` set when cube c holds a point
   * - 1
     - occupancy pointer
     - cube code
     - 131,072
     - 13-bit page-table index of the cube, defined only where its bitmap bit is set
   * - 2
     - page table
     - page-table index
     - 8,192
     - bits 47:0 tail box, bits 52:48 tail fill (1 to 16), bits 66:53 tail page, bits 80:67 head page
   * - 3
     - next page
     - page
     - 16,384
     - 14-bit next page of the chain, defined only for a page that is not a tail
   * - 4
     - page box
     - page
     - 16,384
     - 48-bit box: x min 7:0, x max 15:8, y min 23:16, y max 31:24, z min 39:32, z max 47:40
   * - 5
     - hierarchy level 0
     - page
     - 16,384
     - 49-bit key of the page's block maximum
   * - 6
     - hierarchy level 1
     - level-0 word (page >> 4)
     - 1,024
     - 49-bit key
   * - 7
     - hierarchy level 2
     - level-1 word (page >> 8)
     - 64
     - 49-bit key
   * - 8
     - hierarchy level 3
     - level-2 word (page >> 12)
     - 4
     - 49-bit key
   * - 9
     - top
     - ignored
     - 1
     - 49-bit top key
   * - 10
     - leaf point
     - page
     - 16,384
     - 41-bit coordinates of the page's block-maximum point: x 14:0, y 29:15, z 40:30
   * - 11
     - page distance record
     - page × 16 + slot
     - 262,144
     - 32-bit biased distance D of the slot, read from the page distance region through the memory master

Pages, cubes and page-table indices are allocated in the order in which points arrive, so the testbench must derive its expectations from the invariants rather than from fixed numbers: every admitted point is in exactly one slot of exactly one page of its own cube's chain, every hierarchy entry equals the maximum of the 16 entries below it, and every live D equals one plus the minimum squared distance to the samples used as centers so far.

Quiescence and power
--------------------

The block gates the clock of each internal unit while it has no work. During reset every unit clock runs, so that every register takes its reset value at a clock edge whatever its state at power-up. While no job runs and no register access is in progress, no register outside the register block and the Q-Channel logic changes state and every SRAM is disabled.

``QACTIVE`` is high while any of the following holds, and low otherwise:

* a descriptor is pending (``DRING_PROD`` differs from ``DRING_CONS``) or being fetched,
* either slot holds a job, including one that waits under the region rule,
* a debug read is busy,
* a memory transaction is outstanding,
* a register access is in progress, from the cycle its address or data is taken until its response has been taken,
* any of ``s_axil_awvalid``, ``s_axil_wvalid`` and ``s_axil_arvalid`` is high.

The last term is combinational from the inputs, so a register access arriving while the clock is stopped raises ``QACTIVE`` without a clock edge.

``QREQn`` is synchronized inside the block by two flops, and every decision below uses the synchronized value. From the cycle the synchronized request is low, no new descriptor fetch starts. The block then answers once: it accepts (``QACCEPTn`` low) when ``QACTIVE`` is low in that cycle, and otherwise denies (``QDENY`` high). In the stopped state (accepted) the AXI4-Lite ready outputs are held low, so an access waits without being lost, and the host's controller is expected to restart the clock when it sees ``QACTIVE``. The handshake then follows the Q-Channel protocol: after ``QREQn`` rises, ``QACCEPTn`` rises (or ``QDENY`` falls) and the block runs again. A doorbell written in the same cycle in which the synchronized request falls is registered but fetched only after the request is withdrawn, and it keeps ``QACTIVE`` high. A controller may keep ``QREQn`` low after a deny. The running job then continues to its completion record, but no descriptor is fetched until ``QREQn`` rises. Register accesses and debug reads are served as usual while the request is denied.

The Q-Channel leaves reset in run. The controller must reset its side of the channel together with the block and hold ``QREQn`` high until ``rst_ni`` has risen. A reset while the clock is stopped needs the clock restarted in any case, because the reset must see a rising edge of ``clk_i``. The state of the channel after a reset with ``QREQn`` low is undefined.

Input records and quantization
------------------------------

Record i of the input array is at ``input + 16 i`` (fp32) or ``input + 8 i`` (int16). Every field is little-endian. The block reads the input array only while the job is in the build slot, so the host must keep it unchanged from the doorbell until the job has ended, or until a read of ``JOB_TAG`` returns the job's tag and a later read of ``STATUS`` shows bits 6:4 at 3, 4 or 5. The job has then left the build slot or ended. Phase 6 does not suffice, because a job stopped in the build slot by a halt shows it while it drains and reads its input again after the resume. The build slot's registers never show the end of the input read either. When bit 1 of ``IRQ_STATUS`` is cleared while such a job drains, it shows phase 7 in ``STATUS`` bits 14:12, with bits 2 and 11 clear, in the cycle before it builds again. The test holds only when no other job can show the same tag in ``JOB_TAG``, so the job's tag must not be zero, the tag shown for a descriptor fetch error, and must differ from the tag of every earlier job that had not ended at the doorbell and from the value ``JOB_TAG`` held then. A driver that reuses inputs this way therefore gives every job a tag of its own. Two jobs may read the same input array.

.. list-table::
   :header-rows: 1

   * - format
     - bytes 0 to 3
     - bytes 4 to 7
     - bytes 8 to 11
     - bytes 12 to 15
   * - fp32
     - x (IEEE single)
     - y
     - z
     - intensity, ignored
   * - int16
     - x (bytes 0, 1), y (bytes 2, 3)
     - z (bytes 4, 5), intensity (bytes 6, 7), ignored
     - 
     - 

An fp32 coordinate v is quantized to ``q = round(v × 2^s) − o``, where s is the signed scale exponent, o the axis's origin, and the rounding is to the nearest integer with ties to even, computed exactly. This equals ``nearbyint(ldexp(v, s)) − o`` in C under the default rounding mode. An int16 coordinate is quantized to ``q = v − o``. A record is a NaN drop when any of its three coordinates is a NaN or an infinity. Otherwise it is a crop drop when x or y falls outside ``[0, 32767]`` or z outside ``[0, 2047]``. Every other record is admitted. The index of a point is its record's position in the input array, counting dropped records, so every index in the output refers to the input array.

Sampling
--------

All distances are exact squared Euclidean distances between quantized points, at most 2,151,542,787. Sample 0 is the start index. Each further sample is the admitted point, not yet sampled, with the largest distance to the set of samples so far, and ties go to the lowest input index. A point with the same coordinates as a sample has distance zero and stays eligible, so M may exceed the number of distinct points. The sample list holds M 32-bit indices at the sample list address, and the sample coordinates hold M records of 8 bytes at the sample coordinate address, each ``{x + ox, y + oy, z + oz, 0}`` as four int16 values. The coordinates are therefore in the int16 input format, and a following job may read them as its input with the same origin.

Grouping
--------

In ball-query mode, row j of the group table lists the indices of the admitted points within squared distance r² of sample j (a point at exactly r² is included), the K smallest indices in ascending order. When fewer than K points qualify, the row is padded with its first index. The sample itself always qualifies. No squared distance exceeds 2,151,542,787, so any r² from that value up, 0xFFFFFFFF among them, includes every admitted point.

In kNN mode, row j lists the K admitted points nearest to sample j, ordered by distance and then by index, so a row starts with the sample or with a duplicate of it that has a lower index. When fewer than K points are admitted, the row is padded with its first index.

The group table holds M rows of K 32-bit indices at the group table address, row j at ``group + 4 K j``. The grouping phase reads its centers back from the sample coordinates in memory.

Page regions
------------

The two page regions are scratch space owned by the block during a job. Their contents are visible through the debug window and in memory while a job is paused, and they are specified here so that a testbench can check the build invariant.

.. list-table::
   :header-rows: 1

   * - region
     - layout
   * - page coordinates
     - 16,384 records of 128 bytes. Slot i of page p is the 64-bit word at ``base + 128 p + 8 i``, with x in bits 14:0, y in 29:15, z in 40:30, the input index in 57:41 and zero above
   * - page distances
     - 16,384 records of 64 bytes. Slot i of page p is the 32-bit biased distance D at ``base + 64 p + 4 i``

The biased distance D of a slot is ``d + 1`` for a live point whose squared distance to the samples used as centers so far is d, 0xFFFFFFFF before the first update, and zero once the point has been sampled and used as a center. Slots beyond a page's fill hold no point. Each page holds points of one Morton cube only.

The cube of a point is found from its cube coordinates ``cx = x >> (15 − sx)``, ``cy = y >> (15 − sy)`` and ``cz = z >> (11 − sz)``. The Morton code interleaves their bits from bit 0 upward in rounds: round i contributes bit i of cx, then of cy, then of cz, each only while i is below that axis's split. The code has ``sx + sy + sz`` = 17 bits.

A page box holds, per axis, the smallest and largest in-cube offset of the page's points (the coordinate's low ``w − s`` bits, with w the axis width and s its split), each shifted right by ``max(0, w − s − 8)``.

The max hierarchy key of a page is ``{D, ~index}`` (49 bits) of its slot with the largest such key, where empty slots count as zero.

Performance counters
--------------------

Each job's events are counted apart from the other job's, from its start to its completion record's write response, and wrap at 2^32. The registers show the counts of the job whose completion record was written last. They take them at the clock edge that advances ``CRING_PROD`` or halts the queue, which is also the edge that raises the completion interrupt, so a read that follows the interrupt sees the final values, and they hold them until the next record. A job that runs alone with nothing before it in flight therefore reads as in release 1.0. The phases below are the job's own. Its clear and build phases run from its start to its first sampling iteration, and include its waits in the build slot and the clear of the sampling state when it enters the sample slot. A drain in either slot counts as the drain phase. A job that fails its fetch or its descriptor check has only a finish phase, as in release 1.0.

.. list-table::
   :header-rows: 1

   * - index
     - offset
     - counts
   * - 0
     - 0x100
     - cycles in the clear and build phases
   * - 1
     - 0x104
     - cycles in the sampling phase
   * - 2
     - 0x108
     - cycles in the grouping phase
   * - 3
     - 0x10C
     - cycles in the finish and drain phases
   * - 4
     - 0x110
     - bytes read in the clear and build phases
   * - 5
     - 0x114
     - bytes read in the sampling phase
   * - 6
     - 0x118
     - bytes read in the grouping phase
   * - 7
     - 0x11C
     - bytes written in the clear and build phases
   * - 8
     - 0x120
     - bytes written in the sampling phase
   * - 9
     - 0x124
     - bytes written in the grouping phase
   * - 10
     - 0x128
     - distance evaluations (filled slots processed by the lanes in FPS)
   * - 11
     - 0x12C
     - page cache hits
   * - 12
     - 0x130
     - page cache misses
   * - 13
     - 0x134
     - FPS iterations completed
   * - 14
     - 0x138
     - cycles of the job
   * - 15
     - 0x13C
     - bytes written in the finish and drain phases

Counters 0 to 3 add up to counter 14. Bytes read count 32 per read beat, and bytes written count the strobed bytes of each write beat, each for the job of the client's slot. Descriptor fetches and debug reads count for no job. Counter 15 therefore includes the 32 bytes of the job's completion record, because the record is written in the finish phase. Reads in the finish and drain phases are not counted. The sampling phase runs from the end of the build fence to the last sample, so counter 5 is the memory traffic of the sampling loop.

Two jobs in flight
------------------

A job passes through two slots. It holds the build slot from the cycle the sequencer takes its descriptor until its build has finished, every build write has its response, the sample slot is free and the queue is not halted, and it then holds the sample slot until its completion record's write response. The next descriptor is fetched once the build slot is empty, so a job's build can run while the job before it samples and groups. At most two jobs are in flight, and their completion records are written in descriptor order. The on-chip tables of the build have two banks, so the two jobs never share them.

The two jobs share memory, so a job's build may start before the earlier job's completion record only if its input array and both page regions are disjoint from the earlier job's two page regions and three output arrays. Each region is a half-open interval of byte addresses at its largest extent:

.. list-table::
   :header-rows: 1

   * - region
     - start
     - size in bytes
   * - input array
     - input address
     - 16 N (fp32) or 8 N (int16)
   * - page coordinates
     - page coordinate region address
     - 2 MiB (16,384 records of 128 bytes)
   * - page distances
     - page distance region address
     - 1 MiB (16,384 records of 64 bytes)
   * - sample list
     - sample list address
     - 4 M
   * - sample coordinates
     - sample coordinate address
     - 8 M
   * - group table
     - group table address
     - 4 M K in ball and kNN modes, none in FPS

Two regions overlap when each starts below the other's end, and regions that only meet, one ending at the byte where the other starts, do not. A region of size zero overlaps nothing. The six regions of one job must not overlap one another. Every start is a multiple of 256 bytes and every size a multiple of 4, so the smallest overlap is 4 bytes. A descriptor whose region passes the top of the 40-bit address space (start plus size above 2^40) gets the descriptor error status, so every region is one interval. Otherwise, when any of the fifteen pairs overlaps, the new job waits in the build slot (``STATUS`` bit 11), issues no memory request and has not started until the earlier job's completion record has its write response. A chained job, which reads the earlier output as its input, and a driver that reuses one scratch area therefore run one after the other as in release 1.0, and a driver that alternates two scratch areas gets the overlap. The held job starts also when the earlier job failed or was aborted, and it cannot be aborted before it starts, so a driver discards the result of a chained job whose earlier job did not complete with status 0 or 1. The rule compares only with the job in flight when the new descriptor is checked. A job that fails its fetch or its descriptor check holds no region and is never held back. Two jobs may read the same input array.

The rule in three examples, with addresses in bytes and an earlier FPS job A with M = 1,000 whose sample list starts at 0x10_0000 (ending at 0x10_0FA0):

* Job B's input array starts at 0x10_0F00, below A's sample list end. The pair overlaps, so B waits for A's record before its build starts.
* Job B's input array (fp32, N = 4,096, 65,536 bytes) starts at 0x10_1000, above A's sample list end, and B's page regions lie elsewhere. No pair overlaps, and B builds while A samples.
* Job B's page coordinate region starts at 0xFF_FFF0_0000. It would end 1 MiB above the top of the address space, so B is completed with the descriptor error status and makes no memory access.

Faults belong to a slot. A bus error on the input read or a build write, a cube or page overflow and too few points end the job in the build slot. A bus error on the readback, a cache fill or write-back or an output write ends the job in the sample slot. The other job goes on. A job that fails in the build slot, or fails its fetch or its descriptor check, waits there until the sample slot is free and the queue is not halted. It then enters the sample slot with no clear, only to write its completion record after the earlier job's, so ``STATUS`` bit 10 is set and bits 6:4 read 5 while the record is written. The debug window afterwards reads that job's bank and page distance region, whose contents are undefined. Because the record can follow the earlier one within a few hundred cycles, it carries what a driver needs of a bus error: the client in word 1 and bits 31:0 of the failing burst's start address in word 7. Every burst starts inside one of the job's regions that the client addresses (table Client codes), and no region reaches 4 GiB, so the whole address lies in such a region and has bits 31:0 equal to word 7, also in a region that crosses a 4 GiB boundary.

The bus error registers and the performance counters are loaded when each record's write response arrives, so the next record can replace them while an interrupt handler reads them. A handler that needs them reads ``CRING_PROD`` before them and ``CRING_PROD`` and ``IRQ_STATUS`` after them. When both ``CRING_PROD`` reads return P and ``IRQ_STATUS`` bit 1 is clear, no record was written between the reads, and the registers show the last record written. That is the record in slot P - 1, unless a record write has failed since it and the queue has been resumed. Otherwise the registers of a record may have been replaced, and a bus error that ended its job is still in the record itself (words 1 and 7).

When a completion record's write fails, the queue halts as in release 1.0. A job that is building in the build slot is stopped and drains, with its outstanding bursts answered. When the host clears ``IRQ_STATUS`` bit 1, the job starts its build again from the copy of its descriptor taken at the fetch, and the ring slot is not read again. Bit 1 may be cleared while the job still drains, and the build then starts again when the drain ends. The restart is a new start, so the cycle count of its record, its performance counters and its bus error capture begin again there, and an error response in the drain is not kept. A job that has finished its build, failed, or waits under the region rule stays in the build slot and continues after the resume. ``BUILD_TAG`` names that job while the queue is halted. Because a job held under the region rule starts as soon as bit 1 is cleared, a driver reads what it needs of the earlier job's outputs before it clears the bit. An abort during the halt ends the job in the build slot if it has started, also one stopped for the restart, and its record, with the aborted status or the status of its earlier failure, is written after the resume into the failed record's slot. A job taken in the cycle of the failing response has started but issued nothing. It builds after the resume with its cycle count begun again there, as for a restart, and when it is aborted during the halt its count covers the cycles since it was taken.

A checkpoint pauses only the job in the sample slot, and the build slot goes on. The debug window then reads the tables of the paused job. A job's input array may be reused before its record under the rule of section Input records and quantization.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - doorbell (``DRING_PROD`` write) and a falling synchronized ``QREQn`` in the same cycle
     - the doorbell is registered, the request is denied, the fetch starts after ``QREQn`` rises
   * - register access while quiescent (clock stopped)
     - ``QACTIVE`` rises combinationally, the access waits with its ready low until the clock runs and the Q-Channel returns to run
   * - abort before the cut-off of the completion record
     - one record, status aborted
   * - abort after the last output write's response but before the cut-off
     - one record, status aborted, the output arrays may be complete
   * - abort at or after the cut-off of the completion record
     - no effect, one record with the committed status
   * - abort while no job runs
     - no effect, also on a descriptor that is pending, being fetched or fetched later
   * - abort of a job that fails its fetch or its descriptor check
     - no effect, one record with the bus error or descriptor error status
   * - abort and a bus error, cube overflow or page overflow in the same job
     - the status of the one that reached the sequencer first, free when they come close together, and a bus error in the drain is still captured in ``BUSERR_INFO``
   * - abort while paused
     - one record, status aborted
   * - doorbell for a further job while a job runs, with or without an abort of the running job
     - the doorbell is registered and the further job is fetched once the build slot is empty. An abort that reaches the sequencer before the further job starts does not abort it
   * - abort with two jobs running
     - two records in descriptor order, each with status aborted, or with the status of a fault that reached the sequencer first for that job
   * - abort while the build slot's job waits under the region rule
     - the running job is aborted, the waiting job starts after its record and runs normally
   * - fault (bus error, overflow, too few points) of the job in one slot while the other slot runs
     - only the faulting job ends, with its status. The other job is unaffected, and the records stay in descriptor order
   * - bus errors in both slots within a few cycles
     - each job ends with the bus error status and its own client and word 7, in descriptor order
   * - completion record write error while a job builds in the build slot
     - the queue halts, the building job is stopped with every burst it started answered, and it starts its build again from its fetched descriptor when ``IRQ_STATUS`` bit 1 is cleared. Its record then goes to the same completion slot as in release 1.0. A job that had finished its build or failed, or that waits under the region rule, waits for the queue and keeps its state
   * - abort while the queue is halted
     - a started job in the build slot is aborted, or keeps the status of its earlier failure, and its record is written into the failed record's slot after the resume. A job that waits under the region rule is not aborted
   * - debug read error while the sample slot's job is paused and another job builds
     - ``DBG_STATUS`` bit 3, no job ends
   * - quiescence request while either slot holds a job
     - denied
   * - full completion ring
     - no descriptor is fetched until the host advances ``CRING_CONS``, and one free slot lets exactly one job run
   * - quiescence request while a descriptor is pending but held back (full completion ring or halted queue)
     - denied
   * - quiescence request while the queue is halted, with no descriptor pending or being fetched and both slots empty
     - accepted
   * - quiescence request kept low after its deny
     - the running job completes, no descriptor is fetched until ``QREQn`` rises
   * - quiescence request while a debug read is busy or a register response has not been taken
     - denied
   * - register access or debug read while a quiescence request is denied and held
     - served as usual
   * - reset with ``QREQn`` low
     - undefined Q-Channel state
   * - debug read while a job runs and is not paused
     - refused at once, no effect on the job
   * - debug read started while a descriptor is being fetched or before its job starts
     - refused at once, no effect on the fetch or the job
   * - debug read started in the cycle in which a descriptor fetch would start
     - served, the fetch starts after the read completes
   * - ``RESUME`` or ``ABORT`` while a debug read is busy in a pause
     - acts at once, the read completes with undefined data
   * - ``DBG_CTRL`` written while a debug read is busy
     - the select is updated, no second read starts, the busy read completes with its own data
   * - ``DBG_ADDR`` written while a debug read is busy
     - the busy read completes with the data of its own address, the next read uses the new address
   * - doorbell while a debug read is busy
     - the doorbell is registered, the fetch starts after the read completes
   * - ``IRQ_STATUS`` bit 3 written as one in the cycle in which a further fetch error sets it
     - free, the error is also in that descriptor's completion record
   * - register read and register write outstanding together
     - the read returns the value from before or after the write
   * - write to a read-only register or an unlisted offset while a job runs
     - ignored, OKAY response, no effect on the job
   * - ``DRING_PROD`` or ``CRING_CONS`` written while a job runs
     - no effect on the job, the new index is used at the next fetch
   * - SLVERR or DECERR on a descriptor fetch
     - record with bus error, client 0, tag zero, consumer index advances, the queue does not halt, the response is not captured in ``BUSERR_INFO``
   * - SLVERR or DECERR on a completion record write
     - producer index holds, queue halts until ``IRQ_STATUS`` bit 1 is cleared, the next job's record takes the same slot. The response is captured in ``BUSERR_INFO`` when it is the job's first error response and the job passed its fetch and its descriptor check
   * - a second bus error in the same job
     - ignored, the first is captured
   * - ``CHECKPOINT`` written while paused
     - takes effect from the next iteration, so a value at or below the current iteration never pauses the job again
   * - ``CHECKPOINT`` set to c while a job runs and is not paused
     - pause after iteration c if ``ITERATION`` was below c - 1 at the write, none if it was c or more, undefined at c - 1
   * - ``RESUME`` while not paused
     - no effect
