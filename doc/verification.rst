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
* randomized classes with constraints for the random regression, and cover
  collectors (see `Random regression`_ and `Cover points`_)

A Python generator draws random tensors with SciPy sparse matrices and
ml_dtypes bfloat16 across densities from 0.01 % to 40 %, including skewed
row lengths and entirely zero operands, and writes the inputs and SciPy's
results as hex files. Small hand-made inputs sit beside
the generated ones.

Unit testbenches cover the hardest units alone: the FP32 cells, the common
cells, the crossbar, the intersect/union unit, the scanner, the other
primitives, the cluster, the DMA and the command processor.

Random regression
=================

The tests ``rand`` and ``rand_seed2`` run a constrained-random mix of jobs on
fixed seeds. The run is a series of epochs. Each epoch draws its registers,
memory profile and jobs, submits the jobs in batches, and ends by collecting
every record or by a reset in mid-traffic. Scalars are drawn by
``randomize()``, and the arrays of a job are built from them in
``post_randomize()``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Class
     - Draws
   * - ``fb_rand_epoch``
     - Jobs in the epoch (1 to 6), URGENT_CLUSTERS (each class owns at
       least one cluster), share of urgent jobs, WDOG_LIMIT, completion ring
       size (4 to 32 entries), and a reset's delay after the last doorbell
       (0 to 4,000 cycles), length (1 to 40 cycles) and offset within the
       clock period. Epochs 2, 7, 12 and so on hold an abort chain, and
       epochs 4, 9, 14 and so on end in a reset
   * - ``fb_rand_job``
     - Class, cluster count up to the class's longest run, and placement:
       exact region sizes, tiles drawn or fixed, output regions of 2 to 48
       lines, and the first region used in each tile
   * - ``fb_rand_tensor``
     - Kernel (inner-product SpMSpM, element-wise add or multiply), value
       type (BF16 or INT16), shape (up to 32 x 128 x 32, or 32 x 256 for
       element-wise jobs), density from 0.01 % to 40 %, skewed rows, empty
       fibers kept, an entirely zero operand, coordinates ending at
       0xFFFFFFFF, arrays that fill their regions to the last entry, and
       subnormal-range values. It builds the level arrays and an
       independent float64 and int64 result of the kernel, which the
       scoreboard uses in place of SciPy's
   * - ``fb_rand_mem_profile``
     - Read and write latency range within 100 to 400 cycles (fixed at
       100, fixed at 400, the full range or a drawn range), backpressure
       on or off, ready-low and gap percentages
   * - ``fb_rand_inject``
     - SLVERR or DECERR on the ring entry read, the descriptor read, a fill
       read, a data write or the summary write. A descriptor error (magic,
       length, entry count, zero clusters, more clusters than the class's
       longest run, an entry for a logical cluster out of range, an
       unrouted input, a ring stop write). A writer capacity one element
       short of the model's count. In abort chains only, a job that never
       finishes, for the watchdog. In test ``rand_order`` only,
       coordinates out of order in memory
   * - ``fb_rand_submit``
     - Jobs per doorbell (1 to 4) and the cycles before the next batch (0
       to 3,000)

