Page cache protocol models
==========================

The page cache (``hfps_pcache``) and its traffic through the memory port are model-checked in Murphi. Two models are kept in ``model/``. ``pcache_msgs.m`` describes the cache one message at a time: request lookup, MSHR allocation, fills, secondary requests, pins and rets, victim write-back, flush and drop, the memory's responses with and without errors, and the discard and drain that follow a fatal cause. ``pcache_pipe.m`` describes the cache pipeline cycle by cycle, with the tables and stage registers of ``hfps_pcache`` and only the stalls and bypasses listed under `Decisions`_. Both are run by ``model/run.sh`` (``make model``), which is not part of CI.

Model contents
--------------

A page's distance record is the only data that changes, so both models track it as a freshness flag on every copy: the line banks, the write-back buffer, a write burst on the bus and the memory. A ret with ``write`` set makes the line's copy fresh and every other copy of that page stale. Coordinate records never change and are tracked only by the page whose record a bank holds.

The memory port is modelled as one table of outstanding bursts per client, indexed by local ID (fill reads by MSHR and record kind, write-backs by write-back entry). A response is matched to its client and local ID, and a response that the receiving state does not expect is an error. The memory serves a read and commits a write at the moment it responds, and responses of different IDs come back in any order, so a read may overtake a write to the same address and two writes may commit in either order.

In the ``pcache_msgs_fatal`` run any response may be an error, and discard may rise in any state, because any unit's fatal cause raises it. A read or a write-back is presented to the port and taken by it in two steps, and a presented request stays until it is taken, also under discard. In ``pcache_msgs`` the port takes it at once, which without discard changes no outcome. Under discard the cache starts nothing and drops what arrives, and the drain ends with the clear, which returns the cache to its reset state for the next job. The bus tables are not cleared, so a response that is still owed at the clear reaches a cache that expects none and is reported. The records of a job are not checked after an error or under discard, because such a job reports no samples. Its freshness flags are then all set, which keeps the lost job's states from multiplying.

.. list-table::
   :header-rows: 1

   * - run
     - size
     - environment
   * - ``pcache_msgs``
     - 2 lines, 2 MSHRs, 3 pages, 2 write-back entries, 3 requests in flight
     - any interleaving of requests, fills, rets with and without ``write``, flushes and a drop
   * - ``pcache_msgs_fatal``
     - as ``pcache_msgs``
     - as ``pcache_msgs``, with error responses to fills and write-backs, discard at any time, and the drain and clear
   * - ``pcache_pipe``
     - 2 lines, 2 MSHRs, 3 pages, 2 write-back entries, 2 waiters, 2 requests in flight, one-beat records
     - in every cycle any request, ret, read beat, write response and bus backpressure
   * - ``pcache_pipe_flush``
     - 1 line, 1 MSHR, 2 pages, otherwise as ``pcache_pipe``
     - as ``pcache_pipe``, with flush and drop

The pipeline model holds a request register, the registered tag match, the action stage with the victim chosen a cycle ahead, a one-entry hit queue, the waiter table, the delivery read and a two-entry output queue in front of lanes that hold two deliveries, the ret register, the fill beat register, the two read issue stages, the copy queue, the copy read stage, a one-entry write-back buffer with its address and data phases, and the write-back table. A drop is offered only between phases, with no request in flight, nothing pinned and no MSHR busy. In the message model a drop ends the phase, and no request follows it.

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - models
   * - a page is held by at most one line
     - both
   * - a filling line has exactly one MSHR, and that MSHR fills the page the line is tagged with
     - both
   * - the pin count equals the requests holding the line, and a ret always finds its line pinned
     - both
   * - a fill writes only a filling line, after the victim's record has been copied
     - both
   * - a write-back copies the record of the page it writes back
     - both
   * - a refill, and every delivery, carries the latest record of its page
     - both
   * - a delivery carries every ret accepted before its line is read
     - pipe
   * - the registered tag match names the line that holds the page, or no line when the page is not cached
     - pipe
   * - a victim is replaceable when the action stage uses it
     - pipe
   * - memory is up to date for every page that has no dirty line and no write-back in flight
     - msgs
   * - a local ID is never reused while its burst is outstanding
     - both
   * - no read beat or write response of a job arrives after its clear
     - msgs
   * - every request is delivered and returned, and every fill and write-back completes
     - msgs (liveness), both (deadlock)
   * - every drain ends
     - msgs (liveness and deadlock)

