# Finback-SpTA

Finback-SpTA is a programmable sparse tensor algebra engine. It runs sparse expressions in
streaming form on four clusters of fibertree stream primitives, with 512 KB of level-buffer SRAM,
a 256-bit AXI4 fiber DMA and a command processor with urgent and normal job classes. A job
descriptor in memory names a graph of primitives, its stream routes, the level formats and the
tensor addresses; the engine loads it into shadow configuration and runs it from memory to memory.

This is release 1.0: the ID register reads 0xFB5A0100, whose bits [15:8] and [7:0] give the major
and minor release (*Finback-SpTA interface*, "Register fields"). It has every feature of the
requirements' first release. The later formats and functions and every miss of a figure are in
the known issues below.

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

## Features

- Token streams of 32-bit coordinates, references and values with a 3-bit control code, stops
  by level that are never merged, and one done per stream.
- Level scanner (compressed, dense, compressed and dense value fibers, value lookup, gathered
  rows, root once or once per token), level writer, intersect and union, repeater, coordinate
  dropper, value unit (BF16, INT16, FP32, INT32; multiply, add, max, min) and reducer with four
  interleaved FP32 accumulators and a fixed combine order.
- Merge-accumulator with an eight-leaf merge tree in sorted mode, which adds equal coordinates in
  a fixed tree order and spills past eight fibers or 512 elements into a SPILL region, and a
  double-buffered dense mode for rows of up to 1024 columns. It serves row-wise SpMSpM and SpMM.
- IEEE binary32 arithmetic with round to nearest even and full subnormal support.
- Level-buffer tiles with input regions filled in order by the DMA, circular output and GATHER
  regions, and readers that stall at the fill pointer. The DMA reaches each tile through a fill
  queue and a drain queue of four entries, loaded against credits.
- Gather streams: references in a cluster become DMA reads of dense rows at address + reference
  x stride into a GATHER region, so SpMM and SDDMM take dense operands far beyond the level buffer.
- Fiber DMA with 64 read tags shared by two classes of at most 56 each, four kept for urgent
  ring-entry reads, a 512-beat reorder buffer with per-stream in-order delivery, a drain engine
  on every tile, whole-burst write staging, 64 write bursts per class waiting for responses, and
  job-tagged discard at every job end.
- Command processor with an AXI4-Lite register file, submission rings for both classes, a
  completion ring, interrupt, descriptor checks, cluster allocation and a no-progress watchdog.
- A bidirectional ring of four lanes each way between the clusters, three cycles a hop, with jobs
  over a run of up to four clusters that load, start and flush together.
- Every signal between the command processor, the DMA, the clusters and the ring links leaves a
  register and meets one.
- Kernel mappings from memory to memory: inner-product and row-wise SpMSpM, SpMM against 64, 128
  and 512 dense columns (C in the level buffer or gathered), SDDMM with a sparse mask,
  element-wise add and multiply, and fused 3-D MTTKRP on two clusters joined by the ring.

The specification is in `doc/`: *Finback-SpTA interface*, *Finback-SpTA architecture*,
*Finback-SpTA test plan* and *Finback-SpTA design review*. Software sees the block through
`sw/fb_regs.h`.

## Building and testing

```
make lint test elab mutants formal coverage
```

