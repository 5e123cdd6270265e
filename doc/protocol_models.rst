Page cache protocol models
==========================

The page cache (``hfps_pcache``) and its traffic through the memory port are model-checked in Murphi. Two models are kept in ``model/``. ``pcache_msgs.m`` describes the cache one message at a time: request lookup, MSHR allocation, fills, secondary requests, pins and rets, victim write-back, flush and drop, the memory's responses with and without errors, and the discard and drain that follow a fatal cause. ``pcache_pipe.m`` describes the cache pipeline cycle by cycle, with the tables and stage registers of ``hfps_pcache`` and only the stalls and bypasses listed under `Decisions`_. Both models also have a two-slot form for the two jobs that will share the cache, described under `Two job slots`_. Both are run by ``model/run.sh`` (``make model``), which is not part of CI. ``MODEL_ONLY`` may name a regular expression that picks runs and seeded faults by name, and ``MODEL_JOBS`` runs that many checks side by side.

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
   * - ``pcache_msgs_two``
     - two slots, see `Sizes of the two-slot runs`_
     - as ``pcache_msgs`` for each slot, with jobs leaving and entering their slots
   * - ``pcache_msgs_fatal_two``
     - two slots, see `Sizes of the two-slot runs`_
     - as ``pcache_msgs_fatal`` for each slot
   * - ``pcache_pipe_two``
     - two slots, see `Sizes of the two-slot runs`_
     - as ``pcache_pipe`` for each slot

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

Two job slots
-------------

From the next release two jobs sample and group at the same time, and both meet in the page cache. Both models have a constant ``JOB_SLOTS``, and the runs ``pcache_msgs_two``, ``pcache_msgs_fatal_two``, ``pcache_pipe_two`` and ``pcache_pipe_caps`` set it to 2. Every request, line, MSHR, waiter, write-back entry, bus burst and page in the lanes then carries its slot. Each slot has page regions of its own, so page 0 of slot 0 and page 0 of slot 1 are two records in memory, and every freshness flag is kept per slot and page. The rules below are the specification of the two-slot cache. Rules 1 to 22 apply to each slot as before, with a page named by its slot and page number.

In the message model slot ages follow the jobs. The older slot holds the job fetched first, a job leaves its slot once every request, line, fill and write of it has ended (``JOBS_LEAVE``), and a new job in the freed slot is the younger one. The older slot may therefore be idle while the younger works, and the ages swap when the older job leaves and a new one enters. Both slots are a scalarset, so the checker treats the two slots alike. In the pipeline model slot 0 holds the older job for the whole run, and ``OLDER_IDLE`` leaves it without requests, so that the younger runs alone without caps.

Rules
~~~~~