In the pipeline model a page given up by a drop while dirty is not checked again until the next ret writes it. In ``pcache_msgs_fatal`` the record checks (the latest record on a refill and a delivery, and memory up to date) apply only until the first error response or discard of a job, and every other check applies throughout. The liveness of requests holds trivially there, because discard and the clear can end every job, so it is checked only by ``pcache_msgs``, which has no errors and no discard.

Decisions
---------

The following rules were fixed while writing the models, and the RTL follows them.

1. A line is tagged with its new page when the miss allocates it, and the line stays in the filling state until the last beat of its fill is written. A second request for that page finds the filling line and joins its MSHR, so the tag lookup covers both hits and secondary requests.
2. A refill does not issue its reads while any write-back of the same page has no write response.
3. A write-back of a page does not present its address while an earlier write-back of the same page has no response. Without this rule a page that is flushed, written again and evicted has two writes in flight, and the memory can commit the older one last.
4. A fill does not issue its reads until the victim's distance record has been read into the write-back buffer.
5. A line with a copy pending is neither chosen as a victim nor flushed again, so each line has at most one copy pending and rule 4 can wait on a per-line flag.
6. A ret is registered and written in the next cycle. A distance fill beat has the banks' write port first, and the ret waits.
7. A delivery does not read a line while a ret with ``write`` for that line is registered and not yet written.
8. A copy read has the banks' read port first, and no delivery is read in that cycle.
9. While a flush runs, a miss takes no dirty victim, so the flush and the lookup never allocate a write-back in the same cycle. A ret written in the same cycle as the flush's allocation keeps the line dirty, which costs at most one extra write-back.
10. A drop invalidates every line that is not filling and leaves pins alone. It is only used between phases.
11. The lookup takes two stages. The tags are matched against the request at the head of the request FIFO and the result is registered, and the action stage then hits, joins or allocates on that registered result. The line table changes only in the action stage.
12. A request matched in the cycle in which the action stage allocates is corrected as it is registered. If it asks for the page being allocated, it is registered as found in the victim line and joins that fill. If it matched the victim line, it is registered as not found and misses.
13. The victim is chosen a cycle ahead from the registered line state, among lines that are not filling, pinned or copying. The victim is kept until a miss takes it or a hit, join or flush claims its line. The next one is searched among the other lines, leaving out the line of a hit or join in the action stage, whether or not it completes, and every line that a running flush may write back. A victim is therefore never chosen twice.
14. Invalid lines are taken first, then clean lines, then dirty lines. Within that order the choice goes round from the line after the last one allocated.
15. A new miss whose victim is clean and whose page has no write-back in flight goes straight into the first read issue stage when no older MSHR is eligible.
16. The flush line is chosen a cycle ahead from the registered line state, without the line offered in the choosing cycle, and it is checked again when it is used.
17. A hit held back by a ret of its line does not hand its turn to a waiter.

The message model adds the following for errors and the drain. The RTL follows them as well.

18. An error response ends its burst for the cache as an OKAY response does. A fill keeps the beats it is given and its line becomes valid, and a write-back entry is freed and releases the refills and write-backs that wait for it. The memory port captures the error and the sequencer raises discard later, so the cache serves requests from the bad record until then.
19. A write with an error response leaves the record in memory unknown, whether it was written or not.
20. Under discard the cache drops every request, issues no read, copies no record to the write-back buffer, presents no write-back, runs no flush and reads no line for delivery. The beats of a fill are taken and dropped, so its line stays filling until the clear. A ret unpins its line and its ``write`` is ignored. Write responses free their entries as usual.
21. The drain ends once the cache presents no request, owes no read beat and expects no write response. A write-back whose address was never presented does not hold it, because the clear removes that work. The next job starts with every record in memory up to date, because the build writes them.
22. The model obeys discard at once. The cycle in which a unit may still act on a discard that it registers first is left to the RTL tests.

Findings
--------

Rules 2 to 5, 7, 12, 13 and 21 each guard a failure that the checker reports when the rule is removed. ``model/run.sh`` applies each removal to a copy of the model and fails unless the checker reports it. Every finding of rules 2 to 13 has a directed test in the page cache testbench.