This is the test command; `.ci/run` runs it as `make -k -j8 test-vlt-top lint elab mutants formal
test-unit test-top coverage` and closes the log with `make test-summary`. `make test` runs each
unit test in the simulator and in Verilator, every top-level test in Verilator on one model with
coverage counters, and in the simulator the random regression and two runs from a random
two-state start. The simulator's runs of the other top-level tests repeat the jobs of the
Verilator runs and are in `make test-sim-top`; `make test-full` runs them with the rest of `make
test`. `make synth` synthesizes the whole block, `make pnr UNIT=<module>` lays out one unit,
`make equiv UNIT=<module>` checks it against its RTL, and `make gl-reset` and `make gl-smoke` run
the synthesized netlist; none of these is part of CI (*Finback-SpTA test plan*, "Continuous
integration" and "Sign-off runs"). The in-house simulator, synthesis, layout and equivalence tools
are reached only through `tools/`, whose README gives their versions and the step each one runs.
Verilator 5.052, slang and SymbiYosys are the open tools; Python 3 with SciPy and ml_dtypes runs
the test generator. Builds go to `build/` or to `BUILD=`.

## Measured results

Each figure is printed by the target named, `make test` figures as `MEASURE` lines in the test
summary. Unit-test figures come from the simulator; top-level figures from the run named.

| figure | target | measured | where |
|---|---|---|---|
| cycles per intra-cluster hop | exactly 1 | 1 | `make test`, crossbar unit test |
| cycles per ring hop, over one, two and three hops | exactly 3 | 3.000, 3.000, 3.000 | `make test`, ring unit test |
| ring tokens per cycle per lane, every lane streaming | 1 | 1.000 | `make test`, ring unit test |
| intersect emit latency after the deciding token (cycles) | at most 3 | 2 | `make test`, intersect unit test |
| intersect bubbles with inputs valid and output ready | 0 | 0 | `make test`, intersect unit test |
| urgent doorbell to first AR, normal reads saturating (cycles) | at most 40 | 4 | `make test`, top-level `urgent` |
| the same, worst of 17 doorbells against 56 held normal tags | at most 40 | 4 | `make test`, top-level `isolation` |
| scanner coordinates per cycle, fibers of 16, second reader on the tile, consecutive refs / random refs with segments in another tile | at least 0.9 | 0.930 / 0.933 | `make test`, scanner unit test |
| the same over fibers of 17 / 31 / 64 / 1,000, consecutive refs | at least 0.9 | 0.933 / 0.957 / 0.972 / 0.995 | `make test`, scanner unit test |
| DMA read beats per cycle, fills into four tiles, 400-cycle latency | 1 | 1.00 | `make test`, DMA unit test |
| W beats per cycle, four clusters writing back, B at 100 / 400 cycles | 1 | 1.00 / 1.00 | `make test`, DMA unit test |
| the same, urgent class alone / both classes, B at 400 cycles | 1 | 1.00 / 0.99 | `make test`, DMA unit test |
| write bursts in flight at an error on the last of 64 bursts / on the first | at least 50 | 52 / 54 | `make test`, DMA unit test |
| W beats per cycle, one stream alone | | 0.25 | `make test`, DMA unit test |
| urgent write address after its array is final, alone / behind queued normal writes (cycles) | at most alone + 18 | 46 / 49 | `make test`, DMA unit test |
| read bursts in flight, normal fills, urgent fills and ring entries | 64 | 64 | `make test`, top-level `reads_64` |
| merge output coordinates per cycle, eight full leaves | 1 | 1.000 | `make test`, merge-accumulator unit test |
| merge dense-mode updates per cycle within a group | 1 | 0.998 | `make test`, merge-accumulator unit test |
| gathered SpMM multiplies per cycle, BF16, K 4,096, 400-cycle latency, N = 64 / 512 | | 0.923 / 0.929 | `make test`, top-level `gather_measure` |
| gathered SDDMM multiplies per cycle, 10% masks, K = 64 / 32 (bound K / (K + 1): 0.985 / 0.970) | | 0.917 / 0.894 | `make test`, top-level `gather_measure` |
| SpMM multiplies per cycle, N = 64, C in the level buffer, B at 0.01% / 0.1% / 1% (bound 0.798 / 0.799 / 0.802, *Finback-SpTA architecture*, "SpMM") | | 0.812 / 0.795 / 0.804 | `make test`, top-level `spmm_measure` |
| the same with C gathered, 400-cycle latency | | 0.877 / 0.885 / 0.890 | `make test`, top-level `spmm_measure_gather` |
| shadow load, 300 entries at 400 cycles of latency (writes per cycle) | 1 | 1.000 | `make test`, command processor unit test |
| lines / branches of `rtl/` covered | at least 90% | 99.2% / 98.9% (5,237 of 5,281 lines, 1,477 of 1,494 branches) | `make coverage` |
| cover points hit, of those not excluded | all | 383 of 384 (1 known miss) | `make coverage` |
| planted faults killed | all, at most two waived | 143 killed, 3 proved equivalent, 2 waived, of 148 | `make mutants` |
| proofs passed | all | 25 of 25 tasks | `make formal` |
| whole-block worst slack, ASAP7 slow corner, 1876 ps, estimate of the layout for the whole design / worst path between top-level units other than the reset's | at least 0 | -84 ps (a path inside the DMA's reorder buffer) / -97.3 ps before repair | `make synth` |
| units laid out with every net routed, no DRC violation and no negative slack at either corner, and proved equal to their RTL | all | 13 of 13 units other than the DMA, and the DMA's 9 units (its write engine's own logic and its top not alone) | `make pnr`, `make equiv` |
| synthesized netlist from X: control outputs known after reset / one top-level test | pass | pass / pass (`smoke`) | `make gl-reset`, `make gl-smoke` |
| `.ci/run` wall time on eight cores | about 30 minutes | 30 minutes | `.ci/run` |