23. A page is found by slot and page number, and the tag holds the slot. At most one line holds a given page of a given slot.
24. A write-back belongs to the slot of the record it copies, which is the slot of the victim line, also when the other slot's miss evicted it. Its address comes from that slot's page region, and its error belongs to that slot. Rules 2 and 3 compare slot and page, so a refill of slot 1 never waits for a write-back of slot 0.
25. The victim search is shared. A miss of either slot may take any line that is not filling, pinned or copying, whichever slot holds it.
26. While the older slot holds a job, the younger one holds at most ``YOUNG_MSHRS`` MSHRs and at most ``YOUNG_LINES`` lines that are pinned or filling. The models use 1 of 2 for both. A younger miss needs both counts below the cap. A younger hit on a valid line that is not pinned takes a line as well and needs the line count below the cap, while a hit or join on a line already pinned or filling does not. Once the older job has left its slot, the younger is not capped. A job that enters the free slot is the younger and starts with nothing, so a cap never applies to more entries than it allows.
27. Between the slots the older wins the tag match and the delivery read. The delivery order is the older slot's hit, its ready waiters from the lowest, the younger slot's hit and then its ready waiters.
28. Each slot has a hit register of its own. A hit held back by a ret of its line (rule 7) hands its turn to no other request of either slot, as in rule 17.
29. With two slots a request that cannot go on in the action stage is parked in its slot's park, and the action stage takes the next request in the same cycle. A request parks when it lacks an MSHR, a waiter, a victim, a write-back entry or room in the copy queue for a dirty victim, when a flush forbids a dirty victim, when its slot's hit register is full, or when a cap forbids the line or MSHR. The park holds two requests per slot. While a slot has parked requests its request FIFO is not matched, and the oldest parked request goes back through the tag match once its slot might hit, join or allocate, before that slot's FIFO and after the older slot's requests. Because the request is matched again, it joins the fill of a page that a later request of its slot has allocated meanwhile. Two entries are enough because at most one request of the slot can be matched in the cycle in which another parks. With one slot the action stage waits as in release 1.1.
30. Hits of a slot are delivered in the order they arrive, because each slot's requests pass the action stage in order and each slot's hits leave through one register. A request that has parked counts as a miss even when it hits on its return, and it is not ordered against later hits of its slot.
31. Flush is per slot and writes back only dirty lines of its slot. One flush engine serves both slots, and its line is chosen among the lines of every slot that flushes. While either slot flushes, no miss of either slot takes a dirty victim (rule 9).
32. A drop is per slot. It is offered only between that slot's phases, with none of its lines pinned, none of its MSHRs busy and none of its requests in the FIFO, the action stage or the park. It invalidates the valid lines of that slot that are not filling, and the other slot's traffic goes on in the same cycle.
33. Discard is per slot. Under the discard of a slot, that slot starts no request, issues no read, presents no write-back of its own, drops its fill beats and ignores the ``write`` of its rets, as in rule 20, while the other slot goes on. A miss of the other slot that evicts a dirty line of the discarded slot takes it without a write-back, because that record will never be read.
34. A copy of a discarded slot's record is still read into the write-back buffer when the other slot's miss has taken its line, because that miss's fill waits for the copy (rule 4). The write-back is then never presented and is removed by the clear.
35. The drain of a slot counts only that slot's fill reads and write responses, by the slot bit of the burst. The clear of a slot removes only its own lines, MSHRs, write-back entries, requests and pages in the lanes, and the lanes keep the other slot's pages in order.
36. A line of the cleared slot keeps its copy flag while a write-back of the other slot still has to copy its record from that line. A write-back of the cleared slot that was never copied releases the copy flag of its line, whichever slot now holds the line.
37. A bus error belongs to the slot of its burst, so a fill error ends the job that asked for the fill and a write-back error ends the job that owned the record.

Properties of two slots
~~~~~~~~~~~~~~~~~~~~~~~

The properties of `Properties`_ hold for each slot's pages. The two-slot runs add the following.

.. list-table::
   :header-rows: 1

   * - property
     - models
   * - no delivery carries a record of the other slot, a stale record or another page's record
     - both
   * - a request, a waiter and a filling line's MSHR belong to the slot of the line they use
     - both
   * - a write-back copies a record of its own slot and page, and a write response and fill response reach an entry of the burst's slot
     - both
   * - the younger slot never holds more MSHRs or lines than its caps
     - both, reached only in ``pcache_pipe_caps``
   * - an idle slot holds no line, MSHR, write-back or request
     - msgs
   * - a request that cannot go on never holds the shared action stage, so the older slot never waits behind the younger's capped misses
     - pipe
   * - memory is up to date for every page of a slot that is neither dropped nor lost, while the other slot is discarded and cleared
     - msgs
   * - every request of both slots is delivered and returned, and every drain ends
     - msgs (liveness), both (deadlock)

A discard or clear of one slot that removed an entry of the other would show as a fill or write response that no entry expects, a pin count that does not match, or a filling line without its MSHR, so those checks cover the ownership of the clear.

Sizes of the two-slot runs
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each two-slot run is cut down further than the one-slot runs, so that it finishes within the time limit, and each cut leaves something out that the one-slot runs or another two-slot run cover.

