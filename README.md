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
  delivery, a drain engine on every tile and whole-burst write staging in a shared RAM, so
  write-back reaches one beat a cycle from four tiles, and job-tagged discard at every job end.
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
below 90% in total or in any file, when a cover point that `dv/cov/waivers.txt` does not exclude
and `dv/cov/known_misses.txt` does not list was not hit, or when a run failed or left no coverage
data. A run listed as a known failure is merged if it left data and reported if it did not. Each
exclusion in `dv/cov/waivers.txt` gives its reason, and each known miss in
`dv/cov/known_misses.txt` gives why no test reaches it yet; both are printed in the report. CI runs `make coverage` in the same make
call as the tests. Over the 12 unit tests and the Verilator runs of the top-level tests that
passed (every one but the three random seeds listed as known failures), in a run by hand of every
Verilator result on the tree of this README, it gave:

| folder | lines | branches | where |
|---|---|---|---|
| `rtl/cluster` | 2,754 of 2,790 (98.7%) | 734 of 741 (99.1%) | `make coverage` |
| `rtl/cmd` | 752 of 755 (99.6%) | 193 of 195 (99.0%) | `make coverage` |
| `rtl/common` | 310 of 310 (100%) | 121 of 122 (99.2%) | `make coverage` |
| `rtl/dma` | 1,109 of 1,114 (99.6%) | 335 of 340 (98.5%) | `make coverage` |
| `rtl/models` | 26 of 26 (100%) | 20 of 20 (100%) | `make coverage` |
| all, target 90% | 4,951 of 4,995 (99.1%) | 1,403 of 1,418 (98.9%) | `make coverage` |

