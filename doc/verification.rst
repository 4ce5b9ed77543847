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
  responses on chosen address ranges or on single read beats, a write
  latency for each ``AWID``, reads and write responses held by address or
  by ``AWID`` until the test lets them go, and a count of reads in flight
* job classes that build descriptors, place arrays in tiles and regions, and
  write ring entries
* stream monitors bound to all primitive outputs and a crossbar monitor in
  each cluster, and a port monitor that, with ``+port_stats``, prints for
  each routed destination the cycles in which a token moved, waited on its
  unit or was missing, at the end of every job
* a scoreboard that compares output arrays, summaries and records with the
  model, and output values with the SciPy results
* randomized classes with constraints for the random regression, and cover
  collectors (see `Random regression`_ and `Cover points`_)

Each top-level test is a class derived from ``top_test`` in ``tb_top`` with
its own ``run`` task, and ``+test=`` picks it by name from a registry that
``register_tests()`` fills. The class says whether the test needs a
generated case, the ring setup and the block out of reset before ``run``
starts. Because Verilator compiles a class's task as its own function, the
tests are compiled one by one and at the optimization of the rest of the
model, rather than inlined into one initial block.

A test is added with two lines in ``register_tests()``: the construction of
its object among the others (``gather_test gather = new();``) and its entry
in the registry among the others (``tests["gather"] = gather;``), under the
name that the test list passes with ``+test=``. A test class with arguments
is constructed once for each entry.

Verilator copies a module task into each of its callers. The steps that
nearly every test calls (``setup``, ``submit``, ``collect`` and
``check_irq_pending``) therefore keep their bodies in the class
``top_steps``, whose static tasks are compiled once, and the module tasks of
the same names only pass their arguments on. Tests call the module tasks. The
model's small C++ files are compiled in 48 groups (``--output-groups``),
because every compile first loads the model's precompiled header of about
170 MB.

A Python generator draws random tensors with SciPy sparse matrices and
ml_dtypes bfloat16 across densities from 0.01 % to 40 %, including skewed
row lengths and entirely zero operands, and writes the inputs and SciPy's
results as hex files. Small hand-made inputs sit beside
the generated ones.

Unit testbenches cover the hardest units alone: the FP32 cells, the common
cells, the crossbar, the intersect/union unit, the scanner, the
merge-accumulator, the other primitives, the cluster, the DMA and the
command processor. The merge-accumulator's testbench drives both inputs with
random gaps and both outputs with random ready and stalls of up to 3,000
cycles. Its tile client is served by a level-buffer tile on which a second
client streams reads. Both outputs, the error code and every word written
into the SPILL region (offset and contents) are compared with the model.
The stimulus is constrained-random groups of up to several hundred fibers in
both modes and all four value kinds (moderate FP32, FP32 with signed zeros,
subnormals, infinities and NaNs, small INT32 and INT32 near the wrap), with
directed cases for the architecture's examples, each stream error, spill
edges and overflow, flushes and a reset in mid-traffic. In dense mode the
directed cases run back-to-back groups of one pair, empty groups, long and
short rows in turn, fibers that update both columns of a word in
consecutive cycles, output stalls while the next group accumulates, and a
flush with a bank half accumulated and with a row half emitted, each
followed at once by a clean group.

The scanner's testbench runs two scanners and a writer on four level-buffer
tiles. It drives the fill and drain ports of the tiles against their
credits, and a second reader as a local client. In
GATHER mode it appends the rows through the fill client at random gaps, so
that the fill runs ahead of the scanner or behind it. The cases cover DIM of
1, 15, 16, 17, 64 and 512 at both value widths, regions of exactly one row
and regions whose rows wrap in mid-row, EMPTY references and stops, two
GATHER scanners and a second reader on one tile, and a flush in mid-row
followed by a job whose region first receives appends of the old job. The
outputs are compared with the testbench's model, and the region's free
events are counted against the rows taken. Two cases flush a tile with
words or pops in its port queues (``port_flush_fill`` with at least two
words queued, ``port_flush_drain`` with four pops queued and answers in
flight). They require that no queued word is written and no credit or
answer comes back after the flush cycle, and that the next words and pops
pass at once.

Random regression
=================

The tests ``rand`` and ``rand_seed2`` to ``rand_seed6`` run a constrained-random
mix of jobs of every kernel of *Finback-SpTA architecture*, "Kernel mappings",
on six fixed seeds. The run is a series of epochs. Each epoch draws its
registers, memory profile and jobs, submits the jobs in batches, and ends by
collecting every record or by a reset in mid-traffic. Scalars are drawn by
``randomize()``, and the arrays of a job are sized and filled from them in
``post_randomize()``. The jobs are built by the descriptor builders and
predicted by the models of the directed kernel tests.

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
       clock period. Of every five epochs, the second runs jobs of different
       kernels at once, the third and fourth hold abort chains, and the
       fifth ends in a reset
   * - ``fb_rand_job``
     - Class, cluster count up to the class's longest run (at least two for
       MTTKRP), a ring detour of the value stream for inner-product and
       element-wise jobs of two or more clusters, and placement: exact
       region sizes, tiles drawn or fixed, output regions of 2 to 48 lines,
       and the first region used in each tile
   * - ``fb_rand_tensor``
     - Kernel (inner-product, row-wise and SpMM with C in the level buffer,
       gathered SpMM and SDDMM, element-wise add and multiply, and MTTKRP
       when a class owns two consecutive clusters), value type (BF16 or
       INT16), shape, density from 0.01 % to 40 %, skewed rows, empty fibers
       kept, an entirely zero operand, and for inner-product and element-wise
       jobs coordinates ending at 0xFFFFFFFF and subnormal-range values. It
       builds the arrays and an independent float64 and int64 result, which
       the scoreboard uses in place of SciPy's. The first inner-product or
       element-wise job of a run whose B fits a tile as a mask, every such
       job of the largest shapes, and one in three others keep B's inner
       level in bitvector (BV_VALUE) with DIM equal to K, up to 65,536. Such a job has its coordinates as their
       own references, and the test fails when no job of the run drew a
       bitvector level
   * - ``fb_rand_mem_profile``
     - Read and write latency range within 100 to 400 cycles (fixed at
       100, fixed at 400, the full range or a drawn range), backpressure
       on or off, ready-low and gap percentages
   * - ``fb_rand_inject``
     - SLVERR or DECERR on the ring entry read, the descriptor read, B's
       first fill burst, a data write, the summary write or a gathered row
       that the model reads halfway through the job. A descriptor error
       (magic, length, entry count, zero clusters, more clusters than the
       class's longest run, an entry for a logical cluster out of range, an
       unrouted input, lane 0 of logical cluster 0 in PASS mode). A writer
       capacity one element short of the model's count (values for the
       kernels whose writer 1 writes dense rows). In abort chains only, a
       job that never finishes (inner-product and element-wise jobs) or
       whose fills are all held for WDOG_LIMIT plus 4,000 cycles, for the
       watchdog. In test ``rand_order`` only, coordinates out of order in
       memory
   * - ``fb_rand_submit``
     - Jobs per doorbell (1 to 4) and the cycles before the next batch (0
       to 3,000)

Shapes are drawn up to 32 x 128 x 32 for inner-product SpMSpM, 32 x 256 for
element-wise jobs, 32 x 128 x 64 for row-wise SpMSpM, 16 x 32 x N for SpMM
(N of 64, 128 or 512), 16 x 4,096 x N for gathered SpMM, a 24 x 40 mask with
K up to 512 for SDDMM, and 12 x 12 x 24 x 64 (I, K, L, J) for MTTKRP. One
draw in six takes the largest shapes of *Finback-SpTA architecture*,
"Largest job shapes":

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Kernel
     - Largest draw
   * - Inner-product SpMSpM
     - 4 x 65,536 x 4, with input arrays of up to 4,000 entries
   * - Element-wise
     - 64 x 16,384
   * - Row-wise SpMSpM
     - 64 x 1,024 x 1,024
   * - SpMM, C in the level buffer
     - K x N of exactly 16,384 BF16 or INT16 values (K of 256, 128 or 32),
       which fill one region of a tile that C holds alone
   * - Gathered SpMM
     - K up to the stream's 32-bit length, 4,194,303 rows for N = 512 and
       33,554,431 for N = 64, each job's rows in a span of its own
   * - Gathered SDDMM
     - a 64 x 64 mask with K up to 1,024
   * - MTTKRP
     - L x J of exactly 16,384 values (D fills one region) and K x J up to
       16,384, with J up to 1,024

Densities are scaled down so that no sparse input array of a large draw
holds more than 4,000 entries (2,048 otherwise), and no job takes more than
about 60,000 steps of its busiest unit, which bounds its simulation time.

The arrays are placed in the tiles in array order, each with a spare line
unless the sizes are exact. A job that does not fit this way is placed
again at exact sizes, largest array first, each in the tile with the most
free lines. A C of SpMM of 32 x 512 values fills a whole tile in the
smaller draws too, and needs this second placement. A job that fits
neither way is drawn again, so the placement check never stops the run.

A held fill ends its job by the watchdog only when every fill of the job is
held. The watchdog restarts on any beat or token of the job (*Finback-SpTA
interface*, "Watchdog"), and while one fill is held the job's other fills
and the tokens they feed go on, which in a large job can last longer than
the 4,000 cycles by which the hold passes WDOG_LIMIT.

An abort chain submits a normal job that ends early (watchdog, read error
or write error) together with a normal job behind it. In the first chain of
five epochs URGENT_CLUSTERS is 0b1110, so the normal class owns cluster 0
alone and the second job starts on cluster 0 as soon as the first one ends.
In the second chain URGENT_CLUSTERS is 0b1000, both jobs take two clusters,
the first ends by the watchdog, and a third job, a gathered SpMM or SDDMM on
one cluster, is submitted with them and the rest of the epoch. The gathered
job is urgent and runs on cluster 3. It cannot be a normal job, because the
aborted job's held fills can keep every tag of the normal class until its
watchdog end, while eight tags always stay for the urgent class (see
*Finback-SpTA interface*, "Reads"). The normal doorbell is written first,
and the urgent doorbell only once the aborted job's first fill has been
seen on AR, so a short gathered job cannot finish before the abort
starts. The next normal job waits in the shadow configuration of clusters
0 and 1. The test logs every read
address on AR, and fails unless the gathered job read its own input arrays
or rows while the aborted job ran. The aborted job's run starts after the
last read of its descriptor and no later than its first fill, and ends its
record's cycle count after the start. Job numbers are not used for this,
because the block gives an ended job's number to the next job.

The epoch of kernels at once submits four normal one-cluster jobs with one
doorbell while the normal class owns clusters 0 to 2. The first is a long
inner-product job, and each of the others has a kernel other than
inner-product and other than the job's before it. The second is allocated to the
shadow configuration of cluster 0 and waits there (see *Finback-SpTA
interface*, "Job life cycle"), so the third is allocated to cluster 1 and
runs beside the first. The test reads CLUSTER_STATUS of
every cluster until the records are out, and the run fails unless two jobs
of different kernels were seen running at once in one of these epochs.

