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

The specification is in `doc/`: `interface.rst` (ports, registers, memory formats, configuration
map), `architecture.rst` (units, stream semantics, kernel mappings, deadlock argument),
`verification.rst` (test plan) and `design_review.rst`. Software sees the block through
`sw/fb_regs.h`.

## Building and testing

```
make lint test elab mutants
```

This is the test command that CI runs. `make synth` synthesizes the whole block against the
ASAP7 slow corner at 533 MHz. The in-house simulator, synthesis, place-and-route and
equivalence tools are reached only through `tools/`; `tools/README.rst` gives their versions and
which one runs each step. Verilator 5.052 and slang lint each shipped build (the behavioral RAM
models for simulation, and the ASAP7 macro wrappers). Python 3 with SciPy and ml_dtypes runs the
test generator.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|

## Known issues

