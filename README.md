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
   |  2 value units, 2 reducers, merge-accumulator (not built yet)                  |
   |  36-bit crossbar, 32 sources x 40 destinations, one registered hop             |
   |  shadow and active configuration                                               |
   +--------------------------------------------------------------------------------+
```

## Features

- Token streams of 32-bit coordinates, references and values with a 3-bit control code, stops
  by level that are never merged, and one done per stream.
- Level scanner (compressed, dense, compressed and dense value fibers, value lookup, root once or
  once per token), level writer, intersect and union, repeater, coordinate dropper, value unit
  (BF16, INT16, FP32, INT32; multiply, add, max, min) and reducer with four interleaved FP32
  accumulators and a fixed combine order.
- IEEE binary32 arithmetic with round to nearest even and full subnormal support.
- Level-buffer tiles with input regions filled in order by the DMA, circular output regions
  drained by it, and readers that stall at the fill pointer.
- Fiber DMA with 64 read tags, a 512-beat reorder buffer, per-stream in-order delivery, urgent
  priority, whole-burst write staging and job-tagged discard at every job end.
- Command processor with an AXI4-Lite register file, submission rings for both classes, a
  completion ring, interrupt, descriptor checks and cluster allocation.

The specification is in `doc/`: *Finback-SpTA interface* (ports, registers, memory formats,
configuration map), *Finback-SpTA architecture* (units, stream semantics, kernel mappings, deadlock
argument), *Finback-SpTA test plan* and *Finback-SpTA design review*. Software sees the block through
`sw/fb_regs.h`.

## Building and testing

```
make lint test elab mutants formal
```

This is the test command that CI runs (`.ci/run` runs it with `-k -j8`). `make synth` synthesizes the whole block against the
ASAP7 slow corner at 533 MHz. The in-house simulator, synthesis, place-and-route and
equivalence tools are reached only through `tools/`, whose README gives their versions and
which one runs each step. Verilator 5.052 and slang lint each shipped build (the behavioral RAM
models for simulation, and the ASAP7 macro wrappers). Python 3 with SciPy and ml_dtypes runs the
test generator.

`make coverage` rebuilds the unit and top-level testbenches in Verilator with line and user
coverage, runs every unit and top-level test once, and prints line and branch coverage for each
file under `rtl/` and every cover property and covergroup bin that no run hit (in
`build/cov/report.txt`). It is not part of CI yet. Test runs and builds go to `build/`, or to the
folder given as `BUILD=`.

## Measured results

Every figure below is printed by `make test` (lines beginning `MEASURE`, gathered at the end of the
run) unless another target is named.

| figure | target | measured | where |
|---|---|---|---|
| cycles per intra-cluster hop | exactly 1 | 1 | `make test`, crossbar unit test |
| crossbar tokens per cycle through a fork | 1 | 1.000 | `make test`, crossbar unit test |
| cycles per ring hop | exactly 3 | not measured (ring not built) | |
| intersect emit latency after the deciding token | at most 3 | 2 | `make test`, intersect unit test |
| intersect bubbles with inputs valid and output ready | 0 | 0 | `make test`, intersect unit test |
| scanner coordinates per cycle, fibers of 16, second reader on the tile, consecutive refs | at least 0.9 | 0.93 | `make test`, scanner unit test |
| the same, random refs with segments in another tile | at least 0.9 | 0.93 | `make test`, scanner unit test |
| urgent doorbell to first AR, normal reads saturating | at most 40 cycles | 4 (43 normal reads outstanding) | `make test`, top-level test `urgent` |
| urgent command read to AR with every other tag held | | 2 | `make test`, DMA unit test |
| DMA beats per cycle, fills into four tiles, 400-cycle latency | 1 | 1.00 | `make test`, DMA unit test |
| shadow load, 300 entries at 400 cycles of latency | 1 write a cycle | 1.000 | `make test`, command processor unit test |
| worst slack, whole block, ASAP7 slow corner, 1876 ps, synthesis estimate of the layout | at least 0 | -78 ps (value unit FP32 multiply) | `make synth` |

## Test results

`make test` runs each unit test in the simulator and in Verilator, and each top-level test of
`dv/tests/tests.txt` in the simulator and in Verilator, two of them also from a random two-state
start in the simulator. The Verilator runs share one build of the top-level testbench. The
top-level tests run inner-product SpMSpM (BF16 and INT16, densities from 0.01% to tens of percent,
skewed rows), element-wise add and multiply, and the corner and error cases of the test plan from
memory to memory, and compare every output bit for bit with the reference model and with SciPy
within (n-1)·2^-24·Σ|a_k·b_k|. `make mutants` applies the thirty planted faults of
`dv/mutants/mutants.tsv` to copies of the tree and runs each against its unit test; these are
deliberate test bugs, never part of the product. `make elab` checks the ASAP7 build for latches,
combinational loops, and undriven or multiply driven nets. `make formal` proves the FIFO, the
round-robin arbiter and the crossbar fork with SymbiYosys (full proofs, listed in `formal/`).

## Known issues

Features not built yet:

- The merge-accumulator, so row-wise SpMSpM and the dense accumulation of SpMM do not run. Its
  crossbar ports and tile client exist and a descriptor that enables it is rejected.
- The ring stop and the links between clusters, so fused 3-D MTTKRP does not run and the ring hop
  (target three cycles) is not measured. A descriptor that writes the ring is rejected.
- Gather streams and the scanner's gathered-rows mode, so SpMM and SDDMM with dense operands in
  memory do not run. A descriptor that enables any gather function is rejected.
- The later formats and functions of the requirements: a bitvector level format, multi-element
  intersection through a bitonic network, three-input intersection, the outer-product dataflow
  with spill to memory, FP8 values and SECDED on the level buffers.

Open items:

- Whole-block synthesis misses 533 MHz at the ASAP7 slow corner by 78 ps by the synthesis tool's
  estimate of the layout (`make synth`), after two rounds of RTL fixes (the scanner's dense
  multiply, then the DMA's discard and delivery paths, which took the miss from 404 to 297 to
  78 ps). The paths left are the value unit's FP32 multiply (78 ps), the reducer's ALU (51 ps),
  the cluster shadow check into the command front end (30 ps) and the scanner's task queue into
  its fiber end (29 ps). Each unit meets the clock when synthesized alone.
- Coverage is not part of CI until every unit runs at the top level, and the 90% target is not
  gated yet. Every step of `make coverage` (ten unit tests and 24 top-level tests, merged and
  reported as the target does) was run once, with Verilator's build jobs limited to one, but not as
  one `make coverage` call. It gave 97.9% of lines (3,466 of 3,541) and 96.7% of branches (961 of
  994) under `rtl/`. Below 90% were `fb_cluster.sv` (3 of 8 branches), `fb_cmd_wdog.sv` (1 of 2
  branches), `fb_dma_wr_stage.sv` (87.5% of lines, 86.8% of branches) and `fb_scanner_port.sv`
  (12 of 14 branches). No cover property or covergroup is in the code yet.
- The Verilator model of the top-level testbench takes about 13 CPU-minutes to build, nearly all of
  it compiling 117 MB of generated C++, and runs at 1,200 to 2,500 cycles a second. These figures come from the
  `vlt-top-*` steps run by hand on a model built with the same options on a loaded machine, not
  from a full `make test`. The four clusters' assertions are sampled per instance, so each cluster gets its
  own copy of the generated code.
- `make pnr` (layout with the router, equivalence of the routed netlist, gate-level start from X)
  has not been run on the block.
- An urgent descriptor loads at 0.08 to 0.64 writes a cycle at 400 cycles of latency, because
  urgent command reads share the eight urgent read tags with urgent fills. Normal descriptors
  load at one write a cycle.
- Each class's front end loads one job at a time, so an urgent doorbell that arrives while the
  urgent front end is loading an earlier urgent job waits for that load.
- The write engine drains about one 64-bit word a cycle per class. Write bandwidth is not measured.
- The scanner rate is measured on compressed fibers of 16 coordinates only, not on shorter fibers
  or value fibers.
- A scanner that finds an error can report it before the tokens of earlier fibers have all left,
  because its reads run ahead. The job's status is right; its partial output is unspecified.
- The tile arbiter's round-robin pointer keeps its place across a flush.
- No top-level test drives operands whose products fall into the FP32 subnormal range. The FP32
  and primitive unit tests cover it.
- One planted fault (M27) is waived, with its reason in `dv/mutants/mutants.tsv`: it changes a bit
  that is never read while its tag is marked to discard. One more (M22) is proved equivalent by
  eqy. Two drawn rows left the table because their lines were rewritten, and two rows were drawn
  in their place.
