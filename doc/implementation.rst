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
     - false path from the port (top and ``hfps_clocks``)
     - The reset asserts asynchronously and its release is retimed by the two-register synchronizer ``hfps_rst_sync``. The synchronized reset is timed like any other signal, with recovery and removal checks at every register it clears.
   * - ``test_en_i``
     - case analysis 0 (top and ``hfps_clocks``)
     - Scan mode is not signed off, so the test enable is held at its mission-mode value. This also removes the raw reset from the reset multiplexer in ``hfps_rst_sync``.
   * - ``qreqn_i``
     - false path from the port
     - The Q-Channel request is asynchronous by protocol and reaches only the two-register synchronizer in ``hfps_pwr``.

These two exceptions are applied only where a ``test_en_i`` port exists. That is the top and the clock block ``hfps_clocks``, the only blocks that receive the raw reset, because a unit's ``rst_ni`` is already the synchronized reset.

The gated unit clocks leave ``hfps_clocks`` through output ports, and these carry the same output delays as every other port. The timer treats the clock that arrives at such a port as data launched by ``clk_i``. The rising edge is checked for hold against the minimum output delay, and the falling edge for setup against the maximum output delay at the next rising edge. Each gated clock must therefore reach its port between 60 ps after the reference register's clock at the fast corner and 293 ps after it at the slow corner. A generated clock declared on these ports does not change this, because the timer still checks the arrival at the port against the output delay. The enable of each gate is timed by the setup and hold checks of the clock-gate cell at both corners, like a register input.

Synthesis
---------

Synthesis reads the full source list (``rtl/hfps_pkg.sv``, ``rtl/common``, every ``rtl/hfps_*.sv`` and ``rtl/hfps_top.sv`` last) and maps to the ASAP7 RVT libraries at the slow corner (SS, 0.63 V, 100 C, NLDM). The libraries are read in the order AO, INVBUF, OA, SIMPLE, SEQ, followed by the ``fakeram7_*`` and ``fakeregfile_*`` macro libraries, so that the standard cells set the units. The cells that the platform bars for layout (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``) are barred here too. The clock gate that ``hfps_clkgate`` instantiates is kept as written.

Every register holds the value of its RTL variable, never its complement, so that the equivalence checker can follow the registers from the RTL. Buffer trees for nets with four or more register or macro data pins are built during synthesis rather than left to layout, so that the netlist's own path timing is close to what layout will see.

Each unit and the clock block ``hfps_clocks`` are synthesized alone with their default parameters, and the top is synthesized with them kept as separate modules, so that the whole design reports its cells and area per unit. Every run writes the netlist, the inner stages used by the equivalence checker, and these reports into a folder named after the block (``build/synth/default/hfps_top`` for the whole design under ``make synth``), beside a ``summary.txt`` of all blocks and a copy of the sources that were read:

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

Measured by ``make synth`` in a fresh clone of commit d05c151, the RTL of this release. Area is in square micrometers and includes the SRAM macros. The script behind the target exits with status 0, and no block leaves a late endpoint. The run took 290 s for the whole design and 537 s for all fourteen blocks, while a layout run (``make pnr``) and the continuous-integration steps shared the eight-core machine at a load average of 13 to 17.

.. csv-table:: Synthesis, default configuration
   :header: block, cells, registers, area, estimated slack, worst path slack, late endpoints, seconds

   ``hfps_top``, "690,226", "165,077", "871,049", 1, 69.3, 0, 290
   ``hfps_clocks``, "20", "3", "4", 270, 269.3, 0, 1
   ``hfps_regs``, "9,631", "2,544", "1,551", 190, 297.4, 0, 5
   ``hfps_pwr``, "6,583", "1,450", "1,026", 188, 124.8, 0, 3
   ``hfps_mport``, "36,162", "9,842", "5,402", 173, 189.4, 0, 14
   ``hfps_ingest``, "10,470", "2,887", "3,679", 158, 174.3, 0, 4
   ``hfps_build``, "40,070", "7,742", "675,451", 17, 65.5, 0, 27
   ``hfps_cube``, "44,758", "10,519", "6,466", 7, 233.9, 0, 23
   ``hfps_pcache``, "47,172", "11,427", "12,377", 29, 128.7, 0, 19
   ``hfps_dist``, "99,635", "25,662", "15,138", 111, 129.8, 0, 29
   ``hfps_max``, "239,347", "62,347", "126,563", 6, 192.5, 0, 78
   ``hfps_topk``, "139,816", "26,297", "20,022", 147, 362.0, 0, 35
   ``hfps_seq``, "9,251", "2,702", "1,584", 142, 236.2, 0, 3
   ``hfps_out``, "8,860", "2,305", "2,248", 178, 183.0, 0, 5