An abort chain sets URGENT_CLUSTERS to 0b1110, so the normal class owns
cluster 0 alone, and submits a normal job that ends early (watchdog, read
error or write error) together with a normal job behind it. The second job
starts on cluster 0 as soon as the first one ends. Expected statuses come
from the model, except for injected AXI errors, descriptor errors the model
cannot see (the class's longest run), and ring entry errors, whose records
carry tag 0. Every job that ends with STATUS_OK is compared bit for bit
with the model, and its values with the independent result within the
error bound. The summary beats of the job's other logical clusters must be
zero.

Weighted draws (``dist``) never name a variable that another constraint or
an inline constraint pins, because Verilator solves a ``dist`` as a hard
choice of bucket and then fails the call.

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
     - Top-level ``empty_fibers`` and ``rand``. Scanner and intersect unit
       tests
   * - An entirely zero operand
     - Top-level ``zero``
   * - A union where one input is empty for a whole level
     - Intersect unit test. Top-level ``ew_add`` and ``rand`` (entirely
       zero operands)
   * - A fork whose one branch stalls for thousands of cycles while the other
       drains
     - Top-level ``fork_stall``. Crossbar unit test
   * - Coordinate 0xFFFFFFFF
     - Top-level ``max_coord`` and ``rand``. Scanner and intersect unit
       tests
   * - Fibers that end at a region's edge
     - Top-level ``region_edge`` and ``rand``. Scanner unit test
   * - An abort in mid-job followed at once by a new job on the same cluster
     - Top-level ``wdog``, ``axi_err`` and ``rand`` (abort chains). Cluster
       unit test (flush and start at once, late fills dropped)
   * - A coordinate array out of order in memory
     - Top-level ``rand_order``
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
     - Top-level ``subnormal``. FP32 unit test and primitive unit test
       (2^-70 x 2^-70 in BF16)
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
start of every register of the block. ``subnormal`` runs BF16 jobs of all
three kernels whose products and sums fall at or below the smallest FP32
normal. Its values are eight-bit integers times powers of two (2^-74 to
2^-69 for products, subnormal BF16 inputs for sums), so every product and
every sum below 2^-124 is exact in FP32 and in float64, and the error bound
holds without an absolute term.

Cover points
============

Cover points are covergroups with plain crosses and named cover properties in
three collectors. ``fb_cov`` is instantiated in the testbench as ``u_cov`` and
samples what the testbench draws and the records it reads. ``fb_axi_cov`` is
bound into the memory model, and ``fb_xbar_cov`` into the crossbar of each
cluster, where they see only the ports that the monitors use. Coverage is read
from the coverage data of a Verilator run, by covergroup, coverpoint and bin
name. The token and stop-pair covergroups sample a bin once per crossbar, on
its first hit, to keep simulation fast.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Area
     - Points
     - Covergroup or property
   * - Jobs
     - Each kernel in each class, each kernel with each value type, one to
       three clusters, each job status in each class
     - ``u_cov.cg_job``, and ``cg_record`` in ``fb_axi_cov`` for the
       records of every test
   * - Errors
     - SLVERR and DECERR on the ring entry read, descriptor read, fill read,
       data write and summary write. SLVERR and DECERR on R and on B. Each
       drawn descriptor error, writer overflow, watchdog hang
     - ``u_cov.cg_inject``, ``cg_axi_error``, ``u_cov.cg_fault``
   * - Aborts
     - A watchdog abort, a read error and a write error, each followed by a
       job of the same class on the same cluster that ends with STATUS_OK
     - ``u_cov.cg_abort``
   * - Tokens
     - Each control code at each kind of primitive input, a stop followed
       by a stop of each level, EMPTY on each side of a union, a union input
       with no coordinate for its whole stream while the other has some,
       coordinate 0xFFFFFFFF on a coordinate stream, a token with code 3
     - ``cg_token_in``, ``cg_stop_pair``, ``cg_union``, ``crd_ffffffff``
   * - Fabric
     - A fork branch held with ready low for more than 1,000 cycles, a fork
       of three branches
     - ``cg_fork``
   * - Tiles
     - A segment, coordinate and value array whose last element is the last
       entry of its region
     - ``u_cov.cg_region_edge``
   * - Memory
     - Read latency from AR to the first R beat at 100 and at 400 cycles,
       64 reads in flight, latency profiles fixed at 100, fixed at 400 and
       over the whole range, with and without backpressure
     - ``cg_read_latency``, ``cg_reads_in_flight``, ``u_cov.cg_profile``
   * - Submission and reset
     - One and several jobs per doorbell, back to back and with gaps. A
       reset early and late after the last doorbell, of one cycle, a few
       cycles and many cycles
     - ``u_cov.cg_submit``, ``u_cov.cg_reset``
   * - Tensors
     - Each density decade from 0.01 % to 40 %, skewed rows, empty fibers,
       an entirely zero operand, coordinates ending at 0xFFFFFFFF, subnormal
       values
     - ``u_cov.cg_tensor``
   * - Arithmetic
     - FP32 results that are signed zeros, subnormal, the largest subnormal,
       the smallest normal, normal, infinite or NaN
     - ``u_cov.cg_fp32_result``

Points of the units' internals are not collected yet, because they are not
visible at the ports the collectors use: each primitive input FIFO full, each
crossbar stage full, all nine tile clients requesting, a wait of eight cycles,
a reader stalled at the fill pointer, a writer stalled on a full region, 16
tags held by one stream, urgent and normal addresses in the same cycle, a
drain skipping a stream whose tile is full, an error response to a discarded
read, both pending buffers full, a W1C and a hardware set in the same cycle,
a doorbell and a head advance in the same cycle, a job waiting at allocation
when URGENT_CLUSTERS changes, a watchdog stopped on a held job, and the
arithmetic cases of ties to even, inf - inf, NaN inputs, INT32 wrap and MAX
and MIN of signed zeros.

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