.. list-table::
   :header-rows: 1

   * - run
     - size
     - what the cut leaves out
   * - ``pcache_msgs_two``
     - 2 slots, 1 page and 1 request in flight per slot, 2 lines, 2 MSHRs, 2 write-back entries, jobs leave and enter
     - two pages of one slot competing for lines, which ``pcache_msgs`` covers. With one request per slot the younger never holds more than one line or MSHR, so the caps are not reached here
   * - ``pcache_msgs_fatal_two``
     - 2 slots, 1 page and 1 request in flight per slot, 2 lines, 2 MSHRs, 1 write-back entry, no flush, a clear starts the slot's next job at once
     - flush under discard and two write-backs in flight, which ``pcache_msgs_fatal`` covers for one slot, and an idle slot, which ``pcache_msgs_two`` covers
   * - ``pcache_pipe_two``
     - 2 slots, 1 page and 2 requests in flight per slot, otherwise as ``pcache_pipe``
     - misses of one slot competing for lines, so the caps are not reached here, and flush and drop, which ``pcache_msgs_two`` covers for two slots
   * - ``pcache_pipe_caps``
     - 2 slots, the older with 1 page and 1 request in flight, the younger with 2 of each, 1 write-back entry, lanes, output queue and copy queue of 1 entry, bus always ready
     - bus backpressure and deep queues, which ``pcache_pipe_two`` covers

Cases for the unit tests
~~~~~~~~~~~~~~~~~~~~~~~~

With every rule in place no two-slot run reports an error. The cases below are the counterexamples that the checker reports when a rule is removed, and ``model/run.sh`` seeds each removal as a fault. Rules 33 and 34 guard no error that the models report. Without rule 34 the other slot's fill waits for the discarded slot's clear, and without the last sentence of rule 33 a write-back entry holds a record that no job will read until the clear. Each case becomes a directed test of ``hfps_pcache`` once the RTL has two slots. In every case both slots work at once, and slot 1 holds the younger job unless the case says otherwise.

The message model reports the following.

.. list-table::
   :header-rows: 1

   * - rule removed (fault)
     - case
     - what the test checks
   * - 23, lookup without the slot (``slots_lookup_ignores_slot``)
     - slot 0 misses on page 0 and its fill is pending. Slot 1 then requests its own page 0.
     - the request of slot 1 misses, takes a line and an MSHR of its own and reads from slot 1's page region, and it does not join slot 0's fill
   * - 24, write-back charged to the evicting slot (``slots_wb_charged_to_evictor``)
     - slot 1 hits page 0 and returns it with ``write`` set. Slot 0 then misses on its page 0 and takes slot 1's dirty line as its victim.
     - the write-back carries slot 1, its address lies in slot 1's distance region, and once its response has arrived slot 1's page 0 in memory holds the written record
   * - 32, drop of every slot's lines (``slots_drop_takes_other_lines``)
     - slot 1 has a request for its page 0 filled and waiting for delivery. Slot 0 has returned every page and is dropped between its phases.
     - slot 1's line stays valid and pinned, and its delivery carries slot 1's record
   * - 35, clear of every slot's MSHRs (``slots_clear_takes_other_mshr``)
     - slot 1 misses on page 0 and its reads are taken by the port. Slot 0 is discarded, drains and is cleared before slot 1's read beats arrive.
     - slot 1's MSHR and filling line survive the clear, its beats fill the line, and its request is delivered
   * - 36, clear that drops the other slot's copy flag (``slots_clear_drops_other_copy``)
     - slot 1 returns page 0 with ``write`` set. Slot 0 misses on page 0 and evicts that dirty line, and the copy of slot 1's record is held back (write-back buffer full). Slot 0 is discarded and cleared, and its next job misses on page 0 into the same line and gets its fill.
     - the line is not taken as a victim again until slot 1's record has been copied, and the write-back carries slot 1's record to slot 1's region

The pipeline model reports the following, each at the cycle in which the step happens.