.. list-table::
   :header-rows: 1

   * - rule removed
     - counterexample
     - test
   * - 2
     - a dirty page is evicted and requested again, and the refill is served before the write-back commits, so the refill sees the stale record
     - ``pcache_refill_wb``
   * - 3
     - a dirty page is flushed, hit and written again, then evicted, and the memory commits the eviction's write first and the flush's write last
     - ``pcache_two_wb``
   * - 4
     - the fill of a dirty victim's line arrives before the copy and overwrites the record that was to be written back
     - ``pcache_copy_race``
   * - 5
     - a flushed line is re-dirtied and evicted while its flush copy is pending, the first copy clears the wait, and the fill overwrites the record before the second copy
     - ``pcache_copy_race``
   * - 7
     - a page is requested again while its first delivery is in the lanes, and its line is read for the second delivery after the first ret has been accepted but before it is written, so the second delivery misses that ret
     - ``pcache_ret_hazard``
   * - 12, page allocated
     - two requests for one uncached page arrive back to back, the second is matched before the first allocates, and the action stage finds the page cached in a line it was told is free
     - ``pcache_back_to_back``
   * - 12, victim line
     - a request for a cached page follows a miss that evicts that page, and the action stage hits a line that now holds the new page
     - ``pcache_back_to_back``
   * - 13
     - two misses arrive back to back, and the second takes the victim that the first has just allocated
     - ``pcache_back_to_back``
   * - 21, reads left out of the drain
     - a miss's read is taken by the port, discard rises, the drain ends before the read beats, and a beat reaches the cleared cache
     - ``drain_fill``
   * - 21, write responses left out of the drain
     - a flush's write-back is taken by the port, discard rises, the drain ends before the write response, and the response reaches the cleared cache
     - ``drain_writeback``, ``pcache_discard_wresp``
   * - 21, unpresented write-backs kept in the drain
     - a flush allocates a write-back, discard rises before its record is copied, and the drain never ends
     - ``pcache_discard_unissued``

With errors and discard added, the model with every rule in place reports no error. Under discard the write-back unit of ``hfps_pcache`` holds ``busy_o`` high from the cycle the port takes a write-back's address until its write response arrives, as rule 21 and the drain rule of the design manual's conventions require. Its assertion ``a_rsp_owed`` fails if a write response arrives for an address that was not taken or while the unit's ``bus_busy_o`` is low. Both unit tests watch ``busy_o`` against the cache's own bus traffic in every cycle of the drain. ``pcache_discard_wresp`` flushes dirty lines with write responses delayed by 200 cycles and raises discard while responses are owed, so ``busy_o`` must stay high until the last response. ``pcache_discard_unissued`` raises discard before the first write-back address is presented and while an address is held, so ``busy_o`` must fall once no presented address, data beat or response is left, although records that were never presented remain.

Limits
------

Both models cover FPS mode only. Grouping reads no distance record and writes none back, so it adds no ordering. The pipeline model leaves out clear, discard and error responses, and both leave out query tags and slot masks, and the other clients of the memory port, whose IDs are kept apart by the client field. The message model sends a write-back's data beats in the step in which the port takes its address, and it obeys discard at once (rule 22). The pipeline model is cut down to finish within five minutes. Its queues hold one or two entries instead of the RTL's depths, the write-back buffer holds one record instead of four, and the request FIFO is a single register. Both records are one beat long, so a fill or a write-back never has a record half written. A run with the two-beat distance record of the RTL, before the victim and flush rules took their final form, found no error in 972,815 states but took six minutes. Flush and drop are checked only at the one-line size, so a flush never meets a second line's fill there. The message model keeps the lowest-index victim choice, because it has no pipeline stage in which a choice could be stale.

Every run below finishes without error, and every seeded fault of `Findings`_ is reported. The times were taken by ``make model`` on the models and RTL of release 1.1, with the checker's default of eight threads on an eight-core machine that other jobs kept loaded at a load average of about 23, and the whole target took 478 seconds. The state counts are those of release 1.0, whose models are unchanged, and the release 1.0 run took 474 seconds.

.. list-table::
   :header-rows: 1

   * - run
     - states
     - seconds
   * - ``pcache_msgs``
     - 198,044
     - 18
   * - ``pcache_msgs_fatal``
     - 850,576
     - 87
   * - ``pcache_pipe``
     - 460,949
     - 97
   * - ``pcache_pipe_flush``
     - 261,801
     - 40
