Haslemere-FPS implementation
============================

The block is implemented on the ASAP7 PDK at 600 MHz from one clock, ``clk_i``. The full-size design (``CFG_DEFAULT``, 131,072 points) is synthesized and timed at the slow corner by ``make synth``. The layout is built from the 16K-point configuration (``HFPS_CFG_16K``) by ``make pnr``, unit by unit, because the whole block is far past 40,000 cells. ``make eqcheck`` proves each routed netlist equal to its RTL. The tools behind these targets, their versions and the scripts that drive them are listed in ``tools/README.rst``.

Constraints
-----------

``syn/hfps.sdc`` serves synthesis and layout alike, for the top and for every unit synthesized alone. Times are in picoseconds.

.. list-table:: Clock and port budget
   :header-rows: 1

   * - item
     - value
   * - ``clk_i`` period
     - 1,667 ps
   * - clock uncertainty
     - 40 ps for setup, 10 ps for hold
   * - input delay, every input but ``clk_i``
     - 500 ps maximum, 50 ps minimum
   * - output delay, every output
     - 500 ps maximum, -50 ps minimum
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 2 fF

The setup uncertainty covers clock jitter and what the extracted layout loses against the estimates of synthesis. The port budget gives the logic outside the block 500 ps on each side of the boundary, which leaves 667 ps for a path that runs straight from an input to an output. The minimum output delay of -50 ps is the hold time that a receiving register outside may need. A unit synthesized or laid out alone has the same budget on its own ports, although most of them face another unit inside the block, so a path that fails only at a unit's port is checked again in the whole design.

.. list-table:: Timing exceptions
   :header-rows: 1

   * - port
     - constraint
     - reason
   * - ``rst_ni``
     - false path from the port (top only)
     - The reset asserts asynchronously and its release is retimed by the two-register synchronizer ``hfps_rst_sync``. The synchronized reset is timed like any other signal, with recovery and removal checks at every register it clears.
   * - ``test_en_i``
     - case analysis 0 (top only)
     - Scan mode is not signed off, so the test enable is held at its mission-mode value. This also removes the raw reset from the reset multiplexer in ``hfps_rst_sync``.
   * - ``qreqn_i``
     - false path from the port
     - The Q-Channel request is asynchronous by protocol and reaches only the two-register synchronizer in ``hfps_pwr``.

The two top-level exceptions are applied only where a ``test_en_i`` port exists, because a unit's ``rst_ni`` is already the synchronized reset.

Synthesis
---------

Synthesis reads the full source list (``rtl/hfps_pkg.sv``, ``rtl/common``, every ``rtl/hfps_*.sv`` and ``rtl/hfps_top.sv`` last) and maps to the ASAP7 RVT libraries at the slow corner (SS, 0.63 V, 100 C, NLDM). The libraries are read in the order AO, INVBUF, OA, SIMPLE, SEQ, followed by the ``fakeram7_*`` and ``fakeregfile_*`` macro libraries, so that the standard cells set the units. The cells that the platform bars for layout (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``) are barred here too. The clock gate that ``hfps_clkgate`` instantiates is kept as written.

Every register holds the value of its RTL variable, never its complement, so that the equivalence checker can follow the registers from the RTL. Buffer trees for nets with four or more register or macro data pins are built during synthesis rather than left to layout, so that the netlist's own path timing is close to what layout will see.

Each unit is synthesized alone with its default parameters, and the top is synthesized with the units kept as separate modules, so that the whole design reports its cells and area per unit. Every run writes the netlist, the inner stages used by the equivalence checker, and these reports into a folder named after the block (``build/synth/default/hfps_top`` for the whole design under ``make synth``), beside a ``summary.txt`` of all blocks and a copy of the sources that were read:

.. list-table:: Synthesis reports
   :header-rows: 1

   * - file
     - contents
   * - ``results.txt``
     - cells, registers, area, worst and total negative slack
   * - ``estimate.txt``
     - the paths behind the estimated slack
   * - ``failing_ends.txt``
     - every endpoint with negative slack, one line each with its worst startpoint
   * - ``failing_paths.txt``
     - the 40 worst of them in full
   * - ``cells.txt``, ``memories.txt``, ``design_rules.txt``
     - cell usage by module, inferred memories, slew, capacitance and fan-out limits

