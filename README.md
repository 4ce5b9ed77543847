# Finback-SpTA

Finback-SpTA is a programmable sparse tensor algebra engine. It runs sparse expressions in
streaming form on four clusters of fibertree stream primitives, with 512 KB of level-buffer SRAM,
a 256-bit AXI4 fiber DMA and a command processor with urgent and normal job classes. A job
descriptor in memory names a graph of primitives, its stream routes, the level formats and the
tensor addresses; the engine loads it into shadow configuration and runs it from memory to memory.

```
               AXI4-Lite                                   AXI4 256-bit
                   |                                            ^
          +--------v---------+   ring entries, descriptors   +--+--------------------------+
 irq_o <--+ command processor +<----------------------------->+ fiber DMA                   |
          |  registers, rings |   summary and record writes   |  64 read tags, reorder      |
          |  two front ends   |                               |  buffer, write engine       |
          |  completion,      |                               +--+-----------+----------+---+
          |  watchdog         |  configuration, start, flush     | fills     | drains   |
          +--------+----------+                                  |           |          |
                   |                                             |           |          |
   +---------------v---------------------------------------------v-----------v------+   |
   | cluster 0 .. 3                                                                 |   |
   |  4 level-buffer tiles (4096 x 64 SRAM, 8 regions, 9-client round robin)        |   |
   |  4 scanners, 2 writers, 2 intersect/union, 2 repeaters, 1 dropper,             |<--+
   |  2 value units, 2 reducers, merge-accumulator                                  |
   |  36-bit crossbar, 32 sources x 40 destinations, one registered hop             |
   |  ring stop, 4 lanes each way; shadow and active configuration                  |
   +-------+--------------------------------------------------------------+---------+
           |  ring 0-1-2-3-0, two-stage links, three cycles a hop         |
           +--------------------------------------------------------------+
```

## Features

- Token streams of 32-bit coordinates, references and values with a 3-bit control code, stops
  by level that are never merged, and one done per stream.
- Level scanner (compressed, dense, compressed and dense value fibers, value lookup, gathered
  rows, root once or once per token), level writer, intersect and union, repeater, coordinate dropper, value unit
  (BF16, INT16, FP32, INT32; multiply, add, max, min) and reducer with four interleaved FP32
  accumulators and a fixed combine order.
- Merge-accumulator with an eight-leaf merge tree in sorted mode, which adds equal coordinates in a
  fixed tree order and spills groups of more than eight fibers or 512 elements into a SPILL region
  of a tile, and a double-buffered dense mode that accumulates a row of up to 1024 columns at one
  update a cycle while the previous row leaves at one value a cycle.
  It serves row-wise SpMSpM and the row-wise SpMM.
- IEEE binary32 arithmetic with round to nearest even and full subnormal support.
- Level-buffer tiles with input regions filled in order by the DMA, circular output regions
  drained by it, circular GATHER regions, and readers that stall at the fill pointer.
- Gather streams: a stream of references in a cluster becomes DMA reads of dense rows at
  address + reference x stride, which land in a GATHER region after room for each row has been
  reserved, and the scanner's GATHER mode reads them row by row and frees them. SpMM and SDDMM
  take their dense operands from memory this way, far beyond the level buffer.
- Fiber DMA with 64 read tags shared by two classes of at most 56 each, four tags kept for urgent
  ring-entry reads, urgent first on every freed tag, normal fills and descriptor bursts taking
  turns on freed normal tags, a 512-beat reorder buffer, per-stream in-order
  delivery, whole-burst write staging and job-tagged discard at every job end.
- Command processor with an AXI4-Lite register file, submission rings for both classes read up to
  four entries ahead of the descriptor load, a completion ring, interrupt, descriptor checks and
  cluster allocation.
- A bidirectional ring of four lanes each way between the clusters, one token a cycle per lane
  and three cycles a hop, with jobs over a run of up to four clusters that load, start and flush
  together and may use only the lanes inside their run.
- Kernel mappings run from memory to memory: inner-product and row-wise SpMSpM, SpMM against 64,
  128 and 512 dense columns (C in the level buffer, or gathered from memory), SDDMM with a sparse
  mask (rows of A and B gathered), element-wise add and multiply, and fused 3-D MTTKRP on two
  clusters joined by the ring.