Every file reaches 90% of its lines and of its branches, with four branches excluded, each with its
reason. Of the cover points, 7 of 8 cover properties and 354 of the 377 covergroup bins that are
not excluded (18 are) were hit; the other 24 are listed as known misses (see Known issues).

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
| scanner coordinates per cycle, fibers of 16 / 17 / 31 / 64 / 1,000, second reader on the coordinate tile, consecutive refs with segments in that tile (compressed and with 16-bit values in a third tile) | at least 0.9 | 0.930 / 0.933 / 0.957 / 0.972 / 0.995 | `make test`, scanner unit test |
| the same, random refs with segments in another tile | at least 0.9 | 0.933 / 0.936 / 0.960 / 0.976 / 0.995 (0.994 with values at 1,000) | `make test`, scanner unit test |
| urgent doorbell to first AR, normal reads saturating | at most 40 cycles | 4 (40 normal reads outstanding) | `make test`, top-level test `urgent` |
| urgent doorbell to first AR, worst of 17 doorbells against 56 held normal tags (single, back to back, during an urgent load, four 10 cycles apart beside 52 urgent fill tags, URGENT_CLUSTERS moves), less the cycles another address waits on AR | at most 40 cycles | 4 | `make test`, top-level test `isolation` |
| urgent ring-entry reads to AR on the kept tags, two and four 10 cycles apart or back to back, every other tag held | | 2 (worst) | `make test`, DMA unit test |
| urgent beats out of the reorder buffer in a row past a ready normal beat | at most 15 | 15 | `make test`, DMA unit test |
| urgent shadow load, 300 entries at 400 cycles of latency | 1 write a cycle | 1.000 | `make test`, command processor unit test |
| urgent descriptor bursts beside 56 held normal tags, 400-cycle latency, four entries a beat | 1 write a cycle | 1.15 (simulator), 1.12 (Verilator) | `make test`, DMA unit test |
| urgent descriptor of 256 / 4,096 entries just after normal fills took 56 tags, 400-cycle latency | | 0.40 / 1.00 (simulator), 0.40 / 0.99 (Verilator) | `make test`, DMA unit test |
| second urgent doorbell during an urgent load, to the entry read request | | 2 | `make test`, command processor unit test |
| urgent read beats per cycle of a long-fill job, alone / beside saturating normal jobs | | 0.45 / 0.41 | 0.45 / 0.40
| urgent job run time in cycles, doorbell to record, small job alone / single doorbell under load | | 3053 / 3433 | 3268 / 3438
| the same, long-fill job alone / under load | | 9113 / 9500 | 9193 / 10467
| DMA beats per cycle, fills into four tiles, 400-cycle latency | 1 | 1.00 | `make test`, DMA unit test |
| W beats per cycle, four clusters writing back from eight tiles, W always ready | 1 | 1.00 | `make test`, DMA unit test |
| W beats per cycle, one stream alone, W always ready | | 0.25 | `make test`, DMA unit test |
| urgent write address after its array is final, alone / behind queued normal writes (cycles) | at most 18 more (16 normal W beats, one address on AW) | 41 / 42 | `make test`, DMA unit test |
| the same, behind one normal job holding all 64 entries of its class's response queue (cycles) | at most 18 more than alone | 41 | `make test`, DMA unit test |
| W beats per cycle, eight normal streams on four clusters, W always ready, write responses at 100 / 400 cycles | 1 | 1.00 / 1.00 | `make test`, DMA unit test |
| the same at 400 cycles, one urgent job on four clusters | 1 | 1.00 | `make test`, DMA unit test |
| the same, an urgent job on two clusters beside normal jobs on two, responses at 100 / 400 cycles | 1 | 1.00 / 0.99 | `make test`, DMA unit test |
| write bursts in flight at the memory, most of the normal / urgent class, responses at 400 cycles | | 55 / 55 | `make test`, DMA unit test |
| write bursts in flight at a SLVERR on the last of 64 bursts (its address) / a DECERR on the first (its report, responses at 500 cycles) | at least 50 | 52 / 54 | `make test`, DMA unit test |
| cycles in which a write error waited behind read errors, 32 write errors returned back to back beside read errors of another job | at least 1 | 13 (simulator), 15 (Verilator) | `make test`, DMA unit test |
| tags held by one gather stream, cluster held | at most 16 | 16 | `make test`, DMA unit test |
| scanner GATHER values per cycle, long rows present, 16-bit / 32-bit values | | 0.998 / 0.998 | `make test`, scanner unit test |
| the same, beside a second reader on the tile | | 0.998 / 0.996 | `make test`, scanner unit test |
| gathered SpMM multiplies per cycle, BF16, K 4,096, 400-cycle latency, N = 64 / 512 | | 0.904 / 0.879 | 0.924 / 0.930
| DMA read beats per cycle during those gathers, N = 64 / 512 | | 0.0606 / 0.0564 | 0.0619 / 0.0597
| gathered SDDMM multiplies per cycle, BF16, 10% masks, 400-cycle latency, K = 64 / 32 | | 0.916 / 0.895 | 0.918 / 0.895
| the same at K = 32, 4 / 5 / 8 nonzeros in every mask row | | 0.895 / 0.899 / 0.898 | 0.896 / 0.899 / 0.900
| fused MTTKRP multiplies per cycle, BF16, jobs 0 to 3 of the test (against merge 0's dense-mode time of 1,348 / 7,869 / 8,892 / 6,085 cycles) | | 0.522 / 0.826 / 0.573 / 0.835 | 0.572 / 1.004 / 0.865 / 1.049
| SpMM multiplies per cycle, BF16, N = 64, C in the level buffer (K 128), B at 0.01% / 0.1% / 1%, against 0.798 / 0.799 / 0.802 from the row bound, the fill of C and the latencies in *Finback-SpTA architecture*, "SpMM" | | 0.811 / 0.796 / 0.803 | `make test`, top-level test `spmm_measure` |
| the same with C gathered (K 4,096, 400-cycle latency) | | 0.544 / 0.734 / 0.801 | 0.878 / 0.887 / 0.891
| urgent doorbell to first AR beside gathered normal jobs | at most 40 cycles | 4 | `make test`, top-level test `gather_urgent` |
| AXI read bursts in flight: normal fills on 56 tags, an urgent job's fills, four urgent ring entries behind one doorbell | 64 | 64 (simulator and Verilator) | `make test`, top-level test `reads_64` |
| shadow load, 300 entries at 400 cycles of latency | 1 write a cycle | 1.000 | `make test`, command processor unit test |
| normal job beside three back-to-back urgent jobs of 4,096 entries with long fills, 400-cycle latency: doorbell to record / longest gap between its AXI beats | no false watchdog end at WDOG_LIMIT 130,000 | 14,026 / 4,325 | `make test`, top-level test `closure_wdog_load` |
| hung normal job beside the same load, WDOG_LIMIT 20,000: record cycles / its last AXI beat to its record | at least 20,000 / at most 24,064 | 32,112 / 21,328 | `make test`, top-level test `closure_wdog_load` |

## Test results

`make test` runs each unit test in the simulator and in Verilator, and each top-level test of
`dv/tests/tests.txt` in the simulator, two of them also from a random two-state start.
`make test` also runs every top-level test in Verilator (`make test-vlt-top`), on one model of
the testbench built once with coverage counters; a build that fails or passes its 30-minute limit
fails each of those results. The
top-level tests run inner-product SpMSpM (BF16 and INT16, densities from 0.01% to tens of percent,
skewed rows), element-wise add and multiply, two-cluster jobs whose value stream crosses the
ring and comes back beside jobs of the other class, urgent jobs beside normal jobs that hold
every normal read tag (`isolation`), SpMM at N = 512 writing back from four clusters at once
with W backpressure and a write error in mid-burst, beside an urgent job and without one
(`write_bw`), and the corner and error cases of the test plan from
memory to memory, and compare every output bit for bit with the reference model and with SciPy
within (n-1)·2^-24·Σ|a_k·b_k|. The gather tests run gathered SpMM at N = 64, 128 and 512 with K of
4,096 and 8,192, gathered SDDMM at K = 32, 64, 128 and 512 with empty mask rows and entirely zero
masks, a gather fork whose scanner side stalls for about 13,000 cycles (`gather_stall`), aborts in
mid-gather followed at once by a job on the same cluster (`gather_abort`), read errors and rows
outside their array (`gather_err`), the gather checks (`gather_desc`), EMPTY references
(`gather_union`) and an urgent gathered job (`gather_urgent`); every row read on AR is compared in
order with the model's. `spmm_measure` and `spmm_measure_gather` run SpMM with B at 0.01%, 0.1%
and 1% density, one job at a time, C in the level buffer or gathered, for the rate figures, and
`gather_mask_rows` runs gathered SDDMM at K = 32 with four, five and eight nonzeros in every mask
row. The MTTKRP tests run fused 3-D MTTKRP on two clusters (BF16 and INT16,
densities from 0.01% to 40%, an entirely empty B) against the model and NumPy in float64, with the
bound taken over N + R roundings (see *Finback-SpTA architecture*, "Arithmetic"). `ring_abort`
ends a two-cluster job beside a one-cluster neighbour by a write error, a late read error or the
watchdog and starts the next two-cluster job at once on the same clusters, and `ring_fork_stall`
holds a ring branch of a fork for about 12,900 cycles while the local branch drains.
`subnormal` runs BF16 jobs of all three kernels whose products
and sums fall in the FP32 subnormal range. `rand` and `rand_seed2` to `rand_seed6` are the
constrained-random regression on six seeds: randomized classes draw jobs of every kernel
(inner-product, row-wise SpMSpM, SpMM with C in the level buffer, gathered SpMM and SDDMM,
element-wise add and multiply, two-cluster MTTKRP) in both classes and value types and on the
cluster counts each kernel allows, with the largest job shapes of the architecture on one draw in
six, together with placement in tiles and regions, doorbell batching, the memory latency profile
and backpressure, AXI error responses (gathered rows included), descriptor errors, watchdog aborts
followed by a job on the same cluster, the abort of a two-cluster job beside a gathered job, four
jobs of mixed kernels submitted together (two of different kernels must be seen running at once), and
resets in mid-traffic. Every job is checked against the model and an independent float64 result.
Each top-level test is a class with its own run task, picked by `+test=` from a registry in
`dv/tb/tb_top.sv`. Covergroups in
`dv/tb/fb_cov.sv`, `dv/tb/fb_axi_cov.sv` and `dv/tb/fb_xbar_cov.sv` collect the test plan's cover
points into the coverage data of a Verilator run. The directed tests `union_empty_level`,
`abort_kinds`, `fork_three`, `reads_64` and `serr_reserved` (in `dv/tb/tb_cover.svh`) hit the
points that the regression left open: a union input without a coordinate for a whole level, read
and write errors as abort kinds, forks of three branches, all 64 read tags in flight, and an EMPTY
token on an intersect unit's coordinate input (SERR_RESERVED). The `closure_` tests (in
`dv/tb/tb_closure*.svh`) close the rest: four-level tensors through scanners, writers, the dropper,
the repeater, a reducer and an intersect unit (`closure_deep`), S3 at a scanner input in a
two-cluster job (`closure_scanner_s3`), EMPTY references from a union at the dropper, a reducer, a
repeater, both writer inputs and gather input 1 (`closure_union_empty`, `closure_gather_empty`),
FP32 results of both signed zeros, the largest subnormal, both infinities and NaN from chosen BF16
operands (`closure_fp32`), every header check and a watchdog end in both classes and an urgent
writer overflow (`closure_faults`), doorbells back to back and after short gaps
(`closure_doorbells`), resets of one to eight cycles early after a doorbell (`closure_resets`),
configuration-check faults loaded back to back, each with its own code, and a reset or a watchdog
end landing in a job's check (`closure_cfg_pairs`, `closure_cfg_interrupt`), the watchdog under
sustained urgent load (`closure_wdog_load`), and a level stored out of order for each kernel whose
output order depends on it (`closure_order`, `closure_order_dropper`). Cover points bound into the
FIFOs, the crossbars, the tile arbiters, the DMA tag table, reorder buffer and write staging and
the register file count FIFOs and crossbar stages full, tile clients granted beside another and
waits of up to eight cycles, a stream at 16 tags and each class at 56, and register events that
meet in one cycle. `make mutants` applies the planted faults of
`dv/mutants/mutants.tsv` to copies of the tree and runs each against its unit test; these are
deliberate test bugs, never part of the product. `make elab` checks the ASAP7 build for latches,
combinational loops, and undriven or multiply driven nets. `make formal` runs the SymbiYosys
proofs of `formal/`. The FIFO, the round-robin arbiter, the tile port arbiter's wait of at most
eight cycles, the crossbar fork and one ring hop have full proofs. A merge tree node (output order,
equal coordinates added once) has a bounded proof of 14 cycles from reset, and the read tag table
with the reorder buffer (each stream's beats in grant order, exclusive tags, releases of finished
bursts) one of 10 cycles with at most four bursts in flight (*Finback-SpTA test plan*, "Formal
proofs"). The `fb_props` unit test runs every one of these properties as concurrent assertions in
the simulator and in Verilator.

## Area and timing

`make synth` synthesizes the whole block against the ASAP7 slow corner at 1876 ps with every module
kept in the netlist, and writes the cells, registers and area of each unit to `units.txt` in its
output folder (`build/syn`), each unit counted with the units inside it. The run of the tree that
this README describes gave:

| unit | copies | cells | registers | share of cells | share of registers |
|---|---|---|---|---|---|
| whole block (`fb_top`) | 1 | 1,466,958 | 298,891 | 100% | 100% |
| cluster (`fb_cluster`) | 4 | 306,752 each | 60,318 each | 83.6% | 80.7% |
| FIFOs (`fb_fifo`), in every unit | 548 | 295,637 | 125,116 | 20.2% | 41.9% |
| scanner (`fb_scanner`) | 16 | 15,404 each | 4,180 each | 16.8% | 22.4% |
| merge-accumulator (`fb_merge_acc`) | 4 | 58,792 each | 13,243 each | 16.0% | 17.7% |
| crossbar (`fb_xbar`) | 4 | 45,692 each | 4,361 each | 12.5% | 5.8% |
| fiber DMA (`fb_dma`) | 1 | 180,290 | 42,510 | 12.3% | 14.2% |
| configuration (`fb_cluster_cfg`) | 4 | 26,656 each | 8,539 each | 7.3% | 11.4% |
| configuration check (`fb_cluster_cfg_check`) | 4 | 8,271 each | 219 each | 2.3% | 0.3% |
| level-buffer tile (`fb_lb_tile`, without its SRAMs) | 16 | 5,936 each | 493 each | 6.5% | 2.6% |
| reducer (`fb_reducer`) | 8 | 11,298 each | 2,012 each | 6.2% | 5.4% |
| value unit (`fb_value_unit`) | 8 | 9,931 each | 1,738 each | 5.4% | 4.7% |
| write engine of the DMA (`fb_dma_wr`) | 1 | 79,020 | 20,140 | 5.4% | 6.7% |
| gather front end (`fb_gather`) | 8 | 5,160 each | 661 each | 2.8% | 1.8% |
| writer (`fb_writer`) | 8 | 5,138 each | 1,513 each | 2.8% | 4.0% |
| command processor (`fb_cmd_proc`) | 1 | 39,417 | 10,339 | 2.7% | 3.5% |
| intersect/union (`fb_isect`) | 8 | 2,669 each | 777 each | 1.5% | 2.1% |
| ring links (`fb_ring`) | 1 | 11,691 | 4,768 | 0.8% | 1.6% |
| repeater (`fb_repeat`) | 8 | 1,680 each | 547 each | 0.9% | 1.5% |
| ring stop (`fb_ring_stop`) | 4 | 1,613 each | 600 each | 0.4% | 0.8% |
| dropper (`fb_crd_drop`) | 4 | 1,207 each | 371 each | 0.3% | 0.5% |

*Finback-SpTA architecture*, "Area", gives the reasons for the largest shares. The configuration
check is a walk over the shadow copy (*Finback-SpTA interface*, "Configuration checks"). The same
`make synth` on the tree before the walk gave the check 23,946 cells and 859 registers a copy
(6.4% of the block's cells) and a cluster 319,801 cells and 57,997 registers, against 8,271 cells
and 219 registers (2.7% of a cluster's cells, 0.4% of its registers) and 306,752 cells and 60,318
registers now. The cluster's registers grew with the 16-entry inputs of the gather and row-wise
forks and the double-buffered dense rows. Before synthesis the tool's rough count had put 44% of
the gates in the check, most of them in 39,936 finding registers a copy, which synthesis then
reduced to 859.

| figure | target | measured | where |
|---|---|---|---|
| worst slack, whole block, ASAP7 slow corner, 1876 ps, synthesis estimate of the layout | at least 0 | -27 ps (a drain engine of the DMA's write path into a tile's drain request) | `make synth` |
| the same before this round of cuts | at least 0 | -40 ps (the command processor's job number into a cluster) | `make synth` |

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

- A write burst is picked on its writer's count, which runs up to three words ahead of the tile.
  When two arrays of one writer lie in one tile and the lower array's region is full, a pop
  waiting for the other array's word holds that region's pops behind it, and the job stops until
  the watchdog ends it (*Finback-SpTA architecture*, "Write drain"). No test builds this case.
- Each lane segment of the ring carries one stream for the whole job, so a job can send at most
  four streams each way across one link. No mapping of the specification needs more.
- The configuration checks of a cluster are made by a walk of 40 steps that starts again after
  every write or clear of its shadow copy, and its findings, the ring checks included, are final
  42 cycles after the last one reaches the shadow copy (*Finback-SpTA interface*, "Configuration
  checks"). The check stage waits 47 cycles after a job's last entry, because the writes reach the
  clusters and the findings return through the boundary registers between the units
  (*Finback-SpTA architecture*, "Unit boundaries"), so every job starts about 44 cycles later than it did
  when the checks were evaluated continuously and sampled three cycles after the last entry. The
  urgent run times of `isolation` moved by -180 to +100 cycles with it, because the later starts
  also change how its jobs interleave with the normal traffic. The earlier figures were 3233 /
  3333 and 9158 / 9639 cycles, and 0.40 urgent read beats a cycle under load.
- In sorted mode a bank gives the tree one element a cycle, so a coordinate found in k leaves
  takes about k cycles.
- The merge-accumulator's dense rows are double-buffered, and back-to-back groups of one fiber
  of N elements take N + 2 cycles each in its unit test (66.00 at N = 64 and 514.00 at N = 512,
  where the same test gave 136.00 and 1,032.00 on the single-row design). SpMM with C in the
  level buffer (`spmm_measure`) runs at 0.811, 0.796 and 0.803 multiplies a cycle at 0.01%, 0.1%
  and 1% density of B, against 0.798 to 0.802 that *Finback-SpTA architecture*, "SpMM", derives
  for these jobs. A row of B with n nonzeros takes at least n (N + 1) + 1 cycles there, and the
  fill of C at one word a cycle (2,048 cycles) and the read and write latencies make up the rest
  of a job. Rows whose row of C arrives early run during the fill, which puts the 0.01% job above
  its figure. The same jobs ran at 0.675, 0.690 and 0.776 while the testbench placed X's
  values in C's tile: the port monitor (`+port_stats`) showed writer 1 holding the merge's value
  output for about 16 cycles a row there, because its appends and the drain's pops shared one
  tile port with scanner 2's reads of C. A trace of each row's cycles at the crossbar, run by
  hand and not kept in the repository, showed in the 0.01% job 66 cycles for every row with one
  nonzero and 131 for the row with two once the values had a tile of their own, apart from three
  rows at the start that waited for the fill.
  With C gathered (`spmm_measure_gather`) the same densities give 0.878, 0.887 and 0.891 (0.47,
  0.67 and 0.79 before the double buffer and the deeper fork inputs).
- Whole-block synthesis misses 533 MHz at the ASAP7 slow corner by 27 ps by the synthesis tool's
  estimate of the layout (`make synth`, see "Area and timing"), after two rounds of RTL cuts in
  this release. The first cut the paths that the run before it named: the configuration check's
  region sums (the check is now a walk), the gather front end's row limit (its length and row size
  are registered first), the DMA reorder buffer's credit counter (deliveries come off a cycle
  late from a registered one-hot) and the write stage's buffer address after a discard (the
  discard compare is off the burst arbiters). That run gave -29 ps, on the flush and job number
  from the command processor into each cluster and on the configuration's write streams into the
  DMA. The second took the flush off the tile arbiters' requests and the gather room adders and
  gave each tile a registered copy of the job number. The paths left in the last run are the
  write path's drain engines and the fills into a tile's port requests and back (a drain engine's
  state to a cluster's drain request, -27 ps, a fill queue pointer to a fill request, -21 ps, and
  a tile's drain grant into a drain engine, -20 ps), the active configuration's write streams into
  the DMA's burst pick (-18 ps), and the value unit's FP32 multiply (-4 ps). The flush of a
  cluster still takes about 1,270 ps inside it, almost all in its own buffer tree, which only
  several registered copies from the command processor would shorten. The estimate moves from run
  to run by up to 200 ps on paths whose RTL did not change, and every unit meets the clock in its
  own layout (see "Layout").
- Three top-level tests failed in Verilator and stay listed in `dv/tests/known_failures.txt`
  until they are run there again. `vlt-top-rand_seed3` and `vlt-top-rand_seed6` stopped on the
  testbench's check that a job's arrays fit the tiles. A job is logged only after it is built, so
  the job that stopped was drawn after the one the log names last. A Verilator build of the
  random draw alone, on nine seeds, stopped only on SpMM jobs whose C of 32 x 512 values fills a
  whole tile and leaves no room for the spare line the placement adds. Such a job is now placed
  again at exact sizes, largest array first, and a job that still does not fit is drawn again.
  The same build then placed about 3,500 jobs on the nine seeds without a stop. `vlt-top-rand`
  expected STATUS_TIMEOUT for a large two-cluster MTTKRP job whose first fill burst was held
  past a watchdog limit of 7,208 cycles, and the job ended with STATUS_OK after 72,946 cycles.
  The expectation was wrong: the watchdog restarts on any beat or token of the job, and the
  job's other fills went on during the hold. Every fill of a stalled job is now held.
- `abort_wdog_fill` fails in the simulator and is listed in `dv/tests/known_failures.txt`. Its job
  fills all four tiles with the first burst of B's root held, so no token moves, and WDOG_LIMIT is
  lowered to 2 while the fills stream. The testbench sees 55 runs of three cycles with no
  handshake on any AXI channel and no token at any crossbar destination, the first at cycles 1,683
  to 1,685, but the job ends with STATUS_TIMEOUT only at cycle 3,408 or later, after every fill
  burst has been issued. The watchdog rule of *Finback-SpTA interface*, "Watchdog", counts only AXI beats and
  crossbar tokens as progress, and ends the job within four cycles of the count reaching the limit.
- Cover points are gated, but 24 that no run hit are listed as known misses in
  `dv/cov/known_misses.txt`, each with its reason, and `make coverage` reports them without
  failing. Five are out of reach of every test so far: an R beat held off at the reorder buffer,
  the stop pair S2 then S0 (no four-level tensor of `closure_deep` has a leading empty level-3
  fiber under a later level-1 fiber), the urgent class at 56 tags by a count that is a lower bound
  on the tags held, and tile clients waiting five to eight cycles. The other 19 are sampled only by
  the random regression and were not drawn by the seeds that pass in Verilator, which collects
  cover points: descriptor checks of a logical cluster, a ring write and an unrouted input,
  the smallest normal FP32 result, read and write errors on ring entries, descriptors, fills and
  gathered rows in some response kinds, urgent element-wise, SpMM and gathered SpMM jobs, INT16
  element-wise multiply and SpMM, urgent STATUS_FETCH and normal STATUS_OVERFLOW.
- The Verilator model of the top-level testbench is compiled at -O1 in every file. Each top-level
  test is a class whose run task Verilator compiles as a function of its own (the largest,
  `isolation`, is about 13,000 lines of C++), so the -O0 exception that the one inlined initial
  block of about 105,000 lines needed is gone. The model took 10 minutes of wall time at four build
  jobs on a lightly loaded machine and 6.5 minutes at eight (most files already compiled), against
  11 minutes at four jobs for the earlier model. `.ci/run`, run once on a clean clone with an empty
  HOME, took 44.7 minutes of wall time on eight cores (316 CPU-minutes), against the aim of half
  an hour: it runs 110 planted faults, 21 proof tasks, 12 unit tests in two simulators and 99
  top-level tests in two simulators side by side. That run failed: the Verilator model did not build
  (a testbench monitor wrote one variable both blocking and non-blocking), `fork_stall` no longer
  stalled its fork for thousands of cycles (the 16 staging buffers of a class absorbed its write
  hold), `rand` and `rand_seed3` passed the simulator's wall-clock limit of 600 s, and the ring
  proof passed its limit of 600 s of wall time after 208 s of CPU. All four were fixed (`fork_stall`
  now holds writes for 16,000 cycles on an output of about 3,500 elements, top-level runs have 1,200
  s and proofs 1,500 s), the Verilator model was rebuilt and every Verilator result rerun by hand,
  which found the three known failures above and two more faults that were fixed (`rand_seed2`,
  whose two-cluster draw Verilator's solver could not satisfy, and `ring_abort`, whose write error
  came before its neighbour started). `.ci/run` was not run again after these fixes.
- Gathered SpMM runs at 0.924 multiplies a cycle at N = 64 and 0.930 at N = 512
  (`gather_measure`), up from 0.812 and 0.792. No requirement sets this figure. The crossbar port
  monitor (`+port_stats`) traced the old gap to two causes. The scanner fork into value unit 0 gave
  eight tokens in nine cycles, because input b held too few tokens for the longer path through the
  repeater, and repeater 0's reference input bounded how far the gather stream ran ahead. Both
  inputs now hold 16 entries (*Finback-SpTA architecture*, "Value unit", "Gather streams"). The
  rest is the merge's own time, which the dense-mode rule gives within 1%, and about 1,300
  cycles a job of start and end at 400 cycles of latency (the fills of B, the first row's round
  trip and the write of X's last row), which the estimate of about 0.95 left out.
- Fused MTTKRP runs at the pace of merge 0 in dense mode. Against merge 0's dense-mode time the
  four jobs of `mttkrp_bf16` ran at 0.572, 1.004, 0.865 and 1.049 multiplies a cycle in the last
  run (0.534, 0.795, 0.592 and 0.782 before input b of the value units was deepened). The small first job is dominated by its start and end, and the third has 384
  groups of which most are empty, for which the rule's 12 cycles are an upper bound. The jobs run
  two at a time at random read latency, so their times move by a few percent from run to run. The
  earlier figure of about twice the estimate was not reproduced.
- Gathered SDDMM at K = 32 runs at 0.895 multiplies a cycle against 0.918 at K = 64 (from 0.417
  and 0.709 before the deeper inputs), for masks of the same density and jobs of about the same
  length. Each row pair ends with an S0, so K / (K + 1) bounds the rate (0.970 and 0.985), and
  against that bound the two reach 0.923 and 0.932. Most of the rest is the start and end of each
  job, about 1,500 cycles. At K = 32 the lead of the gather streams is set by the mask inputs
  (input b of value unit 1 and writer 1's coordinate input), which the port monitor
  (`+port_stats`) finds full in 92% of the job's cycles, while the GATHER scanners' inputs are
  full in 3% and the gather inputs wait for room or tags in under 1%. The K = 32 mask of
  `gather_measure` is skewed, and 26 of its 48 rows hold fewer than five nonzeros, where those
  inputs leave fewer rows ahead than the 13 that *Finback-SpTA architecture*, "Gather streams",
  asks for. With the mask inputs at 32 entries the job ran at 0.902 instead of 0.896 (run alone),
  so this bound costs under 1%, and the inputs keep their 16 entries. With the same count in
  every mask row, `gather_mask_rows` runs at 0.895, 0.899 and 0.898 for four, five and eight
  nonzeros. Rows of four ran at 0.895 with 32-entry mask inputs too, so the entry that the count
  finds short for them costs nothing measurable at 400 cycles of latency. With 12-entry inputs,
  rows of four fell to 0.743.
- The random regression runs five epochs a seed on six seeds, 150,000 to 190,000 cycles. In the simulator on
  the loaded machine `rand` took 272 s, `rand_seed2` 253 s, `rand_seed3` 283 s and `rand_order`
  82 s of wall time, and under the load of CI the first and third passed the earlier limit of 600 s,
  which is now 1,200 s. Densities are scaled down so that no job takes more than about 60,000 steps of its busiest
  unit, so a large draw reaches the largest shape in its dimensions, not with every array full.
  With about 20 jobs a seed and one draw in six large, the seeds do not draw every kernel at
  its largest shape nor every fault on every kernel. The first three seeds ran 3, 3 and 2 large jobs (SpMM with C
  filling its region, row-wise, inner-product, element-wise and MTTKRP with D filling its region),
  no gathered SpMM beyond K = 4,096 and no gathered-row error, and one writer overflow (a gathered
  SpMM). `MEASURE rand_large_jobs` and `rand_ok_jobs_*` give what each seed ran. One run outside
  the regression, with the weight of the gathered-row error raised from 2 to 60 (seed 11, two
  epochs), gave a large gathered SDDMM its row error, and the job ended with STATUS_READ at that
  row's address, as expected. Another, with every draw a large gathered SpMM (seed 23, one epoch),
  ran K = 7,710,331 at N = 64 (918 rows) and K = 1,580,792 at N = 512 (128 rows) to STATUS_OK,
  matched bit for bit and in float64, with every row read on AR as the model issued it.
- The check of the wide abort chain reads job numbers from CLUSTER_STATUS, which the block reuses
  once a job has ended. A later job of the epoch that took the aborted job's number while the
  gathered job still ran would pass the check without the two having run together.
- A GATHER scanner with 32-bit rows beside a second reader that never stops loses about one cycle
  a row, because the row's free takes one more tile access.
- A token with the reserved control code at a DMA gather input is reported as SERR_RESERVED of the
  read streams unit; no test drives one, because no unit can emit it.
- The duplicate finder lists port lists and package struct shapes repeated across units, repeated
  test blocks in the cluster and DMA testbenches, and request logic of the tile ports shared in
  shape by the scanner, writer and merge-accumulator ports. It also lists the RAM models of
  simulation, which repeat one shape for each macro wrapper (the write-staging RAM's among them),
  the read tag table's proof harness, which repeats the DMA's wiring of the tag table and reorder
  buffer, and two walk steps of the configuration check's usage unit of the same shape. None of
  them has been folded into a shared module.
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
- The unit SDC models a neighbour's launch by a fixed minimum input delay of 100 ps and a fixed
  maximum of a fifth of the clock, not by the delays of the real neighbour. Paths that cross
  units are timed only by whole-block synthesis.
- The watchdog bound of the architecture for a normal job under sustained urgent load is worked
  out on paper and is loose. `closure_wdog_load` runs three back-to-back urgent jobs of 4,096
  entries beside a normal job with long fills, and the longest gap between that job's AXI beats
  was 4,214 cycles against the bound's 127,200 for a wait for a tag. No test runs back-to-back
  4,096-entry normal descriptors beside a normal job waiting for a tag. The hung job of that test
  runs under WDOG_LIMIT 20,000, not the 130,000 of its first part, to keep the run short.
- An urgent descriptor that starts just after normal fills took 56 tags, before any of them frees,
  gets four tags and loads below the target of one write a cycle: 0.40 writes a cycle for 256
  entries at 400 cycles of latency (1.00 for 4,096 entries). The rate holds once 13 tags are free
  to the urgent class, which normal frees bring about 400 cycles later.
- The isolation test reads the read engine's tag counts to time its doorbells, because only the
  DMA knows when all 56 normal tags are held.
- Each class can have at most 64 write bursts waiting for their responses. The DMA unit test
  measures W at one beat a cycle with responses at 400 cycles, and 55 bursts in flight. The
  limit of about 470 cycles for one beat a cycle is worked out from the queue depth and not
  measured. With 16 entries, before the queues were deepened, the same test gave 0.31 beats a
  cycle at 400 cycles for one class alone and for both classes together.
- The write-response queues keep each burst's job and command bit in registers (640 bits) and its
  address in one 128 x 64-bit RAM macro of both classes. `make synth-unit UNIT=fb_dma_wr` gives
  the write engine 87,229 cells, 19,477 registers and an area of 14,481 um2 (its nine macros
  included), against 89,914 cells, 20,517 registers and 14,640 um2 with queues of 16 entries in
  registers. The table under "Area and timing" is from the whole-block run before that change.
  The unit run's layout estimate has a worst slack of -11 ps, on the write stream pick's 30-bit
  subtract, which the change did not touch, against +25 ps on the same path before it. The
  worst path of a response queue, the push into its registers, has +52 ps, against +5 ps before.
- One stream alone drains at one word a cycle, a quarter of W, because its tile gives one word a
  cycle. The top-level test `write_bw` checks every output and that four clusters ran at once,
  but it does not measure the write rate.
- The scanner rate of value fibers is measured with the values in a tile that no other reader
  uses. Values in the coordinate tile beside a second reader are bounded at about two thirds of a
  coordinate a cycle by the port (*Finback-SpTA architecture*, "Scanner rate") and are not
  measured.
- A scanner that finds an error can report it before the tokens of earlier fibers have all left,
  because its reads run ahead. The job's status is right; its partial output is unspecified.
- The tile arbiter's round-robin pointer keeps its place across a flush.
- The specification does not say whether a stream without stops may hold more than one value.
  The reducer makes `r D` from a one-fiber stream and a LOOKUP root makes `val[0] D`, and a union
  of two such streams gives `1 3 D` by the unit's rules, but the intersect unit's output assertion
  rejects a done after a value, and the testbench's stream monitor rejects `r D` itself. No test
  keeps such a stream, so the stop pairs after S3 are excluded as unreachable.
- The cover points bound into the units count any instance of a unit, not each one. The tags of
  one stream or class are counted from allocation to the last beat received, a lower bound on the
  tags it holds. A reader stalled at the fill pointer, a writer stalled on a full region, urgent
  and normal addresses in one cycle, a drain skipping a stream whose tile is full, an error
  response to a discarded read, a job waiting at allocation when URGENT_CLUSTERS changes, a
  watchdog stopped on a held job, and the arithmetic cases other than result classes are not
  collected.
- `closure_wdog_load` (about 3.5 minutes) and `closure_cfg_interrupt` run longer in the simulator
  than the 3 minutes aimed at for a test.
- The merge tree node and the read tag table with the reorder buffer have bounded proofs only:
  14 cycles from reset for the node with 3-bit coordinates, and 10 cycles for the tag table with
  at most four bursts in flight. A PDR run of the node did not finish in ten minutes, and deeper
  bounded runs went past the proof budget of about three minutes on the loaded machine. The class
  caps on read tags (*Finback-SpTA architecture*, "Tag classes") and the exclusive ownership of
  clusters by jobs have no proof. The caps are checked only by the read request state's own
  assertions in simulation.
- Two planted faults are waived, which is the most the table allows, each with its reason in
  `dv/mutants/mutants.tsv`. M27 changes a bit that is never read while its tag is marked to
  discard. M96 widens a compare on the scanner port's owner index, which never reaches the bound,
  and an equivalence proof of it did not close. One more (M22) is proved equivalent by eqy.
- The level-buffer tile's client requests were renamed when its fill and drain clients became the
  heads of its port queues, so M46 follows its fault to the renamed line. M152 to M161 were drawn
  with `draw.py --since` on the lines of the registered tile ports. All of them and M46 and M89 were
  run against their unit tests and killed (M158 after the tile got assertions that a credit follows
  a grant).
- Rows whose lines were rewritten or removed left the planted-fault table: M04, M14 and M33 (the
  old write stager and its pick), M16 and M41 (the configuration and ring checks, rewritten as the
  configuration walk), M38 (the dense merge, rewritten for double-buffered rows) and M47 (the
  gather front end's row limit). Rows of the same units were drawn in their place (M104, M114,
  M120 to M125, M130), except for M41: the ring check has two candidate lines left, and the draw
  fell on M40's line. The draw of M51 to M99 gave no row in the ring stop and link or the scanner's
  memory and output stages, and none in the merge tree node beyond M36. M42 (the tile's gate on
  appends to a full output region), M65 (a writer in an unsupported mode), M72 (a repeater taking
  tokens after its done) and M125 (a discard in the cycle a staged burst gets its address) first
  survived every unit test, and the unit tests now have cases that kill them.
