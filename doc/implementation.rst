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
     - 500 ps maximum, 50 ps minimum, from the clock at the reference register
   * - output delay, every output
     - 500 ps maximum, -50 ps minimum, from the clock at the reference register
   * - reference register
     - the first register of the block in name order, given by its clock pin (``-reference_pin``)
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 2 fF

The setup uncertainty covers clock jitter and what the extracted layout loses against the estimates of synthesis. The port budget gives the logic outside the block 500 ps on each side of the boundary, which leaves 667 ps for a path that runs straight from an input to an output. The minimum output delay of -50 ps is the hold time that a receiving register outside may need. A unit synthesized or laid out alone has the same budget on its own ports, although most of them face another unit inside the block, so a path that fails only at a unit's port is checked again in the whole design.

The port delays count from the clock as it arrives at the reference register, not from the edge at ``clk_i``. The logic across a port clocks its registers through a tree of about the same depth, so a budget that starts at the clock port charges every output with the whole insertion delay of the block's own tree and credits every input with the same amount. In release 1.1, whose budget started at the port, ``hfps_build`` missed setup at the slow corner by 107.3 ps on 95 outputs whose registers see the clock about 520 ps after the port. With the reference register, inputs and outputs carry the same insertion delay. The timer follows the arrival at that pin, so this holds at both corners, for setup and hold alike, and after every change of the tree. Before clock tree synthesis the clock is ideal and the reference adds nothing. The tree is balanced, so the first register in name order stands for the others within the skew of the tree, which the layout table gives for every unit.

A virtual clock with a fixed source latency per unit was not used, because one latency cannot match both corners. The builder's tree, for example, reaches the median register 522 ps after the port at the slow corner and 286 ps after it at the fast one, so a latency measured at the slow corner would ask for about 236 ps more hold time on every output at the fast corner than the tree gives. A measured figure would also go stale with every change of the tree.

Inputs now lose the time that an ideal clock at the port gave them. An output that a register drives with little logic between needs hold buffers, because the -50 ps minimum output delay asks that it change no earlier than 50 ps after the clock at the registers. Synthesis builds no clock tree. Its path-by-path timing takes the clock as ideal, so there the reference adds nothing and a port has the same budget as in layout. Its estimate times the port delays from the clock port with its own model of the tree, as before, so the estimated slack at a port follows the earlier budget (``tools/README.rst``).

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
   * - ``worst_ends.txt``
     - the 20 endpoints of least path-by-path slack, late or not, one line each with its worst startpoint
   * - ``cells.txt``, ``memories.txt``, ``design_rules.txt``
     - cell usage by module, inferred memories, slew, capacitance and fan-out limits

Two slack figures are reported, and they answer different questions. The estimated slack comes from a rough placement with a modeled clock tree and layout repair, and is the figure that synthesis optimizes against. The worst path slack is a path-by-path timing of the netlist with an ideal clock and wire loads estimated from the total area, which is pessimistic for local paths on a large die. A path counts as late when its path-by-path slack is negative.

When the estimate misses the clock by more than about 15 %, synthesis stops building for the given clock and aims at the period it can reach, so every other path of that netlist may come out late by as much as the worst one. Only the paths that cause the miss are then meaningful, and the rest of the list must be read again once they are fixed.

Results, default configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth`` on the RTL of commit 0be61f6, which differs from the release 1.1.1 RTL in two places that synthesis reads and in one assertion of the max levels. The register ports take their copy of the reset release from the second stage of the reset synchronizer, and the build slot of the sequencer clears its entry state without waiting on the restart and fatal guards. Area is in square micrometers and includes the SRAM macros. The script behind the target exits with status 1 because of the late endpoints of ``hfps_cube`` alone, so ``make`` ends with an error. The run took 83 s for the whole design and 163 s for all thirteen blocks. The load average of the eight-core machine stood at about 1 when it started, and a layout run of ``hfps_seq`` on three cores shared the machine for part of that time. The machine was thus far less loaded than in the release run, which took 753 s for the whole design.