The specification is in `doc/`: *Finback-SpTA interface* (ports, registers, memory formats,
configuration map), *Finback-SpTA architecture* (units, stream semantics, kernel mappings, deadlock
argument), *Finback-SpTA test plan* and *Finback-SpTA design review*. Software sees the block through
`sw/fb_regs.h`.

## Building and testing

```
make lint test elab mutants formal coverage
```

This is the test command that CI runs (`.ci/run` runs it with `-k -j8`, and `make test-summary`
closes its log). `make test` runs the unit tests in both simulators and the top-level tests in the
simulator and in Verilator, and `make coverage` merges the coverage data of those Verilator runs. `make synth` synthesizes the whole block against the
ASAP7 slow corner at 533 MHz. The in-house simulator, synthesis, place-and-route and
equivalence tools are reached only through `tools/`, whose README gives their versions and
which one runs each step. Verilator 5.052 and slang lint each shipped build (the behavioral RAM
models for simulation, and the ASAP7 macro wrappers). Python 3 with SciPy and ml_dtypes runs the
test generator.

`make coverage` merges the coverage data that the Verilator runs of `make test` leave behind. Every
Verilator model of `make test` is built with line and user coverage: each unit testbench, and the
one model of the top-level testbench that `make test-vlt-top` runs every top-level test on. The
target depends on the results of those runs, so in one make call it starts only after they have
finished, and it builds nothing of its own (called alone, it runs them first). It prints line and
branch coverage for each file and folder under `rtl/` and every cover property and covergroup bin
that no run hit (in `build/cov/report.txt`). It fails when lines or branches under `rtl/` are
below 90%, or when a run failed or left no coverage data. Cover points are reported but not gated
(see Known issues). CI runs `make coverage` in the same make call as the tests. Over the 12 unit tests and 76
top-level tests it gave:

| folder | lines | branches | where |
|---|---|---|---|
| `rtl/cluster` | 2,615 of 2,659 (98.3%) | 677 of 686 (98.7%) | `make coverage` |
| `rtl/cmd` | 752 of 755 (99.6%) | 192 of 196 (98.0%) | `make coverage` |
| `rtl/common` | 310 of 310 (100%) | 121 of 122 (99.2%) | `make coverage` |
| `rtl/dma` | 993 of 1,003 (99.0%) | 302 of 308 (98.1%) | `make coverage` |
| `rtl/models` | 21 of 21 (100%) | 16 of 16 (100%) | `make coverage` |
| all, target 90% | 4,691 of 4,748 (98.8%) | 1,308 of 1,328 (98.5%) | `make coverage` |

Test runs and builds go to
`build/`, or to the folder given as `BUILD=`. `VLT_JOBS=` sets Verilator's build jobs (0, the
default, takes every core; under an outer `make -j` Verilator shares that make's job slots).

## Measured results

Every figure below is printed by `make test` (lines beginning `MEASURE`, gathered at the end of the
run) unless another target is named.