### Test results and whole-block timing

*Finback-SpTA test plan* lists every test, cover point, proof and planted fault. The last run of
`.ci/run`, on a clean clone of this tree's RTL and testbench with an empty home directory, on an
otherwise idle machine, took 30 minutes. Of 144 results, 143 passed: 12 unit tests in both
simulators, 111 top-level tests in Verilator, six of the random regression's seven runs in the
simulator and two runs from a random start. The simulator's run of `rand_seed5` failed its own
stimulus check and is listed as a known failure below; every job in it matched the model. Lint,
elab, the 25 proof tasks and the 148 planted faults passed in the same run. The coverage gate
failed there on one cover point that no run drew, which has since been listed as a known miss
with its reason; the test summary and the coverage report were then run again on that run's
results with the two lists, and both passed. Only the README, the test plan and those two lists
changed after the run.

`make synth` gives one figure for one tree (a fixed seed; `tools/README.rst`, "Repeatability").
Its estimate of the layout misses the clock by 84 ps, on a path inside the DMA's reorder buffer,
after the read requests keep each stream's next burst in registers, the reorder buffer is read a
cycle after its delivery choice and the write pick compares against written beats plus 16. The
report of paths between units (`build/syn/crossing.txt`) gives the worst pairs of registers, by
the timing before repair:

| slack (ps) | from | to |
|---|---|---|
| -365.3 | reset synchronizer | completion ring head of the command processor (`cq_head_q`) |
| -364.7 | reset synchronizer | ring tail registers (`ring_tail_q`) |
| -331.6 | reset synchronizer | register write data (`w_data_q`) |
| -284.7 | reset synchronizer | register write hold (`w_held_q`) |
| -233.9 | reset synchronizer | ring base registers (high words) |
| -128.8 | reset synchronizer | completion ring base registers (low words) |
| -123.3 | reset synchronizer | ring base registers (low words) |
| -97.3 | urgent front end's entry request (`entry_req_q`) | DMA command address (`cmd_addr_q`) |
| 133.0 | ring stop of cluster 1 | ring link stage |
| 164.0 | normal front end's entry request | DMA command address |

The paths from the DMA's fill and drain port registers into the clusters' ports are a register
and an inverter, at -23.8 ps against the share of the cycle that the estimate gives a module's
pin.

## Known issues

Not built yet:

- The later formats and functions of the requirements (bitvector levels, multi-element and
  three-input intersection, the outer-product dataflow with spill to memory, FP8, SECDED on the
  level buffers): they belong to a later release.

Open:

- Whole-block synthesis misses 533 MHz by 84 ps by its estimate of the layout (`make synth`),
  after two rounds of cuts in the DMA in this release (it missed by 358 ps before them). The latest
  path runs inside the reorder buffer (`flushed_q` to `delivered_q`), and the write pick's
  written-beat adders still carry through every bit.
- Before repair, the synchronized reset reaches the command processor's ring and completion
  registers at -365 ps, because synthesis leaves the reset unbuffered, and the command
  processor's entry requests reach the DMA's command address registers at -97 ps
  (`build/syn/crossing.txt`): the second is a path between top-level units with more than shallow
  logic at its end, and no register has been added there.
- The DMA is laid out by its nine units: the write engine's own logic (`fb_dma_wr`) and the DMA's
  top are not laid out alone, so the logic between those units is in no layout
  (*Finback-SpTA test plan*, "Layout").
- The register-file placement of the layout (`pnr/regfile_place.tcl`) has been used on up to 16
  macros, and a core lower than one macro (33.6 um) is not handled.