.. csv-table:: Synthesis, default configuration
   :header: block, cells, registers, area, estimated slack, worst path slack, late endpoints, seconds

   ``hfps_top``, "686,072", "163,200", "870,709", 4, 11.8, 0, 83
   ``hfps_regs``, "9,579", "2,504", "1,541", 234, 265.1, 0, 1
   ``hfps_pwr``, "6,583", "1,450", "1,026", 188, 124.8, 0, 1
   ``hfps_mport``, "36,046", "9,818", "5,384", 98, 119.2, 0, 4
   ``hfps_ingest``, "10,470", "2,887", "3,679", 158, 174.3, 0, 1
   ``hfps_build``, "40,070", "7,742", "675,451", 17, 65.5, 0, 8
   ``hfps_cube``, "46,618", "10,508", "6,830", 16, -105.9, 65, 8
   ``hfps_pcache``, "47,680", "11,220", "12,362", 3, 42.7, 0, 7
   ``hfps_dist``, "89,909", "24,333", "14,072", 27, 55.9, 0, 10
   ``hfps_max``, "237,772", "62,277", "126,425", 4, 163.8, 0, 26
   ``hfps_topk``, "139,816", "26,297", "20,022", 147, 362.0, 0, 11
   ``hfps_seq``, "9,239", "2,700", "1,582", 143, 129.2, 0, 1
   ``hfps_out``, "9,394", "2,557", "2,352", 42, 101.7, 0, 1

.. csv-table:: Synthesis, default configuration, units inside the top
   :header: unit, cells, area

   ``hfps_build``, "40,389", "675,458"
   ``hfps_cube``, "48,246", "6,955"
   ``hfps_dist``, "89,491", "14,137"
   ``hfps_ingest``, "10,715", "3,688"
   ``hfps_max``, "239,574", "126,506"
   ``hfps_mport``, "34,892", "5,207"
   ``hfps_out``, "9,564", "2,330"
   ``hfps_pcache``, "47,547", "12,339"
   ``hfps_pwr``, "6,683", "1,037"
   ``hfps_regs``, "9,560", "1,530"
   ``hfps_seq``, "8,788", "1,488"
   ``hfps_topk``, "140,529", "20,024"

The whole design meets the estimate by 4 ps and leaves no late endpoint path by path. Its worst path (+11.8 ps) stays inside the sequencer's bound logic, from ``u_seq.u_bound.radius_clamped_q[0]`` to ``u_seq.u_bound.group_bound_q[31]``. Of the units synthesized alone, only ``hfps_cube`` leaves late endpoints at its own budget. The thinnest of the others are ``hfps_pcache`` (+3 ps in the estimate) and ``hfps_max`` (+4 ps in the estimate).

.. csv-table:: Late paths, default configuration
   :header: block, from, to, slack, endpoints

   ``hfps_cube`` alone, input ``qry_valid_i``, "``u_job_fifo.mem_q``, ``wr_ptr_q`` and ``count_q``", -105.9, 65

The late paths of ``hfps_cube`` alone start at its ``qry_valid_i`` port, which a unit alone times with 500 ps of input delay, and end in its job queue (total -4,275.2 ps). In the whole design that port is driven by the sequencer, and no path into the queue is among the 20 worst. The routed ``hfps_cube`` meets its budget by 347.7 ps at the slow corner (Layout). These misses are listed in ``doc/known_issues.txt`` (``clock-full``).

Release 1.1.1 gave the whole design -22 ps in the estimate and 3 late endpoints, worst -46.7 ps, from the builder's stage 4 valid register into the count of the ingest unit's output queue. Those endpoints are no longer among the 20 worst, so they now meet by at least 69.5 ps. Neither change touches the builder or the ingest unit, so that path was not mended. It moved as unrelated edits move the paths of this synthesis (Earlier releases), and it can be late again after another edit. Of the units alone only ``hfps_seq`` changed (11 cells fewer, +7 ps in the estimate, +2.5 ps path by path), and ``hfps_cube`` alone still leaves 65 late endpoints at -105.9 ps. The 20 endpoints of least slack in the whole design are these:

.. csv-table:: Worst 20 endpoints of the whole design, default configuration (``worst_ends.txt``, slack in ps)
   :header: endpoint, slack, startpoint

   ``u_seq.u_bound.group_bound_q[31]``, 11.8, ``u_seq.u_bound.radius_clamped_q[0]``
   ``u_seq.u_bound.group_bound_q[30]``, 19.3, ``u_seq.u_bound.radius_clamped_q[0]``
   ``u_pcache.u_banks.g_dist_bank[0].u_bank.g_macro.g_rows[0].g_cols[2].g_m.u_macro`` pin ``waddr_in[1]``, 51.8, ``u_pcache.u_mshr.beat_q[2]``
   ``u_pcache.u_banks.g_dist_bank[0].u_bank.g_macro.g_rows[0].g_cols[3].g_m.u_macro`` pin ``waddr_in[1]``, 51.8, ``u_pcache.u_mshr.beat_q[2]``
   ``u_pcache.u_banks.g_dist_bank[0].u_bank.g_macro.g_rows[0].g_cols[0].g_m.u_macro`` pin ``waddr_in[1]``, 51.8, ``u_pcache.u_mshr.beat_q[2]``
   ``u_pcache.u_banks.g_dist_bank[0].u_bank.g_macro.g_rows[0].g_cols[1].g_m.u_macro`` pin ``waddr_in[1]``, 51.8, ``u_pcache.u_mshr.beat_q[2]``
   ``u_pcache.u_banks.g_dist_bank[0].u_bank.g_macro.g_rows[0].g_cols[2].g_m.u_macro`` pin ``waddr_in[2]``, 51.8, ``u_pcache.u_mshr.beat_q[2]``
   ``u_pcache.u_banks.g_dist_bank[0].u_bank.g_macro.g_rows[0].g_cols[3].g_m.u_macro`` pin ``waddr_in[2]``, 51.8, ``u_pcache.u_mshr.beat_q[2]``
   ``u_pcache.u_banks.g_dist_bank[0].u_bank.g_macro.g_rows[0].g_cols[0].g_m.u_macro`` pin ``waddr_in[2]``, 51.8, ``u_pcache.u_mshr.beat_q[2]``
   ``u_pcache.u_banks.g_dist_bank[0].u_bank.g_macro.g_rows[0].g_cols[1].g_m.u_macro`` pin ``waddr_in[2]``, 51.8, ``u_pcache.u_mshr.beat_q[2]``
   ``u_pcache.u_wb.u_copy_fifo.mem_q[8][7]``, 57.7, ``u_pcache.u_flush.flush_line_q[2]``
   ``u_pcache.u_wb.u_copy_fifo.mem_q[8][6]``, 57.8, ``u_pcache.u_flush.flush_line_q[2]``
   ``u_pcache.u_wb.u_copy_fifo.mem_q[8][9]``, 57.8, ``u_pcache.u_flush.flush_line_q[2]``
   ``u_pcache.u_wb.u_copy_fifo.mem_q[8][8]``, 57.8, ``u_pcache.u_flush.flush_line_q[2]``
   ``u_dist.cmp_node_q[611]``, 58.2, ``u_dist.dist_q[926]``
   ``u_dist.cmp_node_q[613]``, 69.5, ``u_dist.dist_q[926]``
   ``u_dist.cmp_node_q[617]``, 69.5, ``u_dist.dist_q[926]``
   ``u_dist.cmp_node_q[619]``, 69.5, ``u_dist.dist_q[926]``
   ``u_dist.cmp_node_q[624]``, 69.5, ``u_dist.dist_q[926]``
   ``u_dist.cmp_node_q[603]``, 69.5, ``u_dist.dist_q[926]``

Results, 16K-point configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth-16k`` on the RTL of commit 0be61f6, which differs from the release RTL of f487e98 in the reset synchronizer (``rtl/common/hfps_rst_sync.sv``), the sequencer's build slot (``rtl/hfps_seq_bslot.sv``) and one assertion of ``rtl/hfps_max_level.sv`` that synthesis does not read. No other synthesis or layout ran beside it on the eight-core machine, because the full-size run of ``make synth`` had ended before it started, and the load average stayed below 2.1 in samples taken once a minute. It took 60 s for the whole design and 115 s in all, against 609 s for the whole design in the release run beside ``make synth``. The script behind the target exits with status 1 because of the late endpoints of ``hfps_cube`` alone, so ``make`` ends with an error.