| figure | target | measured | where |
|---|---|---|---|
| cycles per intra-cluster hop | exactly 1 | 1 | `make test`, crossbar unit test |
| crossbar tokens per cycle through a fork | 1 | 1.000 | `make test`, crossbar unit test |
| cycles per ring hop, over one, two and three hops | exactly 3 | 3.000, 3.000, 3.000 | `make test`, ring unit test |
| ring tokens per cycle per lane, every lane streaming | 1 | 1.000 | `make test`, ring unit test |
| merge output coordinates per cycle, eight full leaves, output ready | 1 | 1.000 | `make test`, merge-accumulator unit test |
| merge first output coordinate after the group's S1, eight leaves | at most 24 cycles | 24 | `make test`, merge-accumulator unit test |
| merge dense-mode updates per cycle within a group | 1 | 0.998 | `make test`, merge-accumulator unit test |
| merge first value of a dense row after the group's S1 | at most 12 cycles | 4 | `make test`, merge-accumulator unit test |
| merge dense-mode cycles per group of one fiber of N elements (a row of B with one nonzero), back to back, N = 64 / 512 | | 66.00 / 514.00 | `make test`, merge-accumulator unit test |
| intersect emit latency after the deciding token | at most 3 | 2 | `make test`, intersect unit test |
| intersect bubbles with inputs valid and output ready | 0 | 0 | `make test`, intersect unit test |
| scanner coordinates per cycle, fibers of 16, second reader on the tile, consecutive refs | at least 0.9 | 0.93 | `make test`, scanner unit test |
| the same, random refs with segments in another tile | at least 0.9 | 0.93 | `make test`, scanner unit test |
| urgent doorbell to first AR, normal reads saturating | at most 40 cycles | 4 (40 normal reads outstanding) | `make test`, top-level test `urgent` |
| urgent doorbell to first AR, worst of 17 doorbells against 56 held normal tags (single, back to back, during an urgent load, four 10 cycles apart beside 52 urgent fill tags, URGENT_CLUSTERS moves), less the cycles another address waits on AR | at most 40 cycles | 4 | `make test`, top-level test `isolation` |
| urgent ring-entry reads to AR on the kept tags, two and four 10 cycles apart or back to back, every other tag held | | 2 (worst) | `make test`, DMA unit test |
| urgent beats out of the reorder buffer in a row past a ready normal beat | at most 15 | 15 | `make test`, DMA unit test |
| urgent shadow load, 300 entries at 400 cycles of latency | 1 write a cycle | 1.000 | `make test`, command processor unit test |
| urgent descriptor bursts beside 56 held normal tags, 400-cycle latency, four entries a beat | 1 write a cycle | 1.15 (simulator), 1.13 (Verilator) | `make test`, DMA unit test |
| urgent descriptor of 256 / 4,096 entries just after normal fills took 56 tags, 400-cycle latency | | 0.40 / 1.00 (simulator), 0.43 / 1.00 (Verilator) | `make test`, DMA unit test |
| second urgent doorbell during an urgent load, to the entry read request | | 2 | `make test`, command processor unit test |
| urgent read beats per cycle of a long-fill job, alone / beside saturating normal jobs | | 0.45 / 0.40 | `make test`, top-level test `isolation` |
| urgent job run time in cycles, doorbell to record, small job alone / single doorbell under load | | 3233 / 3333 | `make test`, top-level test `isolation` |
| the same, long-fill job alone / under load | | 9158 / 9639 | `make test`, top-level test `isolation` |
| DMA beats per cycle, fills into four tiles, 400-cycle latency | 1 | 1.00 | `make test`, DMA unit test |
| tags held by one gather stream, cluster held | at most 16 | 16 | `make test`, DMA unit test |
| scanner GATHER values per cycle, long rows present, 16-bit / 32-bit values | | 0.998 / 0.998 | `make test`, scanner unit test |
| the same, beside a second reader on the tile | | 0.998 / 0.996 | `make test`, scanner unit test |
| gathered SpMM multiplies per cycle, BF16, K 4,096, 400-cycle latency, N = 64 / 512 | | 0.826 / 0.832 | `make test`, top-level test `gather_measure` |
| DMA read beats per cycle during those gathers, N = 64 / 512 | | 0.0554 / 0.0535 | `make test`, top-level test `gather_measure` |
| SpMM multiplies per cycle, BF16, N = 64, C in the level buffer (K 128), B at 0.01% / 0.1% / 1% | | 0.660 / 0.687 / 0.724 | `make test`, top-level test `spmm_measure` |
| the same with C gathered (K 4,096, 400-cycle latency) | | 0.544 / 0.734 / 0.801 | `make test`, top-level test `spmm_measure_gather` |
| urgent doorbell to first AR beside gathered normal jobs | at most 40 cycles | 4 | `make test`, top-level test `gather_urgent` |
| AXI read bursts in flight: normal fills on 56 tags, an urgent job's fills, four urgent ring entries behind one doorbell | 64 | 64 (simulator and Verilator) | `make test`, top-level test `reads_64` |
| shadow load, 300 entries at 400 cycles of latency | 1 write a cycle | 1.000 | `make test`, command processor unit test |
| worst slack, whole block, ASAP7 slow corner, 1876 ps, synthesis estimate of the layout | at least 0 | -68 ps (reorder-buffer credit counter of the DMA) | `make synth` |

## Test results