Two slack figures are reported, and they answer different questions. The estimated slack comes from a rough placement with a modeled clock tree and layout repair, and is the figure that synthesis optimizes against. The worst path slack is a path-by-path timing of the netlist with an ideal clock and wire loads estimated from the total area, which is pessimistic for local paths on a large die and for port paths, which get no credit for the clock tree. A path counts as late when its path-by-path slack is negative.

When the estimate misses the clock by more than about 15 %, synthesis stops building for the given clock and aims at the period it can reach, so every other path of that netlist may come out late by as much as the worst one. Only the paths that cause the miss are then meaningful, and the rest of the list must be read again once they are fixed.

Results, default configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth`` on the release RTL. Area is in square micrometers and includes the SRAM macros. The target exits with status 1, because the late endpoints below remain, and its seconds are those of a machine shared with other runs.

.. csv-table:: Synthesis, default configuration
   :header: block, cells, registers, area, estimated slack, worst path slack, late endpoints, seconds

   ``hfps_top``, "647,142", "156,444", "529,406", 45, -24, 1, 692
   ``hfps_regs``, "5,844", "1,413", 905, 98, 95, 0, 9
   ``hfps_pwr``, "2,624", 547, 365, 95, 62, 0, 2
   ``hfps_mport``, "27,942", "7,246", "4,113", 45, 119, 0, 34
   ``hfps_ingest``, "6,694", "1,767", "2,133", 51, 136, 0, 7
   ``hfps_build``, "34,929", "7,717", "339,908", 31, 50, 0, 56
   ``hfps_cube``, "45,286", "10,448", "6,739", 7, 90, 0, 93
   ``hfps_pcache``, "47,696", "11,105", "12,322", 6, -65, 185, 75
   ``hfps_dist``, "87,582", "24,304", "13,788", 8, 73, 0, 80
   ``hfps_max``, "234,533", "62,195", "125,979", 14, 103, 0, 125
   ``hfps_topk``, "139,816", "26,297", "20,022", 147, 362, 0, 29
   ``hfps_seq``, "6,263", "1,742", "1,051", 92, 74, 0, 3
   ``hfps_out``, "9,481", "2,550", "2,350", 16, -25, 40, 3

.. csv-table:: Synthesis, default configuration, units inside the top
   :header: unit, cells, area

   ``hfps_build``, "35,397", "339,981"
   ``hfps_cube``, "48,071", "6,874"
   ``hfps_dist``, "86,297", "13,792"
   ``hfps_ingest``, "6,696", "2,133"
   ``hfps_max``, "233,942", "125,905"
   ``hfps_mport``, "27,000", "3,978"
   ``hfps_out``, "9,409", "2,312"
   ``hfps_pcache``, "47,156", "12,320"
   ``hfps_pwr``, "2,699", 386
   ``hfps_regs``, "5,811", 902
   ``hfps_seq``, "5,910", 987
   ``hfps_topk``, "138,663", "19,824"

The whole design meets the clock in the estimate (+45 ps), so synthesis keeps the given clock and the path-by-path list is meaningful. It leaves one late endpoint, and two units synthesized alone leave late endpoints at their own budget:

.. csv-table:: Late paths, default configuration
   :header: block, from, to, slack, endpoints

   ``hfps_top``, ``u_cube.block_bits_q``, ``u_cube.u_block.st_bypass_q``, -24, 1
   ``hfps_pcache`` alone, input ``clear_i``, ``u_deliver.u_hit_fifo.mem_q`` (write enables), -65, 152
   ``hfps_pcache`` alone, ``u_deliver.u_waiters.waiter_valid_q``, "``u_deliver.u_waiters.waiter_ready_q``, distance bank read address", -19, 25
   ``hfps_pcache`` alone, input ``discard_i``, ``u_lines.line_pin_q``, -59, 8
   ``hfps_out`` alone, ``u_burst_fifo.count_q``, ``burst_addr_q``, -25, 40

The paths from ``clear_i`` and ``discard_i`` start at input ports, which a unit alone times with 500 ps of input delay, while in the whole design they come from registers of the sequencer, and none of them is late there. The whole design's path-by-path figures take wire loads from the area of the whole die, which is pessimistic for paths that stay inside one unit. The misses are still listed (``clock-full`` in ``doc/known_issues.txt``).

