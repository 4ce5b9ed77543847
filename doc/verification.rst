=============================
Finback-SpTA test plan
=============================

The block is verified against one transaction-level reference model, written
from *Finback-SpTA interface* and *Finback-SpTA architecture* without reading
the RTL. Where the model and the RTL disagree, the specification decides which
one is fixed. Expected values come from the model or from SciPy, never from
the design. Outputs must match the model bit for bit, and each output value
must also differ from SciPy's float64 result by at most (n - 1) x 2^-24 times
the sum of the magnitudes of its n products.

Testbench
=========

The top-level testbench is class-based SystemVerilog and runs in Verilator
5.052 and in the simulator. It contains:

* an AXI4-Lite driver for registers and doorbells, and an interrupt monitor
* an AXI4 memory model over a sparse memory, with read and write latency
  drawn from 100 to 400 cycles, random backpressure on all readies, error
  responses on chosen address ranges, and a count of reads in flight
* job classes that build descriptors, place arrays in tiles and regions, and
  write ring entries
* stream monitors bound to all primitive outputs and a crossbar monitor in
  each cluster
* a scoreboard that compares output arrays, summaries and records with the
  model, and output values with the SciPy results

A Python generator draws random tensors with SciPy sparse matrices and
ml_dtypes bfloat16 across densities from 0.01 % to 40 %, including skewed
row lengths and entirely zero operands, and writes the inputs and SciPy's
results as hex files. Small hand-made inputs sit beside
the generated ones.

Unit testbenches cover the hardest units alone: the FP32 cells, the common
cells, the crossbar, the intersect/union unit, the scanner, the other
primitives, the cluster, the DMA and the command processor.

Reference model
===============

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Class
     - Role
   * - Scanner, writer, intersect, repeater, dropper, value unit, reducer
     - One class per primitive. Each takes token queues and returns token
       queues (or, for the writer, arrays and counts), following the rules
       and examples of the architecture, stream errors included
   * - Tiles
     - Region tables and tile contents of one cluster, for the scanner's
       reads and the writer's arrays
   * - Configuration
     - Decodes descriptor entries into the idle image and applies the
       configuration checks, giving the expected STATUS_DESCRIPTOR cases
   * - Cluster
     - Connects the primitive models by the crossbar routes and runs the
       graph to done, fork by fork
   * - Job
     - Header checks, cluster allocation, summary and record contents
   * - FP32
     - IEEE binary32 add, multiply, max and min in C through DPI-C, with the
       canonical NaN and the signed-zero rules of the architecture, and
       subnormals kept

The model is untimed. Ordering that the specification leaves free (for
example the order of records of two classes finishing together) is compared
as a set.

Stream invariants
=================

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Invariant
     - Where it is checked
   * - The coordinates of each output fiber strictly increase
     - Assertions on the coordinate outputs of scanners, intersect units, the
       dropper and the merge-accumulator. The stream monitors on all primitive
       outputs. The model checks its own inputs and reports SERR_ORDER where
       the RTL must
   * - Stops and done nest correctly, one done per stream
     - Assertions on all primitive outputs (no token after done, a stop of
       level k only where a fiber of that level is open). The stream monitors
       count fibers by level and require exactly one done
   * - No token is lost or duplicated across the fabric
     - The crossbar monitor counts tokens taken at each source and delivered
       at each destination, and requires each fork branch to receive each
       token once. FIFO overflow and underflow assertions. End to end, the
       bit-exact comparison of all output arrays

Corner cases
============

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Case
     - Test
   * - Back-to-back stops from empty fibers
     - Top-level ``empty_fibers``. Scanner and intersect unit tests
   * - An entirely zero operand
     - Top-level ``zero``
   * - A union where one input is empty for a whole level
     - Intersect unit test. Top-level ``ew_add``
   * - A fork whose one branch stalls for thousands of cycles while the other
       drains
     - Top-level ``fork_stall``. Crossbar unit test
   * - Coordinate 0xFFFFFFFF
     - Top-level ``max_coord``. Scanner and intersect unit tests
   * - Fibers that end at a region's edge
     - Top-level ``region_edge``. Scanner unit test
   * - An abort in mid-job followed at once by a new job on the same cluster
     - Top-level ``wdog`` and ``axi_err``. Cluster unit test (flush and
       start at once, late fills dropped)
   * - A normal end with reads still in flight, then a new job (R2-1)
     - Top-level ``fill_in_flight``
   * - Cluster count above the class's longest run, and URGENT_CLUSTERS
       shrinking a waiting job's class (R2-2)
     - Top-level ``desc_err``. Command processor unit test
   * - Urgent doorbell while urgent fills hold every other urgent tag and
       normal jobs saturate the DMA (R2-3)
     - Top-level ``urgent``. DMA unit test
   * - A finished job held by a full completion ring (R2-4)
     - Top-level ``cq_full``. Command processor unit test
   * - Subnormal products and sums (R2-5)
     - FP32 unit test and primitive unit test (2^-70 x 2^-70 in BF16). A
       top-level test with subnormal-range values is not written yet
   * - Reset alone, in mid-traffic, and an access in the first cycle after
       release
     - Top-level ``reset``. Command processor and common cell unit tests
   * - Every descriptor check, fetch error, data read and write error and
       summary write error
     - Top-level ``desc_err`` and ``axi_err``
   * - Record write error (fatal)
     - Command processor unit test
   * - Where requests meet, as tabled in the interface
     - Command processor unit test (W1C against a set, doorbell against a
       head advance, ring registers while enabled, URGENT_CLUSTERS changes,
       full completion ring). Top-level ``regs`` and ``multi``. DMA unit test
       (class priority, reorder-buffer drain). Cluster unit test (tile
       clients, fill pointer, full output region)