.. csv-table:: Synthesis, default configuration, units inside the top
   :header: unit, cells, area

   ``hfps_build``, "40,242", "675,489"
   ``hfps_clocks``, "19", "4"
   ``hfps_cube``, "44,721", "6,545"
   ``hfps_dist``, "99,872", "15,166"
   ``hfps_ingest``, "10,690", "3,687"
   ``hfps_max``, "239,677", "126,511"
   ``hfps_mport``, "35,369", "5,299"
   ``hfps_out``, "8,585", "2,225"
   ``hfps_pcache``, "47,309", "12,381"
   ``hfps_pwr``, "6,606", "1,036"
   ``hfps_regs``, "9,520", "1,535"
   ``hfps_seq``, "8,799", "1,489"
   ``hfps_topk``, "138,746", "19,676"

The whole design meets the estimate by 1 ps and its worst path by 69.3 ps, from the builder's stage 5 valid register ``u_build.s5_valid_q`` into the ingest unit's room flag. That path crosses two units and was late in release 1.1.1 (-46.7 ps, from the builder's stage 4 valid into the ingest unit's output queue count), and neither unit changed since. Every unit alone meets its own budget, and the thinnest in the estimate are ``hfps_max`` (+6 ps), ``hfps_cube`` (+7 ps) and ``hfps_build`` (+17 ps). The cube unit's estimate is set by the path from the center cube's Morton code to its ``ptr_addr_o`` port, and its path-by-path slack is +233.9 ps, where release 1.1.1 left 65 endpoints late by up to -105.9 ps at its ``qry_valid_i`` input (Earlier releases).

Each figure is that of one deterministic run. In the runs made while the units were reworked, an edit in one unit moved paths of unchanged units by up to about 200 ps, so that the whole design swung between a pass and -174.6 ps, the worst being the memory port's write data skid, fed from the write data order through two 226-load buffer trees. Each late path so found was taken off its long chain in the RTL. The 20 endpoints of least slack in the whole design are these:

.. csv-table:: Worst 20 endpoints of the whole design, default configuration (``worst_ends.txt``, slack in ps)
   :header: endpoint, slack, startpoint

   ``u_ingest.room_q``, 69.3, ``u_build.s5_valid_q``
   ``u_mport.ar_stage_q[4]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[5]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[6]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[8]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[7]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[9]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[10]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[18]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[21]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[23]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[24]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[35]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[38]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[40]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[42]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_mport.ar_stage_q[43]``, 95.9, ``u_mport.g_rd_slice[1].u_slice.out_valid_q``
   ``u_ingest.u_out.count_q[3]``, 103.0, ``u_build.s5_valid_q``
   ``u_dist.square_q[359]``, 105.4, ``u_dist.mul_q[516]``
   ``u_dist.square_q[2849]``, 106.0, ``u_dist.mul_q[4236]``

Results, 16K-point configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth-16k`` in the same clone of commit d05c151, after ``make synth``. Its run of ``hfps_topk``, ``hfps_seq`` and ``hfps_out`` alone failed for lack of disk space, so those three rows come from a run of the same script on the same clone for those three blocks (``tools/synth.sh build/synth/16k_rest 16k hfps_topk hfps_seq hfps_out``). The whole design took 220 s, while a layout run and the continuous-integration steps shared the machine.

