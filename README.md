# Finback-SpTA

Finback-SpTA is a programmable sparse tensor algebra engine. It runs sparse expressions in
streaming form on four clusters of fibertree stream primitives, with 512 KB of level-buffer SRAM,
a 256-bit AXI4 fiber DMA and a command processor with urgent and normal job classes. A job
descriptor in memory names a graph of primitives, its stream routes, the level formats and the
tensor addresses, and the engine runs it from memory to memory.

This tree is release 1.1, which adds bitvector levels to release 1.0, and its ID register reads
0xFB5A0101 (*Finback-SpTA interface*, "Register fields").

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
- Bitvector levels: a fiber stored as a mask of 64-bit words with the compressed level's segment
  and value arrays, up to 65,536 wide. The scanner reads it in BITVECTOR and BV_VALUE modes, one
  set bit a cycle, and the writer writes it in its mask mode. Configuration check 20 guards their
  dimension.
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
  completion ring, interrupt, descriptor checks (the write streams' placement among them),
  cluster allocation and a no-progress watchdog.
- A bidirectional ring of four lanes each way between the clusters, three cycles a hop, with jobs
  over a run of up to four clusters that load, start and flush together.
- Every signal between the command processor, the DMA, the clusters and the ring links leaves a
  register and meets one, every ready of the AXI ports is a register, and each job's stream
  tables are copied into the DMA once at its start.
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

`.ci/run` runs this command with `-k -j8` and closes the log with `make test-summary`; the targets
are described in *Finback-SpTA test plan*, "Continuous integration". `make synth`, `make pnr
UNIT=<module>`, `make equiv UNIT=<module>`, `make gl-reset` and `make gl-smoke` are sign-off runs
outside CI. The in-house simulator, synthesis, layout and equivalence tools are reached only
through `tools/`, whose README gives their versions and the step each one runs. Verilator 5.052,
slang and SymbiYosys are the open tools, and Python 3 with SciPy and ml_dtypes runs the test
generator. Builds go to `build/` or to `BUILD=`.

## Measured results

Each figure is printed by the target named, `make test` figures as `MEASURE` lines in the test
summary. *Finback-SpTA test plan* lists every test, cover point, proof and planted fault. The
`make test`, coverage, planted-fault, proof and CI figures are from the run of `.ci/run` on
commit 14f81e1, which passed.

| figure | target | measured | where |
|---|---|---|---|
| cycles per intra-cluster hop | exactly 1 | 1 | `make test`, crossbar unit test |
| cycles per ring hop, over one, two and three hops | exactly 3 | 3.000, 3.000, 3.000 | `make test`, ring unit test |
| ring tokens per cycle per lane, every lane streaming | 1 | 1.000 | `make test`, ring unit test |
| intersect emit latency after the deciding token (cycles) | at most 3 | 2 | `make test`, intersect unit test |
| intersect bubbles with inputs valid and output ready | 0 | 0 | `make test`, intersect unit test |
| urgent doorbell to first AR, normal reads saturating (cycles) | at most 40 | 6 | `make test`, top-level `urgent` |
| the same, worst of 17 doorbells against 56 held normal tags | at most 40 | 5 | `make test`, top-level `isolation` |
| scanner coordinates per cycle, fibers of 16, second reader on the tile, consecutive refs / random refs with segments in another tile | at least 0.9 | 0.930 / 0.933 | `make test`, scanner unit test |
| the same over fibers of 17 / 31 / 64 / 1,000, consecutive refs | at least 0.9 | 0.933 / 0.957 / 0.972 / 0.995 | `make test`, scanner unit test |
| bitvector scanner coordinates per cycle, two set bits a word, second reader on the mask tile, DIM 512 / 4,096, BITVECTOR and BV_VALUE alike | at least 0.9 | 0.927 / 0.976 | `make test`, scanner unit test |
| bitvector scanner words per cycle, words of one set bit or none, second reader on the tile | at least 0.45 | 0.496 | `make test`, scanner unit test |
| bitvector scanner coordinates per cycle alone, all-ones fiber, first reads included | 1 | 0.996 | `make test`, scanner unit test |
| mask writer coordinates / zero words per cycle / words per cycle while its region drains | 1 / 1 / 0.5 | 1.000 / 1.000 / 0.500 | `make test`, scanner unit test |
| DMA read beats per cycle, fills into four tiles, 400-cycle latency | 1 | 1.00 | `make test`, DMA unit test |
| W beats per cycle, four clusters writing back, B at 100 / 400 cycles | 1 | 1.00 / 1.00 | `make test`, DMA unit test |
| the same, urgent class alone / both classes, B at 400 cycles (the second ends on a tail of the test's streams, *Finback-SpTA test plan*) | 1 | 1.00 / 0.99 | `make test`, DMA unit test |
| write bursts in flight at an error on the last of 64 bursts / on the first | at least 50 | 52 / 54 | `make test`, DMA unit test |
| first write address of one class while the other class's 64 bursts wait for responses, normal / urgent, against the other class idle (cycles) | no later | 46 against 46 / 46 against 46 | `make test`, DMA unit test |
| W beats per cycle of one class while the other class's response queue is full, normal / urgent | 1 | 1.00 / 1.00 | `make test`, DMA unit test |
| write bursts in flight at an error while the other class's response queue is full, normal / urgent | at least 50 | 55 / 55 | `make test`, DMA unit test |
| W beats per cycle, one stream alone | | 0.25 | `make test`, DMA unit test |
| urgent write address after its array is final, alone / behind queued normal writes (cycles) | at most alone + 18 | 46 / 49 | `make test`, DMA unit test |
| read bursts in flight, normal fills, urgent fills and ring entries | 64 | 64 | `make test`, top-level `reads_64` |
| merge output coordinates per cycle, eight full leaves | 1 | 1.000 | `make test`, merge-accumulator unit test |
| merge dense-mode updates per cycle within a group | 1 | 0.998 | `make test`, merge-accumulator unit test |
| gathered SpMM multiplies per cycle, BF16, K 4,096, 400-cycle latency, N = 64 / 512 | | 0.921 / 0.929 | `make test`, top-level `gather_measure` |
| gathered SDDMM multiplies per cycle, 10% masks, K = 64 / 32 (bound K / (K + 1): 0.985 / 0.970) | | 0.917 / 0.895 | `make test`, top-level `gather_measure` |
| SpMM multiplies per cycle, N = 64, C in the level buffer, B at 0.01% / 0.1% / 1% (estimate 0.798 / 0.799 / 0.802, *Finback-SpTA architecture*, "SpMM") | | 0.809 / 0.801 / 0.800 | `make test`, top-level `spmm_measure` |
| the same with C gathered, 400-cycle latency | | 0.878 / 0.885 / 0.889 | `make test`, top-level `spmm_measure_gather` |
| shadow load, 300 entries at 400 cycles of latency (writes per cycle) | 1 | 1.000 | `make test`, command processor unit test |
| lines / branches of `rtl/` covered | at least 90% | 99.4% / 99.3% | `make coverage` |
| cover points hit, of those not excluded | all | 412 of 412 | `make coverage` |
| planted faults killed | all, at most two waived | 182 killed, 6 proved equivalent, 2 waived, of 190 | `make mutants` |
| proofs passed | all | 27 of 27 tasks | `make formal` |
| whole-block worst slack of data paths, ASAP7 slow corner, 1876 ps, estimate of the layout / worst pair of registers between top-level units before repair | at least 0 | -320 ps (a merge-accumulator's spill request into a scanner's tag FIFO) / -113.0 ps (the DMA's descriptor slice into a command front end); at seed 1, -29 ps / -2.9 ps | `make synth`, `make synth SYN_SEED=1` |
| synchronized reset at the reset pins of the 134 laid-out unit instances: latest arrival / worst recovery slack of the block | at most 750.4 ps (the units' reset budget) / at least 0 | 595.6 ps / 1153.5 ps | `make synth` |
| registers / cells of the whole block | | 328,173 / 1,567,240 | `make synth` |
| units laid out with every net routed, no DRC violation and no negative slack at either corner (outputs held to the inputs' 100 ps minimum delay, reset within its budget), and proved equal to their RTL | all | 23 of 24 routed clean (`fb_dma_rob`: 2 router DRC violations), 24 of 24 equal, worst hold slack +15 ps WC / +5 ps BC | `make pnr`, `make equiv` |
| synthesized netlist from X: control outputs known after reset / one top-level test | pass | pass / pass (`smoke`, netlist of commit 766abf1) | `make gl-reset`, `make gl-smoke` |
| `.ci/run` wall time on eight cores | about 30 minutes | 22 minutes | `.ci/run` |

## Known issues

Not built yet:

- The other later features (multi-element and three-input intersection, the outer-product
  dataflow with spill to memory, FP8, SECDED on the level buffers): a later release.

Open:

- Whole-block synthesis misses 533 MHz by 320 ps by its estimate of data paths, on a path inside a
  cluster from the merge-accumulator's spill request into a scanner's tag FIFO count (`make
  synth` on commit 766abf1, whose RTL is this tree's). This tree changed no RTL on that path. The
  same tree at synthesis seed 1 misses by 29 ps, on a scanner's tile request into the tile's
  region state (`make synth SYN_SEED=1`). The tree before the command processor's and the write
  engine's repairs missed by 99 ps on the command processor's cycle counter, the one before the
  write pick was rebuilt by 402 ps, and release 1.0 by 84 ps.
- The worst pair of registers between top-level units in `make synth` is -113.0 ps before repair
  (-2.9 ps at seed 1), from the DMA's descriptor slice into a command front end's request
  registers, and the estimate's crossing paths are at +7.0 ps and above (+3.7 ps at seed 1).
  Most ports of a cluster still leave their registers through an inverter, the read select of a
  ring FIFO or the merge of the two command fronts' configuration ports. Only the DMA's fill,
  drain and gather-ready registers and the gather front end's request register hold the
  complement of their port.
- The reorder buffer's layout (`make pnr UNIT=fb_dma_rob`) ends with 2 router DRC violations, one
  end-of-line keep-out on M5 between two register-file pins, with setup and hold met. Runs with
  router seed 1 and with 14% core utilization left 13 and 41.
- The units' maximum delays are not paired as their minimum delays are (an output may arrive by
  1460.8 ps, an input is assumed by 375.2 ps). Setup between units rests on `make synth`'s timing
  of the whole block.
- The reset check of `make synth` counts the reset net as buffered, and removal at the reset pins
  of registers outside the laid-out units (the clusters' control, tables and gather front ends,
  the ring and the top's own registers) is timed by no run.
- The read engine's round robin moves its pointer at each pick, so a normal pick that an urgent
  request replaces loses its turn (review row CK3).
- The write pick takes at most one burst a class every two cycles and a stream's next burst
  three or four cycles after its grant; the rates hold. Its counts in chunks were reviewed only
  after their RTL was written (rows CK1 to CK8), and the rule that the streams of one drain engine
  share a class is checked by assertions only.
- A bitvector fiber's words read ahead of its last set bit leave the word buffer one a cycle, and
  a reference repeated at W = 1 reads its word again. No rate target covers either case.
- `bv_spmspm` runs B's inner level in BV_VALUE, because the mapping leaves no scanner for a value
  lookup; BITVECTOR runs at the top level in `bv_corner` and `bv_errors`. The abort in mid-fiber
  of `bv_corner` is placed by timing, which the testbench cannot see inside the block.
- A writer's capacity must not change between a job's first element and the next flush, and no
  test reaches 65,536 elements, so the upper half of the writer's split count steps only under
  its assertion.
- Planted faults M198, M199, M207 and M208 are killed by the testbench's cycle watchdogs, and
  M206's kill depends on the seed placing a table load after an urgent burst.
- The props test's read harness would show a lost fill-queue credit only as low throughput.
- Copying the stream tables at job start saved about 6,700 registers, not the 16,000 expected,
  because the array counts still cross every cycle and the arbiters read every loaded entry.
- The table copy is tested against an abort in mid-copy in the DMA unit test only, and the
  earliest end of a job without sinks (S + 24) and the urgent read bound with ARREADY waits are
  measured there only.
- The proofs are bounded (read requests and tags 8 cycles, cluster ownership 11, merge node 15 and
  14, read path 11); full proofs did not converge and FP32 sums in the merge node are not proved.
- Two planted faults are waived (M27, M96), each with its reason in `dv/mutants/mutants.tsv`.
- The register-file placement (`pnr/regfile_place.tcl`) is untested on cores lower than one macro.
- `drain_tile` reaches the writer's stopping case in one of its 32 jobs only.
- `write_train` reaches 14 write bursts in flight at the top level; errors with 50 or more in
  flight are tested in the DMA unit test only.
- `write_queues` fills the urgent response queue at the top level with jobs that write about 0.05
  beats a cycle, so it checks that normal addresses and W beats move while 64 urgent bursts wait,
  not their rate, which the DMA unit test measures.
- The simulator's runs of the directed top-level tests are outside CI (`make test-sim-top`).
- Several tests (`abort_sweep`, `write_train`, `write_bw_400`, `closure_wdog_load`, some `cover_`
  and `bv_` tests) take longer than the 3 minutes aimed at.
- The Verilator model of the top-level testbench built in 8 minutes 12 seconds on eight cores at a
  load average of 32; it was not timed on an unloaded machine.
- An urgent descriptor of 256 entries started just after normal fills took 56 tags loads at 0.40
  writes a cycle until normal tags free.
- In sorted mode a coordinate held by k leaves of the merge tree takes about k cycles.
- A GATHER scanner with 32-bit rows beside a second reader that never stops loses about one cycle
  a row.
- The watchdog bound for a normal job under sustained load is loose (WDOG_LIMIT 130,000 against a
  longest measured stall of about 340 cycles).
- A scanner can report a stream error before the tokens of earlier fibers have left, so a failed
  job's partial output is unspecified.
- SpMM with C in the level buffer at N = 512 is not measured, and the configuration check does not
  enforce the mapping's placement rule for X's values.
- The macros' Liberty files hold one set of timing, used at both corners.
- The duplicate finder lists repeated port lists, instance blocks of the stream checks, package
  struct shapes and test blocks; none has been folded into a shared module.