The first round registered the sequencer's commands and phase towards the other units, split the cache lookup into a registered tag match and an action stage, decoded the builder's split once per job, pipelined the address adds of the builder, the ingest unit and the cache, split the distance sums and the max tree's compares into chunks, and moved the cube unit's ring decode, reach and distance sums a stage earlier. It took the whole design from -323 ps in the estimate (clock given up, 29,526 late endpoints) to +18 ps with 420 late endpoints. The second round registered the cache victim one-hot, searched the memory port's free write entry from registers, cut the lane multiplies into 5-bit products within their two stages, and moved the cube unit's ring window and stop test off the ring register. That left 29 late endpoints: the performance counter adds of ``hfps_pwr`` (-42 ps) and the cache's fill address select from the write-back buffer's valid bits (-37 ps).

The third round registered each counter's step and split its add into a narrow add whose carry selects a prepared increment of the upper bits. The cache's miss select fields now load whenever the select stage can take an entry, a new write-back's wait mask is found a cycle after allocation from the table's own registers, the write-back copy takes the discard a cycle late, and the victim search keeps its round-robin start as a mask. Neither of the two earlier paths has been late since. The selectors' row output was given a second entry, so that the output unit's ready no longer reaches the chain, and the output unit keeps its ring slot end in a register. Runs of the whole design then showed other late paths, worst -98 ps with 107 endpoints, in the cube unit's block test, the top-k chain's key compare and the cache's fill beat into the waiter table.

The fourth round started the cube unit's long paths from registers (the center cube registered at the query, the block test's range held in blocks, the bit scan decoded byte by byte), compared each top-k cell's next key a cycle ahead with a one-hot emit tag, which costs about 28,000 cells, and announced the end of a fill one cycle after its last beat. The tables above are from the run of ``make synth`` on the RTL after this round. Note that unrelated edits move individual paths of this synthesis by up to about 150 ps, as runs of nearly identical RTL showed, so a path that meets by a few tens of picoseconds can miss in another run.

Results, 16K-point configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth-16k`` on the release RTL, which exits with status 1 because of the late endpoints of ``hfps_out``. The first step of each unit's ``make pnr`` run gave the same figures.

.. csv-table:: Synthesis, 16K-point configuration
   :header: block, cells, registers, area, estimated slack, worst path slack, late endpoints

   ``hfps_top``, "456,286", "106,642", "128,110", 55, 38, 0
   ``hfps_regs``, "5,750", "1,413", 900, 2, 15, 0
   ``hfps_pwr``, "2,624", 547, 365, 95, 62, 0
   ``hfps_mport``, "27,942", "7,246", "4,113", 45, 119, 0
   ``hfps_ingest``, "6,694", "1,767", "2,133", 51, 136, 0
   ``hfps_build``, "29,528", "7,380", "46,228", 55, 118, 0
   ``hfps_cube``, "44,890", "10,115", "6,559", 0, 73, 0
   ``hfps_pcache``, "45,597", "10,682", "12,034", 10, 10, 0
   ``hfps_dist``, "87,313", "24,268", "13,773", 1, 94, 0
   ``hfps_max``, "50,850", "12,673", "18,560", 3, 43, 0
   ``hfps_topk``, "139,816", "26,297", "20,022", 147, 362, 0
   ``hfps_seq``, "6,086", "1,706", "1,025", 38, 87, 0
   ``hfps_out``, "9,481", "2,550", "2,350", 16, -25, 40

The late endpoints of ``hfps_out`` are those of the path from ``u_burst_fifo.count_q`` to ``burst_addr_q`` seen at full size. Its layout meets setup at the slow corner by 304 ps, because the extracted layout is timed with real wire loads.

Elaboration check
~~~~~~~~~~~~~~~~~

``make elab`` elaborates the default configuration as synthesis reads it and fails on a latch, a combinational loop, or an undriven or multiply driven net. The clock-gate wrapper ``hfps_clkgate`` stays a black box there, because its latch would be refused.