.. list-table::
   :header-rows: 1

   * - rule removed (fault)
     - case
     - what the test checks
   * - 23, tag match without the slot (``pipe_slots_lookup_ignores_slot``)
     - slot 0 misses on page 0, and slot 1 requests its own page 0 in the next cycle, so it is matched before slot 0's allocation.
     - slot 1's request misses in the action stage and allocates a line of its own, and it is neither registered as found in slot 0's line nor joined to slot 0's fill
   * - 26, younger without caps (``pipe_slots_young_ignores_cap``)
     - the older slot has one miss in flight. The younger slot sends misses on two of its pages in consecutive cycles.
     - the younger's second miss parks until its first fill has completed and been returned, and the younger never holds more than ``YOUNG_MSHRS`` MSHRs or ``YOUNG_LINES`` lines
   * - 29, younger waiting in the action stage (``pipe_slots_shared_stall``)
     - the older and the younger slot each miss, which takes every waiter. The younger then requests its page again, so its join finds no free waiter, and the older slot's next request follows it.
     - the younger's join parks and leaves the action stage in the same cycle, the older's request is matched in the next cycle, and the parked join returns and is delivered once a waiter is free
   * - 24, write-back charged to the evicting slot (``pipe_slots_wb_charged_to_evictor``)
     - slot 1 returns its page 0 with ``write`` set while the other lines are taken, and a miss of slot 0 then takes slot 1's dirty line as its victim.
     - the copy reads slot 1's record, and the write burst carries slot 1 and an address in slot 1's distance region
   * - 32, drop of every slot's lines (``pipe_slots_drop_takes_other_lines``)
     - slot 0 has a request for its page 0 filled and waiting for delivery while slot 0 flushes. Slot 1, with nothing in flight, is dropped.
     - slot 0's line stays valid and pinned, and its delivery reads slot 0's record

Limits
------

Both models cover FPS mode only. Grouping reads no distance record and writes none back, so it adds no ordering. The pipeline model leaves out clear, discard and error responses, and both leave out query tags and slot masks, and the other clients of the memory port, whose IDs are kept apart by the client field. The message model sends a write-back's data beats in the step in which the port takes its address, and it obeys discard at once (rule 22). The pipeline model is cut down to finish within five minutes. Its queues hold one or two entries instead of the RTL's depths, the write-back buffer holds one record instead of four, and the request FIFO is a single register. Both records are one beat long, so a fill or a write-back never has a record half written. A run with the two-beat distance record of the RTL, before the victim and flush rules took their final form, found no error in 972,815 states but took six minutes. Flush and drop are checked only at the one-line size, so a flush never meets a second line's fill there. The message model keeps the lowest-index victim choice, because it has no pipeline stage in which a choice could be stale.

With two slots the message model lets the two slots' steps interleave in every order, so it covers every priority between them, and the older-first choices of rules 27 and 29 are checked only by the pipeline model. The pipeline model with two slots still leaves out discard, clear and error responses, so rules 33 to 37 are checked only by ``pcache_msgs_fatal_two``. A pipeline run with two slots, one page and one request in flight per slot, and flush and drop did not finish within 900 seconds, so rules 31 and 32 are checked in the pipeline model only by the seeded fault of rule 32, which that size reports at once. The caps are reached only in ``pcache_pipe_caps``, and the message model checks them only as an invariant that its sizes cannot break. The lanes, the selectors of grouping and the page requests of ``hfps_cube`` are outside both models, so the stalls of grouping pages in front of a selector are left to the RTL tests.

Every run below finishes without error, and every seeded fault of `Findings`_ and of `Cases for the unit tests`_ is reported. The one-slot runs keep the state counts of release 1.0, so the two-slot form changed none of them. The figures were taken by ``make model`` with ``MODEL_JOBS=4`` and the default time limit of 300 seconds, with the checker's default of eight threads, on an eight-core machine at a load average of about 30 to 40, and the whole target took 11 minutes. In that run ``pcache_msgs_fatal`` did not finish within 300 seconds, and its figure is from a run of it alone (``MODEL_ONLY``) at a load average below 10. An earlier ``make model`` with ``MODEL_JOBS=4`` and ``MODEL_TIMEOUT=900`` at a load average of 35 to 65 reported the same state counts but took 861 seconds for ``pcache_msgs_fatal``, 403 for ``pcache_pipe`` and 540 for ``pcache_pipe_caps``, so the 300-second limit holds only on a machine that is not that loaded.

.. list-table::
   :header-rows: 1

   * - run
     - states
     - seconds
   * - ``pcache_msgs``
     - 198,044
     - 178
   * - ``pcache_msgs_fatal``
     - 850,576
     - 78
   * - ``pcache_pipe``
     - 460,949
     - 253
   * - ``pcache_pipe_flush``
     - 261,801
     - 133
   * - ``pcache_msgs_two``
     - 145,363
     - 24
   * - ``pcache_msgs_fatal_two``
     - 49,305
     - 4
   * - ``pcache_pipe_two``
     - 35,245
     - 17
   * - ``pcache_pipe_caps``
     - 312,637
     - 181
