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

Measured by ``make synth``. Area is in square micrometers and includes the SRAM macros.

.. csv-table:: Synthesis, default configuration
   :header: block, cells, registers, area, estimated slack, worst path slack, late endpoints, seconds

   ``hfps_top``, "591,080", "149,231", "522,518", -323, -657, "29,526", 175
   ``hfps_regs``, "5,698", "1,397", 893, 0, -1, 1, 2
   ``hfps_pwr``, "2,500", 501, 345, 7, -126, 59, 0
   ``hfps_mport``, "27,530", "7,237", "4,060", 45, 1, 0, 4
   ``hfps_ingest``, "6,699", "1,738", "2,126", 17, -100, 8, 2
   ``hfps_build``, "32,713", "6,925", "339,469", 18, -458, 460, 22
   ``hfps_cube``, "40,476", "6,901", "5,478", 1, -127, 613, 10
   ``hfps_pcache``, "45,117", "10,070", "11,905", -163, -179, "1,502", 31
   ``hfps_dist``, "84,271", "23,443", "13,347", 12, -63, 54, 16
   ``hfps_max``, "230,126", "62,159", "125,534", 34, -23, 48, 43
   ``hfps_topk``, "103,174", "25,997", "16,084", 1, -78, 579, 15
   ``hfps_seq``, "5,691", "1,541", 942, 9, -136, 59, 1
   ``hfps_out``, "9,128", "2,500", "2,325", 8, -130, 168, 3

.. csv-table:: Synthesis, default configuration, units inside the top
   :header: unit, cells, area

   ``hfps_build``, "31,702", "339,421"
   ``hfps_cube``, "41,320", "5,601"
   ``hfps_dist``, "83,908", "13,337"
   ``hfps_ingest``, "6,595", "2,118"
   ``hfps_max``, "230,870", "125,532"
   ``hfps_mport``, "24,403", "3,639"
   ``hfps_out``, "8,961", "2,278"
   ``hfps_pcache``, "49,055", "12,392"
   ``hfps_pwr``, "2,697", 372
   ``hfps_regs``, "5,628", 880
   ``hfps_seq``, "5,307", 880
   ``hfps_topk``, "100,530", "16,055"

The whole design misses the clock by 323 ps in the estimate, which is past the point where synthesis gives up the given clock. The path behind the miss starts at the read pointer of the request FIFO in ``hfps_pcache`` (``u_req_fifo.rd_ptr_q``) and runs through the tag lookup into the write-back and line state (``u_wb.wait_q``, ``line_pin_q``). ``hfps_pcache`` alone misses by 163 ps on the same start point. Every other unit meets its estimate when synthesized alone.

The late register-to-register paths of the units synthesized alone, and the paths between units that only the whole design shows, are these. Slack is the path-by-path figure, in picoseconds.

.. csv-table:: Late paths, default configuration
   :header: unit, from, to, slack, endpoints, run

   ``hfps_pcache``, ``u_req_fifo.rd_ptr_q``, "``waiter_ready_q``, ``line_pin_q``, ``u_wb.wait_q``, ``waiter_q``", -179, "1,357", unit
   ``hfps_pcache``, ``line_pin_q``, "``u_wb.wait_q``, ``line_copying_q``", -92, 26, unit
   ``hfps_pcache``, ``ret_q``, ``d_meta_q``, -89, 14, unit
   ``hfps_pcache``, ``u_wb.buf_head_q``, ``u_wb.aw_q``, -51, 4, unit
   ``hfps_pcache``, ``u_mshr.sel_dist_q``, ``u_mshr.req_q``, -46, 6, unit
   ``hfps_build``, ``u_write.coord_aw_q``, ``u_write.aw_addr_q``, -140, 16, unit
   ``hfps_build``, ``u_write.u_dist.rd_ptr_q``, ``u_write.aw_addr_q``, -110, 1, unit
   ``hfps_topk``, ``held_key_q``, "``pass_key_q``, ``held_key_q``, ``held_valid_q``", -78, 579, unit
   ``hfps_cube``, ``u_ring.dec_min_q``, ``u_ring.dec_high_part_q``, -69, 3, unit
   ``hfps_cube``, ``square_q`` of the three distance tests, "``sum_q``, ``rest_q``", -46, 13, unit
   ``hfps_cube``, ``q1_tag_q``, ``reach_q``, -16, 8, unit
   ``hfps_cube``, ``u_block.bx_job_q``, ``u_block.st_bypass_q``, -9, 1, unit
   ``hfps_dist``, ``square_q``, ``sum_q``, -63, 16, unit
   ``hfps_dist``, ``sum_q``, ``dist_q``, -42, 37, unit
   ``hfps_ingest``, ``burst_q``, ``next_addr_q``, -31, 2, unit
   ``hfps_max``, ``u_level0.quarter_q``, ``u_level0.pair_q``, -23, 42, unit
   ``hfps_max``, ``u_level0.keys_q``, ``u_level0.half_q``, -9, 6, unit
   ``hfps_regs``, ``cring_prod_q``, ``u_fetch.state_q``, -1, 1, unit
   ``hfps_seq`` to ``hfps_pwr``, ``state_q``, ``perf_q``, -324, 120, whole
   ``hfps_seq`` to ``hfps_topk``, ``state_q``, "``pass_key_q``, ``held_key_q``", -176, 88, whole
   ``hfps_seq`` to ``hfps_build``, ``job_q``, ``u_morton.select_z_q``, -145, 126, whole
   ``hfps_seq`` to ``hfps_out``, ``state_q``, ``beat_q``, -121, 169, whole