- The proofs are bounded: the read request state and tag table to 8 cycles, within which no class
  or stream cap can be reached, so the caps are checked in the `fb_props` unit test only; cluster
  ownership by jobs to 11, the merge tree node to 15 (integer sums) and 14 (FP32), and the read
  path to 11. Full proofs did not converge, and FP32 sums in the merge tree node are not proved.
- The configuration check does not check where write streams are placed: a stream whose region is
  not its writer array's, two enabled streams on one array, two arrays in one output region, or an
  array that can outgrow its region with no enabled stream is accepted, and such a job can stop
  until the watchdog ends it or write the wrong array (*Finback-SpTA interface*, "Unit registers";
  review row R12-2).
- The simulator's run of the random regression's `rand_seed5` fails its own stimulus check: in the
  epoch with the wide abort chain, the gathered job read no burst while the aborted two-cluster job
  ran, whose fills held the normal class's tags until its watchdog end. Every job's status, record
  and output matched the model. The test must build that case in every draw.
- The cover point `cg_fault.check_cp.unrouted_input` is sampled only by the random regression,
  whose Verilator draws no longer include an enabled unit with an unrouted port
  (`dv/cov/known_misses.txt`).
- SpMM with C in the level buffer at 0.1% density measured 0.795 multiplies a cycle against the
  architecture's bound of 0.799 in the last run, and W with both classes writing at 400 cycles of
  response latency 0.99 beats a cycle against 1: neither has been traced.
- `drain_tile` reaches the stop that the writer's count of appended words removes in only one of
  its 32 jobs, so it is a thin check of that case at the top level.
- Two planted faults are waived (M27, a bit never read while its tag is marked to discard; M96, a
  compare on the scanner port's owner index that never reaches its bound), each with its reason in
  `dv/mutants/mutants.tsv`.
- Registering the stream tables and counts into the DMA and the tiles' port queues added about
  16,000 registers: copying the tables once at job load would cost less, and has not been done.
- At the top level, `write_train` reaches at most 14 write bursts in flight at 400 cycles of
  write latency, because its jobs' write-back is paced by the tiles' drains: errors with 50 or more
  bursts in flight are tested in the DMA unit test only.
- The simulator's runs of the directed top-level tests are not in CI (`make test-sim-top`): the
  Verilator runs of CI check the same jobs, but with the memory model's own random timing.
- The rate tests are not shortened to the cycles their figures need, and `abort_sweep`,
  `write_train`, `write_bw_400`, `closure_wdog_load`, `closure_cfg_interrupt` and several of the
  `cover_` tests take longer than the 3 minutes aimed at for a test.
- The gate-level runs are zero-delay runs of the netlist of `make synth` from X and check no
  timing, and the tests that name signals inside the block are left out of their build.
- An urgent descriptor of 256 entries that starts just after normal fills took 56 tags loads at
  0.40 writes a cycle (1.00 at 4,096 entries): it has four tags until normal tags free, about 400
  cycles later.
- In sorted mode a coordinate held by k leaves of the merge tree takes about k cycles: each bank
  gives the tree one element a cycle.
- A GATHER scanner with 32-bit rows beside a second reader that never stops loses about one cycle
  a row: the row's free takes one more tile access.
- The watchdog bound for a normal job under sustained load is worked out on paper and is loose
  (WDOG_LIMIT 130,000 against a longest stall of about 340 cycles measured in `wdog_desc`).
- A scanner can report a stream error before the tokens of earlier fibers have left: its reads
  run ahead. The job's status is right and its partial output unspecified.
- The specification does not say whether a stream without stops may hold more than one value:
  the units disagree on such a stream, and no mapping makes one.
- SpMM with C in the level buffer at N = 512 has not been measured, and a shuffled placement can
  still put X's values in C's tile, which is correct but slower: the configuration check does not
  enforce the mapping's placement rule.
- The macros' Liberty files hold one set of timing each, used at both corners, so the tile's macro
  paths are not timed at a true fast or slow corner.
- The duplicate finder lists port lists and package struct shapes repeated across units, the
  formal harnesses' wiring of the DMA's units as the DMA wires them, repeated test blocks in the
  cluster and DMA testbenches, and the RAM models of simulation: none has been folded into a
  shared module.