.. csv-table:: Synthesis, 16K-point configuration
   :header: block, cells, registers, area, estimated slack, worst path slack, late endpoints, seconds

   ``hfps_top``, "498,222", "115,158", "176,745", 4, -22.9, 82, 220
   ``hfps_clocks``, "20", "3", "4", 270, 269.3, 0, 0
   ``hfps_regs``, "9,658", "2,556", "1,554", 189, 267.1, 0, 3
   ``hfps_pwr``, "6,583", "1,450", "1,026", 188, 124.8, 0, 1
   ``hfps_mport``, "36,162", "9,842", "5,402", 173, 189.4, 0, 10
   ``hfps_ingest``, "10,470", "2,887", "3,679", 158, 174.3, 0, 2
   ``hfps_build``, "31,197", "7,392", "88,224", 2, 114.9, 0, 9
   ``hfps_cube``, "43,379", "10,117", "6,256", 25, 254.1, 0, 15
   ``hfps_pcache``, "45,377", "11,010", "12,111", 26, 149.0, 0, 13
   ``hfps_dist``, "99,374", "25,626", "15,118", 176, 143.5, 0, 23
   ``hfps_max``, "55,576", "12,778", "19,093", 19, 274.5, 0, 13
   ``hfps_topk``, "139,816", "26,297", "20,022", 147, 362.0, 0, 22
   ``hfps_seq``, "9,097", "2,666", "1,559", 217, 240.7, 0, 2
   ``hfps_out``, "8,860", "2,305", "2,248", 178, 183.0, 0, 2

.. csv-table:: Synthesis, 16K-point configuration, units inside the top
   :header: unit, cells, area

   ``hfps_build``, "30,400", "88,164"
   ``hfps_clocks``, "19", "4"
   ``hfps_cube``, "43,798", "6,334"
   ``hfps_dist``, "99,815", "15,170"
   ``hfps_ingest``, "10,796", "3,685"
   ``hfps_max``, "59,585", "19,668"
   ``hfps_mport``, "35,478", "5,308"
   ``hfps_out``, "8,738", "2,234"
   ``hfps_pcache``, "45,429", "12,119"
   ``hfps_pwr``, "6,605", "1,033"
   ``hfps_regs``, "9,581", "1,536"
   ``hfps_seq``, "8,571", "1,458"
   ``hfps_topk``, "139,338", "20,027"

Every unit alone meets its budget at 16K points, ``hfps_build`` by 2 ps in the estimate and +114.9 ps path by path. The whole design at 16K points meets the estimate by 4 ps but leaves 82 endpoints late path by path, worst -22.9 ps, so ``make synth-16k`` exits with status 1. This configuration is the one that ``make pnr`` lays out unit by unit, and the requirements time the full-size design, which meets. The late paths are these, grouped by endpoint and startpoint register:

.. csv-table:: Late paths of the whole design, 16K-point configuration
   :header: endpoint, startpoint, worst slack, endpoints

   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q``, ``u_max.u_level0.clearing_q``, -22.9, 32
   ``u_seq.u_status.status_q``, ``u_mport.rsp_q``, -20.3, 32
   ``u_seq.iteration_q``, ``u_mport.rsp_q``, -7.9, 18

The first group runs from the clearing flag of the level-0 max level into the storage of its change queue. The other two start at the memory port's write response register, which now holds the response already decoded by port, and reach the sequencer's status record and iteration count through the sequencer's logic. The 20 endpoints of least slack are these:

.. csv-table:: Worst 20 endpoints of the whole design, 16K-point configuration (``worst_ends.txt``, slack in ps)
   :header: endpoint, slack, startpoint

   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[12][3]``, -22.9, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[12][4]``, -22.9, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[12][5]``, -22.9, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[12][6]``, -22.9, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[1][3]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[1][4]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[1][5]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[1][6]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[2][3]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[2][4]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[2][5]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[2][6]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[3][3]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[3][4]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[3][5]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_max.u_level0.u_changes.u_ram.g_flops.mem_q[3][6]``, -20.3, ``u_max.u_level0.clearing_q``
   ``u_seq.u_status.status_q[72]``, -20.3, ``u_mport.rsp_q[3]``
   ``u_seq.u_status.status_q[73]``, -20.3, ``u_mport.rsp_q[3]``
   ``u_seq.u_status.status_q[74]``, -20.3, ``u_mport.rsp_q[3]``
   ``u_seq.u_status.status_q[75]``, -20.3, ``u_mport.rsp_q[3]``