The paths between units come from the whole design, whose clock was given up, so their slack is a bound that will improve once the cache's lookup path is fixed. The units synthesized alone also show late paths from their own input ports (``cmd_i`` of ``hfps_build`` by 458 ps, ``wr_pending_i`` of ``hfps_seq``, ``discard_i`` of ``hfps_out`` and ``hfps_cube``, ``phase_i`` of ``hfps_pwr``, ``thresh_i`` of ``hfps_cube``, ``cmd_i`` of ``hfps_ingest``, all by 100 to 140 ps). These count the full 500 ps port budget and no clock tree. In the whole design the command path of ``hfps_build`` and the phase path of ``hfps_pwr`` are still late, as the table shows, while the others meet.

Results, 16K-point configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth-16k``, which is also the first step of ``make pnr``.

.. csv-table:: Synthesis, 16K-point configuration
   :header: block, cells, registers, area, estimated slack, worst path slack, late endpoints, seconds

   ``hfps_top``, "399,505", "99,631", "121,030", -104, -400, "22,772", 424
   ``hfps_regs``, "5,688", "1,397", 892, 22, 14, 0, 3
   ``hfps_pwr``, "2,496", 501, 348, 15, -131, 59, 1
   ``hfps_mport``, "27,530", "7,237", "4,060", 45, 1, 0, 8
   ``hfps_ingest``, "6,699", "1,738", "2,126", 17, -100, 8, 3
   ``hfps_build``, "26,997", "6,622", "45,777", 2, -269, 342, 25
   ``hfps_cube``, "36,024", "6,616", "5,046", 33, -88, 41, 15
   ``hfps_pcache``, "43,346", "9,752", "11,651", -195, -282, "1,894", 28
   ``hfps_dist``, "84,300", "23,407", "13,348", 28, -126, 17, 26
   ``hfps_max``, "48,141", "12,643", "18,211", 5, 34, 0, 15
   ``hfps_topk``, "103,174", "25,997", "16,084", 1, -78, 579, 27
   ``hfps_seq``, "5,541", "1,517", 921, 41, -113, 39, 1
   ``hfps_out``, "9,128", "2,500", "2,325", 8, -130, 168, 5

.. csv-table:: Synthesis, 16K-point configuration, units inside the top
   :header: unit, cells, area

   ``hfps_build``, "26,385", "45,753"
   ``hfps_cube``, "37,677", "5,152"
   ``hfps_dist``, "84,099", "13,315"
   ``hfps_ingest``, "6,789", "2,118"
   ``hfps_max``, "51,593", "18,732"
   ``hfps_mport``, "24,320", "3,619"
   ``hfps_out``, "8,930", "2,275"
   ``hfps_pcache``, "45,542", "11,893"
   ``hfps_pwr``, "2,737", 374
   ``hfps_regs``, "5,642", 875
   ``hfps_seq``, "5,163", 859
   ``hfps_topk``, "100,511", "16,051"

At 16K points the whole design misses its estimate by 104 ps, which leaves the clock in force, and the worst paths are again those of the cache lookup (``line_pin_q`` and ``u_req_fifo.rd_ptr_q`` into ``u_wb.wait_q`` and the line state).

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
   * - ``MACRO_PLACEMENT_TCL``
     - ``syn/macro_place.tcl``
     - see below
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no layout in the platform
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40, 0.60
     -
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks``
     - ``hfps_regs`` has more port bits than its die holds at every second track
   * - ``TNS_END_PERCENT``
     - 100
     - every failing endpoint is repaired, not only the worst
   * - ``PRE_FLOORPLAN_TCL``, ``PRE_MACRO_PLACE_TCL``, ``PRE_GLOBAL_PLACE_TCL``
     - ``syn/data_pins_only.tcl``
     - see below
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/final_checks.tcl``
     - prints the slack per corner and the count of unrouted nets