`make test` runs each unit test in the simulator and in Verilator, and each top-level test of
`dv/tests/tests.txt` in the simulator, two of them also from a random two-state start.
`make test` also runs every top-level test in Verilator (`make test-vlt-top`), on one model of
the testbench built once with coverage counters; a build that fails or passes its 30-minute limit
fails each of those results. The
top-level tests run inner-product SpMSpM (BF16 and INT16, densities from 0.01% to tens of percent,
skewed rows), element-wise add and multiply, two-cluster jobs whose value stream crosses the
ring and comes back beside jobs of the other class, urgent jobs beside normal jobs that hold
every normal read tag (`isolation`), and the corner and error cases of the test plan from
memory to memory, and compare every output bit for bit with the reference model and with SciPy
within (n-1)·2^-24·Σ|a_k·b_k|. The gather tests run gathered SpMM at N = 64, 128 and 512 with K of
4,096 and 8,192, gathered SDDMM at K = 64, 128 and 512 with empty mask rows and entirely zero
masks, a gather fork whose scanner side stalls for about 9,000 cycles (`gather_stall`), aborts in
mid-gather followed at once by a job on the same cluster (`gather_abort`), read errors and rows
outside their array (`gather_err`), the gather checks (`gather_desc`), EMPTY references
(`gather_union`) and an urgent gathered job (`gather_urgent`); every row read on AR is compared in
order with the model's. `spmm_measure` and `spmm_measure_gather` run SpMM with B at 0.01%, 0.1%
and 1% density, one job at a time, C in the level buffer or gathered, for the rate figures. The MTTKRP tests run fused 3-D MTTKRP on two clusters (BF16 and INT16,
densities from 0.01% to 40%, an entirely empty B) against the model and NumPy in float64, with the
bound taken over N + R roundings (see *Finback-SpTA architecture*, "Arithmetic"). `ring_abort`
ends a two-cluster job beside a one-cluster neighbour by a write error, a late read error or the
watchdog and starts the next two-cluster job at once on the same clusters, and `ring_fork_stall`
holds a ring branch of a fork for about 12,900 cycles while the local branch drains.
`subnormal` runs BF16 jobs of all three kernels whose products
and sums fall in the FP32 subnormal range. `rand` and `rand_seed2` are the constrained-random
regression: randomized classes draw the job mix, tensor shapes and densities, placement in tiles and
regions, doorbell batching, the memory latency profile and backpressure, AXI error responses,
descriptor errors, watchdog aborts followed by a job on the same cluster, and resets in mid-traffic,
and every job is checked against the model and an independent float64 result. Covergroups in
`dv/tb/fb_cov.sv`, `dv/tb/fb_axi_cov.sv` and `dv/tb/fb_xbar_cov.sv` collect the test plan's cover
points into the coverage data of a Verilator run. The directed tests `union_empty_level`,
`abort_kinds`, `fork_three`, `reads_64` and `serr_reserved` (in `dv/tb/tb_cover.svh`) hit the
points that the regression left open: a union input without a coordinate for a whole level, read
and write errors as abort kinds, forks of three branches, all 64 read tags in flight, and an EMPTY
token on an intersect unit's coordinate input (SERR_RESERVED). `make mutants` applies the planted faults of
`dv/mutants/mutants.tsv` to copies of the tree and runs each against its unit test; these are
deliberate test bugs, never part of the product. `make elab` checks the ASAP7 build for latches,
combinational loops, and undriven or multiply driven nets. `make formal` proves the FIFO, the
round-robin arbiter, the crossbar fork and one ring hop with SymbiYosys (full proofs, listed in
`formal/`).

## Layout

The block is laid out unit by unit on ASAP7, because the whole block is far past what the flow
takes in one piece. `make pnr UNIT=<module>` synthesizes the unit alone against the slow corner,
takes that netlist through the stock OpenROAD flow from floorplan to GDS with the router, and
judges the result with `pnr/check.py`. Every unit uses the one configuration `pnr/config.mk` and
the one SDC `pnr/unit.sdc`. The in-house tools that run each step are listed in `tools/README.rst`.