Earlier releases
~~~~~~~~~~~~~~~~

The corrected RTL of release 1.1.1 (commit 0be61f6) gave the full-size design +4 ps in the estimate and +11.8 ps path by path, with no late endpoint, its worst path inside the sequencer's bound logic. Synthesized alone, ``hfps_cube`` left 65 endpoints late by up to -105.9 ps at full size and 9 late by up to -18.4 ps at 16K points, all from its ``qry_valid_i`` port at the 500 ps input budget through the ring push's ready into its job queue, so ``make synth`` and ``make synth-16k`` exited with status 1.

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

``make pnr`` runs the stock OpenROAD-flow-scripts ASAP7 platform from the synthesized netlist, with ``syn/config.mk`` as the design configuration. Each unit, and the clock block ``hfps_clocks`` with the reset synchronizer and the unit clock gates, is laid out as its own block from the same configuration and constraints. The settings that differ from the platform's defaults are these:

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
     - 40 (every block but ``hfps_build`` and ``hfps_clocks``), 0.60
     -
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks``
     - ``hfps_regs`` has more port bits than its die holds at every second track
   * - ``DIE_AREA``, ``CORE_AREA``
     - ``0 0 310 692``, ``1 1 309 691`` (``hfps_build`` only)
     - four of the builder's RAMs stand in one column, see below
   * - ``DIE_AREA``, ``CORE_AREA``
     - ``0 0 8 8``, ``1 1 7 7`` (``hfps_clocks`` only)
     - holds the delay chains after the clock gates
   * - ``POST_CTS_TCL``, ``HFPS_GATE_DELAY_STAGES``
     - ``syn/gate_delay.tcl``, 6 (``hfps_clocks`` only)
     - see below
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
   * - ``POST_FLOORPLAN_TCL``, and ``PRE_*_TCL`` of every step from ``RESIZE`` to ``FINAL_REPORT``
     - ``syn/all_pins.tcl``
     - see below
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/final_checks.tcl``
     - reads back the clock, the constraints, the slack per corner and the opens of the routed block

Every ``fakeram7`` and ``fakeregfile`` macro has all its signal pins on its left edge on M4, 24 to 72 nm from the ends of the macro's own M4 supply stripes. The router reaches such a pin cleanly only from a via on the M5 track 18 nm outside that edge. With the platform's macro placer, ``hfps_build`` and ``hfps_max`` were left with 1,699 and 1,714 router violations at these pins, and wider halos or a lower utilization did not help. ``syn/macro_place.tcl`` therefore stands the macros in columns along the right side of the core, tallest first and one kind to a column, pins towards the logic with a 12 um channel in front of each column, and snaps every macro so that its pins lie on the M4 tracks and the M5 track stands 18 nm off its edge. The platform's placer then finds no macro left to place.

The builder's two table banks hold 22 ``fakeram7_2048x39`` and 36 ``fakeregfile_128x64`` macros, twice those of release 1.0. Every table is read and written straight from the unit's ports, through the row and bank multiplexers, so these paths carry the port budget at both ends. On the square die that 40 % utilization gives (474 um), the macros took eleven RAM columns and three register-file columns, the far ones about 350 um from the logic, and setup missed by 664 ps after clock tree synthesis. The builder's die is therefore given in full, 310 um wide and 692 um tall, which holds four RAMs to a column. With ``HFPS_MACRO_SIDES=both``, ``syn/macro_place.tcl`` hands the columns to the right and left sides in turn. A column on the left is mirrored (``MY``), so that its pins face the logic in the middle, and it is snapped so that the M5 track stands 18 nm to the right of its pin edge. Without the variable the script places every column on the right exactly as before, and the other units with macros keep their placement.

Before placement the synchronized reset is a single unbuffered net to every register, so its recovery and removal checks would dominate the repair at floorplan, macro placement and global placement. ``syn/data_pins_only.tcl`` turns those checks off (``sta_recovery_removal_checks_enabled``) for these three steps only. The resizer buffers the reset in the step after global placement, and from that step on recovery and removal are timed and repaired at both corners like any other check.