Expected statuses come from the model, except for injected AXI errors, held
fills, descriptor errors the model cannot see (the class's longest run), and
ring entry errors, whose records carry tag 0. Every job that ends with
STATUS_OK is compared bit for bit with the model, and its values with the
independent result within the error bound (over K + 1 roundings for SDDMM,
and N + R for MTTKRP as in `Multi-cluster jobs and fused MTTKRP`_). The summary beats of the job's
logical clusters without writers must be zero. Every gathered row read on AR
is compared in order with the model's rows, over the whole span of the
job's rows.

Weighted draws (``dist``) never name a variable that another constraint or
an inline constraint pins, because Verilator solves a ``dist`` as a hard
choice of bucket and then fails the call. The kernel is therefore drawn by
weight in ``pre_randomize()`` among the kernels the job may take, and the
flags that only some kernels take (coordinates ending at 0xFFFFFFFF,
subnormal values, a zero C) are cleared in ``post_randomize()`` rather than
constrained. Left to the solver, the kernel pick gave SpMM and gathered SpMM
no draw in two seeds of the simulator. Fields that a test fixes after the
draw (the first job of an epoch of kernels at once) are set before the arrays
are built again.

Reference model
===============

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Class
     - Role
   * - Scanner, writer, intersect, repeater, dropper, value unit, reducer,
       merge-accumulator
     - One class per primitive. Each takes token queues and returns token
       queues (or, for the writer, arrays and counts), following the rules
       and examples of the architecture, stream errors included
   * - Tiles
     - Region tables and tile contents of one cluster, for the scanner's
       reads and the writer's arrays
   * - Configuration
     - Decodes descriptor entries into the idle image and applies the
       configuration checks, giving the expected STATUS_DESCRIPTOR cases
   * - Gather
     - The gather front end of each DMA gather input turns DATA references
       into row addresses (address + reference x stride) in reference order,
       reports SERR_REGION from the read streams unit for a row outside the
       stream's length, and drops EMPTY references, stops and done. A GATHER
       scanner takes the oldest row of its region for each DATA reference
   * - Cluster
     - Connects the primitive models by the crossbar routes and runs the
       graph to done, fork by fork. The merge-accumulator also gives the
       words it writes into its SPILL region, so that the unit testbench can
       check them
   * - Multi-cluster job
     - Runs the logical clusters of one job together. The eject source of a
       lane carries the whole stream of the inject destination that feeds
       it, found by walking back over PASS stops, because the ring neither
       drops, adds nor reorders tokens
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
     - Assertions on the coordinate outputs of intersect units, the dropper
       and the merge-accumulator. The stream monitors on the coordinate outputs
       of intersect units. Scanner and dropper outputs are not checked for
       order by the monitors, because a scanner passes the coordinates stored
       in memory and the dropper those of its inputs. The model checks its
       own inputs and reports SERR_ORDER where the RTL must
   * - Stops and done nest correctly, one done per stream
     - Assertions on all primitive outputs (no token after done, a stop of
       level k only where a fiber of that level is open, a done after an
       element only where that element is the stream's only token). The
       stream monitors count fibers by level and require exactly one done
   * - No token is lost or duplicated across the fabric
     - The crossbar monitor counts tokens taken at each source and delivered
       at each destination, and requires each fork branch to receive each
       token once. Across the ring, the tokens taken at the inject
       destinations and delivered at the eject sources of each lane must
       match at the end of the MTTKRP tests, in which no job is aborted.
       FIFO overflow and underflow assertions. End to end, the bit-exact
       comparison of all output arrays

Corner cases
============

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Case
     - Test
   * - Back-to-back stops from empty fibers
     - Top-level ``empty_fibers`` and ``rand``. Scanner, intersect and
       merge-accumulator unit tests
   * - An entirely zero operand
     - Top-level ``zero``, ``rowwise_zero`` and ``mttkrp_empty``
   * - A union where one input is empty for a whole level
     - Top-level ``union_empty_level``: element-wise add with B or C
       entirely zero, BF16 and INT16, with empty rows dropped and kept.
       Intersect unit test. Top-level ``ew_add`` and ``rand`` (entirely
       zero operands)
   * - A fork whose one branch stalls for thousands of cycles while the other
       drains
     - Top-level ``fork_stall`` and ``gather_stall`` (a gather fork). Crossbar
       unit test. Ring unit test (an eject stalled for 5,000 cycles while the
       other lanes stream)
   * - A fork whose ring branch stalls for thousands of cycles while its
       local branch drains
     - Top-level ``ring_fork_stall``
   * - A fork of three branches
     - Top-level ``fork_three``: inner-product jobs in which intersect 1,
       its outputs disabled, takes both outputs of scanner 2 beside
       intersect 0, and ``serr_reserved``
   * - A two-cluster job whose stream crosses the ring, beside a job on
       another cluster
     - Top-level ``ring``, ``ring_abort`` and the ``mttkrp`` tests (two
       MTTKRP jobs on lanes 0 to 2 of disjoint segments)
   * - A flush of one job's stops and links while another job's lanes
       carry tokens
     - Ring unit test
   * - Ring checks: a lane leaving the run, a route to an idle lane, an
       unrouted eject, a lane register past the last lane
     - Cluster unit test, for a cluster without neighbours in its run.
       Top-level ``ring`` for a lane whose next stop does not receive it
   * - Coordinate 0xFFFFFFFF
     - Top-level ``max_coord`` and ``rand``. Scanner, intersect and
       merge-accumulator unit tests
   * - Fibers that end at a region's edge
     - Top-level ``region_edge`` and ``rand``. Scanner unit test.
       Merge-accumulator unit test (a spill that ends at the SPILL region's
       last word, and one that wraps)
   * - A stream error whose report is still on its way to the command
       processor when the loaded job starts on the same cluster in the
       next cycle (R9-3)
     - Command processor unit test: the first job ends with STATUS_STREAM,
       the loaded one starts one cycle after the flush and ends with
       STATUS_OK
   * - A job restarted on its cluster one cycle after the flush, with no
       DMA writes to hold its end back (R11-1)
     - Command processor unit test: the DMA stand-in reports the second
       job's writes done at once, and the cluster must not be flushed while
       the job has cycles left. A guard one cycle short fails it
   * - A discard at the DMA's port in the cycle of its job's start or the
       cycle after (R11-6)
     - DMA unit test: no read of the job's fill reaches AR, the cluster
       does not run the job, and the job is idle with its writes done
   * - A discard that reaches the reorder buffer at the edge where its
       output stage takes a beat of the job with the same fields as the
       beat it holds
     - DMA unit test: in every cycle of a discard no beat of the job is
       pushed to a fill queue, and at least one discard met such a beat.
       On the RTL that read the discard inside a function, a simulator
       that wakes a continuous assignment only on its operands pushed the
       beat
   * - ``BREADY`` while write errors wait (R11-4)
     - DMA unit test: in every cycle with ``BREADY`` low a write error
       waits behind a read error reported in that cycle, and the longest
       such run is printed (``dma_bready_low_run_max``)
   * - An abort in mid-job followed at once by a new job on the same cluster
     - Top-level ``abort_kinds``: a fill read error, a write error and a
       watchdog abort, each on cluster 0 with the next normal job waiting
       for it. Top-level ``wdog``, ``axi_err``, ``serr_reserved``,
       ``gather_abort``, ``rand`` (abort chains) and ``ring_abort`` (a
       two-cluster job). ``abort_sweep``: a read error on the first beat of
       the job's fills, the last, and three between them, then a write error
       on the burst of the first beat of its write-back, the last and three
       between them, SLVERR and DECERR in turn, each on cluster 0 with the
       next job loaded and waiting for it, that job's outputs against the
       model and the error address in the faulty beat's 256-byte block.
       ``abort_wdog_fill``: a job that never finishes fills all four tiles
       with the first burst of B's root segment held, so that only its fill
       beats move, and WDOG_LIMIT is lowered to 2 once a quarter of its fill
       beats have returned. From 16 cycles after the write, the testbench
       logs every two cycles without an AXI handshake or a crossbar token,
       and the job must end within four cycles of the first of these, with
       fill bursts still to issue. The next job on
       cluster 0 is submitted after the limit is raised again, because a
       limit of 2 would end it during its first fill. Cluster
       unit test (flush and start at once, late fills dropped).
       Merge-accumulator unit test (flush during a spill and during a dense
       row, each followed in the next cycle by a new group)
   * - A coordinate array out of order in memory
     - Top-level ``rand_order``. ``closure_order``: a level stored with two
       coordinates swapped for each kernel whose output order depends on it
       (B's i and k levels and C's k level of inner-product SpMSpM, each level
       of element-wise add, B's i level of element-wise multiply, A's i level
       and B's column level of row-wise SpMSpM). Each job must end with
       STATUS_STREAM, SERR_ORDER and the unit the model names (a writer, an
       intersect unit or the merge-accumulator), with no assertion failure,
       and the next job must pass. ``closure_order_dropper`` does the same
       for C's j level of inner-product SpMSpM, which passes the dropper's
       outer input before writer 1 reports it
   * - Streams of four levels
     - Top-level ``closure_deep``: four-level tensors (BF16 and INT16, with
       stored empty fibers at every level) walked by scanners 0 to 3. Writer
       0 stores level 2 and writer 1 level 3 with the squares of its values,
       against the model and the generator's result. The dropper, the
       repeater, a reducer and an intersect unit whose outputs are all off
       take the level 2 and level 3 streams beside them, so S2 and S3 reach
       the writers, the dropper, the intersect unit, the reducer and the value
       unit. ``closure_scanner_s3``: a two-cluster job whose logical cluster 1
       runs four DENSE levels from a stream that ends its fiber with S0, so
       the level 3 scanner receives S3 and must report SERR_STOP (logical
       cluster 1, scanner 3); the next job must pass
   * - A stream without stops: one element, and two elements before the
       done
     - Unit tests, at every input. One element (``v D``) must pass, and at
       an input that needs fibers (repeater signal, dropper inner input,
       reducer, merge-accumulator) must end in SERR_STOP. Two elements
       (``a b D``) must end in SERR_STOP with no done on any output.
       Primitives: the repeater's reference and signal, the dropper's
       outer and inner inputs, each value unit operand alone and both
       together, the reducer's input and its output (``a S0 b S0 D``, with
       ``empty_zero`` set and clear). Scanner: CMP_VALUE, LOOKUP and root
       PER_TOKEN inputs. Writer: WRITE_CRD, WRITE_CRD_VAL (coordinates,
       values and both) and WRITE_DENSE, where a level of one element must
       end done with a count of one element, and of one segment entry where
       coordinates are written. Intersect unit: one coordinate
       a side in both modes, two on side 0 in a union and on side 1 in an
       intersection, and each reference input of two elements beside one
       coordinate. Merge-accumulator: both modes. Cluster: gather
       input 0, driven by the testbench, which must report SERR_STOP as the
       read streams unit and request at most the rows of its two references
   * - EMPTY references from a union at the dropper, a reducer, a repeater,
       the writers and gather input 1
     - Top-level ``closure_union_empty`` on element-wise add operands whose
       rows differ: a repeater whose reference input is C's row positions
       from the union, stored by writer 1 as dense values (EMPTY as 0), and a
       reducer that sums B's values from the inner union (EMPTY as 0), both
       against the model; the same positions on the dropper's outer input
       (SERR_RESERVED from the dropper) and on writer 0's coordinate input
       (SERR_TYPE from writer 0); then a job that must pass.
       ``closure_gather_empty``: the union's references on gather input 1 of
       a GATHER stream, against the model
   * - A normal end with reads still in flight, then a new job (R2-1)
     - Top-level ``fill_in_flight``
   * - Cluster count above the class's longest run, and URGENT_CLUSTERS
       shrinking a waiting job's class (R2-2)
     - Top-level ``desc_err``. Command processor unit test
   * - Urgent doorbell while urgent fills hold every other urgent tag and
       normal jobs saturate the DMA (R2-3)
     - Top-level ``urgent``. DMA unit test
   * - Urgent jobs against normal jobs holding all 56 normal tags, at 100
       to 400 cycles of latency with backpressure: a single doorbell,
       back-to-back doorbells, a doorbell while the previous urgent
       descriptor loads, and four doorbells 10 cycles apart while urgent
       fills hold all 52 tags they may take (R3-1 to R3-5, R4-1, R4-11)
     - Top-level ``isolation``, each doorbell against 40 cycles less the
       wait of another address on AR. DMA unit test (tag caps, four kept
       tags for two and four entry reads, urgent first on each freed tag,
       normal share of the reorder buffer, an entry read during a long
       descriptor load, four queued entry reads accepted two, two, three
       and four cycles apart under ARREADY waits of zero to three cycles,
       ``dma_entry_queue_wait0`` to ``wait3``). Command processor unit test
       (second doorbell during a load)
   * - Normal descriptor bursts and normal fills waiting for freed tags
       (R4-9)
     - DMA unit test: no two normal command reads in a row while a fill
       waits. Top-level ``wdog_desc``, at a fixed read latency of 400
       cycles with backpressure. Normal jobs with descriptors of 4,096
       entries are rung so that two whose descriptors have not been read
       always wait, beside a normal job with long fills on cluster 0, under
       WDOG_LIMIT 130,000. That job must end with STATUS_OK and outputs
       equal to the model's, a stream of its cluster must wait in some
       cycles while the normal class holds its 56 tags
       (``wdog_desc_tag_wait_cycles``), and at least one descriptor must be
       read wholly within its run (``wdog_desc_loads_within``). Then a hung
       normal job on cluster 0 beside the same load, under WDOG_LIMIT
       20,000, must end with STATUS_TIMEOUT, and the flush of its cluster
       must reach the crossbar 20,000 to 20,010 cycles after its last token
       or AXI beat (``wdog_desc_hang_flush_after_progress``). The ten
       cycles are two for the counter to see progress, four for the end,
       three for the flush to reach the clusters and one for the
       testbench, which reads the token count a cycle late. Write
       responses are not progress, and the flush after the job's last one
       is reported (``wdog_desc_hang_flush_after_last_b``). The test found
       the DMA restarting the counter on a write response, 20,409 cycles
       after the last beat, and the DMA now counts address and data beats
       only
   * - Urgent descriptors of 256 and 4,096 entries just after normal fills
       took 56 tags (R4-10)
     - DMA unit test, measured and reported
   * - Gather rows at the DMA: rows of 32, 128 and 1,024 bytes at strides
       that cross 256-byte boundaries, streams of both classes beside fills
       at 100 to 400 cycles of latency with gaps on R, a stream held at its
       16 tags, a SLVERR on one gather burst, and a discard in mid-gather
       followed at once by a new job on the cluster
     - DMA unit test: each stream's bursts, their class and the appended
       words in reference order, computed from the row addresses, the one
       error address, and no append of the ended job
   * - Write-back from many tiles at once: four clusters with two streams
       each, W always ready and W held back, a SLVERR and a DECERR on one
       job in mid-burst beside other jobs, a discard in mid-drain followed
       at once by a job on the cluster, a discard in the cycle a staged
       burst of the job gets its address, urgent bursts staged behind
       queued normal bursts. A job end in each cycle of one burst's drain,
       from its pick to past its staging, once more in the cycle of its
       last beat's write and once in the cycle its staged burst gets its
       address, while a job on another cluster holds most staging buffers
       and takes freed ones at once, followed by a new job on the ended
       job's cluster
     - DMA unit test: every written byte and every untouched byte past an
       array's end, the error addresses, one address per burst, the bursts
       of each stream in address order, the urgent addresses ahead of the
       queued normal ones, no address of the ended job after its end, and
       the burst whose address was chosen in the end cycle sent whole.
       Assertions that every staged-queue entry holds exactly one staged or
       dropped buffer, and that no burst is staged in its job's end cycle.
       Top-level ``write_bw``: SpMM at N = 512 on all four clusters at once,
       then on three beside an urgent job on its own cluster, with W held
       back and a write error in mid-burst on one job, every other output
       against the model. ``write_bw_400``: the same at 400 cycles of write
       latency (``+mem_wr_lat``). ``write_train``: SpMM at N = 512 on all
       four clusters at 400 cycles of latency, 80 to 100 value bursts a job,
       with SLVERR on the last value burst of one job, then DECERR on the
       first value burst of another. The failed job must end with
       STATUS_WRITE and the failed burst's address, and the other jobs are
       compared with the model. The most write bursts awaiting responses is
       reported (``write_train_bursts_in_flight_max``)
   * - Two arrays of one writer in one tile, the lower array's region
       full while words of the higher array wait behind its next word at
       the writer's port (*Finback-SpTA architecture*, "Write drain",
       R10-7)
     - Top-level ``drain_tile``: element-wise add with C zero, whose rows
       hold 4, 5, 6 or 7 elements each, one count a job. Writer 1's segment
       region (8 lines, one burst) and coordinate region (64 lines) share
       tile 3, its value region (64 lines) is in tile 2, and the
       coordinate array takes write stream 2 and the segment array stream
       3, so that the pick's round robin meets the coordinate stream first.
       Each job runs eight times with the coordinate array moved by 0 to
       224 bytes in memory, so that the coordinate words waiting behind a
       segment word at the writer's port fall at each 32-byte step of a
       coordinate burst. Jobs are rung four at a time, with writes at 400
       cycles of latency and AR, AW and W ready in three cycles of ten,
       under WDOG_LIMIT 20,000. Every job must end with STATUS_OK and
       outputs equal to the model's (``drain_tile_timeouts`` counts
       watchdog ends)
   * - Write errors with 50 or more bursts in flight: SLVERR on the last
       burst of a train of 64 bursts of one job with responses at 400
       cycles, and DECERR on the first burst of such a train with
       responses at 500 cycles, each beside a clean job of the other class
       (R8-1, R8-2)
     - DMA unit test: the error's job and address, exactly one error for
       each train, 50 or more bursts in flight at the last burst's address
       or at the first burst's error (``dma_write_error_last_in_flight``,
       ``dma_write_error_first_in_flight``), every later burst written and
       answered, the job's writes done only after its last response, and
       the clean job's bytes
   * - Write errors while read errors hold the error port: SLVERR on all 32
       bursts of four normal write streams, their responses back to back
       behind a first one held 600 cycles, 64 urgent bursts through the
       response address RAM between those bursts' addresses and their
       responses, and read errors on every burst of two fills of another
       job whose first wave meets the write errors, responses at 100 cycles
       (R8-3)
     - DMA unit test: each write error's address exactly once and no other,
       and at least one cycle in which a write error waited behind a read
       error (``dma_write_error_held_cycles``)
   * - Urgent write responses held while a normal job writes
     - Top-level ``write_queues``: an urgent SpMM job at N = 512 on cluster
       2 writes while every response of ``AWID`` 1 is held, so 64 urgent
       bursts wait and later urgent bursts stay staged. 500 cycles later a
       normal SpMM job on cluster 0 writes with responses after 40 cycles.
       While 64 urgent bursts wait, the normal class must send 16 or more
       addresses and 128 or more W beats. The urgent responses are let go
       once the normal class has sent 32 bursts or 8,000 cycles after its
       doorbell, an urgent address must follow a response to the full
       queue within four cycles, and both jobs are compared with the model
   * - One beat of a descriptor burst answered with an error
     - Top-level ``fetch_err_addr``: a descriptor at 0x4C3200 with SLVERR on
       beat 5 of its first burst, on beat 3 of its second burst and on beat
       0. Each job must end with STATUS_FETCH and ``err_addr`` equal to the
       address on AR of the burst that holds the beat. A clean job at the
       same descriptor address follows
   * - Record write error with three jobs running and entries read ahead
       (R4-12)
     - Command processor unit test: every cluster frees, no further entry
       read or record, each entry read runs
   * - URGENT_CLUSTERS written while jobs of both classes run, wait and
       load (R3-6, R4-14)
     - Top-level ``isolation``. Command processor unit test
   * - A finished job held by a full completion ring (R2-4)
     - Top-level ``cq_full``. Command processor unit test
   * - Subnormal products and sums (R2-5)
     - Top-level ``subnormal``. FP32 unit test and primitive unit test
       (2^-70 x 2^-70 in BF16)
   * - Reset alone, in mid-traffic, and an access in the first cycle the
       slave accepts after release
     - Top-level ``reset`` and ``reg_reset`` (jobs of both classes running,
       then a read and a doorbell offered from the release and taken at the
       fourth edge, not before). Top-level ``reg_timing`` and ``reg_irq``,
       and ``regs``, which checks the slave's readies low in the cycle after
       the synchronized release and high in the next. ``closure_resets``:
       resets of one, three and eight cycles, 60, 250 and 480 cycles after a
       doorbell, each followed by a read taken at the fourth edge and a job
       from scratch. Command processor unit test (readies low until the first
       edge after its reset, access taken at the second), common cell and
       merge-accumulator unit tests
   * - Doorbells back to back and after a short gap, and a doorbell in the
       cycle in which HEAD advances
     - Top-level ``closure_doorbells``: one entry or an entry of each class
       per doorbell, two doorbells back to back or 20 cycles apart.
       ``cover_doorbell_head``: with memory latency fixed at 100 cycles and
       no backpressure, four entries are posted behind one doorbell and
       NQ_TAIL is rewritten back to back until 400 cycles after it,
       starting from each phase of a register write's period. The four
       entries are read back to back, so a write lands in a cycle in which
       HEAD advances (``reg_doorbell_with_head``) in every round. Each
       descriptor fails its magic check, and each job must end with
       STATUS_DESCRIPTOR
   * - STATUS busy bits while a job passes from one unit to the next
     - Command processor unit test: one and then two jobs of each class,
       and a job of each class rejected by the configuration check. STATUS
       is read back to back until the records are published, and in every
       cycle from an entry read to the publication of its record the busy
       bit that a read would return must be set
   * - A SIZE write with CONTROL.enable clear while entry reads or a record
       write of the ring are in flight
     - Command processor unit test: NQ_SIZE written while four entry reads
       wait 300 cycles for their data, and once for each arrival of an
       entry from three cycles before the clear to four after it. The
       entries must load and publish their records, NQ_HEAD and NQ_TAIL
       must read 0, STATUS must go idle, and the entry of the next doorbell
       must be read at index 0 and move NQ_HEAD to 1. CQ_SIZE written so that its clear lands from one cycle
       before a record's issue to one cycle after it, and from three cycles
       before the record's write response to one cycle after it. CQ_TAIL
       must read 1 only when the record was issued after the clear, the
       record must set INT_STATUS, and the next record must go to the slot
       that CQ_TAIL names. A failed record write behind such a clear must
       report its own slot in FATAL_ADDR. An entry read in flight across
       NQ_SIZE and NQ_BASE writes and answered with SLVERR must report its
       own address in ``err_addr``
   * - A descriptor read error on a beat after the first of its burst
     - Command processor unit test: SLVERR on beat 5 of the first burst of
       a descriptor at 0x4C3200, on beat 2 of the second burst of one at
       0x4C3460, whose first burst is five beats long, and on the second
       beat of a one-burst descriptor at 0x4C3760. Each record must give
       STATUS_FETCH with the burst's address in ``err_addr``
   * - Every descriptor check, fetch error, data read and write error and
       summary write error
     - Top-level ``desc_err`` and ``axi_err``. ``desc_err`` reaches check 13
       with a dense row of 0 and of 1,025 columns, a SPILL location in an
       input region and a SPILL region of size 0, check 14 with a lane that
       leaves a one-cluster job as the last entry, and check 15 with a
       scanner array in the SPILL region. ``gather_desc`` reaches check 10
       with each of its gather cases. The cluster unit test covers check
       15 in each scanner mode and behind check 14. ``closure_faults`` makes
       the magic, length, entry-count, zero-cluster and long-run checks in
       both classes, ends a hung job of each class by the watchdog
       (STATUS_TIMEOUT) with the next job of the class on the same cluster,
       and gives an urgent writer one element less than its count
       (STATUS_OVERFLOW)
   * - Write stream placements that break the write drain's rules
       (checks 16 to 19, *Finback-SpTA interface*, "Configuration checks")
     - Top-level ``cfg_wr_region`` (writer 1's value stream drains the
       region of its coordinates, check 16), ``cfg_wr_two_streams`` (a
       second enabled stream on writer 1's values, 17),
       ``cfg_wr_shared_region`` (writer 1's coordinates placed in its value
       region, their stream moved with them, 18) and ``cfg_wr_no_drain``
       (writer 1's value capacity one element past its region, with its
       stream off, 19), ``cfg_wr_disabled_writer`` (writer 0 disabled with
       its two streams left on, 16 on stream 0) and ``cfg_wr_writer_mode``
       (stream 5 on the value array of writer 0, which is in WRITE_CRD mode,
       at that array's location in an OUTPUT region, 16 on stream 5), each
       on an inner-product job. The model must predict the code, and the
       job must end with STATUS_DESCRIPTOR and that code in ``err_info``.
       The last two also check ``err_unit`` (the write streams of logical
       cluster 0) and the stream in ``err_info``. No write burst may fall
       in its output arrays or its summary, and a clean job behind it on
       the same cluster must pass
   * - Streams without stops (*Finback-SpTA interface*, "Tokens")
     - Top-level ``stopfree_scalar``: two LOOKUP roots read val[0] of B and
       of C, the value unit multiplies them, and writer 1 stores the one
       product as a dense value. The job must end with STATUS_OK and the
       model's value. ``stopfree_two``: the same roots, with different
       values, feed both coordinate and reference inputs of a union, so
       each reference output holds two elements and no stop (``b EMPTY D``
       and ``EMPTY c D``). The value unit that takes them must report
       SERR_STOP (STATUS_STREAM, ``err_unit`` 11 of logical cluster 0).
       The stream monitors on the crossbar accept a done after the values
       of a stream without stops
   * - A configuration walk cut by a clear, a reset or a flush, and two
       faulty descriptors back to back on one cluster
     - Cluster unit test: no finding before the walk ends, a second load
       whose own fault is reported after a clear in mid-walk, a clean load
       that passes at once after a reset and after a flush in mid-walk,
       and a walk that a flush leaves running. Command processor unit test:
       no start before the walk ends, and each of two back-to-back
       descriptors reports its own unit and ``err_info``
   * - Stream tables copied into the DMA at job start (*Finback-SpTA
       architecture*, "Stream tables")
     - Cluster unit test: each start sends exactly 16 entries on the table
       port, in index order, for a first job and for a job started in the
       cycle after a flush in mid-job, and the copied tables match the
       loaded configuration. DMA unit test: the clusters' table ports
       are driven by the cluster's own copy logic, a job discarded with its
       start or one cycle later loads no stream and reads nothing, a job
       discarded after six entries stops copying and is idle, entry s loads
       five cycles after the start at the port (``dma_table_last_load``),
       the writes of a job without write streams are done 22 cycles after it
       (``dma_writes_done_after_start``), and a
       job started one cycle after an end is not done before its writer's
       count is final. Assertions in the DMA hold that an entry loads only
       while its cluster copies, into a stream that is not active
   * - Findings whose items are walked out of the order of *Finback-SpTA
       interface*, "Check findings", and items checked at the first and the
       last step
     - Cluster unit test: overlaps in tile 1 (0, 1) and tile 0 (6, 7) give
       tile 0, a reducer and a writer with reserved values give the
       writer, and a GATHER region at step 2 whose stream and scanner come
       later passes, then fails alone as not filled, not read and as an
       unread gather input. A fault at step 0 and one at step 39 each show
       nothing in cycle W + 41 and the finding in cycle W + 42
   * - Write stream placements that break the write drain's rules
       (R12-2, checks 16 to 19)
     - Cluster unit test, on the inner-product mapping: streams from another
       array's OUTPUT region, one and two at once (16), and from an INPUT
       region (9 ahead of 16), streams on arrays that a WRITE_CRD or
       WRITE_DENSE writer does not write, or of a disabled writer, each at
       the array's location (16), the disabled writer's streams off (pass),
       a second and a
       third stream on one array (17, with the lowest stream that names
       it), two used arrays in one region, of one writer and of both (18,
       lowest tile first), an unused array of a WRITE_DENSE writer in a used
       array's region (passes), a shared region of size 0 (12 ahead of 18),
       and wide and narrow values that can outgrow their region with their
       stream off (19), passing when the capacity fits or a stream drains
       them. Codes 14, 16 and 17 win over the later codes beside them, an
       undrained array in a region under 8 lines gives 12, and a finding of
       code 19 at step 7 is final in cycle W + 42. The gathered SpMM and
       SDDMM mappings, whose arrays fit their regions, pass without
       streams. Top-level ``cfg_wr_region``, ``cfg_wr_two_streams``,
       ``cfg_wr_shared_region``, ``cfg_wr_no_drain``,
       ``cfg_wr_disabled_writer`` and ``cfg_wr_writer_mode``: a legal job of
       each kernel with one rule broken in one logical cluster must be
       rejected with STATUS_DESCRIPTOR and the model's code, unit and
       ``err_info``, and a clean job behind it on the same cluster must
       pass
   * - Bitvector units out of range (check 20)
     - Cluster unit test: a BITVECTOR and a BV_VALUE scanner and a writer
       with ``mask`` set pass at DIM 1, 64, 70, 4,096 or 65,536 and fail at
       DIM 0 and 65,537 (case 0), and a ``mask`` writer in WRITE_DENSE fails with
       case 1, or case 0 when its DIM is also 0. Disabled units pass. Check
       15 wins for a mask or value array outside an INPUT region, check 12
       for a mask array outside an OUTPUT region and check 11 for a reserved
       root mode. A scanner is reported ahead of a writer although the walk
       takes the writers first. A write to writer register 7 is accepted,
       and one to register 8 gives check 1
   * - Bitvector fibers: an empty fiber, a fiber whose only set bit is bit
       63 of its last word, an all-ones fiber
     - Top-level ``bv_ewise_mul`` and ``bv_corner``. Scanner unit test
   * - Bitvector DIM of 1, 64, 65 and 65,536
     - Top-level ``bv_ewise_mul`` and ``bv_corner`` (65,536 also in
       ``bv_ewise_add``). Scanner unit test
   * - A mask array that ends at its region's last word
     - Top-level ``bv_ewise_mul`` and ``bv_corner``, which check that the
       region ends with the array. Scanner unit test
   * - An abort in mid-fiber of a bitvector level followed at once by a new
       job on the cluster
     - Top-level ``bv_corner`` (a write error). Scanner unit test (a flush
       in mid-fiber followed by a CMP_VALUE scan)
   * - Configuration checks of descriptors loaded back to back, and a
       reset or an abort during a check
     - Top-level ``closure_cfg_pairs``: four descriptors, rung with one
       doorbell onto the one normal cluster, fail checks 4, 12, 3 and 8 in
       turn; each record's ``err_info`` must carry its own code (the model's),
       and a clean job behind them must pass. ``closure_cfg_interrupt``: a
       descriptor of 4,096 entries whose last entry fails check 4. A first
       run measures the cycles from its last descriptor beat to its record
       write (``closure_check_desc_to_record``); then a reset, and in other
       rounds the watchdog end of the job running on the cluster (WDOG_LIMIT
       written to 1 and back), land 2, 8 and 32 cycles before that record
       write, so inside the check whatever its latency. The faulty job must
       be rejected with its code or leave no record after the reset, and the
       clean job that follows at once on the cluster must pass
   * - The watchdog under sustained urgent load
       (*Finback-SpTA architecture*, "Watchdog limit")
     - Top-level ``closure_wdog_load``, at a fixed read latency of 400 cycles
       with backpressure. Three urgent jobs of 4,096 entries with four long
       fill streams each run back to back on cluster 3 beside a normal job
       with long fills that waits for tags, under WDOG_LIMIT 130,000, above
       the architecture's bound on the longest legal stall. The normal job
       must end with STATUS_OK. Then a hung normal job beside the same load,
       under WDOG_LIMIT 20,000, must end with STATUS_TIMEOUT after at least
       the limit, and its record must arrive within the limit, four cycles,
       the 1,063 cycles of the reorder-buffer term and 3,000 cycles for the
       record's writes and polling after its last AXI beat
   * - An EMPTY token on an intersect unit's coordinate input
       (SERR_RESERVED)
     - Top-level ``serr_reserved``: intersect 0 in union mode, whose
       reference outputs (positions from scanners 2 and 3) feed the
       coordinate inputs of intersect 1. The record must give STATUS_STREAM,
       intersect 1 and code 1, and the next job on the cluster must pass
   * - Record write error (fatal)
     - Top-level ``reg_irq``. Command processor unit test
   * - Two arrays of one writer in one tile, the lower array's region full
       while a burst of the higher array drains (*Finback-SpTA
       architecture*, "Write drain")
     - Cluster unit test, 32 jobs of writer 0 with its segment array in an
       output region of eight lines and its coordinate array in a second
       region of tile 0. A drain stand-in picks bursts on the writer's
       reported count, takes coordinate bursts first and holds each segment
       burst until its region has been full for 16 cycles. The jobs cover
       every word offset of the coordinates against their burst boundaries,
       and each must finish with both arrays exact. In every cycle the
       reported count of each array must stay within the words that the
       tile has granted to the writer for it. The cluster's assertion
       ``drain_pop_has_word`` (a pop at the head of a tile's drain queue
       finds a word in its region) runs in this test and every top-level
       test
   * - A writer array's count of an ended job still on its way when the
       next job starts in E + 1 with a write stream on the same array
       (*Finback-SpTA architecture*, "Write drain")
     - DMA unit test, three passes on cluster 0: the old job's array
       counted to 0 (final, the new array a single 32-bit segment), 64 and
       100 elements with no stream draining it, and the new job started one
       cycle after the old job's discard at the ports. The new job's writer
       appends nothing for 60 cycles. The old final count must meet the new
       start in the DMA's input register, and the new stream must hold no
       array size, final flag or ready burst and pick nothing until its
       writer appends. Its writes must not be done before its count is
       final, and the array must be exact
   * - Faults, results and jobs that the random regression draws only by
       chance: a ring check, an unrouted input, fetch errors, SLVERR and
       DECERR on a summary write, DECERR on a gathered row, FP32 results at
       the smallest normal and row-wise jobs of the urgent class
     - Top-level ``cover_faults``: lane 0 in PASS mode in a one-cluster job
       (check 14, the model's code), reducer 1 enabled with its input
       unrouted (check 4), SLVERR on the second beat of an urgent
       descriptor and DECERR on an urgent ring entry read (STATUS_FETCH, an
       urgent record, the error address in the failed beat's burst),
       SLVERR on the summary beat (STATUS_WRITE with the summary's address),
       DECERR on the second beat of a normal descriptor (STATUS_FETCH) and
       on the summary beat (STATUS_WRITE), then a clean job.
       ``cover_urgent_rowwise``: two row-wise SpMSpM jobs of the urgent
       class and one normal job beside them, against the model. ``cover_gather_decerr``: DECERR on the middle row
       of the second gathered operand of an SDDMM job (STATUS_READ with the
       row's address), and a gathered job behind it on the same cluster.
       ``cover_smallest_normal``: BF16 inner products 2^-63 x 2^-63, 1 x
       -2^-126 and two subnormal products 2^-64 x 2^-63 whose sum carries
       into the normal range, each written as exactly 0x00800000 or
       0x80800000
   * - An empty level-3 fiber that opens a later level-0 element's
       subtree, so that S2 is followed by S0
     - Top-level ``cover_deep_lead``: the ``closure_deep`` graph on
       four-level tensors (BF16 and INT16) in which every level-0 element
       after the first leads down its first children to an empty level-3
       fiber. The model's stream at scanner 3's coordinate output must hold
       S2 then S0, and the outputs must match the model
   * - Urgent reads holding all 56 tags of their class
     - Top-level ``cover_urgent_cap``: an urgent job's fills at 400 cycles
       plus 3,000 of slow data take the 52 tags that urgent data reads may
       hold, then four urgent ring entries behind one doorbell take the four
       tags kept for entry reads. The urgent reads in flight, counted at
       the AXI port from AR to the last R beat, must reach exactly 56
       (``cover_urgent_reads_max``), and all five jobs must match the model
   * - Every tile client on one tile
     - Top-level ``cover_tile_crowd``: row-wise SpMSpM with B's row and
       column coordinates, C's coordinates and values, three of the five written
       arrays and the SPILL region in tile 0, scanner 3 walking C's rows
       beside scanner 2, and writer 0 storing scanner 3's coordinates, so
       that the four scanners, both writers, the merge-accumulator, the
       fill and the drain all use tile 0. Run at 100 cycles of latency
       without backpressure, then at 100 to 400 with it, against the model.
       ``cover_tile_nine``: a graph built to keep all nine clients of tile
       0 busy at once. Scanner 0 reads one fiber of 1,200 coordinates that
       writer 0 stores, scanners 1 and 2 walk 800 stored rows of B (every
       fourth holding three columns) into one merge group that spills,
       writer 1 stores B's row coordinates from scanner 1 with as many of
       C's values from scanner 3 (``+nine_fed``), and 1,200 coordinates
       that no scanner reads fill tile 0 after 3,000 cycles of extra read
       latency. The writers' arrays are checked against the model, at 100
       cycles of latency without backpressure, then at 100 to 400 with it
   * - Where requests meet, as tabled in the interface
     - Command processor unit test (W1C against a set, doorbell against a
       head advance, ring registers while enabled, URGENT_CLUSTERS changes,
       full completion ring). Top-level ``regs``, ``multi``, ``reg_irq`` (W1C
       and a hardware set in the same cycle) and ``reg_timing`` (read and
       write of one register together). DMA unit test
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

``rowwise_bf16`` and ``rowwise_int`` run row-wise SpMSpM in BF16 and INT16
at densities from 0.05 % to 30 %, with skewed rows and rows given 9 to 100
nonzeros, so that some output rows sum more than 8 and more than 64 partial
fibers and the merge spills. ``rowwise_zero`` runs it with B, C or both
entirely zero. ``spmm_64``, ``spmm_128`` and ``spmm_512`` run SpMM in the
row-wise form with C in the level buffer (K of 128, 64 and 16), including a
row of B with every k. ``model_rowwise``, ``model_rowwise_int`` and
``model_spmm`` run the same inputs through the model alone and compare it
with SciPy. ``rowwise_overflow`` runs the BF16 row-wise inputs with a SPILL
region of one line, so that the four jobs whose spills pass its room end
with STATUS_OVERFLOW from the merge-accumulator and the other two end
normally.

Multi-cluster jobs and fused MTTKRP
===================================

The MTTKRP tests run the mapping of *Finback-SpTA architecture*, section
"Fused MTTKRP", on two clusters. The generator draws B as a three-level
tensor and C and D as dense BF16 or INT16 matrices, and writes NumPy's
float64 (or int64) result of ``einsum("ikl,kj,lj->ij")`` for every stored i
and every j. Outputs are compared with the model bit for bit, and INT32
values with the low 32 bits of NumPy's result. For FP32 values the error
bound counts n = N + R, where N is the number of products B(i, k, l) x
C(k, j) x D(l, j) of the value and R the number of its rows of logical
cluster 0 that hold a product, because the FP32 x BF16 product of logical
cluster 1 is rounded once for each such row. The magnitude sum is that of
the N products. With n = N alone the bound does not hold for the mapping's
arithmetic: B values -0.4921875 and 2.6875 against D values
0.005889892578125 and 1.578125, times C value -0.9453125, give an FP32
result 1.94 times that bound away from the exact one.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``mttkrp_bf16``, ``mttkrp_int``, ``mttkrp_seed2``
     - Four jobs each (``mttkrp_seed2`` draws the BF16 jobs again on seed 2), of 6 to 24 rows of i, K of 6 to 16, L of 12 to 24 and
       J of 8 to 64, at densities of 1 % to 30 % of B, with skewed fibers and
       with stored empty i and k fibers. Normal jobs run on clusters 0 and 1
       and urgent ones on clusters 2 and 3, so two jobs use lanes 0 to 2 at
       once on disjoint segments
   * - ``mttkrp_sparse``, ``mttkrp_dense``
     - B at 0.01 % and 0.1 % (7 to 11 nonzeros in up to 73,728 positions),
       and at 25 % and 40 %
   * - ``mttkrp_empty``
     - An entirely empty B, without stored fibers, with every i and k
       stored and empty, and with every i stored and empty
   * - ``mttkrp_model``, ``mttkrp_model_int``
     - The model alone against NumPy, on the inputs of ``mttkrp_bf16`` and
       ``mttkrp_int``
   * - ``ring_abort``
     - Three rounds. A two-cluster MTTKRP job runs on clusters 0 and 1 and
       an inner-product job on cluster 2, with a second two-cluster job
       loaded behind the first. The first job ends in mid-run by an error
       response to its first write of A's values, by a DECERR on C's fill
       that arrives 2,500 cycles late, or by the watchdog (WDOG_LIMIT 4,000)
       while C's fill is held for 15,000 cycles. CLUSTER_STATUS is polled
       throughout: the neighbour must run on cluster 2 beside the aborted
       job, and cluster 0 must pass from the aborted job to the next one
       within 32 cycles (``ring_abort<r>_restart_cycles``, the polling
       interval included). The next job and the neighbour are compared
       with the model
   * - ``ring_fork_stall``
     - One MTTKRP job of 360 stored rows of i, with writer 0's output
       regions at eight lines and all writes held for 16,000 cycles. Writer
       0's coordinate region fills, lane 2 stalls back to scanner 0, and its
       other output drains the references already delivered. The test
       requires a stall of 4,000 cycles or more on the inject destination
       (``ring_fork_stall_wait_cycles``), tokens moved by the cluster
       meanwhile (``ring_fork_stall_other_tokens``), no watchdog end, as
       many tokens out of each lane as into it, and outputs equal to the
       model

Gathered SpMM and SDDMM
=======================

In the gathered forms the dense operands stay in memory and GATHER read
streams fetch their rows into GATHER regions (*Finback-SpTA architecture*,
sections "SpMM", "SDDMM" and "Gather streams"). The generator draws only the
rows that the sparse operand references, and the testbench stores them at
address + row x stride, with a byte pattern in the padding after each row.
Unless a test sets it, a GATHER region holds four rows and one line, and at
least 33 lines, so that rows wrap at the region's end. For every job the
testbench follows the row reads on AR (a burst that starts at address + r x
stride) and compares them, in order, with the row addresses of the model's
gather front end. A job that ends with STATUS_OK must have read exactly those
rows, once each and in reference order.

For SDDMM each output value is compared with SciPy with n = K + 1, counting
the K products and the multiply by the mask value, and with the sum of the
magnitudes of the products m x a_k x b_k.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``gather_spmm_64``
     - Gathered SpMM, N = 64, K = 4,096 (and one job of K = 512): BF16 at
       0.3 % density with skewed rows and a row of 300 nonzeros, INT16 at
       0.1 %, BF16 at 0.02 % with empty rows kept, BF16 at 10 %. All jobs
       submitted together, read latency 100 to 400 cycles with backpressure
   * - ``gather_spmm_128``
     - N = 128, K of 2,048 and 1,024, BF16 and INT16, a row of 90 nonzeros
   * - ``gather_spmm_512``
     - N = 512, BF16 with K = 4,096 and INT16 with K = 8,192
   * - ``gather_sddmm_32``, ``_64``, ``_128``, ``_512``
     - Gathered SDDMM with K = 32, 64, 128 and 512, BF16 and INT16, mask rows
       stored with no nonzeros. ``gather_sddmm_64`` adds two entirely zero
       masks, one with its rows stored and one without
   * - ``gather_stall``
     - Gathered SpMM of 40 rows of X at N = 64 with a GATHER region of two
       rows and one line and output regions of 8 lines. From a quarter of
       the rows read, the write channel is held for 15,000 cycles. The
       output region and the class's 16 staging buffers first take up to
       about 17 rows of X (FP32), so the job must have more rows than that
       left. The merge and scanner 2 then stall while gather rows land until
       the region is full. The test reports the rows taken during the hold.
       The job must end exact, the fork at scanner 1 must have waited over
       3,000 cycles and the gather input over 1,000
   * - ``gather_abort``
     - With one normal cluster: a gathered SpMM whose middle row is answered
       9,000 cycles late ends by the watchdog (limit 3,000), and a gathered
       SDDMM gets SLVERR on the middle row of its second gather stream. Each
       is followed at once by a gathered job on the same cluster, which must
       be exact
   * - ``gather_err``
     - DECERR on a SpMM row and SLVERR on an SDDMM row (STATUS_READ, with
       ``err_addr`` the row's first burst), and DECERR on the last beat of a
       row that crosses a 256-byte boundary, at a stride one beat above the
       row length (``err_addr`` the row's second burst). A stream length one
       beat short of the largest referenced row, on gather input 0 of SpMM, on gather input
       1 of SDDMM and on logical cluster 1 of a two-cluster job: STATUS_STREAM
       with ``err_unit`` 21 of the right logical cluster and code 3. Then a
       job that must be exact
   * - ``gather_desc``
     - Check 10: a GATHER stream into an INPUT region, row length 0, not a
       multiple of 32 and above the region, a stride not a multiple of 32, an
       array past 2^48, two streams on one source and region, a routed gather
       input no stream reads, a stream whose gather input is unrouted, a
       stream turned off, a region no GATHER scanner reads, a GATHER scanner
       with a root mode, a row that differs from the stream's, a GATHER
       scanner whose references come from another source than its stream's
       gather input, two GATHER scanners on one region. The model must give
       check 10 for each. Then a job that must be exact. ``desc_err`` adds a
       GATHER region that no stream fills
   * - ``gather_union``
     - The reference output of a union feeds a GATHER scanner and gather
       input 0, so EMPTY references reach the gather input. Checked against
       the model only
   * - ``gather_urgent``
     - Three normal gathered SDDMM jobs with GATHER regions of 480 lines,
       then an urgent gathered job once 40 reads are in flight. Its entry
       read must appear on AR within 40 cycles of the doorbell, and all jobs
       must be exact
   * - ``gather_measure``
     - Gathered SpMM alone at a fixed read latency of 400 cycles with
       backpressure, N = 64 and N = 512, then gathered SDDMM at K = 64
       (48 x 64 mask) and K = 32 (48 x 128 mask), both at 10 % density.
       Prints the rates below
   * - ``gather_mask_rows``
     - As ``gather_measure``, gathered SDDMM at K = 32 with exactly four,
       five and eight nonzeros in every mask row, 600 row pairs each
   * - ``model_gather_spmm``, ``model_gather_sddmm``
     - The model alone against SciPy on the inputs of ``gather_spmm_512``
       and ``gather_sddmm_64``

Bitvector levels
================

The bitvector tests run their kernels from memory to memory and compare the
mask, segment and value arrays, the summary and the record with the model,
which builds masks by the layout of *Finback-SpTA interface*, "Bitvector
level". Each kernel maps as in *Finback-SpTA architecture*, "Kernel
mappings", with the mode of the mask level's scanner, or writer 1's ``mask``
bit, and the DIM register as the only change. The generator stores a mask
level in place of the level's coordinate array, from the same SciPy matrix,
so the results are also compared with SciPy within the bound of the other
kernel tests, and a written mask is decoded for that comparison. Input
regions are sized exactly, so an input mask array of a whole number of lines
ends at the last word of its region. A mask array of more than half a tile
gets a tile of its own. The summary count of a mask array must be 2 x W for
each fiber written.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``bv_ewise_mul``
     - Element-wise multiply of A, inner level in bitvector (BV_VALUE), by B
       compressed, BF16 and INT16, at DIM 1, 64, 65, 200, 4,096 and 65,536,
       with empty fibers, fibers whose only set bit is bit 63 of their last
       word, and all-ones fibers. B holds about 60 % of A's nonzeros, so that
       the intersection is not empty at wide DIM
   * - ``bv_ewise_add``
     - Element-wise add of two compressed operands written as bitvector
       (``mask`` with WRITE_CRD_VAL): DIM 256 with 8 rows, 1,000 rows at
       DIM 4,096 so that the mask array outgrows its region, and one row at
       DIM 65,536 with one nonzero. Memory past each array must be
       untouched
   * - ``bv_spmspm``
     - Inner-product SpMSpM with the inner level of B in bitvector, at 1 %
       and 30 % density, K from 200 to 1,500. The level's scanner runs in
       BV_VALUE, because the mapping takes B's values from that scanner's
       output 1 and has no scanner left for a LOOKUP of BITVECTOR's
       positions
   * - ``bv_sddmm``
     - Gathered SDDMM with the mask's j level in bitvector (BV_VALUE), J of
       40, 64 and 130, mask rows with no set bits included
   * - ``bv_corner``
     - Round trips of a bitvector level in BITVECTOR and in BV_VALUE:
       scanner 0 walks B's rows, the mask level's scanner feeds writer 1
       with ``mask`` set and the same DIM, and the written mask, segments
       and values must equal the input. DIM 1, 64, 65, 130 and 65,536, with
       an empty fiber, an all-ones fiber, and a fiber whose only set bit is
       the last coordinate (bit 63 of its last word at DIM 64 and 65,536).
       Then a write error on the mask array's first burst at DIM 65,536,
       which aborts the job while its scanner is inside a fiber, with the
       next round trip waiting for the same cluster (STATUS_WRITE, then
       STATUS_OK)
   * - ``bv_errors``
     - Round trips at DIM 200 in BITVECTOR, each changed for one error. A
       segment pair above the mask's set bits and a set bit at or above
       DIM (STATUS_STREAM, the scanner, SERR_REGION). A segment pair below
       the mask's set bits, which must end exact with the lowest bits only.
       A coordinate at or above DIM into a writer with ``mask`` set (writer
       DIM 100, STATUS_STREAM, the writer, SERR_REGION), and a CRD_CAP one
       word short (STATUS_OVERFLOW, the writer). Check 20 for a scanner and
       a writer at DIM 0 and 65,537 (case 0), for ``mask`` with WRITE_DENSE
       (case 1, or case 0 at DIM 0), and for a scanner and a writer both at
       DIM 0 (the scanner is reported). Check 15 for a BITVECTOR scanner at
       DIM 0 whose mask array is in an OUTPUT region. The record's code,
       unit and case are checked. Each is followed by a round trip that
       must be exact

The scanner's unit test runs BITVECTOR and BV_VALUE at DIM 1, 63, 64, 65,
200, 512, 4,096 and 65,536, against its model, with references in and out of
order, EMPTY references and stops, root modes ONCE and PER_TOKEN, and a mask
that ends at the region's last word. Its model computes the expected
streams from the testbench's mask and segment arrays. Directed cases cover
an empty fiber, fibers whose only set bit is bit 63 of their last word,
all-ones fibers, a reference repeated where a fiber is one word, segment
pairs below the mask's set bits, and fibers whose words run past the
region or the tile while their set bits lie inside. The errors are a
segment pair above the mask's set bits, a set bit at or above DIM, a
needed word past the region and a fiber base past the tile, each
SERR_REGION. A flush in mid-fiber is followed at once by a CMP_VALUE scan.
The test's last case resets the block after a fiber that ended before its
word's last set bit, and then runs a BITVECTOR job with no flush between
(``bitvector_first_after_reset``), so that the bits left in the scanner's
mask register must be dropped by the reset alone.
Its writer writes masks of the same shapes with ``mask`` set, with fibers
that skip words, empty fibers and fibers that end in their last word, and
checks the words appended and the reported count after each grant. The
test's first case is a mask job, so that the writer meets its input FIFOs'
slots before any token has been written to them.

Registers and interrupts
========================

These top-level tests take the register table, the field table and the
slave's timing from *Finback-SpTA interface* and check them at the ports.
The expected values are typed into the testbench from those tables. A C
function built into the testbench through DPI-C includes the software
register header and compares its offsets, reset values, field masks and
memory layouts with the same values.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``reg_map``
     - The software header. Reset value of every register. Every register
       written with ones, zeros, alternating and random patterns, and read
       back through its access type (RO, RW, W1C) and reserved bits. SLVERR
       with read data 0 on every unmapped word offset below 0x100 and on
       sampled higher addresses, with no effect of the writes. Address bits
       [1:0] and the strobes ignored. Ring sizes clamped at 16, HEAD and TAIL
       modulo the size and cleared by a SIZE write, the busy flags of STATUS,
       and BASE and SIZE writes ignored while CONTROL.enable is set
   * - ``reg_timing``
     - A read and a write offered from the rise of ``rst_ni``, both taken at
       the fourth edge, the second after the synchronized release. Address
       and data in either order, write response valid from the later handshake, held
       responses, a second read or write held until the first response is
       taken, a read and a write of one register together. CYCLES advances by
       the edges between two reads
   * - ``reg_size_field``
     - SIZE writes with bits above [4:0] set, which must not change the size
   * - ``reg_read_latency``
     - Read data valid from the first edge after the address handshake
   * - ``reg_irq``
     - Each INT_STATUS cause alone and together, from jobs without entries
       and rejected descriptors of both classes. ``irq_o`` against all 16
       INT_ENABLE values, one cycle after each write, and after each W1C. A
       W1C landing from zero to six edges after a record's write response,
       so that one lands in the cycle of the hardware set. A record write
       error: STATUS.fatal, INT_STATUS.fatal set again after a W1C,
       FATAL_ADDR, CQ_TAIL held, no entry read and no write until reset, then
       reset and two jobs checked against the model
   * - ``status_busy``
     - STATUS read every second cycle, from the doorbell until 40 cycles
       after the last record's write response, for one and for two jobs
       without entries of each class, a job of each class rejected at the
       check (an entry for logical cluster 1 of a one-cluster job), a
       normal job rejected by a configuration check, and a small job of
       each class together. Each group runs twice, the reads one cycle
       apart. A read whose address handshake is at edge A must show a
       class busy when every cycle from A - 2 to A + 2 lies after one of
       the class's entry reads on AR and not after the write response of
       as many of its records. STATUS reads 0 once the records are taken
   * - ``ring_size``
     - NQ_SIZE written with CONTROL.enable clear while the four entry reads
       of a doorbell are held, and written zero to four cycles after the R
       beat of the first of them. HEAD and TAIL must read 0 from the write
       on, the four jobs must publish their records, normal busy must be
       clear afterwards, and after enable is set again a doorbell of two
       entries must read entries 0 and 1 alone and leave HEAD at 2. CQ_SIZE
       written with enable clear three to zero cycles before the write
       response of a held record. CQ_HEAD and CQ_TAIL must read 0 after the
       write, the record must lie in its slot of the old ring, and the next
       record must go to slot 0 and leave CQ_TAIL at 1. Each case starts
       from reset with both indices at 2
   * - ``reg_reset``
     - Reset with normal and urgent jobs running and reads in flight. Every
       ready and valid output low in reset and until the synchronized
       release, the master's RREADY and BREADY high in the cycle after it.
       A read and a doorbell in the first cycle, every register at its reset
       value, no master transfer until the rings are enabled again, then jobs
       of both classes checked against the model

Cover points
============

Cover points are covergroups with plain crosses and named cover properties in
seven collectors. ``fb_cov`` and ``fb_ring_cov`` are instantiated in the
testbench as ``u_cov`` and ``u_ring_cov`` and sample what the testbench draws
and the records it reads. ``fb_axi_cov`` is bound into the memory model, and
``fb_xbar_cov``, ``fb_ring_xbar_cov`` and ``fb_gather_xbar_cov`` into the
crossbar of each cluster, where they see only the ports that the monitors use.
``fb_gather_row_cov`` samples the row reads that the testbench sees on AR.
Coverage is read from the coverage data of a Verilator run, by covergroup, coverpoint and bin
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
       gathered row read, data write and summary write. SLVERR and DECERR on
       R and on B. Each drawn descriptor error, writer overflow, watchdog
       hang and held fill
     - ``u_cov.cg_inject``, ``cg_axi_error``, ``u_cov.cg_fault``
   * - Aborts
     - A watchdog abort (a hang or a held fill), a read error and a write
       error, each followed by a job of the same class on the same cluster
       that ends with STATUS_OK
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
   * - Ring
     - A ring inject destination held with ready low for more than 1,000
       cycles while other destinations of its cluster move tokens
     - ``cg_ring_stall`` in ``fb_ring_xbar_cov``
   * - Multi-cluster jobs
     - A job of two or more clusters ended by the watchdog, a read error and
       a write error, each followed at once by a job on the same clusters
       that ends with STATUS_OK. MTTKRP jobs of each value type in each
       class, with an empty B, few and many nonzeros
     - ``u_ring_cov.cg_ring_abort``, ``u_ring_cov.cg_mttkrp``
   * - Tiles
     - A segment, coordinate and value array whose last element is the last
       entry of its region
     - ``u_cov.cg_region_edge``
   * - Gather
     - A gather row inside its region, one that ends at the region's last
       line and one that wraps to its first. Each control code at each gather
       input, EMPTY references included. A gather input held with ready low
       for 1 to 15, 16 to 999, and 1,000 or more cycles (the last only
       while its region is full, because tags free within a round trip)
     - ``u_gather_row_cov.cg_gather_row``, ``cg_gather_token`` and
       ``cg_gather_wait`` in ``fb_gather_xbar_cov``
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
   * - Bitvector levels
     - Mask words with 0, 1, 2 to 63 and 64 set bits, each in a scanned
       and in a written level. DIM of 1, 2 to 64, 65 to 4,096 and 4,097 to
       65,536, and each of the units that take one (a BITVECTOR scanner, a
       BV_VALUE scanner, a writer with ``mask`` set). A scanned word is
       counted from the input mask of a job that ended with STATUS_OK, a
       written one from the model's words of that job. Each bitvector error: fewer set bits than the segment pair,
       a set bit at or above DIM, more set bits than the segment pair, a
       writer coordinate at or above DIM, a mask past CRD_CAP, and each
       case of check 20
     - ``u_cov.cg_bv_word``, ``u_cov.cg_bv_dim``, ``u_cov.cg_bv_error``

Cover points inside the block are bound to the units' ports by
``dv/tb/fb_cov_bind.sv``. They count any instance of the unit.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Unit
     - Points
     - Covergroup or property
   * - FIFO
     - A push refused because the FIFO holds all its entries
     - ``fifo_full`` in ``fb_fifo_cov``
   * - Crossbar
     - A destination register holding a token that its input does not take
     - ``xbar_stage_full`` in ``fb_xbar_cov``
   * - Tile arbiter
     - Each of the nine clients granted while another client requests. A
       client granted after waiting 1, 2 to 4, 5 to 7 and 8 cycles, the last
       being the longest wait of the round robin
     - ``cg_tile_grant``, ``cg_tile_wait`` in ``fb_tile_arb_cov``
   * - DMA tags
     - One stream with 16 bursts between allocation and their last beat, and
       each class with 56, as lower bounds on the tags they hold
     - ``cg_tag_cap`` in ``fb_dma_tags_cov``
   * - Reorder buffer
     - An R beat held off by the reorder buffer
     - ``rob_holds_r`` in ``fb_dma_rob_cov``
   * - Write staging
     - A write burst offered while both staging buffers are taken
     - ``write_buffers_full`` in ``fb_dma_stage_cov``
   * - Registers
     - A W1C of INT_STATUS in the cycle of a hardware set, a TAIL write in
       the cycle HEAD advances, and a read and a write in one cycle
     - ``reg_w1c_with_set``, ``reg_doorbell_with_head``,
       ``reg_read_with_write`` in ``fb_regs_cov``

Bins are excluded in ``dv/cov/waivers.txt`` only where the block's ports
cannot reach them:

* the ``reserved`` bin of ``cg_token_in`` (control code 3 at a primitive
  input). No primitive output, fill or ring stop produces code 3, so only the
  unit tests of the intersect unit, the scanner, the other primitives and
  the merge-accumulator drive it. At the top level, ``serr_reserved`` and
  ``closure_union_empty`` reach SERR_RESERVED through its other cause, an
  EMPTY token on a coordinate input
* the stop pairs of ``cg_stop_pair`` in which a stop is followed by one two or
  more levels higher (S0 then S2, S0 then S3, S1 then S3). Every enclosing
  fiber ends with its own stop, so no unit emits a stop that skips a level
* ``rob_holds_r`` (an R beat held off at the reorder buffer). ``RREADY`` is
  high in every cycle after the third edge from the rise of ``rst_ni``,
  because each read tag has room reserved
  in the reorder buffer (*Finback-SpTA interface*, "Reads"), and the buffer
  holds eight beats, a whole 256-byte burst, for each of the 64 tags
  (*Finback-SpTA architecture*, "Fiber DMA"). Every top-level test fails if
  ``RREADY`` is low at any edge from the fourth after the rise of
  ``rst_ni``
* the stop pairs that begin with S3. S3 closes the outermost fiber of a
  four-level stream and comes once, just before done: the fourth-level
  scanner's input has a single top fiber, because an input that ends its
  fibers with stops would raise them past S3, and that scanner rejects the
  S3 with SERR_STOP (``closure_scanner_s3``)

Not collected are a reader stalled at the fill pointer, a writer stalled on a
full region, urgent and normal addresses in the same cycle, a drain skipping
a stream whose tile is full, an error response to a discarded read, a job
waiting at allocation when URGENT_CLUSTERS changes, a watchdog stopped on a
held job, and the arithmetic cases of ties to even, inf - inf, INT32 wrap and
MAX and MIN of signed zeros.

The merge-accumulator's unit testbench counts its own cover points from the
model and fails when one is missed: each stream error code the unit can
report (all but SERR_TYPE), empty fibers and empty groups, coordinate
0xFFFFFFFF, groups of 9 or more, 64 or more and 300 or more fibers, output
coordinates held by each number of leaves from 1 to 8, a fiber cut by a full
bank, a bank full exactly at a fiber's end, a fiber of more than 512
elements, a spill that ends exactly at the region's last word, one that wraps
and one past its room, the tile client waiting on another client,
``columns`` of 64, 128, 512 and 1024, an update of a column updated two and
three pairs before, and a flush during a spill and during a row.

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
     - Ring unit test (``ring_hop_cycles_1``, ``_2``, ``_3``): cycles from a
       token being valid at the inject destination of one stop to its being
       valid at the eject source one, two and three stops on, divided by the
       hops, with ready high
   * - Ring rate
     - 1 token a cycle per lane
     - Ring unit test (``ring_lane_rate``): tokens per cycle on each lane
       over a long stream with every eject ready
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
     - Top-level ``urgent`` (``urgent_doorbell_to_ar``) and ``isolation``
       (``isolation_doorbell_to_ar_max``, the worst over every urgent
       doorbell of the test): from the UQ_TAIL write handshake to the entry
       read's ``ARVALID``, while normal jobs hold all 56 normal tags. DMA
       unit test (``urgent_cmd_ar_cycles``) with every other tag held
   * - Urgent descriptor load
     - 1 write a cycle
     - Command processor unit test (``urgent_desc_load_writes_per_cycle``)
       at 400 cycles of latency. DMA unit test
       (``urgent_cmd_writes_per_cycle``): descriptor bursts at 400 cycles of
       latency while normal fills hold their 56 tags, counted as four
       entries a beat
   * - Urgent read rate
     - none
     - Top-level ``isolation`` (``isolation_urgent_beats_per_cycle_alone``,
       ``isolation_urgent_beats_per_cycle_loaded``): fill beats of one
       urgent job per cycle of its run, alone and beside normal jobs that
       hold all 56 normal tags
   * - Scanner rate
     - 0.9 coordinates a cycle
     - Scanner unit test (``scanner_rate_a``, ``scanner_rate_b``): fibers of
       16 coordinates at the two placements of the architecture, with a
       second reader streaming from the coordinate tile. The same for fibers
       of 16, 17, 31, 64 and 1,000 coordinates
       (``scanner_rate_MODE_PLACE_LENGTH``), COMPRESSED (``crd``) and
       CMP_VALUE with 16-bit values in a third tile (``val``), segments
       beside the coordinates with consecutive references (``same``) or in
       another tile with random references (``other``). The test requires
       0.9 for each
   * - Gather rate
     - 1 value a cycle
     - Scanner unit test (``scanner_gather_rate_narrow``,
       ``scanner_gather_rate_wide``): six rows of 512 values already in the
       region, output ready, from the first token to the last row's S0. The
       test requires no idle output cycle, which is 0.998 values a cycle
       with the S0 of each row. Beside a second reader streaming from the
       tile (``scanner_gather_rate_narrow_reader``,
       ``scanner_gather_rate_wide_reader``) it requires 0.9
   * - Bitvector scanner rate
     - 0.9 coordinates, 0.45 words a cycle
     - Scanner unit test, with a second reader streaming from the mask tile
       and the segments in another tile. ``scanner_bv_rate_512`` and
       ``scanner_bv_rate_4096``: fibers of two set bits in every word (16
       at DIM 512, 128 at DIM 4,096), which require 0.9 coordinates a
       cycle. ``scanner_bv_value_rate_512`` and
       ``scanner_bv_value_rate_4096`` run the same fibers in BV_VALUE mode
       with the values in a third tile. ``scanner_bv_sparse_rate``: fibers
       of 64 words with one set bit or none and one in the last word, which
       requires 0.45 words a cycle. Each is counted from the start of the
       scan to the last fiber's S0
   * - Bitvector scanner alone
     - 1 coordinate a cycle
     - Scanner unit test (``scanner_bv_ones_rate``): an all-ones fiber at
       DIM 4,096 without a second reader. The test requires its 4,096
       coordinates and S0 within 4,097 cycles from the start of the scan,
       with 1 % for the first reads
   * - Bitvector writer rate
     - 1 coordinate, 1 word, 0.5 word a cycle
     - Scanner unit test, writer with ``mask`` set. ``writer_bv_crd_rate``:
       64 coordinates a word, one a cycle. ``writer_bv_zero_rate``: fibers
       of one coordinate at DIM 65,536 into a region with room, one word a
       cycle. ``writer_bv_drain_rate``: the same fibers while the region
       drains, one mask word every two cycles. Each requires 0.95 of its
       target
   * - Merge output rate
     - 1 coordinate a cycle
     - Merge-accumulator unit test (``merge_crd_rate``): groups of eight
       interleaved fibers of 64, output ready, from the first to the last
       coordinate of a group. The test requires 0.99
   * - Merge first coordinate
     - 24 cycles
     - Merge-accumulator unit test (``merge_first_latency``): from the
       group's S1 taken at the input to the first coordinate taken at the
       output, tree idle and output ready
   * - Dense update rate
     - 1 a cycle
     - Merge-accumulator unit test (``merge_dense_rate``): 3,000 updates of
       a 1,024-column row in fibers of 500, from the first element taken to
       the last. The test requires 0.98, which the S0 of each fiber allows
   * - Dense first value
     - 12 cycles
     - Merge-accumulator unit test (``merge_dense_first_latency``), measured
       as for the sorted mode
   * - Dense row period
     - none
     - Merge-accumulator unit test (``merge_dense_row_cycles_n64``,
       ``merge_dense_row_cycles_n512``): 40 back-to-back groups of one fiber
       of N elements, output ready, from the S1 of the 8th group to the S1 of
       the last, divided by the groups between. The test requires at most
       N + 2, the rate of *Finback-SpTA architecture*, "Rate and latency",
       for these groups
   * - SpMM multiply rate by density
     - none
     - Top-level ``spmm_measure`` (``spmm_pct0_01_mults_per_cycle``,
       ``spmm_pct0_1_mults_per_cycle``, ``spmm_pct1_mults_per_cycle``) and
       ``spmm_measure_gather`` (the same names with ``gather_`` in front):
       BF16 SpMM with N = 64, C in the level buffer with K = 128 or gathered
       with K = 4,096, B at 0.01 %, 0.1 % and 1 % density with about 205
       nonzeros at uniform places and only non-empty rows stored, one job at
       a time. The figure is nonzeros of B times N over the cycles of the
       job's record, at 400 cycles of read latency. *Finback-SpTA
       architecture*, "SpMM", gives the bound for C in the level buffer
   * - Reads in flight
     - 64
     - Top-level ``reads_64`` (``reads_64_in_flight_max``), counted by the
       memory model at 400 cycles of latency with slow fill data. Normal
       fills hold 56 tags, an urgent job's fills take the four that the
       normal class leaves free, and four urgent ring entries rung with one
       doorbell take the four kept for them. The other top-level tests
       print ``rd_outstanding_max``
   * - Read bandwidth
     - 1 beat a cycle
     - DMA unit test (``dma_beats_per_cycle``): fills into four tiles with
       eight-beat bursts
   * - Write bandwidth
     - 1 beat a cycle
     - DMA unit test (``dma_w_beats_per_cycle``): eight streams on four
       clusters, each in its own tile, W and AW always ready, W beats over
       the cycles from the first W beat to the last. The test requires
       0.95, which the first and last bursts allow. One stream alone
       (``dma_w_beats_per_cycle_one_stream``) is reported, with no limit
   * - Write bandwidth at 100 and 400 cycles of response latency
     - 1 beat a cycle
     - DMA unit test, W and AW always ready, every write response exactly
       100 or 400 cycles after its last W beat, W beats over the cycles
       from the first W beat to the last. Eight normal streams on four
       clusters (``dma_w_beats_per_cycle_b100``,
       ``dma_w_beats_per_cycle_b400``), the same with an urgent job
       (``dma_w_beats_per_cycle_urgent_b400``), and both classes at once,
       an urgent job on two clusters beside normal jobs on the other two
       (``dma_w_beats_per_cycle_both_b100``,
       ``dma_w_beats_per_cycle_both_b400``). The test requires 0.95 for
       each
   * - Urgent write address behind queued normal writes
     - 16 normal W beats
     - DMA unit test (``dma_urgent_aw_wait``): cycles from an urgent
       array's count becoming final to its first ``AWVALID``, while normal
       bursts of eight tiles are queued, less the same wait with the DMA
       otherwise idle (``dma_urgent_aw_wait_alone``). The test requires at
       most 18, the 16 beats and one address already on AW. The same wait
       while one normal job has all 64 entries of its class's response
       queue taken (``dma_normal_bursts_held``), its responses held for
       2,000 cycles (``dma_urgent_aw_wait_b_full``), has the same limit,
       and that job's writes must not be done before its last response
   * - Write addresses of one class beside the other class's full
       response queue
     - the wait with the other class idle
     - DMA unit test, once for each class. A job of the other class on
       clusters 2 and 3 has 64 bursts waiting for responses held 4,000
       cycles and more bursts staged. The wait from a one-burst array's
       count becoming final to its first ``AWVALID``
       (``dma_normal_aw_wait_urgent_full``,
       ``dma_urgent_aw_wait_normal_full``) must be at most 2 cycles over
       the same wait before that job starts
       (``dma_normal_aw_wait_urgent_idle``,
       ``dma_urgent_aw_wait_normal_idle``). Eight streams of 12 bursts on
       clusters 0 and 1 must then write at 0.95 beats a cycle or more
       (``dma_normal_w_beats_per_cycle_urgent_full``,
       ``dma_urgent_w_beats_per_cycle_normal_full``), and a train of 64
       bursts with DECERR on a one-beat burst, responses at 500 cycles,
       must have 50 or more of its bursts in flight at the error
       (``dma_normal_write_error_in_flight_urgent_full``,
       ``dma_urgent_write_error_in_flight_normal_full``). Both must finish
       before the first held response returns
   * - Gathered SpMM multiply rate
     - none
     - Top-level ``gather_measure`` (``gather_spmm_n64_mults_per_cycle``,
       ``gather_spmm_n512_mults_per_cycle``): nonzeros of B times N over the
       cycles of the job's record, at 400 cycles of read latency
   * - Gathered SDDMM multiply rate
     - none
     - Top-level ``gather_measure`` (``gather_sddmm_k64_mults_per_cycle``,
       ``gather_sddmm_k32_mults_per_cycle``) and ``gather_mask_rows``
       (``gather_sddmm_k32_rowN_mults_per_cycle`` for N nonzeros in every
       mask row): nonzeros of the mask times K over the cycles of the job's
       record, at 400 cycles of read latency
   * - MTTKRP multiply rate
     - none
     - Top-level ``mttkrp_bf16`` and the other ``mttkrp`` tests
       (``mttkrp_jobN_mults_per_cycle``): nonzeros of B and (i, k) groups
       times J over the cycles of the job's record, beside
       ``mttkrp_jobN_dense_estimate_cycles``, the time of merge 0 by the
       dense-mode rule
   * - Gather read rate
     - none
     - Top-level ``gather_measure`` (``gather_spmm_n64_read_beats_per_cycle``,
       ``gather_spmm_n512_read_beats_per_cycle``): all R beats from the
       doorbell to the record, over the cycles of the job's record
   * - Error bound
     - (n - 1) x 2^-24 x sum
     - Scoreboard, on all output values of all top-level tests

Each result is printed as a line ``MEASURE name=value`` and compared with
its limit by the test itself. The limits come from the requirements and are
never changed to fit a result.

The write rate with both classes at 400 cycles of response latency stays
just under one beat a cycle for a reason of the stimulus. Urgent addresses
go first, so the urgent job's four streams end about halfway through the
window. The four normal streams left drain from four tile ports at one word
(a quarter beat) a cycle each, which is exactly one beat a cycle together.
Once the first of them has sent its last beat, the others supply at most
three quarters of a beat a cycle, so the window ends with a tail whose
length depends on the spread of the streams' lengths (up to 300 elements).
The test prints the window split where the first stream ends (``rate phase
84``). The simulator's last run had 1,997 beats in 2,004 cycles before that
point and 2,148 beats in 2,162 cycles after it, 0.995 in all, which prints
as 0.99. With one class the eight streams supply two beats a cycle, and the
tail costs four or five cycles.

The SpMM figure of *Finback-SpTA architecture*, "SpMM", is an estimate T of
the job's cycles, not a bound. The port statistics of ``+port_stats`` show
that the merge takes its inputs one a cycle and never holds them: 13,518
tokens at 0.1 % density, which are z (N + 1) + r, the last stop and done,
as T assumes. The difference lies in the fixed terms, which the test prints from
the job's AXI events. The first beat of C arrives at least 12 cycles after L,
because the DMA starts four cycles after the job, and C's 2,048 words take
about 2,140 cycles instead of 2,048, because rows whose row of C has arrived
already run and their reads of C share its tile's port. After the last
row, the last W beat follows the drain of the row's N/2 words, and the job
ends up to 7 cycles after the last write response. T leaves these out, and
the rows that run during the fill win back part of them. At 0.1 % density
the simulator's run took 16,461 cycles against T = 16,429 (0.797 against
0.799 multiplies a cycle). C's first and last beats were 2,138 cycles
apart, and the last write response came 14 cycles before the summary's
address. A figure up to about 0.5 % below the
estimate is therefore expected.

Coverage
========

Coverage is measured in Verilator 5.052 only, because the simulator counts
no lines or branches. Every Verilator model of ``make test`` is built with
``--coverage-line --coverage-user`` (no toggle coverage): each unit
testbench, and the one model of the top-level testbench on which ``make
test-vlt-top`` runs every top-level test of the test list. Each run deletes
the coverage data left in its folder by the run before and writes its own.
``make coverage`` depends on the results of these runs, so it starts merging
only after they have finished, and it builds no model of its own.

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
states as Verilator configuration. Any exclusion of RTL lines goes into the
same file as a ``coverage_off`` line with its reason. No RTL line is
excluded. A covergroup bin or cover property is excluded only by a line of
``dv/cov/waivers.txt`` that gives its name and the reason it cannot be hit
from the ports (see `Cover points`_). A branch that no run takes may be
excluded there too, by file, line and arm, with its reason. Three are: the
watchdog counter's stop at all ones in ``fb_cmd_wdog.sv``, which needs 2^32 -
1 cycles without progress, and the two zero arms of the tile port's owner
range guard in ``fb_scanner_port.sv``, whose owner is always an array index.

The target prints line and branch coverage for each RTL file, each folder
and in total, every cover point that no run hit, and every excluded bin with
its reason. It fails when lines or branches under ``rtl/``, summed over all
files or in any one file, are below 90 %, when any cover point that is not
excluded was not hit, when the data holds no cover point, when a Verilator
run did not pass or left no coverage data, and when the report cannot be
made. A run listed in ``dv/tests/known_failures.txt`` does not fail the
target, and its data is merged.

A cover point that no test reaches yet may be listed in
``dv/cov/known_misses.txt`` with the reason. The report prints it with that
reason and does not fail on it, and it notes a listed point that was hit so
that its line can be removed. Every line of the exclusions and of the known
misses must match a cover point or branch of the merged data. A line that
matches none (a renamed or removed point, or a line that is not a name)
fails the target.

Coverage results
----------------

The figures below were printed by ``make coverage`` in the run of
``.ci/run`` on commit 14f81e1, which merged the data of all 143 Verilator
runs (the 12 unit tests and 131 top-level tests) and passed.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24

   * - Folder
     - Lines
     - Branches
   * - ``rtl/cluster``
     - 3,162 of 3,193 (99.0 %)
     - 861 of 865 (99.5 %)
   * - ``rtl/cmd``
     - 821 of 824 (99.6 %)
     - 209 of 211 (99.1 %)
   * - ``rtl/common``
     - 329 of 329 (100 %)
     - 125 of 126 (99.2 %)
   * - ``rtl/dma``
     - 1,409 of 1,412 (99.8 %)
     - 437 of 442 (98.9 %)
   * - ``rtl/models``
     - 31 of 31 (100 %)
     - 24 of 24 (100 %)
   * - ``rtl/top``
     - 27 of 27 (100 %)
     - 4 of 4 (100 %)
   * - All of ``rtl/``
     - 99.4 %
     - 99.3 %

Every file reached 90 % of its lines and of its branches, with the four
branch exclusions of ``dv/cov/waivers.txt``, each with its reason. All 412
cover points that are not excluded were hit, and the list of known misses
is empty. The four points that only the random regression drew before
(``reg_doorbell_with_head`` and the crosses ``descriptor_read_x_decerr``,
``summary_write_x_decerr`` and ``row_wise_x_urgent``) are hit by the
directed tests ``cover_doorbell_head``, ``cover_faults`` and
``cover_urgent_rowwise`` in every run. The bitvector points
``cg_bv_word``, ``cg_bv_dim`` and ``cg_bv_error`` are hit by the ``bv_``
tests and the random regression.

Sign-off runs
=============

Line and branch coverage must reach 90 % of the RTL, with a reason for each
exclusion, and the cover points above must be hit.

Formal proofs
-------------

Formal proofs at small sizes cover ordering and progress where simulation is
weakest. ``make formal`` runs every job in ``formal/`` with SymbiYosys, each
under a time limit, and fails on any status but a pass. Each property is
also a concurrent assertion in the ``fb_props`` unit test, which drives the
same harnesses with random stimulus in the simulator and in Verilator. The
rules that a harness puts on its inputs (a held element keeps its value, a
response only for a burst that was granted) are assumptions in the proof and
assertions in simulation, so the random stimulus is checked against them too.
A full proof holds at every depth. A bounded proof holds for the stated
number of cycles after reset and says nothing beyond them.

.. list-table::
   :header-rows: 1
   :widths: 14 24 44 18

   * - Job
     - Unit and size
     - Properties
     - Proof
   * - ``fb_fifo``
     - FIFO, depths 1 to 4, 8-bit words
     - Two marked words leave with their values and in order, ready and
       valid follow the count exactly, a flush empties the FIFO
     - Full
   * - ``fb_rr_arb``
     - Round-robin arbiter, 4 and 9 requesters, grants taken at random
     - At most one grant, only to a requester, a grant whenever there is a
       request, a held request granted before N grants are taken by others
     - Full
   * - ``fb_lb_arb``
     - Tile port arbiter, 9 clients, wired as in the tile (a grant is taken
       in every cycle that has one)
     - One access a cycle, only to a requesting client, an access whenever a
       client requests, and a client that keeps its request up waits at
       most eight cycles (*Finback-SpTA interface*, "Where requests meet")
     - Full
   * - ``fb_xbar``
     - Crossbar, full size, a fixed pattern of a three-way fork, a two-way
       fork and a plain route
     - Each branch gets every token of its source once and in order, a fork
       retires only when every branch has the token, a source waits at most
       one cycle while all its branches are ready
     - Full
   * - ``fb_ring``
     - One ring hop at full token width, PASS and EJECT at the receiving
       stop
     - Two marked tokens keep value and order, nothing appears that was not
       sent, at most six tokens are held, a held token is offered within
       two cycles
     - Full
   * - ``fb_scanner_bv``
     - Scanner mask emitter, words of 8 bits, DIM from 1 to 32 and fixed
       for the run, any mask words, fibers of 1 to 7 set bits taken at
       random
     - Within a fiber the coordinates strictly increase, and none is at or
       above DIM
     - Full
   * - ``fb_merge_node``
     - Merge tree node, depth 6, coordinates of 3 bits, values of 4 bits
       with integer sums or of 32 bits with FP32 sums
     - Within a pass the output coordinates strictly increase and both
       inputs' last elements leave together. A watched coordinate of a
       watched pass leaves exactly once if either input holds it and never
       otherwise, with the sum of both values if both hold it (integer
       sums) and a lone value unchanged (both kinds)
     - Bounded, 15 cycles (integer sums) and 14 cycles (FP32 sums)
   * - ``fb_dma_read``
     - Read tag table and reorder buffer, wired as in the DMA, 64 tags with
       at most four bursts in flight, bursts answered in any order between
       tags. The bursts of a data stream in flight belong to one job, and a
       job end purges exactly the streams that hold bursts of that job
     - A watched stream's beats leave in grant order, each exactly once, at
       the stream's destination. Every release takes a burst of its class
       whose beats have all left (or, once discarded, all arrived). A
       watched tag is never offered for a new burst while its burst runs
     - Bounded, 11 cycles
   * - ``fb_dma_rd_req``
     - Read request state and read tag table, wired as in the DMA, at full
       size (64 tags, 64 data streams, two command streams). Jobs start
       only on clusters whose job has ended. Each cluster's table entries
       arrive in order after its start, on any cycle, and are narrowed to
       16 bits of address and length. One gather row serves every stream,
       responses come on any held tag and deliveries go to any requesting
       tag
     - Each class holds at most 56 tags, urgent reads other than ring
       entries at most 52, and at least four tags are free or held by
       urgent ring-entry reads. A watched data stream holds at most 16 tags
       whose last beat has not left. A granted tag is not held, and every
       release frees one held tag whose burst has ended, of the class and
       kind it reports. The class and stream counters of the read request
       state equal the tags held
     - Bounded, 8 cycles
   * - ``fb_cmd_jobs``
     - Job controller, four clusters. Each front end is reduced to taking a
       job number that no live job holds, allocation, and a load that ends
       loaded or released. The watchdog counters are cut, so a timeout can
       come in any cycle of a running job
     - A grant takes only free shadow copies of clusters that its class
       owns, as one run of the job's count. A start takes exactly the
       loaded clusters of one job, none of which runs a job. An end flushes
       exactly the running clusters of its job, once. A release returns
       only clusters that its front end was granted
     - Bounded, 11 cycles

The ``fb_dma_rd_req`` harness also asserts that the counters and the tag
table agree with its record of every burst. These are the strengthening
invariants for a proof by k-induction, and they run in simulation as well.
The induction did not close (over one cycle it ends in a counterexample to
induction that was not resolved, over two cycles it ran past ten minutes of
CPU time), so the job is bounded. Because at most one tag is granted a
cycle, no cap can be reached within its 8 cycles. The bounded proof
therefore covers the exclusive grant, the release and the agreement of the
counters, and the caps are checked in the ``fb_props`` unit test, whose
stimulus takes the normal class to 56 tags and the watched stream to 16.

The other bounded jobs were first tried as full proofs with abc pdr, which did
not converge within 15 to 25 minutes on the merge node's integer task, the
read harness or the job controller. Their bounds are the deepest that stay
near five minutes of CPU time per task.

Not proved: the class and stream caps of *Finback-SpTA architecture*, "Tag
classes", beyond the simulation of the ``fb_props`` unit test, and FP32 sums
in the merge tree node (the FP32 adder has its own unit test).

Planted faults
--------------

``make mutants`` applies each active row of the planted-fault table to its
own copy of the tree and runs the unit test named in the row. A row is killed
when that test fails. The table has 190 rows (M01 to M221; the numbers
missing left the table when their lines went away), drawn at several times
across the units. A fault that no test kills gets a new test case with expected
values from the specification, or an equivalence proof. At most two rows may
be waived, each with its reason in the table.

Rows M01 to M50 were judged in the last full run of ``make mutants``: 45
killed, M22 proved equivalent and M27 waived. Rows M51 to M99 were drawn over
the writer, repeater, crossbar, value unit, merge tree, scanner port, DMA
read requests and fill, completion unit, watchdog, descriptor buffer, command
processor, FIFO and arbiter, 25 in control and 24 in datapath logic, and
were run one at a time against their unit tests. 46 were killed. Two
survived and are now killed by new cases: M65 by an enabled writer in an
unsupported mode, which must report SERR_TYPE (scanner test), and M72 by
tokens that follow a repeater's done, which must give no output until the
flush (primitives test). M96 is waived, because it widens a compare on the
scanner port's owner index, which never reaches the bound, and its
equivalence proof did not close.

Rows M135 to M143 were drawn over the write-response path of the DMA's
write engine when its queues were deepened, M140 to M143 over the response
address RAM's pointers and the write error register, five in control and
four in datapath logic. They were run against the DMA unit test, three at a
time, and all nine were killed. A copy of the tree with the job's response
count at the earlier 6 bits, outside the table, failed the same test at the
job whose 64 bursts wait for their responses. Two more copies, one with
``BREADY`` high while a write error waits and one without the class bit in
the response address RAM's word, failed it at the write errors behind read
errors.
Rows M144 to M151 were drawn over the lines added for the registered
boundaries (the cluster's control tree and status registers, the DMA's
start and discard registers, the command processor's end guard), all eight
in control logic because none of those lines is datapath, and were run one
at a time against their unit tests. Four were killed at once. The other four
are killed by new checks: M144 by a neighbour's lanes seen through the
cluster's input register (an INJECT lane toward a neighbour that ejects
passes, and fails once the neighbour stops), M150 by sinks done read in
reset, and M146 and M151, which make the unit copies of flush and start
rise after reset, by assertions that those copies follow the port.
Rows M152 to M161 were drawn with ``draw.py --since`` over the lines of the
registered tile ports (the tile's port queues and credit registers, the
DMA's fill queues and the drain engines' ports), five in control and five
in datapath logic. With the tile's client requests renamed, M46 moved to
its renamed line. After the ports took the DMA's registered discard, these
rows and M135 to M151 were run against their unit tests, each on its own
copy of the tree, and all 28 were killed.
Rows M162 to M169 were drawn over the lines added for the kept unit copies
of flush and start and for the start that the DMA drops behind a discard,
all eight in control logic because none of those lines is datapath. They
were run two at a time against their unit tests, and all eight were killed.
Rows M170 to M172 were drawn with ``draw.py --since`` over the lines of the
writer's count of appended words and its port, M170 in control and M171
and M172 in datapath logic, which is every datapath line of the change.
M170 was run against the cluster unit test and killed. M171 and M172 are
proved equivalent (a select between two equal values, and an increment of
2 or 4 under a narrower cast), each with its proof in ``dv/mutants/eqy``.
Rows M135 to M143 moved with the write responses into ``fb_dma_wr_resp.sv``,
text unchanged, and all nine were killed again. After the read requests
kept each stream's next burst in registers, the end of a fill's first burst
is used only for a fill that ends before its first burst boundary, and M94
(the end rounded up by two more bytes) survived the DMA unit test, whose
random fills seldom end on a beat boundary there. The test now has four
such fills (``phase_short_fills``), and M94 is killed.
Rows M173 to M184 were drawn with ``draw.py --since`` over the lines changed
since release 1.0 in the command registers, front end and processor, the
scalar stream check, the cluster's tables and configuration check and report,
and the DMA's top level, read requests, gather, reorder buffer, write pick and
write responses. Sixteen rows were asked for, but only four of the changed
lines are datapath logic, so eight rows are in control and four in datapath
logic. The scalar stream check is placed in several units and is run against
the primitives test. The twelve rows were run three at a time against their
unit tests, and all twelve were killed. M174 (``AWREADY`` raised while a
write response waits, or while a write address waits for its data) was at
first killed only by an assertion in the register block. The command
processor's testbench now fails at any edge at which a slave ready is high
between its channel's handshake and the response, and offers the address and
the data of some writes apart, so its own check kills M174 with the
assertions compiled out as well.
Lines added above M53 and M141 had moved them onto the reset branches of
their blocks. Both name the statements they were drawn on again (the value
unit's flush and the clear of the write error when it is taken). M31 names
the read error register's reset again, which the command read slices moved.
M42 (an append to a full OUTPUT region taken as eligible) survived the
scanner unit test in one run of ``.ci/run``. The test's writer cases draw
their fibers at random, and with that run's draws no writer append met a
full region, which the tile's ``used_bounded`` assertion would have reported
with the fault in place (the slow-drain case drew 7 coordinates, which fit
in its one-line regions). The scanner test now has a directed case,
``writer_held_drain``, which holds the drain until the writer stalls on a
full one-line coordinate region, checks that exactly the region's four words
of coordinates were appended, and then checks every drained word. M42 is run
against the scanner unit test again. Both simulators report the tile's
``used_bounded`` assertion on it, and the new case's own checks fail as well
(in Verilator once the run is let go on past its first error).
Rows M185 to M196 were drawn with ``draw.py --since c59ce8b`` over the
lines added for the bitvector levels in the scanner and its bitvector and emit
stages, the writer, its mask and packer, and the configuration check, six in
control and six in datapath logic. The scanner and writer rows run against
the scanner unit test, and M192 against the cluster unit test. Three writer
configurations of the scanner test had lost their ``mask`` field in a merge,
which left the writer's input pops unknown, so the test failed with no fault
in place and ran past its watchdog. With the field back, the rows were run
three at a time, and ten were killed at once. M190 (the scanner's held mask word
marked valid by reset) survived, because every bitvector job followed a flush,
which clears the same register. It is killed by
``bitvector_first_after_reset``, in which the word left by a fiber that
ended early would give the first coordinate. M191 (a set top bit in the
address of the held coordinate word) is proved equivalent, because that
address is written and compared only in the one form, so every hit is
unchanged. Its proof keeps the held word inside its partitions and starts
from the reset state.
The rows already in the table on the same files (M13, M18, M26, M43 to M45,
M58, M65 to M68, M70, M74, M76, M86, M88, M100 to M104 and M182, with M52 and
M170 on the writer's port) were run again after the emit stage moved into
``fb_scanner_emit.sv``. Every line was still found, and all were killed.
M171 and M172 were proved equivalent again.
M80 and M84 (the read requests' urgent pick) and M156 (the valid bit of a
drain engine's port register) left the table when those lines were rewritten
for timing, because their text is found nowhere in their files. Rows M197 to
M204 were drawn with ``draw.py --since a24e1a3`` over the lines changed for
timing in the read requests (a fill picked one cycle before its grant), the
DMA's gather, drain and fill ports and the cluster's gather front end (port
registers held inverted) and the skid buffer (its register loaded whenever it
is empty), four in control and four in datapath logic. None fell on the
gather front end or the skid buffer. All eight run against the DMA unit test
and were killed. M197, M202, M203 and M204 (a bit of the fill port not held
inverted) fail the test's fill checks, M200 (the drain port's job not held
inverted) fails its pop check and M201 (a fill granted with no live pick)
fails its check of the AR boundary. M198 (the gather ready inverted) and
M199 (a stream with no burst left asking for a fill) stop the test at its
watchdogs on gather rows and on fills. The rows already in the table on
these six files (M08, M50, M79, M89, M94, M99, M130 to M134, M154, M161,
M176 and M178) still apply and were killed again.
After the rebuilt write pick and the writer packer's capacity check were
merged, M184 (the write pick's step sum) and M76 and M193 (the packer's
capacity compares) left the table for the same reason. Rows M205 to M212
were drawn with ``draw.py --since a24e1a3`` over the changed lines of the
write pick, the writer packer and the FIFO, four in control and four in
datapath logic, and none fell on the FIFO. The write pick's rows run against
the DMA unit test and the packer's against the scanner unit test. M205 (a
burst offered only when every stream requests), M209 (an address chunk
stepped down) and M212 (the step cast to two bits, which drops a whole
burst's carry) fail the test's checks of the written arrays. M207 (a
discarded stream kept active) and M208 (the request registers loaded only in
reset) stop the test at its watchdogs on an idle job and on its writes.
M210 (the count's lower half stepped down) fails the scanner test's count
checks. M206 (a stream marked as granted an urgent burst when it is loaded)
was at first killed only by the pick's ``count_follows`` and ``addr_follows``
assertions, in the phase with write errors behind read errors, whose written
arrays the DMA test does not compare. The test now has a case,
``phase_load_behind_urgent``, in which three normal jobs load their write
tables one after another while an urgent job writes, and every array of the
four jobs is compared. With M206 in place, a stream loaded in the cycle
after an urgent burst is offered writes away from its base, and the case's
own check fails. M211 (the increment of 2 under a narrower
cast) survived and is proved equivalent, because 2 fits the narrower cast and
is zero-extended into the lower half's sum. The rows already in the table on
the write pick, the writer, its packer and the FIFO (M58, M65 to M68, M70,
M74, M85, M86, M88, M90, M95, M123, M185, M187, M188, M195 and M196) were
run again and killed, and M171 and M172 were proved equivalent again.
Rows M213 to M215 were drawn with ``draw.py --since 34a5dd3`` over the read
request lines that the fill pick's prefix-OR round robin and the command
page carry added, and run against the DMA unit test. M213 (a held pick kept
only when its stream is purged) and M214 (a normal command read asked only
with an entry and beats both left) were killed. M215 (the burst added to
the page index under a cast two bits narrower) survived and is proved
equivalent, because a burst of at most 8 beats fits the narrower cast. Its
proof cuts both sides to the next-state logic of the command's address and
carry registers, which alone read the sum, and the same proof fails for a
cast of three bits. The other rows on the read request unit were not run
again after this change, other than in ``.ci/run``.
Rows M216 and M217 were drawn with ``draw.py --since main`` over the write
engine's address pick, after it was changed to pass over a class whose
response queue is full. Only these two of its changed lines take an operator
of the list, both in control logic, because the draw skips the lines that
begin with ``end else if``. Both run against the DMA unit test and were
killed. M216 (a command write taken as one of the other class) fails the
test's check of each command write response's class, and M217 (a command
write issued whenever the urgent queue has room) fails its check of the
command writes' bytes. The rows already in the table on the write engine,
M120 and M121, still apply to their lines and were killed again. No row left
the table.
Rows M218 to M221 were drawn with ``draw.py --since 18e3aea`` over the
command processor's lines changed for the busy bits, the SIZE writes with
reads and records in flight, and the burst address of a descriptor read
error. Six rows were asked for, but the only datapath line among them is
the completion tail's advance, which moved into the test of the record's
mark, so three rows are in control and one in datapath logic. M221 plants
the same fault on that line as M97. All four run against the command
processor unit test and were killed. M218 (the first-burst flag cleared on
every beat but the last of a block) fails the new case of descriptor read
errors, at the one-burst descriptor at 0x4C3760. M219 (the front end's busy
ANDed with its load register) and M220 (the end register counted for the
other class) fail the busy-bit case at a single job. M221 fails the first
job's CQ_TAIL check. The rows already in the table on the front end, the
completion engine and the processor (M02, M07, M87, M91, M97 and M173)
still find their lines and were killed again. No row left the table. The
lines that count the front end's entry reads in flight and mark a record
issued before a clear carry none of the operators or names that the draw
takes. Two copies of the tree outside the table, one taking the count of
reads in flight before the arrival in the clear's cycle and one that never
marks the record, fail the SIZE-write cases (NQ_HEAD left at 0 by the next
entry of the new ring, and CQ_TAIL read as 1).

Layout
------

The block is laid out unit by unit on ASAP7, because the whole block is far
past what the flow takes in one piece. ``make pnr UNIT=<module>`` synthesizes
the unit alone against the slow corner, takes that netlist through the stock
OpenROAD flow from floorplan to GDS with the router, and judges the result
with ``pnr/check.py``, which fails on a missing report, an unrouted net, a
router DRC violation or a negative setup or hold slack at either corner.
Every unit uses the one configuration ``pnr/config.mk`` and the one SDC
``pnr/unit.sdc``. ``make equiv UNIT=<module>`` proves the routed netlist equal
to the RTL within a budget of 900 s (``EQUIV_BUDGET``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - Clock
     - 1876 ps (533 MHz) on ``clk_i``
   * - Clock uncertainty
     - 40 ps setup, 20 ps hold
   * - Input delay
     - 375.2 ps maximum, 100 ps minimum
   * - Output delay
     - 375.2 ps maximum, -80 ps minimum, 2 fF load
   * - Reset input (``rst_ni``)
     - 750.4 ps maximum, 0 ps minimum, from clock tree synthesis on
   * - Corners
     - WC (SS, 0.63 V, 100 C) for repair, WC and BC (FF, 0.77 V, 25 C)
       reported
   * - Repair margin
     - 0 ps, with 25 ps of hold for the write engine, its staging and the
       DMA whole
   * - Core utilization
     - 45% at the floorplan (30% for the level-buffer tile, 35% for the
       units with register files), placement density 0.60
   * - Macros
     - ``fakeram7_2048x39`` for the level-buffer tile, placed by the macro
       placer with a 2 um halo, ``fakeregfile_128x64`` for the
       merge-accumulator, the DMA and the command processor, placed by
       ``pnr/regfile_place.tcl`` with rows 6 um off their sides
       (``MACRO_ROWS_HALO_X``)

Units meet at registered boundaries. An output leaves a register of one unit
and the input meets a register of the next, which launches from the same
clock tree after its own insertion delay and clock-to-output time. Every data
input is therefore laid out as changing no earlier than 100 ps after the
clock, and every output is held to the same figure. Its minimum output delay
of -80 ps, with the 20 ps hold uncertainty added, asks each output to arrive
at least 100 ps after the clock at both corners, so the hold closure of the
receiving unit rests on a figure that the layout of the sending unit shows.
The maximum delays are not paired in this way, because ``make synth`` times
the paths between units whole.

The synchronized reset leaves the synchronizer (``u_rst_sync``), a register
of the top that no unit layout contains, and reaches the ``rst_ni`` of every
unit through the top and the clusters. ``pnr/reset_budget.tcl`` bounds its
arrival at every unit's ``rst_ni``. It changes no earlier than the clock edge
(0 ps), since it leaves a register on the same clock, and no later than 0.4
of the period (750.4 ps). ``pnr/reset_timing.tcl`` gives the two as the input
delays of ``rst_ni`` from clock tree synthesis on, because placement buffers
the reset net first, so every layout times recovery and removal at its reset
pins against the budget. Up to placement only the data pins are timed.
``pnr/final_checks.tcl`` writes the worst setup and hold slack of each
corner, recovery and removal included, and the number of signal nets
without wires.

``make synth`` checks the other side of the budget. The whole-block
synthesis leaves the reset pins untimed while it builds (``syn/fb_top.sdc``),
because timed, the reset let it join registered copies of one value in
different units. It then times their recovery from the synchronizer's
register (``syn/fb_top_reset.sdc``), with wires estimated from the area and
the reset net counted as buffered, and writes ``build/syn/reset.txt`` with a
row for each instance of the modules laid out alone (``LAYOUT_UNITS`` in the
Makefile). The run fails unless every such instance has its reset pins
reached from that one register, with an arrival within the budget's
maximum, and recovery is met at every reset pin of the block. The arrival
at a unit's own reset pins bounds that at its ``rst_ni`` from above.
Synthesis times no minimum delay, so the minimum rests on the reset leaving
a register on the same clock. The slack of the whole-block estimate, its
path reports and the reports of paths between units cover data paths only.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - ``make synth`` on commit 766abf1
     - Result
   * - Instances of laid-out units checked
     - 134, of 24 modules
   * - Reset pins reached from ``u_rst_sync/sync_q[1]``
     - all, on one net of 136,114 reset pins
   * - Latest arrival at the reset pins of a unit
     - 595.6 ps, budget 750.4 ps
   * - Worst recovery slack of the block
     - 1153.5 ps
   * - Check
     - pass

Registers outside the laid-out units (the cluster's control, tables and
gather front ends, the ring and the top's own registers) have their recovery
in this check and their removal in no run.

The platform's LEF puts all 212 signal pins of ``fakeregfile_128x64`` on one
33.6 um edge, one every 0.144 um on M4, and ends the macro's M4 supply pins
0.024 um inside them. Placed in pairs with their pin edges facing each other
across 10 to 16 um, as the macro placer sets them, these macros left shorts
to the supply pins and spacing faults on M4 at those edges.
``pnr/regfile_place.tcl`` therefore places the register files itself, in a
column along the left and one along the right edge of the core, each with
its pin edge turned towards the core. Further columns stand 20 um inward
where a column is full. The pins are put on M4 tracks, and their outer edge
on an M5 track, because with an M5 track along the inner edge the router
dropped access vias that reached the supply pins. The macro placer gives
fixed macros no halo, so rows keep 6 um off the macros' sides instead, and
no cell, rail or rail via sits in front of the pins.

Every unit below was laid out with ``make pnr UNIT=<module> NUM_CORES=2``
and checked with ``make equiv UNIT=<module>`` on the commit of its row.
Commit 156db4b carries the paired minimum delays and the reset budget, and
0a59e59 adds the staging's hold margin. Their RTL is that of commit d41a283.
Cells are standard cells with tap cells, without fill. Slack is the worst
over all paths at the corner, in ps, after detailed route. Each run took 51 s
to 7.5 minutes of wall time on the shared machine, synthesis included, and
at most 2.3 GB.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 6 8 6 11 11 5 11

   * - Unit
     - Commit
     - Cells
     - Macros
     - Area (um2)
     - Util.
     - WC setup / hold
     - BC setup / hold
     - DRC
     - Equivalence
   * - ``fb_isect``
     - 156db4b
     - 3,436
     - 0
     - 444
     - 51%
     - 669 / 22
     - 922 / 12
     - 0
     - equivalent
   * - ``fb_repeat``
     - 156db4b
     - 1,426
     - 0
     - 186
     - 52%
     - 810 / 24
     - 956 / 9
     - 0
     - equivalent
   * - ``fb_crd_drop``
     - 156db4b
     - 1,663
     - 0
     - 212
     - 53%
     - 860 / 26
     - 980 / 8
     - 0
     - equivalent
   * - ``fb_value_unit``
     - 156db4b
     - 9,608
     - 0
     - 1,124
     - 49%
     - 279 / 25
     - 866 / 7
     - 0
     - equivalent
   * - ``fb_reducer``
     - 156db4b
     - 12,445
     - 0
     - 1,460
     - 48%
     - 386 / 43
     - 891 / 9
     - 0
     - equivalent
   * - ``fb_writer``
     - 156db4b
     - 8,111
     - 0
     - 1,018
     - 51%
     - 519 / 20
     - 865 / 13
     - 0
     - equivalent
   * - ``fb_xbar``
     - 156db4b
     - 63,655
     - 0
     - 6,098
     - 56%
     - 503 / 41
     - 816 / 13
     - 0
     - equivalent
   * - ``fb_ring_stop``
     - 156db4b
     - 3,804
     - 0
     - 423
     - 61%
     - 838 / 38
     - 966 / 13
     - 0
     - equivalent
   * - ``fb_lb_tile``
     - 156db4b
     - 22,069
     - 4
     - 15,254
     - 31%
     - 122 / 50
     - 636 / 13
     - 0
     - equivalent
   * - ``fb_scanner``
     - 156db4b
     - 20,023
     - 0
     - 2,689
     - 49%
     - 181 / 26
     - 873 / 9
     - 0
     - equivalent
   * - ``fb_cluster_cfg``
     - 156db4b
     - 41,267
     - 0
     - 5,827
     - 52%
     - 349 / 48
     - 705 / 10
     - 0
     - equivalent
   * - ``fb_merge_acc``
     - 156db4b
     - 70,047
     - 8
     - 11,113
     - 38%
     - 181 / 39
     - 689 / 8
     - 0
     - equivalent
   * - ``fb_cmd_proc``
     - c4470b8
     - 64,342
     - 8
     - 10,904
     - 44%
     - 418 / 44
     - 757 / 7
     - 0
     - equivalent

Every unit above routed with no unrouted net. The command processor was laid
out on commit c4470b8, which has the layout settings of 0a59e59 and newer
RTL of the command processor and the write engine. The RTL of every other
unit laid out alone is the same there.

The DMA is laid out by its units in the same way. The reorder buffer, the
staging and the write responses hold 16, 8 and 1 ``fakeregfile_128x64``
macros, placed in edge columns by ``pnr/regfile_place.tcl``, and the first
two use 15% and 20% core utilization so that the columns fit. The read
requests, the gather rows and the staging take every stream-table entry as
a port (about 13,100 pins for the first two and 5,000 for the staging) and
place pins on every track of M4 to M7, and the gather rows use 10% core
utilization so that the die's edge takes all its pins. The write engine
(``fb_dma_wr``) and the DMA whole (``fb_dma``) are laid out as well, which
puts the logic between the units into a layout. The write engine is laid
out at full size.

The DMA whole is laid out with one cluster, because at four clusters it
takes 16,503 pins and about 185,000 cells before layout. The define
``FB_LAYOUT_CLUSTERS`` sets ``NUM_CLUSTERS`` in ``fb_pkg``, and the Makefile
gives it as ``VERILOG_DEFINES`` only to the synthesis and the equivalence
reference of the units in ``REDUCED_UNITS`` (``fb_dma``), with the value of
``LAYOUT_CLUSTERS`` (1). No other build defines it, so the block always has
four clusters. The DMA's RTL takes the cluster count from ``NUM_CLUSTERS``
throughout, with no table or loop bound written for four, and one cluster
still contains every DMA unit: the gather rows, the read requests with 16
read streams, the tags, the reorder buffer, four tile fill queues, and the
write engine with 8 write streams, the write pick, the staging, four drain
engines and the write responses. The reorder buffer, the staging and the
write responses do not depend on the cluster count, so all 25 register files
are placed. Only the cluster-indexed state and ports shrink. Both the DMA
whole and the write engine place pins on M4 to M7 and use the register
files' 35% core utilization.

Repair meets hold on the wires of global route, and detailed route takes up
to 22 ps of it at the inputs of the staging register files, whose library
hold time is 50 ps. The write engine, its staging and the DMA whole
therefore repair with a hold margin of 25 ps (``HOLD_SLACK_MARGIN``).

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 6 8 6 11 11 5 11

   * - Unit
     - Commit
     - Cells
     - Macros
     - Area (um2)
     - Util.
     - WC setup / hold
     - BC setup / hold
     - DRC
     - Equivalence
   * - ``fb_dma_fill``
     - 156db4b
     - 2,614
     - 0
     - 332
     - 53%
     - 719 / 39
     - 915 / 7
     - 0
     - equivalent
   * - ``fb_dma_wr_drain``
     - 156db4b
     - 3,228
     - 0
     - 481
     - 52%
     - 925 / 18
     - 1011 / 5
     - 0
     - equivalent
   * - ``fb_dma_tags``
     - 156db4b
     - 33,245
     - 0
     - 4,506
     - 52%
     - 311 / 22
     - 710 / 15
     - 0
     - equivalent
   * - ``fb_dma_wr_resp``
     - 156db4b
     - 3,801
     - 1
     - 779
     - 38%
     - 678 / 20
     - 967 / 13
     - 0
     - equivalent
   * - ``fb_dma_rob``
     - 156db4b
     - 16,570
     - 16
     - 5,871
     - 17%
     - 139 / 22
     - 651 / 16
     - 2
     - equivalent
   * - ``fb_dma_wr_stage``
     - 0a59e59
     - 33,661
     - 8
     - 5,871
     - 27%
     - 350 / 36
     - 734 / 14
     - 0
     - equivalent
   * - ``fb_dma_gather``
     - 156db4b
     - 14,679
     - 0
     - 1,460
     - 16%
     - 725 / 15
     - 918 / 16
     - 0
     - equivalent
   * - ``fb_dma_rd_req``
     - 156db4b
     - 64,640
     - 0
     - 6,916
     - 61%
     - 273 / 35
     - 768 / 13
     - 0
     - equivalent
   * - ``fb_dma_wr_pick``
     - 156db4b
     - 40,795
     - 0
     - 4,848
     - 51%
     - 326 / 46
     - 752 / 16
     - 0
     - equivalent
   * - ``fb_dma_wr``
     - c4470b8
     - 159,481
     - 9
     - 22,085
     - 45%
     - 265 / 56
     - 703 / 10
     - 0
     - equivalent
   * - ``fb_dma`` (one cluster)
     - c4470b8
     - 143,637
     - 25
     - 24,464
     - 42%
     - 199 / 70
     - 635 / 13
     - 0
     - equivalent

Every DMA unit above routed with no unrouted net. The write engine and the
DMA whole were laid out on commit c4470b8, as the command processor was. The
reorder buffer (``fb_dma_rob``) fails ``pnr/check.py``: it meets setup and
hold at both corners, but its route ends with one end-of-line keep-out on M5
between the wires of two neighbouring pins on the inner edge of a register
file, which the router reports twice. A run with the router's seed 1
(``OR_SEED``) left 13 violations and no timing, and one on commit 766abf1
with 14% core utilization (``CORE_UTILIZATION=14`` on the make command line)
left 41, so the configuration keeps the default seed and 15%, and the row
gives the first run.

The DMA is not laid out at four clusters. What it has only for more than one
cluster (the other clusters' stream tables, fill queues and drain engines,
and the choice among them) is in a layout only in the units laid out alone
and in the write engine.


Continuous integration
======================

CI runs ``.ci/run`` on a clean clone with an empty home directory on eight
cores. The script installs the Python packages of the generator, runs
``make -k -j8 test-vlt-top lint elab mutants formal test-unit test-top
coverage`` and closes the log with ``make test-summary``. The run is aimed at
30 minutes of wall time, and a run longer than two hours does not land.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Runs in CI
   * - ``test-vlt-top``
     - Every top-level test of the test list in Verilator, on one model of
       the testbench with coverage counters
   * - ``lint``
     - Verilator ``-Wall`` and slang on the simulation build and on the
       ASAP7 build, four jobs
   * - ``elab``
     - Structural checks of the synthesis build
   * - ``mutants``
     - Every active row of the planted-fault table, three rows at a time
   * - ``formal``
     - Every job of ``formal/``, one make job each
   * - ``test-unit``
     - Every unit test in the simulator and in Verilator
   * - ``test-top``
     - The random regression (the tests of the ``rand`` class) in the
       simulator, and ``regs`` and ``smoke`` from a random two-state start
   * - ``coverage``
     - The merge of the Verilator runs of ``test-unit`` and
       ``test-vlt-top``

``make -j`` starts jobs in the order in which it meets them and starts a
dependent job only on its next pass over the targets. The Verilator model of
the top-level testbench is therefore built by a make of its own, which shares
the job slots of the caller, so the build starts first and its runs start as
soon as it is done. The longest runs of each target are listed first in the
Makefile (``UNIT_FIRST``, ``TOP_FIRST``, ``FORMAL_FIRST``, and the slowest
unit tests first in ``dv/mutants/run.sh``). The planted faults run outside
the job slots of make, ``MUTANT_JOBS`` rows at a time.

Runs outside CI
---------------

The random regression draws its jobs with the constraint solver, and the
simulator and Verilator draw different jobs from one seed, so its tests run
in both in CI. Every other top-level test runs the jobs of its generated
case, the same in both, and CI runs it only in Verilator, whose runs also
give coverage. Note that the memory model's latency and backpressure and the
placement padding come from each simulator's own random sequence, so the
simulator's runs of those tests see other timing than the Verilator runs.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Target
     - Runs
     - Why it is outside CI
   * - ``test-sim-top``
     - The simulator's run of every top-level test
     - The Verilator run of CI checks the same jobs, and the simulator's
       long gather and SpMM runs take several minutes each
   * - ``test-full``
     - ``test`` with ``test-sim-top``, under one summary
     - As for ``test-sim-top``
   * - ``synth``, ``synth-unit``, ``pnr``, ``equiv``
     - Synthesis of the block, and the layout and equivalence of one unit
     - Long runs, not part of the test command
   * - ``gl-reset``, ``gl-smoke``
     - Gate-level runs on the netlist of ``make synth``
     - They need the netlist of ``make synth``
   * - ``gl-macros``
     - The macros' simulation models from X
     - Part of the gate-level runs

The whole suite runs with ``make -k -j8 test-full lint elab mutants formal
coverage``.

``make gl-reset`` and ``make gl-smoke`` were last run, and passed, on the
netlist of ``make synth`` of commit 766abf1, with 1,567,240 cells and
328,173 registers. ``make gl-macros`` and the earlier runs passed on the
netlist of ``make synth NUM_CORES=4`` of the release's RTL, with 1,536,305
cells and 322,543 registers, which took 11 minutes of CPU time and 5.6 GB
at its peak (``gl-reset`` 20 s and ``gl-smoke`` 26 s of wall time). The table below, with the runs of other tests by ``GL_TEST``, is from
an earlier netlist of 1,521,370 cells, before the DMA's timing cuts and the
write drain's count of appended words. The simulator builds and runs
that netlist from X with the ASAP7 cell models and the macros' models. The
times below were taken on a machine shared with other builds and runs, and
include the build. In ``make gl-reset`` most control outputs were still
unknown after four clock cycles before reset, and all were known in every
one of the 200 cycles checked after it. The job of ``make gl-smoke`` ended in
the same cycle as in the simulator's run on RTL, and its four output elements
matched SciPy. With one read bit of the tile macro's model inverted, the same
run failed on the job's record.

The testbench is built for the netlist with ``FB_GATE_LEVEL``, which leaves
out the binds into the block's units and the tests that name signals inside
the block (``isolation``, ``write_bw``, ``gather_stall`` and ``wdog_desc``). Its checks there
are the scoreboard on memory contents, the completion records, the interrupt
and the AXI handshakes in and after reset. Tests that read the bound
monitors' counters (``ring``, ``fork_stall``, ``mttkrp``, ``ring_fork_stall``
and ``abort_wdog_fill``) stop with an error in that build. ``GL_TEST`` names
another test of the test list for ``make gl-smoke``.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Run
     - Wall time
     - Peak memory
     - Result
   * - ``make gl-macros``
     - 1 s
     - 0.02 GB
     - Pass
   * - ``make gl-reset``
     - 39 s
     - 3.0 GB
     - Pass
   * - ``make gl-smoke``
     - 59 s
     - 3.0 GB
     - Pass
   * - ``make gl-smoke GL_TEST=regs``
     - 35 s
     - 2.8 GB
     - Pass
   * - ``make gl-smoke GL_TEST=reset``
     - 2 min 37 s
     - 4.0 GB
     - Pass
   * - ``make gl-smoke GL_TEST=reg_reset``
     - 4 min 59 s
     - 3.2 GB
     - Pass
   * - ``make gl-smoke GL_TEST=axi_err``
     - 2 min 53 s
     - 3.3 GB
     - Pass
   * - ``make gl-smoke GL_TEST=wdog``
     - 3 min 20 s
     - 3.2 GB
     - Pass
   * - ``make gl-smoke GL_TEST=multi``
     - 17 min 55 s
     - 3.7 GB
     - Pass
   * - ``make gl-smoke GL_TEST=gather_spmm_64``
     - 14 min 17 s
     - 3.8 GB
     - Pass
   * - ``make gl-smoke GL_TEST=urgent``
     - 10 min 14 s
     - 3.2 GB
     - Pass

``make gl-macros`` runs the macros' simulation models alone. It checks that
their contents start unknown, that their output holds from one read to the
next, that the 1R1W macro returns the old word for a read beside a write of
the same word, and that an access with an unknown enable or address makes
unknown whatever it may have touched, as a macro would. An unknown enable or
address in the netlist therefore shows in the data rather than passing as an
idle cycle.
