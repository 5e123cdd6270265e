# Haslemere-FPS

Haslemere-FPS is an exact farthest-point-sampling and neighbor-grouping engine for LiDAR point clouds, written in SystemVerilog for ASAP7 at 600 MHz. It takes jobs from a descriptor ring, reads up to 131,072 points per job through a 256-bit AXI4 master, samples M points by exact FPS with 16 integer distance lanes, and writes the samples, their coordinates and, in ball-query and kNN modes, a table of K neighbors per sample. The algorithm follows "NS-FPS: Accelerating Farthest Point Sampling via Neighbor Search in Large-Scale Point Clouds" (sections IV and V) in exact integer arithmetic, so the output matches a brute-force model bit for bit.

```
            AXI4-Lite        irq   Q-Channel
               |              ^       |
        +------v------+       |   +---v----+
        |  hfps_regs  |-------+   |hfps_pwr| clock enables, counters
        +------+------+           +--------+
               | jobs
        +------v------+   queries  +-----------+  page requests  +-------------+
        |  hfps_seq   |----------->| hfps_cube |---------------->| hfps_pcache |
        +--+---+---+--+            +-----+-----+                 +------+------+
           |   |   ^                     | table reads                  | pages
           |   |   | samples       +-----v------+                +------v------+
           |   |   +---------------|  hfps_max  |<---------------|  hfps_dist  |
           |   |                   +------------+  block maxima  +------+------+
           |   |                                                        | candidates
           |   |    +-------------+  points  +------------+      +------v------+
           |   +--->| hfps_ingest |--------->| hfps_build |      |  hfps_topk  |
           |        +------+------+          +-----+------+      +------+------+
           v               |                       |                    | rows
        +------------+     |                       |                    |
        |  hfps_out  |<----+-----------------------+--------------------+
        +-----+------+
              |          all memory traffic
        +-----v----------------------------------------------+
        |                 hfps_mport (AXI4, 256-bit)          |
        +-----------------------------------------------------+
```

## Features

- Exact FPS over quantized 15/15/11-bit coordinates with exact 32-bit squared distances, ties to the lowest input index.
- fp32 records scaled by a power of two with round-to-nearest-even, or int16 records, with an integer origin, crop and NaN drop counts.
- Morton cubes with a run-time split, 16-point pages with bounding boxes, a 64-page cache with 16 miss registers, and a four-level max hierarchy refreshed only where distances changed.
- Ball-query and kNN grouping with K up to 64 through a systolic selector per query, with four queries in flight and kNN rings cut to the published K-th distance.
- Descriptor and completion rings, a level interrupt, an abort register, checkpoints with a debug window, and performance counters.
- Bus errors, overflows and aborts end the job with a status after an exact drain: every memory client reports itself empty and the memory port has nothing outstanding before the next job starts.
- Per-unit clock gating and an AMBA Q-Channel.

The specification of everything visible at the ports is in `doc/interface.rst`, the unit design in `doc/design.rst`, the review findings and their tests in `doc/design_review.rst`, and the verification plan in `doc/verification.rst`. The C register header is `sw/hfps_regs.h`.

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang `-Werror` on the default and 16K configurations), `make test` (the C model's cross-check against SciPy, every unit test, the formal properties as concurrent assertions under random traffic, and the top-level tests in the simulator, `perf_16k` among them), `make elab` (synthesis elaboration that refuses latches, combinational loops and undriven or multiply driven nets), `make formal` (SymbiYosys proofs at reduced sizes, `doc/formal.rst`), `make mutants` (the mutant table, `doc/mutants.rst`) and `make coverage` (line and branch coverage with Verilator and the cover points of the test plan, `doc/coverage.rst`). Outside CI, `make perf` and `make long` run the large scenes, `make model` runs the Murphi models of the page cache protocol (`doc/protocol_models.rst`), and the implementation targets below run synthesis, layout, the equivalence check and the netlist simulation. The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

| figure | result | limit | measured by |
| --- | --- | --- | --- |
| 120,000-point street scene to 30,000 samples, build included | 7,804,765 cycles | 9,000,000 | `make perf` (`perf_street_120k`) |
| 16,384 points to 4,096 samples, bytes read in the sampling loop | 10,558,080 | 24,159,191 (3% of 12NM) | `make perf` (`perf_16k`) |
| same run, distance evaluations | 496,035 | 2,684,354 (4% of NM) | `make perf` (`perf_16k`) |

Both runs check the sample list and coordinates against the C model, and the byte and evaluation figures are counted at the ports by the testbench and checked against the block's own counters.

## Known issues

Open issues, failing tests and missed targets are listed in `doc/known_issues.txt`, one line each with its reason.