A read of an array whose size is not a power of two is guarded by a compare of the index with the size and gives a fixed value past the end. This covers the queues of depth 10 in the cube unit, the one-word top level of the max hierarchy, the RAMs of a single macro row and the three tail strobes of the output unit. Every such index stays in range in operation, as assertions check in simulation, so the guard changes no behaviour and only keeps the netlist from depending on an index that cannot occur. One such read is left in the single-port RAM wrapper ``hfps_ram_sp``, whose row register is read without a guard when the RAM is one macro row deep, which happens only with the 16K-point tables. That register is loaded with zero on every read, so only the output before the first read after power-up depends on it, and that output is undefined for any macro. It was left as it is so that the 16K layouts of the builder and the max hierarchy stay those of the RTL that was laid out.

The check passes with warnings that a register clocks logic which reads registers of the same edge (159 of them under ``make elab``). Each names a register whose output reaches the enable of a unit clock gate, and the check, which cannot see into the black box, takes the gated clock to follow that enable at once. The latch of the gate is closed while ``clk_i`` is high, so an enable that changes after a rising edge takes effect at the next rising edge, and there is no race in simulation or in the netlist. ``tools/README.rst`` lists the runs that show this.

Layout
------

``make pnr`` runs the stock OpenROAD-flow-scripts ASAP7 platform from the synthesized netlist, with ``syn/config.mk`` as the design configuration. Each unit is laid out as its own block from the same configuration and constraints. The settings that differ from the platform's defaults are these:

.. list-table:: Layout settings
   :header-rows: 1

   * - variable
     - value
     - reason
   * - ``CORNER``, ``CORNERS``
     - ``WC``; ``WC BC``
     - the flow works at the slow corner and reports both
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the corner's NLDM libraries and the macro libraries
     - the macros have one library for both corners
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the seven macros that the RAM wrappers use
     -
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - keeps the macros close to their logic
   * - ``MACRO_ROWS_HALO_X``
     - 6
     - rows end 6 um short of both sides of a macro, so that the router reaches the pins on the left edge of a column
   * - ``MACRO_PLACEMENT_TCL``
     - ``syn/macro_place.tcl``
     - see below
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no layout in the platform
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 (every unit but ``hfps_build``), 0.60
     -
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks``
     - ``hfps_regs`` has more port bits than its die holds at every second track
   * - ``DIE_AREA``, ``CORE_AREA``
     - ``0 0 310 692``, ``1 1 309 691`` (``hfps_build`` only)
     - four of the builder's RAMs stand in one column, see below
   * - ``HFPS_MACRO_SIDES``
     - ``both`` (``hfps_build`` only)
     - the builder's macro columns stand on both sides of its logic, see below
   * - ``PLACE_PINS_ARGS``
     - ``-exclude top:* -exclude bottom:*`` added (``hfps_build`` only)
     - With the pins free, the builder's clock pin was placed on the bottom edge and the clock reached the farthest register 689 ps after the port. On the left or right edge it stands level with the registers.
   * - ``CTS_ARGS``
     - ``-sink_clustering_size 40 -max_slew 75`` (``hfps_build`` only)
     - The leaves of the builder's tree drive up to 40 registers at a 75 ps clock slew, where at the default aim of 37.5 ps they drove 15 to 18. The tree then has 11 levels rather than 14, and the latest register clock comes 527 ps after the port rather than 594 ps.
   * - ``TNS_END_PERCENT``
     - 100
     - every failing endpoint is repaired, not only the worst
   * - ``HOLD_SLACK_MARGIN``
     - 15
     - hold is repaired to 15 ps, because ``hfps_build`` ended 0.4 ps short of hold at the fast corner after extraction when repaired to 0
   * - ``PRE_FLOORPLAN_TCL``, ``PRE_MACRO_PLACE_TCL``, ``PRE_GLOBAL_PLACE_TCL``
     - ``syn/data_pins_only.tcl``
     - see below
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/final_checks.tcl``
     - prints the slack per corner and the count of unrouted nets

Every ``fakeram7`` and ``fakeregfile`` macro has all its signal pins on its left edge on M4, 24 to 72 nm from the ends of the macro's own M4 supply stripes. The router reaches such a pin cleanly only from a via on the M5 track 18 nm outside that edge. With the platform's macro placer, ``hfps_build`` and ``hfps_max`` were left with 1,699 and 1,714 router violations at these pins, and wider halos or a lower utilization did not help. ``syn/macro_place.tcl`` therefore stands the macros in columns along the right side of the core, tallest first and one kind to a column, pins towards the logic with a 12 um channel in front of each column, and snaps every macro so that its pins lie on the M4 tracks and the M5 track stands 18 nm off its edge. The platform's placer then finds no macro left to place.