The switch is a variable of the timer, and the constraints that a step writes hold its value, so a step that reads them inherits it. Because the floorplan writes the constraints that macro placement, global placement, the resizer and the detailed placement read, and the layout flow copies them on as ``3_place.sdc``, the checks would otherwise stay off up to the clock tree and beyond. Two measures keep them on:

* ``syn/all_pins.tcl`` turns the checks on again after the floorplan (``POST_FLOORPLAN_TCL``), before its constraints are written, so that no written constraints carry them off.
* The same script runs right after the design is loaded in every step from ``RESIZE`` on (``PRE_RESIZE_TCL``, ``PRE_DETAIL_PLACE_TCL``, ``PRE_REPAIR_TIMING_POST_PLACE_TCL``, ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``, ``PRE_DETAIL_ROUTE_TCL``, ``PRE_FILLCELL_TCL`` and ``PRE_FINAL_REPORT_TCL``).

Both scripts print ``recovery_removal_checks`` with the value in force to the step log, so every log from ``3_4_place_resized.log`` on must show 1, and ``make pnr`` fails a unit where one does not. ``syn/final_checks.tcl`` reports the switch as the final report left it.

In ``hfps_clocks`` the gated clocks reach their ports through the gate and a port buffer, only about 22 ps after the reference register at the fast corner, so hold at those ports missed by 35 ps at BC and 7 ps at WC. The tree builder spends no skew on a clock that is checked as data, and hold repair does not buffer clock nets. ``syn/gate_delay.tcl`` therefore places a chain of ``HFPS_GATE_DELAY_STAGES`` ``BUFx2_ASAP7_75t_R`` buffers after each gate once the tree is built, marks them so that later repairs keep them, and places them legally. Six stages leave margin at both ends of the window given under Constraints. Note that the rising edge of each gated clock then leaves the block about 90 ps after the reference register's clock at the fast corner and about 185 ps after it at the slow corner, where the gate alone gave about 25 ps and 50 ps. ``hfps_regs`` and ``hfps_pwr`` run on ``clk_i`` itself, so a clock plan of the whole block must make up this difference.

A unit passes when every net is routed, the router reports no DRC violation, setup and hold slack are not negative at both corners after extraction, and the routed netlist is proved equal to the RTL. After the final report, ``syn/final_checks.tcl`` reads these figures back from the routed and extracted block:

* the clocks of the timer, with name, source and period, and the clock that captures the worst path of each path group at each corner,
* setup and hold slack at ``WC`` and ``BC``, where a slack that is infinite or not a number is printed as ``none``,
* the constraints that the final timing read (``6_1_fill.sdc``), read again by a separate interpreter, which counts the clocks they create, the inputs but ``clk_i`` and the outputs that lack a minimum or a maximum delay, the ports under a false path, and the commands it does not know,
* the endpoints that the timer lists as unconstrained, where those reached only from a port under a false path (the synchronizer of ``qreqn_i``) are counted apart,
* the nets other than supply nets that have two or more pins and no wire.

``make pnr`` fails a unit when any of these figures is missing or cannot be read, when the clock is not ``clk_i`` at 1,667 ps at both corners, when a port lacks a delay, an endpoint is unconstrained or a false path starts at a port other than ``rst_ni`` and ``qreqn_i``, when a slack is negative, when the last iteration of the router leaves a violation, when a metal check of the final database finds an open, or when the equivalence check does not end in a proof. The script and the exact rules are described in ``tools/README.rst``.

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
* ``make pnr`` and ``make eqcheck`` as single runs of every block of ``UNITS`` on one commit. The layout table comes from runs of groups on four commits, whose RTL matches the current RTL in the files of each unit but for an assertion of the max levels that synthesis does not read, and the recipe of ``make eqcheck`` was run on the folder of each of these runs.
* Scan mode. ``test_en_i`` is held low in every timing run.
* Simulation of the routed netlists, and of any netlist with timing. ``make gate`` simulates the synthesized full-size netlist with zero delay (``doc/verification.rst``, Gate-level simulation).
* A design rule check of the merged GDS beyond the router's own checks, since the platform has no sign-off deck.

In the fast-corner libraries the ``XOR2`` and ``XNOR2`` cells lack the timing arc from input A, which the timer passes by with a warning, so hold at the fast corner is not checked through that arc.