.. csv-table:: Synthesis, 16K-point configuration
   :header: block, cells, registers, area, estimated slack, worst path slack, late endpoints, seconds

   ``hfps_top``, "486,952", "113,379", "175,388", 5, 16.4, 0, 60
   ``hfps_regs``, "9,659", "2,516", "1,549", 223, 275.2, 0, 1
   ``hfps_pwr``, "6,583", "1,450", "1,026", 188, 124.8, 0, 0
   ``hfps_mport``, "36,046", "9,818", "5,384", 98, 119.2, 0, 4
   ``hfps_ingest``, "10,470", "2,887", "3,679", 158, 174.3, 0, 2
   ``hfps_build``, "31,197", "7,392", "88,224", 2, 114.9, 0, 5
   ``hfps_cube``, "45,812", "10,175", "6,637", 33, -18.4, 9, 8
   ``hfps_pcache``, "45,746", "10,797", "12,084", 18, 20.5, 0, 7
   ``hfps_dist``, "89,599", "24,297", "14,048", 5, 47.5, 0, 9
   ``hfps_max``, "54,533", "12,737", "18,973", 6, 257.8, 0, 6
   ``hfps_topk``, "139,816", "26,297", "20,022", 147, 362.0, 0, 11
   ``hfps_seq``, "9,074", "2,664", "1,556", 144, 129.5, 0, 1
   ``hfps_out``, "9,394", "2,557", "2,352", 42, 101.7, 0, 1

The whole design meets the estimate by 5 ps and its worst path by 16.4 ps, so it leaves no late endpoint. ``hfps_cube`` alone leaves 9, from the same input port as at full size. Every other unit alone meets, ``hfps_build`` by 2 ps in the estimate and ``hfps_pcache`` by 20.5 ps path by path.

Against the release 1.1.1 run, the whole design gained 1 ps in the estimate and 43 ps path by path, and its one late endpoint is gone. That endpoint was the write order count of the memory port (``u_mport.u_data.u_order.count_q[3]``, -26.6 ps from ``u_mport.g_wr_slice[2].u_slice.out_valid_q``). It is no longer among the 20 worst, so it now meets by at least 23.6 ps, although the memory port's RTL did not change. This is the movement between runs that is described under Earlier releases, so the path is not taken as mended. The compare tree of the distance unit (``u_dist.cmp_node_q``) moved the other way with unchanged RTL, from past 80 ps, where the release list of the 20 worst ended, to 23.4 ps. ``hfps_cube`` alone gives the release figures (-18.4 ps, 9 late endpoints). Of the units alone only ``hfps_seq`` moved, from 9,100 cells, +156 ps in the estimate and +128.1 ps path by path to the figures above. The other units alone gave exactly the cells, area and slack of the release run.

.. csv-table:: Late paths, 16K-point configuration
   :header: block, from, to, slack, endpoints

   ``hfps_cube`` alone, input ``qry_valid_i``, "``u_job_fifo.mem_q`` and ``wr_ptr_q``", -18.4, 9

The late paths of ``hfps_cube`` alone start at its ``qry_valid_i`` port at the 500 ps input budget and end in its job queue (total -102.3 ps). In the whole design that port is driven by the sequencer, and no path into the queue is among the 20 worst. The routed ``hfps_cube`` meets its budget by 347.7 ps at the slow corner (Layout). The 20 endpoints of least slack in the whole design are these:

.. csv-table:: Worst 20 endpoints of the whole design, 16K-point configuration (``worst_ends.txt``, slack in ps)
   :header: endpoint, slack, startpoint

   ``u_seq.u_bound.group_bound_q[31]``, 16.4, ``u_seq.u_bound.radius_clamped_q[0]``
   ``u_dist.cmp_node_q[434]``, 23.4, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[430]``, 23.4, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[432]``, 23.4, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[420]``, 23.4, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[426]``, 23.4, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[427]``, 23.4, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[431]``, 23.4, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[433]``, 23.4, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[435]``, 23.4, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[419]``, 23.4, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[421]``, 23.5, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[425]``, 23.5, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[428]``, 23.5, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[424]``, 23.5, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[423]``, 23.5, ``u_dist.dist_q[618]``
   ``u_seq.u_bound.group_bound_q[30]``, 23.6, ``u_seq.u_bound.radius_clamped_q[0]``
   ``u_dist.cmp_node_q[429]``, 23.6, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[436]``, 23.6, ``u_dist.dist_q[618]``
   ``u_dist.cmp_node_q[422]``, 23.6, ``u_dist.dist_q[618]``