| setting | value |
|---|---|
| clock | 1876 ps (533 MHz) on `clk_i` |
| clock uncertainty | 40 ps setup, 20 ps hold |
| input delay | 375.2 ps maximum, 100 ps minimum |
| output delay | 375.2 ps maximum, 20 ps minimum, 2 fF load |
| corners | WC (SS, 0.63 V, 100 C) for repair and both WC and BC (FF, 0.77 V, 25 C) reported |
| core utilization | 45% at the floorplan (30% for the level-buffer tile, 35% for the units with register files), placement density 0.60 |
| macros | `fakeram7_2048x39` for the level-buffer tile with a 2 um halo, `fakeregfile_128x64` for the merge-accumulator, the DMA and the command processor with a 5 um halo |

The minimum input delay stands for a neighbouring unit that launches from the same clock tree, so
it counts that unit's insertion delay and clock-to-output time. Up to placement only the data
pins are timed. The reset input has no delay until clock tree synthesis, because placement has
not buffered it yet, and from then on it has the delays of a data input (`pnr/reset_timing.tcl`).
A script run after the flow's final report (`pnr/final_checks.tcl`) writes the worst setup and
hold slack of each corner and the number of signal nets without wires. `pnr/check.py` fails the
run on a missing report, an unrouted net, a router DRC violation or a negative setup or hold slack
at either corner.

| target | what it does |
|---|---|
| `make pnr UNIT=<module>` | synthesis of the unit, layout and `make pnr-check` |
| `make synth-unit UNIT=<module>` | synthesis of the unit alone (`build/pnr/<module>/syn`) |
| `make pnr-check UNIT=<module>` | judges a finished layout, writes `build/pnr/<module>/summary.txt` |
| `make equiv UNIT=<module>` | proves the routed netlist equal to the RTL with the equivalence checker, 900 s budget (`EQUIV_BUDGET`) |
| `make gl-reset` | starts the whole-block netlist of `make synth` from X, releases reset with every input idle and checks that the AXI valid and ready outputs, the AXI4-Lite responses and the interrupt are known in each of 200 cycles after the reset synchronizer |
| `make gl-smoke` | runs the top-level test `smoke` on the whole-block netlist of `make synth` with the ASAP7 cell models and the macros' simulation models |

`NUM_CORES` (2 by default) sets the threads of synthesis and of the flow. The gate-level targets are
not part of CI.

Each unit below was laid out with `make pnr UNIT=<module> NUM_CORES=2` and checked with
`make equiv UNIT=<module>`. Cells are standard cells with tap cells, without fill. Slack is the
worst over all paths at the corner, in ps, after detailed route. Every unit is built with its
default parameters.

| unit | cells | macros | area (um2) | utilization | WC setup / hold slack | BC setup / hold slack | DRC | unrouted nets | equivalence | `make pnr` |
|---|---|---|---|---|---|---|---|---|---|---|
| intersect/union unit (`fb_isect`) | 3,343 | 0 | 438 | 51% | 702 / 40 | 1018 / 13 | 0 | 0 | equivalent | PASS |
| repeater (`fb_repeat`) | 1,391 | 0 | 180 | 51% | 932 / 48 | 1030 / 13 | 0 | 0 | equivalent | PASS |
| dropper (`fb_crd_drop`) | 1,586 | 0 | 203 | 52% | 960 / 46 | 1033 / 13 | 0 | 0 | equivalent | PASS |
| value unit (`fb_value_unit`) | 9,466 | 0 | 1,114 | 48% | 222 / 42 | 1020 / 9 | 0 | 0 | equivalent | PASS |
| reducer (`fb_reducer`) | 12,140 | 0 | 1,442 | 48% | 400 / 46 | 1029 / 11 | 0 | 0 | equivalent | PASS |
| writer (`fb_writer`) | 5,877 | 0 | 760 | 51% | 618 / 47 | 994 / 13 | 0 | 0 | equivalent | PASS |
| crossbar (`fb_xbar`) | 63,647 | 0 | 6,097 | 56% | 605 / 40 | 1022 / 13 | 0 | 0 | equivalent | PASS |
| ring stop (`fb_ring_stop`) | 3,770 | 0 | 421 | 61% | 832 / 42 | 959 / 13 | 0 | 0 | equivalent | PASS |
| level-buffer tile (`fb_lb_tile`) | 20,637 | 4 | 15,034 | 31% | 131 / 52 | 641 / 13 | 0 | 0 | equivalent | PASS |
| scanner (`fb_scanner`) | 17,763 | 0 | 2,399 | 49% | 307 / 23 | 989 / 7 | 0 | 0 | equivalent | PASS |
| configuration (`fb_cluster_cfg`) | 62,511 | 0 | 7,694 | 52% | 222 / 50 | 884 / 11 | 0 | 0 | equivalent | PASS |