The builder's two table banks hold 22 ``fakeram7_2048x39`` and 36 ``fakeregfile_128x64`` macros, twice those of release 1.0. Every table is read and written straight from the unit's ports, through the row and bank multiplexers, so these paths carry the port budget at both ends. On the square die that 40 % utilization gives (474 um), the macros took eleven RAM columns and three register-file columns, the far ones about 350 um from the logic, and setup missed by 664 ps after clock tree synthesis. The builder's die is therefore given in full, 310 um wide and 692 um tall, which holds four RAMs to a column. With ``HFPS_MACRO_SIDES=both``, ``syn/macro_place.tcl`` hands the columns to the right and left sides in turn. A column on the left is mirrored (``MY``), so that its pins face the logic in the middle, and it is snapped so that the M5 track stands 18 nm to the right of its pin edge. Without the variable the script places every column on the right exactly as before, and the other units with macros keep their placement.

Before placement the synchronized reset is a single unbuffered net to every register, so its recovery and removal checks would dominate the repair at floorplan and global placement. ``syn/data_pins_only.tcl`` turns those checks off for these three steps. The resizer buffers the reset after global placement, and every later step, the final report included, times recovery and removal again.

A unit passes when every net is routed, the router reports no DRC violation, setup and hold slack are not negative at both corners after extraction, and the routed netlist is proved equal to the RTL.

.. csv-table:: Layout, 16K-point configuration (slack in ps)
   :header: block, cells, setup WC, hold WC, setup BC, hold BC, router violations, unrouted nets, equivalence, minutes

   ``hfps_regs``, "13,882", 418.2, 39.3, 557.9, 21.5, 0, 0, proved, 4
   ``hfps_pwr``, "7,668", 456.7, 56.6, 547.2, 20.7, 0, 0, proved, 8
   ``hfps_mport``, "37,592", 106.7, 71.1, 379.9, 29.5, 0, 0, proved, 11
   ``hfps_ingest``, "17,091", 117.7, 48.5, 402.5, 16.1, 0, 0, proved, 8
   ``hfps_build``, "52,696", -107.3, 51.0, 275.6, 17.3, 0, 0, proved, 32
   ``hfps_cube``, "51,594", 179.2, 50.6, 498.0, 16.0, 0, 0, proved, 16
   ``hfps_pcache``, "63,253", 145.7, 65.8, 400.8, 17.4, 0, 0, proved, 23
   ``hfps_dist``, "109,446", 283.1, 46.8, 540.2, 16.1, 0, 0, proved, 26
   ``hfps_max``, "57,440", 161.2, 58.8, 391.0, 8.3, 0, 0, proved, 20
   ``hfps_topk``, "146,372", 211.0, 77.8, 555.1, 31.3, 0, 0, proved, 53
   ``hfps_seq``, "15,515", 240.7, 62.1, 530.6, 23.0, 0, 0, proved, 4
   ``hfps_out``, "13,292", 298.5, 32.3, 482.4, 15.2, 0, 0, proved, 2

The rows come from ``tools/pnr.sh``, the script behind ``make pnr``, run on groups of units side by side with two cores each (``PNR_CORES=2``) and with the settings above. The groups were ``hfps_topk``, ``hfps_dist`` and ``hfps_mport`` in one, ``hfps_max``, ``hfps_pcache`` and ``hfps_cube`` in the second, ``hfps_build`` and ``hfps_pwr`` in the third, and ``hfps_regs``, ``hfps_ingest``, ``hfps_seq`` and ``hfps_out`` in the fourth. The fourth group read the RTL of revision 8d9796f. The third group read the same RTL but for ``rtl/hfps_seq_bslot.sv``, which its units do not contain, and the ``hfps_build`` row comes from a run of its own on that RTL with the final settings. The first two groups read the RTL of a8068a0, which differs from that of 8d9796f in the files of ``hfps_regs`` and ``hfps_ingest`` and in ``rtl/hfps_seq_bslot.sv``, none of them in these groups, and in cover points of ``rtl/hfps_pcache.sv``, which synthesis does not read. The ``hfps_cube`` row predates the change to ``rtl/hfps_cube_bits.sv`` made after 8d9796f. The equivalence column comes from the check that the layout script runs as its last step. The recipe of ``make eqcheck`` was then run on each group's folder with its units, through ``tools/eqcheck.sh``, and it exited 0 for every unit, after 435 and 552 seconds for the first two groups, 11 seconds for ``hfps_pwr``, 85 seconds for the ``hfps_build`` run of the row and 33 seconds for the fourth group. Cells count the instances after layout, macros, buffers and hold cells included, and the slack is that of the extracted layout. The minutes are those of the layout flow alone, on a machine shared with other runs.