Earlier releases
~~~~~~~~~~~~~~~~

Release 1.1 (RTL of commit a759f5c) gave the whole design 665,893 cells and 867,760 square micrometers, +9 ps in the estimate and 157 late endpoints path by path, worst -123.6 ps. The worst of them ran from the register block's descriptor fetch state through the memory port's read arbitration to the ready of the cache's read port, which enables the cache's miss select fields. ``hfps_seq`` alone left 11 late endpoints (-93.8 ps) from its ``retire_valid_i`` port. At 16K points the whole design met the estimate by 1 ps and left 4 late endpoints, worst -35.3 ps, and every unit alone met. Note that unrelated edits move individual paths of this synthesis by up to about 150 ps, as runs of nearly identical RTL showed, so a path that meets by a few tens of picoseconds can miss in another run.

Release 1.1.1 was closed in two rounds on the paths of release 1.1. The first round gave every client port of the memory port a two-entry request slice and every write port a data slice, with registered readies and arbitration from the slice outputs, and registered the memory port's error-in-flight flags a cycle ahead. It registered the ingest unit's record room and beat credit, the output unit's burst room and readies, the cube unit's query ready and queue credit, the sequencer's retire at its port and the build slot's loads under registered state decodes, split the build slot's cycle counter, and registered the low sum of the record address. A whole-design run of that RTL met the estimate by 0 ps and left 98 late endpoints (-85.1 ps), all in units that release 1.1 had met by a few tens of picoseconds: the serializer of the distance lanes, whose page pop waited for its lane search, and the refresh enable of the max levels, which decoded the change queue of the level below. The second round kept the serializer's remaining lanes and last pick in registers, registered each max level's idle from its next-state terms, and chose the next compare of the block maximum tree and of the max levels' quarter stage from compares registered a stage ahead. After both rounds the release RTL (commit f487e98) gave the whole design 681,530 cells and 870,117 square micrometers, -22 ps in the estimate and 3 late endpoints path by path, worst -46.7 ps, from the builder's stage 4 valid register into the count of the ingest unit's output queue, and ``hfps_cube`` alone left 65 late endpoints (-105.9 ps) from its ``qry_valid_i`` port.

Release 1.1 holds two jobs in flight, with a build slot and a sample slot in the sequencer, a region check in the register block and two table banks in the builder. The first runs of the whole design with two jobs in flight met the estimate by 30 ps and left one late endpoint (-9.6 ps) at the end of the region check's group table. Synthesized alone, ``hfps_regs`` left 17 late endpoints (-105 ps, from the debug window's page distance base at its input budget) and ``hfps_ingest`` left 2 (-65 ps, from the readback context's discard input into its credit). The state decode was then taken off the build slot's cycle counter, and the ingest credit was selected from sums of registers and later taken off the discard inputs. The region ends and the group product are now added in halves with a registered carry, and the debug, descriptor and record addresses are formed by carry select from registers.

Release 1.0 was closed in four rounds. The first round registered the sequencer's commands and phase towards the other units, split the cache lookup into a registered tag match and an action stage, decoded the builder's split once per job, pipelined the address adds of the builder, the ingest unit and the cache, split the distance sums and the max tree's compares into chunks, and moved the cube unit's ring decode, reach and distance sums a stage earlier. It took the whole design from -323 ps in the estimate (clock given up, 29,526 late endpoints) to +18 ps with 420 late endpoints. The second round registered the cache victim one-hot, searched the memory port's free write entry from registers, cut the lane multiplies into 5-bit products within their two stages, and moved the cube unit's ring window and stop test off the ring register. That left 29 late endpoints: the performance counter adds of ``hfps_pwr`` (-42 ps) and the cache's fill address select from the write-back buffer's valid bits (-37 ps).

The third round registered each counter's step and split its add into a narrow add whose carry selects a prepared increment of the upper bits. The cache's miss select fields now load whenever the select stage can take an entry, a new write-back's wait mask is found a cycle after allocation from the table's own registers, the write-back copy takes the discard a cycle late, and the victim search keeps its round-robin start as a mask. The selectors' row output was given a second entry, so that the output unit's ready no longer reaches the chain, and the output unit keeps its ring slot end in a register. Runs of the whole design then showed other late paths, worst -98 ps with 107 endpoints, in the cube unit's block test, the top-k chain's key compare and the cache's fill beat into the waiter table.

The fourth round started the cube unit's long paths from registers (the center cube registered at the query, the block test's range held in blocks, the bit scan decoded byte by byte), compared each top-k cell's next key a cycle ahead with a one-hot emit tag, which costs about 28,000 cells, and announced the end of a fill one cycle after its last beat. The release 1.0 RTL then met the estimate by 45 ps with 647,142 cells and left one late endpoint (-24 ps) in the cube unit's block test.