Two units with register-file macros have no passing layout. The command processor (`fb_cmd_proc`,
36,860 cells from synthesis) routed with 556 router DRC violations at a 2 um macro halo and 45% core
utilization, and with 472 at a 5 um halo and 35% (153 metal spacing, 129 end-of-line spacing and 105
shorts on M4, most of them at the register-file macros' pins). Its final report then stopped,
because extraction refuses a layout with shorts, so it has no slack figures and no equivalence run.
The merge-accumulator (`fb_merge_acc`, 57,054 cells from synthesis and eight register-file macros, 2
um halo and 45% core utilization) still had 671 router violations after the twelfth iteration of
detailed route, about ten minutes into routing, and the run was stopped there to make room for the
command processor. The DMA (`fb_dma`) has not been laid out. The RTL of the scanner, the
configuration check, the merge-accumulator's dense mode and the DMA's write engine is still
changing, so the layouts of the scanner and the configuration above only show that the flow runs on
them.

`make gl-reset` and `make gl-smoke` have not been run, because they need the whole-block netlist of
`make synth` (1.48 million cells), whose synthesis did not fit beside the layouts on the shared
machine.

## Known issues

Features not built yet:

- The later formats and functions of the requirements: a bitvector level format, multi-element
  intersection through a bitonic network, three-input intersection, the outer-product dataflow
  with spill to memory, FP8 values and SECDED on the level buffers.

Open items:

- Each lane segment of the ring carries one stream for the whole job, so a job can send at most
  four streams each way across one link. No mapping of the specification needs more.
- The ring checks compare the shadow copies of neighbouring clusters and are reported two cycles
  after a write, one cycle later than the other configuration checks. The front end waits long
  enough for both.
- In sorted mode a bank gives the tree one element a cycle, so a coordinate found in k leaves
  takes about k cycles.
- The merge-accumulator's dense rows are double-buffered, and back-to-back groups of one fiber
  of N elements take N + 2 cycles each in its unit test (66.00 at N = 64 and 514.00 at N = 512,
  where the same test gave 136.00 and 1,032.00 on the single-row design). SpMM with one or two
  nonzeros a row of B still runs well below one multiply a cycle at the top level
  (`spmm_measure`, `spmm_measure_gather`): with C in the level buffer 0.66 at 0.01% density of B
  (0.42 on the single-row design), 0.69 at 0.1% (0.43) and 0.72 at 1% (0.50), and with C gathered
  0.54 (0.47), 0.73 (0.67) and 0.80 (0.79). Handshake counts taken once at the merge-accumulator's
  ports by a probe that is not kept in the repository, in the 0.01% job with C in the level
  buffer, showed its value output held by writer 1 for 3,610 of the job's 19,892 cycles (about 18
  cycles a row) and an input empty for 3,825, so the rest of the gap lies outside the merge. It
  has not been traced further. The gathered form at low density is also bound by the gather front
  end's short lead over its scanner (see below).
- Whole-block synthesis misses 533 MHz at the ASAP7 slow corner by 68 ps by the synthesis tool's
  estimate of the layout (`make synth`, the whole block with gathers, the merge-accumulator and the
  ring: 1.48 million cells, 284,000 registers). The worst path in that run is the DMA reorder
  buffer's credit counter, which the gathers did not change. The run before the gathers gave 48 ps,
  in the scanner's dense range end into its task queue. This is the third round of RTL cuts on the
  clock: the value unit's FP32 multiply now has three stages with its own operand copy, the
  reducer's ALU picks its operands a cycle ahead and adds and compares integers by halves, the
  cluster shadow check registers its findings ahead of the priority tree, the scanner sums its range
  end on the way into the task queue, and the job cycle count of the completion record comes from a
  counter per run slot. The estimate moves from run to run by up to 200 ps on paths whose RTL did
  not change: an earlier run of the same design before the last review fixes gave 79 ps, in the
  merge-accumulator tree node's coordinate compare, and runs of the cuts before the merge gave 144
  to 338 ps. In the tool's own build of each unit, every unit meets the clock, and the FP32 adder's
  second stage is at the limit there (8 ps).