Every ``fakeram7`` and ``fakeregfile`` macro has all its signal pins on its left edge on M4, 24 to 72 nm from the ends of the macro's own M4 supply stripes. The router reaches such a pin cleanly only from a via on the M5 track 18 nm outside that edge. With the platform's macro placer, ``hfps_build`` and ``hfps_max`` were left with 1,699 and 1,714 router violations at these pins, and wider halos or a lower utilization did not help. ``syn/macro_place.tcl`` therefore stands the macros in columns along the right side of the core, tallest first and one kind to a column, pins towards the logic with a 12 um channel in front of each column, and snaps every macro so that its pins lie on the M4 tracks and the M5 track stands 18 nm off its edge. The platform's placer then finds no macro left to place.

Before placement the synchronized reset is a single unbuffered net to every register, so its recovery and removal checks would dominate the repair at floorplan and global placement. ``syn/data_pins_only.tcl`` turns those checks off for these three steps. The resizer buffers the reset after global placement, and every later step, the final report included, times recovery and removal again.

A unit passes when every net is routed, the router reports no DRC violation, setup and hold slack are not negative at both corners after extraction, and the routed netlist is proved equal to the RTL.

.. csv-table:: Layout, 16K-point configuration (slack in ps)
   :header: block, cells, setup WC, hold WC, setup BC, hold BC, router violations, unrouted nets, equivalence, minutes

   ``hfps_regs``, "8,581", 289.5, 21.9, 561.9, 15.4, 0, 0, proved, 2
   ``hfps_pwr``, "3,320", 152.4, 28.8, 512.2, 21.0, 0, 0, proved, 2
   ``hfps_mport``, "34,642", 246.9, 57.6, 434.9, 17.6, 0, 0, proved, 3
   ``hfps_ingest``, "10,047", 29.6, 43.1, 576.5, 12.3, 0, 0, proved, 2
   ``hfps_build``, "26,997", , , , , 6, , proved, 
   ``hfps_cube``, "39,284", 73.5, 35.1, 386.6, 17.3, 0, 0, proved, 4
   ``hfps_pcache``, "62,167", -240.0, 59.9, 408.2, 16.4, 0, 0, proved, 5
   ``hfps_dist``, "104,453", 94.9, 44.6, 551.8, 11.2, 0, 0, proved, 9
   ``hfps_max``, "54,488", 126.6, 56.2, 408.3, 18.9, 0, 0, proved, 7
   ``hfps_topk``, "109,458", 131.3, 72.7, 569.2, 23.8, 0, 0, proved, 5
   ``hfps_seq``, "9,024", 216.0, 22.6, 707.9, 13.7, 0, 0, proved, 2
   ``hfps_out``, "15,039", 145.3, 51.5, 429.7, 23.2, 0, 0, proved, 2

The table was measured by ``make pnr``, and the equivalence column by the same script's last step. Cells count the instances after layout, macros, buffers and hold cells included, and the slack is that of the extracted layout. ``hfps_build`` kept 6 router violations at the pin edge of two ``fakeregfile_128x64`` macros of the page table, so the flow stopped at the extraction of the final report and its slack was not measured. The row gives its synthesized cell count, and its routed netlist was proved equal to the RTL by ``make eqcheck``.

``hfps_pcache`` misses setup at the slow corner by 240 ps on the path from the read pointer of its request FIFO through the tag lookup to the ``miss_o`` and ``hit_o`` outputs, which carry the full 500 ps output budget. Its register-to-register paths meet. Every other unit meets every criterion.

A second layout of ``hfps_build`` with ``MACRO_ROWS_HALO_X`` raised from 2 to 6 um routed without violations, but its clock tree grew to about 450 ps, and the paths from ``cmd_i`` to ``u_morton.select_*_q`` then missed setup by 85 ps and hold by 187 ps at the slow corner, so the setting was not kept.

Equivalence
-----------

The reference is the RTL of the block elaborated as a flat netlist of word-level cells, with the SRAM macros left as black boxes that are compared at their pins. The candidate is the routed netlist that the flow writes at the end (``6_final.v``). The inner stages of the same unit's synthesis guide the proof. Registers are not paired one to one, because synthesis removes constant registers and layout may resize or rebuffer them. The proof is one-way: for every power-up state of the netlist there is a state of the RTL that behaves the same at every output in every cycle. Only a completed proof counts as a pass, and a check that ends without an answer is a failure.

Not run
-------

These steps have not run, and no figure in this manual stands for them:

* Layout of the whole block. At 16K points it has about 400,000 cells, so only the units are laid out, and the paths between units are timed by synthesis alone.
* Layout of the full-size configuration, which is only synthesized.
* Scan mode. ``test_en_i`` is held low in every timing run.
* Simulation of the synthesized netlist and its start from unknown values.
* A design rule check of the merged GDS beyond the router's own checks, since the platform has no sign-off deck.

In the fast-corner libraries the ``XOR2`` and ``XNOR2`` cells lack the timing arc from input A, which the timer passes by with a warning, so hold at the fast corner is not checked through that arc.