Elaboration check
~~~~~~~~~~~~~~~~~

``make elab`` elaborates the default configuration as synthesis reads it and fails on a latch, a combinational loop, or an undriven or multiply driven net. The clock-gate wrapper ``hfps_clkgate`` stays a black box there, because its latch would be refused.

A read of an array whose size is not a power of two is guarded by a compare of the index with the size and gives a fixed value past the end. This covers the queues of depth 10 in the cube unit, the one-word top level of the max hierarchy, the RAMs of a single macro row and the three tail strobes of the output unit. Every such index stays in range in operation, as assertions check in simulation, so the guard changes no behaviour and only keeps the netlist from depending on an index that cannot occur. The register block's region check (``rtl/hfps_regs_region.sv``) reads the new and held regions of the pair under compare, and the held region's used bit, without such a guard. Synthesis of the release 1.1 RTL warns about these three reads at both sizes, and ``make elab`` does at the default configuration. One more such read is left in the single-port RAM wrapper ``hfps_ram_sp``, whose row register is read without a guard when the RAM is one macro row deep, which happens only with the 16K-point tables. That register is loaded with zero on every read, so only the output before the first read after power-up depends on it, and that output is undefined for any macro. It was left as it is so that the 16K layouts of the builder and the max hierarchy stay those of the RTL that was laid out.

The check passes with warnings that a register clocks logic which reads registers of the same edge (177 of them under ``make elab`` on the release 1.1 RTL, where release 1.0 gave 159). On the release 1.0 RTL each named a register whose output reaches the enable of a unit clock gate, and the check, which cannot see into the black box, takes the gated clock to follow that enable at once. The latch of the gate is closed while ``clk_i`` is high, so an enable that changes after a rising edge takes effect at the next rising edge, and there is no race in simulation or in the netlist. ``tools/README.rst`` lists the runs that show this.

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
   :header: block, commit, cells, setup WC, hold WC, setup BC, hold BC, router violations, unrouted nets, equivalence, minutes

   ``hfps_regs``, 8c90d05, "12,711", 379.6, 26.2, 555.0, 12.7, 0, 0, proved, 3
   ``hfps_pwr``, 862a933, "8,197", 440.2, 26.2, 539.7, 12.8, 0, 0, proved, 4
   ``hfps_mport``, f487e98, "41,898", 430.1, 30.1, 528.3, 17.5, 0, 0, proved, 13
   ``hfps_ingest``, 8c90d05, "13,036", 401.8, 28.0, 779.6, 13.3, 0, 0, proved, 4
   ``hfps_build``, 862a933, "43,087", 168.1, 58.1, 342.5, 16.4, 0, 0, proved, 22
   ``hfps_cube``, 8c90d05, "48,197", 347.7, 27.5, 516.2, 15.8, 0, 0, proved, 4
   ``hfps_pcache``, 862a933, "56,929", 434.6, 45.7, 530.3, 13.5, 0, 0, proved, 20
   ``hfps_dist``, f487e98, "98,013", 285.5, 38.9, 526.3, 15.6, 0, 0, proved, 17
   ``hfps_max``, f487e98, "59,842", 399.4, 53.1, 513.5, 9.7, 0, 0, proved, 16
   ``hfps_topk``, 862a933, "145,692", 355.9, 72.0, 524.9, 24.7, 0, 0, proved, 53
   ``hfps_seq``, 0be61f6, "13,374", 330.8, 35.4, 745.3, 14.1, 0, 0, proved, 1
   ``hfps_out``, 8c90d05, "11,781", 245.7, 45.4, 513.8, 12.4, 0, 0, proved, 2