- The shadow check registers every finding slot ahead of its priority tree, about 40,000 bits a
  cluster before synthesis drops the constant fields. A cut inside the region sums would cost far
  fewer registers and has not been tried.
- `make coverage` gates lines and branches under `rtl/` in total. The branches of
  `fb_scanner_port.sv` (14 of 16) and `fb_cmd_wdog.sv` (1 of 2) stay below 90% file by file.
- Cover points are reported, not gated, because 50 of the 328 covergroup bins that are not excluded
  are still not hit, and a gate would fail every run until the testbench reaches them. The bins of
  control code 3 at a primitive input are excluded, because no unit produces that code. Not hit are:
  S3 at dropper, intersect, reducer, scanner and writer inputs, S2 at writer inputs, and the stop
  pairs with S3 or with S2 next to S0 (18 bins), which need streams of three or more levels there
  that no kernel of the testbench builds. EMPTY at dropper, reducer, repeater and writer inputs (5
  bins) and an EMPTY reference on the second gather input. The descriptor-check and hang faults,
  STATUS_TIMEOUT and urgent STATUS_OVERFLOW records, FP32 zero, largest-subnormal, infinity and NaN
  results, short and early resets, and back-to-back or short-gap doorbells (26 bins), which only
  the regression samples although directed tests reach most of these cases.