All tests run on fixed seeds with backpressure on all AXI channels, and
``random`` and ``multi`` run several seeds. ``random_int`` runs INT16 jobs,
``ew_add`` and ``ew_mul`` run element-wise add (union) and multiply
(intersection), and ``regs`` and ``smoke`` also run from a random two-state
start of every register of the block.

Cover points
============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Points
   * - Tokens
     - Each control code at each primitive input, stop followed by a stop
       of each level, empty fibers at each level, EMPTY on each side of a
       union, coordinate 0xFFFFFFFF, a token with code 3
   * - Fabric
     - Each primitive input FIFO full, each crossbar stage full, a fork
       branch stalled for more than 1,000 cycles, a fork of three branches
   * - Tiles
     - All nine clients requesting, a wait of eight cycles, a reader stalled
       at the fill pointer, a writer stalled on a full region, a read at a
       region's last word
   * - DMA
     - 64 reads in flight, 16 tags held by one stream, urgent and normal
       addresses in the same cycle on AR and AW, a drain skipping a stream
       whose tile is full, a discard with reads in flight, an error response
       to a discarded read, each of SLVERR and DECERR on R and B
   * - Command processor
     - Each job status, each stream error code, each descriptor check, both
       pending buffers full, the completion ring full, a W1C and a hardware
       set in the same cycle, a doorbell and a head advance in the same
       cycle, a job waiting at allocation when URGENT_CLUSTERS changes, a
       watchdog stopped on a held job
   * - Arithmetic
     - Subnormal inputs and results, results that round to the largest
       subnormal or the smallest normal, ties to even, overflow to infinity,
       inf - inf, NaN inputs, signed zeros, INT32 wrap, MAX and MIN of
       signed zeros

Covergroups use plain crosses only, and their coverage is read from the
coverage data.

Measured targets
================

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Target
     - Limit
     - How it is measured
   * - Intra-cluster hop
     - 1 cycle
     - Crossbar unit test (``xbar_hop_cycles``): cycles from a source token
       being valid to its being valid at the destination, with ready high
   * - Ring hop
     - 3 cycles
     - Not yet measured (the ring lands later)
   * - Intersect/union latency
     - 3 cycles
     - Intersect unit test (``isect_latency_max``): from the deciding token
       entering the input FIFO to the result being valid at the outputs
   * - Intersect/union rate
     - no bubbles
     - Intersect unit test (``isect_bubbles``): cycles with both inputs
       valid, outputs ready and no token consumed, which must be zero
   * - Urgent first read
     - 40 cycles
     - Top-level ``urgent`` (``urgent_doorbell_to_ar``) and DMA unit test:
       from the UQ_TAIL write handshake to ``ARVALID`` with ``ARQOS`` = 1,
       while normal jobs keep the read engine full and an urgent job's
       fills hold the other urgent tags
   * - Scanner rate
     - 0.9 coordinates a cycle
     - Scanner unit test (``scanner_rate_a``, ``scanner_rate_b``): fibers of
       16 coordinates at the two placements of the architecture, with a
       second reader streaming from the coordinate tile
   * - Reads in flight
     - 64
     - Top-level tests (``rd_outstanding_max``), counted by the memory model
   * - Read bandwidth
     - 1 beat a cycle
     - DMA unit test (``dma_beats_per_cycle``): fills into four tiles with
       eight-beat bursts
   * - Error bound
     - (n - 1) x 2^-24 x sum
     - Scoreboard, on all output values of all top-level tests

Each result is printed as a line ``MEASURE name=value`` and compared with
its limit by the test itself. The limits come from the requirements and are
never changed to fit a result.

Coverage
========

Coverage is measured in Verilator 5.052 only, because the simulator counts
no lines or branches. ``make coverage`` rebuilds every unit testbench and the
top-level testbench with ``--coverage-line --coverage-user`` (no toggle
coverage), runs every unit test and every top-level test of the test list
once, and merges the data of all runs.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Measure
     - Definition
   * - Line
     - A source line of an RTL file under ``rtl/`` that belongs to one of
       Verilator's statement blocks. It is covered when any instance of its
       module ran the block in any test.
   * - Branch
     - Each arm of an ``if``, one point each, so an ``if`` without an
       ``else`` still has a point for the path that skips it. Case items
       are counted as lines, not as branches, because Verilator 5.052
       records them as line points.
   * - Cover point
     - A ``cover property`` anywhere in the RTL or testbench, and each bin
       of each covergroup, crosses included. A covergroup's
       ``get_coverage()`` returns 0 in Verilator, so only the coverage data
       is read.

Lines of the testbench are not measured, which ``dv/cov/coverage.vlt``
states as Verilator configuration. Any further exclusion goes into the same
file as a ``coverage_off`` line with its reason. The target prints line and
branch coverage for each RTL file and in total, and lists every cover point
that no run hit. A build or run that fails, or data that holds no RTL
points, fails the target.

Sign-off runs
=============

Line and branch coverage must reach 90 % of the RTL, with a reason for each
exclusion, and the cover points above must be hit. Formal proofs at small
sizes cover ordering and progress where simulation is weakest: the crossbar's
fork (each branch gets each token once), the tile arbiter's bounded wait, the
FIFOs, and exclusive ownership of clusters by jobs. Each property is also a
concurrent assertion run in simulation, and a bounded proof states its depth.
Thirty one-line RTL mutants, drawn once across the units, are each run against
the test named for them in the mutant table.