The rows come from ``tools/pnr.sh``, the script behind ``make pnr``, with the settings above and the port delays counted from the reference register. Each row names the commit of the sources that its run read. The ``hfps_seq`` row reads 0be61f6, which mends the entry clear of the build slot in ``rtl/hfps_seq_bslot.sv`` and the reset synchronizer, which only ``hfps_top`` instantiates. No other file of a laid-out unit changed between the release RTL of f487e98 and 0be61f6, apart from an assertion of the max levels that synthesis does not read, so the other rows still stand. In the files of their units they read the release RTL. The rows of 862a933 read the RTL of b14bdf4, and the files of ``hfps_build``, ``hfps_pcache``, ``hfps_topk`` and ``hfps_pwr`` did not change after it. The rows of 8c90d05 read RTL that differs from the release only in ``rtl/hfps_dist.sv``, ``rtl/hfps_max_level.sv`` and ``rtl/hfps_mport.sv``, so ``hfps_mport``, ``hfps_dist`` and ``hfps_max`` were laid out again on f487e98. These runs were made in groups side by side with two cores each (``PNR_CORES=2``), at most three at once: ``hfps_build`` alone, ``hfps_pwr`` alone, ``hfps_topk`` then ``hfps_max``, and ``hfps_dist`` then ``hfps_pcache`` on 862a933, then ``hfps_dist`` then ``hfps_seq``, ``hfps_max`` then ``hfps_cube``, and ``hfps_ingest``, ``hfps_regs`` then ``hfps_out`` on 8c90d05, then ``hfps_mport``, ``hfps_dist`` and ``hfps_max`` each alone on f487e98. ``hfps_seq`` was then laid out alone on 0be61f6 with three cores (``make pnr UNITS=hfps_seq PNR_CORES=3``), beside a synthesis of the full-size design. The equivalence column comes from the check that the layout script runs as its last step. The recipe of ``make eqcheck`` was then run on the folder of each run of the table, through ``tools/eqcheck.sh`` for the earlier runs and as ``make eqcheck UNITS=hfps_seq`` for the last, and it exited 0 for every unit, after 88 seconds for ``hfps_build``, 23 for ``hfps_pwr``, 292 for ``hfps_topk``, 170 for ``hfps_pcache``, 36 for ``hfps_mport``, 47 for ``hfps_max``, 7 for ``hfps_ingest``, 10 for ``hfps_regs``, 7 for ``hfps_out``, 53 for ``hfps_dist``, 30 for ``hfps_cube`` and 3 for ``hfps_seq``. The routed ``hfps_seq`` was also checked against a copy of its sources with the build slot of 9066381, from before the mend, and was reported different (exit 1), so the routed netlist carries the mend. Cells count the instances after layout, macros, buffers and hold cells included, and the slack is that of the extracted layout. The minutes are those of the layout flow alone, rounded up, on a machine shared with other runs.

.. csv-table:: Clock latency after layout, 16K-point configuration (ps after the clock port)
   :header: block, reference register, reference WC, median WC, reference BC, median BC

   ``hfps_regs``, ``abort_q``, 129.4, 128.1, 68.7, 67.3
   ``hfps_pwr``, ``bld_q[0]``, 98.7, 99.4, 51.4, 52.6
   ``hfps_mport``, ``ar_stage_q[0]``, 172.6, 174.4, 95.0, 94.4
   ``hfps_ingest``, ``admitted_q[0]``, 234.2, 244.7, 115.9, 119.2
   ``hfps_build``, ``coord_base_q[0]``, 526.3, 521.6, 293.2, 285.6
   ``hfps_cube``, ``bit_offset_q[100]``, 174.1, 176.3, 95.8, 96.6
   ``hfps_pcache``, ``clear_q``, 224.2, 220.4, 122.1, 120.5
   ``hfps_dist``, ``alive_q``, 233.1, 236.1, 129.0, 130.9
   ``hfps_max``, ``alive_q``, 208.4, 207.4, 113.0, 112.1
   ``hfps_topk``, ``alloc_k_q[0]``, 284.1, 284.8, 156.5, 158.9
   ``hfps_seq``, ``bld_desc_failed_q``, 128.0, 128.1, 66.3, 66.4
   ``hfps_out``, ``addr_q[0]``, 129.6, 130.1, 68.2, 68.0