- The Verilator model of the top-level testbench took 11 minutes of wall time to build on a shared,
  loaded machine at four build jobs (verilation 2 minutes, then C++ for 380 files), timed around
  the build step of `make test-vlt-top`. Its C++ is compiled at -O1, and the file holding the
  testbench's main initial block at -O0. All test tasks are inlined into that one coroutine of
  about 105,000 lines, and at -O1 it had not finished after 21 minutes on the loaded machine,
  against 74 CPU-seconds at -O0. Verilator 5.052 refuses `no_inline_task` on these tasks, because
  they use the testbench's own variables. The 76 top-level runs took 18 minutes of wall time and
  46 CPU-minutes at three jobs on the loaded machine, and the 12 Verilator unit builds and runs,
  now with coverage counters, about 31 minutes at one job (the cluster unit's build alone took 6).
  `.ci/run`, run once on a clean clone with an empty HOME and the Verilator runs and coverage in
  it, took 27.5 minutes of wall time on eight cores (191 CPU-minutes): 178 test results passed,
  none failed, `make coverage` merged all 88 Verilator runs (98.8% of lines, 98.5% of branches),
  and of the 47 planted faults 45 were killed, one was proved equivalent and one is waived.
- Gathered SpMM runs at 0.83 multiplies a cycle at N = 64 and at N = 512 (`gather_measure`, 0.81
  and 0.79 before the double-buffered dense rows), against about 0.95 that the architecture's
  dense-mode estimate gives. No requirement sets this figure. The fork that feeds the
  merge-accumulator ran at about half rate until its coordinate input was given 16 entries (the
  figure was 0.44); the rest of the gap has not been traced.
  Fused MTTKRP takes about twice the dense-mode estimate and was not analysed either.
- The gather front end runs ahead of its scanner only by the references that the scanner's branch
  of the fork holds (about seven), so gathered SDDMM with K below about 64 cannot hide 400 cycles of
  latency and runs below one multiply a cycle (*Finback-SpTA architecture*, "Gather streams").
- A GATHER scanner with 32-bit rows beside a second reader that never stops loses about one cycle
  a row, because the row's free takes one more tile access.
- A token with the reserved control code at a DMA gather input is reported as SERR_RESERVED of the
  read streams unit; no test drives one, because no unit can emit it.
- The duplicate finder lists port lists and package struct shapes repeated across units, repeated
  test blocks in the cluster and DMA testbenches, and request logic of the tile ports shared in
  shape by the scanner, writer and merge-accumulator ports. None of them has been folded into a
  shared module.
- `make pnr` has been run to the end on eleven units, each laid out alone at its default size: the
  intersect/union unit, repeater, dropper, value unit, reducer, writer, crossbar, ring stop,
  level-buffer tile, scanner and configuration (see "Layout"). All eleven routed with no DRC
  violation and no unrouted net, met setup and hold at both corners, and were proved equal to their
  RTL by `make equiv`. The command processor fails `make pnr` with 472 router DRC violations at the
  pins of its register-file macros, and the merge-accumulator's run was stopped in detailed route
  with 671 violations left. Pin access to `fakeregfile_128x64` has not been solved, and the DMA,
  which uses the same macro, is expected to meet the same faults. The DMA has not been laid out, and
  no layout of the whole block or of a cluster exists.
- `make gl-reset` and `make gl-smoke` have not been run. `gl-smoke` leaves out the testbench's bind
  files, but the top-level testbench still names signals inside the block (the isolation test
  reads the command processor's cluster status and the DMA's tag counts), which the synthesized
  netlist does not keep as such, so its build on the netlist is expected to fail until those
  references can be left out. `gl-reset` passed on the RTL in the simulator, not yet on a
  netlist.
- The macros' Liberty files of the platform hold one set of timing each, which the layout uses at
  both corners, so the macro paths of the level-buffer tile are not timed at a true fast or slow
  corner.
- Unit synthesis may use the small drive strengths (`xp` cells) that the flow keeps out of its
  own repairs. The flow leaves those cells in place.
- Synthesis now keeps the polarity of every register, for the equivalence check. The whole-block
  slack above (-68 ps) was measured before that change, and `make synth` has not been run since.
- The unit SDC models a neighbour's launch by a fixed minimum input delay of 100 ps and a fixed
  maximum of a fifth of the clock, not by the delays of the real neighbour. Paths that cross
  units are timed only by whole-block synthesis.
- The watchdog bound of the architecture for a normal job under sustained urgent load is worked
  out on paper and is loose. No test drives that load for longer than one urgent job, and no
  top-level test runs back-to-back 4,096-entry normal descriptors beside a normal job waiting for a
  tag. The DMA unit test checks the grant order that the bound relies on.
- An urgent descriptor that starts just after normal fills took 56 tags, before any of them frees,
  gets four tags and loads below the target of one write a cycle: 0.40 writes a cycle for 256
  entries at 400 cycles of latency (1.00 for 4,096 entries). The rate holds once 13 tags are free
  to the urgent class, which normal frees bring about 400 cycles later.
- The isolation test reads the read engine's tag counts to time its doorbells, because only the
  DMA knows when all 56 normal tags are held.
- The write engine drains about one 64-bit word a cycle per class. Write bandwidth is not measured.
- The scanner rate is measured on compressed fibers of 16 coordinates only, not on shorter fibers
  or value fibers.
- A scanner that finds an error can report it before the tokens of earlier fibers have all left,
  because its reads run ahead. The job's status is right; its partial output is unspecified.
- The tile arbiter's round-robin pointer keeps its place across a flush.
- The cover points of tile, DMA and command processor internals (FIFO and crossbar stages full,
  tile clients, tags held by one stream, pending buffers full, same-cycle register events) and the
  arithmetic corner cases other than result classes are not collected yet, because the testbench
  sees only the block's ports, the crossbars and the memory model.
- One planted fault (M27) is waived, with its reason in `dv/mutants/mutants.tsv`: it changes a bit
  that is never read while its tag is marked to discard. One more (M22) is proved equivalent by
  eqy. Four drawn rows left the table because their lines were rewritten or removed, and a row of
  the same unit was drawn in place of each. The merge-accumulator has ten rows: M34 to M37 and M39,
  and M110 to M114 in the double-buffered dense rows (M114 in place of M38, whose line the double
  buffer removed). The ring has two (M40, M41); its files offered no datapath line to the draw.
  The gathers have nine (M42 to M50) in the gather front end, the DMA's gather rows, the tile and the scanner's task
  and fetch stages. M42, in the tile's gate on appends to a full output region, first survived
  every unit test, and the scanner test now drains one-line output regions slowly enough to catch
  it.