Every unit but ``hfps_build`` meets every criterion. ``hfps_build`` misses setup at the slow corner by 107.3 ps, with 95 late endpoints and a total of -4,688.57 ps. Every late endpoint is an output port: 85 are reached from registers (worst -107.3 ps, from the row register of bank 0's page table to ``ptab_rdata_o[42]``) and 10 from the macros (worst -19.0 ps). The register's clock arrives 520 ps after the port, and the output budget is timed from an ideal clock at the port, so these paths lose the whole latency of the builder's tree. Its other figures meet. The floorplans tried for the builder are listed below with their worst setup slack at the slow corner. Where a run was stopped early, the figure is that of its last finished step.

.. csv-table:: Builder floorplans tried (slack in ps)
   :header: die, macro columns, ports, clock tree, last step, setup WC

   "474 um by 474 um (40 % utilization)", right, free, default, clock tree, -664.3
   "310 um by 692 um", right, free, default, placement (ideal clock), -398.5
   "310 um by 692 um", right, left edge, default, clock tree, -268.7
   "310 um by 692 um", both sides, free, default, clock tree, -315.0
   "310 um by 692 um", both sides, left and right edges, leaves up to 40 registers, routed and extracted, -124.1
   "310 um by 692 um", both sides, left and right edges, "leaves up to 40 registers, 75 ps slew", routed and extracted, -107.3
   "310 um by 692 um", both sides, left and right edges, "leaves up to 64 registers, 100 ps slew", clock tree, -192.7
   "390 um by 512 um", both sides, left and right edges, "leaves up to 64 registers, 100 ps slew", clock tree, -304.0

The fifth run also ended 9.7 ps short of hold at the fast corner, which the sixth, with the final settings, meets by 17.3 ps. At the end of placement, with an ideal clock, the floorplan with columns on both sides left 8 late endpoints (worst -91.4 ps), where the single row of columns on the tall die left 16 (worst -164.2 ps). The clock tree is what the builder now loses. In every run that reached it, the latest register clock came 527 ps or more after the port.

The builder's earlier routing violations at the page-table macros are gone with ``MACRO_ROWS_HALO_X`` at 6 um. A placement blockage on the pin side of the macros alone was tried and failed the detailed placement check, because it covered the fixed end caps of the rows. The mirrored columns on the left of the builder were routed without a violation as well.

Equivalence
-----------

The reference is the RTL of the block elaborated as a flat netlist of word-level cells, with the SRAM macros left as black boxes that are compared at their pins. The candidate is the routed netlist that the flow writes at the end (``6_final.v``). The inner stages of the same unit's synthesis guide the proof. Registers are not paired one to one, because synthesis removes constant registers and layout may resize or rebuffer them. The proof is one-way: for every power-up state of the netlist there is a state of the RTL that behaves the same at every output in every cycle. Only a completed proof counts as a pass, and a check that ends without an answer is a failure.

Where the reference writer finds a value that the RTL leaves open (an ``x``, an undriven net, or a ``full_case`` or ``parallel_case``), the check lets that value of the reference be anything, so the proof holds only up to such values. In release 1.1 this applies to every unit but ``hfps_pwr``.

The split of the sequencer into ``hfps_seq`` and its submodules was checked in both directions at the default configuration. The unit synthesized from the split RTL by the script behind ``make synth`` was proved equal to the RTL before the split by the script behind ``make eqcheck``, given the source list of the earlier RTL and the stages of the new synthesis, and the unit synthesized from the earlier RTL was proved equal to the split RTL in the same way. Both proofs ended with exit 0. A copy of the split RTL with one planted fault (a released tag left busy) gave no proof (exit 2) against the earlier RTL, so it did not pass.

The split of ``hfps_pcache`` into its lookup, line table, flush, delivery and waiter table modules was checked in both directions at the default configuration, against a copy of ``rtl/`` taken before the split. The split RTL was synthesized by the script behind ``make synth`` (``$(SYNTH_SCRIPT) build/synth_split default hfps_pcache``) and its netlist checked by the script behind ``make eqcheck`` (``$(EQ_SCRIPT) build/eq_split default hfps_pcache build/synth_split/hfps_pcache/hfps_pcache.v build/synth_split/hfps_pcache/stages FILE_LIST``, where ``FILE_LIST`` names the copy). The same was done the other way round, with the netlist of the copy against the split RTL and without the stages. Both checks exited 0, after 39 and 17 minutes on a loaded machine. The two netlists have the same 47,292 cells and 11,042 registers.

The write data path and the error capture of ``hfps_mport`` were moved into ``hfps_mport_data`` and ``hfps_mport_error``, and the split was checked in both directions at the default configuration, against a copy of ``rtl/`` taken before the split. The split RTL was synthesized by the script behind ``make synth`` (``$(SYNTH_SCRIPT) build/synth_split default hfps_mport``) and its netlist checked by the script behind ``make eqcheck`` (``$(EQ_SCRIPT) build/eq_split default hfps_mport build/synth_split/hfps_mport/hfps_mport.v build/synth_split/hfps_mport/stages FILE_LIST``, where ``FILE_LIST`` names the copy). The same was done the other way round, with the netlist of the copy against the split RTL and without the stages. Both checks exited 0, after 8 and 3 minutes on a loaded machine. The two netlists have the same 27,942 cells and 7,246 registers. A copy of the split RTL with one planted fault (a write error flagged as first in the same cycle as a read error) was reported different (exit 1) against the earlier RTL.

The kNN threshold and the reach of ``hfps_cube`` were moved into ``hfps_cube_reach``. The split was first checked in both directions at the default configuration against a copy of ``rtl/`` taken before the split, with the same commands as the memory port, the split netlist with the stages of its synthesis and the earlier netlist without. The two netlists have the same 45,286 cells and 10,448 registers. Both checks ended without an answer (exit 2) after about 23 minutes, because the checker found no relation between the registers of the two designs. Run again from reset (``EQ_RESET='rst_ni: 0'``), which would only have covered the states reachable from reset and not every power-up state, both checks used up the hour of their budget and ended without an answer (exit 2), as did a copy of the split RTL with one planted fault (the kNN test bound taken as the published K-th distance rather than one above it).

Because the equivalence checker failed at this step, the split was then proved with open tools by ``formal/split_equiv.sh``, given the copy of ``rtl/`` from before the split and the split ``rtl/``. Yosys reads both copies of the unit as the mutant flow does (``SYNTHESIS`` defined, the SRAM macros and the clock gate cut at their pins), flattens them, makes the asynchronous resets synchronous and joins them in a miter whose registers all start at zero. ABC's ``dprove`` must then report the miter's output zero for every input sequence, and it reported the networks equivalent, after 2 minutes 41 seconds for the whole script. The reset is an input of the miter, so the proof covers every behavior after a reset, though not every power-up state. A copy with the reach output inverted was reported different at the sixth cycle, so the miter compares the unit's outputs. Two copies with faults that act only in the kNN threshold arithmetic (the test bound without its increment, and the test of its low bits negated) got no answer from ``dprove`` in 51 and 37 minutes and were stopped, so a fault that deep in the kNN arithmetic is not shown to be found by this check. The routed netlist of the split unit is proved equal to the split RTL by the layout script (Layout).

Not run
-------

These steps have not run, and no figure in this manual stands for them:

* Layout of the whole block. At 16K points it has about 400,000 cells, so only the units are laid out, and the paths between units are timed by synthesis alone.
* Layout of the full-size configuration, which is only synthesized.
* Scan mode. ``test_en_i`` is held low in every timing run.
* Simulation of the routed netlists, and of any netlist with timing. ``make gate`` simulates the synthesized full-size netlist with zero delay (``doc/verification.rst``, Gate-level simulation).
* A design rule check of the merged GDS beyond the router's own checks, since the platform has no sign-off deck.

In the fast-corner libraries the ``XOR2`` and ``XNOR2`` cells lack the timing arc from input A, which the timer passes by with a warning, so hold at the fast corner is not checked through that arc.