The latencies are read by ``syn/final_checks.tcl`` at the end of ``make pnr``, the slow corner as the latest arrival over both corners and the fast corner as the earliest. The median is taken over every register clock pin of the unit. The runs of ``hfps_build`` and ``hfps_pwr`` ended before the script printed latencies, so the same script was run again on their routed and extracted layouts. In every unit the reference register lies within 11 ps of the median at both corners, and within 8 ps but for ``hfps_ingest`` at the slow corner.

Every unit meets every criterion. ``hfps_build`` now meets setup at the slow corner by 168.1 ps, where the port budget at the clock port had left it 107.3 ps short on 95 outputs. Its worst setup path at the slow corner now starts at the input ``ptr_re_i`` and ends at a page-table macro of bank 0, so the table reads and writes from its ports still set its figure, but with the same latency at both ends. The worst hold path at the fast corner ends at the output ``dbg_rsp_o[47]`` (16.4 ps), one of the outputs that the minimum output delay now asks to hold past the clock at the registers. The floorplans tried for the builder are listed below with their worst setup slack at the slow corner. Where a run was stopped early, the figure is that of its last finished step.

.. csv-table:: Builder floorplans tried (slack in ps)
   :header: die, macro columns, ports, clock tree, port budget, last step, setup WC

   "474 um by 474 um (40 % utilization)", right, free, default, clock port, clock tree, -664.3
   "310 um by 692 um", right, free, default, clock port, placement (ideal clock), -398.5
   "310 um by 692 um", right, left edge, default, clock port, clock tree, -268.7
   "310 um by 692 um", both sides, free, default, clock port, clock tree, -315.0
   "310 um by 692 um", both sides, left and right edges, leaves up to 40 registers, clock port, routed and extracted, -124.1
   "310 um by 692 um", both sides, left and right edges, "leaves up to 40 registers, 75 ps slew", clock port, routed and extracted, -107.3
   "310 um by 692 um", both sides, left and right edges, "leaves up to 64 registers, 100 ps slew", clock port, clock tree, -192.7
   "390 um by 512 um", both sides, left and right edges, "leaves up to 64 registers, 100 ps slew", clock port, clock tree, -304.0
   "310 um by 692 um", both sides, left and right edges, "leaves up to 40 registers, 75 ps slew", reference register, routed and extracted, 168.1

The fifth run also ended 9.7 ps short of hold at the fast corner, which the sixth meets by 17.3 ps. At the end of placement, with an ideal clock, the floorplan with columns on both sides left 8 late endpoints (worst -91.4 ps), where the single row of columns on the tall die left 16 (worst -164.2 ps). In every run that reached the clock tree, the latest register clock came 527 ps or more after the port, so no floorplan brought the outputs within a budget that starts at the clock port. The last run keeps the floorplan and tree of the sixth and counts the port delays from the reference register.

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

* Layout of the whole block. At 16K points it has about 490,000 cells, so only the units are laid out, and the paths between units are timed by synthesis alone.
* Layout of the full-size configuration, which is only synthesized.
* ``make pnr`` and ``make eqcheck`` as single runs of all twelve units on one commit. The layout table comes from runs of groups on four commits, whose RTL matches the current RTL in the files of each unit but for an assertion of the max levels that synthesis does not read, and the recipe of ``make eqcheck`` was run on the folder of each of these runs.
* Scan mode. ``test_en_i`` is held low in every timing run.
* Simulation of the routed netlists, and of any netlist with timing. ``make gate`` simulates the synthesized full-size netlist with zero delay (``doc/verification.rst``, Gate-level simulation).
* A design rule check of the merged GDS beyond the router's own checks, since the platform has no sign-off deck.

In the fast-corner libraries the ``XOR2`` and ``XNOR2`` cells lack the timing arc from input A, which the timer passes by with a warning, so hold at the fast corner is not checked through that arc.
